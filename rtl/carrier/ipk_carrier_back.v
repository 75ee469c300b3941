// Carrier loop back end

module ipk_carrier_back #(
    parameter integer NUM_CH = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [NUM_CH-1:0] epoch_vec,
    input  wire              cfg_valid,
    input  wire [       5:0] cfg_ch,
    input  wire [       4:0] cfg_word,
    input  wire [      31:0] cfg_data,
    input  wire              cfg_bank,
    input  wire              restart_valid,
    input  wire [       5:0] restart_ch,
    input  wire              s_sy_valid,
    input  wire [       5:0] s_sy_ch,
    input  wire              s_sy_epoch,
    input  wire              s_sy_ontime,
    input  wire [      11:0] s_sy_i,
    input  wire [      11:0] s_sy_q,
    input  wire [      15:0] s_sy_symnum,
    input  wire              s_sy_acq,
    input  wire              s_sy_hold,
    input  wire              s_sy_bank,
    input  wire              cmode_valid,
    input  wire [       5:0] cmode_ch,
    input  wire [      15:0] cmode_symnum,
    input  wire [       1:0] cmode_mode,
    input  wire              cmode_clear,
    output reg               cring_wr_valid,
    output reg  [       5:0] cring_wr_ch,
    output reg  [       3:0] cring_wr_idx,
    output reg  [      23:0] cring_wr_data,
    output wire              status_valid,
    output wire [       5:0] status_ch,
    output wire [       1:0] status_mode,
    output wire [      23:0] status_freq
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  localparam integer POW_W = 16;
  localparam integer POW_FRAC = 10;
  localparam integer ERR_W = 16;
  localparam integer ERR_FRAC = 10;
  localparam integer ACC_W = FREQ_W + 16;
  localparam integer GAIN_W = 13;
  localparam integer MODE_CTX_W = 3 + 2 * POW_W;
  localparam integer CMD_W = SYMNUM_W + 3;
  localparam integer DEPTH = 11;
  localparam integer WIDE_DEPTH = 4;

  // Configuration row fields, low to high
  localparam integer CFG_MOD = 0;
  localparam integer CFG_CLOOP = CFG_MOD + 2;
  localparam integer CFG_ACQ = CFG_CLOOP + 2 * GAIN_W;
  localparam integer CFG_ROW_W = CFG_ACQ + GAIN_W + 3;
  localparam integer EFREQ_W = 2 * POW_W + 1;
  localparam integer EFREQ_SHIFT = 2 * POW_FRAC - ERR_FRAC - 1;
  localparam integer EFREQ_SCALED_W = EFREQ_W - EFREQ_SHIFT;
  localparam signed [EFREQ_W-1:0] EFREQ_HALF = {{(EFREQ_W - 1) {1'b0}}, 1'b1} <<< (EFREQ_SHIFT - 1);
  localparam signed [EFREQ_SCALED_W-1:0] EFREQ_MAX = {
    {(EFREQ_SCALED_W - ERR_W + 1) {1'b0}}, {(ERR_W - 1) {1'b1}}
  };
  localparam signed [EFREQ_SCALED_W-1:0] EFREQ_MIN = -EFREQ_MAX - 1;
  localparam signed [EFREQ_SCALED_W-1:0] EFREQ_8PSK_MAX = {
    {(EFREQ_SCALED_W - ERR_FRAC - 2) {1'b0}}, {(ERR_FRAC + 2) {1'b1}}
  };
  localparam signed [EFREQ_SCALED_W-1:0] EFREQ_8PSK_MIN = -EFREQ_8PSK_MAX - 1;
  localparam [5:0] SHIFT_BIAS = 6'd14;
  localparam signed [ACC_W:0] ACC_MAX = {2'b00, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W:0] ACC_MIN = -ACC_MAX - 1;
  localparam [SYMNUM_W-1:0] FLL_START_SYMNUM = 16'd600;

  integer                          stage;

  // Slot pipeline, index k holds the slot in cycle k after the port
  reg                              valid_reg          [           1:DEPTH-1];
  reg         [          CH_W-1:0] ch_reg             [           1:DEPTH-1];
  reg                              epoch_reg          [           1:DEPTH-1];
  reg         [      SYMNUM_W-1:0] symnum_reg         [        1:WIDE_DEPTH];
  reg         [    RING_IDX_W-1:0] ring_idx_reg       [WIDE_DEPTH+1:DEPTH-1];
  reg         [               1:0] mod_reg            [                 2:6];
  reg         [      2*GAIN_W-1:0] cloop_reg          [                 2:5];
  reg         [        GAIN_W+2:0] acq_reg            [                 2:5];
  reg                              mark_reg           [                 1:5];
  reg                              held_reg           [                 1:5];
  reg signed  [         SYM_W-1:0] sym_i_reg;
  reg signed  [         SYM_W-1:0] sym_q_reg;

  // Configuration store
  wire        [               1:0] cfg_mod;
  wire        [      2*GAIN_W-1:0] cfg_cloop;
  wire        [        GAIN_W+2:0] cfg_acq;
  wire                             unused_cfg_bits;
  reg         [               1:0] cfg_mod_hold_reg;
  reg         [      2*GAIN_W-1:0] cfg_cloop_hold_reg;
  wire                             cfg_row_wr_valid;
  wire        [     CFG_ROW_W-1:0] cfg_row_wr_data;
  wire        [     CFG_ROW_W-1:0] cfg_row_rd_data;

  // Power chain
  wire signed [         POW_W-1:0] sym_re_wide;
  wire signed [         POW_W-1:0] sym_im_wide;
  wire signed [         POW_W-1:0] pow2_re;
  wire signed [         POW_W-1:0] pow2_im;
  wire signed [         POW_W-1:0] pow4_re;
  wire signed [         POW_W-1:0] pow4_im;
  reg signed  [         SYM_W-1:0] sym_d2_re_reg;
  reg signed  [         SYM_W-1:0] sym_d2_im_reg;
  reg signed  [         SYM_W-1:0] sym_d3_re_reg;
  reg signed  [         SYM_W-1:0] sym_d3_im_reg;
  reg signed  [         SYM_W-1:0] sym_d4_re_reg;
  reg signed  [         SYM_W-1:0] sym_d4_im_reg;
  reg signed  [         POW_W-1:0] pow2_d3_re_reg;
  reg signed  [         POW_W-1:0] pow2_d3_im_reg;
  reg signed  [         POW_W-1:0] pow2_d4_re_reg;
  reg signed  [         POW_W-1:0] pow2_d4_im_reg;
  reg signed  [         POW_W-1:0] half_re;
  reg signed  [         POW_W-1:0] half_im;
  wire signed [         ERR_W-1:0] phase_err;

  // Mode window
  wire        [    MODE_CTX_W-1:0] mode_rd_data;
  wire                             unused_mode_fresh;
  wire        [         CMD_W-1:0] cmd_data;
  wire                             cmd_full;
  wire        [      SYMNUM_W-1:0] hold_data;
  wire                             hold_full;
  wire signed [         POW_W-1:0] half_prev_re;
  wire signed [         POW_W-1:0] half_prev_im;
  wire        [               1:0] mode_old;
  wire        [      SYMNUM_W-1:0] cmd_symnum;
  wire        [               1:0] cmd_mode;
  wire                             cmd_clear;
  wire        [      SYMNUM_W-1:0] cmd_age;
  wire        [      SYMNUM_W-1:0] hold_age;
  wire        [      SYMNUM_W-1:0] hold_lead;
  wire                             cmd_due;
  wire                             hold_due;
  wire                             hold_last;
  wire                             post_hold;
  wire                             fll_started_old;
  wire                             fll_start_due;
  reg         [               1:0] mode_reg;
  reg                              fll_started_reg;
  reg                              clear_reg;
  reg                              take_cmd_reg;
  reg                              take_hold_reg;
  reg signed  [         POW_W-1:0] half_re_reg;
  reg signed  [         POW_W-1:0] half_im_reg;
  wire                             live5;

  // Frequency error
  wire signed [         POW_W-1:0] cross_re;
  wire signed [         POW_W-1:0] cross_im;
  // Rounding drops the low bits of the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [       EFREQ_W-1:0] efreq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EFREQ_SCALED_W-1:0] efreq_scaled;
  wire                             efreq_8psk;
  reg signed  [         ERR_W-1:0] efreq_reg;
  reg signed  [         ERR_W-1:0] ephase_reg         [                 5:7];

  // Gain selection
  wire        [               2:0] c_boost;
  wire                             fll_open;
  reg         [               7:0] prop_mantissa;
  reg         [               4:0] prop_exponent;
  reg         [               3:0] prop_boost;
  reg         [               7:0] int_mantissa;
  reg         [               4:0] int_exponent;
  reg         [               3:0] int_boost;
  reg         [               1:0] mode_d_reg         [                6:10];
  reg         [               7:0] prop_mantissa_reg  [                 6:7];
  reg         [               7:0] int_mantissa_reg   [                 6:7];
  reg         [               5:0] prop_shift_reg     [                 6:7];
  reg         [               5:0] int_shift_reg      [                 6:7];
  reg                              clear_d_reg        [                 6:9];
  wire signed [         ERR_W-1:0] err_sel;

  // Integrator window
  wire signed [         ACC_W-1:0] prop_term;
  wire signed [         ACC_W-1:0] int_term;
  wire signed [         ACC_W-1:0] int_rd_data;
  wire                             unused_int_fresh;
  wire signed [         ACC_W-1:0] int_now;
  wire signed [           ACC_W:0] freq_sum;
  wire signed [           ACC_W:0] int_sum;
  reg signed  [         ACC_W-1:0] int_next_reg;
  reg signed  [        FREQ_W-1:0] freq_reg;
  wire                             live10;
  wire                             sym_large;

  // Hold the loop for a level hold or an output beyond twice A_ref
  assign sym_large = (s_sy_i[SYM_W-1] ^ s_sy_i[SYM_W-2]) || (s_sy_q[SYM_W-1] ^ s_sy_q[SYM_W-2]);

  // Register the slot; only on-time outputs enter the loop
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage < DEPTH; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
    end else begin
      valid_reg[1] <= s_sy_valid && s_sy_ontime;
      for (stage = 2; stage < DEPTH; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    ch_reg[1]    <= s_sy_ch;
    epoch_reg[1] <= s_sy_epoch;
    mark_reg[1]  <= s_sy_acq;
    held_reg[1]  <= s_sy_hold || sym_large;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      mark_reg[stage] <= mark_reg[stage-1];
      held_reg[stage] <= held_reg[stage-1];
    end
    symnum_reg[1] <= s_sy_symnum;
    for (stage = 2; stage <= WIDE_DEPTH; stage = stage + 1) begin
      symnum_reg[stage] <= symnum_reg[stage-1];
    end
    ring_idx_reg[WIDE_DEPTH+1] <= symnum_reg[WIDE_DEPTH][RING_IDX_W-1:0];
    for (stage = WIDE_DEPTH + 2; stage < DEPTH; stage = stage + 1) begin
      ring_idx_reg[stage] <= ring_idx_reg[stage-1];
    end
    sym_i_reg <= s_sy_i;
    sym_q_reg <= s_sy_q;
    for (stage = 2; stage < DEPTH; stage = stage + 1) begin
      ch_reg[stage]    <= ch_reg[stage-1];
      epoch_reg[stage] <= epoch_reg[stage-1];
    end
  end

  // Keep MODE.MOD, CLOOP and ACQ per channel in one configuration row. The
  // apply sends a channel's words in ascending order, so MODE and CLOOP are
  // held here and the whole row is written with ACQ, its last word.
  assign unused_cfg_bits  = &{1'b0, cfg_data[31:29], cfg_data[15:13]};
  assign cfg_row_wr_valid = cfg_valid && (cfg_word == CFGW_ACQ);
  assign cfg_row_wr_data  = {cfg_data[22:20], cfg_data[12:0], cfg_cloop_hold_reg, cfg_mod_hold_reg};

  always @(posedge clk) begin
    if (cfg_valid && (cfg_word == CFGW_MODE)) begin
      cfg_mod_hold_reg <= cfg_data[1:0];
    end
    if (cfg_valid && (cfg_word == CFGW_CLOOP)) begin
      cfg_cloop_hold_reg <= {cfg_data[28:16], cfg_data[12:0]};
    end
  end

  // The control unit writes a channel's row in bank 0 during its apply, when
  // every slot of the channel in the pipeline is of the old epoch, or in the
  // bank that no slot of the channel reads while a commit is held
  ipk_cfg_store #(
      .WIDTH (CFG_ROW_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_cfg_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cfg_row_wr_valid),
      .wr_bank (cfg_bank),
      .wr_ch   (cfg_ch),
      .wr_mask ({CFG_ROW_W{1'b1}}),
      .wr_data (cfg_row_wr_data),
      .rd_valid(s_sy_valid),
      .rd_bank (s_sy_bank),
      .rd_ch   (s_sy_ch),
      .rd_data (cfg_row_rd_data)
  );

  assign cfg_mod   = cfg_row_rd_data[CFG_MOD+:2];
  assign cfg_cloop = cfg_row_rd_data[CFG_CLOOP+:2*GAIN_W];
  assign cfg_acq   = cfg_row_rd_data[CFG_ACQ+:GAIN_W+3];

  always @(posedge clk) begin
    mod_reg[2]   <= cfg_mod;
    cloop_reg[2] <= cfg_cloop;
    acq_reg[2]   <= cfg_acq;
    for (stage = 3; stage <= 6; stage = stage + 1) begin
      mod_reg[stage] <= mod_reg[stage-1];
    end
    for (stage = 3; stage <= 5; stage = stage + 1) begin
      cloop_reg[stage] <= cloop_reg[stage-1];
      acq_reg[stage]   <= acq_reg[stage-1];
    end
  end

  // Raise the symbol to the 2nd and 4th power. The matched filter registers
  // its outputs, so the first products are taken straight from the port.
  ipk_carrier_back_square #(
      .IN_W    (SYM_W),
      .IN_FRAC (9),
      .OUT_W   (POW_W),
      .OUT_FRAC(POW_FRAC)
  ) u_square2 (
      .clk   (clk),
      .in_re (s_sy_i),
      .in_im (s_sy_q),
      .out_re(pow2_re),
      .out_im(pow2_im)
  );

  ipk_carrier_back_square #(
      .IN_W    (POW_W),
      .IN_FRAC (POW_FRAC),
      .OUT_W   (POW_W),
      .OUT_FRAC(POW_FRAC)
  ) u_square4 (
      .clk   (clk),
      .in_re (pow2_re),
      .in_im (pow2_im),
      .out_re(pow4_re),
      .out_im(pow4_im)
  );

  // Align the symbol and its square with the 4th power
  always @(posedge clk) begin
    sym_d2_re_reg  <= sym_i_reg;
    sym_d2_im_reg  <= sym_q_reg;
    sym_d3_re_reg  <= sym_d2_re_reg;
    sym_d3_im_reg  <= sym_d2_im_reg;
    sym_d4_re_reg  <= sym_d3_re_reg;
    sym_d4_im_reg  <= sym_d3_im_reg;
    pow2_d3_re_reg <= pow2_re;
    pow2_d3_im_reg <= pow2_im;
    pow2_d4_re_reg <= pow2_d3_re_reg;
    pow2_d4_im_reg <= pow2_d3_im_reg;
  end

  // Widen the delayed symbol to the power format
  assign sym_re_wide = {{(POW_W - SYM_W - 1) {sym_d4_re_reg[SYM_W-1]}}, sym_d4_re_reg, 1'b0};
  assign sym_im_wide = {{(POW_W - SYM_W - 1) {sym_d4_im_reg[SYM_W-1]}}, sym_d4_im_reg, 1'b0};

  // Select the (M/2)-th power; its cross square with the previous one is the
  // M-th power of y_j conj(y_j-1)
  always @(*) begin
    case (mod_reg[4])
      MOD_BPSK: begin
        half_re = sym_re_wide;
        half_im = sym_im_wide;
      end
      MOD_8PSK: begin
        half_re = pow4_re;
        half_im = pow4_im;
      end
      default: begin
        half_re = pow2_d4_re_reg;
        half_im = pow2_d4_im_reg;
      end
    endcase
  end

  // Run the decision-directed detector alongside
  ipk_carrier_back_phase_det #(
      .ERR_W(ERR_W)
  ) u_phase_det (
      .clk (clk),
      .mod (cfg_mod),
      .in_i(sym_i_reg),
      .in_q(sym_q_reg),
      .err (phase_err)
  );

  // Read the mode context and both mailboxes one cycle ahead of stage 4
  ipk_ctx_pipe #(
      .WIDTH (MODE_CTX_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_mode_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[3]),
      .rd_ch        (ch_reg[3]),
      .rd_data      (mode_rd_data),
      .rd_fresh     (unused_mode_fresh),
      .wr_valid     (live5),
      .wr_ch        (ch_reg[5]),
      .wr_data      ({fll_started_reg, mode_reg, half_re_reg, half_im_reg}),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Hold posts keep a field of their own beside the mode command. A hit can
  // follow a loss of lock before the loss post has taken effect, and one
  // field would lose it.
  assign post_hold = (cmode_mode == CMODE_HOLD);

  ipk_carrier_back_mailbox #(
      .CMD_W (CMD_W),
      .HOLD_W(SYMNUM_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_mailbox (
      .clk           (clk),
      .rst_n         (rst_n),
      .post_valid    (cmode_valid),
      .post_ch       (cmode_ch),
      .post_hold     (post_hold),
      .post_cmd      ({cmode_symnum, cmode_mode, cmode_clear}),
      .post_symnum   (cmode_symnum),
      .look_valid    (valid_reg[3]),
      .look_ch       (ch_reg[3]),
      .look_cmd_full (cmd_full),
      .look_cmd      (cmd_data),
      .look_hold_full(hold_full),
      .look_symnum   (hold_data),
      .take_cmd      (live5 && take_cmd_reg),
      .take_hold     (live5 && take_hold_reg),
      .take_ch       (ch_reg[5]),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch)
  );

  assign mode_old     = mode_rd_data[MODE_CTX_W-2-:2];
  assign half_prev_re = mode_rd_data[2*POW_W-1-:POW_W];
  assign half_prev_im = mode_rd_data[POW_W-1:0];
  assign cmd_symnum   = cmd_data[CMD_W-1-:SYMNUM_W];
  assign cmd_mode     = cmd_data[2:1];
  assign cmd_clear    = cmd_data[0];

  // Apply posts at the first symbol at or after their number; when both are
  // due, the later symbol number decides the mode
  assign cmd_age      = symnum_reg[4] - cmd_symnum;
  assign hold_age     = symnum_reg[4] - hold_data;
  assign hold_lead    = hold_data - cmd_symnum;
  assign cmd_due      = cmd_full && !cmd_age[SYMNUM_W-1];
  assign hold_due     = hold_full && !hold_age[SYMNUM_W-1];
  assign hold_last    = hold_due && !(cmd_due && hold_lead[SYMNUM_W-1]);

  always @(posedge clk) begin
    if (hold_last) begin
      mode_reg <= CMODE_HOLD;
    end else if (cmd_due) begin
      mode_reg <= cmd_mode;
    end else begin
      mode_reg <= mode_old;
    end
    clear_reg     <= cmd_due && cmd_clear;
    take_cmd_reg  <= cmd_due;
    take_hold_reg <= hold_due;
    half_re_reg   <= half_re;
    half_im_reg   <= half_im;
  end

  // Start the 8PSK frequency loop at symbol 600, on-time output 608. The start
  // is kept in the mode context because the symbol number wraps after 2^16
  // outputs. The first outputs of a session carry symbols 65528 to 65535, so
  // the upper half of the number range is left out.
  assign fll_started_old = mode_rd_data[MODE_CTX_W-1];
  assign fll_start_due   = !symnum_reg[4][SYMNUM_W-1] && (symnum_reg[4] >= FLL_START_SYMNUM);

  always @(posedge clk) begin
    fll_started_reg <= fll_started_old || fll_start_due;
  end

  assign live5 = valid_reg[5] && (epoch_reg[5] == epoch_vec[ch_reg[5][IDX_W-1:0]]);

  // Cross the power with the previous symbol's
  ipk_carrier_back_cross #(
      .IN_W    (POW_W),
      .IN_FRAC (POW_FRAC),
      .OUT_W   (POW_W),
      .OUT_FRAC(POW_FRAC)
  ) u_cross (
      .clk    (clk),
      .now_re (half_re),
      .now_im (half_im),
      .prev_re(half_prev_re),
      .prev_im(half_prev_im),
      .out_re (cross_re),
      .out_im (cross_im)
  );

  // Take Im of the cross square as 2 Re Im. The rounding constant joins the
  // partial product tree, so this stage holds one multiply and a saturation.
  assign efreq_full   = cross_re * cross_im + EFREQ_HALF;
  assign efreq_scaled = efreq_full[EFREQ_W-1:EFREQ_SHIFT];

  // Hold the error to +-4 for 8PSK and to +-32 otherwise. A wider 8PSK hold
  // lets the outputs far from A_ref that follow the acquired mark walk the
  // integrator past the unstable point at 1/16 of the symbol rate, and the
  // loop then settles at the false lock point near 1/8.
  assign efreq_8psk   = (mod_reg[6] == MOD_8PSK);

  always @(posedge clk) begin
    if (efreq_8psk && (efreq_scaled > EFREQ_8PSK_MAX)) begin
      efreq_reg <= EFREQ_8PSK_MAX[ERR_W-1:0];
    end else if (efreq_8psk && (efreq_scaled < EFREQ_8PSK_MIN)) begin
      efreq_reg <= EFREQ_8PSK_MIN[ERR_W-1:0];
    end else if (efreq_scaled > EFREQ_MAX) begin
      efreq_reg <= EFREQ_MAX[ERR_W-1:0];
    end else if (efreq_scaled < EFREQ_MIN) begin
      efreq_reg <= EFREQ_MIN[ERR_W-1:0];
    end else begin
      efreq_reg <= efreq_scaled[ERR_W-1:0];
    end
  end

  // Delay the phase error to stage 7
  always @(posedge clk) begin
    ephase_reg[5] <= phase_err;
    ephase_reg[6] <= ephase_reg[5];
    ephase_reg[7] <= ephase_reg[6];
  end

  // Choose gains for the mode; hold keeps the integrator and adds nothing
  assign c_boost  = acq_reg[5][GAIN_W+2-:3];
  assign fll_open = mark_reg[5] && (fll_started_reg || (mod_reg[5] != MOD_8PSK));

  always @(*) begin
    case (mode_reg)
      CMODE_FREQ: begin
        prop_mantissa = 8'd0;
        prop_exponent = 5'd0;
        prop_boost    = 4'd0;
        // An output without the acquired mark adds nothing to the integrator,
        // nor does an 8PSK output before the late start
        int_mantissa  = fll_open ? acq_reg[5][7:0] : 8'd0;
        int_exponent  = acq_reg[5][12:8];
        int_boost     = 4'd0;
      end
      CMODE_PHASE_ACQ: begin
        prop_mantissa = cloop_reg[5][7:0];
        prop_exponent = cloop_reg[5][12:8];
        prop_boost    = {1'b0, c_boost};
        int_mantissa  = cloop_reg[5][GAIN_W+7:GAIN_W];
        int_exponent  = cloop_reg[5][GAIN_W+12:GAIN_W+8];
        int_boost     = {c_boost, 1'b0};
      end
      CMODE_PHASE_TRACK: begin
        prop_mantissa = cloop_reg[5][7:0];
        prop_exponent = cloop_reg[5][12:8];
        prop_boost    = 4'd0;
        int_mantissa  = cloop_reg[5][GAIN_W+7:GAIN_W];
        int_exponent  = cloop_reg[5][GAIN_W+12:GAIN_W+8];
        int_boost     = 4'd0;
      end
      default: begin
        prop_mantissa = 8'd0;
        prop_exponent = 5'd0;
        prop_boost    = 4'd0;
        int_mantissa  = 8'd0;
        int_exponent  = 5'd0;
        int_boost     = 4'd0;
      end
    endcase
    if (held_reg[5]) begin
      prop_mantissa = 8'd0;
      int_mantissa  = 8'd0;
    end
  end

  // Register the gains and shift amounts up to the error stage
  always @(posedge clk) begin
    mode_d_reg[6]        <= mode_reg;
    prop_mantissa_reg[6] <= prop_mantissa;
    int_mantissa_reg[6]  <= int_mantissa;
    prop_shift_reg[6]    <= SHIFT_BIAS + {1'b0, prop_exponent} - {2'b00, prop_boost};
    int_shift_reg[6]     <= SHIFT_BIAS + {1'b0, int_exponent} - {2'b00, int_boost};
    mode_d_reg[7]        <= mode_d_reg[6];
    prop_mantissa_reg[7] <= prop_mantissa_reg[6];
    int_mantissa_reg[7]  <= int_mantissa_reg[6];
    prop_shift_reg[7]    <= prop_shift_reg[6];
    int_shift_reg[7]     <= int_shift_reg[6];
    clear_d_reg[6]       <= clear_reg;
    for (stage = 7; stage <= 9; stage = stage + 1) begin
      clear_d_reg[stage] <= clear_d_reg[stage-1];
    end
    for (stage = 8; stage <= 10; stage = stage + 1) begin
      mode_d_reg[stage] <= mode_d_reg[stage-1];
    end
  end

  assign err_sel = (mode_d_reg[7] == CMODE_FREQ) ? efreq_reg : ephase_reg[7];

  // Scale the error, two stages each
  ipk_carrier_back_gain #(
      .ERR_W(ERR_W),
      .ACC_W(ACC_W)
  ) u_prop_gain (
      .clk        (clk),
      .err        (err_sel),
      .mantissa   (prop_mantissa_reg[7]),
      .right_shift(prop_shift_reg[7]),
      .term       (prop_term)
  );

  ipk_carrier_back_gain #(
      .ERR_W(ERR_W),
      .ACC_W(ACC_W)
  ) u_int_gain (
      .clk        (clk),
      .err        (err_sel),
      .mantissa   (int_mantissa_reg[7]),
      .right_shift(int_shift_reg[7]),
      .term       (int_term)
  );

  // Integrator window
  ipk_ctx_pipe #(
      .WIDTH (ACC_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_int_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[8]),
      .rd_ch        (ch_reg[8]),
      .rd_data      (int_rd_data),
      .rd_fresh     (unused_int_fresh),
      .wr_valid     (live10),
      .wr_ch        (ch_reg[10]),
      .wr_data      (int_next_reg),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign int_now  = clear_d_reg[9] ? {ACC_W{1'b0}} : int_rd_data;
  assign freq_sum = int_now + prop_term;
  assign int_sum  = int_now + int_term;

  // Saturate the loop output and the next integrator
  always @(posedge clk) begin
    if (freq_sum > ACC_MAX) begin
      freq_reg <= ACC_MAX[ACC_W-1-:FREQ_W];
    end else if (freq_sum < ACC_MIN) begin
      freq_reg <= ACC_MIN[ACC_W-1-:FREQ_W];
    end else begin
      freq_reg <= freq_sum[ACC_W-1-:FREQ_W];
    end
    if (int_sum > ACC_MAX) begin
      int_next_reg <= ACC_MAX[ACC_W-1:0];
    end else if (int_sum < ACC_MIN) begin
      int_next_reg <= ACC_MIN[ACC_W-1:0];
    end else begin
      int_next_reg <= int_sum[ACC_W-1:0];
    end
  end

  assign live10 = valid_reg[10] && (epoch_reg[10] == epoch_vec[ch_reg[10][IDX_W-1:0]]);

  // Write the loop output into the carrier ring
  always @(*) begin
    cring_wr_valid = live10;
    cring_wr_ch    = ch_reg[10];
    cring_wr_idx   = ring_idx_reg[10];
    cring_wr_data  = freq_reg;
  end

  // Report the mode and the new integrator for the registers
  assign status_valid = live10;
  assign status_ch    = ch_reg[10];
  assign status_mode  = mode_d_reg[10];
  assign status_freq  = int_next_reg[ACC_W-1-:FREQ_W];

endmodule
