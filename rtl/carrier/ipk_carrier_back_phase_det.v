// Decision-directed phase detector

module ipk_carrier_back_phase_det #(
    parameter integer ERR_W = 16
) (
    input  wire                    clk,
    input  wire        [      1:0] mod,
    input  wire signed [     11:0] in_i,
    input  wire signed [     11:0] in_q,
    output reg signed  [ERR_W-1:0] err
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // 2^15 tan(pi/8) and 2^15 / sqrt(2)
  localparam [15:0] TAN_PI_8 = 16'd13573;
  localparam [15:0] INV_SQRT2 = 16'd23170;
  localparam integer MAG_W = SYM_W;
  localparam integer NUM_W = SYM_W + 1;
  localparam integer DIAG_PROD_W = NUM_W + 17;

  wire                          neg_i;
  wire                          neg_q;
  wire        [      MAG_W-1:0] mag_i;
  wire        [      MAG_W-1:0] mag_q;
  wire signed [      NUM_W-1:0] ext_i;
  wire signed [      NUM_W-1:0] ext_q;
  wire signed [      NUM_W-1:0] axis_num;
  wire signed [      NUM_W-1:0] diag_num;

  reg                           diag_mod_reg;
  reg         [      MAG_W-1:0] mag_max_reg;
  reg         [      MAG_W-1:0] mag_min_reg;
  reg signed  [      NUM_W-1:0] axis_num_reg;
  reg signed  [      NUM_W-1:0] diag_num_reg;

  reg                           diag_mod_d2_reg;
  reg         [      MAG_W-1:0] mag_min_d2_reg;
  reg         [     MAG_W+15:0] max_tan_reg;
  reg signed  [      NUM_W-1:0] axis_num_d2_reg;
  reg signed  [      ERR_W-1:0] diag_err_reg;

  // Rounding drops the low bits of the full product
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIAG_PROD_W-1:0] diag_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take signs and magnitudes; sgn(0) is +1
  assign neg_i = in_i[SYM_W-1];
  assign neg_q = in_q[SYM_W-1];
  assign ext_i = {in_i[SYM_W-1], in_i};
  assign ext_q = {in_q[SYM_W-1], in_q};
  assign mag_i = neg_i ? -in_i : in_i;
  assign mag_q = neg_q ? -in_q : in_q;

  // Form Im(y conj d) for the nearest axis point and the nearest diagonal
  assign axis_num = ((mod == MOD_BPSK) || (mag_i >= mag_q)) ? (neg_i ? -ext_q : ext_q) :
                                                              (neg_q ? ext_i : -ext_i);
  assign diag_num = (neg_i ? -ext_q : ext_q) - (neg_q ? -ext_i : ext_i);

  always @(posedge clk) begin
    diag_mod_reg <= (mod == MOD_8PSK);
    mag_max_reg  <= (mag_i >= mag_q) ? mag_i : mag_q;
    mag_min_reg  <= (mag_i >= mag_q) ? mag_q : mag_i;
    axis_num_reg <= axis_num;
    diag_num_reg <= diag_num;
  end

  // Scale both candidates to the error format and weigh the sector bound
  assign diag_prod = diag_num_reg * $signed(
      {1'b0, INV_SQRT2}
  ) + $signed(
      {{(DIAG_PROD_W - 14) {1'b0}}, 14'h2000}
  );

  always @(posedge clk) begin
    diag_mod_d2_reg <= diag_mod_reg;
    mag_min_d2_reg  <= mag_min_reg;
    max_tan_reg     <= mag_max_reg * TAN_PI_8;
    axis_num_d2_reg <= axis_num_reg;
    diag_err_reg    <= diag_prod[ERR_W+13:14];
  end

  // Pick the diagonal when the symbol lies in a diagonal sector
  wire [MAG_W+15:0] min_scaled = {1'b0, mag_min_d2_reg, 15'd0};
  wire signed [ERR_W-1:0] axis_err = {
    {(ERR_W - NUM_W - 1) {axis_num_d2_reg[NUM_W-1]}}, axis_num_d2_reg, 1'b0
  };

  always @(posedge clk) begin
    if (diag_mod_d2_reg && (min_scaled > max_tan_reg)) begin
      err <= diag_err_reg;
    end else begin
      err <= axis_err;
    end
  end

endmodule
