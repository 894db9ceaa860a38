// Register reset values shared by the shadow and the committed banks
package erd_cfg_pkg;
  import erd_pkg::*;

  function automatic cfg_bank_t bank_reset();
    cfg_bank_t bank;
    bank = '0;
    bank.mode = MODE_2K;
    bank.guard = GUARD_1_32;
    bank.bw = BW_8MHZ;
    bank.sp_spacing = 5'd12;
    bank.sp_shift = 5'd3;
    bank.boost = BOOST_4_3;
    bank.prbs_poly = 11'h005;
    bank.prbs_seed = 11'h7FF;
    bank.l_fine = 4'd4;
    bank.rho = 8'hE6;
    bank.l_det = 4'd4;
    bank.n_loss = 4'd4;
    bank.lock_frac = 8'h80;
    bank.mon_periods = 4'd4;
    bank.dc_shift = 4'd15;
    bank.csi_gain = 8'h40;
    bank.trk_f = 7'd1;
    bank.trk_m = 6'd30;
    bank.gear_symbols = 8'd16;
    bank.trk_seed = 1'b1;
    for (int b = 0; b < 3; b++) begin
      bank.ratio[b] = RATIO_ONE;
      bank.recip[b] = RATIO_ONE;
    end
    for (int m = 0; m < 3; m++) begin
      for (int l = 0; l < 2; l++) begin
        for (int g = 0; g < 2; g++) begin
          bank.kp[m][l][g] = GAIN_W'(16'h1000 << m);
          bank.ki[m][l][g] = GAIN_W'(16'h0800 << m);
        end
      end

      // SCO gains of the pull-in gear, gear 1 and the steady gear
      bank.kp[m][LOOP_SCO][0] = GAIN_W'(16'hC000);
      bank.ki[m][LOOP_SCO][0] = '0;
      bank.kp[m][LOOP_SCO][1] = GAIN_W'(16'h8000);
      bank.ki[m][LOOP_SCO][1] = '0;
      bank.sco_steady_kp[m]   = GAIN_W'(16'h4000);
      bank.sco_steady_ki[m]   = '0;
    end
    return bank;
  endfunction

endpackage
