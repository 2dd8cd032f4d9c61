// One read port of a band's sample ring, with the stream, prefetch and flag rules of the sample memory.
module nen_ring_port_model #(
    parameter int unsigned SEED = 1,
    parameter int unsigned RING_BLOCKS = 16,
    parameter int unsigned MAX_WAIT = 4  // cycles a request may wait for the RAM
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  nen_pkg::ring_rd_req_t req_i,
    output nen_pkg::ring_rd_rsp_t rsp_o
);

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;

  typedef struct {
    ring_addr_t               addr;
    logic [RingWordWidth-1:0] data;
    block_flags_t             flags;
    longint                   ready_at;
  } word_t;

  // STORE
  // Every block the writer has completed, the newest one published. A block older than RING_BLOCKS behind the
  // published one has been overwritten.
  logic [7:0]   sample[longint];
  block_flags_t flags[longint];
  longint       published = -1;
  bit           published_valid;

  // STREAM
  word_t        buffer[$];      // returned or in flight, in order
  ring_addr_t   next_addr;
  bit           streaming;
  longint       cycle;
  int unsigned  rand_state;
  int unsigned  words_read;
  int unsigned  starts;
  int unsigned  violations;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic void write_sample(longint index, logic [7:0] value);
    sample[index] = value;
  endfunction

  function automatic void set_flags(longint block, block_flags_t value);
    flags[block] = value;
  endfunction

  function automatic void publish(longint block);
    published = block;
    published_valid = 1'b1;
  endfunction

  function automatic void flush();
    published_valid = 1'b0;
  endfunction

  function automatic bit block_live(longint block);
    return published_valid && block <= published && block + longint'(RING_BLOCKS) > published;
  endfunction

  function automatic word_t read_word(ring_addr_t addr);
    word_t  w;
    longint block = longint'(addr.block);
    w.addr = addr;
    w.flags = flags.exists(block) ? flags[block] : '0;
    w.flags.overrun = w.flags.overrun || !block_live(block);
    for (int k = 0; k < RingWordSamples; k++) begin
      longint index = block * 512 + longint'(addr.word) * RingWordSamples + k;
      w.data[8*k+:8] = sample.exists(index) ? sample[index] : 8'h00;
    end
    return w;
  endfunction

  initial begin
    rand_state = SEED * 32'h2c1b3c6d + 32'h5;
    if (rand_state == 0) rand_state = 1;
  end

  // A granted read reaches the buffer two cycles later and shows one cycle after that, so a stream's first word is
  // visible three cycles after its start when the RAM is free.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer.delete();
      streaming = 1'b0;
      rsp_o <= '0;
    end else begin
      automatic ring_rd_rsp_t next = '0;
      cycle++;
      if (req_i.start && req_i.pop) begin
        violations++;
        $fatal(1, "ring port: start and pop together");
      end
      if (req_i.pop) begin
        if (!rsp_o.valid) begin
          violations++;
          $fatal(1, "ring port: pop without a head word");
        end
        void'(buffer.pop_front());
      end
      if (req_i.start) begin
        buffer.delete();
        next_addr = req_i.addr;
        streaming = 1'b1;
        starts++;
      end

      // prefetch up to two words, each after a random wait for the RAM
      if (streaming && buffer.size() < 2) begin
        automatic word_t w = read_word(next_addr);
        w.ready_at = cycle + 2 + longint'(next_random() % (MAX_WAIT + 1));
        if (buffer.size() > 0 && w.ready_at <= buffer[$].ready_at) w.ready_at = buffer[$].ready_at + 1;
        buffer.push_back(w);
        words_read++;
        if (next_addr.word == 4'd15) streaming = 1'b0;
        else next_addr.word = next_addr.word + 1'b1;
      end

      if (buffer.size() > 0 && buffer[0].ready_at <= cycle) begin
        next.valid = 1'b1;
        next.addr  = buffer[0].addr;
        next.data  = buffer[0].data;
        next.flags = buffer[0].flags;
      end
      rsp_o <= next;
    end
  end

endmodule
