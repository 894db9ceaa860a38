// Shadow register file, written from APB and copied into a bank at commit
module erd_cfg_shadow
  import erd_pkg::*;
  import erd_cfg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic      [APB_AW-1:0] i_addr,
    input  logic      [APB_DW-1:0] i_wdata,
    input  logic                   i_wr_en,
    output logic                   o_refused,
    output logic      [APB_DW-1:0] o_rdata,
    output cfg_bank_t              o_shadow
);

  // Register word of a shadow register
  function automatic logic [APB_DW-1:0] shadow_word(cfg_bank_t bank, logic [APB_AW-1:0] addr);
    logic [APB_DW-1:0] word;
    logic [3:0] gain;
    word = '0;
    gain = addr[5:2];
    case (addr[11:4])
      8'h05: word = bank.ratio[addr[3:2]];
      8'h06: word = bank.recip[addr[3:2]];
      8'h08, 8'h09, 8'h0A:
      word = {bank.ki[gain[3:2]][gain[1]][gain[0]], bank.kp[gain[3:2]][gain[1]][gain[0]]};
      8'h0B: word = {bank.sco_steady_ki[addr[3:2]], bank.sco_steady_kp[addr[3:2]]};
      default: begin
        case (addr)
          REG_MODE: word[6:0] = {bank.auto_mode, bank.bw, bank.guard, bank.mode};
          REG_PILOT: word[12:0] = {bank.sp_shift, 3'b000, bank.sp_spacing};
          REG_BOOST: word[15:0] = bank.boost;
          REG_PRBS: word[26:0] = {bank.prbs_seed, 5'b00000, bank.prbs_poly};
          REG_CP_COUNT: word[24:0] = {bank.cp_count_8k, bank.cp_count_4k, 1'b0, bank.cp_count_2k};
          REG_CPC: word[15:0] = {bank.l_det, bank.rho, bank.l_fine};
          REG_ACQ: word[15:0] = {bank.mon_periods, bank.lock_frac, bank.n_loss};
          REG_DC: word[3:0] = bank.dc_shift;
          REG_CSI: word[7:0] = bank.csi_gain;
          REG_CHE: word[1:0] = bank.fir_set;
          REG_TRK:
          word[24:0] = {bank.trk_seed, bank.gear_symbols, 2'b00, bank.trk_m, 1'b0, bank.trk_f};
          default: word = '0;
        endcase
      end
    endcase
    return word;
  endfunction

  // Shadow bank after a write of a shadow register
  function automatic cfg_bank_t shadow_write(cfg_bank_t bank, logic [APB_AW-1:0] addr,
                                             logic [APB_DW-1:0] data);
    cfg_bank_t next;
    logic [3:0] gain;
    next = bank;
    gain = addr[5:2];
    case (addr[11:4])
      8'h05: next.ratio[addr[3:2]] = data;
      8'h06: next.recip[addr[3:2]] = data;
      8'h08, 8'h09, 8'h0A: begin
        next.kp[gain[3:2]][gain[1]][gain[0]] = data[15:0];
        next.ki[gain[3:2]][gain[1]][gain[0]] = data[31:16];
      end
      8'h0B: begin
        next.sco_steady_kp[addr[3:2]] = data[15:0];
        next.sco_steady_ki[addr[3:2]] = data[31:16];
      end
      default: begin
        case (addr)
          REG_MODE: begin
            next.mode  = mode_e'(data[1:0]);
            next.guard = guard_e'(data[3:2]);
            next.bw    = bw_e'(data[5:4]);
            next.auto_mode = data[6];
          end
          REG_PILOT: begin
            next.sp_spacing = data[4:0];
            next.sp_shift   = data[12:8];
          end
          REG_BOOST: next.boost = data[15:0];
          REG_PRBS: begin
            next.prbs_poly = data[10:0];
            next.prbs_seed = data[26:16];
          end
          REG_CP_COUNT: begin
            next.cp_count_2k = data[6:0];
            next.cp_count_4k = data[15:8];
            next.cp_count_8k = data[24:16];
          end
          REG_CPC: begin
            next.l_fine = data[3:0];
            next.rho    = data[11:4];
            next.l_det  = data[15:12];
          end
          REG_ACQ: begin
            next.n_loss    = data[3:0];
            next.lock_frac = data[11:4];
            next.mon_periods = data[15:12];
          end
          REG_DC:  next.dc_shift = data[3:0];
          REG_CSI: next.csi_gain = data[7:0];
          REG_CHE: next.fir_set = data[1:0];
          REG_TRK: begin
            next.trk_f = data[6:0];
            next.trk_m = data[13:8];
            next.gear_symbols = data[23:16];
            next.trk_seed = data[24];
          end
          default: next = bank;
        endcase
      end
    endcase
    return next;
  endfunction

  // Values that a shadow register refuses
  function automatic logic refused(logic [APB_AW-1:0] addr, logic [APB_DW-1:0] data);
    logic [6:0] trk_f;
    logic [5:0] trk_m;
    trk_f = data[6:0];
    trk_m = data[13:8];
    case (addr[11:4])
      8'h05, 8'h06: return data == '0;
      8'h08, 8'h09, 8'h0A, 8'h0B: return 1'b0;
      default: begin
        case (addr)
          REG_MODE: return data[1:0] == 2'd3 || data[5:4] == 2'd3;
          REG_PILOT:
          return data[12:8] == '0 || data[12:8] > 5'd4 || 7'(data[4:0]) != {data[12:8], 2'b00};
          REG_BOOST: return data[15:0] == '0;
          REG_PRBS: return data[26:16] == '0;
          REG_CP_COUNT: return data[6:0] > 7'd64 || data[15:8] > 8'd128 || data[24:16] > 9'd256;
          REG_CPC: return data[3:0] == '0 || data[15:12] == '0;
          REG_ACQ: return data[3:0] == '0 || data[15:12] == '0;
          REG_TRK: begin
            return trk_f == '0 || trk_f > 7'd64 || trk_m < 6'd2 || trk_m > 6'd32 ||
                (trk_f > 7'd4 && trk_m != 6'd2);
          end
          default: return 1'b0;
        endcase
      end
    endcase
  endfunction

  cfg_bank_t shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= bank_reset();
    end else if (i_wr_en) begin
      shadow_r <= shadow_write(shadow_r, i_addr, i_wdata);
    end
  end

  assign o_refused = refused(i_addr, i_wdata);
  assign o_rdata   = shadow_word(shadow_r, i_addr);
  assign o_shadow  = shadow_r;

endmodule
