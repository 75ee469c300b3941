// Loop gain multiply and exponent shift

module ipk_carrier_back_gain #(
    parameter integer ERR_W = 16,
    parameter integer ACC_W = 40
) (
    input  wire                    clk,
    input  wire signed [ERR_W-1:0] err,
    input  wire        [      7:0] mantissa,
    input  wire        [      4:0] exponent,
    input  wire        [      3:0] boost,
    output reg signed  [ACC_W-1:0] term
);

  localparam integer PROD_W = ERR_W + 9;
  localparam integer WIDE_W = 64;
  localparam integer PRE_SHIFT = 36;
  localparam integer SHIFT_BIAS = 14;
  localparam signed [WIDE_W-1:0] MAX_TERM = {{(WIDE_W - ACC_W + 1) {1'b0}}, {(ACC_W - 1) {1'b1}}};
  localparam signed [WIDE_W-1:0] MIN_TERM = -MAX_TERM - 1;

  wire signed [PROD_W-1:0] prod;
  wire signed [WIDE_W-1:0] wide;
  wire        [       5:0] right_shift;
  wire signed [WIDE_W-1:0] shifted;

  // Scale the error by M * 2^(boost - E - 8) into integrator units. The error
  // carries 10 fraction bits and the integrator 40, so the product is placed
  // 36 bits up and shifted right by 14 + E - boost.
  assign prod        = err * $signed({1'b0, mantissa});
  assign wide        = {{(WIDE_W - PROD_W - PRE_SHIFT) {prod[PROD_W-1]}}, prod, {PRE_SHIFT{1'b0}}};
  assign right_shift = SHIFT_BIAS[5:0] + {1'b0, exponent} - {2'b00, boost};
  assign shifted     = wide >>> right_shift;

  // Saturate to the integrator width
  always @(posedge clk) begin
    if (shifted > MAX_TERM) begin
      term <= MAX_TERM[ACC_W-1:0];
    end else if (shifted < MIN_TERM) begin
      term <= MIN_TERM[ACC_W-1:0];
    end else begin
      term <= shifted[ACC_W-1:0];
    end
  end

endmodule
