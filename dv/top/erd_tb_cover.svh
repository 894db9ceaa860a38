  // Cover points of the top-level ports, included in erd_tb_top

  covergroup cg_header;
    cp_mode: coverpoint tb_if.m_tdata[HDR_MODE_LSB+:2] {bins mode[] = {0, 1, 2};}
    cp_guard: coverpoint tb_if.m_tdata[HDR_GUARD_LSB+:2];
    cp_gap: coverpoint tb_if.m_tdata[HDR_GAP_BIT];
    cp_drop: coverpoint tb_if.m_tdata[HDR_DROP_BIT];
    cp_phase: coverpoint tb_if.m_tdata[HDR_INDEX_LSB+:2];
    x_mode_guard: cross cp_mode, cp_guard;
  endgroup

  covergroup cg_stream;
    cp_backpressure: coverpoint {
      tb_if.m_tvalid, tb_if.m_tready
    } {
      bins idle = {2'b00};
      bins wait_ready = {2'b10};
      bins ready_early = {2'b01};
      bins transfer = {2'b11};
    }
    cp_irq: coverpoint tb_if.irq;
  endgroup

  covergroup cg_apb;
    cp_write: coverpoint tb_if.pwrite;
    cp_error: coverpoint tb_if.pslverr;
    cp_region: coverpoint tb_if.paddr[11:10] {
      bins control = {0}; bins fir = {1}; bins map = {2, 3};
    }
    x_error: cross cp_write, cp_error, cp_region;
  endgroup

  covergroup cg_power;
    cp_cpc: coverpoint tb_if.pwr_req[PWR_GRP_CPC] {bins state[] = {0, 1, 2};}
    cp_fft: coverpoint tb_if.pwr_req[PWR_GRP_FFT] {bins state[] = {0, 1, 2};}
    cp_est: coverpoint tb_if.pwr_req[PWR_GRP_EST] {bins state[] = {0, 1, 2};}
    cp_sbm: coverpoint tb_if.pwr_req[PWR_GRP_SBM] {bins state[] = {0, 1, 2};}
    cp_out: coverpoint tb_if.pwr_req[PWR_GRP_OUT] {bins state[] = {0, 1, 2};}
  endgroup

  int unsigned input_gap;
  covergroup cg_input;
    cp_spacing: coverpoint input_gap {
      bins minimum = {8}; bins near = {[9 : 12]}; bins wide = {[13 : $]};
    }
  endgroup

  cg_header header_cover = new();
  cg_stream stream_cover = new();
  cg_apb apb_cover = new();
  cg_power power_cover = new();
  cg_input input_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      stream_cover.sample();
      power_cover.sample();
      if (tb_if.m_tvalid && tb_if.m_tready && tb_if.m_tuser) header_cover.sample();
      if (tb_if.psel && tb_if.penable && tb_if.pready) apb_cover.sample();
      if (tb_if.s_tvalid) input_cover.sample();
    end
    input_gap <= tb_if.s_tvalid ? 1 : input_gap + 1;
  end
