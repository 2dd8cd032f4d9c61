// Simulation model of the fakeram_256x64 single-port SRAM macro.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] memory_q[256];

  // Read data is only defined after a read, so writes and idle cycles scramble it.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
