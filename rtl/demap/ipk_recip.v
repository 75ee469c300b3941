// Pipelined reciprocal

module ipk_recip (
    clk,
    value,
    mantissa,
    exponent
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = 4;
  localparam integer SEED_INDEX_W = 6;
  localparam integer PROD_W = 2 * SCALE_W;
  localparam integer FRAC = SCALE_W - 1;
  // Every seed lies in [0.5, 1), so its top two bits are 01
  localparam integer SEED_W = SCALE_W - 2;
  // 2 - x r0 stays within 255 LSB of one, so only its offset from one is stored
  localparam integer ERROR_W = 9;
  localparam [PROD_W-1:0] HALF_LSB = {{(PROD_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};

  input wire clk;
  input wire [SCALE_W-1:0] value;
  output wire [SCALE_W-1:0] mantissa;
  output wire [EXP_W-1:0] exponent;

  reg [SCALE_W-2:0] norm_reg;
  reg [EXP_W-1:0] norm_exp_reg;
  reg [SCALE_W-2:0] seed_x_reg;
  reg [SEED_W-1:0] seed_reg;
  reg [EXP_W-1:0] seed_exp_reg;
  reg [SCALE_W-1:0] check_reg;
  reg check_sticky_reg;
  reg [SEED_W-1:0] check_seed_reg;
  reg [EXP_W-1:0] check_exp_reg;
  reg signed [ERROR_W-1:0] error_reg;
  reg [SEED_W-1:0] error_seed_reg;
  reg [EXP_W-1:0] error_exp_reg;
  reg [SCALE_W-1:0] result_reg;
  reg [EXP_W-1:0] result_exp_reg;

  reg [EXP_W-1:0] norm_exp_next;
  wire signed [PROD_W-1:0] seed_error;

  // The leading one and the seed's top bits are constant, and bits below the Q1.15 result
  // are truncated away
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SCALE_W-1:0] norm_next;
  wire [SCALE_W-1:0] seed;
  wire [SCALE_W-1:0] error;
  wire [PROD_W-1:0] check_full;
  wire [PROD_W-1:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */

  // Normalize to [1, 2); zero is treated as one and the leading one is not stored
  integer bit_index;
  always @(*) begin
    norm_next     = {1'b1, {(SCALE_W - 1) {1'b0}}};
    norm_exp_next = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < SCALE_W; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        norm_next     = value << (SCALE_W - 1 - bit_index);
        norm_exp_next = bit_index[EXP_W-1:0];
      end
    end
  end

  // Look up the seed from the bits below the leading one
  ipk_recip_rom u_seed_rom (
      .index(norm_reg[SCALE_W-2-:SEED_INDEX_W]),
      .value(seed)
  );

  // Refine once: r1 = r0 (2 - x r0). Bits [30:15] of 2 - x r0 are the negated bits [30:15]
  // of x r0, one less when any bit below them is set.
  assign check_full = {1'b1, seed_x_reg} * {2'b01, seed_reg};
  assign error = {SCALE_W{1'b0}} - check_reg - {{(SCALE_W - 1) {1'b0}}, check_sticky_reg};
  assign seed_error = $signed({3'b001, error_seed_reg}) * error_reg;
  assign refined = {1'b0, 2'b01, error_seed_reg, {FRAC{1'b0}}} + seed_error + HALF_LSB;

  always @(posedge clk) begin
    norm_reg         <= norm_next[SCALE_W-2:0];
    norm_exp_reg     <= norm_exp_next;

    seed_x_reg       <= norm_reg;
    seed_reg         <= seed[SEED_W-1:0];
    seed_exp_reg     <= norm_exp_reg;

    check_reg        <= check_full[FRAC+:SCALE_W];
    check_sticky_reg <= (check_full[FRAC-1:0] != {FRAC{1'b0}});
    check_seed_reg   <= seed_reg;
    check_exp_reg    <= seed_exp_reg;

    error_reg        <= error[ERROR_W-1:0];
    error_seed_reg   <= check_seed_reg;
    error_exp_reg    <= check_exp_reg;

    result_reg       <= refined[FRAC+:SCALE_W];
    result_exp_reg   <= error_exp_reg;
  end

  assign mantissa = result_reg;
  assign exponent = result_exp_reg;

endmodule
