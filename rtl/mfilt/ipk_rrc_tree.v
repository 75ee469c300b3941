// RRC tap products and adder tree

module ipk_rrc_tree (
    clk,
    rst_n,
    s_pr_valid,
    s_pr_ch,
    s_pr_epoch,
    s_pr_ontime,
    s_pr_symnum,
    s_pr_bank,
    s_pr_apply,
    s_pr_pair_i,
    s_pr_pair_q,
    s_pr_coef,
    m_sg_valid,
    m_sg_ch,
    m_sg_epoch,
    m_sg_ontime,
    m_sg_symnum,
    m_sg_bank,
    m_sg_apply,
    m_sg_part_i,
    m_sg_part_q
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
  input wire rst_n;
  input wire s_pr_valid;
  input wire [CH_W-1:0] s_pr_ch;
  input wire s_pr_epoch;
  input wire s_pr_ontime;
  input wire [SYMNUM_W-1:0] s_pr_symnum;
  input wire s_pr_bank;
  input wire s_pr_apply;
  input wire [MF_UNIQUE*PAIR_W-1:0] s_pr_pair_i;
  input wire [MF_UNIQUE*PAIR_W-1:0] s_pr_pair_q;
  input wire [MF_UNIQUE*COEF_W-1:0] s_pr_coef;
  output wire m_sg_valid;
  output wire [CH_W-1:0] m_sg_ch;
  output wire m_sg_epoch;
  output wire m_sg_ontime;
  output wire [SYMNUM_W-1:0] m_sg_symnum;
  output wire m_sg_bank;
  output wire m_sg_apply;
  output reg [PART_NUM*SUM_W-1:0] m_sg_part_i;
  output reg [PART_NUM*SUM_W-1:0] m_sg_part_q;

  localparam integer CENTRE = MF_UNIQUE - 1;
  localparam integer LEVEL1_NUM = (MF_UNIQUE + 1) / 2;

  integer tap;
  integer node;

  // Unpack the folded pairs and coefficients
  wire signed [PAIR_W-1:0] pair_i[0:MF_UNIQUE-1];
  wire signed [PAIR_W-1:0] pair_q[0:MF_UNIQUE-1];
  wire signed [COEF_W-1:0] coef[0:MF_UNIQUE-1];

  genvar unique_tap;
  generate
    for (unique_tap = 0; unique_tap < MF_UNIQUE; unique_tap = unique_tap + 1) begin : g_unpack
      assign pair_i[unique_tap] = s_pr_pair_i[unique_tap*PAIR_W+:PAIR_W];
      assign pair_q[unique_tap] = s_pr_pair_q[unique_tap*PAIR_W+:PAIR_W];
      assign coef[unique_tap]   = s_pr_coef[unique_tap*COEF_W+:COEF_W];
    end
  endgenerate

  // Stage 2: one multiply per unique tap and rail, summed in pairs
  reg signed [PROD_W-1:0] prod_i[0:MF_UNIQUE-1];
  reg signed [PROD_W-1:0] prod_q[0:MF_UNIQUE-1];
  reg signed [PAIR_SUM_W-1:0] level1_i_reg[0:LEVEL1_NUM-1];
  reg signed [PAIR_SUM_W-1:0] level1_q_reg[0:LEVEL1_NUM-1];

  reg s3_valid_reg;
  reg [CH_W-1:0] s3_ch_reg;
  reg s3_epoch_reg;
  reg s3_ontime_reg;
  reg [SYMNUM_W-1:0] s3_symnum_reg;
  reg s3_bank_reg;
  reg s3_apply_reg;

  always @(*) begin
    for (tap = 0; tap < MF_UNIQUE; tap = tap + 1) begin
      prod_i[tap] = pair_i[tap] * coef[tap];
      prod_q[tap] = pair_q[tap] * coef[tap];
    end
  end

  // A sum of two products stays within one bit more than a product
  always @(posedge clk) begin
    for (node = 0; node < LEVEL1_NUM - 1; node = node + 1) begin
      level1_i_reg[node] <= {prod_i[2*node][PROD_W-1], prod_i[2*node]} +
          {prod_i[2*node+1][PROD_W-1], prod_i[2*node+1]};
      level1_q_reg[node] <= {prod_q[2*node][PROD_W-1], prod_q[2*node]} +
          {prod_q[2*node+1][PROD_W-1], prod_q[2*node+1]};
    end
    level1_i_reg[LEVEL1_NUM-1] <= {prod_i[CENTRE][PROD_W-1], prod_i[CENTRE]};
    level1_q_reg[LEVEL1_NUM-1] <= {prod_q[CENTRE][PROD_W-1], prod_q[CENTRE]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s_pr_valid;
    end
  end

  always @(posedge clk) begin
    s3_ch_reg     <= s_pr_ch;
    s3_epoch_reg  <= s_pr_epoch;
    s3_ontime_reg <= s_pr_ontime;
    s3_symnum_reg <= s_pr_symnum;
    s3_bank_reg   <= s_pr_bank;
    s3_apply_reg  <= s_pr_apply;
  end

  // Stage 3: adder levels two and three, 9 pair sums to 3 partial sums
  wire signed [SUM_W-1:0] level1_i_ext[0:LEVEL1_NUM-1];
  wire signed [SUM_W-1:0] level1_q_ext[0:LEVEL1_NUM-1];
  reg signed [SUM_W-1:0] level2_i[0:4];
  reg signed [SUM_W-1:0] level2_q[0:4];

  genvar level1_node;
  generate
    for (level1_node = 0; level1_node < LEVEL1_NUM; level1_node = level1_node + 1) begin : g_extend
      assign level1_i_ext[level1_node] = {
        {(SUM_W - PAIR_SUM_W) {level1_i_reg[level1_node][PAIR_SUM_W-1]}}, level1_i_reg[level1_node]
      };
      assign level1_q_ext[level1_node] = {
        {(SUM_W - PAIR_SUM_W) {level1_q_reg[level1_node][PAIR_SUM_W-1]}}, level1_q_reg[level1_node]
      };
    end
  endgenerate

  always @(*) begin
    for (node = 0; node < 4; node = node + 1) begin
      level2_i[node] = level1_i_ext[2*node] + level1_i_ext[2*node+1];
      level2_q[node] = level1_q_ext[2*node] + level1_q_ext[2*node+1];
    end
    level2_i[4] = level1_i_ext[LEVEL1_NUM-1];
    level2_q[4] = level1_q_ext[LEVEL1_NUM-1];
    for (node = 0; node < 2; node = node + 1) begin
      m_sg_part_i[node*SUM_W+:SUM_W] = level2_i[2*node] + level2_i[2*node+1];
      m_sg_part_q[node*SUM_W+:SUM_W] = level2_q[2*node] + level2_q[2*node+1];
    end
    m_sg_part_i[2*SUM_W+:SUM_W] = level2_i[4];
    m_sg_part_q[2*SUM_W+:SUM_W] = level2_q[4];
  end

  assign m_sg_valid  = s3_valid_reg;
  assign m_sg_ch     = s3_ch_reg;
  assign m_sg_epoch  = s3_epoch_reg;
  assign m_sg_ontime = s3_ontime_reg;
  assign m_sg_symnum = s3_symnum_reg;
  assign m_sg_bank   = s3_bank_reg;
  assign m_sg_apply  = s3_apply_reg;

endmodule
