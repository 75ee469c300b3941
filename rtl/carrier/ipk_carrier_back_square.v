// Renormalized complex square

module ipk_carrier_back_square #(
    parameter integer IN_W     = 14,
    parameter integer IN_FRAC  = 8,
    parameter integer OUT_W    = 14,
    parameter integer OUT_FRAC = 8
) (
    input  wire                    clk,
    input  wire signed [ IN_W-1:0] in_re,
    input  wire signed [ IN_W-1:0] in_im,
    output reg signed  [OUT_W-1:0] out_re,
    output reg signed  [OUT_W-1:0] out_im
);

  localparam integer PROD_W = 2 * IN_W + 1;
  localparam integer SHIFT = 2 * IN_FRAC - OUT_FRAC;
  localparam integer SUM_W = PROD_W - SHIFT;
  localparam signed [PROD_W-1:0] HALF = {{(PROD_W - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
  localparam signed [SUM_W-1:0] MAX_OUT = {{(SUM_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [SUM_W-1:0] MIN_OUT = -MAX_OUT - 1;

  // Rounding drops the low bits of the full products
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] re_full;
  wire signed [PROD_W-1:0] im_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ SUM_W-1:0] re_scaled;
  wire signed [ SUM_W-1:0] im_scaled;

  // Sum the products in one tree and round. The operands are at most 14 bits,
  // so the product tree and its final adder fit one stage.
  assign re_full   = in_re * in_re - in_im * in_im + HALF;
  assign im_full   = ((in_re * in_im) <<< 1) + HALF;
  assign re_scaled = re_full[PROD_W-1:SHIFT];
  assign im_scaled = im_full[PROD_W-1:SHIFT];

  // Saturate to the output width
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
