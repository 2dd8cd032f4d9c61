// Random traffic for one single-port RAM against a reference array.
module tb_ram_sp_checker #(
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
  localparam int unsigned HotWords = (WORDS < 4) ? WORDS : 4;

  logic req = 1'b0;
  logic we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  data_t wdata = '0;
  data_t rdata;

  nen_ram_sp #(
      .WORDS (WORDS),
      .WIDTH (Bits),
      .data_t(data_t)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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

  // Contents survive a reset, and the first cycle after it always reads.
  logic after_reset = 1'b0;
  int unsigned resets = 0;
  int unsigned first_reads = 0;

  always @(negedge rst_n) begin
    after_reset = 1'b1;
    resets++;
  end

  // Every word is written once in order, then traffic is random, with a hot
  // range so that reads often follow writes to the same word. Stimulus
  // changes on the falling edge.
  initial begin
    int unsigned filled = 0;
    done = 1'b0;
    for (int unsigned word = 0; word < WORDS; word++) known[word] = 1'b0;
    @(posedge rst_n);
    after_reset = 1'b0;
    resets = 0;
    while (filled < WORDS || operations < WORDS + OPERATIONS || !finish) begin
      @(negedge clk);
      req = !pause && rst_n;
      we = $urandom_range(1);
      addr = ($urandom_range(3) == 0) ? AddrWidth'($urandom_range(HotWords - 1)) :
          AddrWidth'($urandom_range(WORDS - 1));
      wdata = random_word();
      if (req && after_reset) begin
        we = 1'b0;
        after_reset = 1'b0;
        first_reads++;
      end else if (req && filled < WORDS) begin
        we   = 1'b1;
        addr = AddrWidth'(filled);
        filled++;
      end else if ($urandom_range(99) < 20) begin
        req = 1'b0;
      end
    end
    @(negedge clk);
    req = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (reads < OPERATIONS / 3 || first_reads != resets || resets == 0) begin
      $fatal(1, "%0d x %0d: %0d reads checked, %0d after %0d resets", WORDS, Bits, reads,
             first_reads, resets);
    end
    $display("%0d x %0d single port: %0d operations, %0d reads checked, %0d after reset", WORDS,
             Bits, operations, reads, first_reads);
    done = 1'b1;
  end

  always @(posedge clk) begin
    if (read_pending) begin
      if (rdata !== read_expected) begin
        $fatal(1, "%0d x %0d: read %h, expected %h", WORDS, Bits, rdata, read_expected);
      end
      reads++;
    end
    read_pending <= 1'b0;
    if (req && !rst_n) $fatal(1, "request issued in reset");
    if (req) begin
      operations++;
      if (we) begin
        reference[addr] = wdata;
        known[addr] = 1'b1;
      end else if (known[addr]) begin
        read_expected <= reference[addr];
        read_pending  <= 1'b1;
      end
    end
  end

endmodule
