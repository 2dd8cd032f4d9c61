// Records the cycle in which each band's front end presents each sample index to the entry timer.
package nen_top_strobe_pkg;

  realtime presented_ps[2][longint];  // by band and sample index, the first presentation
  bit damaged[2][longint];  // gap or overflow fill, by band and sample index
  bit enabled;

endpackage

module nen_top_strobe_probe
  import nen_pkg::*;
#(
    localparam int unsigned Bands = MaxBands
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic       [Bands-1:0] sample_valid_i,
    input fe_sample_t [Bands-1:0] sample_i
);

  timeunit 1ps; timeprecision 1fs;

  import nen_top_strobe_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && enabled) begin
      for (int b = 0; b < Bands; b++) begin
        automatic longint index = longint'(sample_i[b].index);
        if (sample_valid_i[b] && !presented_ps[b].exists(index)) begin
          presented_ps[b][index] = $realtime;
          if (sample_i[b].gap || sample_i[b].overflow) damaged[b][index] = 1'b1;
        end
      end
    end
  end

endmodule
