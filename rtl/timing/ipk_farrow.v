// Cubic interpolator lane

module ipk_farrow (
    clk,
    mu,
    w1_i,
    w1_q,
    w2_i,
    w2_q,
    w3_i,
    w3_q,
    x2_i,
    x2_q,
    y_i,
    y_q
);

  `include "ipk_params.vh"

  localparam integer MU_W = 16;
  localparam integer TAP_W = 16;
  localparam integer PROD_W = TAP_W + MU_W + 1;
  localparam integer CUBE_W = 18;
  localparam integer CUBE_SHIFT = 14;
  localparam integer FRAC_W = 19;
  localparam integer SUM_W = 36;
  localparam integer Y_FULL_W = SUM_W - FRAC_W;
  localparam signed [Y_FULL_W-1:0] Y_MAX = (1 <<< (SAMP_W - 1)) - 1;
  localparam signed [Y_FULL_W-1:0] Y_MIN = -(1 <<< (SAMP_W - 1));

  input wire clk;
  input wire [MU_W-1:0] mu;
  input wire [TAP_W-1:0] w1_i;
  input wire [TAP_W-1:0] w1_q;
  input wire [TAP_W-1:0] w2_i;
  input wire [TAP_W-1:0] w2_q;
  input wire [TAP_W-1:0] w3_i;
  input wire [TAP_W-1:0] w3_q;
  input wire [SAMP_W-1:0] x2_i;
  input wire [SAMP_W-1:0] x2_q;
  output wire [SAMP_W-1:0] y_i;
  output wire [SAMP_W-1:0] y_q;

  // First stage: mu^2, linear term, mu times the cubic tap
  // Products are truncated to the widths that the next stage uses
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MU_W:0] mu_signed = {1'b0, mu};
  wire [2*MU_W-1:0] mu_square = mu * mu;
  wire signed [PROD_W-1:0] lin_i = $signed(w1_i) * mu_signed;
  wire signed [PROD_W-1:0] lin_q = $signed(w1_q) * mu_signed;
  wire signed [PROD_W-1:0] cube_part_i = $signed(w3_i) * mu_signed;
  wire signed [PROD_W-1:0] cube_part_q = $signed(w3_q) * mu_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [MU_W-1:0] mu2_reg;
  reg signed [PROD_W-1:0] lin_i_reg;
  reg signed [PROD_W-1:0] lin_q_reg;
  reg signed [CUBE_W-1:0] cube_part_i_reg;
  reg signed [CUBE_W-1:0] cube_part_q_reg;
  reg signed [TAP_W-1:0] w2_i_reg;
  reg signed [TAP_W-1:0] w2_q_reg;
  reg signed [SAMP_W-1:0] x2_i_a_reg;
  reg signed [SAMP_W-1:0] x2_q_a_reg;

  always @(posedge clk) begin
    mu2_reg         <= mu_square[2*MU_W-1:MU_W];
    lin_i_reg       <= lin_i;
    lin_q_reg       <= lin_q;
    cube_part_i_reg <= cube_part_i[CUBE_SHIFT+:CUBE_W];
    cube_part_q_reg <= cube_part_q[CUBE_SHIFT+:CUBE_W];
    w2_i_reg        <= w2_i;
    w2_q_reg        <= w2_q;
    x2_i_a_reg      <= x2_i;
    x2_q_a_reg      <= x2_q;
  end

  // Second stage: square and cube terms
  wire signed [MU_W:0] mu2_signed = {1'b0, mu2_reg};
  wire signed [PROD_W-1:0] sq_i = w2_i_reg * mu2_signed;
  wire signed [PROD_W-1:0] sq_q = w2_q_reg * mu2_signed;
  wire signed [CUBE_W+MU_W:0] cube_i = cube_part_i_reg * mu2_signed;
  wire signed [CUBE_W+MU_W:0] cube_q = cube_part_q_reg * mu2_signed;

  reg signed [SUM_W-1:0] lin_i_b_reg;
  reg signed [SUM_W-1:0] lin_q_b_reg;
  reg signed [SUM_W-1:0] sq_i_reg;
  reg signed [SUM_W-1:0] sq_q_reg;
  reg signed [SUM_W-1:0] cube_i_reg;
  reg signed [SUM_W-1:0] cube_q_reg;
  reg signed [SAMP_W-1:0] x2_i_b_reg;
  reg signed [SAMP_W-1:0] x2_q_b_reg;

  always @(posedge clk) begin
    lin_i_b_reg <= {{(SUM_W - PROD_W) {lin_i_reg[PROD_W-1]}}, lin_i_reg};
    lin_q_b_reg <= {{(SUM_W - PROD_W) {lin_q_reg[PROD_W-1]}}, lin_q_reg};
    sq_i_reg    <= {{(SUM_W - PROD_W) {sq_i[PROD_W-1]}}, sq_i};
    sq_q_reg    <= {{(SUM_W - PROD_W) {sq_q[PROD_W-1]}}, sq_q};
    cube_i_reg  <= {{(SUM_W - PROD_W) {cube_i[CUBE_W+MU_W]}}, cube_i[2+:PROD_W]};
    cube_q_reg  <= {{(SUM_W - PROD_W) {cube_q[CUBE_W+MU_W]}}, cube_q[2+:PROD_W]};
    x2_i_b_reg  <= x2_i_a_reg;
    x2_q_b_reg  <= x2_q_a_reg;
  end

  // Third stage: sum, round and saturate
  // The rounding half sits below the shifted sample, so it is merged by
  // concatenation rather than by another adder input.
  wire signed [SUM_W-1:0] base_i = {
    {(SUM_W - SAMP_W - FRAC_W) {x2_i_b_reg[SAMP_W-1]}}, x2_i_b_reg, 1'b1, {(FRAC_W - 1) {1'b0}}
  };
  wire signed [SUM_W-1:0] base_q = {
    {(SUM_W - SAMP_W - FRAC_W) {x2_q_b_reg[SAMP_W-1]}}, x2_q_b_reg, 1'b1, {(FRAC_W - 1) {1'b0}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum_i = base_i + lin_i_b_reg + sq_i_reg + cube_i_reg;
  wire signed [SUM_W-1:0] sum_q = base_q + lin_q_b_reg + sq_q_reg + cube_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [Y_FULL_W-1:0] full_i = sum_i[SUM_W-1:FRAC_W];
  wire signed [Y_FULL_W-1:0] full_q = sum_q[SUM_W-1:FRAC_W];

  reg [SAMP_W-1:0] y_i_reg;
  reg [SAMP_W-1:0] y_q_reg;

  always @(posedge clk) begin
    if (full_i > Y_MAX) begin
      y_i_reg <= Y_MAX[SAMP_W-1:0];
    end else if (full_i < Y_MIN) begin
      y_i_reg <= Y_MIN[SAMP_W-1:0];
    end else begin
      y_i_reg <= full_i[SAMP_W-1:0];
    end
    if (full_q > Y_MAX) begin
      y_q_reg <= Y_MAX[SAMP_W-1:0];
    end else if (full_q < Y_MIN) begin
      y_q_reg <= Y_MIN[SAMP_W-1:0];
    end else begin
      y_q_reg <= full_q[SAMP_W-1:0];
    end
  end

  assign y_i = y_i_reg;
  assign y_q = y_q_reg;

endmodule
