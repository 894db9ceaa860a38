  // Output monitor and the symbols it collects

  // One output symbol as seen on the stream
  class erd_symbol;
    logic [AXIS_OUT_W-1:0] header;
    int index;
    int mode;
    int guard;
    int epoch;
    bit gap;
    bit drop;
    int count;
    int re[$];
    int im[$];
    int csi[$];
    int carrier[$];
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    function automatic void decode_header(logic [AXIS_OUT_W-1:0] data);
      header = data;
      index = int'(data[HDR_INDEX_LSB+:SYM_IDX_W]);
      mode = int'(data[HDR_MODE_LSB+:2]);
      guard = int'(data[HDR_GUARD_LSB+:2]);
      epoch = int'(data[HDR_EPOCH_LSB+:EPOCH_W]);
      gap = data[HDR_GAP_BIT];
      drop = data[HDR_DROP_BIT];
    endfunction
  endclass

  // Output monitor with random backpressure
  class erd_out_monitor;
    virtual erd_tb_if vif;
    int unsigned ready_percent = 100;
    int unsigned ready_every = 1;
    longint unsigned stall_from;
    longint unsigned stall_to;
    // The sink stops for good once the symbol with this index has been taken,
    // or once that many of its carriers have been taken
    int stop_after_index = -1;
    int stop_inside = 0;
    erd_symbol received[$];
    erd_symbol current;
    int unsigned beats;
    int unsigned partial;
    int unsigned headers;
    int unsigned symbols_done;
    int last_done_index = -1;

    function new(virtual erd_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic bit ready_now();
      if (cycle >= stall_from && cycle < stall_to) return 0;
      if (ready_every > 1) return cycle % ready_every == 0;
      return urange(1, 100) <= ready_percent;
    endfunction

    task automatic run();
      vif.m_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (current != null) partial++;
          current = null;
        end else if (vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) begin
          take(vif.m_tdata, vif.m_tuser, vif.m_tlast);
        end
        vif.m_tready <= ready_now();
      end
    endtask

    function automatic void take(logic [AXIS_OUT_W-1:0] data, logic user, logic last);
      beats++;
      if ($isunknown({data, user, last})) tb_error("X on an accepted output beat");
      if (user) begin
        headers++;
        if (current != null) begin
          tb_error($sformatf(
                   "symbol %0d cut after %0d of %0d carriers",
                   current.index,
                   current.count,
                   carriers(
                       mode_e'(current.mode)
                   )
                   ));
          partial++;
        end
        current = new();
        current.decode_header(data);
        current.first_cycle = cycle;
        if (last) tb_error("TLAST on a header beat");
        if (data[AXIS_OUT_W-1:HDR_DROP_BIT+1] != 0)
          tb_error($sformatf("header reserved bits set: 0x%012h", data));
        if (current.mode > 2) tb_error($sformatf("header mode %0d", current.mode));
        return;
      end
      if (current == null) begin
        tb_error("carrier beat without a header");
        return;
      end
      begin
        int expected_count = carriers(mode_e'(current.mode));
        int carrier = int'(data[CAR_INDEX_LSB+:BIN_W]);
        if (carrier != current.count)
          tb_error(
              $sformatf(
              "symbol %0d: carrier index %0d at beat %0d", current.index, carrier, current.count));
        if (data[AXIS_OUT_W-1:CAR_INDEX_LSB+BIN_W] != 0)
          tb_error($sformatf("carrier reserved bits set: 0x%012h", data));
        current.re.push_back(int'($signed(data[CAR_I_LSB+:OUT_W])));
        current.im.push_back(int'($signed(data[CAR_Q_LSB+:OUT_W])));
        current.csi.push_back(int'(data[CAR_CSI_LSB+:CSI_W]));
        current.carrier.push_back(carrier);
        current.count++;
        if (current.index == stop_after_index && current.count == stop_inside) begin
          stall_from = cycle;
          stall_to   = '1;
        end
        if (last != (current.count == expected_count))
          tb_error($sformatf(
                   "symbol %0d: TLAST %0d at carrier %0d of %0d",
                   current.index,
                   last,
                   current.count,
                   expected_count
                   ));
        if (last || current.count == expected_count) begin
          current.last_cycle = cycle;
          if (current.index == stop_after_index && stop_inside == 0) begin
            stall_from = cycle;
            stall_to   = '1;
          end
          symbols_done++;
          last_done_index = current.index;
          received.push_back(current);
          current = null;
        end
      end
    endfunction
  endclass
