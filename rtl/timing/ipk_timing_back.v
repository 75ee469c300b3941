// Timing back: Gardner detector and PI filter

module ipk_timing_back #(
    parameter integer NUM_CH = 64,
    parameter integer NUM_HB = 3
) (
    clk,
    rst_n,
    epoch_vec,
    cfg_valid,
    cfg_ch,
    cfg_word,
    cfg_data,
    cfg_bank,
    restart_valid,
    restart_ch,
    s_sy_valid,
    s_sy_ch,
    s_sy_epoch,
    s_sy_ontime,
    s_sy_i,
    s_sy_q,
    s_sy_symnum,
    s_sy_acq,
    s_sy_hold,
    s_sy_bank,
    tgear_valid,
    tgear_ch,
    tgear_symnum,
    tgear_acq,
    tring_wr_valid,
    tring_wr_ch,
    tring_wr_idx,
    tring_wr_data
);

  `include "ipk_params.vh"

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer MANT_W = 8;
  localparam integer EXP_W = 5;
  localparam integer GAIN_W = MANT_W + EXP_W;
  localparam integer BOOST_W = 3;
  localparam integer PROD_W = 2 * SYM_W;
  localparam integer K_W = PROD_W + 1;
  localparam integer ERR_W = PROD_W + 2;
  localparam integer ERR_LO_W = 13;
  localparam integer ERR_HI_W = ERR_W - ERR_LO_W;
  localparam integer G_W = TNCO_W + MANT_W;
  localparam integer PART_W = G_W + ERR_LO_W + 1;
  localparam integer TERM_W = PART_W + ERR_LO_W + 1;
  localparam integer SHIFT_W = 6;
  localparam integer J_W = 41;
  localparam integer V_W = J_W + 1;
  localparam integer J_FRAC_W = 42;
  localparam integer T_EXT_W = J_FRAC_W - TNCO_FRAC_W;
  localparam integer T_FULL_W = TNCO_W + T_EXT_W + 1;
  localparam integer BOUND_SHIFT = T_EXT_W - 5;
  localparam integer J_BOUND_SHIFT = T_EXT_W - 4;
  localparam [SHIFT_W-1:0] SHIFT_BASE = 6'd14;
  localparam signed [TERM_W-1:0] TERM_ONE = 1;
  localparam signed [TERM_W-1:0] V_MAX = (TERM_ONE <<< (V_W - 1)) - TERM_ONE;
  localparam signed [TERM_W-1:0] V_MIN = -(TERM_ONE <<< (V_W - 1));
  localparam [T_FULL_W-1:0] T_ROUND = 1 << (T_EXT_W - 1);

  // History context fields
  localparam integer HIS_Y = 0;
  localparam integer HIS_K = HIS_Y + 2 * SYM_W;
  localparam integer HIS_PREV_VALID = HIS_K + K_W;
  localparam integer HIS_MID_VALID = HIS_PREV_VALID + 1;
  localparam integer HIS_TRACKING = HIS_MID_VALID + 1;
  localparam integer HIS_W = HIS_TRACKING + 1;
  localparam integer POST_W = SYMNUM_W + 1;

  // Configuration row fields
  localparam integer CFG_TNOM = 0;
  localparam integer CFG_KP = CFG_TNOM + TNCO_W;
  localparam integer CFG_KI = CFG_KP + GAIN_W;
  localparam integer CFG_BOOST = CFG_KI + GAIN_W;
  localparam integer CFG_W = CFG_BOOST + BOOST_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire cfg_valid;
  input wire [CH_W-1:0] cfg_ch;
  input wire [CFG_WORD_W-1:0] cfg_word;
  input wire [31:0] cfg_data;
  input wire cfg_bank;
  input wire restart_valid;
  input wire [CH_W-1:0] restart_ch;
  input wire s_sy_valid;
  input wire [CH_W-1:0] s_sy_ch;
  input wire s_sy_epoch;
  input wire s_sy_ontime;
  input wire [SYM_W-1:0] s_sy_i;
  input wire [SYM_W-1:0] s_sy_q;
  input wire [SYMNUM_W-1:0] s_sy_symnum;
  input wire s_sy_acq;
  input wire s_sy_hold;
  input wire s_sy_bank;
  input wire tgear_valid;
  input wire [CH_W-1:0] tgear_ch;
  input wire [SYMNUM_W-1:0] tgear_symnum;
  input wire tgear_acq;
  output wire tring_wr_valid;
  output wire [CH_W-1:0] tring_wr_ch;
  output wire [RING_IDX_W-1:0] tring_wr_idx;
  output wire [TNCO_W-1:0] tring_wr_data;

  // Stage 0: issue the history context and gear mailbox
  wire [HIS_W-1:0] his_rd_data;
  // A fresh history already reads as its all-zero reset value
  /* verilator lint_off UNUSEDSIGNAL */
  wire his_rd_fresh;
  wire j_rd_fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire his_wr_valid;
  wire [HIS_W-1:0] his_wr_data;
  wire post_fresh;
  wire [POST_W-1:0] post_data;
  wire [J_W-1:0] j_rd_data;
  wire j_wr_valid;
  wire [J_W-1:0] j_wr_data;

  reg b1_valid_reg;
  reg [CH_W-1:0] b1_ch_reg;
  reg b1_epoch_reg;
  reg b1_ontime_reg;
  reg [SYMNUM_W-1:0] b1_symnum_reg;
  reg b1_acq_reg;
  reg b1_hold_reg;
  reg b1_bank_reg;
  reg signed [SYM_W-1:0] b1_i_reg;
  reg signed [SYM_W-1:0] b1_q_reg;

  // A post stays in its row until the next post or restart. Reapplying it at
  // later on-time outputs rewrites the gear that it already set.
  ipk_ctx_pipe #(
      .WIDTH (POST_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_gear (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_sy_valid),
      .rd_ch        (s_sy_ch),
      .rd_data      (post_data),
      .rd_fresh     (post_fresh),
      .wr_valid     (tgear_valid),
      .wr_ch        (tgear_ch),
      .wr_data      ({tgear_symnum, tgear_acq}),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      b1_valid_reg  <= 1'b0;
      b1_ch_reg     <= {CH_W{1'b0}};
      b1_epoch_reg  <= 1'b0;
      b1_ontime_reg <= 1'b0;
      b1_symnum_reg <= {SYMNUM_W{1'b0}};
      b1_acq_reg    <= 1'b0;
      b1_hold_reg   <= 1'b0;
    end else begin
      b1_valid_reg  <= s_sy_valid;
      b1_ch_reg     <= s_sy_ch;
      b1_epoch_reg  <= s_sy_epoch;
      b1_ontime_reg <= s_sy_ontime;
      b1_symnum_reg <= s_sy_symnum;
      b1_acq_reg    <= s_sy_acq;
      b1_hold_reg   <= s_sy_hold;
    end
  end

  always @(posedge clk) begin
    b1_i_reg    <= s_sy_i;
    b1_q_reg    <= s_sy_q;
    b1_bank_reg <= s_sy_bank;
  end

  // Stage 1: detector products, gear change and config issue
  wire signed [SYM_W-1:0] his_y_i = his_rd_data[HIS_Y+:SYM_W];
  wire signed [SYM_W-1:0] his_y_q = his_rd_data[HIS_Y+SYM_W+:SYM_W];
  wire his_prev_valid = his_rd_data[HIS_PREV_VALID];
  wire his_mid_valid = his_rd_data[HIS_MID_VALID];
  wire his_tracking = his_rd_data[HIS_TRACKING];

  // Outputs alternate, so the stored sample is the mid for an on-time output
  // and the on-time for a mid. A product with an on-time sample that follows
  // another on-time sample is computed but never used.
  wire signed [PROD_W-1:0] prod_i = b1_i_reg * his_y_i;
  wire signed [PROD_W-1:0] prod_q = b1_q_reg * his_y_q;

  // Apply a gear post once its symbol is reached
  wire [SYMNUM_W-1:0] post_symnum = post_data[1+:SYMNUM_W];
  wire post_acq = post_data[0];
  wire [SYMNUM_W-1:0] post_age = b1_symnum_reg - post_symnum;
  wire post_due = b1_ontime_reg && !post_fresh && !post_age[SYMNUM_W-1];
  wire tracking = post_due ? !post_acq : his_tracking;

  // Skip the update when the on-time or the mid sample is beyond twice A_ref
  wire large_on = (b1_i_reg[SYM_W-1] ^ b1_i_reg[SYM_W-2]) || (b1_q_reg[SYM_W-1] ^ b1_q_reg[SYM_W-2]);
  wire large_mid = (his_y_i[SYM_W-1] ^ his_y_i[SYM_W-2]) || (his_y_q[SYM_W-1] ^ his_y_q[SYM_W-2]);
  wire update = b1_ontime_reg && b1_acq_reg && !b1_hold_reg && !large_on && !large_mid &&
      his_prev_valid && his_mid_valid;

  wire [CFG_W-1:0] cfg_rd_data;
  reg [CFG_W-1:0] cfg_wr_mask;
  reg [CFG_W-1:0] cfg_wr_data;
  wire cfg_wr_en = cfg_valid && ((cfg_word == CFGW_SPS) || (cfg_word == CFGW_TLOOP) ||
      (cfg_word == CFGW_ACQ));
  wire [TNCO_W-1:0] cfg_tnom_in;

  ipk_timing_tnom #(
      .NUM_HB(NUM_HB)
  ) u_cfg_tnom (
      .sps (cfg_data),
      .tnom(cfg_tnom_in)
  );

  // Place each configuration word in its field of the row
  always @(*) begin
    cfg_wr_mask = {CFG_W{1'b0}};
    cfg_wr_data = {CFG_W{1'b0}};
    if (cfg_word == CFGW_SPS) begin
      cfg_wr_mask[CFG_TNOM+:TNCO_W] = {TNCO_W{1'b1}};
      cfg_wr_data[CFG_TNOM+:TNCO_W] = cfg_tnom_in;
    end
    if (cfg_word == CFGW_TLOOP) begin
      cfg_wr_mask[CFG_KP+:2*GAIN_W] = {(2 * GAIN_W) {1'b1}};
      cfg_wr_data[CFG_KP+:2*GAIN_W] = {cfg_data[16+:GAIN_W], cfg_data[0+:GAIN_W]};
    end
    if (cfg_word == CFGW_ACQ) begin
      cfg_wr_mask[CFG_BOOST+:BOOST_W] = {BOOST_W{1'b1}};
      cfg_wr_data[CFG_BOOST+:BOOST_W] = cfg_data[16+:BOOST_W];
    end
  end

  // The control unit writes a channel's row in bank 0 during its apply, when
  // every slot of the channel in the pipeline is of the old epoch, or in the
  // bank that no slot of the channel reads while a commit is held
  ipk_cfg_store #(
      .WIDTH (CFG_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_cfg (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cfg_wr_en),
      .wr_bank (cfg_bank),
      .wr_ch   (cfg_ch),
      .wr_mask (cfg_wr_mask),
      .wr_data (cfg_wr_data),
      .rd_valid(b1_valid_reg),
      .rd_bank (b1_bank_reg),
      .rd_ch   (b1_ch_reg),
      .rd_data (cfg_rd_data)
  );

  reg b2_valid_reg;
  reg [CH_W-1:0] b2_ch_reg;
  reg b2_epoch_reg;
  reg b2_ontime_reg;
  reg [RING_IDX_W-1:0] b2_idx_reg;
  reg b2_update_reg;
  reg b2_prev_valid_reg;
  reg b2_tracking_reg;
  reg signed [SYM_W-1:0] b2_i_reg;
  reg signed [SYM_W-1:0] b2_q_reg;
  reg signed [K_W-1:0] b2_k_reg;
  reg signed [PROD_W-1:0] b2_prod_i_reg;
  reg signed [PROD_W-1:0] b2_prod_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b2_valid_reg      <= 1'b0;
      b2_ch_reg         <= {CH_W{1'b0}};
      b2_epoch_reg      <= 1'b0;
      b2_ontime_reg     <= 1'b0;
      b2_idx_reg        <= {RING_IDX_W{1'b0}};
      b2_update_reg     <= 1'b0;
      b2_prev_valid_reg <= 1'b0;
      b2_tracking_reg   <= 1'b0;
    end else begin
      b2_valid_reg      <= b1_valid_reg;
      b2_ch_reg         <= b1_ch_reg;
      b2_epoch_reg      <= b1_epoch_reg;
      b2_ontime_reg     <= b1_ontime_reg;
      b2_idx_reg        <= b1_symnum_reg[RING_IDX_W-1:0];
      b2_update_reg     <= update;
      b2_prev_valid_reg <= his_prev_valid;
      b2_tracking_reg   <= tracking;
    end
  end

  always @(posedge clk) begin
    b2_i_reg      <= b1_i_reg;
    b2_q_reg      <= b1_q_reg;
    b2_k_reg      <= his_rd_data[HIS_K+:K_W];
    b2_prod_i_reg <= prod_i;
    b2_prod_q_reg <= prod_q;
  end

  // Stage 2: detector sum, history write-back, gain scaling
  wire signed [ERR_W-1:0] prod_sum = {{(ERR_W - PROD_W) {b2_prod_i_reg[PROD_W-1]}}, b2_prod_i_reg}
      + {{(ERR_W - PROD_W) {b2_prod_q_reg[PROD_W-1]}}, b2_prod_q_reg};
  wire signed [ERR_W-1:0] error = {b2_k_reg[K_W-1], b2_k_reg} - prod_sum;
  wire b2_current = (b2_epoch_reg == epoch_vec[b2_ch_reg[IDX_W-1:0]]);

  ipk_ctx_pipe #(
      .WIDTH (HIS_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_sy_valid),
      .rd_ch        (s_sy_ch),
      .rd_data      (his_rd_data),
      .rd_fresh     (his_rd_fresh),
      .wr_valid     (his_wr_valid),
      .wr_ch        (b2_ch_reg),
      .wr_data      (his_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // An on-time output becomes the previous symbol; a mid stores its product
  assign his_wr_valid = b2_valid_reg && b2_current;
  assign his_wr_data = b2_ontime_reg ?
      {b2_tracking_reg, 1'b0, 1'b1, b2_k_reg, b2_q_reg, b2_i_reg} :
      {b2_tracking_reg, 1'b1, b2_prev_valid_reg, prod_sum[K_W-1:0], b2_q_reg, b2_i_reg};

  wire [TNCO_W-1:0] cfg_tnom = cfg_rd_data[CFG_TNOM+:TNCO_W];
  wire [MANT_W-1:0] kp_mant = cfg_rd_data[CFG_KP+:MANT_W];
  wire [EXP_W-1:0] kp_exp = cfg_rd_data[CFG_KP+MANT_W+:EXP_W];
  wire [MANT_W-1:0] ki_mant = cfg_rd_data[CFG_KI+:MANT_W];
  wire [EXP_W-1:0] ki_exp = cfg_rd_data[CFG_KI+MANT_W+:EXP_W];
  wire [BOOST_W-1:0] cfg_boost = cfg_rd_data[CFG_BOOST+:BOOST_W];
  wire [G_W-1:0] kp_scaled = cfg_tnom * kp_mant;
  wire [G_W-1:0] ki_scaled = cfg_tnom * ki_mant;

  // Shift from the product scale to the integrator scale
  wire [SHIFT_W-1:0] boost = {{(SHIFT_W - BOOST_W) {1'b0}}, cfg_boost};
  wire [SHIFT_W-1:0] kp_shift = SHIFT_BASE + {1'b0, kp_exp} -
      (b2_tracking_reg ? {SHIFT_W{1'b0}} : boost);
  wire [SHIFT_W-1:0] ki_shift = SHIFT_BASE + {1'b0, ki_exp} -
      (b2_tracking_reg ? {SHIFT_W{1'b0}} : (boost << 1));

  reg b3_valid_reg;
  reg [CH_W-1:0] b3_ch_reg;
  reg b3_epoch_reg;
  reg [RING_IDX_W-1:0] b3_idx_reg;
  reg b3_update_reg;
  reg [SHIFT_W-1:0] b3_kp_shift_reg;
  reg [SHIFT_W-1:0] b3_ki_shift_reg;
  reg signed [ERR_W-1:0] b3_error_reg;
  reg [G_W-1:0] b3_kp_scaled_reg;
  reg [G_W-1:0] b3_ki_scaled_reg;
  reg [TNCO_W-1:0] b3_tnom_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b3_valid_reg    <= 1'b0;
      b3_ch_reg       <= {CH_W{1'b0}};
      b3_epoch_reg    <= 1'b0;
      b3_idx_reg      <= {RING_IDX_W{1'b0}};
      b3_update_reg   <= 1'b0;
      b3_kp_shift_reg <= {SHIFT_W{1'b0}};
      b3_ki_shift_reg <= {SHIFT_W{1'b0}};
    end else begin
      b3_valid_reg    <= his_wr_valid && b2_ontime_reg;
      b3_ch_reg       <= b2_ch_reg;
      b3_epoch_reg    <= b2_epoch_reg;
      b3_idx_reg      <= b2_idx_reg;
      b3_update_reg   <= b2_update_reg;
      b3_kp_shift_reg <= kp_shift;
      b3_ki_shift_reg <= ki_shift;
    end
  end

  always @(posedge clk) begin
    b3_error_reg     <= error;
    b3_kp_scaled_reg <= kp_scaled;
    b3_ki_scaled_reg <= ki_scaled;
    b3_tnom_reg      <= cfg_tnom;
  end

  // Stage 3: gain products, split in two halves of the error
  wire signed [G_W:0] kp_signed = {1'b0, b3_kp_scaled_reg};
  wire signed [G_W:0] ki_signed = {1'b0, b3_ki_scaled_reg};
  wire signed [ERR_HI_W-1:0] error_hi = b3_error_reg[ERR_W-1:ERR_LO_W];
  wire signed [ERR_LO_W:0] error_lo = {1'b0, b3_error_reg[ERR_LO_W-1:0]};
  wire signed [PART_W-1:0] kp_hi = kp_signed * error_hi;
  wire signed [PART_W-1:0] kp_lo = kp_signed * error_lo;
  wire signed [PART_W-1:0] ki_hi = ki_signed * error_hi;
  wire signed [PART_W-1:0] ki_lo = ki_signed * error_lo;

  reg b4_valid_reg;
  reg [CH_W-1:0] b4_ch_reg;
  reg b4_epoch_reg;
  reg [RING_IDX_W-1:0] b4_idx_reg;
  reg b4_update_reg;
  reg [SHIFT_W-1:0] b4_kp_shift_reg;
  reg [SHIFT_W-1:0] b4_ki_shift_reg;
  reg signed [PART_W-1:0] b4_kp_hi_reg;
  reg signed [PART_W-1:0] b4_kp_lo_reg;
  reg signed [PART_W-1:0] b4_ki_hi_reg;
  reg signed [PART_W-1:0] b4_ki_lo_reg;
  reg [TNCO_W-1:0] b4_tnom_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b4_valid_reg    <= 1'b0;
      b4_ch_reg       <= {CH_W{1'b0}};
      b4_epoch_reg    <= 1'b0;
      b4_idx_reg      <= {RING_IDX_W{1'b0}};
      b4_update_reg   <= 1'b0;
      b4_kp_shift_reg <= {SHIFT_W{1'b0}};
      b4_ki_shift_reg <= {SHIFT_W{1'b0}};
    end else begin
      b4_valid_reg    <= b3_valid_reg;
      b4_ch_reg       <= b3_ch_reg;
      b4_epoch_reg    <= b3_epoch_reg;
      b4_idx_reg      <= b3_idx_reg;
      b4_update_reg   <= b3_update_reg;
      b4_kp_shift_reg <= b3_kp_shift_reg;
      b4_ki_shift_reg <= b3_ki_shift_reg;
    end
  end

  always @(posedge clk) begin
    b4_kp_hi_reg <= kp_hi;
    b4_kp_lo_reg <= kp_lo;
    b4_ki_hi_reg <= ki_hi;
    b4_ki_lo_reg <= ki_lo;
    b4_tnom_reg  <= b3_tnom_reg;
  end

  // Stage 4: integrator and proportional sum
  wire signed [TERM_W-1:0] kp_hi_wide = {b4_kp_hi_reg[PART_W-1], b4_kp_hi_reg, {ERR_LO_W{1'b0}}};
  wire signed [TERM_W-1:0] ki_hi_wide = {b4_ki_hi_reg[PART_W-1], b4_ki_hi_reg, {ERR_LO_W{1'b0}}};
  wire signed [TERM_W-1:0] kp_lo_wide = {
    {(TERM_W - PART_W) {b4_kp_lo_reg[PART_W-1]}}, b4_kp_lo_reg
  };
  wire signed [TERM_W-1:0] ki_lo_wide = {
    {(TERM_W - PART_W) {b4_ki_lo_reg[PART_W-1]}}, b4_ki_lo_reg
  };
  wire signed [TERM_W-1:0] kp_term = (kp_hi_wide >>> b4_kp_shift_reg) + (kp_lo_wide >>> b4_kp_shift_reg);
  wire signed [TERM_W-1:0] ki_term = (ki_hi_wide >>> b4_ki_shift_reg) + (ki_lo_wide >>> b4_ki_shift_reg);
  wire signed [TERM_W-1:0] j_wide = {{(TERM_W - J_W) {j_rd_data[J_W-1]}}, j_rd_data};
  wire signed [TERM_W-1:0] j_sum = j_wide + (b4_update_reg ? ki_term : {TERM_W{1'b0}});
  wire signed [TERM_W-1:0] v_sum = j_wide + (b4_update_reg ? kp_term : {TERM_W{1'b0}});
  wire b4_current = (b4_epoch_reg == epoch_vec[b4_ch_reg[IDX_W-1:0]]);

  // The integrator holds T_nom times the rate, so its limit of 1/16 of the rate
  // scales with T_nom
  wire signed [TERM_W-1:0] j_bound = {
    {(TERM_W - TNCO_W - J_BOUND_SHIFT) {1'b0}}, b4_tnom_reg, {J_BOUND_SHIFT{1'b0}}
  };

  reg signed [J_W-1:0] j_next;
  reg signed [V_W-1:0] v_next;

  // Saturate the integrator and the loop output
  always @(*) begin
    if (j_sum > j_bound) begin
      j_next = j_bound[J_W-1:0];
    end else if (j_sum < -j_bound) begin
      j_next = -j_bound[J_W-1:0];
    end else begin
      j_next = j_sum[J_W-1:0];
    end
    if (v_sum > V_MAX) begin
      v_next = V_MAX[V_W-1:0];
    end else if (v_sum < V_MIN) begin
      v_next = V_MIN[V_W-1:0];
    end else begin
      v_next = v_sum[V_W-1:0];
    end
  end

  ipk_ctx_pipe #(
      .WIDTH (J_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_integrator (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (b3_valid_reg),
      .rd_ch        (b3_ch_reg),
      .rd_data      (j_rd_data),
      .rd_fresh     (j_rd_fresh),
      .wr_valid     (j_wr_valid),
      .wr_ch        (b4_ch_reg),
      .wr_data      (j_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign j_wr_valid = b4_valid_reg && b4_current;
  assign j_wr_data  = j_next;

  reg b5_valid_reg;
  reg [CH_W-1:0] b5_ch_reg;
  reg b5_epoch_reg;
  reg [RING_IDX_W-1:0] b5_idx_reg;
  reg signed [V_W-1:0] b5_v_reg;
  reg [TNCO_W-1:0] b5_tnom_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b5_valid_reg <= 1'b0;
      b5_ch_reg    <= {CH_W{1'b0}};
      b5_epoch_reg <= 1'b0;
      b5_idx_reg   <= {RING_IDX_W{1'b0}};
    end else begin
      b5_valid_reg <= j_wr_valid;
      b5_ch_reg    <= b4_ch_reg;
      b5_epoch_reg <= b4_epoch_reg;
      b5_idx_reg   <= b4_idx_reg;
    end
  end

  always @(posedge clk) begin
    b5_v_reg    <= v_next;
    b5_tnom_reg <= b4_tnom_reg;
  end

  // Stage 5: limit to T_nom (1 +- 1/32), add T_nom and round
  wire signed [T_FULL_W-1:0] bound = {
    {(T_FULL_W - TNCO_W - BOUND_SHIFT) {1'b0}}, b5_tnom_reg, {BOUND_SHIFT{1'b0}}
  };
  wire signed [T_FULL_W-1:0] v_wide = {{(T_FULL_W - V_W) {b5_v_reg[V_W-1]}}, b5_v_reg};
  wire signed [T_FULL_W-1:0] v_limited = (v_wide > bound) ? bound : ((v_wide < -bound) ? -bound : v_wide);
  // Rounding drops the extension bits and the limit keeps the top bit clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [T_FULL_W-1:0] t_full = {1'b0, b5_tnom_reg, {T_EXT_W{1'b0}}} + v_limited + T_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg tring_valid_reg;
  reg [CH_W-1:0] tring_ch_reg;
  reg tring_epoch_reg;
  reg [RING_IDX_W-1:0] tring_idx_reg;
  reg [TNCO_W-1:0] tring_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tring_valid_reg <= 1'b0;
      tring_ch_reg    <= {CH_W{1'b0}};
      tring_epoch_reg <= 1'b0;
      tring_idx_reg   <= {RING_IDX_W{1'b0}};
    end else begin
      tring_valid_reg <= b5_valid_reg;
      tring_ch_reg    <= b5_ch_reg;
      tring_epoch_reg <= b5_epoch_reg;
      tring_idx_reg   <= b5_idx_reg;
    end
  end

  always @(posedge clk) begin
    tring_data_reg <= t_full[T_EXT_W+:TNCO_W];
  end

  // Drop the write if the channel restarted while it was registered
  assign tring_wr_valid = tring_valid_reg && (tring_epoch_reg == epoch_vec[tring_ch_reg[IDX_W-1:0]]);
  assign tring_wr_ch = tring_ch_reg;
  assign tring_wr_idx = tring_idx_reg;
  assign tring_wr_data = tring_data_reg;

endmodule
