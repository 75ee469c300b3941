// Folded 33-tap RRC filter

module ipk_rrc_filter #(
    parameter integer NUM_CH = 64
) (
    clk,
    rst_n,
    epoch_vec,
    cfg_valid,
    cfg_ch,
    cfg_bank,
    cfg_word,
    cfg_data,
    coef_valid,
    coef_set,
    coef_idx,
    coef_data,
    restart_valid,
    restart_ch,
    s_ip_valid,
    s_ip_ch,
    s_ip_epoch,
    s_ip_count,
    s_ip_ontime,
    s_ip_i0,
    s_ip_q0,
    s_ip_i1,
    s_ip_q1,
    s_ip_symnum,
    s_ip_bank,
    s_ip_apply,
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
  localparam integer PART_NUM = 3;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire cfg_valid;
  input wire [CH_W-1:0] cfg_ch;
  input wire cfg_bank;
  input wire [CFG_WORD_W-1:0] cfg_word;
  input wire [31:0] cfg_data;
  input wire coef_valid;
  input wire [1:0] coef_set;
  input wire [4:0] coef_idx;
  input wire [COEF_W-1:0] coef_data;
  input wire restart_valid;
  input wire [CH_W-1:0] restart_ch;
  input wire s_ip_valid;
  input wire [CH_W-1:0] s_ip_ch;
  input wire s_ip_epoch;
  input wire [1:0] s_ip_count;
  input wire [1:0] s_ip_ontime;
  input wire [SAMP_W-1:0] s_ip_i0;
  input wire [SAMP_W-1:0] s_ip_q0;
  input wire [SAMP_W-1:0] s_ip_i1;
  input wire [SAMP_W-1:0] s_ip_q1;
  input wire [SYMNUM_W-1:0] s_ip_symnum;
  input wire s_ip_bank;
  input wire s_ip_apply;
  output wire m_sg_valid;
  output wire [CH_W-1:0] m_sg_ch;
  output wire m_sg_epoch;
  output wire m_sg_ontime;
  output wire [SYMNUM_W-1:0] m_sg_symnum;
  output wire m_sg_bank;
  output wire m_sg_apply;
  output wire [PART_NUM*SUM_W-1:0] m_sg_part_i;
  output wire [PART_NUM*SUM_W-1:0] m_sg_part_q;

  wire [MF_UNIQUE*PAIR_W-1:0] pr_pair_i;
  wire [MF_UNIQUE*PAIR_W-1:0] pr_pair_q;
  wire [MF_UNIQUE*COEF_W-1:0] pr_coef;

  // Delay line, folded taps, coefficient sets and the slot pipeline
  ipk_rrc_fold #(
      .NUM_CH(NUM_CH)
  ) u_fold (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .cfg_valid    (cfg_valid),
      .cfg_ch       (cfg_ch),
      .cfg_bank     (cfg_bank),
      .cfg_word     (cfg_word),
      .cfg_data     (cfg_data),
      .coef_valid   (coef_valid),
      .coef_set     (coef_set),
      .coef_idx     (coef_idx),
      .coef_data    (coef_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_ip_valid   (s_ip_valid),
      .s_ip_ch      (s_ip_ch),
      .s_ip_epoch   (s_ip_epoch),
      .s_ip_count   (s_ip_count),
      .s_ip_ontime  (s_ip_ontime),
      .s_ip_i0      (s_ip_i0),
      .s_ip_q0      (s_ip_q0),
      .s_ip_i1      (s_ip_i1),
      .s_ip_q1      (s_ip_q1),
      .s_ip_symnum  (s_ip_symnum),
      .s_ip_bank    (s_ip_bank),
      .s_ip_apply   (s_ip_apply),
      .m_sg_valid   (m_sg_valid),
      .m_sg_ch      (m_sg_ch),
      .m_sg_epoch   (m_sg_epoch),
      .m_sg_ontime  (m_sg_ontime),
      .m_sg_symnum  (m_sg_symnum),
      .m_sg_bank    (m_sg_bank),
      .m_sg_apply   (m_sg_apply),
      .m_pr_pair_i  (pr_pair_i),
      .m_pr_pair_q  (pr_pair_q),
      .m_pr_coef    (pr_coef)
  );

  // Tap products and the first adder levels, one rail each
  ipk_rrc_rail u_rail_i (
      .clk      (clk),
      .s_pr_pair(pr_pair_i),
      .s_pr_coef(pr_coef),
      .m_sg_part(m_sg_part_i)
  );

  ipk_rrc_rail u_rail_q (
      .clk      (clk),
      .s_pr_pair(pr_pair_q),
      .s_pr_coef(pr_coef),
      .m_sg_part(m_sg_part_q)
  );

endmodule
