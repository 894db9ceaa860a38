// Committed banks, bank selection and epoch. A commit copies the shadow into
// the idle bank at a symbol boundary, or at once while there is no symbol
// timing, and waits while any symbol in flight is still tagged with that bank.
// The map bank flips with a commit only when the idle map bank was written
// since the previous one.
module erd_cfg_commit
  import erd_pkg::*;
  import erd_cfg_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  cfg_bank_t       i_shadow,
    input  logic            i_commit_write,
    input  logic            i_map_write,
    input  logic            i_boundary,
    input  logic            i_timing_valid,
    input  logic      [1:0] i_bank_held,
    output cfg_bank_t [1:0] o_bank,
    output cfg_sel_t        o_sel,
    output logic            o_pending,
    output logic            o_restart,
    output logic            o_commit_take,
    output logic            o_map_flip
);

  cfg_bank_t [1:0] bank_r;
  cfg_sel_t sel_r;
  logic pending_r;
  logic map_dirty_r;
  logic restart_r;

  logic idle_bank;
  logic commit_take;
  logic restart_needed;

  assign idle_bank = !sel_r.bank;
  assign commit_take = (pending_r || i_commit_write) && !i_bank_held[idle_bank] &&
      (i_boundary || !i_timing_valid);

  // Fields that force a restart when they differ from the active bank
  cfg_bank_t active;

  assign active = bank_r[sel_r.bank];

  always_comb begin
    restart_needed = map_dirty_r ||
        {i_shadow.mode, i_shadow.guard, i_shadow.bw, i_shadow.auto_mode} !=
        {active.mode, active.guard, active.bw, active.auto_mode} ||
        {i_shadow.sp_spacing, i_shadow.sp_shift} != {active.sp_spacing, active.sp_shift} ||
        i_shadow.boost != active.boost ||
        {i_shadow.prbs_poly, i_shadow.prbs_seed} != {active.prbs_poly, active.prbs_seed} ||
        {i_shadow.cp_count_2k, i_shadow.cp_count_4k, i_shadow.cp_count_8k} !=
        {active.cp_count_2k, active.cp_count_4k, active.cp_count_8k} ||
        {i_shadow.trk_f, i_shadow.trk_m, i_shadow.gear_symbols, i_shadow.trk_seed} !=
        {active.trk_f, active.trk_m, active.gear_symbols, active.trk_seed} ||
        i_shadow.ratio != active.ratio || i_shadow.recip != active.recip;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r[0]   <= bank_reset();
      bank_r[1]   <= bank_reset();
      sel_r       <= '0;
      pending_r   <= 1'b0;
      map_dirty_r <= 1'b0;
      restart_r   <= 1'b0;
    end else begin
      restart_r <= commit_take && restart_needed;
      if (commit_take) begin
        bank_r[idle_bank] <= i_shadow;
        sel_r.bank <= idle_bank;
        sel_r.epoch <= sel_r.epoch + 1'b1;
        if (map_dirty_r) begin
          sel_r.map_bank <= !sel_r.map_bank;
        end
        map_dirty_r <= 1'b0;
        pending_r   <= 1'b0;
      end else begin
        pending_r <= pending_r || i_commit_write;
        if (i_map_write) begin
          map_dirty_r <= 1'b1;
        end
      end
    end
  end

  // Outputs
  assign o_bank = bank_r;
  assign o_sel = sel_r;
  assign o_pending = pending_r;
  assign o_restart = restart_r;
  assign o_commit_take = commit_take;
  assign o_map_flip = commit_take && map_dirty_r;

  // Only the restart fields of the active bank are compared
  logic unused_fields;
  assign unused_fields = ^active;

`ifndef SYNTHESIS
  // Commit atomicity
  a_sel_only_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      commit_take
  ) |-> $stable(
      sel_r
  ))
  else $error("erd_cfg_commit: bank selection changed outside a commit");

  a_bank_with_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $changed(
      sel_r.epoch
  ) == $changed(
      sel_r.bank
  ))
  else $error("erd_cfg_commit: bank and epoch changed apart");

  a_banks_only_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      commit_take
  ) |-> $stable(
      bank_r
  ))
  else $error("erd_cfg_commit: committed bank written outside a commit");

  // Hold rule
  a_bank_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_take |-> !i_bank_held[idle_bank])
  else $error("erd_cfg_commit: commit into a held bank");
`endif

endmodule
