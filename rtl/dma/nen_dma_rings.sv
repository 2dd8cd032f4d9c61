// Record intake, per-ring staging and the write-only AXI4 master that fills the host rings.
module nen_dma_rings
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type axi_req_t = nen_pkg::axi_req_t,
    parameter type axi_rsp_t = nen_pkg::axi_rsp_t,
    parameter int unsigned STAGE_RECORDS = 16,  // staged records per ring
    localparam int unsigned Rings = CFG.record_rings,
    localparam int unsigned RecordPorts = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources
    input logic dump_valid_i,  // never held
    input dump_t dump_i,
    input logic [RecordPorts-1:0] rec_valid_i,  // measurement, event, acquisition, bits
    output logic [RecordPorts-1:0] rec_ready_o,
    input record_t rec_i[RecordPorts],

    // Rings
    input  ring_cfg_t    ring_cfg_i   [Rings],
    output ring_status_t ring_status_o[Rings],

    // AXI4 write master
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  localparam int unsigned RingWidth = $clog2(Rings);
  localparam int unsigned SlotWidth = $clog2(STAGE_RECORDS);
  localparam int unsigned SlotPtrWidth = SlotWidth + 1;
  localparam int unsigned StageWords = Rings * STAGE_RECORDS;
  localparam int unsigned StageAddrWidth = RingWidth + SlotWidth;
  localparam int unsigned BurstRecords = CFG.axi_max_burst / RecordBeats;
  localparam int unsigned BurstWidth = $clog2(BurstRecords + 1);
  localparam int unsigned Outstanding = CFG.axi_outstanding;
  localparam int unsigned OutstandingWidth = $clog2(Outstanding + 1);
  localparam int unsigned BeatWidth = $clog2(RecordBeats);
  localparam int unsigned ChannelsPerBand = CFG.lanes_per_band * CFG.contexts_per_lane;
  localparam int unsigned RecordBytes = 1 << RecordBytesLog2;
  localparam int unsigned PageRecordsWidth = 12 - RecordBytesLog2;  // records in a 4 KB page

  typedef logic [RingWidth-1:0] ring_t;
  typedef logic [SlotPtrWidth-1:0] slot_ptr_t;
  typedef logic [RingPtrWidth-1:0] offset_t;
  typedef logic [BurstWidth-1:0] burst_t;

  // source port to ring
  function automatic ring_t port_ring(int unsigned port);
    case (port)
      0: return ring_t'(RingMeasurement);
      1: return ring_t'(RingMeasurement);
      2: return ring_t'(RingAcquisition);
      default: return ring_t'(RingBits);
    endcase
  endfunction

  function automatic offset_t size_mask(logic [RingSizeLog2Width-1:0] size_log2);
    logic [RingSizeLog2Width-1:0] bounded;
    bounded = (size_log2 < RingSizeLog2Width'(RingSizeLog2Min)) ?
        RingSizeLog2Width'(RingSizeLog2Min) : size_log2;
    return ~(offset_t'('1) << bounded);
  endfunction

  // ==========================================================================
  // RING STATE
  // ==========================================================================
  ring_state_e state_q[Rings];
  axi_resp_e error_q[Rings];
  offset_t alloc_next_q[Rings];  // host offset after the next record to allocate
  offset_t issue_q[Rings];  // next host offset to burst
  offset_t wr_ptr_q[Rings];  // published
  logic [15:0] seq_q[Rings];
  logic [31:0] dropped_q[Rings];
  slot_ptr_t tail_q[Rings];  // next slot to write
  slot_ptr_t issue_slot_q[Rings];  // next slot to burst
  slot_ptr_t head_q[Rings];  // oldest slot still to be read
  offset_t mask[Rings];
  offset_t rd_ptr[Rings];
  logic [Rings-1:0] busy;
  logic [Rings-1:0] host_full;
  logic [Rings-1:0] stage_full;
  logic [Rings-1:0] halting;
  logic [Rings-1:0] enabling;

  // per-ring B queue of burst lengths
  logic [Rings-1:0] bq_push;
  logic [Rings-1:0] bq_pop;
  logic [Rings-1:0] bq_valid;
  logic [Rings-1:0] bq_ready;
  burst_t bq_len[Rings];
  logic [OutstandingWidth-1:0] bq_count[Rings];

  for (genvar r = 0; r < Rings; r++) begin : g_ring_flags
    assign mask[r] = size_mask(ring_cfg_i[r].size_log2);
    assign rd_ptr[r] = ring_cfg_i[r].rd_ptr & mask[r] & ~offset_t'(RecordBytes - 1);
    assign busy[r] = (tail_q[r] != head_q[r]) || (bq_count[r] != '0);
    assign host_full[r] = (alloc_next_q[r] == rd_ptr[r]);
    assign stage_full[r] = (slot_ptr_t'(tail_q[r] - head_q[r]) == slot_ptr_t'(STAGE_RECORDS));
    assign enabling[r] = (state_q[r] == RingIdle) && ring_cfg_i[r].enable && !busy[r];
  end

  // ==========================================================================
  // INTAKE
  // ==========================================================================
  // The dump port wins every cycle it is valid, so it is never held. The
  // record ports share the remaining cycles round-robin.
  logic [RecordPorts-1:0] port_grant;
  logic [$clog2(RecordPorts)-1:0] port_index;
  logic take;
  ring_t take_ring;
  record_t take_record;
  logic take_stage;
  logic take_drop;
  logic take_count;

  // ready stays low until the first cycle after reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // A record port waits while the staging area of its running ring is full, so a burst of records
  // (an epoch set) is paced by the AXI master instead of dropped. Dumps are never held.
  logic [RecordPorts-1:0] port_held;

  for (genvar p = 0; p < RecordPorts; p++) begin : g_port_held
    assign port_held[p] = stage_full[port_ring(p)] && (state_q[port_ring(p)] == RingRunning);
  end

  nen_arb_rr #(
      .N(RecordPorts)
  ) u_port_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        ((dump_valid_i || !live_q) ? '0 : (rec_valid_i & ~port_held)),
      .grant_o      (port_grant),
      .grant_index_o(port_index)
  );

  assign rec_ready_o = live_q ? port_grant : '0;

  // The record has no room for the code epoch, which software follows from the
  // dump count and its own configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t dump_record(dump_t dump);
    rec_header_t header;
    record_t record;
    header                = '0;
    header.kind           = RecDump;
    header.source         = 8'(dump.channel);
    header.index          = dump.index;
    header.flags.valid    = dump.flags.valid;
    header.flags.gap      = dump.flags.gap;
    header.flags.overflow = dump.flags.overflow;
    header.flags.overrun  = dump.flags.overrun;
    header.flags.blanked  = dump.flags.blanked;
    header.flags.band_gen = dump.flags.band_gen;
    header.flags.band     = (32'(dump.channel) >= ChannelsPerBand);
    header.flags.spare    = dump.mode;
    header.flags.reserved = {dump.generation, dump.dump_count[7:0]};
    record[0]             = beat_t'(header);
    for (int t = 0; t < Taps; t++) begin
      record[1+t/2][64*(t%2)+:64] = {dump.acc[t].q, dump.acc[t].i};
    end
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rec_header_t header;
    take = live_q && (dump_valid_i || (port_grant != '0));
    if (dump_valid_i) begin
      take_ring   = ring_t'(RingDump);
      take_record = dump_record(dump_i);
    end else begin
      take_ring   = port_ring(32'(port_index));
      take_record = rec_i[port_index];
    end
    header = rec_header_t'(take_record[0]);
    header.seq_num = seq_q[take_ring];
    take_record[0] = beat_t'(header);

    take_stage = take && (state_q[take_ring] == RingRunning) && !halting[take_ring] &&
        !host_full[take_ring] && !stage_full[take_ring];
    take_count = take && (state_q[take_ring] != RingIdle);
    take_drop = take_count && !take_stage;
  end

  // staging RAM, one bank per beat so a whole record is written in one cycle
  logic [StageAddrWidth-1:0] stage_waddr;
  logic [StageAddrWidth-1:0] stage_raddr;
  logic [RecordBeats-1:0] stage_re;
  beat_t stage_rdata[RecordBeats];

  assign stage_waddr = {take_ring, tail_q[take_ring][SlotWidth-1:0]};

  // A taken record is written one cycle later from a register, because the RAM wrapper loads its
  // macro inputs on the falling edge and the record comes through the intake arbitration. The
  // W stream reads a record several cycles after its take, through the burst selection.
  logic stage_write_q;
  logic [StageAddrWidth-1:0] stage_waddr_q;
  record_t stage_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= 1'b0;
    end else begin
      stage_write_q <= take_stage;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_stage) begin
      stage_waddr_q <= stage_waddr;
      stage_wdata_q <= take_record;
    end
  end

  for (genvar b = 0; b < RecordBeats; b++) begin : g_bank
    nen_ram_1r1w #(
        .WORDS (StageWords),
        .data_t(beat_t)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (stage_write_q),
        .waddr_i(stage_waddr_q),
        .wdata_i(stage_wdata_q[b]),
        .re_i   (stage_re[b]),
        .raddr_i(stage_raddr),
        .rdata_o(stage_rdata[b])
    );
  end

  // ==========================================================================
  // BURST SELECTION
  // ==========================================================================
  // Each ring's next burst is formed one cycle ahead from its own state. A ring
  // that issued in the previous cycle waits one cycle for fresh values.
  burst_t cand_len_q[Rings];
  offset_t cand_addr_low_q[Rings];
  logic cand_carry_q[Rings];
  logic [Rings-1:0] cand_valid_q;
  logic [Rings-1:0] issued_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic pend_valid_q;
  ring_t pend_ring_q;
  burst_t pend_len_q;
  offset_t pend_addr_low_q;
  logic pend_carry_q;
  logic [SlotWidth-1:0] pend_slot_q;
  logic aw_valid_q;
  logic [AxiAddrWidth-1:0] aw_addr_q;
  ring_t aw_ring_q;
  burst_t aw_len_q;
  logic [SlotWidth-1:0] aw_slot_q;
  logic aw_fire;
  logic [Rings-1:0] eligible;
  logic [Rings-1:0] ring_grant;
  logic [RingWidth-1:0] ring_grant_index;
  logic issue;
  ring_t issue_ring;

  for (genvar r = 0; r < Rings; r++) begin : g_candidate
    slot_ptr_t unissued;
    logic [PageRecordsWidth-1:0] page_record;
    logic [PageRecordsWidth:0] to_page;
    offset_t to_end;
    burst_t length;
    logic [RingPtrWidth:0] addr_low;

    assign unissued = slot_ptr_t'(tail_q[r] - issue_slot_q[r]);
    assign addr_low = {1'b0, ring_cfg_i[r].base[RingPtrWidth-1:0]} + {1'b0, issue_q[r]};
    assign page_record = addr_low[11:RecordBytesLog2];
    assign to_page = (PageRecordsWidth + 1)'(1 << PageRecordsWidth) - {1'b0, page_record};
    assign to_end = ((mask[r] - issue_q[r]) >> RecordBytesLog2) + 1'b1;

    always_comb begin
      length = burst_t'(BurstRecords);
      if (32'(unissued) < 32'(length)) length = burst_t'(unissued);
      if (32'(to_page) < 32'(length)) length = burst_t'(to_page);
      if (32'(to_end) < 32'(length)) length = burst_t'(to_end);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_len_q[r]      <= '0;
        cand_addr_low_q[r] <= '0;
        cand_carry_q[r]    <= 1'b0;
        cand_valid_q[r]    <= 1'b0;
      end else begin
        cand_len_q[r]      <= length;
        cand_addr_low_q[r] <= addr_low[RingPtrWidth-1:0];
        cand_carry_q[r]    <= addr_low[RingPtrWidth];
        cand_valid_q[r]    <= (unissued != '0) && (state_q[r] != RingHalted) && !enabling[r];
      end
    end

    assign eligible[r] = cand_valid_q[r] && !issued_q[r] && (state_q[r] != RingHalted) &&
        !halting[r];
  end

  nen_arb_rr #(
      .N(Rings)
  ) u_ring_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i((!pend_valid_q && (outstanding_q != OutstandingWidth'(Outstanding))) ? eligible : '0),
      .grant_o(ring_grant),
      .grant_index_o(ring_grant_index)
  );

  assign issue = (ring_grant != '0);
  assign issue_ring = ring_grant_index;
  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q        <= '0;
      pend_valid_q    <= 1'b0;
      pend_ring_q     <= '0;
      pend_len_q      <= '0;
      pend_addr_low_q <= '0;
      pend_carry_q    <= 1'b0;
      pend_slot_q     <= '0;
      aw_valid_q      <= 1'b0;
      aw_addr_q       <= '0;
      aw_ring_q       <= '0;
      aw_len_q        <= '0;
      aw_slot_q       <= '0;
    end else begin
      issued_q <= ring_grant;
      if (issue) begin
        pend_valid_q    <= 1'b1;
        pend_ring_q     <= issue_ring;
        pend_len_q      <= cand_len_q[issue_ring];
        pend_addr_low_q <= cand_addr_low_q[issue_ring];
        pend_carry_q    <= cand_carry_q[issue_ring];
        pend_slot_q     <= issue_slot_q[issue_ring][SlotWidth-1:0];
      end else if (pend_valid_q && (!aw_valid_q || aw_fire)) begin
        pend_valid_q <= 1'b0;
      end

      // high address word one stage later
      if (pend_valid_q && (!aw_valid_q || aw_fire)) begin
        aw_valid_q <= 1'b1;
        aw_ring_q <= pend_ring_q;
        aw_len_q <= pend_len_q;
        aw_slot_q <= pend_slot_q;
        aw_addr_q <= {
          ring_cfg_i[pend_ring_q].base[AxiAddrWidth-1:RingPtrWidth] +
                       (AxiAddrWidth - RingPtrWidth)'(pend_carry_q),
          pend_addr_low_q
        };
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // W STREAM
  // ==========================================================================
  typedef struct packed {
    ring_t                ring;
    burst_t               len;
    logic [SlotWidth-1:0] slot;
  } wq_entry_t;

  typedef struct packed {
    beat_t data;
    logic  last;
  } w_beat_t;

  wq_entry_t wq_in;
  wq_entry_t wq_head;
  logic wq_ready;
  logic wq_valid;
  logic wq_pop;
  logic [$clog2(Outstanding+1)-1:0] wq_count;
  logic [BeatWidth-1:0] beat_q;
  burst_t record_q;  // record of the head burst being read
  logic read_q;
  logic read_last_q;
  logic [BeatWidth-1:0] read_beat_q;
  logic read;
  logic read_last;
  logic [1:0] skid_count;
  logic skid_ready;
  logic w_valid;
  w_beat_t w_beat;
  w_beat_t skid_in;
  logic w_fire;
  logic free;
  ring_t free_ring;

  assign wq_in = '{ring: aw_ring_q, len: aw_len_q, slot: aw_slot_q};

  nen_fifo_sync #(
      .data_t(wq_entry_t),
      .DEPTH (Outstanding)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_fire),
      .in_ready_o (wq_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o (wq_head),
      .count_o    (wq_count)
  );

  // one beat read per cycle while the skid buffer has room for it
  assign w_fire = w_valid && axi_rsp_i.w_ready;
  assign read = wq_valid && ((32'(skid_count) + 32'(read_q) - 32'(w_fire)) < 2);
  assign read_last = (beat_q == BeatWidth'(RecordBeats - 1)) &&
      (record_q == burst_t'(wq_head.len - 1'b1));
  assign wq_pop = read && read_last;
  assign free = read && (beat_q == BeatWidth'(RecordBeats - 1));
  assign free_ring = wq_head.ring;
  assign stage_raddr = {wq_head.ring, SlotWidth'(wq_head.slot + SlotWidth'(record_q))};

  // The staging RAM reads the head beat in every cycle a burst is queued, whether or not the skid
  // buffer takes it, so its read enables come from registers and not from the W ready of
  // axi_rsp_i. Only a taken read moves the beat and record counters.
  for (genvar b = 0; b < RecordBeats; b++) begin : g_bank_read
    assign stage_re[b] = wq_valid && (beat_q == BeatWidth'(b));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      record_q    <= '0;
      read_q      <= 1'b0;
      read_last_q <= 1'b0;
      read_beat_q <= '0;
    end else begin
      read_q      <= read;
      read_last_q <= read_last;
      read_beat_q <= beat_q;
      if (read) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == BeatWidth'(RecordBeats - 1)) begin
          record_q <= read_last ? '0 : record_q + 1'b1;
        end
      end
    end
  end

  assign skid_in = '{data: stage_rdata[read_beat_q], last: read_last_q};

  nen_fifo_sync #(
      .data_t(w_beat_t),
      .DEPTH (2)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_q),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(w_valid),
      .out_ready_i(axi_rsp_i.w_ready),
      .out_data_o (w_beat),
      .count_o    (skid_count)
  );

  // ==========================================================================
  // B RESPONSES
  // ==========================================================================
  logic  b_ready_q;
  logic  b_fire;
  ring_t b_ring;
  logic  b_okay;

  assign b_fire = b_ready_q && axi_rsp_i.b_valid;
  assign b_ring = ring_t'(axi_rsp_i.b_id);
  assign b_okay = (axi_rsp_i.b_resp == RespOkay) || (axi_rsp_i.b_resp == RespExokay);

  for (genvar r = 0; r < Rings; r++) begin : g_bq
    assign bq_push[r] = issue && (issue_ring == ring_t'(r));
    assign bq_pop[r]  = b_fire && (b_ring == ring_t'(r));
    assign halting[r] = bq_pop[r] && !b_okay && (state_q[r] != RingHalted);

    nen_fifo_sync #(
        .data_t(burst_t),
        .DEPTH (Outstanding)
    ) u_bq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (bq_push[r]),
        .in_ready_o (bq_ready[r]),
        .in_data_i  (cand_len_q[r]),
        .out_valid_o(bq_valid[r]),
        .out_ready_i(bq_pop[r]),
        .out_data_o (bq_len[r]),
        .count_o    (bq_count[r])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q     <= 1'b0;
      outstanding_q <= '0;
    end else begin
      b_ready_q <= 1'b1;
      if (issue && !b_fire) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_fire && !issue) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // RING UPDATE
  // ==========================================================================
  logic [Rings-1:0] written;
  logic [Rings-1:0] dropping;

  for (genvar r = 0; r < Rings; r++) begin : g_update
    logic staging;
    logic counting;
    logic issuing;
    logic freeing;
    offset_t issue_bytes;
    offset_t publish_bytes;
    offset_t unpublished;

    assign staging = take_stage && (take_ring == ring_t'(r));
    assign counting = take_drop && (take_ring == ring_t'(r));
    assign issuing = issue && (issue_ring == ring_t'(r));
    assign freeing = free && (free_ring == ring_t'(r));
    assign issue_bytes = offset_t'(cand_len_q[r]) << RecordBytesLog2;
    assign publish_bytes = offset_t'(bq_len[r]) << RecordBytesLog2;
    assign written[r] = bq_pop[r] && b_okay && (state_q[r] != RingHalted);
    assign unpublished = ((alloc_next_q[r] - offset_t'(RecordBytes) - wr_ptr_q[r]) & mask[r]) >>
        RecordBytesLog2;
    assign dropping[r] = counting || halting[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[r]      <= RingIdle;
        error_q[r]      <= RespOkay;
        alloc_next_q[r] <= offset_t'(RecordBytes);
        issue_q[r]      <= '0;
        wr_ptr_q[r]     <= '0;
        seq_q[r]        <= '0;
        dropped_q[r]    <= '0;
        tail_q[r]       <= '0;
        issue_slot_q[r] <= '0;
        head_q[r]       <= '0;
      end else begin
        // state
        if (halting[r]) begin
          state_q[r] <= RingHalted;
          error_q[r] <= axi_rsp_i.b_resp;
        end else if (enabling[r]) begin
          state_q[r] <= RingRunning;
        end else if (!ring_cfg_i[r].enable) begin
          state_q[r] <= RingIdle;
        end

        // intake
        if (enabling[r]) begin
          alloc_next_q[r] <= offset_t'(RecordBytes);
          issue_q[r]      <= '0;
          wr_ptr_q[r]     <= '0;
          seq_q[r]        <= '0;
          dropped_q[r]    <= '0;
          error_q[r]      <= RespOkay;
        end else begin
          if (staging || counting) begin
            seq_q[r] <= seq_q[r] + 1'b1;
          end
          if (staging) begin
            alloc_next_q[r] <= (alloc_next_q[r] + offset_t'(RecordBytes)) & mask[r];
            tail_q[r]       <= tail_q[r] + 1'b1;
          end
          if (issuing) begin
            issue_q[r]      <= (issue_q[r] + issue_bytes) & mask[r];
            issue_slot_q[r] <= issue_slot_q[r] + slot_ptr_t'(cand_len_q[r]);
          end
          if (written[r]) begin
            wr_ptr_q[r] <= (wr_ptr_q[r] + publish_bytes) & mask[r];
          end

          // A halt discards the records not yet in a burst, and every record
          // not yet published counts as dropped. The host pointer is frozen,
          // so their allocation is not returned.
          if (halting[r]) begin
            tail_q[r] <= issue_slot_q[r];
            dropped_q[r] <= dropped_q[r] + 32'(unpublished) + 32'(counting);
          end else if (counting) begin
            dropped_q[r] <= dropped_q[r] + 1'b1;
          end
        end
        if (freeing) begin
          head_q[r] <= head_q[r] + 1'b1;
        end
      end
    end

    always_comb begin
      ring_status_o[r]         = '0;
      ring_status_o[r].state   = state_q[r];
      ring_status_o[r].busy    = busy[r];
      ring_status_o[r].error   = error_q[r];
      ring_status_o[r].wr_ptr  = wr_ptr_q[r];
      ring_status_o[r].seq_num = seq_q[r];
      ring_status_o[r].dropped = dropped_q[r];
      ring_status_o[r].written = written[r];
      ring_status_o[r].drop    = dropping[r];
      ring_status_o[r].halt    = halting[r];
    end
  end

  // ==========================================================================
  // AXI4 MASTER
  // ==========================================================================
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_id    = AxiIdWidth'(aw_ring_q);
    axi_req_o.aw_addr  = aw_addr_q;
    axi_req_o.aw_len   = 8'((32'(aw_len_q) * RecordBeats) - 1);
    axi_req_o.aw_size  = 3'd4;  // 16 bytes
    axi_req_o.aw_burst = 2'b01;  // INCR
    axi_req_o.aw_cache = 4'b0011;
    axi_req_o.aw_prot  = 3'b010;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w_data   = w_beat.data;
    axi_req_o.w_strb   = '1;
    axi_req_o.w_last   = w_beat.last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready_q;
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    if ((STAGE_RECORDS & (STAGE_RECORDS - 1)) != 0 || (Rings & (Rings - 1)) != 0 ||
        Rings < 2 || BurstRecords < 1) begin
      $fatal(1, "nen_dma_rings: rings and staging depth must be powers of two");
    end
  end

  StageWriteAhead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_write_q && (stage_re != '0) |-> stage_raddr != stage_waddr_q);

  AwHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      {axi_req_o.aw_addr, axi_req_o.aw_len, axi_req_o.aw_id}
  ));

  WHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      {axi_req_o.w_data, axi_req_o.w_last}
  ));

  BurstWithinPage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> 32'(axi_req_o.aw_addr[11:0]) + 16 * (32'(axi_req_o.aw_len) + 1) <= 4096);

  BurstLength :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> 32'(axi_req_o.aw_len) < CFG.axi_max_burst && axi_req_o.aw_addr[5:0] == '0);

  OutstandingBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= Outstanding);

  WriteQueueNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> wq_ready);

  ResponseQueueNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> bq_ready[issue_ring]);

  WriteQueueBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wq_count) <= 32'(outstanding_q));

  SkidNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> skid_ready);

  SkidWithReadBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(skid_count) + 32'(read_q) <= 2);

  StageReadEnabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> stage_re[beat_q]);

  DumpNeverHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_valid_i |-> rec_ready_o == '0);

  for (genvar r = 0; r < Rings; r++) begin : g_ring_assert
    ResponseExpected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bq_pop[r] |-> bq_valid[r]);

    StagingBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(slot_ptr_t'(tail_q[r] - head_q[r])) <= STAGE_RECORDS);

    IssueBetween :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(slot_ptr_t'(issue_slot_q[r] - head_q[r])) <= 32'(slot_ptr_t'(tail_q[r] - head_q[r])));
  end

  // COVER POINTS
  CoverRingFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take && state_q[take_ring] == RingRunning && !halting[take_ring] && host_full[take_ring]);

  CoverErrorResponse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && !b_okay);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
