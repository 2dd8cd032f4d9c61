// One read port of the sample ring: stream state and a two-word prefetch buffer.
module nen_smem_port
  import nen_pkg::*;
#(
    parameter type rd_req_t = ring_rd_req_t,
    parameter type rd_rsp_t = ring_rd_rsp_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  rd_req_t                          req_i,
    output rd_rsp_t                          rsp_o,
    // RAM side
    output logic                             read_o,          // wants a read
    output ring_addr_t                       read_addr_o,
    output logic                             read_tag_o,
    input  logic                             grant_i,
    input  logic                             return_valid_i,  // a read of this port returns
    input  logic                             return_tag_i,
    input  ring_addr_t                       return_addr_i,
    input  logic         [RingWordWidth-1:0] return_data_i,
    input  block_flags_t                     return_flags_i
);

  localparam int unsigned Depth = 2;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [RingWordIndexWidth-1:0] LastWord = '1;

  typedef struct packed {
    ring_addr_t               addr;
    logic [RingWordWidth-1:0] data;
    block_flags_t             flags;
  } entry_t;

  // STREAM
  // The tag toggles with every start, so reads of an abandoned stream are dropped on return.
  logic active_q;
  logic done_q;
  block_num_t block_q;
  logic [RingWordIndexWidth-1:0] word_q;
  logic tag_q;
  logic [CountWidth-1:0] in_flight_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign read_o = active_q && !done_q && (32'(count_q) + 32'(in_flight_q) < Depth);
  assign read_addr_o = '{block: block_q, word: word_q};
  assign read_tag_o = tag_q;
  assign push = return_valid_i && (return_tag_i == tag_q) && !req_i.start;
  assign pop = req_i.pop && (count_q != '0) && !req_i.start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      done_q      <= 1'b0;
      block_q     <= '0;
      word_q      <= '0;
      tag_q       <= 1'b0;
      in_flight_q <= '0;
    end else begin
      if (req_i.start) begin
        active_q <= 1'b1;
        done_q   <= 1'b0;
        block_q  <= req_i.addr.block;
        word_q   <= req_i.addr.word;
        tag_q    <= !tag_q;
      end else if (grant_i) begin
        word_q <= word_q + 1'b1;
        if (word_q == LastWord) done_q <= 1'b1;
      end
      in_flight_q <= in_flight_q + CountWidth'(grant_i) - CountWidth'(return_valid_i);
    end
  end

  // PREFETCH BUFFER
  entry_t buffer_q[Depth];
  logic head_q;  // entry holding the head word

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= 1'b0;
    end else if (req_i.start) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
      if (pop) head_q <= !head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buffer_q[head_q^(count_q!='0)] <= '{
          addr: return_addr_i,
          data: return_data_i,
          flags: return_flags_i
      };
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = (count_q != '0);
    rsp_o.addr  = buffer_q[head_q].addr;
    rsp_o.data  = buffer_q[head_q].data;
    rsp_o.flags = buffer_q[head_q].flags;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  PopOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.pop |-> rsp_o.valid);

  StartWithoutPop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_i.start && req_i.pop));

  GrantRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> read_o);

  BufferBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(in_flight_q) <= Depth);

  ReturnExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_valid_i |-> in_flight_q != '0);
`endif

endmodule
