// DUT and register host of an acquisition testbench, included in its module after nen_tb_base.svh.
// The module sets CFG, Bands and HostSeed first, and drives the ring, code RAM and record ports, for
// example from nen_acq_models.svh.

  axil_req_t                 axil_req;
  axil_rsp_t                 axil_rsp;
  logic                      irq;
  ring_rd_req_t  [Bands-1:0] ring_req;
  ring_rd_rsp_t  [Bands-1:0] ring_rsp;
  logic          [Bands-1:0] hold_valid;
  block_num_t    [Bands-1:0] hold_block;
  logic          [Bands-1:0] published_valid = '0;
  block_num_t    [Bands-1:0] published_block = '0;
  logic          [Bands-1:0] band_reset = '0;
  logic                      code_req_valid;
  logic                      code_req_ready;
  code_ram_req_t             code_req;
  code_ram_rsp_t             code_rsp;
  logic                      rec_valid;
  logic                      rec_ready = 1'b0;
  record_t                   rec;

  nen_acq #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axil_req_i       (axil_req),
      .axil_rsp_o       (axil_rsp),
      .irq_o            (irq),
      .ring_req_o       (ring_req),
      .ring_rsp_i       (ring_rsp),
      .hold_valid_o     (hold_valid),
      .hold_block_o     (hold_block),
      .published_valid_i(published_valid),
      .published_block_i(published_block),
      .band_reset_i     (band_reset),
      .code_req_valid_o (code_req_valid),
      .code_req_ready_i (code_req_ready),
      .code_req_o       (code_req),
      .code_rsp_i       (code_rsp),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec)
  );

  nen_axil_host #(
      .SEED(HostSeed)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );
