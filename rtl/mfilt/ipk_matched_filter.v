// Folded 33-tap matched filter

module ipk_matched_filter #(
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
    m_sy_valid,
    m_sy_ch,
    m_sy_epoch,
    m_sy_ontime,
    m_sy_i,
    m_sy_q,
    m_sy_symnum,
    m_sy_acq,
    m_sy_hold,
    m_sy_bank,
    m_sy_apply
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  output wire m_sy_valid;
  output wire [CH_W-1:0] m_sy_ch;
  output wire m_sy_epoch;
  output wire m_sy_ontime;
  output wire [SYM_W-1:0] m_sy_i;
  output wire [SYM_W-1:0] m_sy_q;
  output wire [SYMNUM_W-1:0] m_sy_symnum;
  output wire m_sy_acq;
  output wire m_sy_hold;
  output wire m_sy_bank;
  output wire m_sy_apply;

  // Datapath widths of the partial sums
  localparam integer PAIR_W = SAMP_W + 1;
  localparam integer PROD_W = PAIR_W + COEF_W;
  localparam integer SUM_W = PROD_W + 5;
  localparam integer PART_W = PROD_W + 3;
  localparam integer PART_NUM = 3;

  wire sg_valid;
  wire [CH_W-1:0] sg_ch;
  wire sg_epoch;
  wire sg_ontime;
  wire [SYMNUM_W-1:0] sg_symnum;
  wire sg_bank;
  wire sg_apply;
  wire [PART_NUM*SUM_W-1:0] sg_part_i;
  wire [PART_NUM*SUM_W-1:0] sg_part_q;

  // Delay line, folded taps and the first adder levels
  ipk_rrc_filter #(
      .NUM_CH(NUM_CH)
  ) u_filter (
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
      .m_sg_valid   (sg_valid),
      .m_sg_ch      (sg_ch),
      .m_sg_epoch   (sg_epoch),
      .m_sg_ontime  (sg_ontime),
      .m_sg_symnum  (sg_symnum),
      .m_sg_bank    (sg_bank),
      .m_sg_apply   (sg_apply),
      .m_sg_part_i  (sg_part_i),
      .m_sg_part_q  (sg_part_q)
  );

  // Remaining levels and the symbol gain
  ipk_symbol_gain #(
      .NUM_CH  (NUM_CH),
      .SUM_W   (SUM_W),
      .PART_NUM(PART_NUM),
      .PART_W  (PART_W),
      .LAST_W  (PROD_W)
  ) u_gain (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_sg_valid   (sg_valid),
      .s_sg_ch      (sg_ch),
      .s_sg_epoch   (sg_epoch),
      .s_sg_ontime  (sg_ontime),
      .s_sg_symnum  (sg_symnum),
      .s_sg_bank    (sg_bank),
      .s_sg_apply   (sg_apply),
      .s_sg_part_i  (sg_part_i),
      .s_sg_part_q  (sg_part_q),
      .m_sy_valid   (m_sy_valid),
      .m_sy_ch      (m_sy_ch),
      .m_sy_epoch   (m_sy_epoch),
      .m_sy_ontime  (m_sy_ontime),
      .m_sy_i       (m_sy_i),
      .m_sy_q       (m_sy_q),
      .m_sy_symnum  (m_sy_symnum),
      .m_sy_acq     (m_sy_acq),
      .m_sy_hold    (m_sy_hold),
      .m_sy_bank    (m_sy_bank),
      .m_sy_apply   (m_sy_apply)
  );

endmodule
