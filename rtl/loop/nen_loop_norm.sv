// Block-floating scaling of a set of signed values to 16 bits with one shared exponent.
module nen_loop_norm #(
    parameter int unsigned VALUES = 6,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned OutWidth = 16,
    localparam int unsigned LengthWidth = $clog2(WIDTH)
) (
    input  logic                            clk_i,
    input  logic [VALUES-1:0][   WIDTH-1:0] value_i,
    output logic [VALUES-1:0][OutWidth-1:0] value_o
);

  logic [VALUES-1:0][WIDTH-1:0] value_s1_q;
  logic [VALUES-1:0][WIDTH-1:0] value_s2_q;
  logic [WIDTH-2:0] magnitude_s1_q;
  logic [LengthWidth-1:0] length_s2_q;
  logic [WIDTH-2:0] magnitude;
  logic [LengthWidth-1:0] length;
  logic [VALUES-1:0][OutWidth-1:0] scaled;

  // MAGNITUDE BITS
  always_comb begin
    magnitude = '0;
    for (int unsigned j = 0; j < VALUES; j++) begin
      magnitude |= value_i[j][WIDTH-2:0] ^ {(WIDTH - 1) {value_i[j][WIDTH-1]}};
    end
  end

  // BIT LENGTH
  always_comb begin
    length = '0;
    for (int unsigned k = 0; k < WIDTH - 1; k++) begin
      if (magnitude_s1_q[k]) begin
        length = LengthWidth'(k + 1);
      end
    end
  end

  // SHIFT
  // floor(v * 2^15 / 2^length), which always fits in 16 bits
  always_comb begin
    for (int unsigned j = 0; j < VALUES; j++) begin
      scaled[j] = OutWidth'($signed({value_s2_q[j], {(OutWidth - 1) {1'b0}}}) >>> length_s2_q);
    end
  end

  always_ff @(posedge clk_i) begin
    value_s1_q <= value_i;
    magnitude_s1_q <= magnitude;
    value_s2_q <= value_s1_q;
    length_s2_q <= length;
    value_o <= scaled;
  end

endmodule
