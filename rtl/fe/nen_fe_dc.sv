// DC removal and pulse blanking of one band, one entry every four cycles.
module nen_fe_dc
  import nen_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  fe_token_t                      in_token_i,         // raw 4-bit input, sign-extended
    input  logic                           dc_enable_i,        // staged settings
    input  logic      [FeDcShiftWidth-1:0] dc_shift_i,
    input  logic                           blank_enable_i,
    input  logic      [  FeBlankWidth-1:0] blank_threshold_i,
    input  logic      [  FeBlankWidth-1:0] blank_hold_i,
    output logic                           out_valid_o,
    output fe_token_t                      out_token_o
);

  localparam int unsigned MeanWidth = 32;  // 2^-24 of an input step
  localparam int unsigned ErrorWidth = MeanWidth + 1;
  localparam int unsigned MagWidth = FeDataWidth + 1;

  typedef logic signed [MeanWidth-1:0] mean_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [FeDataWidth-1:0] data_t;

  // ACTIVE SETTINGS
  logic                      dc_enable_q;
  logic [FeDcShiftWidth-1:0] dc_shift_q;
  logic                      blank_enable_q;
  logic [  FeBlankWidth-1:0] blank_threshold_q;
  logic [  FeBlankWidth-1:0] blank_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_enable_q       <= 1'b0;
      dc_shift_q        <= '0;
      blank_enable_q    <= 1'b0;
      blank_threshold_q <= '0;
      blank_hold_q      <= '0;
    end else if (in_valid_i && in_token_i.cfg_load) begin
      dc_enable_q       <= dc_enable_i;
      dc_shift_q        <= dc_shift_i;
      blank_enable_q    <= blank_enable_i;
      blank_threshold_q <= blank_threshold_i;
      blank_hold_q      <= blank_hold_i;
    end
  end

  // STAGE VALIDS
  logic [3:0] stage_q;  // entry in stage 0 to 3
  fe_token_t token_q[4];
  logic apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) token_q[0] <= in_token_i;
    for (int s = 1; s < 4; s++) begin
      if (stage_q[s-1]) token_q[s] <= token_q[s-1];
    end
  end

  // DC MEAN
  // The mean is read in stage 0 and written in stage 2, before the next entry reaches stage 0.
  mean_t mean_q[2];
  error_t error_q[2];
  error_t step_q[2];
  data_t y_q[2];
  data_t y_stage_q[2][2:3];
  logic signed [SampleRailWidth-1:0] x[2];

  assign x[0]  = token_q[0].i[SampleRailWidth-1:0];
  assign x[1]  = token_q[0].q[SampleRailWidth-1:0];
  assign apply = dc_enable_q;

  for (genvar r = 0; r < 2; r++) begin : g_rail
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mean_q[r] <= '0;
      end else if (!dc_enable_q) begin
        mean_q[r] <= '0;
      end else if (stage_q[2] && token_q[2].rf_valid) begin
        mean_q[r] <= mean_q[r] + MeanWidth'(step_q[r]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage_q[0]) begin
        error_q[r] <= (ErrorWidth'(x[r]) <<< 24) - ErrorWidth'(mean_q[r]);
        if (apply) begin
          y_q[r] <= (FeDataWidth'(x[r]) <<< 4) - FeDataWidth'(mean_q[r] >>> 20);
        end else begin
          y_q[r] <= FeDataWidth'(x[r]) <<< 4;
        end
      end
      if (stage_q[1]) begin
        step_q[r] <= error_q[r] >>> dc_shift_q;
        y_stage_q[r][2] <= y_q[r];
      end
      if (stage_q[2]) begin
        y_stage_q[r][3] <= y_stage_q[r][2];
      end
    end
  end

  // BLANKING
  logic [MagWidth-1:0] abs_q[2];
  logic [MagWidth-1:0] magnitude_q;
  logic [FeBlankWidth-1:0] hold_q;
  logic over;
  logic blanked;

  function automatic logic [MagWidth-1:0] magnitude_of(data_t value);
    return value[FeDataWidth-1] ? MagWidth'(-$signed({value[FeDataWidth-1], value})) :
        MagWidth'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      abs_q[0] <= magnitude_of(y_q[0]);
      abs_q[1] <= magnitude_of(y_q[1]);
    end
    if (stage_q[2]) begin
      magnitude_q <= abs_q[0] + abs_q[1];
    end
  end

  assign over = blank_enable_q && (magnitude_q > MagWidth'(blank_threshold_q));
  assign blanked = over || (hold_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (stage_q[3] && token_q[3].rf_valid) begin
      if (over) begin
        hold_q <= blank_hold_q;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // OUTPUT
  fe_token_t out_q;
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= stage_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      out_q.rf_valid <= token_q[3].rf_valid;
      out_q.cfg_load <= token_q[3].cfg_load;
      out_q.blanked  <= token_q[3].rf_valid && blanked;
      if (token_q[3].rf_valid && !blanked) begin
        out_q.i <= y_stage_q[0][3];
        out_q.q <= y_stage_q[1][3];
      end else begin
        out_q.i <= '0;
        out_q.q <= '0;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_token_o = out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  EntriesFourApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |=> !in_valid_i [* 3]);

  MeanBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mean_q[0] >= -(32'sd1 <<< 27) && mean_q[0] <= (32'sd7 <<< 24) &&
      mean_q[1] >= -(32'sd1 <<< 27) && mean_q[1] <= (32'sd7 <<< 24));
`endif

endmodule
