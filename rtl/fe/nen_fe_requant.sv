// Requantizer from Q4 samples to 4-bit two's complement with programmable gain.
module nen_fe_requant
  import nen_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        in_valid_i,
    input  fe_token_t                   in_token_i,
    input  logic      [FeGainWidth-1:0] gain_i,          // staged setting
    output logic                        out_valid_o,
    output sample_t                     out_sample_o,
    output logic                        out_rf_valid_o,
    output logic                        out_blanked_o,
    output logic                        out_cfg_load_o,
    output logic      [FeGainWidth-1:0] gain_o           // setting in use
);

  localparam int unsigned ScaledWidth = FeDataWidth + FeGainWidth + 1;
  localparam int unsigned RoundShift = 9;

  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [SampleRailWidth-1:0] rail_t;

  function automatic rail_t round_saturate(scaled_t value);
    scaled_t rounded;
    rounded = (value + scaled_t'(256)) >>> RoundShift;
    if (rounded > scaled_t'(7)) return rail_t'(7);
    if (rounded < -scaled_t'(8)) return rail_t'(-8);
    return rail_t'(rounded);
  endfunction

  // ACTIVE SETTINGS
  logic [FeGainWidth-1:0] gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else if (in_valid_i && in_token_i.cfg_load) begin
      gain_q <= gain_i;
    end
  end

  // STAGES
  logic [1:0] stage_q;
  fe_token_t token_q;
  scaled_t scaled_q[2];
  logic zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) token_q <= in_token_i;
    if (stage_q[0]) begin
      scaled_q[0] <= scaled_t'(token_q.i) * scaled_t'({1'b0, gain_q});
      scaled_q[1] <= scaled_t'(token_q.q) * scaled_t'({1'b0, gain_q});
      zero_q      <= !token_q.rf_valid || token_q.blanked;
    end
  end

  // OUTPUT
  sample_t sample_q;
  logic valid_q;
  logic rf_valid_q;
  logic blanked_q;
  logic cfg_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= stage_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      sample_q   <= zero_q ? '0 : '{q: round_saturate(scaled_q[1]), i: round_saturate(scaled_q[0])};
      rf_valid_q <= token_q.rf_valid;
      blanked_q  <= token_q.blanked;
      cfg_load_q <= token_q.cfg_load;
    end
  end

  assign out_valid_o    = valid_q;
  assign out_sample_o   = sample_q;
  assign out_rf_valid_o = rf_valid_q;
  assign out_blanked_o  = blanked_q;
  assign out_cfg_load_o = cfg_load_q;
  assign gain_o         = gain_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  EntriesFourApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |=> !in_valid_i [* 3]);
`endif

endmodule
