// Snapshot RAM and the carrier wipe that streams every Doppler bin of the snapshot back to back.
module nen_acq_wipe
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    localparam int unsigned SnapWords = acq_snap_words(CFG),
    localparam int unsigned WordAddrWidth = acq_snap_addr_width(CFG)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // capture writes
    input  logic                                 snap_we_i,
    input  logic        [     WordAddrWidth-1:0] snap_addr_i,
    input  logic        [  AcqSnapWordWidth-1:0] snap_wdata_i,
    // sweep
    input  logic                                 start_i,
    input  logic        [AcqPointCountWidth-1:0] points_i,         // T, a multiple of 1,024
    input  logic        [       AcqBinWidth-1:0] bins_i,
    input  logic signed [     AcqPhaseWidth-1:0] doppler_start_i,
    input  logic signed [     AcqPhaseWidth-1:0] doppler_step_i,
    output logic                                 busy_o,
    output logic                                 out_valid_o,
    output logic signed [      AcqWipeWidth-1:0] out_re_o,
    output logic signed [      AcqWipeWidth-1:0] out_im_o
);

  localparam int unsigned SelWidth = $clog2(AcqSnapWordPoints);
  localparam int unsigned SampleWidth = 8;

  typedef enum logic [1:0] {
    WipeIdle,
    WipePrime,  // word 0 on its way
    WipeRun
  } wipe_state_e;

  wipe_state_e                          state_q;
  logic        [AcqPointCountWidth-1:0] point_q;  // t within the bin
  logic        [AcqPointCountWidth-1:0] last_point_q;
  logic        [       AcqBinWidth-1:0] bin_q;
  logic        [       AcqBinWidth-1:0] last_bin_q;
  logic        [     AcqPhaseWidth-1:0] frequency_q;
  logic        [     AcqPhaseWidth-1:0] phase_q;
  logic signed [     AcqPhaseWidth-1:0] step_q;
  logic                                 emit;
  logic                                 bin_end;
  logic        [     WordAddrWidth-1:0] word;
  logic        [     WordAddrWidth-1:0] last_word;
  logic        [          SelWidth-1:0] sel;

  assign emit = (state_q == WipeRun);
  assign bin_end = emit && (point_q == last_point_q);
  assign word = point_q[SelWidth+:WordAddrWidth];
  assign last_word = last_point_q[SelWidth+:WordAddrWidth];
  assign sel = point_q[SelWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WipeIdle;
      point_q <= '0;
      last_point_q <= '0;
      bin_q <= '0;
      last_bin_q <= '0;
      frequency_q <= '0;
      phase_q <= '0;
      step_q <= '0;
    end else begin
      unique case (state_q)
        WipeIdle: begin
          if (start_i) begin
            state_q <= WipePrime;
            point_q <= '0;
            last_point_q <= points_i - 1'b1;
            bin_q <= '0;
            last_bin_q <= bins_i - 1'b1;
            frequency_q <= doppler_start_i;
            phase_q <= '0;
            step_q <= doppler_step_i;
          end
        end
        WipePrime: state_q <= WipeRun;
        WipeRun: begin
          if (bin_end) begin
            point_q <= '0;
            phase_q <= '0;
            frequency_q <= frequency_q + step_q;
            bin_q <= bin_q + 1'b1;
            if (bin_q == last_bin_q) begin
              state_q <= WipeIdle;
            end
          end else begin
            point_q <= point_q + 1'b1;
            phase_q <= phase_q + frequency_q;
          end
        end
        default:   state_q <= WipeIdle;
      endcase
    end
  end

  assign busy_o = (state_q != WipeIdle);

  // SNAPSHOT RAM
  // Word 0 is read while priming, and every later word at the first point of the word before it, wrapping at
  // the end of the bin.
  logic                        read;
  logic [   WordAddrWidth-1:0] read_addr;
  logic [AcqSnapWordWidth-1:0] rdata;
  logic [AcqSnapWordWidth-1:0] next_q;
  logic [AcqSnapWordWidth-1:0] current_q;
  logic [AcqSnapWordWidth-1:0] word_now;
  logic                        fresh_q;

  assign read = (state_q == WipeIdle && start_i) || (emit && sel == '0);
  assign read_addr = (state_q == WipeIdle) ? '0 : (word == last_word) ? '0 : word + 1'b1;

  nen_ram_sp #(
      .WORDS(SnapWords),
      .WIDTH(AcqSnapWordWidth)
  ) u_snapshot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (snap_we_i || read),
      .we_i   (snap_we_i),
      .addr_i (snap_we_i ? snap_addr_i : read_addr),
      .wdata_i(snap_wdata_i),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= read;
    end
  end

  assign word_now = (sel == '0) ? (fresh_q ? rdata : next_q) : current_q;

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      next_q <= rdata;
    end
    if (emit && sel == '0) begin
      current_q <= word_now;
    end
  end

  // ROTATION
  nen_acq_rot #(
      .SideWidth(1)
  ) u_rot (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (emit),
      .sample_i(sample_t'(word_now[SampleWidth*sel+:SampleWidth])),
      .phase_i (phase_q[AcqPhaseWidth-1-:8]),
      .side_i  (1'b0),
      .valid_o (out_valid_o),
      .re_o    (out_re_o),
      .im_o    (out_im_o),
      // No side data is needed here.
      /* verilator lint_off PINCONNECTEMPTY */
      .side_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  CaptureAndSweepApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(snap_we_i && read));

  StartIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == WipeIdle);

  WholeWords :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> points_i[SelWidth-1:0] == '0 && points_i != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
