// Product with the conjugate of the previous power

module ipk_carrier_back_cross #(
    parameter integer IN_W     = 16,
    parameter integer IN_FRAC  = 10,
    parameter integer OUT_W    = 16,
    parameter integer OUT_FRAC = 10
) (
    input  wire                    clk,
    input  wire signed [ IN_W-1:0] now_re,
    input  wire signed [ IN_W-1:0] now_im,
    input  wire signed [ IN_W-1:0] prev_re,
    input  wire signed [ IN_W-1:0] prev_im,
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

  reg signed  [  PROD_W-1:0] rr_reg;
  reg signed  [  PROD_W-1:0] ii_reg;
  reg signed  [  PROD_W-1:0] ir_reg;
  reg signed  [  PROD_W-1:0] ri_reg;
  // Rounding drops the low bits of the sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   SUM_W-1:0] re_full;
  wire signed [   SUM_W-1:0] im_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] re_scaled;
  wire signed [SCALED_W-1:0] im_scaled;

  // Form the four products
  always @(posedge clk) begin
    rr_reg <= now_re * prev_re;
    ii_reg <= now_im * prev_im;
    ir_reg <= now_im * prev_re;
    ri_reg <= now_re * prev_im;
  end

  // Sum, round and saturate
  assign re_full = $signed({rr_reg[PROD_W-1], rr_reg}) + $signed({ii_reg[PROD_W-1], ii_reg}) + HALF;
  assign im_full = $signed({ir_reg[PROD_W-1], ir_reg}) - $signed({ri_reg[PROD_W-1], ri_reg}) + HALF;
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
