  // EVENT_CTRL AGAINST EVENT EDGES, INTERRUPT LINE 0 AND THE OUTPUTS IN A CORE RESET
  if (1) begin : g_iface_time
    localparam int unsigned Offsets = 6;  // edge cycles a + 1 to a + 6 of an EVENT_CTRL write
    localparam int unsigned NewSettingsFrom = 3;  // edges from cycle a + 3 on follow the write
    localparam int unsigned PulseCycles = 64;
    localparam longint unsigned RateStep = 64'd1 << 29;  // time base per core cycle, 2^-32 sample

    // ==========================================================================
    // BUS MONITOR
    // ==========================================================================
    longint unsigned accept_cycle;
    logic [31:0] accept_addr;
    int unsigned accepts;
    bit aw_seen;
    bit w_seen;
    logic [31:0] aw_addr_q;

    always @(negedge clk) begin
      if (!rst_n) begin
        aw_seen = 1'b0;
        w_seen  = 1'b0;
      end else begin
        if (axil_req.aw_valid && axil_rsp.aw_ready) begin
          aw_seen   = 1'b1;
          aw_addr_q = axil_req.aw_addr;
        end
        if (axil_req.w_valid && axil_rsp.w_ready) w_seen = 1'b1;
        if (aw_seen && w_seen) begin
          aw_seen = 1'b0;
          w_seen = 1'b0;
          accept_cycle = cycle;
          accept_addr = aw_addr_q;
          accepts++;
        end
      end
    end

    // every output in reset
    bit reset_watch;
    int unsigned reset_cycles;

    always @(negedge clk) begin
      if (reset_watch && !rst_n) begin
        reset_cycles++;
        soft_check(pps == 1'b0 && pps_error == '0 && irq[5:0] == '0, $sformatf(
              "in core reset: pps_o %b, pps_error_o %h, irq_o %b", pps, pps_error, irq[5:0]));
      end
    end

    // ==========================================================================
    // EVENT_CTRL AND AN EDGE
    // ==========================================================================
    // A pin moved in the time step of a rising edge races the first synchronizer flop, so every
    // change is made at a falling edge.
    task automatic set_pin(logic level);
      @(negedge clk);
      event_pins[0] = level;
    endtask

    // Write data with the host at zero delay, and return the cycle that accepted it.
    task automatic timed_write(logic [31:0] addr, logic [31:0] data, output longint unsigned a);
      int unsigned count_before = accepts;
      wr(addr, data);
      check(accepts == count_before + 1 && accept_addr == addr, $sformatf(
            "write to %h: %0d acceptances seen, last to %h", addr, accepts - count_before, accept_addr));
      a = accept_cycle;
    endtask

    // Input 0 rises so that its first synchronizer flop sees the level in cycle a + offset of
    // an EVENT_CTRL write that enables the input (enable set) or disables it. The edge must
    // be recorded exactly when the settings in force at that cycle enable it. A TIME_CAPTURE
    // ahead of the write latches TB(c + 3), which ties the record's stamp to the cycle count.
    task automatic event_trial(bit enable, int unsigned offset);
      logic [31:0] ctrl_on = 32'h0000_0001;  // input 0 on its rising edge
      logic [31:0] ctrl_off = 32'h0000_0000;
      logic [31:0] data;
      logic [31:0] frac;
      logic [31:0] lo;
      logic [31:0] hi;
      longint unsigned capture;
      longint unsigned a;
      longint unsigned edge_cycle;
      longint unsigned stamp_cycle;
      longint delta;
      int unsigned count_before;
      int unsigned records_before;
      int unsigned found = 0;
      bit want = enable ? (offset >= NewSettingsFrom) : (offset < NewSettingsFrom);
      record_t rec;

      wr(RegEventCtrl, enable ? ctrl_off : ctrl_on);
      repeat (20) @(posedge clk);
      u_host.delay_max = 0;
      timed_write(RegTimeCapture, 32'h1, capture);
      rd(RegTimeNowFrac, frac);
      rd(RegTimeNowLo, lo);
      rd(RegTimeNowHi, hi);

      count_before = accepts;
      fork
        wr(RegEventCtrl, enable ? ctrl_on : ctrl_off);
        begin
          wait (accepts != count_before);
          a = accept_cycle;
          repeat (offset - 1) @(negedge clk);
          event_pins[0] = 1'b1;
          edge_cycle = cycle + 1;
        end
      join
      u_host.delay_max = 3;
      check(accept_addr == RegEventCtrl && edge_cycle == a + longint'(offset), $sformatf(
            "edge placed in cycle %0d, EVENT_CTRL accepted in %0d", edge_cycle, a));

      // the input falls with the input disabled and the falling edge not selected
      repeat (50) @(posedge clk);
      wr(RegEventCtrl, ctrl_off);
      repeat (20) @(posedge clk);
      set_pin(1'b0);
      repeat (200) @(posedge clk);

      records_before = event_records.size();
      read_ring(1);
      for (int n = int'(records_before); n < event_records.size(); n++) begin
        rec = event_records[n];
        soft_check(rec[0][15:8] == 8'd0 && rec[1][32] == 1'b1, $sformatf(
              "event record of input %0d at level %0d", rec[0][15:8], rec[1][32]));
        delta = ((longint'(rec[0][127:64]) - longint'({hi, lo})) <<< 32) +
            longint'(rec[1][31:0]) - longint'(frac);
        soft_check(delta >= 0 && longint'(delta) % longint'(RateStep) == 0, $sformatf(
              "event stamp %0d + %h, capture %0d + %h", rec[0][127:64], rec[1][31:0], {hi, lo},
              frac));
        stamp_cycle = capture + 3 + longint'(delta) / longint'(RateStep);
        soft_check(stamp_cycle == edge_cycle, $sformatf(
              "event stamped for cycle %0d, edge placed in cycle %0d", stamp_cycle, edge_cycle));
        found++;
      end
      soft_check(found == (want ? 1 : 0), $sformatf(
            "edge in cycle a + %0d of an EVENT_CTRL write that %s input 0: %0d records", offset,
            enable ? "enables" : "disables", found));
      rd(RegEventDropped, data);
      soft_check(data == 0, $sformatf("%0d events dropped", data));
    endtask

    // ==========================================================================
    // PPS AND INTERRUPTS
    // ==========================================================================
    task automatic pps_start(longint ahead);
      logic [31:0] lo;
      logic [31:0] hi;
      longint now;
      wr(RegTimeCapture, 32'h1);
      rd(RegTimeNowLo, lo);
      rd(RegTimeNowHi, hi);
      now = {hi, lo};
      wr(RegPpsInstantFrac, 32'h8000_1234);  // off the 1/8-sample grid, so no residual is zero
      wr(RegPpsInstantLo, 32'(now + ahead));
      wr(RegPpsInstantHi, 32'((now + ahead) >> 32));
      wr(RegPpsOffsetLo, 32'h4000_0000);
      wr(RegPpsOffsetHi, 32'h0);
      wr(RegPpsPeriodLo, 32'h1234_5678);  // 1,000 samples and a fraction
      wr(RegPpsPeriodHi, 32'd1000);
      wr(RegTimeCtrl, 32'h1);
      wr(RegTimeCommit, 32'h4);
    endtask

    task automatic wait_pps(longint unsigned limit);
      longint unsigned start = cycle;
      @(negedge clk);
      while (pps) @(negedge clk);
      while (!pps) begin
        @(negedge clk);
        check(cycle - start < limit, $sformatf("no PPS edge within %0d cycles", limit));
      end
    endtask

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic run_iface_time();
      logic [31:0] data;
      logic [31:0] error_before;
      int unsigned trials = 0;
      nco_cmd_t command = '0;

      watchdog_cycles = 1_000_000;
      core_up();
      ring_setup(1, 16);

      for (int enable = 1; enable >= 0; enable--) begin
        for (int unsigned offset = 1; offset <= Offsets; offset++) begin
          event_trial(enable[0], offset);
          trials++;
        end
      end
      $display("[cycle %0d] %0d EVENT_CTRL writes against an edge of input 0", cycle, trials);

      // Line 0 follows the PPS status bit, high after an edge and low once it is cleared.
      wr(RegIntEnable, 32'((1 << IntPps) | (1 << IntEvent) | (1 << (IntRingWritten + 1)) |
                           (1 << IntCmdStatus)));
      wr(RegPpsPulse, PulseCycles);
      wr(RegIntStatus, 32'h0003_FFF7);
      pps_start(2000);
      wait_pps(40_000);
      repeat (2) @(negedge clk);
      soft_check(irq[0] == 1'b1, "interrupt line 0 low after a PPS edge");
      wr(RegIntStatus, 32'(1 << IntPps));
      @(negedge clk);
      rd(RegIntStatus, data);
      soft_check(data[2:0] == 3'b000 && irq[0] == 1'b0, $sformatf(
            "interrupt line 0 %b after the PPS bit was cleared, status %h", irq[0], data[2:0]));
      repeat (PulseCycles) @(negedge clk);
      soft_check(irq[0] == 1'b0, "interrupt line 0 high again without an edge");

      // lines 0 to 3 high ahead of the reset
      fork
        u_rf0.release_reset();
        u_rf1.release_reset();
      join
      repeat (2000) @(posedge clk);
      wr(ChanBlock + RegChanIntEnable, 32'h3);
      u_rf0.band_reset(40);
      command.channel = channel_t'(100);  // answered 4 at the push
      command.tag = 16'h7001;
      command.index = sample_index_t'(64'd1_000_000);
      push_command(command);
      set_pin(1'b1);
      wr(RegEventCtrl, 32'h0000_0001);
      set_pin(1'b0);
      repeat (1000) @(posedge clk);
      set_pin(1'b1);
      repeat (1000) @(posedge clk);
      soft_check(irq[3:1] == 3'b111, $sformatf("interrupt lines %b ahead of the core reset", irq[5:0]));

      // The pin is low again before the reset, so the event synchronizer leaves reset with its
      // input at the reset value.
      set_pin(1'b0);

      // The reset is asserted while the PPS pulse is high.
      wait_pps(40_000);
      soft_check(irq[0] == 1'b1 && pps_error != '0, $sformatf(
            "PPS edge with line 0 %b and error %h", irq[0], pps_error));
      rd(RegPpsError, error_before);
      reset_watch = 1'b1;
      @(negedge clk);
      soft_check(pps == 1'b1, "PPS pulse ended before the reset");
      #100ps rst_n = 1'b0;
      repeat (40) @(posedge clk);
      @(posedge clk);
      #100ps rst_n = 1'b1;
      reset_watch = 1'b0;
      soft_check(reset_cycles >= 40, $sformatf("%0d cycles checked in reset", reset_cycles));

      // zero after the reset until the first edge
      for (int n = 0; n < 3000; n++) begin
        @(negedge clk);
        soft_check(pps == 1'b0 && pps_error == '0 && irq[5:0] == '0, $sformatf(
              "%0d cycles after the reset: pps_o %b, pps_error_o %h, irq_o %b", n, pps, pps_error,
              irq[5:0]));
      end
      rd(RegPpsError, data);
      soft_check(data == 0, $sformatf("PPS_ERROR %h after the reset, %h before", data, error_before));
      wr(RegIntEnable, 32'(1 << IntPps));
      pps_start(1500);
      wait_pps(40_000);
      repeat (2) @(negedge clk);
      rd(RegPpsError, data);
      soft_check(pps_error == data && irq[0] == 1'b1, $sformatf(
            "first edge after the reset: pps_error_o %h, PPS_ERROR %h, line 0 %b", pps_error, data,
            irq[0]));
      $display("[cycle %0d] PPS error %h before the reset, %h at the first edge after it", cycle,
               error_before, data);
      check_soft_failures();
    endtask

    initial begin
      wait (scenario == ScenarioIfaceTime);
      run_iface_time();
      finish_scenario();
    end
  end
