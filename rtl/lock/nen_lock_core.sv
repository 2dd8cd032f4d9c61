// Lock detection pipeline: per-channel state in a RAM, read, updated and written back for one dump per cycle.
module nen_lock_core
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type dump_t = nen_pkg::dump_t,
    parameter type record_t = nen_pkg::record_t,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           dump_valid_i,
    output logic           dump_ready_o,
    input  dump_t          dump_i,
    input  lock_chan_cfg_t chan_cfg_i    [Channels],
    input  lock_cfg_t      cfg_i,
    output logic           rec_valid_o,
    input  logic           rec_ready_i,
    output record_t        rec_o,
    output logic           result_valid_o,
    output lock_result_t   result_o
);

  localparam int unsigned RecordDepth = Channels;  // one record at most per dump
  localparam int unsigned CreditWidth = $clog2(RecordDepth + 1);
  localparam int unsigned BandChannels = CFG.lanes_per_band * CFG.contexts_per_lane;
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);

  typedef logic [ChannelIndexWidth-1:0] index_t;

  // CREDITS
  // Every dump reserves a place in the record queue when it is taken and gives it back when it
  // leaves without a record or its record is taken, so the queue can never overflow.
  logic active_q;
  logic [CreditWidth-1:0] credits_q;
  logic accept;
  logic release_pass;
  logic release_pop;
  lock_chan_cfg_t chan_cfg;

  assign dump_ready_o = active_q && (credits_q < CreditWidth'(RecordDepth));
  assign accept = dump_valid_i && dump_ready_o;
  assign chan_cfg = chan_cfg_i[index_t'(dump_i.channel)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      credits_q <= '0;
    end else begin
      active_q <= 1'b1;
      credits_q <= credits_q + CreditWidth'(accept) - CreditWidth'(release_pass) -
          CreditWidth'(release_pop);
    end
  end

  // FRONT STAGES
  logic read_valid;
  channel_t read_channel;
  logic term_valid;
  lock_term_t term;

  nen_lock_front u_front (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (accept),
      .dump_i        (dump_i),
      .chan_cfg_i    (chan_cfg),
      .slip_shift_i  (cfg_i.slip_shift),
      .read_valid_o  (read_valid),
      .read_channel_o(read_channel),
      .term_valid_o  (term_valid),
      .term_o        (term)
  );

  // STATE RAM AND BYPASS
  // The RAM returns the word as it was before the write of the cycle of the read, so the two
  // updates still ahead of a dump are taken from the write stage and the one after it.
  logic [Channels-1:0] known_q;
  logic known_read_q;
  lock_state_t read_state;
  logic write_valid_q;
  channel_t write_channel_q;
  lock_state_t write_state_q;
  logic late_valid_q;
  channel_t late_channel_q;
  lock_state_t late_state_q;
  logic hit_write;
  logic hit_late;
  lock_state_t state;
  logic known;

  nen_ram_1r1w #(
      .WORDS (Channels),
      .data_t(lock_state_t)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_valid_q),
      .waddr_i(index_t'(write_channel_q)),
      .wdata_i(write_state_q),
      .re_i   (read_valid),
      .raddr_i(index_t'(read_channel)),
      .rdata_o(read_state)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q      <= '0;
      known_read_q <= 1'b0;
    end else begin
      if (write_valid_q) known_q[index_t'(write_channel_q)] <= 1'b1;
      known_read_q <= read_valid && known_q[index_t'(read_channel)];
    end
  end

  assign hit_write = write_valid_q && (write_channel_q == term.channel);
  assign hit_late = late_valid_q && (late_channel_q == term.channel);
  assign state = hit_write ? write_state_q : (hit_late ? late_state_q : read_state);
  assign known = hit_write || hit_late || known_read_q;

  // UPDATE
  lock_state_t next_state;
  logic restart;
  logic window_end;
  lock_window_t window;
  logic sync;
  logic slip;
  logic record;
  lock_bits_t record_data;

  nen_lock_update u_update (
      .term_i       (term),
      .state_i      (state),
      .known_i      (known),
      .cfg_i        (cfg_i),
      .state_o      (next_state),
      .restart_o    (restart),
      .window_end_o (window_end),
      .window_o     (window),
      .sync_o       (sync),
      .slip_o       (slip),
      .record_o     (record),
      .record_data_o(record_data)
  );

  // WRITE STAGE
  lock_result_t write_result_q;
  lock_window_t write_window_q;
  logic write_record_q;
  lock_bits_t write_record_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      late_valid_q  <= 1'b0;
    end else begin
      write_valid_q <= term_valid;
      late_valid_q  <= write_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_channel_q <= term.channel;
    write_state_q <= next_state;
    write_window_q <= window;
    write_record_q <= record;
    write_record_data_q <= record_data;
    write_result_q <= '{
        channel: term.channel,
        generation: term.generation,
        restart: restart,
        window_end: window_end,
        cn0: '0,
        pli: '0,
        lock: 1'b0,
        sync: sync,
        bit_phase: next_state.bit_phase,
        slip: slip,
        record: record
    };
    late_channel_q <= write_channel_q;
    late_state_q <= write_state_q;
  end

  assign release_pass = write_valid_q && !write_record_q;

  // RECORD QUEUE
  logic head_valid;
  lock_bits_t head;
  logic popped_q;
  logic pop;

  nen_loop_queue #(
      .entry_t(lock_bits_t),
      .DEPTH  (RecordDepth)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (write_valid_q && write_record_q),
      .push_data_i (write_record_data_q),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop)
  );

  // The queue refills its head one cycle after a pop, so a record is offered every other cycle.
  assign rec_valid_o = head_valid && !popped_q;
  assign pop = rec_valid_o && rec_ready_i;
  assign release_pop = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= 1'b0;
    end else begin
      popped_q <= pop;
    end
  end

  // RECORD LAYOUT
  rec_header_t header;

  always_comb begin
    header = '0;
    header.kind = RecBits;
    header.source = 8'(head.channel);
    header.index = head.first_edge;
    header.flags.valid = head.flags.valid;
    header.flags.gap = head.flags.gap;
    header.flags.overflow = head.flags.overflow;
    header.flags.overrun = head.flags.overrun;
    header.flags.blanked = head.flags.blanked;
    header.flags.band = (32'(head.channel) >= BandChannels);
    header.flags.band_gen = head.band_gen;
    header.flags.reserved = {head.generation, 8'(head.count)};
  end

  always_comb begin
    rec_o = '0;
    rec_o[0] = header;
    rec_o[1] = {27'b0, head.bit_period, head.first_epoch, head.bits};
  end

  // ESTIMATES
  nen_lock_post u_post (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (write_valid_q),
      .result_i(write_result_q),
      .window_i(write_window_q),
      .cfg_i   (cfg_i),
      .valid_o (result_valid_o),
      .result_o(result_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  DumpHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_i && !dump_ready_o |=> dump_valid_i && $stable(
      dump_i
  ));

  ChannelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_i |-> 32'(dump_i.channel) < Channels);

  RecordHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  CreditsBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= CreditWidth'(RecordDepth));

  CreditsCoverRecords :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_pop |-> credits_q != '0);

  ReadBeforeTerm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |=> term_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
