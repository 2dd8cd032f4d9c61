module nen_top_hold_record_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic rec_valid_o,
    input logic rec_ready_i
);

  timeunit 1ps; timeprecision 1fs;

  always @(posedge clk_i) begin
    if (rst_ni && nen_top_hold_pkg::enabled && rec_valid_o && !rec_ready_i)
      nen_top_hold_pkg::record_waits++;
  end

endmodule
