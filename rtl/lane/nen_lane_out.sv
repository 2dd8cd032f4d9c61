// Output FIFOs of a lane: dump records and epoch latches.
module nen_lane_out
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         dump_push_i,
    output logic         dump_room_o,
    input  dump_t        dump_i,
    output logic         dump_valid_o,
    input  logic         dump_ready_i,
    output dump_t        dump_o,
    input  logic         latch_push_i,
    output logic         latch_room_o,
    input  epoch_latch_t latch_i,
    output logic         latch_valid_o,
    input  logic         latch_ready_i,
    output epoch_latch_t latch_o
);

  localparam int unsigned DumpDepth = CFG.lane_dump_depth;
  localparam int unsigned LatchDepth = 4;

  // DUMP FIFO
  nen_fifo_sync #(
      .data_t(dump_t),
      .DEPTH (DumpDepth)
  ) u_dumps (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dump_push_i),
      .in_ready_o (dump_room_o),
      .in_data_i  (dump_i),
      .out_valid_o(dump_valid_o),
      .out_ready_i(dump_ready_i),
      .out_data_o (dump_o),
      /* verilator lint_off PINCONNECTEMPTY */  // the full flag alone holds the datapath
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // LATCH FIFO
  nen_fifo_sync #(
      .data_t(epoch_latch_t),
      .DEPTH (LatchDepth)
  ) u_latches (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (latch_push_i),
      .in_ready_o (latch_room_o),
      .in_data_i  (latch_i),
      .out_valid_o(latch_valid_o),
      .out_ready_i(latch_ready_i),
      .out_data_o (latch_o),
      /* verilator lint_off PINCONNECTEMPTY */  // the full flag alone holds the datapath
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  LatchHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_valid_o && !latch_ready_i |=> latch_valid_o && $stable(
      latch_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
