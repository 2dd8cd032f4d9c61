// Search of a snapshot: code transform, then every bin through wipe, both transforms and the sums.
module nen_acq_search
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type code_req_t = nen_pkg::code_ram_req_t,
    parameter type code_rsp_t = nen_pkg::code_ram_rsp_t,
    localparam int unsigned SnapAddrWidth = acq_snap_addr_width(CFG)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  acq_job_t                                job_i,
    input  logic           [AcqPointCountWidth-1:0] points_i,          // T
    output logic                                    done_o,            // strobe, every bin is in
    // capture writes to the snapshot
    input  logic                                    snap_we_i,
    input  logic           [     SnapAddrWidth-1:0] snap_addr_i,
    input  logic           [  AcqSnapWordWidth-1:0] snap_wdata_i,
    // code RAM port
    output logic                                    code_req_valid_o,
    input  logic                                    code_req_ready_i,
    output code_req_t                               code_req_o,
    input  code_rsp_t                               code_rsp_i,
    // results
    output acq_bin_peak_t                           best_o,
    output logic           [       AcqBinWidth-1:0] best_bin_o,
    output logic           [     AcqNoiseWidth-1:0] noise_o,
    input  logic                                    read_i,
    input  logic           [       AcqBinWidth-1:0] read_bin_i,
    output acq_bin_entry_t                          read_entry_o
);

  typedef enum logic [2:0] {
    SearchIdle,
    SearchCode,       // replica into the forward transform
    SearchCodeFlush,  // forward transform emptied, code spectrum stored
    SearchData,       // every bin into the forward transform
    SearchDataFlush,  // forward transform emptied
    SearchDrain,      // inverse transform emptied
    SearchFinish      // last sums into the peak stage
  } search_state_e;

  search_state_e                    state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // code fields go to the replica at the start
  acq_job_t                         job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             flush_inverse_q;

  // ==========================================================================
  // REPLICA AND WIPE
  // ==========================================================================
  logic                             replica_busy;
  logic                             replica_valid;
  logic signed   [AcqSpecWidth-1:0] replica_value;
  logic                             wipe_busy;
  logic                             wipe_valid;
  logic signed   [AcqWipeWidth-1:0] wipe_re;
  logic signed   [AcqWipeWidth-1:0] wipe_im;
  logic                             data_start;

  nen_acq_replica #(
      .code_req_t(code_req_t),
      .code_rsp_t(code_rsp_t)
  ) u_replica (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .code_i         (job_i.code),
      .start_chip_i   (job_i.start_chip),
      .code_step_i    (job_i.code_step),
      .log2_points_i  (job_i.log2_points),
      .half_i         (job_i.half),
      .busy_o         (replica_busy),
      .out_valid_o    (replica_valid),
      .out_value_o    (replica_value),
      .ram_req_valid_o(code_req_valid_o),
      .ram_req_ready_i(code_req_ready_i),
      .ram_req_o      (code_req_o),
      .ram_rsp_i      (code_rsp_i)
  );

  nen_acq_wipe #(
      .CFG(CFG)
  ) u_wipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .snap_we_i      (snap_we_i),
      .snap_addr_i    (snap_addr_i),
      .snap_wdata_i   (snap_wdata_i),
      .start_i        (data_start),
      .points_i       (points_i),
      .bins_i         (job_q.bin_count),
      .doppler_start_i(job_q.doppler_start),
      .doppler_step_i (job_q.doppler_step),
      .busy_o         (wipe_busy),
      .out_valid_o    (wipe_valid),
      .out_re_o       (wipe_re),
      .out_im_o       (wipe_im)
  );

  // ==========================================================================
  // FORWARD TRANSFORM, PRODUCT, INVERSE TRANSFORM
  // ==========================================================================
  logic                          forward_advance;
  logic                          forward_data;
  logic signed [AcqFftWidth-1:0] forward_in_re;
  logic signed [AcqFftWidth-1:0] forward_in_im;
  logic                          forward_valid;
  logic                          forward_first;
  logic signed [AcqFftWidth-1:0] forward_re;
  logic signed [AcqFftWidth-1:0] forward_im;
  logic                          forward_idle;

  logic                          product_valid;
  logic signed [AcqFftWidth-1:0] product_re;
  logic signed [AcqFftWidth-1:0] product_im;
  logic                          spec_busy;

  logic                          inverse_advance;
  logic                          inverse_valid;
  logic                          inverse_first;
  logic signed [AcqFftWidth-1:0] inverse_re;
  logic signed [AcqFftWidth-1:0] inverse_im;
  logic                          inverse_idle;

  always_comb begin
    forward_advance = 1'b0;
    forward_data = 1'b0;
    forward_in_re = '0;
    forward_in_im = '0;
    unique case (state_q)
      SearchCode: begin
        forward_advance = replica_valid;
        forward_data = 1'b1;
        forward_in_re = AcqFftWidth'(replica_value);
      end
      SearchCodeFlush, SearchDataFlush: begin
        forward_advance = !forward_idle;
      end
      SearchData: begin
        forward_advance = wipe_valid;
        forward_data = 1'b1;
        forward_in_re = AcqFftWidth'(wipe_re);
        forward_in_im = AcqFftWidth'(wipe_im);
      end
      default: ;
    endcase
  end

  nen_acq_fft #(
      .CFG      (CFG),
      .Inverse  (1'b0),
      .MinLog2  (AcqMinLog2),
      .DataWidth(AcqFftWidth)
  ) u_forward (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .log2_points_i(job_q.log2_points),
      .advance_i    (forward_advance),
      .data_i       (forward_data),
      .in_re_i      (forward_in_re),
      .in_im_i      (forward_in_im),
      .out_valid_o  (forward_valid),
      .out_first_o  (forward_first),
      .out_re_o     (forward_re),
      .out_im_o     (forward_im),
      .idle_o       (forward_idle)
  );

  nen_acq_spec #(
      .CFG(CFG)
  ) u_spec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .data_start_i (data_start),
      .code_i       (state_q == SearchCode || state_q == SearchCodeFlush),
      .log2_points_i(job_q.log2_points),
      .in_valid_i   (forward_valid),
      .in_first_i   (forward_first),
      .in_re_i      (forward_re),
      .in_im_i      (forward_im),
      .busy_o       (spec_busy),
      .out_valid_o  (product_valid),
      .out_re_o     (product_re),
      .out_im_o     (product_im)
  );

  // The inverse transform steps with every product and, once the last product is in, with flush points.
  assign inverse_advance = product_valid || (flush_inverse_q && !inverse_idle);

  nen_acq_fft #(
      .CFG      (CFG),
      .Inverse  (1'b1),
      .MinLog2  (AcqMinLog2),
      .DataWidth(AcqFftWidth)
  ) u_inverse (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .log2_points_i(job_q.log2_points),
      .advance_i    (inverse_advance),
      .data_i       (product_valid),
      .in_re_i      (product_re),
      .in_im_i      (product_im),
      .out_valid_o  (inverse_valid),
      .out_first_o  (inverse_first),
      .out_re_o     (inverse_re),
      .out_im_o     (inverse_im),
      .idle_o       (inverse_idle)
  );

  // ==========================================================================
  // SUMS AND PEAKS
  // ==========================================================================
  logic                            coherent_valid;
  logic signed [  AcqCohWidth-1:0] coherent_re;
  logic signed [  AcqCohWidth-1:0] coherent_im;
  logic        [  AcqLagWidth-1:0] coherent_index;
  logic                            coherent_first;
  logic                            coherent_last;
  logic                            power_valid;
  logic        [AcqPowerWidth-1:0] power;
  logic        [  AcqLagWidth-1:0] power_index;
  logic                            peak_done;

  nen_acq_coh #(
      .CFG(CFG)
  ) u_coherent (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .log2_points_i(job_q.log2_points),
      .coherent_i   (job_q.coherent),
      .noncoherent_i(job_q.noncoherent),
      .in_valid_i   (inverse_valid),
      .in_first_i   (inverse_first),
      .in_re_i      (inverse_re),
      .in_im_i      (inverse_im),
      .out_valid_o  (coherent_valid),
      .out_re_o     (coherent_re),
      .out_im_o     (coherent_im),
      .out_index_o  (coherent_index),
      .out_first_o  (coherent_first),
      .out_last_o   (coherent_last)
  );

  nen_acq_ncoh #(
      .CFG(CFG)
  ) u_noncoherent (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .log2_points_i(job_q.log2_points),
      .in_valid_i   (coherent_valid),
      .in_re_i      (coherent_re),
      .in_im_i      (coherent_im),
      .in_index_i   (coherent_index),
      .in_first_i   (coherent_first),
      .in_last_i    (coherent_last),
      .out_valid_o  (power_valid),
      .out_power_o  (power),
      .out_index_o  (power_index)
  );

  nen_acq_peak u_peak (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .log2_points_i(job_q.log2_points),
      .half_i       (job_q.half),
      .bins_i       (job_q.bin_count),
      .in_valid_i   (power_valid),
      .in_power_i   (power),
      .in_index_i   (power_index),
      .done_o       (peak_done),
      .best_o       (best_o),
      .best_bin_o   (best_bin_o),
      .noise_o      (noise_o),
      .read_i       (read_i),
      .read_bin_i   (read_bin_i),
      .read_entry_o (read_entry_o)
  );

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  assign data_start = (state_q == SearchCodeFlush) && forward_idle && !spec_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SearchIdle;
      job_q <= '0;
      flush_inverse_q <= 1'b0;
    end else begin
      unique case (state_q)
        SearchIdle: begin
          flush_inverse_q <= 1'b0;
          if (start_i) begin
            job_q   <= job_i;
            state_q <= SearchCode;
          end
        end
        SearchCode: begin
          if (!replica_busy) begin
            state_q <= SearchCodeFlush;
          end
        end
        SearchCodeFlush: begin
          if (data_start) begin
            state_q <= SearchData;
          end
        end
        SearchData: begin
          if (!wipe_busy && !wipe_valid && !data_start) begin
            state_q <= SearchDataFlush;
          end
        end
        SearchDataFlush: begin
          if (forward_idle && !forward_valid && !spec_busy) begin
            flush_inverse_q <= 1'b1;
            state_q <= SearchDrain;
          end
        end
        SearchDrain: begin
          if (inverse_idle) begin
            state_q <= SearchFinish;
          end
        end
        SearchFinish: begin
          if (peak_done) begin
            flush_inverse_q <= 1'b0;
            state_q <= SearchIdle;
          end
        end
        default: state_q <= SearchIdle;
      endcase
    end
  end

  assign done_o = (state_q == SearchFinish) && peak_done;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  StartIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SearchIdle);

  ReplicaOnlyInCode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replica_valid |-> state_q == SearchCode);

  WipeOnlyInData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wipe_valid |-> state_q == SearchData);

  NoProductsInCode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid |-> state_q inside {SearchData, SearchDataFlush});

  InverseDrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SearchFinish |-> !inverse_valid && !product_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
