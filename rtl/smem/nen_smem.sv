// Sample ring of one band: writer, per-block metadata, read arbitration and the ring RAM.
module nen_smem
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type rd_req_t = ring_rd_req_t,
    parameter type rd_rsp_t = ring_rd_rsp_t,
    localparam int unsigned Readers = CFG.lanes_per_band + 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // writer
    input  logic         fe_valid_i,
    input  fe_sample_t   fe_i,
    input  band_gen_t    band_gen_i,
    input  logic         flush_i,
    // readers, lanes first and acquisition last
    input  rd_req_t      rd_req_i         [Readers],
    output rd_rsp_t      rd_rsp_o         [Readers],
    // ring occupancy
    output logic         published_valid_o,
    output block_num_t   published_block_o,
    input  logic         release_valid_i,
    input  block_num_t   release_block_i,
    input  logic         hold_valid_i,
    input  block_num_t   hold_block_i,
    output logic         overrun_o,
    output smem_status_t status_o
);

  localparam int unsigned Slots = CFG.ring_blocks;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned WordsPerBlock = CFG.block_samples / RingWordSamples;
  localparam int unsigned Words = Slots * WordsPerBlock;
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned PositionWidth = $clog2(RingWordSamples);
  localparam int unsigned LowWidth = 32;
  localparam int unsigned HighWidth = BlockNumWidth - LowWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [AddrWidth-1:0] ram_addr_t;
  typedef logic [RingWordWidth-1:0] word_t;

  typedef struct packed {
    logic        valid;
    logic        complete;
    block_meta_t meta;
  } slot_meta_t;

  // WRITER
  slot_t write_slot;
  logic [PositionWidth-1:0] position;
  logic block_start;
  logic block_end;
  logic word_end;
  word_t staging_q;
  logic write_q;
  ram_addr_t write_addr_q;
  logic complete_q;  // the pending write closes its block
  block_num_t complete_block_q;

  assign write_slot = fe_i.index[BlockOffsetWidth+:SlotWidth];
  assign position = fe_i.index[PositionWidth-1:0];
  assign word_end = fe_valid_i && (position == '1);
  assign block_start = fe_valid_i && (fe_i.index[BlockOffsetWidth-1:0] == '0);
  assign block_end = fe_valid_i && (fe_i.index[BlockOffsetWidth-1:0] == '1);

  always_ff @(posedge clk_i) begin
    if (fe_valid_i) staging_q[position*8+:8] <= fe_i.sample;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q          <= 1'b0;
      write_addr_q     <= '0;
      complete_q       <= 1'b0;
      complete_block_q <= '0;
    end else begin
      write_q    <= word_end;
      complete_q <= block_end && !flush_i;
      if (word_end) begin
        write_addr_q <= {write_slot, fe_i.index[BlockOffsetWidth-1:PositionWidth]};
      end
      if (block_end) begin
        complete_block_q <= fe_i.index[SampleIndexWidth-1:BlockOffsetWidth];
      end
    end
  end

  // BLOCK COUNTS
  block_count_t gap_count_q;
  block_count_t overflow_count_q;
  block_count_t blank_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_count_q      <= '0;
      overflow_count_q <= '0;
      blank_count_q    <= '0;
    end else if (block_start) begin
      gap_count_q      <= block_count_t'(fe_i.gap);
      overflow_count_q <= block_count_t'(fe_i.overflow);
      blank_count_q    <= block_count_t'(fe_i.blanked);
    end else if (fe_valid_i) begin
      gap_count_q      <= gap_count_q + block_count_t'(fe_i.gap);
      overflow_count_q <= overflow_count_q + block_count_t'(fe_i.overflow);
      blank_count_q    <= blank_count_q + block_count_t'(fe_i.blanked);
    end
  end

  // HELD SLOT CHECK
  // A slot taken over while a reader still needs its old block is marked, in two compare stages
  // of 32 and 23 bits.
  slot_meta_t meta_q[Slots];
  logic held_check_q;
  slot_t held_slot_q;
  block_num_t old_block_q;
  logic release_valid_q;
  block_num_t release_block_q;
  logic hold_valid_q;
  block_num_t hold_block_q;
  logic compare_q;
  slot_t compare_slot_q;
  logic [1:0] low_le_q;
  logic [1:0] high_lt_q;
  logic [1:0] high_eq_q;
  logic held;
  logic overrun_q;
  logic [FeCountWidth-1:0] overruns_q;
  logic [FeCountWidth-1:0] flushes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_check_q    <= 1'b0;
      held_slot_q     <= '0;
      old_block_q     <= '0;
      release_valid_q <= 1'b0;
      release_block_q <= '0;
      hold_valid_q    <= 1'b0;
      hold_block_q    <= '0;
      compare_q       <= 1'b0;
      compare_slot_q  <= '0;
      low_le_q        <= '0;
      high_lt_q       <= '0;
      high_eq_q       <= '0;
    end else begin
      held_check_q <= block_start && !flush_i && meta_q[write_slot].valid;
      if (block_start) begin
        held_slot_q     <= write_slot;
        old_block_q     <= meta_q[write_slot].meta.block;
        release_valid_q <= release_valid_i;
        release_block_q <= release_block_i;
        hold_valid_q    <= hold_valid_i;
        hold_block_q    <= hold_block_i;
      end
      compare_q <= held_check_q && !flush_i;
      compare_slot_q <= held_slot_q;
      low_le_q <= {
        hold_block_q[LowWidth-1:0] <= old_block_q[LowWidth-1:0],
        release_block_q[LowWidth-1:0] <= old_block_q[LowWidth-1:0]
      };
      high_lt_q <= {
        hold_valid_q && (hold_block_q[BlockNumWidth-1-:HighWidth] <
                         old_block_q[BlockNumWidth-1-:HighWidth]),
        release_valid_q && (release_block_q[BlockNumWidth-1-:HighWidth] <
                            old_block_q[BlockNumWidth-1-:HighWidth])
      };
      high_eq_q <= {
        hold_valid_q && (hold_block_q[BlockNumWidth-1-:HighWidth] ==
                         old_block_q[BlockNumWidth-1-:HighWidth]),
        release_valid_q && (release_block_q[BlockNumWidth-1-:HighWidth] ==
                            old_block_q[BlockNumWidth-1-:HighWidth])
      };
    end
  end

  assign held = compare_q && !flush_i && ((high_lt_q | (high_eq_q & low_le_q)) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q  <= 1'b0;
      overruns_q <= '0;
      flushes_q  <= '0;
    end else begin
      overrun_q <= held;
      if (held) overruns_q <= overruns_q + 1'b1;
      if (flush_i) flushes_q <= flushes_q + 1'b1;
    end
  end

  // METADATA
  logic published_valid_q;
  block_num_t published_block_q;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q[s] <= '0;
      end else if (block_start && write_slot == slot_t'(s)) begin
        meta_q[s] <= '{
            valid: 1'b1,
            complete: 1'b0,
            meta: '{
                block: fe_i.index[SampleIndexWidth-1:BlockOffsetWidth],
                gap_count: '0,
                overflow_count: '0,
                blank_count: '0,
                band_gen: band_gen_i,
                overrun: 1'b0
            }
        };
      end else if (flush_i) begin
        meta_q[s].valid <= 1'b0;
      end else begin
        if (held && compare_slot_q == slot_t'(s)) begin
          meta_q[s].meta.overrun <= 1'b1;
        end
        if (write_q && complete_q && complete_block_q[SlotWidth-1:0] == slot_t'(s)) begin
          meta_q[s].complete            <= 1'b1;
          meta_q[s].meta.gap_count      <= gap_count_q;
          meta_q[s].meta.overflow_count <= overflow_count_q;
          meta_q[s].meta.blank_count    <= blank_count_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_valid_q <= 1'b0;
      published_block_q <= '0;
    end else if (flush_i) begin
      published_valid_q <= 1'b0;
    end else if (write_q && complete_q) begin
      published_valid_q <= 1'b1;
      published_block_q <= complete_block_q;
    end
  end

  // READ PORTS
  logic [Readers-1:0] read_request;
  logic [Readers-1:0] grant;
  logic [$clog2(Readers)-1:0] grant_index;
  ring_addr_t read_addr[Readers];
  logic [Readers-1:0] read_tag;
  logic [Readers-1:0] return_valid;
  logic return_q;
  logic [$clog2(Readers)-1:0] return_port_q;
  logic return_tag_q;
  ring_addr_t return_addr_q;
  word_t ram_rdata;
  block_flags_t return_flags;

  for (genvar r = 0; r < Readers; r++) begin : g_port
    nen_smem_port #(
        .rd_req_t(rd_req_t),
        .rd_rsp_t(rd_rsp_t)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_i         (rd_req_i[r]),
        .rsp_o         (rd_rsp_o[r]),
        .read_o        (read_request[r]),
        .read_addr_o   (read_addr[r]),
        .read_tag_o    (read_tag[r]),
        .grant_i       (grant[r]),
        .return_valid_i(return_valid[r]),
        .return_tag_i  (return_tag_q),
        .return_addr_i (return_addr_q),
        .return_data_i (ram_rdata),
        .return_flags_i(return_flags)
    );

    assign return_valid[r] = return_q && (return_port_q == r);
  end

  // The writer takes the RAM whenever it has a word, so readers are offered only the other cycles.
  nen_arb_rr #(
      .N(Readers)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (write_q ? '0 : read_request),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q      <= 1'b0;
      return_port_q <= '0;
      return_tag_q  <= 1'b0;
      return_addr_q <= '0;
    end else begin
      return_q <= (grant != '0);
      if (grant != '0) begin
        return_port_q <= grant_index;
        return_tag_q  <= read_tag[grant_index];
        return_addr_q <= read_addr[grant_index];
      end
    end
  end

  // Flags are taken from the slot in the cycle the word returns, so a takeover between the read
  // and its return marks the word as overrun.
  slot_meta_t return_meta;

  assign return_meta = meta_q[return_addr_q.block[SlotWidth-1:0]];

  always_comb begin
    return_flags = '0;
    return_flags.gap = (return_meta.meta.gap_count != '0);
    return_flags.overflow = (return_meta.meta.overflow_count != '0);
    return_flags.blanked = (return_meta.meta.blank_count != '0);
    return_flags.band_gen = return_meta.meta.band_gen;
    return_flags.overrun  = !(return_meta.valid && return_meta.complete &&
                              return_meta.meta.block == return_addr_q.block);
  end

  // RING RAM
  logic ram_req;
  ram_addr_t ram_addr;
  ring_addr_t granted_addr;

  assign granted_addr = read_addr[grant_index];
  assign ram_req = write_q || (grant != '0);
  assign ram_addr = write_q ? write_addr_q : {granted_addr.block[SlotWidth-1:0], granted_addr.word};

  nen_ram_sp #(
      .WORDS(Words),
      .WIDTH(RingWordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (write_q),
      .addr_i (ram_addr),
      .wdata_i(staging_q),
      .rdata_o(ram_rdata)
  );

  // OUTPUTS
  assign published_valid_o = published_valid_q;
  assign published_block_o = published_block_q;
  assign overrun_o = overrun_q;
  assign status_o = '{overruns: overruns_q, flushes: flushes_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  sample_index_t previous_index_q;
  logic previous_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_index_q <= '0;
    end else if (fe_valid_i) begin
      previous_valid_q <= 1'b1;
      previous_index_q <= fe_i.index;
    end else if (flush_i) begin
      previous_valid_q <= 1'b0;
    end
  end

  initial begin
    if (WordsPerBlock != (1 << RingWordIndexWidth) || Slots != (1 << SlotWidth)) begin
      $fatal(1, "nen_smem: ring geometry does not match the shared widths");
    end
  end

  SamplesConsecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_valid_i && previous_valid_q && !flush_i |-> fe_i.index == previous_index_q + 1'b1);

  FirstSampleStartsBlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_valid_i && (!previous_valid_q || flush_i) |-> fe_i.index[BlockOffsetWidth-1:0] == '0);

  WriteOneCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |=> !write_q);

  NoReadGrantOnWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> grant == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
