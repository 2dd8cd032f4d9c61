// Ports and instance of the loop engine, included in a testbench module that declares clk and rst_n.

  logic dump_valid;
  logic dump_ready;
  dump_t dump;
  logic update_valid;
  loop_update_t update;
  logic commit_valid;
  logic commit_ready;
  loop_commit_t commit;
  logic coef_valid;
  logic coef_ready;
  loop_coef_write_t coef;
  logic stale_valid;
  channel_t stale_channel;

  nen_loop #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dump_valid_i   (dump_valid),
      .dump_ready_o   (dump_ready),
      .dump_i         (dump),
      .update_valid_o (update_valid),
      .update_o       (update),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit),
      .coef_valid_i   (coef_valid),
      .coef_ready_o   (coef_ready),
      .coef_i         (coef),
      .stale_valid_o  (stale_valid),
      .stale_channel_o(stale_channel)
  );

  // Coefficients from the reference model's 17 values: the FLL discriminator, then the mantissa
  // and shift of each gain.
  function automatic loop_coef_t loop_coef(input int values[17]);
    loop_coef_t c;
    c.fll_four_quadrant = values[0][0];
    c.pll_prop = '{mant: 16'(values[1]), shift: 6'(values[2])};
    c.pll_vel = '{mant: 16'(values[3]), shift: 6'(values[4])};
    c.pll_acc = '{mant: 16'(values[5]), shift: 6'(values[6])};
    c.fll_vel = '{mant: 16'(values[7]), shift: 6'(values[8])};
    c.fll_acc = '{mant: 16'(values[9]), shift: 6'(values[10])};
    c.dll_prop = '{mant: 16'(values[11]), shift: 6'(values[12])};
    c.dll_vel = '{mant: 16'(values[13]), shift: 6'(values[14])};
    c.code_aid = '{mant: 16'(values[15]), shift: 6'(values[16])};
    return c;
  endfunction

  // Reset asserted, with every input of the engine idle and zero.
  function automatic void hold_in_reset();
    rst_n = 1'b0;
    dump_valid = 1'b0;
    commit_valid = 1'b0;
    coef_valid = 1'b0;
    dump = '0;
    commit = '0;
    coef = '0;
  endfunction
