// Pipelined base-2 logarithm

module ipk_log2 #(
    parameter integer IN_W = 32,
    parameter integer OUT_W = $clog2(IN_W + 1) + 6,
    parameter integer ZERO_LOG = 0
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] in_value,
    output wire [OUT_W-1:0] out_log
);

  localparam integer FRAC_W = 6;
  localparam integer MANT_W = 8;
  localparam integer SEG_W = 4;
  localparam integer EXP_W = (IN_W > 1) ? $clog2(IN_W) : 1;
  localparam integer NORM_W = IN_W + MANT_W;
  localparam integer DROP_W = MANT_W - FRAC_W;
  localparam [MANT_W:0] ROUND_HALF = 1 << (DROP_W - 1);
  localparam integer TOP_INDEX = IN_W - 1;
  localparam [EXP_W-1:0] TOP_BIT = TOP_INDEX[EXP_W-1:0];
  localparam [OUT_W-1:0] ZERO_OUT = ZERO_LOG[OUT_W-1:0];

  reg     [  IN_W-1:0] value_reg;
  reg                  zero_reg;
  reg                  zero_norm_reg;
  reg     [ EXP_W-1:0] exponent_reg;
  reg     [ EXP_W-1:0] exponent_norm_reg;
  reg     [MANT_W-1:0] mant_reg;
  reg     [ OUT_W-1:0] log_reg;
  reg     [ EXP_W-1:0] exponent_next;
  reg     [MANT_W-1:0] correction;
  wire    [  MANT_W:0] mant_sum;
  wire    [ EXP_W-1:0] norm_shift;

  // Only the bits just below the leading one and the rounded fraction are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [NORM_W-1:0] normalized;
  wire    [  MANT_W:0] frac_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ OUT_W-1:0] log_next;

  // Find the leading one
  integer              bit_index;
  always @(*) begin
    exponent_next = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (in_value[bit_index]) begin
        exponent_next = bit_index[EXP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    value_reg    <= in_value;
    zero_reg     <= (in_value == {IN_W{1'b0}});
    exponent_reg <= exponent_next;
  end

  // Shift the leading one out of the top and keep the bits below it
  assign norm_shift = TOP_BIT - exponent_reg;
  assign normalized = {value_reg, {MANT_W{1'b0}}} << norm_shift;

  always @(posedge clk) begin
    zero_norm_reg     <= zero_reg;
    exponent_norm_reg <= exponent_reg;
    mant_reg          <= normalized[NORM_W-2-:MANT_W];
  end

  // Correct log2(1 + m) - m per sixteenth of the octave, in 1/256 units
  always @(*) begin
    case (mant_reg[MANT_W-1-:SEG_W])
      4'd0:    correction = 8'd3;
      4'd1:    correction = 8'd9;
      4'd2:    correction = 8'd14;
      4'd3:    correction = 8'd17;
      4'd4:    correction = 8'd20;
      4'd5:    correction = 8'd21;
      4'd6:    correction = 8'd22;
      4'd7:    correction = 8'd22;
      4'd8:    correction = 8'd21;
      4'd9:    correction = 8'd20;
      4'd10:   correction = 8'd18;
      4'd11:   correction = 8'd16;
      4'd12:   correction = 8'd13;
      4'd13:   correction = 8'd10;
      4'd14:   correction = 8'd6;
      default: correction = 8'd2;
    endcase
  end

  // Round the fraction to 1/64; a carry moves into the integer part, and zero
  // maps to ZERO_LOG
  assign mant_sum = {1'b0, mant_reg} + {1'b0, correction};
  assign frac_rounded = mant_sum + ROUND_HALF;
  assign log_next = {{(OUT_W - EXP_W - FRAC_W) {1'b0}}, exponent_norm_reg, {FRAC_W{1'b0}}}
      + {{(OUT_W - (MANT_W + 1 - DROP_W)) {1'b0}}, frac_rounded[MANT_W:DROP_W]};

  always @(posedge clk) begin
    log_reg <= zero_norm_reg ? ZERO_OUT : log_next;
  end

  assign out_log = log_reg;

endmodule
