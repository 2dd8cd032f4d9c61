// Register page of one band: front-end settings with their commit, front-end and ring status.
module nen_regs_chan_band
  import nen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // access to this page, already checked by the block
    input  logic [ 7:0] offset_i,
    input  logic        write_i,
    input  logic        read_i,
    input  logic [31:0] wdata_i,
    output logic [31:0] rdata_o,
    output logic        readable_o,
    output logic        writable_o,
    output logic        action_o,    // write-only

    // front end and ring
    output fe_cfg_t      fe_cfg_o,
    output logic         fe_commit_o,
    output logic         fe_clear_o,
    input  fe_status_t   fe_status_i,
    input  smem_status_t smem_status_i,
    input  logic         published_valid_i,
    input  block_num_t   published_block_i
);

  typedef logic [31:0] word_t;

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [7:0] RegFeDc = 8'h00;
  localparam logic [7:0] RegFeBlank = 8'h04;
  localparam logic [7:0] RegFeBlankLevel = 8'h08;
  localparam logic [7:0] RegFeNotch0 = 8'h0C;
  localparam logic [7:0] RegFeNotch1 = 8'h10;
  localparam logic [7:0] RegFeGain = 8'h14;
  localparam logic [7:0] RegFeAgcWindow = 8'h18;
  localparam logic [7:0] RegFeCommit = 8'h1C;
  localparam logic [7:0] RegFeCfgIndexLo = 8'h20;
  localparam logic [7:0] RegFeCfgIndexHi = 8'h24;
  localparam logic [7:0] RegFeDropped = 8'h28;
  localparam logic [7:0] RegFeGaps = 8'h2C;
  localparam logic [7:0] RegFeOverflows = 8'h30;
  localparam logic [7:0] RegFeBlanked = 8'h34;
  localparam logic [7:0] RegFeRestarts = 8'h38;
  localparam logic [7:0] RegFeNotch0Zero = 8'h3C;
  localparam logic [7:0] RegFeNotch1Zero = 8'h40;
  localparam logic [7:0] RegBandStatus = 8'h44;
  localparam logic [7:0] RegBandPublishedLo = 8'h48;
  localparam logic [7:0] RegBandPublishedHi = 8'h4C;
  localparam logic [7:0] RegRingOverruns = 8'h50;
  localparam logic [7:0] RegRingFlushes = 8'h54;
  localparam logic [7:0] RegFeSnapshot = 8'h58;
  localparam logic [7:0] RegFeGainActive = 8'h5C;
  localparam logic [7:0] RegFeNotchStatus = 8'h60;
  localparam logic [7:0] RegFeNotch0WeightI = 8'h64;
  localparam logic [7:0] RegFeNotch0WeightQ = 8'h68;
  localparam logic [7:0] RegFeNotch1WeightI = 8'h6C;
  localparam logic [7:0] RegFeNotch1WeightQ = 8'h70;
  localparam logic [1:0] RegFeAgcBins = 2'b10;  // 0x80 to 0xBC, rail I first

  // reset settings pass the input unchanged
  localparam fe_cfg_t FeCfgReset = '{
      dc_enable: 1'b0,
      dc_shift: '0,
      blank_enable: 1'b0,
      blank_threshold: '0,
      blank_hold: '0,
      notch: '0,
      gain: FeGainWidth'(32),
      agc_window: '0
  };

  fe_cfg_t      stage_q;
  fe_cfg_t      active_q;
  logic         commit_q;
  logic         clear_q;
  word_t        cfg_index_high_q;
  word_t        published_high_q;
  logic         hold_q;
  // The band generation and the two live flags of the copy are never read, and synthesis drops
  // them.
  /* verilator lint_off UNUSEDSIGNAL */
  fe_status_t   fe_snapshot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  smem_status_t smem_snapshot_q;

  // ==========================================================================
  // SNAPSHOT
  // ==========================================================================
  // While the hold bit is set, the statistics read from one copy taken when it was written, so a
  // set of reads cannot straddle a histogram publish or a counter step.
  fe_status_t   fe_view;
  smem_status_t smem_view;

  always_comb begin
    fe_view = fe_status_i;
    if (hold_q) begin
      fe_view               = fe_snapshot_q;
      fe_view.band_gen      = fe_status_i.band_gen;
      fe_view.discontinuity = fe_status_i.discontinuity;
      fe_view.cfg_pending   = fe_status_i.cfg_pending;
    end
  end
  assign smem_view = hold_q ? smem_snapshot_q : smem_status_i;

  // ==========================================================================
  // READ DECODE
  // ==========================================================================
  notch_cfg_t notch;

  assign notch = stage_q.notch[offset_i==RegFeNotch1];

  always_comb begin
    rdata_o    = '0;
    readable_o = 1'b1;
    writable_o = 1'b0;
    action_o   = 1'b0;
    unique case (offset_i)
      RegFeDc: begin
        rdata_o    = word_t'({stage_q.dc_shift, 7'b0, stage_q.dc_enable});
        writable_o = 1'b1;
      end
      RegFeBlank: begin
        rdata_o    = word_t'(stage_q.blank_enable);
        writable_o = 1'b1;
      end
      RegFeBlankLevel: begin
        rdata_o    = {stage_q.blank_hold, stage_q.blank_threshold};
        writable_o = 1'b1;
      end
      RegFeNotch0, RegFeNotch1: begin
        rdata_o    = word_t'({notch.step_shift, 1'b0, notch.pole_shift, 3'b0, notch.enable});
        writable_o = 1'b1;
      end
      RegFeGain: begin
        rdata_o    = word_t'(stage_q.gain);
        writable_o = 1'b1;
      end
      RegFeAgcWindow: begin
        rdata_o    = word_t'(stage_q.agc_window);
        writable_o = 1'b1;
      end
      RegFeCommit: begin
        readable_o = 1'b0;
        action_o   = 1'b1;
      end
      RegFeCfgIndexLo: rdata_o = fe_view.cfg_index[31:0];
      RegFeCfgIndexHi: rdata_o = cfg_index_high_q;
      RegFeDropped: rdata_o = fe_view.dropped;
      RegFeGaps: rdata_o = fe_view.gaps;
      RegFeOverflows: rdata_o = fe_view.overflows;
      RegFeBlanked: rdata_o = fe_view.blanked;
      RegFeRestarts: rdata_o = {fe_view.agc_windows, fe_view.restarts};
      RegFeNotch0Zero: rdata_o = fe_view.notch_z[0];
      RegFeNotch1Zero: rdata_o = fe_view.notch_z[1];
      RegBandStatus: begin
        rdata_o = word_t'({
          fe_view.band_gen,
          5'b0,
          fe_view.cfg_pending,
          fe_view.discontinuity,
          published_valid_i
        });
      end
      RegBandPublishedLo: rdata_o = published_block_i[31:0];
      RegBandPublishedHi: rdata_o = published_high_q;
      RegRingOverruns: rdata_o = smem_view.overruns;
      RegRingFlushes: rdata_o = smem_view.flushes;
      RegFeSnapshot: begin
        rdata_o    = word_t'(hold_q);
        writable_o = 1'b1;
      end
      RegFeGainActive: rdata_o = word_t'(fe_view.gain);
      RegFeNotchStatus: rdata_o = word_t'(fe_view.notch_converged);
      RegFeNotch0WeightI: rdata_o = fe_view.notch_w[0].i;
      RegFeNotch0WeightQ: rdata_o = fe_view.notch_w[0].q;
      RegFeNotch1WeightI: rdata_o = fe_view.notch_w[1].i;
      RegFeNotch1WeightQ: rdata_o = fe_view.notch_w[1].q;
      default: begin
        if (offset_i[7:6] == RegFeAgcBins) begin
          rdata_o = word_t'(fe_view.agc_bins[offset_i[5]][offset_i[4:2]]);
        end else begin
          readable_o = 1'b0;
        end
      end
    endcase
  end

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  // A commit copies the staged settings to the front end, and the next entry it pops adopts them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q         <= FeCfgReset;
      active_q        <= FeCfgReset;
      commit_q        <= 1'b0;
      clear_q         <= 1'b0;
      hold_q          <= 1'b0;
      fe_snapshot_q   <= '0;
      smem_snapshot_q <= '0;
    end else begin
      commit_q <= 1'b0;
      clear_q  <= 1'b0;
      if (write_i) begin
        unique case (offset_i)
          RegFeDc: begin
            stage_q.dc_enable <= wdata_i[0];
            stage_q.dc_shift  <= wdata_i[8+:FeDcShiftWidth];
          end
          RegFeBlank:     stage_q.blank_enable <= wdata_i[0];
          RegFeBlankLevel: begin
            stage_q.blank_threshold <= wdata_i[15:0];
            stage_q.blank_hold      <= wdata_i[31:16];
          end
          RegFeNotch0, RegFeNotch1: begin
            stage_q.notch[offset_i==RegFeNotch1] <= '{
                enable: wdata_i[0],
                pole_shift: wdata_i[4+:FePoleShiftWidth],
                step_shift: wdata_i[8+:FeStepShiftWidth]
            };
          end
          RegFeGain:      stage_q.gain <= wdata_i[FeGainWidth-1:0];
          RegFeAgcWindow: stage_q.agc_window <= wdata_i[AgcCountWidth-1:0];
          RegFeCommit: begin
            if (wdata_i[0]) begin
              active_q <= stage_q;
              commit_q <= 1'b1;
            end
            clear_q <= wdata_i[1];
          end
          RegFeSnapshot: begin
            hold_q <= wdata_i[0];
            if (wdata_i[0]) begin
              fe_snapshot_q   <= fe_status_i;
              smem_snapshot_q <= smem_status_i;
            end
          end
          default:        ;
        endcase
      end
    end
  end

  assign fe_cfg_o    = active_q;
  assign fe_commit_o = commit_q;
  assign fe_clear_o  = clear_q;

  // ==========================================================================
  // WIDE STATUS
  // ==========================================================================
  // The high word of a 64-bit status value is the one captured when its low word was read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_index_high_q <= '0;
      published_high_q <= '0;
    end else if (read_i) begin
      if (offset_i == RegFeCfgIndexLo) begin
        cfg_index_high_q <= fe_view.cfg_index[63:32];
      end
      if (offset_i == RegBandPublishedLo) begin
        published_high_q <= word_t'(published_block_i[BlockNumWidth-1:32]);
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  NotBoth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && read_i));

  WriteLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> writable_o || action_o);

  ReadLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> readable_o);

  CommitPulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_commit_o |=> !fe_commit_o);
`endif

endmodule
