// Cover points of the whole block, bound into every nen_top.
module nen_top_cover
  import nen_pkg::*;
#(
    parameter int unsigned Bands = 2,
    parameter int unsigned Lanes = 6
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Bands-1:0] sample_clk_i,
    input logic [Bands-1:0] sample_rst_ni,
    input logic [Bands-1:0] rf_valid_i,
    input logic             host_access_i,      // AXI4-Lite address or data offered
    input logic [Lanes-1:0] lane_dump_valid_i,
    input logic [Bands-1:0] time_lost_i,
    input logic             epoch_open_i,
    input logic             capture_waiting_i,
    input logic             capture_band_i
);

  localparam int unsigned LanesPerBand = Lanes / Bands;
  localparam int unsigned QuietWidth = 17;

  // TRAFFIC
  // A band carries traffic while one of its lanes has pushed a dump in the last 131,071 core cycles
  // (32 block periods).
  logic [Bands-1:0][QuietWidth-1:0] quiet_q;
  logic [Bands-1:0] traffic;

  for (genvar b = 0; b < Bands; b++) begin : g_traffic
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_q[b] <= '1;
      end else if (|lane_dump_valid_i[b*LanesPerBand+:LanesPerBand]) begin
        quiet_q[b] <= '0;
      end else if (!(&quiet_q[b])) begin
        quiet_q[b] <= quiet_q[b] + 1'b1;
      end
    end

    assign traffic[b] = !(&quiet_q[b]);
  end

  // The traffic seen before a core reset is held through it. This flop has no reset, because the
  // reset it describes would clear it.
  logic traffic_before_q;

  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      traffic_before_q <= |traffic;
    end
  end

  // RESETS ALONE
  // Each reset under traffic with the other domains running, and an access in the first cycle
  // after it ends: an RF sample after a band reset, a register access after the core reset.
  CoverBand0ResetAlone :
  cover property (@(posedge sample_clk_i[0])
      rst_ni && sample_rst_ni[Bands-1] && traffic[0] && !sample_rst_ni[0] ##1
      sample_rst_ni[0] && rf_valid_i[0]);

  CoverBand1ResetAlone :
  cover property (@(posedge sample_clk_i[Bands-1])
      rst_ni && sample_rst_ni[0] && traffic[Bands-1] && !sample_rst_ni[Bands-1] ##1
      sample_rst_ni[Bands-1] && rf_valid_i[Bands-1]);

  CoverCoreResetAlone :
  cover property (@(posedge clk_i)
      (&sample_rst_ni) && traffic_before_q && !rst_ni ##1 rst_ni && host_access_i);

  // BAND RESET WITH AN EPOCH OPEN AND A CAPTURE WAITING
  CoverBandResetEpochCapture :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      time_lost_i[capture_band_i] && epoch_open_i && capture_waiting_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind nen_top nen_top_cover #(
    .Bands(Bands),
    .Lanes(Lanes)
) u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .sample_clk_i     (sample_clk_i),
    .sample_rst_ni    (sample_rst_ni),
    .rf_valid_i       (rf_valid_i),
    .host_access_i    (axil_req_i.ar_valid || axil_req_i.aw_valid || axil_req_i.w_valid),
    .lane_dump_valid_i(lane_dump_valid),
    .time_lost_i      (time_lost),
    .epoch_open_i     (u_epoch.open_q != '0),
    .capture_waiting_i(u_acq.u_capture.waiting_o),
    .capture_band_i   (u_acq.u_capture.result_o.flags.band)
);
