// Stimulus-file testbench of erd_rsmp; the outputs are checked by rsmp_model.py
`timescale 1ns / 1ps

module tb_erd_rsmp;
  import erd_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic in_valid = 1'b0;
  cplx_in_t in_data = '0;
  logic [3:0] dc_shift = '0;
  logic [RATIO_W-1:0] ratio = RATIO_ONE;
  logic [RATIO_W-1:0] recip = RATIO_ONE;
  logic signed [PHASE_W-1:0] freq_acq = '0;
  logic signed [PHASE_W-1:0] freq_trk = '0;
  logic slip_valid = 1'b0;
  logic signed [3:0] slip_count = '0;
  logic slip_busy;
  logic out_valid;
  cplx_t out_data;

  always #5 clk = !clk;

  // Copies of the rails, printed as plain signed values
  logic signed [MANT_W-1:0] out_re;
  logic signed [MANT_W-1:0] out_im;

  assign out_re = out_data.re;
  assign out_im = out_data.im;

  erd_rsmp u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_in_valid  (in_valid),
      .i_in_data   (in_data),
      .i_dc_shift  (dc_shift),
      .i_ratio     (ratio),
      .i_recip     (recip),
      .i_freq_acq  (freq_acq),
      .i_freq_trk  (freq_trk),
      .i_slip_valid(slip_valid),
      .i_slip_count(slip_count),
      .o_slip_busy (slip_busy),
      .o_valid     (out_valid),
      .o_data      (out_data)
  );

  longint cycle = 0;
  int log_fd;
  int outputs = 0;
  longint last_out = -100;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_valid) begin
      $fdisplay(log_fd, "O %0d %0d %0d", cycle, int'(out_re), int'(out_im));
      outputs++;
      if (cycle - last_out < 8) begin
        $display("ERROR outputs %0d clocks apart at cycle %0d", cycle - last_out, cycle);
        errors++;
      end
      last_out = cycle;
    end
    if (!enable && out_valid) begin
      $display("ERROR output while disabled at cycle %0d", cycle);
      errors++;
    end
  end

  initial begin
    string stim_name;
    string log_name;
    int fd;
    int n;
    string op;
    longint a;
    longint b;
    longint c;
    longint d;
    longint e;
    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("log=%s", log_name)) begin
      $display("RESULT FAIL missing +stim or +log");
      $finish;
    end
    fd = $fopen(stim_name, "r");
    log_fd = $fopen(log_name, "w");
    if (fd == 0 || log_fd == 0) begin
      $display("RESULT FAIL cannot open files");
      $finish;
    end
    repeat (4) @(negedge clk);
    rst_n = 1;
    forever begin
      n = $fscanf(fd, "%s", op);
      if (n != 1 || op == "Q") break;
      case (op)
        "C": begin
          n = $fscanf(fd, "%d %d %d %d %d", a, b, c, d, e);
          ratio = RATIO_W'(a);
          recip = RATIO_W'(b);
          freq_acq = PHASE_W'(c);
          freq_trk = PHASE_W'(d);
          dc_shift = 4'(e);
        end
        "F": begin
          n = $fscanf(fd, "%d", a);
          freq_trk = PHASE_W'(a);
          $fdisplay(log_fd, "F %0d", cycle);
        end
        "E": begin
          n = $fscanf(fd, "%d", a);
          enable = a != 0;
          $fdisplay(log_fd, "E %0d %0d", cycle, a);
        end
        "R": begin
          n = $fscanf(fd, "%d", a);
          rst_n = 0;
          $fdisplay(log_fd, "R %0d", cycle);
          repeat (a) @(negedge clk);
          rst_n = 1;
        end
        "W": begin
          n = $fscanf(fd, "%d", a);
          repeat (a) @(negedge clk);
        end
        "S": begin
          n = $fscanf(fd, "%d %d %d", a, b, c);
          repeat (a - 1) @(negedge clk);
          in_valid   = 1;
          in_data.re = IN_W'(b);
          in_data.im = IN_W'(c);
          @(negedge clk);
          in_valid = 0;
        end
        "L": begin
          n = $fscanf(fd, "%d", a);
          while (slip_busy) @(negedge clk);
          slip_valid = 1;
          slip_count = 4'(a);
          $fdisplay(log_fd, "L %0d %0d %0d", cycle, a, outputs);
          @(negedge clk);
          slip_valid = 0;
        end
        default: begin
          $display("RESULT FAIL bad stimulus op %s", op);
          $finish;
        end
      endcase
    end
    repeat (200) @(negedge clk);
    if (slip_busy) begin
      $display("ERROR slip still busy at the end");
      errors++;
    end
    $fdisplay(log_fd, "END %0d %0d", cycle, outputs);
    $fclose(log_fd);
    if (errors == 0) $display("RESULT DONE %0d outputs", outputs);
    else $display("RESULT FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("RESULT FAIL watchdog");
    $finish;
  end

endmodule
