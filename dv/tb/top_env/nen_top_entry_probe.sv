// Records the cycle in which each band's front end presents every sample index to the entry timer.
package nen_top_entry_pkg;

  realtime sample_ps[2][$];  // by index from first_index
  bit sample_damaged[2][$];  // gap or overflow fill
  longint first_index[2];
  int unsigned order_errors;  // an index out of order
  bit enabled;

  function automatic void note(realtime at, int band, longint index, bit damaged);
    if (sample_ps[band].size() == 0) first_index[band] = index;
    if (index != first_index[band] + longint'(sample_ps[band].size())) begin
      order_errors++;
      return;
    end
    sample_ps[band].push_back(at);
    sample_damaged[band].push_back(damaged);
  endfunction

  function automatic bit presented(int band, longint index);
    return sample_ps[band].size() > 0 && index >= first_index[band] &&
        index - first_index[band] < longint'(sample_ps[band].size());
  endfunction

  // time of the rising edge that saw the index, for a presented index
  function automatic realtime presented_ps(int band, longint index);
    return sample_ps[band][index-first_index[band]];
  endfunction

  function automatic bit damaged(int band, longint index);
    return presented(band, index) && sample_damaged[band][index-first_index[band]];
  endfunction

endpackage

module nen_top_entry_probe
  import nen_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic       [1:0] sample_valid_i,
    input fe_sample_t [1:0] sample_i
);

  timeunit 1ps; timeprecision 1fs;

  import nen_top_entry_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && enabled) begin
      for (int b = 0; b < 2; b++) begin
        if (sample_valid_i[b])
          note($realtime, b, longint'(sample_i[b].index), sample_i[b].gap || sample_i[b].overflow);
      end
    end
  end

endmodule
