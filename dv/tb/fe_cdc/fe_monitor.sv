// Testbench monitor of a front end in pass-through settings: own sample index, values and flags.
module fe_monitor
  import nen_pkg::*;
(
    input logic       sample_clk_i,
    input logic       sample_rst_ni,
    input logic       rf_valid_i,
    input sample_t    rf_sample_i,
    input logic       clk_i,
    input logic       rst_ni,
    input logic       out_valid_i,
    input fe_sample_t out_i,
    input logic       ring_flush_i
);

  // SAMPLE SIDE RECORD
  // Every rising edge out of reset gets the next index of the current band epoch.
  int unsigned epoch;
  longint unsigned edge_index;
  bit rec_valid[longint unsigned];
  sample_t rec_sample[longint unsigned];
  longint unsigned index_offset;  // DUT index minus own index from offset_from on
  longint unsigned offset_from;

  always @(negedge sample_rst_ni) begin
    epoch++;
    edge_index = 0;
    rec_valid.delete();
    rec_sample.delete();
    index_offset = 0;
    offset_from  = '1;
  end

  // The testbench forces the sample counter, and the sample captured on the next edge gets index.
  function automatic void counter_forced(longint unsigned index);
    offset_from  = index;
    index_offset = index - edge_index;
  endfunction

  always @(posedge sample_clk_i) begin
    if (sample_rst_ni) begin
      rec_valid[edge_index]  = rf_valid_i;
      rec_sample[edge_index] = rf_sample_i;
      edge_index++;
    end
  end

  // GAIN LOG
  // The requantizer gain in force from a DUT index on, as reported by the front end.
  int gain_from [longint unsigned];
  int gain = 32;

  function automatic void set_gain_from(longint unsigned index, int value);
    gain_from[index] = value;
  endfunction

  function automatic sample_t expected_of(sample_t x);
    sample_t y;
    longint  v;
    v   = (longint'(x.i) * 16 * gain + 256) >>> 9;
    y.i = (v > 7) ? 4'sd7 : ((v < -8) ? -4'sd8 : 4'(v));
    v   = (longint'(x.q) * 16 * gain + 256) >>> 9;
    y.q = (v > 7) ? 4'sd7 : ((v < -8) ? -4'sd8 : 4'(v));
    return y;
  endfunction

  // OUTPUT CHECK
  int unsigned checks;
  longint next_index = -1;
  longint unsigned outputs;
  longint unsigned fills;
  longint unsigned fills_after_first;  // overflow samples after the first FIFO index of a restart
  longint unsigned gaps;
  longint unsigned valids;
  longint unsigned last_index;
  longint unsigned first_index;  // first index after the last flush that came from the FIFO
  bit first_seen;
  bit expect_silence;  // no output allowed, set around a band reset

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "monitor: %s", what);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && ring_flush_i) begin
      next_index = -1;
      first_seen = 1'b0;
      fills_after_first = 0;
    end
    if (rst_ni && out_valid_i) begin
      longint unsigned k;
      longint unsigned own;
      k = out_i.index;
      check(!expect_silence, $sformatf("output of index %0d while the band is in reset", k));
      if (next_index < 0) check(k[8:0] == 0, $sformatf("first index %0d not at a block start", k));
      else check(k == 64'(next_index), $sformatf("index %0d, expected %0d", k, next_index));
      next_index = longint'(k + 1);
      if (gain_from.exists(k)) gain = gain_from[k];
      outputs++;
      last_index = k;
      if (out_i.overflow) begin
        fills++;
        if (first_seen) fills_after_first++;
        check(out_i.sample == '0 && !out_i.gap && !out_i.blanked, "overflow sample not zero");
      end else begin
        own = (k >= offset_from) ? k - index_offset : k;
        check(rec_valid.exists(own), $sformatf("index %0d was never captured in this epoch", k));
        if (!first_seen) begin
          first_seen  = 1'b1;
          first_index = k;
        end
        check(!out_i.blanked, "blanked with blanking off");
        check(out_i.gap == !rec_valid[own], $sformatf("index %0d gap flag", k));
        if (rec_valid[own]) begin
          valids++;
          check(
              out_i.sample == expected_of(rec_sample[own]), $sformatf(
              "index %0d sample %02h, input %02h, gain %0d", k, out_i.sample, rec_sample[own], gain
              ));
        end else begin
          gaps++;
          check(out_i.sample == '0, "gap sample not zero");
        end
      end
    end
  end

endmodule
