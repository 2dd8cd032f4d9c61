// Random traffic for one one-read one-write RAM against a reference array.
module tb_ram_1r1w_checker #(
    parameter int unsigned WORDS = 16,
    parameter int unsigned WIDTH = 8,
    parameter type data_t = logic [WIDTH-1:0],
    parameter int unsigned OPERATIONS = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic pause,   // no requests, so that a reset can be applied
    input  logic finish,  // every reset has been applied
    output logic done
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Bits = $bits(data_t);
  localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic we = 1'b0;
  logic [AddrWidth-1:0] waddr = '0;
  data_t wdata = '0;
  logic re = 1'b0;
  logic [AddrWidth-1:0] raddr = '0;
  data_t rdata;

  nen_ram_1r1w #(
      .WORDS (WORDS),
      .WIDTH (Bits),
      .data_t(data_t)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic data_t random_word();
    logic [Bits-1:0] bits;
    for (int i = 0; i < Bits; i += 32) begin
      bits = (bits << 32) | Bits'($urandom());
    end
    return data_t'(bits);
  endfunction

  // REFERENCE
  data_t reference[WORDS];
  logic known[WORDS];
  data_t read_expected;
  logic read_pending = 1'b0;
  int unsigned operations = 0;
  int unsigned reads = 0;
  int unsigned collisions = 0;

  // Contents survive a reset, and the first cycle after it reads and writes one word.
  logic after_reset = 1'b0;
  int unsigned resets = 0;
  int unsigned first_accesses = 0;

  always @(negedge rst_n) begin
    after_reset = 1'b1;
    resets++;
  end

  // Every word is written once in order, then traffic is random. Stimulus
  // changes on the falling edge.
  initial begin
    int unsigned filled = 0;
    done = 1'b0;
    for (int unsigned word = 0; word < WORDS; word++) known[word] = 1'b0;
    @(posedge rst_n);
    after_reset = 1'b0;
    resets = 0;
    while (filled < WORDS || operations < OPERATIONS || !finish) begin
      @(negedge clk);
      we    = !pause && rst_n && ($urandom_range(99) < 60);
      waddr = AddrWidth'($urandom_range(WORDS - 1));
      wdata = random_word();
      re    = !pause && rst_n && ($urandom_range(99) < 60);
      raddr = AddrWidth'($urandom_range(WORDS - 1));
      // Same word on both ports now and then
      if ($urandom_range(7) == 0) raddr = waddr;
      if (!pause && rst_n && after_reset) begin
        we = 1'b1;
        re = 1'b1;
        raddr = waddr;
        after_reset = 1'b0;
        first_accesses++;
      end else if (!pause && rst_n && filled < WORDS) begin
        we = 1'b1;
        waddr = AddrWidth'(filled);
        filled++;
      end
    end
    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (reads < OPERATIONS / 3 || collisions < OPERATIONS / 40 || first_accesses != resets ||
        resets == 0) begin
      $fatal(1, "%0d x %0d: %0d reads and %0d collisions checked, %0d accesses after %0d resets",
             WORDS, Bits, reads, collisions, first_accesses, resets);
    end
    $display(
        "%0d x %0d one read one write: %0d reads checked, %0d on the word being written, %0d after reset",
        WORDS, Bits, reads, collisions, first_accesses);
    done = 1'b1;
  end

  // A read of the word written in the same cycle returns the old word.
  always @(posedge clk) begin
    if (read_pending) begin
      if (rdata !== read_expected) begin
        $fatal(1, "%0d x %0d: read %h, expected %h", WORDS, Bits, rdata, read_expected);
      end
      reads++;
    end
    read_pending <= 1'b0;
    if ((we || re) && !rst_n) $fatal(1, "request issued in reset");
    if (we || re) operations++;
    if (re && known[raddr]) begin
      read_expected <= reference[raddr];
      read_pending  <= 1'b1;
      if (we && waddr == raddr) collisions++;
    end
    if (we) begin
      reference[waddr] = wdata;
      known[waddr] = 1'b1;
    end
  end

endmodule
