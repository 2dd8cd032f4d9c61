  // EVERY REGISTER OF THE FOUR C HEADERS
  if (1) begin : g_regs_map
    import "DPI-C" function int nen_map_count();
    import "DPI-C" function string nen_map_name(int i);
    import "DPI-C" function int unsigned nen_map_address(int i);
    import "DPI-C" function int unsigned nen_map_access(int i);
    import "DPI-C" function int unsigned nen_map_reset(int i);
    import "DPI-C" function int unsigned nen_map_mask(int i);
    import "DPI-C" function int unsigned nen_map_window(int w);
    import "DPI-C" function int unsigned nen_map_code_lo(int w);
    import "DPI-C" function int unsigned nen_map_code_hi(int w);
    import "DPI-C" function int unsigned nen_map_cmd_ctrl(
      int unsigned channel,
      int unsigned tag
    );
    import "DPI-C" function int unsigned nen_map_cmd_status(
      int unsigned code,
      int unsigned channel,
      int unsigned tag
    );
    import "DPI-C" function int unsigned nen_map_cmd_level(
      int unsigned queued,
      int unsigned reserved,
      int unsigned statuses
    );
    import "DPI-C" function int unsigned nen_map_cmd_bad_channel();
    import "DPI-C" function int unsigned nen_map_int_cmd();
    import "DPI-C" function int unsigned nen_map_ch_commit(
      int unsigned channel,
      int unsigned action
    );
    import "DPI-C" function int unsigned nen_map_commit_stop();
    import "DPI-C" function int unsigned nen_map_chan_int_commit();
    import "DPI-C" function int unsigned nen_map_acq_job(
      int unsigned tag,
      int unsigned band,
      int unsigned capture,
      int unsigned log2_points,
      int unsigned coherent,
      int unsigned noncoherent
    );
    import "DPI-C" function int unsigned nen_map_acq_search(
      int unsigned bin_count,
      int unsigned threshold
    );
    import "DPI-C" function int unsigned nen_map_acq_code_length(int unsigned chips);
    import "DPI-C" function int unsigned nen_map_acq_status(
      int unsigned queued,
      int unsigned running,
      int unsigned phase,
      int unsigned tag
    );
    import "DPI-C" function int unsigned nen_map_acq_queue_depth();
    import "DPI-C" function int unsigned nen_map_acq_waiting();
    import "DPI-C" function int unsigned nen_map_acq_capture_named();

    localparam int unsigned Windows = 4;
    localparam int unsigned StatusEntries = 64;  // command status entries, the specification's queue size
    localparam longint WatchdogCycles = 3_000_000;
    localparam int unsigned AccessRw = 0;
    localparam int unsigned AccessRo = 1;
    localparam int unsigned AccessRov = 2;
    localparam int unsigned AccessW1c = 3;
    localparam int unsigned AccessWo = 4;

    // ==========================================================================
    // CHECKS
    // ==========================================================================
    // A failed check is recorded and the walk goes on, so one run lists every register that
    // disagrees with the header.
    string failed[$];
    int unsigned checks = 0;

    function automatic void check(bit ok, string what);
      checks++;
      if (!ok) begin
        failed.push_back(what);
        $display("regs_top: FAIL [cycle %0d] %s", cycle, what);
      end
    endfunction

    task automatic tick(int unsigned n = 1);
      repeat (n) @(negedge clk);
    endtask

    task automatic wr(string what, int unsigned addr, logic [31:0] data, axi_resp_e resp = RespOkay,
                      logic [3:0] strobe = '1);
      int unsigned earlier = u_host.mismatches;
      u_host.write(addr, data, resp, strobe);
      check(u_host.mismatches == earlier, $sformatf(
            "%s: write %h to %h does not answer %s", what, data, addr, resp.name()));
    endtask

    task automatic rd(string what, int unsigned addr, output logic [31:0] data,
                      input axi_resp_e resp = RespOkay);
      int unsigned earlier = u_host.mismatches;
      u_host.read(addr, data, resp);
      check(u_host.mismatches == earlier, $sformatf(
            "%s: read of %h does not answer %s", what, addr, resp.name()));
      if (resp != RespOkay)
        check(data == 0, $sformatf("%s: SLVERR read of %h returns %h", what, addr, data));
    endtask

    task automatic rd_check(string what, int unsigned addr, logic [31:0] expect_data);
      logic [31:0] data;
      rd(what, addr, data);
      check(data == expect_data, $sformatf("%s: reads %h, expected %h", what, data, expect_data));
    endtask

    function automatic int find(int unsigned addr);
      for (int i = 0; i < nen_map_count(); i++) begin
        if (nen_map_address(i) == addr) return i;
      end
      return -1;
    endfunction

    function automatic int unsigned at(string name);
      for (int i = 0; i < nen_map_count(); i++) begin
        if (nen_map_name(i) == name) return nen_map_address(i);
      end
      $fatal(1, "regs_top: no register %s in the headers", name);
      return 0;
    endfunction

    function automatic bit starts(string name, string prefix);
      return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
    endfunction

    // ==========================================================================
    // VALUE RULES OF THE CHAPTERS
    // ==========================================================================
    // Registers whose fields have a legal range answer SLVERR to other values. The range applies to
    // the field, and bits outside the writable mask are ignored.
    function automatic bit legal(string name, logic [31:0] value);
      if (starts(name, "MAIN.RING_SIZE")) return value[4:0] >= 7;
      if (name == "TRACK.RECORD_BITS") return value[6:0] >= 1 && value[6:0] <= 64;
      if (starts(name, "TRACK.CHAN_CFG")) return value[4:0] <= 20 && value[11:8] <= 12;
      return 1'b1;
    endfunction

    function automatic logic [31:0] legal_random(string name, logic [31:0] mask);
      logic [31:0] value = $urandom;
      if (starts(name, "MAIN.RING_SIZE")) value[4:0] = 5'($urandom_range(7, 31));
      if (name == "TRACK.RECORD_BITS") value[6:0] = 7'($urandom_range(1, 64));
      if (starts(name, "TRACK.CHAN_CFG")) begin
        value[4:0]  = 5'($urandom_range(0, 20));
        value[11:8] = 4'($urandom_range(0, 12));
      end
      return value;
    endfunction

    // ==========================================================================
    // HEADER WALK
    // ==========================================================================
    task automatic reset_values();
      logic [31:0] data;
      for (int i = 0; i < nen_map_count(); i++) begin
        string name = nen_map_name(i);
        if (nen_map_access(i) == AccessWo) begin
          rd({name, " (write-only)"}, nen_map_address(i), data, RespSlverr);
        end else begin
          rd_check({name, " reset value"}, nen_map_address(i), nen_map_reset(i));
        end
      end
    endtask

    task automatic access_types();
      logic [31:0] data;
      for (int i = 0; i < nen_map_count(); i++) begin
        string name = nen_map_name(i);
        int unsigned addr = nen_map_address(i);
        logic [31:0] reset = nen_map_reset(i);
        logic [31:0] mask = nen_map_mask(i);
        logic [31:0] written = reset;
        case (nen_map_access(
            i
        ))
          AccessRw: begin
            // all ones, all zeros and a random value, each read back through the writable mask
            logic [31:0] patterns[3];
            patterns[0] = '1;
            patterns[1] = '0;
            patterns[2] = legal_random(name, mask);
            foreach (patterns[k]) begin
              if (legal(name, patterns[k])) begin
                wr({name, " writable bits"}, addr, patterns[k]);
                written = patterns[k] & mask;
              end else begin
                wr({name, " illegal value"}, addr, patterns[k], RespSlverr);
              end
              rd_check($sformatf("%s after writing %h", name, patterns[k]), addr, written);
            end
            wr({name, " restore"}, addr, reset);
            rd_check({name, " restored"}, addr, reset);
          end
          AccessRo, AccessRov: begin
            wr({name, " (read-only)"}, addr, ~reset, RespSlverr);
            rd_check({name, " after a refused write"}, addr, reset);
          end
          AccessW1c: begin
            wr({name, " (write one to clear)"}, addr, '1);
            rd_check({name, " after clearing"}, addr, reset);
          end
          AccessWo: ;
          default:  check(1'b0, $sformatf("%s: access type %0d", name, nen_map_access(i)));
        endcase
      end
    endtask

    // Every word of the first 4 KB of each window and a sample above answers OKAY exactly at a
    // readable register of the headers. The memory-code half of the channel window is left out.
    task automatic address_scan();
      logic [31:0] data;
      logic [31:0] outside[6] = '{
          32'h0004_0000,
          32'h0004_0004,
          32'h0007_fffc,
          32'h000f_0000,
          32'h8000_0010,
          32'hffff_fffc
      };
      int unsigned scanned = 0;
      for (int w = 0; w < int'(Windows); w++) begin
        int unsigned base = nen_map_window(w);
        int unsigned limit = (w == 1) ? 32'h8000 : 32'h1_0000;
        for (
            int unsigned offset = 0; offset < limit; offset += (offset < 32'h1000) ? 4 : 32'h1f4
        ) begin
          int i = find(base + offset);
          bit readable = (i >= 0) && nen_map_access(i) != AccessWo;
          string what = (i >= 0) ? nen_map_name(i) : $sformatf("unmapped %h", base + offset);
          rd(what, base + offset, data, readable ? RespOkay : RespSlverr);
          if (i < 0) wr(what, base + offset, '1, RespSlverr);
          scanned++;
        end
        rd("last word of the window", base + limit - 4, data, RespSlverr);
      end
      // outside every window
      foreach (outside[k]) begin
        rd("outside every window", outside[k], data, RespSlverr);
        wr("outside every window", outside[k], '1, RespSlverr);
      end
      check(scanned > 4 * 1024, $sformatf("only %0d words scanned", scanned));
    endtask

    // Misaligned and partial accesses in every window leave the register as it was.
    task automatic misaligned(string name, logic [31:0] value);
      logic [31:0] data;
      logic [3:0] strobes[6] = '{4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1110, 4'b1000};
      int unsigned addr = at(name);
      wr({name, " set"}, addr, value);
      for (int unsigned k = 1; k < 4; k++) begin
        rd({name, " misaligned"}, addr + k, data, RespSlverr);
        wr({name, " misaligned"}, addr + k, ~value, RespSlverr);
      end
      foreach (strobes[k]) wr({name, " partial strobe"}, addr, ~value, RespSlverr, strobes[k]);
      rd_check({name, " after refused accesses"}, addr, value);
      wr({name, " restore"}, addr, nen_map_reset(find(addr)));
    endtask

    // ==========================================================================
    // MAIN BLOCK
    // ==========================================================================
    task automatic main_block();
      logic [31:0] data;
      logic [95:0] first;
      logic [95:0] second;

      // the time base is captured in three words and moves on
      wr("TIME_COMMIT of nothing", at("MAIN.TIME_COMMIT"), '0);
      wr("TIME_CAPTURE", at("MAIN.TIME_CAPTURE"), '0);
      rd("TIME_NOW_FRAC", at("MAIN.TIME_NOW_FRAC"), data);
      first[31:0] = data;
      rd("TIME_NOW_LO", at("MAIN.TIME_NOW_LO"), data);
      first[63:32] = data;
      rd("TIME_NOW_HI", at("MAIN.TIME_NOW_HI"), data);
      first[95:64] = data;
      tick(50);
      rd_check("TIME_NOW_LO held until the next capture", at("MAIN.TIME_NOW_LO"), first[63:32]);
      wr("TIME_CAPTURE", at("MAIN.TIME_CAPTURE"), '1);
      rd("TIME_NOW_FRAC", at("MAIN.TIME_NOW_FRAC"), data);
      second[31:0] = data;
      rd("TIME_NOW_LO", at("MAIN.TIME_NOW_LO"), data);
      second[63:32] = data;
      rd("TIME_NOW_HI", at("MAIN.TIME_NOW_HI"), data);
      second[95:64] = data;
      check(first != 0 && second > first + (96'd50 << 29), $sformatf(
            "time base captured at %h and then %h", first, second));

      // ring settings are refused while the ring is enabled
      wr("RING_SIZE(1) below 7", at("MAIN.RING_SIZE(1)"), 32'd6, RespSlverr);
      wr("RING_SIZE(1) of 0", at("MAIN.RING_SIZE(1)"), 32'd0, RespSlverr);
      wr("RING_SIZE(1) of 32", at("MAIN.RING_SIZE(1)"), 32'd32, RespSlverr);
      rd_check("RING_SIZE(1) after refused sizes", at("MAIN.RING_SIZE(1)"), 32'd7);
      wr("RING_BASE_LO(1)", at("MAIN.RING_BASE_LO(1)"), 32'h0010_0000);
      wr("RING_SIZE(1)", at("MAIN.RING_SIZE(1)"), 32'd12);
      wr("RING_CTRL(1) enable", at("MAIN.RING_CTRL(1)"), 32'h1);
      wr("RING_BASE_LO(1) while enabled", at("MAIN.RING_BASE_LO(1)"), 32'h0020_0000, RespSlverr);
      wr("RING_BASE_HI(1) while enabled", at("MAIN.RING_BASE_HI(1)"), 32'h1, RespSlverr);
      wr("RING_SIZE(1) while enabled", at("MAIN.RING_SIZE(1)"), 32'd13, RespSlverr);
      wr("RING_RD_PTR(1) while enabled", at("MAIN.RING_RD_PTR(1)"), 32'h40);
      rd_check("RING_STATUS(1) running", at("MAIN.RING_STATUS(1)"), 32'h1);
      wr("RING_CTRL(1) disable", at("MAIN.RING_CTRL(1)"), 32'h0);
      rd_check("RING_STATUS(1) idle", at("MAIN.RING_STATUS(1)"), 32'h0);
      rd_check("RING_BASE_LO(1) unchanged", at("MAIN.RING_BASE_LO(1)"), 32'h0010_0000);
      rd_check("RING_SIZE(1) unchanged", at("MAIN.RING_SIZE(1)"), 32'd12);
      wr("RING_SIZE(1) when idle again", at("MAIN.RING_SIZE(1)"), 32'd7);
      wr("RING_BASE_LO(1) when idle again", at("MAIN.RING_BASE_LO(1)"), 32'h0);
      wr("RING_RD_PTR(1) when idle again", at("MAIN.RING_RD_PTR(1)"), 32'h0);

      // Every push for a bad channel is rejected at once and holds a status entry until it is
      // popped, so the push after 64 of them is refused.
      wr("CMD_STATUS_POP when empty", at("MAIN.CMD_STATUS_POP"), '0, RespSlverr);
      wr("CMD_INDEX_LO", at("MAIN.CMD_INDEX_LO"), 32'h0000_4000);
      wr("CMD_INDEX_HI", at("MAIN.CMD_INDEX_HI"), 32'h0000_0001);
      for (int k = 0; k < int'(StatusEntries); k++) begin
        wr("CMD_CTRL", at("MAIN.CMD_CTRL"), nen_map_cmd_ctrl(100, 32'h100 + k));
        wr($sformatf("CMD_PUSH %0d", k), at("MAIN.CMD_PUSH"), '0);
      end
      tick(20);
      rd_check("CMD_LEVEL with every entry reserved", at("MAIN.CMD_LEVEL"), nen_map_cmd_level(
               0, StatusEntries, StatusEntries));
      wr("CMD_PUSH with every entry reserved", at("MAIN.CMD_PUSH"), '0, RespSlverr);
      rd_check("CMD_STATUS head", at("MAIN.CMD_STATUS"), nen_map_cmd_status(
               nen_map_cmd_bad_channel(), 100, 32'h100));
      rd_check("CMD_STATUS_INDEX_LO head", at("MAIN.CMD_STATUS_INDEX_LO"), 32'h0000_4000);
      rd_check("CMD_STATUS_INDEX_HI head", at("MAIN.CMD_STATUS_INDEX_HI"), 32'h0000_0001);
      rd_check("INT_STATUS after rejections", at("MAIN.INT_STATUS"), nen_map_int_cmd());
      tick(3);
      check(irq[5:0] == '0, $sformatf("interrupt lines %b without enables", irq[5:0]));
      wr("INT_ENABLE", at("MAIN.INT_ENABLE"), nen_map_int_cmd());
      rd_check("INT_PENDING", at("MAIN.INT_PENDING"), nen_map_int_cmd());
      tick(3);
      check(irq[5:0] == 6'b000100, $sformatf("interrupt lines %b, expected line 2", irq[5:0]));
      wr("CMD_STATUS_POP", at("MAIN.CMD_STATUS_POP"), '0);
      wr("CMD_PUSH after a pop", at("MAIN.CMD_PUSH"), '0);
      for (int k = 1; k <= int'(StatusEntries); k++) begin
        rd_check($sformatf("CMD_STATUS %0d", k), at("MAIN.CMD_STATUS"), nen_map_cmd_status(
                 nen_map_cmd_bad_channel(), 100, 32'h100 + ((k < int'(StatusEntries)) ? k : k - 1)));
        wr($sformatf("CMD_STATUS_POP %0d", k), at("MAIN.CMD_STATUS_POP"), '0);
      end
      rd_check("CMD_STATUS when empty", at("MAIN.CMD_STATUS"), 32'h0);
      wr("CMD_STATUS_POP when empty again", at("MAIN.CMD_STATUS_POP"), '0, RespSlverr);
      tick(5);
      rd_check("CMD_LEVEL when empty", at("MAIN.CMD_LEVEL"), 32'h0);
      wr("INT_STATUS clear", at("MAIN.INT_STATUS"), '1);
      tick(3);
      check(irq[5:0] == '0, $sformatf("interrupt lines %b after the clear", irq[5:0]));
      rd_check("INT_PENDING after the clear", at("MAIN.INT_PENDING"), 32'h0);
      wr("INT_ENABLE off", at("MAIN.INT_ENABLE"), '0);
      wr("CMD_CTRL restore", at("MAIN.CMD_CTRL"), '0);
      wr("CMD_INDEX_LO restore", at("MAIN.CMD_INDEX_LO"), '0);
      wr("CMD_INDEX_HI restore", at("MAIN.CMD_INDEX_HI"), '0);
    endtask

    // ==========================================================================
    // CHANNEL BLOCK
    // ==========================================================================
    task automatic chan_block();
      logic [31:0] data;
      int count;
      int words[4] = '{0, 1, 2047, 4095};

      // refused commits and coefficient writes
      wr("CH_COMMIT channel 72", at("CHAN.CH_COMMIT"), nen_map_ch_commit(72, 0), RespSlverr);
      wr("CH_COMMIT channel 127", at("CHAN.CH_COMMIT"), nen_map_ch_commit(127, 1), RespSlverr);
      wr("CH_COMMIT action 3", at("CHAN.CH_COMMIT"), nen_map_ch_commit(5, 3), RespSlverr);
      wr("LOOP_WRITE channel 72", at("CHAN.LOOP_WRITE"), 32'd72, RespSlverr);
      wr("LOOP_WRITE channel 127", at("CHAN.LOOP_WRITE"), 32'd127, RespSlverr);
      rd_check("CH_COMMIT_STATUS after refused commits", at("CHAN.CH_COMMIT_STATUS"), 32'h0);
      rd_check("LOOP_STATUS after refused writes", at("CHAN.LOOP_STATUS"), 32'h0);
      rd_check("channel INT_STATUS after refused commits", at("CHAN.INT_STATUS"), 32'h0);

      // a stop commit raises the channel's generation and the commit interrupt
      wr("CH_COMMIT stop", at("CHAN.CH_COMMIT"), nen_map_ch_commit(5, nen_map_commit_stop()));
      count = 0;
      do begin
        rd("CH_COMMIT_STATUS", at("CHAN.CH_COMMIT_STATUS"), data);
        count++;
      end while (data[0] && count < 200);
      check(data == {8'b0, 8'd1, 1'b0, 7'd5, 8'b0}, $sformatf(
            "CH_COMMIT_STATUS after a stop of channel 5 reads %h", data));
      rd_check("channel INT_STATUS after a commit", at("CHAN.INT_STATUS"), nen_map_chan_int_commit());
      tick(3);
      check(irq[5:0] == '0, $sformatf("interrupt lines %b without enables", irq[5:0]));
      wr("channel INT_ENABLE", at("CHAN.INT_ENABLE"), nen_map_chan_int_commit());
      tick(3);
      check(irq[5:0] == 6'b001000, $sformatf("interrupt lines %b, expected line 3", irq[5:0]));
      rd_check("channel INT_PENDING", at("CHAN.INT_PENDING"), nen_map_chan_int_commit());
      wr("channel INT_STATUS clear", at("CHAN.INT_STATUS"), nen_map_chan_int_commit());
      tick(3);
      check(irq[5:0] == '0, $sformatf("interrupt lines %b after the clear", irq[5:0]));
      wr("channel INT_ENABLE off", at("CHAN.INT_ENABLE"), '0);

      // a coefficient write is taken by the loop engine
      wr("LOOP_WRITE", at("CHAN.LOOP_WRITE"), 32'd9);
      count = 0;
      do begin
        rd("LOOP_STATUS", at("CHAN.LOOP_STATUS"), data);
        count++;
      end while (data[0] && count < 200);
      check(data == {17'b0, 7'd9, 7'b0, 1'b0}, $sformatf(
            "LOOP_STATUS after a write for 9 reads %h", data));

      // front-end commit and clear with the band held in reset
      wr("FE_COMMIT(0) settings", at("CHAN.FE_COMMIT(0)"), 32'h1);
      wr("FE_COMMIT(1) clear", at("CHAN.FE_COMMIT(1)"), 32'h2);
      rd_check("BAND_STATUS(0) settings pending", at("CHAN.BAND_STATUS(0)"), 32'h4);

      // memory-code window, the first and the last word
      foreach (words[k]) begin
        int w = words[k];
        wr("code window low half", nen_map_code_lo(w), 32'h5a00_0000 + w);
        wr("code window high half", nen_map_code_hi(w), 32'ha500_0000 + w);
      end
      foreach (words[k]) begin
        int w = words[k];
        rd_check($sformatf("code word %0d high half", w), nen_map_code_hi(w), 32'ha500_0000 + w);
        rd_check($sformatf("code word %0d low half", w), nen_map_code_lo(w), 32'h5a00_0000 + w);
      end
    endtask

    // ==========================================================================
    // ACQUISITION BLOCK
    // ==========================================================================
    task automatic stage_job(int unsigned tag, int unsigned log2_points, int unsigned coherent,
                             int unsigned bin_count, int unsigned length, int unsigned start_chip);
      wr("JOB_CTRL", at("ACQ.JOB_CTRL"), nen_map_acq_job(
         tag, 0, nen_map_acq_capture_named(), log2_points, coherent, 1));
      wr("JOB_BLOCK_LO", at("ACQ.JOB_BLOCK_LO"), 32'h1000_0000);
      wr("RESAMPLE_STEP", at("ACQ.RESAMPLE_STEP"), 32'h5555_5555);
      wr("CODE_STEP", at("ACQ.CODE_STEP"), 32'h8000_0000);
      wr("SEARCH", at("ACQ.SEARCH"), nen_map_acq_search(bin_count, 32'h0300));
      wr("CODE_LENGTH", at("ACQ.CODE_LENGTH"), nen_map_acq_code_length(length));
      wr("START_CHIP", at("ACQ.START_CHIP"), start_chip);
    endtask

    // Jobs for a block far ahead wait for it while both bands are held in reset, so the queue fills.
    task automatic acq_block();
      logic [31:0] data;
      int count;
      int unsigned depth = nen_map_acq_queue_depth();

      wr("PUSH of the reset staging", at("ACQ.PUSH"), '0, RespSlverr);
      stage_job(32'h31, 10, 1, 0, 1023, 0);
      wr("PUSH with no Doppler bin", at("ACQ.PUSH"), '0, RespSlverr);
      stage_job(32'h32, 13, 32, 1, 1023, 0);
      wr("PUSH past the snapshot", at("ACQ.PUSH"), '0, RespSlverr);
      stage_job(32'h33, 10, 1, 1, 1023, 1023);
      wr("PUSH with the start chip past the code", at("ACQ.PUSH"), '0, RespSlverr);
      rd_check("acquisition STATUS after refused pushes", at("ACQ.STATUS"), 32'h0);

      stage_job(32'h40, 10, 1, 1, 1023, 0);
      wr("PUSH of a legal job", at("ACQ.PUSH"), '0);
      count = 0;
      do begin
        rd("acquisition STATUS", at("ACQ.STATUS"), data);
        count++;
      end while (data != nen_map_acq_status(
          0, 1, nen_map_acq_waiting(), 32'h40
      ) && count < 50);
      check(data == nen_map_acq_status(0, 1, nen_map_acq_waiting(), 32'h40), $sformatf(
            "acquisition STATUS with one job waiting reads %h", data));
      for (int k = 1; k <= int'(depth); k++) begin
        wr("JOB_CTRL", at("ACQ.JOB_CTRL"), nen_map_acq_job(
           32'h40 + k, 0, nen_map_acq_capture_named(), 10, 1, 1));
        wr($sformatf("PUSH of queued job %0d", k), at("ACQ.PUSH"), '0);
      end
      rd_check("acquisition STATUS with a full queue", at("ACQ.STATUS"), nen_map_acq_status(
               depth, 1, nen_map_acq_waiting(), 32'h40));
      wr("PUSH into a full queue", at("ACQ.PUSH"), '0, RespSlverr);
      rd_check("JOBS_DONE", at("ACQ.JOBS_DONE"), 32'h0);
      rd_check("acquisition IRQ_STATUS", at("ACQ.IRQ_STATUS"), 32'h0);
    endtask

    // ==========================================================================
    // TRACKING BLOCK
    // ==========================================================================
    task automatic track_block();
      wr("RECORD_BITS of 0", at("TRACK.RECORD_BITS"), 32'd0, RespSlverr);
      wr("RECORD_BITS of 65", at("TRACK.RECORD_BITS"), 32'd65, RespSlverr);
      wr("RECORD_BITS of 64", at("TRACK.RECORD_BITS"), 32'd64);
      rd_check("RECORD_BITS", at("TRACK.RECORD_BITS"), 32'd64);
      wr("RECORD_BITS of 1", at("TRACK.RECORD_BITS"), 32'd1);
      rd_check("RECORD_BITS", at("TRACK.RECORD_BITS"), 32'd1);
      wr("RECORD_BITS restore", at("TRACK.RECORD_BITS"), nen_map_reset(find(at("TRACK.RECORD_BITS"))
         ));
      for (int c = 0; c < 72; c += 71) begin
        string name = $sformatf("TRACK.CHAN_CFG(%0d)", c);
        wr({name, " bit period 21"}, at(name), 32'h0000_0015, RespSlverr);
        wr({name, " window 13"}, at(name), 32'h0000_0d00, RespSlverr);
        wr({name, " largest legal"}, at(name), 32'h0000_0c14);
        rd_check(name, at(name), 32'h0000_0c14);
        wr({name, " smallest legal"}, at(name), 32'h0);
        rd_check(name, at(name), 32'h0);
        wr({name, " restore"}, at(name), nen_map_reset(find(at(name))));
      end
    endtask

    // ==========================================================================
    // CORE RESET
    // ==========================================================================
    // Every RW register away from its reset value, then a core reset alone with the bands still
    // held. A read raised in the first cycle after the reset is answered, and every register reads
    // its reset value again.
    task automatic core_reset();
      logic [31:0] data;
      int unsigned delay;
      for (int i = 0; i < nen_map_count(); i++) begin
        string name = nen_map_name(i);
        logic [31:0] value;
        if (nen_map_access(i) != AccessRw || starts(name, "MAIN.RING_CTRL")) continue;
        value = legal_random(name, nen_map_mask(i));
        for (int k = 0; k < 4 && (value & nen_map_mask(i)) == nen_map_reset(i); k++) begin
          value = legal_random(name, nen_map_mask(i));
        end
        wr({name, " before the reset"}, nen_map_address(i), value & nen_map_mask(i));
      end
      // the rings are enabled last, because their settings are refused while enabled
      for (int r = 0; r < 4; r++)
        wr("RING_CTRL before the reset", at($sformatf("MAIN.RING_CTRL(%0d)", r)), 32'h1);
      @(posedge clk);
      #1ps rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        check(
            !axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready && !axil_rsp.b_valid &&
                  !axil_rsp.r_valid && irq[5:0] == '0,
            "slave or interrupt active in reset");
      end
      repeat (10) @(posedge clk);
      #1ps rst_n = 1'b1;
      delay = u_host.delay_max;
      u_host.delay_max = 0;
      rd_check("ID read in the first cycle after the reset", at("MAIN.ID"), nen_map_reset(
               find(at("MAIN.ID"))));
      u_host.delay_max = delay;
      reset_values();
    endtask

    // ==========================================================================
    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    // The acquisition and tracking interrupt enables are only set during the walk, with no status
    // bit set, so lines 4 and 5 stay low throughout.
    bit high_line_seen = 1'b0;

    initial begin
      wait (scenario == ScenarioRegsMap);
      forever begin
        @(posedge clk);
        if (rst_n && cycle > 10 && irq[5:4] != 2'b00 && !high_line_seen) begin
          high_line_seen = 1'b1;
          failed.push_back($sformatf("interrupt line 4 or 5 raised at cycle %0d", cycle));
        end
      end
    end

    // Both register blocks alone, on a clock of their own, run alongside the walk through the top.
    logic blocks_start = 1'b0;
    logic blocks_done;
    longint unsigned block_checks;

    regs_block_check u_blocks (
        .start_i (blocks_start),
        .done_o  (blocks_done),
        .checks_o(block_checks)
    );

    // The bands stay in reset with their clocks running, so every status reads as in an idle block.
    task automatic run_regs_map();
      int count;
      watchdog_cycles = WatchdogCycles;
      blocks_start = 1'b1;
      u_host.fatal_on_mismatch = 1'b0;
      u_host.delay_max = 1;
      core_up();

      count = nen_map_count();
      if (count < 480) $fatal(1, "regs_top: the headers list only %0d registers", count);

      reset_values();
      access_types();
      address_scan();
      misaligned("MAIN.TIME_RATE", 32'h2000_0123);
      misaligned("CHAN.CH_CARR_STEP", 32'h1234_5678);
      misaligned("ACQ.MIX_STEP", 32'hfedc_ba98);
      misaligned("TRACK.LOCK_THRESHOLD", 32'h3000_1b00);
      main_block();
      chan_block();
      track_block();
      acq_block();
      core_reset();

      $display("regs_top: %0d registers of the four headers, %0d checks, %0d failed, %0d cycles",
               count, checks, failed.size(), cycle);
      wait (blocks_done);
      if (failed.size() != 0) begin
        foreach (failed[k]) $display("regs_map: failed at the top: %s", failed[k]);
        $fatal(1, "%0d register checks failed through the top's slave", failed.size());
      end
      if (checks + block_checks < 4000) $fatal(1, "too few checks: %0d", checks + block_checks);
      tb_top.checks += checks + int'(block_checks);
    endtask

    initial begin
      wait (scenario == ScenarioRegsMap);
      run_regs_map();
      finish_scenario();
    end
  end
