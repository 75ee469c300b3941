// Halfband decimator and anti-alias filter

module ipk_decimator #(
    parameter integer NUM_CH = 64,
    parameter integer NUM_HB = 3
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [NUM_CH-1:0] epoch_vec,
    input  wire              restart_valid,
    input  wire [       5:0] restart_ch,
    input  wire              s_smp_valid,
    input  wire [       5:0] s_smp_ch,
    input  wire              s_smp_epoch,
    input  wire [       2:0] s_smp_tag,
    input  wire [      11:0] s_smp_i,
    input  wire [      11:0] s_smp_q,
    output wire              m_smp_valid,
    output wire [       5:0] m_smp_ch,
    output wire              m_smp_epoch,
    output wire [       1:0] m_smp_k,
    output wire [      11:0] m_smp_i,
    output wire [      11:0] m_smp_q
);

  // Each unit uses only some of the shared constants, and the odd taps off
  // the centre are zero in every filter, so their constants stay unused
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  `include "ipk_decim_coefs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer K_W = 2;
  localparam integer TAG_W = K_W + 1;
  localparam integer NUM_STAGES = NUM_HB + 1;

  // Filter types in chain order, C being the last
  localparam integer TYPE_A = 0;
  localparam integer TYPE_B = 1;

  // Entry stage
  reg                   entry_valid_reg;
  reg  [      CH_W-1:0] entry_ch_reg;
  reg                   entry_epoch_reg;
  reg  [     TAG_W-1:0] entry_tag_reg;
  reg  [    SAMP_W-1:0] entry_i_reg;
  reg  [    SAMP_W-1:0] entry_q_reg;

  // Stage chain, element 0 being the entry
  wire [  NUM_STAGES:0] chain_valid;
  wire [      CH_W-1:0] chain_ch        [0:NUM_STAGES];
  wire [  NUM_STAGES:0] chain_epoch;
  wire [     TAG_W-1:0] chain_tag       [0:NUM_STAGES];
  wire [    SAMP_W-1:0] chain_i         [0:NUM_STAGES];
  wire [    SAMP_W-1:0] chain_q         [0:NUM_STAGES];
  wire [NUM_STAGES-1:0] chain_use;
  // The anti-alias enable is spent once the last filter has used it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     TAG_W-1:0] out_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take each slot with the stage count and anti-alias enable of its channel
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
      entry_ch_reg    <= {CH_W{1'b0}};
      entry_epoch_reg <= 1'b0;
    end else begin
      entry_valid_reg <= s_smp_valid;
      entry_ch_reg    <= s_smp_ch;
      entry_epoch_reg <= s_smp_epoch;
    end
  end

  always @(posedge clk) begin
    entry_tag_reg <= s_smp_tag;
    entry_i_reg   <= s_smp_i;
    entry_q_reg   <= s_smp_q;
  end

  assign chain_valid[0] = entry_valid_reg;
  assign chain_ch[0]    = entry_ch_reg;
  assign chain_epoch[0] = entry_epoch_reg;
  assign chain_tag[0]   = entry_tag_reg;
  assign chain_i[0]     = entry_i_reg;
  assign chain_q[0]     = entry_q_reg;

  // Halfbands A, B and C, of which the small build drops A; a channel with k
  // stages uses the last k
  genvar stage;
  generate
    for (stage = 0; stage < NUM_HB; stage = stage + 1) begin : g_halfband
      localparam integer FILTER = stage + 3 - NUM_HB;
      localparam integer TAPS = (FILTER == TYPE_A) ? HB_A_TAPS
          : (FILTER == TYPE_B) ? HB_B_TAPS : HB_C_TAPS;
      localparam [5*16-1:0] PAIR_COEFS = (FILTER == TYPE_A)
          ? {16'd0, 16'd0, 16'd0, HB_A_H2, HB_A_H0}
          : (FILTER == TYPE_B) ? {16'd0, 16'd0, HB_B_H4, HB_B_H2, HB_B_H0}
          : {HB_C_H8, HB_C_H6, HB_C_H4, HB_C_H2, HB_C_H0};
      localparam [15:0] CENTRE_COEF = (FILTER == TYPE_A) ? HB_A_H3
          : (FILTER == TYPE_B) ? HB_B_H5 : HB_C_H9;
      localparam integer MIN_STAGES = NUM_HB - stage;
      localparam [K_W-1:0] MIN_K = MIN_STAGES[K_W-1:0];

      assign chain_use[stage] = (chain_tag[stage][K_W-1:0] >= MIN_K);

      ipk_decim_stage #(
          .NUM_CH     (NUM_CH),
          .TAPS       (TAPS),
          .DECIMATE   (1),
          .TAG_W      (TAG_W),
          .PAIR_COEFS (PAIR_COEFS),
          .CENTRE_COEF(CENTRE_COEF)
      ) u_stage (
          .clk          (clk),
          .rst_n        (rst_n),
          .epoch_vec    (epoch_vec),
          .restart_valid(restart_valid),
          .restart_ch   (restart_ch),
          .s_valid      (chain_valid[stage]),
          .s_ch         (chain_ch[stage]),
          .s_epoch      (chain_epoch[stage]),
          .s_use        (chain_use[stage]),
          .s_tag        (chain_tag[stage]),
          .s_i          (chain_i[stage]),
          .s_q          (chain_q[stage]),
          .m_valid      (chain_valid[stage+1]),
          .m_ch         (chain_ch[stage+1]),
          .m_epoch      (chain_epoch[stage+1]),
          .m_tag        (chain_tag[stage+1]),
          .m_i          (chain_i[stage+1]),
          .m_q          (chain_q[stage+1])
      );
    end
  endgenerate

  // Anti-alias filter at the decimated rate
  assign chain_use[NUM_HB] = chain_tag[NUM_HB][K_W];

  ipk_decim_stage #(
      .NUM_CH     (NUM_CH),
      .TAPS       (AA_TAPS),
      .DECIMATE   (0),
      .TAG_W      (TAG_W),
      .PAIR_COEFS ({AA_H8, AA_H6, AA_H4, AA_H2, AA_H0}),
      .CENTRE_COEF(AA_H9)
  ) u_anti_alias (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_valid      (chain_valid[NUM_HB]),
      .s_ch         (chain_ch[NUM_HB]),
      .s_epoch      (chain_epoch[NUM_HB]),
      .s_use        (chain_use[NUM_HB]),
      .s_tag        (chain_tag[NUM_HB]),
      .s_i          (chain_i[NUM_HB]),
      .s_q          (chain_q[NUM_HB]),
      .m_valid      (chain_valid[NUM_STAGES]),
      .m_ch         (chain_ch[NUM_STAGES]),
      .m_epoch      (chain_epoch[NUM_STAGES]),
      .m_tag        (out_tag),
      .m_i          (chain_i[NUM_STAGES]),
      .m_q          (chain_q[NUM_STAGES])
  );

  assign m_smp_valid = chain_valid[NUM_STAGES];
  assign m_smp_ch    = chain_ch[NUM_STAGES];
  assign m_smp_epoch = chain_epoch[NUM_STAGES];
  assign m_smp_k     = out_tag[K_W-1:0];
  assign m_smp_i     = chain_i[NUM_STAGES];
  assign m_smp_q     = chain_q[NUM_STAGES];

endmodule
