// Port of the shared memory-code RAM as one lane sees it: random grants and read data a fixed latency later.
module nen_code_ram_model #(
    parameter int unsigned SEED = 1,
    parameter int unsigned WORDS = 4096,
    parameter int unsigned LATENCY = nen_pkg::CodeRamReadLatency
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    input  nen_pkg::code_ram_req_t req_i,
    output nen_pkg::code_ram_rsp_t rsp_o
);

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;

  int unsigned ready_permille = 700;
  int unsigned reads;
  int unsigned writes;
  int unsigned rand_state;
  logic [63:0] mem[WORDS];
  code_ram_rsp_t pipe[LATENCY];

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic void load(int unsigned addr, logic [63:0] value);
    mem[addr % WORDS] = value;
  endfunction

  initial begin
    rand_state = SEED * 32'h41c64e6d + 32'h3039;
    if (rand_state == 0) rand_state = 1;
    foreach (mem[a]) mem[a] = '0;
  end

  // A read granted in cycle k shows its data in cycle k + LATENCY.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      rsp_o <= '0;
      foreach (pipe[s]) pipe[s] = '0;
    end else begin
      automatic code_ram_rsp_t granted = '0;
      if (req_valid_i && req_ready_o) begin
        if (req_i.write) begin
          mem[req_i.addr] = req_i.wdata;
          writes++;
        end else begin
          granted.valid = 1'b1;
          granted.rdata = mem[req_i.addr];
          reads++;
        end
      end
      for (int s = LATENCY - 1; s > 0; s--) pipe[s] = pipe[s-1];
      pipe[0] = granted;
      rsp_o <= pipe[LATENCY-1];
      req_ready_o <= (next_random() % 1000) < ready_permille;
    end
  end

endmodule
