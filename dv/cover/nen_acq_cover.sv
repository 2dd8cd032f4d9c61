// Cover points of acquisition outcomes, bound into every nen_acq.
module nen_acq_cover
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter int unsigned Bands = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              rec_valid_i,
    input logic              rec_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // type, status and detection only
    input beat_t             head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              capture_waiting_i,
    input logic              capture_band_i,
    input logic  [Bands-1:0] band_reset_i
);

  // A result record carries the status in bits 50 to 48 and the detection in bit 51 of its
  // first beat.
  logic        result;
  acq_status_e status;
  logic        detected;

  assign result   = rec_valid_i && rec_ready_i && (rec_type_e'(head_i[7:0]) == RecAcq);
  assign status   = acq_status_e'(head_i[50:48]);
  assign detected = head_i[51];

  /* verilator lint_off SYNCASYNCNET */
  CoverAcqDetected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result && status == AcqDone && detected);

  CoverAcqNotDetected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result && status == AcqDone && !detected);

  CoverAcqLate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result && status == AcqLate);

  CoverAcqBandReset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result && status == AcqBandReset);

  CoverAcqNoSnapshot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result && status == AcqNoSnapshot);

  CoverCaptureWaitBandReset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      capture_waiting_i && band_reset_i[capture_band_i]);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind nen_acq nen_acq_cover #(
    .Bands(Bands)
) u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rec_valid_i      (rec_valid_o),
    .rec_ready_i      (rec_ready_i),
    .head_i           (rec_o[0]),
    .capture_waiting_i(u_capture.waiting_o),
    .capture_band_i   (u_capture.result_o.flags.band),
    .band_reset_i     (band_reset_i)
);
