// Block power meter and gain update

module ipk_agc_meter #(
    parameter integer NUM_CH  = 64,
    parameter integer DELTA_W = 12
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [ NUM_CH-1:0] epoch_vec,
    input  wire               restart_valid,
    input  wire [        5:0] restart_ch,
    input  wire               s_valid,
    input  wire [        5:0] s_ch,
    input  wire               s_epoch,
    input  wire [       11:0] s_i,
    input  wire [       11:0] s_q,
    input  wire               s_first,
    input  wire               s_last,
    input  wire               s_parity,
    input  wire [        7:0] s_target,
    input  wire [        3:0] s_ashift,
    output wire               post_valid,
    output wire [        5:0] post_ch,
    output wire               post_parity,
    output wire [DELTA_W-1:0] post_delta
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer SQUARE_W = 2 * SAMP_W - 1;
  localparam integer POWER_W = SQUARE_W + 1;
  localparam integer ACC_W = 32;
  localparam integer LOG_W = 12;
  localparam integer LOG_LATENCY = 3;
  localparam integer TARGET_W = 8;
  localparam integer ASHIFT_W = 4;
  localparam integer ERR_W = 14;
  localparam integer ROUND_W = ERR_W + (1 << ASHIFT_W);
  localparam integer AGC_W = TARGET_W + ASHIFT_W;

  // Target and mean power offsets in 1/64 log2 units: T = 22 - AGC_TARGET / 16,
  // and the mean over 256 samples is the sum less 8
  localparam signed [ERR_W-1:0] TARGET_BASE = 22 * 64 + 8 * 64;

  // Power stage
  reg                           square_valid_reg;
  reg         [       CH_W-1:0] square_ch_reg;
  reg                           square_epoch_reg;
  reg         [   SQUARE_W-1:0] square_i_reg;
  reg         [   SQUARE_W-1:0] square_q_reg;
  reg                           square_first_reg;
  reg                           square_last_reg;
  reg                           square_parity_reg;
  reg         [      AGC_W-1:0] square_agc_reg;
  reg                           power_valid_reg;
  reg         [       CH_W-1:0] power_ch_reg;
  reg                           power_epoch_reg;
  reg         [    POWER_W-1:0] power_reg;
  reg                           power_first_reg;
  reg                           power_last_reg;
  reg                           power_parity_reg;
  reg         [      AGC_W-1:0] power_agc_reg;

  // Accumulate stage
  reg                           acc_valid_reg;
  reg         [       CH_W-1:0] acc_ch_reg;
  reg                           acc_epoch_reg;
  reg         [    POWER_W-1:0] acc_power_reg;
  reg                           acc_first_reg;
  reg                           acc_last_reg;
  reg                           acc_parity_reg;
  reg         [      AGC_W-1:0] acc_agc_reg;
  wire        [      ACC_W-1:0] acc_rd;
  wire        [      ACC_W-1:0] acc_next;
  wire                          acc_live;
  wire                          unused_fresh;

  // Logarithm stage
  reg                           sum_valid_reg;
  reg         [       CH_W-1:0] sum_ch_reg;
  reg                           sum_epoch_reg;
  reg                           sum_parity_reg;
  reg         [      AGC_W-1:0] sum_agc_reg;
  reg         [      ACC_W-1:0] sum_reg;
  reg         [LOG_LATENCY-1:0] log_valid_reg;
  reg         [       CH_W-1:0] log_ch_reg        [0:LOG_LATENCY-1];
  reg         [LOG_LATENCY-1:0] log_epoch_reg;
  reg         [LOG_LATENCY-1:0] log_parity_reg;
  wire        [      LOG_W-1:0] log_value;
  reg         [      AGC_W-1:0] log_agc_reg       [0:LOG_LATENCY-1];
  wire        [   TARGET_W-1:0] log_target;

  // Update stage
  reg                           err_valid_reg;
  reg         [       CH_W-1:0] err_ch_reg;
  reg                           err_epoch_reg;
  reg                           err_parity_reg;
  reg signed  [      ERR_W-1:0] err_reg;
  reg         [   ASHIFT_W-1:0] err_ashift_reg;
  wire signed [      ERR_W-1:0] err_next;
  wire signed [    ROUND_W-1:0] err_rounded;

  // The error range limits the update to DELTA_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [    ROUND_W-1:0] delta_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                           delta_valid_reg;
  reg         [       CH_W-1:0] delta_ch_reg;
  reg                           delta_epoch_reg;
  reg                           delta_parity_reg;
  reg         [    DELTA_W-1:0] delta_reg;
  wire                          delta_live;

  wire        [      IDX_W-1:0] acc_index;
  wire        [      IDX_W-1:0] delta_index;

  // Square both rails
  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg <= 1'b0;
      square_ch_reg    <= {CH_W{1'b0}};
      square_epoch_reg <= 1'b0;
    end else begin
      square_valid_reg <= s_valid;
      square_ch_reg    <= s_ch;
      square_epoch_reg <= s_epoch;
    end
  end

  always @(posedge clk) begin
    square_i_reg      <= $signed(s_i) * $signed(s_i);
    square_q_reg      <= $signed(s_q) * $signed(s_q);
    square_first_reg  <= s_first;
    square_last_reg   <= s_last;
    square_parity_reg <= s_parity;
    square_agc_reg    <= {s_ashift, s_target};
  end

  // Add the rails
  always @(posedge clk) begin
    if (!rst_n) begin
      power_valid_reg <= 1'b0;
      power_ch_reg    <= {CH_W{1'b0}};
      power_epoch_reg <= 1'b0;
    end else begin
      power_valid_reg <= square_valid_reg;
      power_ch_reg    <= square_ch_reg;
      power_epoch_reg <= square_epoch_reg;
    end
  end

  always @(posedge clk) begin
    power_reg        <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
    power_first_reg  <= square_first_reg;
    power_last_reg   <= square_last_reg;
    power_parity_reg <= square_parity_reg;
    power_agc_reg    <= square_agc_reg;
  end

  // Accumulate the block sum per channel
  ipk_ctx_pipe #(
      .WIDTH (ACC_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_acc_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (power_valid_reg),
      .rd_ch        (power_ch_reg),
      .rd_data      (acc_rd),
      .rd_fresh     (unused_fresh),
      .wr_valid     (acc_live),
      .wr_ch        (acc_ch_reg),
      .wr_data      (acc_next),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
      acc_ch_reg    <= {CH_W{1'b0}};
      acc_epoch_reg <= 1'b0;
    end else begin
      acc_valid_reg <= power_valid_reg;
      acc_ch_reg    <= power_ch_reg;
      acc_epoch_reg <= power_epoch_reg;
    end
  end

  always @(posedge clk) begin
    acc_power_reg  <= power_reg;
    acc_first_reg  <= power_first_reg;
    acc_last_reg   <= power_last_reg;
    acc_parity_reg <= power_parity_reg;
    acc_agc_reg    <= power_agc_reg;
  end

  assign acc_index = acc_ch_reg[IDX_W-1:0];
  assign acc_live = acc_valid_reg && (acc_epoch_reg == epoch_vec[acc_index])
      && !(restart_valid && (restart_ch == acc_ch_reg));
  assign acc_next = (acc_first_reg ? {ACC_W{1'b0}} : acc_rd) + {{(ACC_W - POWER_W) {1'b0}}, acc_power_reg};

  // Take the sum of a finished block to the logarithm
  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
      sum_ch_reg    <= {CH_W{1'b0}};
      sum_epoch_reg <= 1'b0;
    end else begin
      sum_valid_reg <= acc_live && acc_last_reg;
      sum_ch_reg    <= acc_ch_reg;
      sum_epoch_reg <= acc_epoch_reg;
    end
  end

  always @(posedge clk) begin
    sum_reg        <= acc_next;
    sum_parity_reg <= acc_parity_reg;
    sum_agc_reg    <= acc_agc_reg;
  end

  // A zero block sum reads as a mean power of 1, so that its log2 is 0 as
  // specified and not the -8 that the sum's own log2 would give
  ipk_log2 #(
      .IN_W    (ACC_W),
      .OUT_W   (LOG_W),
      .ZERO_LOG(8 * 64)
  ) u_log2 (
      .clk     (clk),
      .in_value(sum_reg),
      .out_log (log_value)
  );

  // Carry the slot along the logarithm
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg <= {LOG_LATENCY{1'b0}};
    end else begin
      log_valid_reg <= {log_valid_reg[LOG_LATENCY-2:0], sum_valid_reg};
    end
  end

  always @(posedge clk) begin
    log_ch_reg[0]  <= sum_ch_reg;
    log_agc_reg[0] <= sum_agc_reg;
    for (stage = 1; stage < LOG_LATENCY; stage = stage + 1) begin
      log_ch_reg[stage]  <= log_ch_reg[stage-1];
      log_agc_reg[stage] <= log_agc_reg[stage-1];
    end
    log_epoch_reg  <= {log_epoch_reg[LOG_LATENCY-2:0], sum_epoch_reg};
    log_parity_reg <= {log_parity_reg[LOG_LATENCY-2:0], sum_parity_reg};
  end

  assign log_target = log_agc_reg[LOG_LATENCY-1][TARGET_W-1:0];

  // Form the power error against the target
  assign err_next = TARGET_BASE - $signed(
      {{(ERR_W - TARGET_W - 2) {1'b0}}, log_target, 2'b00}
  ) - $signed(
      {{(ERR_W - LOG_W) {1'b0}}, log_value}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_ch_reg    <= {CH_W{1'b0}};
      err_epoch_reg <= 1'b0;
    end else begin
      err_valid_reg <= log_valid_reg[LOG_LATENCY-1];
      err_ch_reg    <= log_ch_reg[LOG_LATENCY-1];
      err_epoch_reg <= log_epoch_reg[LOG_LATENCY-1];
    end
  end

  always @(posedge clk) begin
    err_reg        <= err_next;
    err_ashift_reg <= log_agc_reg[LOG_LATENCY-1][AGC_W-1:TARGET_W];
    err_parity_reg <= log_parity_reg[LOG_LATENCY-1];
  end

  // Halve, scale by 2^-AGC_SHIFT and round to nearest
  assign err_rounded = {{(ROUND_W - ERR_W) {err_reg[ERR_W-1]}}, err_reg} + $signed(
      {{(ROUND_W - 1) {1'b0}}, 1'b1} << err_ashift_reg
  );
  // Widen the shift amount so that AGC_SHIFT 15 shifts by 16, not 0
  assign delta_wide = err_rounded >>> ({1'b0, err_ashift_reg} + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      delta_valid_reg <= 1'b0;
      delta_ch_reg    <= {CH_W{1'b0}};
      delta_epoch_reg <= 1'b0;
    end else begin
      delta_valid_reg <= err_valid_reg;
      delta_ch_reg    <= err_ch_reg;
      delta_epoch_reg <= err_epoch_reg;
    end
  end

  always @(posedge clk) begin
    delta_reg        <= delta_wide[DELTA_W-1:0];
    delta_parity_reg <= err_parity_reg;
  end

  // Post only for the current epoch; a restart in this cycle wins
  assign delta_index = delta_ch_reg[IDX_W-1:0];
  assign delta_live = delta_valid_reg && (delta_epoch_reg == epoch_vec[delta_index])
      && !(restart_valid && (restart_ch == delta_ch_reg));

  assign post_valid = delta_live;
  assign post_ch = delta_ch_reg;
  assign post_parity = delta_parity_reg;
  assign post_delta = delta_reg;

endmodule
