// Random traffic for one single-port or one-read one-write RAM wrapper against a reference array.
module nen_ram_checker #(
    parameter int unsigned WORDS = 16,
    parameter int unsigned WIDTH = 8,
    parameter type data_t = logic [WIDTH-1:0],
    parameter bit SINGLE_PORT = 1'b1,  // nen_ram_sp, else nen_ram_1r1w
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
  localparam int unsigned Accesses = SINGLE_PORT ? WORDS + OPERATIONS : OPERATIONS;

  // Write and read of the cycle, both from one address on a single port
  logic we = 1'b0;
  logic [AddrWidth-1:0] waddr = '0;
  data_t wdata = '0;
  logic re = 1'b0;
  logic [AddrWidth-1:0] raddr = '0;
  data_t rdata;

  // Single port request
  logic request = 1'b0;
  logic write = 1'b0;
  logic [AddrWidth-1:0] addr = '0;

  if (SINGLE_PORT) begin : g_sp
    nen_ram_sp #(
        .WORDS (WORDS),
        .WIDTH (Bits),
        .data_t(data_t)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (request),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end else begin : g_1r1w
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
  end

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

  // Contents survive a reset. The first cycle after it reads on a single port, and reads and
  // writes one word on two ports.
  logic after_reset = 1'b0;
  int unsigned resets = 0;
  int unsigned first_accesses = 0;

  always @(negedge rst_n) begin
    after_reset = 1'b1;
    resets++;
  end

  // SINGLE PORT STIMULUS
  // A hot range makes reads often follow writes to the same word.
  task automatic single_port_access(inout int unsigned filled);
    request = !pause && rst_n;
    write = $urandom_range(1);
    addr = ($urandom_range(3) == 0) ? AddrWidth'($urandom_range(HotWords - 1)) :
        AddrWidth'($urandom_range(WORDS - 1));
    wdata = random_word();
    if (request && after_reset) begin
      write = 1'b0;
      after_reset = 1'b0;
      first_accesses++;
    end else if (request && filled < WORDS) begin
      write = 1'b1;
      addr  = AddrWidth'(filled);
      filled++;
    end else if ($urandom_range(99) < 20) begin
      request = 1'b0;
    end
    we = request && write;
    re = request && !write;
    waddr = addr;
    raddr = addr;
  endtask

  // TWO PORT STIMULUS
  task automatic two_port_access(inout int unsigned filled);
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
  endtask

  // Stimulus changes late in the first half of the cycle, as a register's output would settle.
  // That is after every reset release of the bench (at most 1,200 ps after a rising edge) and
  // before the falling edge, on which the macro wrappers load their input stage.
  localparam int unsigned StimulusDelay = 1250;
  event stimulus;

  always @(posedge clk) begin
    #(StimulusDelay);
    ->stimulus;
  end

  // Every word is written once in order, then traffic is random.
  initial begin
    int unsigned filled = 0;
    done = 1'b0;
    for (int unsigned word = 0; word < WORDS; word++) known[word] = 1'b0;
    @(posedge rst_n);
    after_reset = 1'b0;
    resets = 0;
    while (filled < WORDS || operations < Accesses || !finish) begin
      @(stimulus);
      if (SINGLE_PORT) single_port_access(filled);
      else two_port_access(filled);
    end
    @(stimulus);
    request = 1'b0;
    we = 1'b0;
    re = 1'b0;
    @(stimulus);
    @(stimulus);

    if (reads < OPERATIONS / 3 || (!SINGLE_PORT && collisions < OPERATIONS / 40) ||
        first_accesses != resets || resets == 0) begin
      $fatal(1, "%0d x %0d: %0d reads and %0d collisions checked, %0d accesses after %0d resets",
             WORDS, Bits, reads, collisions, first_accesses, resets);
    end
    if (SINGLE_PORT) begin
      $display("%0d x %0d single port: %0d operations, %0d reads checked, %0d after reset", WORDS,
               Bits, operations, reads, first_accesses);
    end else begin
      $display(
          "%0d x %0d one read one write: %0d reads checked, %0d on the word being written, %0d after reset",
          WORDS, Bits, reads, collisions, first_accesses);
    end
    done = 1'b1;
  end

  // SCOREBOARD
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
