// Symbol gain and its block power loop

module ipk_symbol_gain #(
    parameter integer NUM_CH   = 64,
    parameter integer SUM_W    = 34,
    parameter integer PART_NUM = 3,
    parameter integer PART_W   = 32,
    parameter integer LAST_W   = 29
) (
    clk,
    rst_n,
    epoch_vec,
    restart_valid,
    restart_ch,
    s_sg_valid,
    s_sg_ch,
    s_sg_epoch,
    s_sg_ontime,
    s_sg_symnum,
    s_sg_bank,
    s_sg_apply,
    s_sg_part_i,
    s_sg_part_q,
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
  input wire restart_valid;
  input wire [CH_W-1:0] restart_ch;
  input wire s_sg_valid;
  input wire [CH_W-1:0] s_sg_ch;
  input wire s_sg_epoch;
  input wire s_sg_ontime;
  input wire [SYMNUM_W-1:0] s_sg_symnum;
  input wire s_sg_bank;
  input wire s_sg_apply;
  // The top bits of each partial sum only repeat its sign
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PART_NUM*SUM_W-1:0] s_sg_part_i;
  input wire [PART_NUM*SUM_W-1:0] s_sg_part_q;
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Gain in 1/64 log2 units, -8 to +8 - 1/64
  localparam integer GAIN_W = 10;
  localparam integer GAIN_FRAC = 6;
  localparam integer SHIFT_W = GAIN_W - GAIN_FRAC;
  localparam signed [GAIN_W:0] GAIN_MAX = (1 <<< (GAIN_W - 1)) - 1;
  localparam signed [GAIN_W:0] GAIN_MIN = -(1 <<< (GAIN_W - 1));

  // Scaled sample: 8 fraction bits, clamped where the output saturates anyway
  localparam integer COEF_FRAC = 15;
  localparam integer VAL_FRAC = 8;
  localparam integer VAL_W = SYM_W + VAL_FRAC;
  localparam integer SHIFT_BASE = COEF_FRAC - VAL_FRAC;
  localparam signed [SUM_W-1:0] VAL_MAX = (1 <<< (VAL_W - 1)) - 1;
  localparam signed [SUM_W-1:0] VAL_MIN = -(1 <<< (VAL_W - 1));

  // Mantissa in unsigned Q1.15
  localparam integer MANT_W = 16;
  localparam integer MANT_FRAC = 15;
  localparam integer SCALED_W = VAL_W + MANT_W + 1;
  localparam integer OUT_SHIFT = VAL_FRAC + MANT_FRAC;
  localparam integer ROUND_W = SCALED_W - OUT_SHIFT;
  localparam signed [SCALED_W-1:0] HALF = 1 <<< (OUT_SHIFT - 1);
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (SYM_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (SYM_W - 1));

  // Blocks of 32 on-time outputs
  localparam integer BLOCK_W = 5;
  localparam [BLOCK_W-1:0] BLOCK_LAST = {BLOCK_W{1'b1}};

  // Block count of the session, held at 12. Block 9 posts the acquisition
  // step, blocks 0 to 8 and 10 post nothing, and every on-time output from
  // block 11 on is marked as acquired.
  localparam integer COUNT_W = 4;
  localparam [COUNT_W-1:0] COUNT_STEP = 4'd9;
  localparam [COUNT_W-1:0] COUNT_TRACK = 4'd11;
  localparam [COUNT_W-1:0] COUNT_HOLD = 4'd12;

  // Gain context fields, low to high
  localparam integer CTX_ACTIVE = 0;
  localparam integer CTX_PENDING = CTX_ACTIVE + GAIN_W;
  localparam integer CTX_INDEX = CTX_PENDING + GAIN_W;
  localparam integer CTX_COUNT = CTX_INDEX + BLOCK_W;
  localparam integer CTX_HOLD_ACTIVE = CTX_COUNT + COUNT_W;
  localparam integer CTX_HOLD_PENDING = CTX_HOLD_ACTIVE + 1;
  localparam integer CTX_W = CTX_HOLD_PENDING + 1;

  // An update of more than half a log2 step, a block power more than 6 dB
  // from A_ref^2, holds the loops through the block that the update gains
  localparam signed [GAIN_W-1:0] HOLD_DELTA = 10'sd32;

  // Block power: 32 outputs of up to 2 * 2048^2
  localparam integer POWER_W = 2 * SYM_W;
  localparam integer ACC_W = POWER_W + BLOCK_W;
  localparam integer LOG_W = $clog2(ACC_W + 1) + 6;
  localparam integer LOG_DELAY = 3;

  // Update in 1/64 units: (log2(512^2) + log2(32) - log2(sum)) / 4, or / 2
  // for the acquisition step
  localparam integer DELTA_W = GAIN_W;
  localparam signed [LOG_W+1:0] DELTA_MAX = (1 <<< (DELTA_W - 1)) - 1;
  localparam signed [LOG_W+1:0] DELTA_MIN = -(1 <<< (DELTA_W - 1));
  localparam integer LOG_TARGET_VALUE = (18 + BLOCK_W) * 64;
  localparam signed [LOG_W+1:0] LOG_TARGET = LOG_TARGET_VALUE[LOG_W+1:0];
  localparam signed [LOG_W+1:0] TARGET_TRACK = LOG_TARGET + 2;
  localparam signed [LOG_W+1:0] TARGET_STEP = LOG_TARGET + 1;

  integer node;

  // Stage 0: issue the gain context and mailbox reads
  wire [CTX_W-1:0] ctx_rd_data;
  wire ctx_wr_valid;
  wire [CTX_W-1:0] ctx_wr_data;
  wire delta_full;
  wire [DELTA_W-1:0] delta_data;
  wire delta_take;
  wire delta_post;
  wire [DELTA_W-1:0] delta_post_data;
  wire [CH_W-1:0] delta_post_ch;

  // A fresh context already reads as its reset value
  /* verilator lint_off UNUSEDSIGNAL */
  wire ctx_rd_fresh;
  /* verilator lint_on UNUSEDSIGNAL */

  reg g1_valid_reg;
  reg [CH_W-1:0] g1_ch_reg;
  reg g1_epoch_reg;
  reg g1_ontime_reg;
  reg [SYMNUM_W-1:0] g1_symnum_reg;
  reg g1_bank_reg;
  reg g1_apply_reg;
  reg signed [PART_W-1:0] g1_part_i_reg[0:PART_NUM-2];
  reg signed [PART_W-1:0] g1_part_q_reg[0:PART_NUM-2];
  reg signed [LAST_W-1:0] g1_last_i_reg;
  reg signed [LAST_W-1:0] g1_last_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_valid_reg <= 1'b0;
    end else begin
      g1_valid_reg <= s_sg_valid;
    end
  end

  always @(posedge clk) begin
    g1_ch_reg     <= s_sg_ch;
    g1_epoch_reg  <= s_sg_epoch;
    g1_ontime_reg <= s_sg_ontime;
    g1_symnum_reg <= s_sg_symnum;
    g1_bank_reg   <= s_sg_bank;
    g1_apply_reg  <= s_sg_apply;
    // Keep the bits that a sum of eight products or the centre product can reach
    for (node = 0; node < PART_NUM - 1; node = node + 1) begin
      g1_part_i_reg[node] <= s_sg_part_i[node*SUM_W+:PART_W];
      g1_part_q_reg[node] <= s_sg_part_q[node*SUM_W+:PART_W];
    end
    g1_last_i_reg <= s_sg_part_i[(PART_NUM-1)*SUM_W+:LAST_W];
    g1_last_q_reg <= s_sg_part_q[(PART_NUM-1)*SUM_W+:LAST_W];
  end

  ipk_ctx_pipe #(
      .WIDTH  (CTX_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_sg_valid),
      .rd_ch        (s_sg_ch),
      .rd_data      (ctx_rd_data),
      .rd_fresh     (ctx_rd_fresh),
      .wr_valid     (ctx_wr_valid),
      .wr_ch        (g1_ch_reg),
      .wr_data      (ctx_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  ipk_mailbox #(
      .WIDTH (DELTA_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_delta_box (
      .clk          (clk),
      .rst_n        (rst_n),
      .post_valid   (delta_post),
      .post_ch      (delta_post_ch),
      .post_data    (delta_post_data),
      .look_valid   (s_sg_valid),
      .look_ch      (s_sg_ch),
      .look_full    (delta_full),
      .look_data    (delta_data),
      .take_valid   (delta_take),
      .take_ch      (g1_ch_reg),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Stage 1: block bookkeeping. The update for block c + 2 is taken at the
  // last on-time output of block c + 1 and switched in at the next one, so a
  // later post can never overwrite it first.
  wire g1_current = g1_valid_reg && (g1_epoch_reg == epoch_vec[g1_ch_reg[IDX_W-1:0]]);
  wire signed [GAIN_W-1:0] gain_active = ctx_rd_data[CTX_ACTIVE+:GAIN_W];
  wire signed [GAIN_W-1:0] gain_pending = ctx_rd_data[CTX_PENDING+:GAIN_W];
  wire [BLOCK_W-1:0] block_index = ctx_rd_data[CTX_INDEX+:BLOCK_W];
  wire [COUNT_W-1:0] block_count = ctx_rd_data[CTX_COUNT+:COUNT_W];
  wire hold_active = ctx_rd_data[CTX_HOLD_ACTIVE];
  wire hold_pending = ctx_rd_data[CTX_HOLD_PENDING];

  wire block_first = g1_ontime_reg && (block_index == {BLOCK_W{1'b0}});
  wire block_last = g1_ontime_reg && (block_index == BLOCK_LAST);
  wire block_step = (block_count == COUNT_STEP);
  wire block_track = (block_count >= COUNT_TRACK);
  wire block_post = block_last && (block_step || block_track);
  wire [COUNT_W-1:0] count_next = (block_last && (block_count != COUNT_HOLD)) ? block_count + 1'b1 : block_count;
  wire signed [GAIN_W-1:0] gain_use = block_first ? gain_pending : gain_active;

  wire signed [GAIN_W:0] gain_sum = gain_active + $signed(delta_data);
  wire signed [GAIN_W-1:0] gain_sum_clamped = (gain_sum > GAIN_MAX) ? GAIN_MAX[GAIN_W-1:0] :
      (gain_sum < GAIN_MIN) ? GAIN_MIN[GAIN_W-1:0] : gain_sum[GAIN_W-1:0];
  wire signed [GAIN_W-1:0] pending_next = !block_last ? gain_pending : (delta_full ? gain_sum_clamped : gain_active);

  // Only updates taken from block 12 on come from blocks after the acquisition step
  wire signed [GAIN_W-1:0] delta_signed = delta_data;
  wire delta_far = (delta_signed > HOLD_DELTA) || (delta_signed < -HOLD_DELTA);
  wire hold_take = delta_full && (block_count == COUNT_HOLD) && delta_far;
  wire hold_pending_next = block_last ? hold_take : hold_pending;
  wire hold_use = block_first ? hold_pending : hold_active;

  assign delta_take = g1_current && block_last && delta_full;
  assign ctx_wr_valid = g1_current && g1_ontime_reg;
  assign ctx_wr_data = {
    hold_pending_next, hold_use, count_next, block_index + 1'b1, pending_next, gain_use
  };

  // Split the gain into shift and mantissa
  wire [SHIFT_W-1:0] gain_shift;
  wire [ MANT_W-1:0] gain_mant;

  ipk_exp2 #(
      .GAIN_W (GAIN_W),
      .SHIFT_W(SHIFT_W)
  ) u_exp2 (
      .clk      (clk),
      .in_gain  (gain_use),
      .out_shift(gain_shift),
      .out_mant (gain_mant)
  );

  // Adder levels four and five, 3 partial sums to the filter output
  wire signed [SUM_W-1:0] part_i_ext[0:PART_NUM-2];
  wire signed [SUM_W-1:0] part_q_ext[0:PART_NUM-2];
  wire signed [SUM_W-1:0] last_i_ext;
  wire signed [SUM_W-1:0] last_q_ext;
  reg signed [SUM_W-1:0] g2_sum_i_reg;
  reg signed [SUM_W-1:0] g2_sum_q_reg;

  genvar part;
  generate
    for (part = 0; part < PART_NUM - 1; part = part + 1) begin : g_part
      assign part_i_ext[part] = {
        {(SUM_W - PART_W) {g1_part_i_reg[part][PART_W-1]}}, g1_part_i_reg[part]
      };
      assign part_q_ext[part] = {
        {(SUM_W - PART_W) {g1_part_q_reg[part][PART_W-1]}}, g1_part_q_reg[part]
      };
    end
  endgenerate

  assign last_i_ext = {{(SUM_W - LAST_W) {g1_last_i_reg[LAST_W-1]}}, g1_last_i_reg};
  assign last_q_ext = {{(SUM_W - LAST_W) {g1_last_q_reg[LAST_W-1]}}, g1_last_q_reg};

  always @(posedge clk) begin
    g2_sum_i_reg <= (part_i_ext[0] + part_i_ext[1]) + last_i_ext;
    g2_sum_q_reg <= (part_q_ext[0] + part_q_ext[1]) + last_q_ext;
  end

  reg g2_valid_reg;
  reg [CH_W-1:0] g2_ch_reg;
  reg g2_epoch_reg;
  reg g2_ontime_reg;
  reg g2_first_reg;
  reg g2_post_reg;
  reg g2_step_reg;
  reg g2_acq_reg;
  reg g2_hold_reg;
  reg [SYMNUM_W-1:0] g2_symnum_reg;
  reg g2_bank_reg;
  reg g2_apply_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g2_valid_reg <= 1'b0;
    end else begin
      g2_valid_reg <= g1_current;
    end
  end

  always @(posedge clk) begin
    g2_ch_reg     <= g1_ch_reg;
    g2_epoch_reg  <= g1_epoch_reg;
    g2_ontime_reg <= g1_ontime_reg;
    g2_first_reg  <= block_first;
    g2_post_reg   <= block_post;
    g2_step_reg   <= block_step;
    g2_acq_reg    <= g1_ontime_reg && block_track;
    g2_hold_reg   <= g1_ontime_reg && hold_use;
    g2_bank_reg   <= g1_bank_reg;
    g2_apply_reg  <= g1_apply_reg;
    g2_symnum_reg <= g1_symnum_reg;
  end

  // Stage 2: the power-of-two part of the gain
  wire signed [SUM_W-1:0] mf_sum = g2_sum_i_reg;
  wire signed [SUM_W-1:0] mf_sum_q = g2_sum_q_reg;
  wire [SHIFT_W:0] right_shift = SHIFT_BASE[SHIFT_W:0] - {gain_shift[SHIFT_W-1], gain_shift};
  wire signed [SUM_W-1:0] shifted_i = mf_sum >>> right_shift;
  wire signed [SUM_W-1:0] shifted_q = mf_sum_q >>> right_shift;

  reg signed [VAL_W-1:0] val_i_reg;
  reg signed [VAL_W-1:0] val_q_reg;
  reg [MANT_W-1:0] g3_mant_reg;

  always @(posedge clk) begin
    val_i_reg   <= (shifted_i > VAL_MAX) ? VAL_MAX[VAL_W-1:0] : (shifted_i < VAL_MIN) ? VAL_MIN[VAL_W-1:0] : shifted_i[VAL_W-1:0];
    val_q_reg   <= (shifted_q > VAL_MAX) ? VAL_MAX[VAL_W-1:0] : (shifted_q < VAL_MIN) ? VAL_MIN[VAL_W-1:0] : shifted_q[VAL_W-1:0];
    g3_mant_reg <= gain_mant;
  end

  reg g3_valid_reg;
  reg [CH_W-1:0] g3_ch_reg;
  reg g3_epoch_reg;
  reg g3_ontime_reg;
  reg g3_first_reg;
  reg g3_post_reg;
  reg g3_step_reg;
  reg g3_acq_reg;
  reg g3_hold_reg;
  reg [SYMNUM_W-1:0] g3_symnum_reg;
  reg g3_bank_reg;
  reg g3_apply_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g3_valid_reg <= 1'b0;
    end else begin
      g3_valid_reg <= g2_valid_reg;
    end
  end

  always @(posedge clk) begin
    g3_ch_reg     <= g2_ch_reg;
    g3_epoch_reg  <= g2_epoch_reg;
    g3_ontime_reg <= g2_ontime_reg;
    g3_first_reg  <= g2_first_reg;
    g3_post_reg   <= g2_post_reg;
    g3_step_reg   <= g2_step_reg;
    g3_acq_reg    <= g2_acq_reg;
    g3_hold_reg   <= g2_hold_reg;
    g3_symnum_reg <= g2_symnum_reg;
    g3_bank_reg   <= g2_bank_reg;
    g3_apply_reg  <= g2_apply_reg;
  end

  // Stage 3: mantissa multiply, round and saturate
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below the output LSB are rounded away
  wire signed [SCALED_W-1:0] scaled_i = val_i_reg * $signed({1'b0, g3_mant_reg}) + HALF;
  wire signed [SCALED_W-1:0] scaled_q = val_q_reg * $signed({1'b0, g3_mant_reg}) + HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] round_i = scaled_i[SCALED_W-1:OUT_SHIFT];
  wire signed [ROUND_W-1:0] round_q = scaled_q[SCALED_W-1:OUT_SHIFT];

  reg sy_valid_reg;
  reg [CH_W-1:0] sy_ch_reg;
  reg sy_epoch_reg;
  reg sy_ontime_reg;
  reg sy_first_reg;
  reg sy_post_reg;
  reg sy_step_reg;
  reg sy_acq_reg;
  reg sy_hold_reg;
  reg [SYMNUM_W-1:0] sy_symnum_reg;
  reg sy_bank_reg;
  reg sy_apply_reg;
  reg [SYM_W-1:0] sy_i_reg;
  reg [SYM_W-1:0] sy_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sy_valid_reg <= 1'b0;
    end else begin
      sy_valid_reg <= g3_valid_reg;
    end
  end

  always @(posedge clk) begin
    sy_ch_reg <= g3_ch_reg;
    sy_epoch_reg <= g3_epoch_reg;
    sy_ontime_reg <= g3_ontime_reg;
    sy_first_reg <= g3_first_reg;
    sy_post_reg <= g3_post_reg;
    sy_step_reg <= g3_step_reg;
    sy_acq_reg <= g3_acq_reg;
    sy_hold_reg <= g3_hold_reg;
    sy_symnum_reg <= g3_symnum_reg;
    sy_bank_reg <= g3_bank_reg;
    sy_apply_reg <= g3_apply_reg;
    sy_i_reg      <= (round_i > OUT_MAX) ? OUT_MAX[SYM_W-1:0] : (round_i < OUT_MIN) ? OUT_MIN[SYM_W-1:0] : round_i[SYM_W-1:0];
    sy_q_reg      <= (round_q > OUT_MAX) ? OUT_MAX[SYM_W-1:0] : (round_q < OUT_MIN) ? OUT_MIN[SYM_W-1:0] : round_q[SYM_W-1:0];
  end

  assign m_sy_valid  = sy_valid_reg;
  assign m_sy_ch     = sy_ch_reg;
  assign m_sy_epoch  = sy_epoch_reg;
  assign m_sy_ontime = sy_ontime_reg;
  assign m_sy_i      = sy_i_reg;
  assign m_sy_q      = sy_q_reg;
  assign m_sy_symnum = sy_symnum_reg;
  assign m_sy_acq    = sy_acq_reg;
  assign m_sy_hold   = sy_hold_reg;
  assign m_sy_bank   = sy_bank_reg;
  assign m_sy_apply  = sy_apply_reg;

  // Power of each on-time output after the gain
  wire [ACC_W-1:0] acc_rd_data;
  wire acc_wr_valid;
  wire [ACC_W-1:0] acc_wr_data;

  /* verilator lint_off UNUSEDSIGNAL */
  wire acc_rd_fresh;
  /* verilator lint_on UNUSEDSIGNAL */

  wire power_slot = sy_valid_reg && sy_ontime_reg;
  wire signed [POWER_W-1:0] square_i = $signed(sy_i_reg) * $signed(sy_i_reg);
  wire signed [POWER_W-1:0] square_q = $signed(sy_q_reg) * $signed(sy_q_reg);

  reg p1_valid_reg;
  reg [CH_W-1:0] p1_ch_reg;
  reg p1_epoch_reg;
  reg p1_first_reg;
  reg p1_post_reg;
  reg p1_step_reg;
  reg [POWER_W-1:0] p1_power_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= power_slot;
    end
  end

  always @(posedge clk) begin
    p1_ch_reg    <= sy_ch_reg;
    p1_epoch_reg <= sy_epoch_reg;
    p1_first_reg <= sy_first_reg;
    p1_post_reg  <= sy_post_reg;
    p1_step_reg  <= sy_step_reg;
    p1_power_reg <= square_i + square_q;
  end

  ipk_ctx_pipe #(
      .WIDTH  (ACC_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (power_slot),
      .rd_ch        (sy_ch_reg),
      .rd_data      (acc_rd_data),
      .rd_fresh     (acc_rd_fresh),
      .wr_valid     (acc_wr_valid),
      .wr_ch        (p1_ch_reg),
      .wr_data      (acc_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Accumulate over the block; the first output of a block restarts the sum
  wire p1_current = p1_valid_reg && (p1_epoch_reg == epoch_vec[p1_ch_reg[IDX_W-1:0]]);
  assign acc_wr_data  = (p1_first_reg ? {ACC_W{1'b0}} : acc_rd_data) + {{BLOCK_W{1'b0}}, p1_power_reg};
  assign acc_wr_valid = p1_current;

  // Log2 of the block sum
  wire [LOG_W-1:0] block_log;

  ipk_log2 #(
      .IN_W (ACC_W),
      .OUT_W(LOG_W)
  ) u_log2 (
      .clk     (clk),
      .in_value(acc_wr_data),
      .out_log (block_log)
  );

  reg [LOG_DELAY-1:0] log_valid_reg;
  reg [CH_W-1:0] log_ch_reg[0:LOG_DELAY-1];
  reg [LOG_DELAY-1:0] log_epoch_reg;
  reg [LOG_DELAY-1:0] log_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg <= {LOG_DELAY{1'b0}};
    end else begin
      log_valid_reg <= {log_valid_reg[LOG_DELAY-2:0], p1_current && p1_post_reg};
    end
  end

  always @(posedge clk) begin
    log_ch_reg[0] <= p1_ch_reg;
    for (node = 1; node < LOG_DELAY; node = node + 1) begin
      log_ch_reg[node] <= log_ch_reg[node-1];
    end
    log_epoch_reg <= {log_epoch_reg[LOG_DELAY-2:0], p1_epoch_reg};
    log_step_reg  <= {log_step_reg[LOG_DELAY-2:0], p1_step_reg};
  end

  // Post the update for block c + 2, unless the channel restarted meanwhile
  wire [CH_W-1:0] log_ch = log_ch_reg[LOG_DELAY-1];

  // Round half up, with the rounding folded into the target. A quarter of the
  // error always fits the gain width, and half of it is limited to the gain
  // range that the clamp keeps anyway.
  wire signed [LOG_W+1:0] error_track = TARGET_TRACK - $signed({2'b00, block_log});
  wire signed [LOG_W+1:0] error_step = TARGET_STEP - $signed({2'b00, block_log});
  wire signed [LOG_W+1:0] delta_track = error_track >>> 2;
  wire signed [LOG_W+1:0] delta_step = error_step >>> 1;
  wire signed [LOG_W+1:0] delta_step_sat = (delta_step > DELTA_MAX) ? DELTA_MAX :
      (delta_step < DELTA_MIN) ? DELTA_MIN : delta_step;
  // Both choices fit DELTA_W, so the top bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LOG_W+1:0] delta_wide = log_step_reg[LOG_DELAY-1] ? delta_step_sat : delta_track;
  /* verilator lint_on UNUSEDSIGNAL */

  assign delta_post = log_valid_reg[LOG_DELAY-1] && (log_epoch_reg[LOG_DELAY-1] == epoch_vec[log_ch[IDX_W-1:0]]);
  assign delta_post_ch = log_ch;
  assign delta_post_data = delta_wide[DELTA_W-1:0];

endmodule
