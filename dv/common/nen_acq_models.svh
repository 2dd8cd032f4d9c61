// Ring ports and code RAM of an acquisition testbench, included after nen_acq_bench.svh. The module
// sets RingSeed and CodeSeed first.

  for (genvar b = 0; b < Bands; b++) begin : g_ring
    nen_ring_port_model #(
        .SEED(RingSeed + b)
    ) u_ring (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (ring_req[b]),
        .rsp_o (ring_rsp[b])
    );
  end

  nen_code_ram_model #(
      .SEED(CodeSeed)
  ) u_code (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(code_req_valid),
      .req_ready_o(code_req_ready),
      .req_i      (code_req),
      .rsp_o      (code_rsp)
  );
