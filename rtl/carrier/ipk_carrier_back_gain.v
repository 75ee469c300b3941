// Loop gain multiply and exponent shift

module ipk_carrier_back_gain #(
    parameter integer ERR_W = 16,
    parameter integer ACC_W = 40
) (
    input  wire                    clk,
    input  wire signed [ERR_W-1:0] err,
    input  wire        [      7:0] mantissa,
    input  wire        [      5:0] right_shift,
    output reg signed  [ACC_W-1:0] term
);

  localparam integer PROD_W = ERR_W + 9;
  localparam integer WIDE_W = 64;
  localparam integer PRE_SHIFT = 36;
  localparam signed [WIDE_W-1:0] MAX_TERM = {{(WIDE_W - ACC_W + 1) {1'b0}}, {(ACC_W - 1) {1'b1}}};
  localparam signed [WIDE_W-1:0] MIN_TERM = -MAX_TERM - 1;

  reg signed  [PROD_W-1:0] prod_reg;
  reg         [       5:0] right_shift_reg;
  wire signed [WIDE_W-1:0] wide;
  wire signed [WIDE_W-1:0] shifted;

  // Multiply by the mantissa
  always @(posedge clk) begin
    prod_reg        <= err * $signed({1'b0, mantissa});
    right_shift_reg <= right_shift;
  end

  // Shift into integrator units and saturate. The error carries 10 fraction
  // bits and the integrator 40, so the product is placed 36 bits up first.
  assign wide = {{(WIDE_W - PROD_W - PRE_SHIFT) {prod_reg[PROD_W-1]}}, prod_reg, {PRE_SHIFT{1'b0}}};
  assign shifted = wide >>> right_shift_reg;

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
