// Records the epochs that the time base presents and the epoch commits it takes.
package nen_top_commit_pkg;

  typedef struct {
    realtime opened_ps;  // first cycle of the presentation
    int      schedule;   // epoch commits before it
    longint  number;
    longint  index[2];
    bit      cut;        // still presented in a commit's cycle
    bit      meeting;    // a commit in its first cycle
  } shown_epoch_t;

  // epoch record handed to the measurement ring's record port
  typedef struct {
    realtime at_ps;
    longint  number;
    longint  index0;
    bit      cut;
  } left_set_t;

  shown_epoch_t shown[$];
  left_set_t left[$];
  realtime commit_ps[$];
  int unsigned meetings;
  int unsigned probe_errors;  // a commit met an epoch that was never seen open
  bit enabled;

  function automatic void note(realtime at, bit commit, bit valid, bit opening, longint number,
                               longint index0, longint index1);
    if (opening) begin
      shown_epoch_t e;
      e.opened_ps = at;
      e.schedule = commit_ps.size();
      e.number = number;
      e.index[0] = index0;
      e.index[1] = index1;
      e.cut = 1'b0;
      e.meeting = commit;
      shown.push_back(e);
      if (commit) meetings++;
    end
    if (commit && valid) begin
      if (shown.size() == 0) probe_errors++;
      else shown[shown.size()-1].cut = 1'b1;
    end
    if (commit) commit_ps.push_back(at);
  endfunction

endpackage

module nen_top_commit_probe
  import nen_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input time_commit_t commit_i,
    input epoch_sched_t epoch_o
);

  timeunit 1ps; timeprecision 1fs;

  import nen_top_commit_pkg::*;

  bit valid_before;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_before = 1'b0;
    end else begin
      if (enabled)
        note($realtime, commit_i.epoch, epoch_o.valid, epoch_o.valid && !valid_before,
             longint'(epoch_o.number), longint'(epoch_o.band0_index), longint'(epoch_o.band1_index));
      valid_before = epoch_o.valid;
    end
  end

endmodule

module nen_top_commit_record_probe
  import nen_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    rec_valid_o,
    input logic    rec_ready_i,
    input record_t rec_o
);

  timeunit 1ps; timeprecision 1fs;

  import nen_top_commit_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && enabled && rec_valid_o && rec_ready_i && rec_o[0][7:0] == 8'h02) begin
      left_set_t l;
      l.at_ps = $realtime;
      l.number = longint'(rec_o[2][127:96]);
      l.index0 = longint'(rec_o[0][127:64]);
      l.cut = rec_o[0][55];
      left.push_back(l);
    end
  end

endmodule
