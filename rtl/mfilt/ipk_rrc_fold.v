// RRC delay line and tap folding

module ipk_rrc_fold #(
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
    m_pr_pair_i,
    m_pr_pair_q,
    m_pr_coef
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Datapath widths, matched by the tap products
  localparam integer PAIR_W = SAMP_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire cfg_valid;
  input wire [CH_W-1:0] cfg_ch;
  input wire cfg_bank;
  input wire [CFG_WORD_W-1:0] cfg_word;
  // Only RRC_SET of the MODE word is kept here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] cfg_data;
  /* verilator lint_on UNUSEDSIGNAL */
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
  output wire [MF_UNIQUE*PAIR_W-1:0] m_pr_pair_i;
  output wire [MF_UNIQUE*PAIR_W-1:0] m_pr_pair_q;
  output wire [MF_UNIQUE*COEF_W-1:0] m_pr_coef;

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Delay line: the newest 32 complex samples are stored, newest at entry 0
  // with I in the low half. With up to two new samples a visit sees 34.
  localparam integer ENTRY_W = 2 * SAMP_W;
  localparam integer LINE_LEN = MF_TAPS - 1;
  localparam integer LINE_W = LINE_LEN * ENTRY_W;
  localparam integer WINDOW_W = MF_TAPS * ENTRY_W;
  localparam integer CENTRE = MF_UNIQUE - 1;

  localparam integer SET_W = 2;

  // RRC_SET field of the MODE word
  localparam integer RRC_SET_LSB = 4;

  integer tap;
  integer set;

  // Per-channel coefficient set in two banks, written by the configuration
  // broadcast and chosen by the bank that the slot carries
  wire [SET_W-1:0] s1_set;

  ipk_cfg_store #(
      .WIDTH      (SET_W),
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .HAS_RESET  (1),
      .RESET_VALUE(RST_MODE[RRC_SET_LSB+:SET_W])
  ) u_rrc_set (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cfg_valid && (cfg_word == CFGW_MODE)),
      .wr_bank (cfg_bank),
      .wr_ch   (cfg_ch),
      .wr_mask ({SET_W{1'b1}}),
      .wr_data (cfg_data[RRC_SET_LSB+:SET_W]),
      .rd_valid(1'b1),
      .rd_bank (s_ip_bank),
      .rd_ch   (s_ip_ch),
      .rd_data (s1_set)
  );

  // Four global coefficient sets of 17 unique taps
  localparam [4:0] COEF_IDX_END = MF_UNIQUE[4:0];

  reg [COEF_W-1:0] coef_reg[0:MF_SETS-1][0:MF_UNIQUE-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (set = 0; set < MF_SETS; set = set + 1) begin
        for (tap = 0; tap < MF_UNIQUE; tap = tap + 1) begin
          coef_reg[set][tap] <= {COEF_W{1'b0}};
        end
      end
    end else if (coef_valid && (coef_idx < COEF_IDX_END)) begin
      coef_reg[coef_set][coef_idx] <= coef_data;
    end
  end

  // Stage 0: issue the delay-line read, look up the channel's set
  wire [LINE_W-1:0] line_rd_data;
  wire line_wr_valid;

  // A fresh line already reads as zeros
  /* verilator lint_off UNUSEDSIGNAL */
  wire line_rd_fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] line_wr_data;

  reg s1_valid_reg;
  reg [CH_W-1:0] s1_ch_reg;
  reg s1_epoch_reg;
  reg [1:0] s1_count_reg;
  reg [1:0] s1_ontime_reg;
  reg [SAMP_W-1:0] s1_i0_reg;
  reg [SAMP_W-1:0] s1_q0_reg;
  reg [SAMP_W-1:0] s1_i1_reg;
  reg [SAMP_W-1:0] s1_q1_reg;
  reg [SYMNUM_W-1:0] s1_symnum_reg;
  reg s1_bank_reg;
  reg s1_apply_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_ip_valid;
    end
  end

  always @(posedge clk) begin
    s1_ch_reg     <= s_ip_ch;
    s1_epoch_reg  <= s_ip_epoch;
    s1_count_reg  <= s_ip_count;
    s1_ontime_reg <= s_ip_ontime;
    s1_i0_reg     <= s_ip_i0;
    s1_q0_reg     <= s_ip_q0;
    s1_i1_reg     <= s_ip_i1;
    s1_q1_reg     <= s_ip_q1;
    s1_symnum_reg <= s_ip_symnum;
    s1_bank_reg   <= s_ip_bank;
    s1_apply_reg  <= s_ip_apply;
  end

  ipk_ctx_pipe #(
      .WIDTH  (LINE_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_ip_valid),
      .rd_ch        (s_ip_ch),
      .rd_data      (line_rd_data),
      .rd_fresh     (line_rd_fresh),
      .wr_valid     (line_wr_valid),
      .wr_ch        (s1_ch_reg),
      .wr_data      (line_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Stage 1: shift in the slot's samples and write the line back
  wire s1_current = s1_valid_reg && (s1_epoch_reg == epoch_vec[s1_ch_reg[IDX_W-1:0]]);
  wire s1_two = (s1_count_reg == 2'd2);
  wire s1_any = (s1_count_reg != 2'd0);
  wire s1_has_ontime = (s1_any && s1_ontime_reg[0]) || (s1_two && s1_ontime_reg[1]);

  // An on-time sample followed by a mid sample is centred one entry back
  wire s1_offset = s1_two && s1_ontime_reg[0];

  wire [ENTRY_W-1:0] lane0 = {s1_q0_reg, s1_i0_reg};
  wire [ENTRY_W-1:0] lane1 = {s1_q1_reg, s1_i1_reg};
  wire [LINE_W+ENTRY_W-1:0] shift_one = {line_rd_data, lane0};
  wire [LINE_W+2*ENTRY_W-1:0] shift_two = {line_rd_data, lane0, lane1};

  assign line_wr_data  = s1_two ? shift_two[LINE_W-1:0] : shift_one[LINE_W-1:0];
  assign line_wr_valid = s1_current && s1_any;

  reg [WINDOW_W-1:0] window;

  always @(*) begin
    if (s1_offset) begin
      window = shift_two[ENTRY_W+:WINDOW_W];
    end else if (s1_two) begin
      window = shift_two[WINDOW_W-1:0];
    end else begin
      window = shift_one;
    end
  end

  // Fold the symmetric taps and pick the channel's coefficients
  reg signed [PAIR_W-1:0] pair_i_reg[0:MF_UNIQUE-1];
  reg signed [PAIR_W-1:0] pair_q_reg[0:MF_UNIQUE-1];
  reg signed [COEF_W-1:0] s2_coef_reg[0:MF_UNIQUE-1];

  reg s2_valid_reg;
  reg [CH_W-1:0] s2_ch_reg;
  reg s2_epoch_reg;
  reg s2_ontime_reg;
  reg [SYMNUM_W-1:0] s2_symnum_reg;
  reg s2_bank_reg;
  reg s2_apply_reg;

  always @(posedge clk) begin
    for (tap = 0; tap < CENTRE; tap = tap + 1) begin
      pair_i_reg[tap] <= $signed(
          window[tap*ENTRY_W+:SAMP_W]
      ) + $signed(
          window[(MF_TAPS-1-tap)*ENTRY_W+:SAMP_W]
      );
      pair_q_reg[tap] <= $signed(
          window[tap*ENTRY_W+SAMP_W+:SAMP_W]
      ) + $signed(
          window[(MF_TAPS-1-tap)*ENTRY_W+SAMP_W+:SAMP_W]
      );
    end
    pair_i_reg[CENTRE] <= {window[CENTRE*ENTRY_W+SAMP_W-1], window[CENTRE*ENTRY_W+:SAMP_W]};
    pair_q_reg[CENTRE] <= {window[CENTRE*ENTRY_W+ENTRY_W-1], window[CENTRE*ENTRY_W+SAMP_W+:SAMP_W]};
    for (tap = 0; tap < MF_UNIQUE; tap = tap + 1) begin
      s2_coef_reg[tap] <= coef_reg[s1_set][tap];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_current && s1_any;
    end
  end

  always @(posedge clk) begin
    s2_ch_reg     <= s1_ch_reg;
    s2_epoch_reg  <= s1_epoch_reg;
    s2_ontime_reg <= s1_has_ontime;
    s2_symnum_reg <= s1_symnum_reg - MF_DELAY[SYMNUM_W-1:0];
    s2_bank_reg   <= s1_bank_reg;
    s2_apply_reg  <= s1_apply_reg;
  end

  // Flatten the folded pairs and coefficients
  genvar unique_tap;
  generate
    for (unique_tap = 0; unique_tap < MF_UNIQUE; unique_tap = unique_tap + 1) begin : g_flatten
      assign m_pr_pair_i[unique_tap*PAIR_W+:PAIR_W] = pair_i_reg[unique_tap];
      assign m_pr_pair_q[unique_tap*PAIR_W+:PAIR_W] = pair_q_reg[unique_tap];
      assign m_pr_coef[unique_tap*COEF_W+:COEF_W]   = s2_coef_reg[unique_tap];
    end
  endgenerate

  // Stage 2: carry the slot alongside the products
  reg s3_valid_reg;
  reg [CH_W-1:0] s3_ch_reg;
  reg s3_epoch_reg;
  reg s3_ontime_reg;
  reg [SYMNUM_W-1:0] s3_symnum_reg;
  reg s3_bank_reg;
  reg s3_apply_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_ch_reg     <= s2_ch_reg;
    s3_epoch_reg  <= s2_epoch_reg;
    s3_ontime_reg <= s2_ontime_reg;
    s3_symnum_reg <= s2_symnum_reg;
    s3_bank_reg   <= s2_bank_reg;
    s3_apply_reg  <= s2_apply_reg;
  end

  assign m_sg_valid  = s3_valid_reg;
  assign m_sg_ch     = s3_ch_reg;
  assign m_sg_epoch  = s3_epoch_reg;
  assign m_sg_ontime = s3_ontime_reg;
  assign m_sg_symnum = s3_symnum_reg;
  assign m_sg_bank   = s3_bank_reg;
  assign m_sg_apply  = s3_apply_reg;

endmodule
