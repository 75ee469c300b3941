// Renormalized complex square

module ipk_carrier_back_square #(
    parameter integer IN_W     = 16,
    parameter integer IN_FRAC  = 10,
    parameter integer OUT_W    = 16,
    parameter integer OUT_FRAC = 10
) (
    input  wire                    clk,
    input  wire signed [ IN_W-1:0] in_re,
    input  wire signed [ IN_W-1:0] in_im,
    output reg signed  [OUT_W-1:0] out_re,
    output reg signed  [OUT_W-1:0] out_im
);

  localparam integer PROD_W = 2 * IN_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer SHIFT = 2 * IN_FRAC - OUT_FRAC;
  localparam integer SCALED_W = SUM_W - SHIFT;
  localparam signed [SUM_W-1:0] HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
  localparam signed [SCALED_W-1:0] MAX_OUT = {
    {(SCALED_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}
  };
  localparam signed [SCALED_W-1:0] MIN_OUT = -MAX_OUT - 1;

  reg signed  [  PROD_W-1:0] re_sq_reg;
  reg signed  [  PROD_W-1:0] im_sq_reg;
  reg signed  [  PROD_W-1:0] cross_reg;
  // Rounding drops the low bits of the sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   SUM_W-1:0] re_full;
  wire signed [   SUM_W-1:0] im_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] re_scaled;
  wire signed [SCALED_W-1:0] im_scaled;

  // Form the three products
  always @(posedge clk) begin
    re_sq_reg <= in_re * in_re;
    im_sq_reg <= in_im * in_im;
    cross_reg <= in_re * in_im;
  end

  // Sum, round and saturate
  assign re_full = $signed(
      {re_sq_reg[PROD_W-1], re_sq_reg}
  ) - $signed(
      {im_sq_reg[PROD_W-1], im_sq_reg}
  ) + HALF;
  assign im_full = $signed({cross_reg, 1'b0}) + HALF;
  assign re_scaled = re_full[SUM_W-1:SHIFT];
  assign im_scaled = im_full[SUM_W-1:SHIFT];

  always @(posedge clk) begin
    if (re_scaled > MAX_OUT) begin
      out_re <= MAX_OUT[OUT_W-1:0];
    end else if (re_scaled < MIN_OUT) begin
      out_re <= MIN_OUT[OUT_W-1:0];
    end else begin
      out_re <= re_scaled[OUT_W-1:0];
    end
    if (im_scaled > MAX_OUT) begin
      out_im <= MAX_OUT[OUT_W-1:0];
    end else if (im_scaled < MIN_OUT) begin
      out_im <= MIN_OUT[OUT_W-1:0];
    end else begin
      out_im <= im_scaled[OUT_W-1:0];
    end
  end

endmodule
