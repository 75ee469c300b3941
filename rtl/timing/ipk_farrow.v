// Two-lane cubic interpolator

module ipk_farrow (
    clk,
    mu0,
    mu1,
    w1_i,
    w1_q,
    w2_i,
    w2_q,
    w3_i,
    w3_q,
    x2_i,
    x2_q,
    y0_i,
    y0_q,
    y1_i,
    y1_q
);

  `include "ipk_params.vh"

  localparam integer MU_W = 16;
  localparam integer TAP_W = 16;
  localparam integer CUBE_W = 18;
  localparam integer CUBE_SHIFT = 14;
  localparam integer FRAC_W = 19;
  localparam integer LIN_W = 33;
  localparam integer ACC_W = 34;
  localparam integer TERM_W = 32;
  localparam integer SUM_W = 36;
  localparam integer Y_FULL_W = SUM_W - FRAC_W;
  localparam signed [Y_FULL_W-1:0] Y_MAX = (1 <<< (SAMP_W - 1)) - 1;
  localparam signed [Y_FULL_W-1:0] Y_MIN = -(1 <<< (SAMP_W - 1));

  input wire clk;
  input wire [MU_W-1:0] mu0;
  input wire [MU_W-1:0] mu1;
  input wire [TAP_W-1:0] w1_i;
  input wire [TAP_W-1:0] w1_q;
  input wire [TAP_W-1:0] w2_i;
  input wire [TAP_W-1:0] w2_q;
  input wire [TAP_W-1:0] w3_i;
  input wire [TAP_W-1:0] w3_q;
  input wire [SAMP_W-1:0] x2_i;
  input wire [SAMP_W-1:0] x2_q;
  output wire [SAMP_W-1:0] y0_i;
  output wire [SAMP_W-1:0] y0_q;
  output wire [SAMP_W-1:0] y1_i;
  output wire [SAMP_W-1:0] y1_q;

  // Saturate to the sample width
  function automatic [SAMP_W-1:0] saturate;
    input signed [Y_FULL_W-1:0] full;
    begin
      if (full > Y_MAX) begin
        saturate = Y_MAX[SAMP_W-1:0];
      end else if (full < Y_MIN) begin
        saturate = Y_MIN[SAMP_W-1:0];
      end else begin
        saturate = full[SAMP_W-1:0];
      end
    end
  endfunction

  // First stage: mu^2, linear term plus sample, mu times the cubic tap
  // The rounding half sits below the shifted sample, so it is merged by
  // concatenation. The cubic product fits 32 bits, so only its bits 31 to 14
  // are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MU_W:0] mu0_signed = {1'b0, mu0};
  wire signed [MU_W:0] mu1_signed = {1'b0, mu1};
  wire [2*MU_W-1:0] mu0_square = mu0 * mu0;
  wire [2*MU_W-1:0] mu1_square = mu1 * mu1;
  wire signed [LIN_W-1:0] base_i = {
    {(LIN_W - SAMP_W - FRAC_W) {x2_i[SAMP_W-1]}}, x2_i, 1'b1, {(FRAC_W - 1) {1'b0}}
  };
  wire signed [LIN_W-1:0] base_q = {
    {(LIN_W - SAMP_W - FRAC_W) {x2_q[SAMP_W-1]}}, x2_q, 1'b1, {(FRAC_W - 1) {1'b0}}
  };
  wire signed [LIN_W-1:0] lin0_i = $signed(w1_i) * mu0_signed + base_i;
  wire signed [LIN_W-1:0] lin0_q = $signed(w1_q) * mu0_signed + base_q;
  wire signed [LIN_W-1:0] lin1_i = $signed(w1_i) * mu1_signed + base_i;
  wire signed [LIN_W-1:0] lin1_q = $signed(w1_q) * mu1_signed + base_q;
  wire signed [LIN_W-1:0] cube0_part_i = $signed(w3_i) * mu0_signed;
  wire signed [LIN_W-1:0] cube0_part_q = $signed(w3_q) * mu0_signed;
  wire signed [LIN_W-1:0] cube1_part_i = $signed(w3_i) * mu1_signed;
  wire signed [LIN_W-1:0] cube1_part_q = $signed(w3_q) * mu1_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [MU_W-1:0] mu0_square_reg;
  reg [MU_W-1:0] mu1_square_reg;
  reg signed [LIN_W-1:0] lin0_i_reg;
  reg signed [LIN_W-1:0] lin0_q_reg;
  reg signed [LIN_W-1:0] lin1_i_reg;
  reg signed [LIN_W-1:0] lin1_q_reg;
  reg signed [CUBE_W-1:0] cube0_part_i_reg;
  reg signed [CUBE_W-1:0] cube0_part_q_reg;
  reg signed [CUBE_W-1:0] cube1_part_i_reg;
  reg signed [CUBE_W-1:0] cube1_part_q_reg;
  reg signed [TAP_W-1:0] w2_i_reg;
  reg signed [TAP_W-1:0] w2_q_reg;

  always @(posedge clk) begin
    mu0_square_reg   <= mu0_square[2*MU_W-1:MU_W];
    mu1_square_reg   <= mu1_square[2*MU_W-1:MU_W];
    lin0_i_reg       <= lin0_i;
    lin0_q_reg       <= lin0_q;
    lin1_i_reg       <= lin1_i;
    lin1_q_reg       <= lin1_q;
    cube0_part_i_reg <= cube0_part_i[CUBE_SHIFT+:CUBE_W];
    cube0_part_q_reg <= cube0_part_q[CUBE_SHIFT+:CUBE_W];
    cube1_part_i_reg <= cube1_part_i[CUBE_SHIFT+:CUBE_W];
    cube1_part_q_reg <= cube1_part_q[CUBE_SHIFT+:CUBE_W];
    w2_i_reg         <= w2_i;
    w2_q_reg         <= w2_q;
  end

  // Second stage: square term into the sum, cube term
  // The cube product is divided by four and fits 32 bits, so its top and low
  // two bits are dropped
  wire signed [MU_W:0] mu0_square_signed = {1'b0, mu0_square_reg};
  wire signed [MU_W:0] mu1_square_signed = {1'b0, mu1_square_reg};
  wire signed [ACC_W-1:0] acc0_i = w2_i_reg * mu0_square_signed + lin0_i_reg;
  wire signed [ACC_W-1:0] acc0_q = w2_q_reg * mu0_square_signed + lin0_q_reg;
  wire signed [ACC_W-1:0] acc1_i = w2_i_reg * mu1_square_signed + lin1_i_reg;
  wire signed [ACC_W-1:0] acc1_q = w2_q_reg * mu1_square_signed + lin1_q_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CUBE_W+MU_W:0] cube0_i = cube0_part_i_reg * mu0_square_signed;
  wire signed [CUBE_W+MU_W:0] cube0_q = cube0_part_q_reg * mu0_square_signed;
  wire signed [CUBE_W+MU_W:0] cube1_i = cube1_part_i_reg * mu1_square_signed;
  wire signed [CUBE_W+MU_W:0] cube1_q = cube1_part_q_reg * mu1_square_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [ACC_W-1:0] acc0_i_reg;
  reg signed [ACC_W-1:0] acc0_q_reg;
  reg signed [ACC_W-1:0] acc1_i_reg;
  reg signed [ACC_W-1:0] acc1_q_reg;
  reg signed [TERM_W-1:0] cube0_i_reg;
  reg signed [TERM_W-1:0] cube0_q_reg;
  reg signed [TERM_W-1:0] cube1_i_reg;
  reg signed [TERM_W-1:0] cube1_q_reg;

  always @(posedge clk) begin
    acc0_i_reg  <= acc0_i;
    acc0_q_reg  <= acc0_q;
    acc1_i_reg  <= acc1_i;
    acc1_q_reg  <= acc1_q;
    cube0_i_reg <= cube0_i[2+:TERM_W];
    cube0_q_reg <= cube0_q[2+:TERM_W];
    cube1_i_reg <= cube1_i[2+:TERM_W];
    cube1_q_reg <= cube1_q[2+:TERM_W];
  end

  // Third stage: sum, round and saturate
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum0_i = {{(SUM_W - ACC_W) {acc0_i_reg[ACC_W-1]}}, acc0_i_reg} +
      {{(SUM_W - TERM_W) {cube0_i_reg[TERM_W-1]}}, cube0_i_reg};
  wire signed [SUM_W-1:0] sum0_q = {{(SUM_W - ACC_W) {acc0_q_reg[ACC_W-1]}}, acc0_q_reg} +
      {{(SUM_W - TERM_W) {cube0_q_reg[TERM_W-1]}}, cube0_q_reg};
  wire signed [SUM_W-1:0] sum1_i = {{(SUM_W - ACC_W) {acc1_i_reg[ACC_W-1]}}, acc1_i_reg} +
      {{(SUM_W - TERM_W) {cube1_i_reg[TERM_W-1]}}, cube1_i_reg};
  wire signed [SUM_W-1:0] sum1_q = {{(SUM_W - ACC_W) {acc1_q_reg[ACC_W-1]}}, acc1_q_reg} +
      {{(SUM_W - TERM_W) {cube1_q_reg[TERM_W-1]}}, cube1_q_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SAMP_W-1:0] y0_i_reg;
  reg [SAMP_W-1:0] y0_q_reg;
  reg [SAMP_W-1:0] y1_i_reg;
  reg [SAMP_W-1:0] y1_q_reg;

  always @(posedge clk) begin
    y0_i_reg <= saturate(sum0_i[SUM_W-1:FRAC_W]);
    y0_q_reg <= saturate(sum0_q[SUM_W-1:FRAC_W]);
    y1_i_reg <= saturate(sum1_i[SUM_W-1:FRAC_W]);
    y1_q_reg <= saturate(sum1_q[SUM_W-1:FRAC_W]);
  end

  assign y0_i = y0_i_reg;
  assign y0_q = y0_q_reg;
  assign y1_i = y1_i_reg;
  assign y1_q = y1_q_reg;

endmodule
