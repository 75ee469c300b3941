// RRC tap products and adder tree of one rail

module ipk_rrc_rail (
    clk,
    s_pr_pair,
    s_pr_coef,
    m_sg_part
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Datapath widths, matched by the symbol gain
  localparam integer PAIR_W = SAMP_W + 1;
  localparam integer PROD_W = PAIR_W + COEF_W;
  localparam integer SUM_W = PROD_W + 5;
  localparam integer PAIR_SUM_W = PROD_W + 1;
  localparam integer PART_NUM = 3;

  input wire clk;
  input wire [MF_UNIQUE*PAIR_W-1:0] s_pr_pair;
  input wire [MF_UNIQUE*COEF_W-1:0] s_pr_coef;
  output reg [PART_NUM*SUM_W-1:0] m_sg_part;

  localparam integer CENTRE = MF_UNIQUE - 1;
  localparam integer LEVEL1_NUM = (MF_UNIQUE + 1) / 2;

  integer tap;
  integer node;

  // Unpack the folded pairs and coefficients
  wire signed [PAIR_W-1:0] pair[0:MF_UNIQUE-1];
  wire signed [COEF_W-1:0] coef[0:MF_UNIQUE-1];

  genvar unique_tap;
  generate
    for (unique_tap = 0; unique_tap < MF_UNIQUE; unique_tap = unique_tap + 1) begin : g_unpack
      assign pair[unique_tap] = s_pr_pair[unique_tap*PAIR_W+:PAIR_W];
      assign coef[unique_tap] = s_pr_coef[unique_tap*COEF_W+:COEF_W];
    end
  endgenerate

  // Stage 2: one multiply per unique tap, summed in pairs
  reg signed [PROD_W-1:0] prod[0:MF_UNIQUE-1];
  reg signed [PAIR_SUM_W-1:0] level1_reg[0:LEVEL1_NUM-1];

  always @(*) begin
    for (tap = 0; tap < MF_UNIQUE; tap = tap + 1) begin
      prod[tap] = pair[tap] * coef[tap];
    end
  end

  // A sum of two products stays within one bit more than a product
  always @(posedge clk) begin
    for (node = 0; node < LEVEL1_NUM - 1; node = node + 1) begin
      level1_reg[node] <= {prod[2*node][PROD_W-1], prod[2*node]} +
          {prod[2*node+1][PROD_W-1], prod[2*node+1]};
    end
    level1_reg[LEVEL1_NUM-1] <= {prod[CENTRE][PROD_W-1], prod[CENTRE]};
  end

  // Stage 3: adder levels two and three, 9 pair sums to 3 partial sums
  wire signed [SUM_W-1:0] level1_ext[0:LEVEL1_NUM-1];
  reg signed [SUM_W-1:0] level2[0:4];

  genvar level1_node;
  generate
    for (level1_node = 0; level1_node < LEVEL1_NUM; level1_node = level1_node + 1) begin : g_extend
      assign level1_ext[level1_node] = {
        {(SUM_W - PAIR_SUM_W) {level1_reg[level1_node][PAIR_SUM_W-1]}}, level1_reg[level1_node]
      };
    end
  endgenerate

  always @(*) begin
    for (node = 0; node < 4; node = node + 1) begin
      level2[node] = level1_ext[2*node] + level1_ext[2*node+1];
    end
    level2[4] = level1_ext[LEVEL1_NUM-1];
    for (node = 0; node < 2; node = node + 1) begin
      m_sg_part[node*SUM_W+:SUM_W] = level2[2*node] + level2[2*node+1];
    end
    m_sg_part[2*SUM_W+:SUM_W] = level2[4];
  end

endmodule
