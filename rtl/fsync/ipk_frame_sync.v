// Frame synchronizer

module ipk_frame_sync #(
    parameter integer NUM_CH = 64
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [  NUM_CH-1:0] epoch_vec,
    input  wire                cfg_valid,
    input  wire [         5:0] cfg_ch,
    input  wire [         4:0] cfg_word,
    input  wire [        31:0] cfg_data,
    input  wire                restart_valid,
    input  wire [         5:0] restart_ch,
    input  wire                s_sy_valid,
    input  wire [         5:0] s_sy_ch,
    input  wire                s_sy_epoch,
    input  wire                s_sy_ontime,
    input  wire [        11:0] s_sy_i,
    input  wire [        11:0] s_sy_q,
    input  wire [        15:0] s_sy_symnum,
    output reg                 cstep_valid,
    output reg  [         5:0] cstep_ch,
    output reg  [        15:0] cstep_symnum,
    output reg  [        15:0] cstep_phase,
    output reg  [        23:0] cstep_freq,
    output reg                 cstep_clear,
    output reg                 cmode_valid,
    output reg  [         5:0] cmode_ch,
    output reg  [        15:0] cmode_symnum,
    output reg  [         1:0] cmode_mode,
    output reg                 cmode_clear,
    output reg                 tgear_valid,
    output reg  [         5:0] tgear_ch,
    output reg  [        15:0] tgear_symnum,
    output reg                 tgear_acq,
    output wire [2*NUM_CH-1:0] fs_state_vec,
    output reg                 m_fs_valid,
    output reg  [         5:0] m_fs_ch,
    output reg                 m_fs_epoch,
    output reg  [        11:0] m_fs_i,
    output reg  [        11:0] m_fs_q,
    output reg  [         1:0] m_fs_mod,
    output reg                 m_fs_sof,
    output reg                 m_fs_slip,
    output reg  [         9:0] m_fs_rot,
    output reg  [        15:0] m_fs_amp,
    output reg  [        15:0] m_fs_noise,
    output reg  [         1:0] m_fs_llr_shift
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer DEPTH = 16;
  localparam integer ACC_W = 17;
  localparam integer POWER_W = 30;
  localparam integer SEEN_W = 7;
  localparam integer ACCUM_W = 2 * UW_MAX + SEEN_W + 8 * ACC_W + POWER_W;
  localparam integer TRACK_W = 2 + SYMNUM_W + 4 + 1;
  localparam integer FRAME_DESC_W = SYMNUM_W + 2 + ROT_W;
  localparam integer CFG_W = 44;
  localparam [SYMNUM_W-1:0] STEP_OFFSET = STEP_MARGIN[SYMNUM_W-1:0];

  // Event vector fields
  localparam integer EV_TRACK = 0;
  localparam integer EV_LOSS = 1;
  localparam integer EV_LOCK_MISS = 2;
  localparam integer EV_LOCK_FOUND = 3;
  localparam integer EV_VERIFY_FOUND = 4;
  localparam integer EV_VERIFY_MISS = 5;
  localparam integer EV_HIT = 6;
  localparam integer EV_W = 7;

  // Configuration bundle fields
  localparam integer CFG_MOD = 0;
  localparam integer CFG_LLR = 2;
  localparam integer CFG_MISS = 4;
  localparam integer CFG_FLEN = 8;
  localparam integer CFG_NLEN = 21;
  localparam integer CFG_STH = 28;
  localparam integer CFG_VTH = 36;

  integer                        stage;
  integer                        ch_idx;

  // Slot pipeline, index k holds the slot in cycle k after the port
  reg                            valid_reg          [ 1:DEPTH-1];
  reg         [        CH_W-1:0] ch_reg             [ 1:DEPTH-1];
  reg                            epoch_reg          [ 1:DEPTH-1];
  reg         [    SYMNUM_W-1:0] symnum_reg         [ 1:DEPTH-1];
  reg signed  [       SYM_W-1:0] sym_i_reg          [ 1:DEPTH-1];
  reg signed  [       SYM_W-1:0] sym_q_reg          [ 1:DEPTH-1];
  reg         [       CFG_W-1:0] cfg_reg            [ 2:DEPTH-1];
  reg         [      UW_MAX-1:0] pattern_reg        [       2:4];
  wire        [       CFG_W-1:0] cfg_now;
  wire        [      UW_MAX-1:0] pattern_now;
  wire        [            15:0] cfg_mode_word;
  wire        [            19:0] cfg_frame_word;
  wire        [            31:0] cfg_uw0_word;
  wire        [            31:0] cfg_uw1_word;
  wire        [            15:0] cfg_thresh_word;
  wire                           unused_cfg_bits;
  wire        [             6:0] uw_len             [ 1:DEPTH-1];
  wire        [     FRAME_W-1:0] frame_len          [ 1:DEPTH-1];

  // Accumulation window
  wire        [    SYMNUM_W-1:0] uw_end_copy;
  wire                           unused_copy_fresh;
  reg         [    SYMNUM_W-1:0] offset_reg;
  reg         [            22:0] sq_i_reg;
  reg         [            22:0] sq_q_reg;
  reg         [     POWER_W-1:0] sym_power_reg;
  reg                            in_uw_reg;
  reg                            first_reg;
  reg         [             1:0] quarter_reg;
  reg                            uw_neg_reg;
  wire        [     ACCUM_W-1:0] accum_rd_data;
  wire                           unused_accum_fresh;
  // The oldest history bit and the rounded-off phase bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      UW_MAX-1:0] hist_i_old;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      UW_MAX-1:0] hist_q_old;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [      SEEN_W-1:0] seen_old;
  wire        [     POWER_W-1:0] power_old;
  reg signed  [       ACC_W-1:0] acc_old            [       0:7];
  reg signed  [       ACC_W-1:0] acc_new            [       0:7];
  reg         [     POWER_W-1:0] power_new;
  reg         [      UW_MAX-1:0] hist_i_reg;
  reg         [      UW_MAX-1:0] hist_q_reg;
  reg         [      SEEN_W-1:0] seen_reg;
  reg signed  [       ACC_W-1:0] acc_reg            [       0:7];
  reg         [     POWER_W-1:0] power_reg;
  wire signed [       ACC_W-1:0] sym_i_ext;
  wire signed [       ACC_W-1:0] sym_q_ext;
  wire        [     ACCUM_W-1:0] accum_wr_data;

  // Search and evaluation
  wire                           hit;
  wire                           found;
  reg                            found_d9_reg;
  wire signed [            15:0] verify_phase;
  wire signed [            23:0] verify_freq;
  wire signed [            15:0] lock_phase;
  wire                           lock_post;
  wire                           slip;
  wire        [            15:0] amp;
  wire        [            15:0] noise;

  // State window
  wire        [     TRACK_W-1:0] track_rd_data;
  wire                           unused_track_fresh;
  wire        [             1:0] state_old;
  wire        [    SYMNUM_W-1:0] uw_end_old;
  wire        [             3:0] miss_old;
  wire                           tracked_old;
  wire        [             3:0] miss_limit;
  wire        [             3:0] miss_inc;
  wire                           uw_end_now;
  reg         [             1:0] state_new;
  reg         [    SYMNUM_W-1:0] uw_end_new;
  reg         [             3:0] miss_new;
  reg                            tracked_new;
  reg                            ev_verify_found;
  reg                            ev_lock_found;
  reg                            ev_lock_miss;
  reg                            ev_loss;
  reg                            ev_track;
  reg                            ev_verify_miss;
  reg                            ev_hit;
  reg         [     TRACK_W-1:0] track_wr_reg;
  reg         [        EV_W-1:0] event_reg          [10:DEPTH-1];
  wire        [        EV_W-1:0] ev15;
  reg         [    2*NUM_CH-1:0] state_vec_reg;
  wire                           live10;
  wire                           live15;
  wire                           live16;

  // Posts and frame descriptor
  reg                            desc_wr_reg;
  reg         [FRAME_DESC_W-1:0] desc_wr_data_reg;
  reg                            amp_wr_reg;
  reg         [            31:0] amp_wr_data_reg;
  reg         [        CH_W-1:0] post_ch_reg;
  reg                            post_epoch_reg;
  reg                            post_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [            15:0] step_rot_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [FRAME_DESC_W-1:0] desc_rd_data;
  wire                           unused_desc_fresh;
  wire        [            31:0] amp_rd_data;
  wire                           unused_amp_fresh;
  wire        [    SYMNUM_W-1:0] desc_uw_end;
  wire                           desc_release;
  wire                           desc_slip;
  wire        [       ROT_W-1:0] desc_rot;
  wire        [    SYMNUM_W-1:0] frame_offset;
  wire        [    SYMNUM_W-1:0] payload_len;
  wire                           payload;

  // Register the slot; only on-time outputs are seen here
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
    ch_reg[1]     <= s_sy_ch;
    epoch_reg[1]  <= s_sy_epoch;
    symnum_reg[1] <= s_sy_symnum;
    sym_i_reg[1]  <= s_sy_i;
    sym_q_reg[1]  <= s_sy_q;
    for (stage = 2; stage < DEPTH; stage = stage + 1) begin
      ch_reg[stage]     <= ch_reg[stage-1];
      epoch_reg[stage]  <= epoch_reg[stage-1];
      symnum_reg[stage] <= symnum_reg[stage-1];
      sym_i_reg[stage]  <= sym_i_reg[stage-1];
      sym_q_reg[stage]  <= sym_q_reg[stage-1];
    end
  end

  // Keep MODE, FRAME, UW0, UW1 and THRESH per channel
  ipk_ram_1r1w #(
      .WIDTH (16),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_cfg_mode (
      .clk    (clk),
      .rd_en  (s_sy_valid),
      .rd_addr(s_sy_ch[IDX_W-1:0]),
      .rd_data(cfg_mode_word),
      .wr_en  (cfg_valid && (cfg_word == CFGW_MODE)),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask({(16) {1'b1}}),
      .wr_data(cfg_data[15:0])
  );

  ipk_ram_1r1w #(
      .WIDTH (20),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_cfg_frame (
      .clk    (clk),
      .rd_en  (s_sy_valid),
      .rd_addr(s_sy_ch[IDX_W-1:0]),
      .rd_data(cfg_frame_word),
      .wr_en  (cfg_valid && (cfg_word == CFGW_FRAME)),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask({(20) {1'b1}}),
      .wr_data({cfg_data[22:16], cfg_data[12:0]})
  );

  ipk_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_cfg_uw0 (
      .clk    (clk),
      .rd_en  (s_sy_valid),
      .rd_addr(s_sy_ch[IDX_W-1:0]),
      .rd_data(cfg_uw0_word),
      .wr_en  (cfg_valid && (cfg_word == CFGW_UW0)),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask({(32) {1'b1}}),
      .wr_data(cfg_data)
  );

  ipk_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_cfg_uw1 (
      .clk    (clk),
      .rd_en  (s_sy_valid),
      .rd_addr(s_sy_ch[IDX_W-1:0]),
      .rd_data(cfg_uw1_word),
      .wr_en  (cfg_valid && (cfg_word == CFGW_UW1)),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask({(32) {1'b1}}),
      .wr_data(cfg_data)
  );

  ipk_ram_1r1w #(
      .WIDTH (16),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_cfg_thresh (
      .clk    (clk),
      .rd_en  (s_sy_valid),
      .rd_addr(s_sy_ch[IDX_W-1:0]),
      .rd_data(cfg_thresh_word),
      .wr_en  (cfg_valid && (cfg_word == CFGW_THRESH)),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask({(16) {1'b1}}),
      .wr_data(cfg_data[15:0])
  );

  assign unused_cfg_bits = &{1'b0, cfg_data[31:23], cfg_data[15:13], cfg_mode_word[11:10],
                             cfg_mode_word[7:2]};
  assign cfg_now = {
    cfg_thresh_word[15:8],
    cfg_thresh_word[7:0],
    cfg_frame_word[19:13],
    cfg_frame_word[12:0],
    cfg_mode_word[15:12],
    cfg_mode_word[9:8],
    cfg_mode_word[1:0]
  };
  assign pattern_now = {cfg_uw1_word, cfg_uw0_word};

  always @(posedge clk) begin
    cfg_reg[2]     <= cfg_now;
    pattern_reg[2] <= pattern_now;
    for (stage = 3; stage < DEPTH; stage = stage + 1) begin
      cfg_reg[stage] <= cfg_reg[stage-1];
    end
    for (stage = 3; stage <= 4; stage = stage + 1) begin
      pattern_reg[stage] <= pattern_reg[stage-1];
    end
  end

  genvar tap;
  generate
    for (tap = 1; tap < DEPTH; tap = tap + 1) begin : g_cfg_fields
      if (tap == 1) begin : g_now
        assign uw_len[tap]    = cfg_now[CFG_NLEN+:7];
        assign frame_len[tap] = cfg_now[CFG_FLEN+:FRAME_W];
      end else begin : g_delayed
        assign uw_len[tap]    = cfg_reg[tap][CFG_NLEN+:7];
        assign frame_len[tap] = cfg_reg[tap][CFG_FLEN+:FRAME_W];
      end
    end
  endgenerate

  // Locate the symbol in the expected unique word window
  ipk_ctx_pipe #(
      .WIDTH (SYMNUM_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_uw_end_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_sy_valid && s_sy_ontime),
      .rd_ch        (s_sy_ch),
      .rd_data      (uw_end_copy),
      .rd_fresh     (unused_copy_fresh),
      .wr_valid     (live10),
      .wr_ch        (ch_reg[10]),
      .wr_data      (track_wr_reg[TRACK_W-3-:SYMNUM_W]),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  always @(posedge clk) begin
    offset_reg <= symnum_reg[1] - uw_end_copy + {9'd0, uw_len[1]} - 16'd1;
    sq_i_reg   <= sym_i_reg[1] * sym_i_reg[1];
    sq_q_reg   <= sym_q_reg[1] * sym_q_reg[1];
  end

  always @(posedge clk) begin
    in_uw_reg <= (offset_reg < {9'd0, uw_len[2]});
    first_reg <= (offset_reg == 16'd0);
    quarter_reg   <= {1'b0, (offset_reg >= {11'd0, uw_len[2][6:2]})} +
                     {1'b0, (offset_reg >= {10'd0, uw_len[2][6:1]})} +
                     {1'b0, (offset_reg >= ({9'd0, uw_len[2]} - {11'd0, uw_len[2][6:2]}))};
    uw_neg_reg <= pattern_reg[2][offset_reg[5:0]];
    sym_power_reg <= {7'd0, sq_i_reg} + {7'd0, sq_q_reg};
  end

  // Accumulation window: history, quarter sums and power
  ipk_ctx_pipe #(
      .WIDTH (ACCUM_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_accum_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[2]),
      .rd_ch        (ch_reg[2]),
      .rd_data      (accum_rd_data),
      .rd_fresh     (unused_accum_fresh),
      .wr_valid     (valid_reg[4] && (epoch_reg[4] == epoch_vec[ch_reg[4][IDX_W-1:0]])),
      .wr_ch        (ch_reg[4]),
      .wr_data      (accum_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign hist_i_old = accum_rd_data[ACCUM_W-1-:UW_MAX];
  assign hist_q_old = accum_rd_data[ACCUM_W-1-UW_MAX-:UW_MAX];
  assign seen_old   = accum_rd_data[ACCUM_W-1-2*UW_MAX-:SEEN_W];
  assign power_old  = accum_rd_data[POWER_W-1:0];
  assign sym_i_ext  = {{(ACC_W - SYM_W) {sym_i_reg[3][SYM_W-1]}}, sym_i_reg[3]};
  assign sym_q_ext  = {{(ACC_W - SYM_W) {sym_q_reg[3][SYM_W-1]}}, sym_q_reg[3]};

  // Add u_i y_i to the quarter sum; a window start clears all sums
  always @(*) begin
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_old[stage] = first_reg ? {ACC_W{1'b0}} : accum_rd_data[POWER_W+(7-stage)*ACC_W+:ACC_W];
      acc_new[stage] = acc_old[stage];
    end
    power_new = first_reg ? {POWER_W{1'b0}} : power_old;
    if (in_uw_reg) begin
      acc_new[2*quarter_reg]   = acc_old[2*quarter_reg] + (uw_neg_reg ? -sym_i_ext : sym_i_ext);
      acc_new[2*quarter_reg+1] = acc_old[2*quarter_reg+1] + (uw_neg_reg ? -sym_q_ext : sym_q_ext);
      power_new                = power_new + sym_power_reg;
    end else begin
      power_new = power_old;
    end
  end

  always @(posedge clk) begin
    hist_i_reg <= {hist_i_old[UW_MAX-2:0], sym_i_reg[3][SYM_W-1]};
    hist_q_reg <= {hist_q_old[UW_MAX-2:0], sym_q_reg[3][SYM_W-1]};
    seen_reg   <= (seen_old == UW_MAX[SEEN_W-1:0]) ? seen_old : seen_old + 1'b1;
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_reg[stage] <= in_uw_reg ? acc_new[stage] : acc_old[stage];
    end
    power_reg <= power_new;
  end

  assign accum_wr_data = {
    hist_i_reg,
    hist_q_reg,
    seen_reg,
    acc_reg[0],
    acc_reg[1],
    acc_reg[2],
    acc_reg[3],
    acc_reg[4],
    acc_reg[5],
    acc_reg[6],
    acc_reg[7],
    power_reg
  };

  // Search the hard decisions and evaluate the soft correlation
  ipk_frame_sync_search u_search (
      .clk      (clk),
      .hist_i   (hist_i_reg),
      .hist_q   (hist_q_reg),
      .seen     (seen_reg),
      .pattern  (pattern_reg[4]),
      .uw_len   (uw_len[4]),
      .search_th(cfg_reg[4][CFG_STH+:8]),
      .hit      (hit)
  );

  ipk_frame_sync_eval u_eval (
      .clk         (clk),
      .p0_re       (acc_reg[0]),
      .p0_im       (acc_reg[1]),
      .p1_re       (acc_reg[2]),
      .p1_im       (acc_reg[3]),
      .p2_re       (acc_reg[4]),
      .p2_im       (acc_reg[5]),
      .p3_re       (acc_reg[6]),
      .p3_im       (acc_reg[7]),
      .power       (power_reg),
      .uw_len      (uw_len[4]),
      .verify_th   (cfg_reg[4][CFG_VTH+:8]),
      .mod         (cfg_reg[4][CFG_MOD+:2]),
      .found       (found),
      .verify_phase(verify_phase),
      .verify_freq (verify_freq),
      .lock_phase  (lock_phase),
      .lock_post   (lock_post),
      .slip        (slip),
      .amp         (amp),
      .noise       (noise)
  );

  always @(posedge clk) begin
    found_d9_reg <= found;
  end

  // State window
  ipk_ctx_pipe #(
      .WIDTH (TRACK_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_track_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[8]),
      .rd_ch        (ch_reg[8]),
      .rd_data      (track_rd_data),
      .rd_fresh     (unused_track_fresh),
      .wr_valid     (live10),
      .wr_ch        (ch_reg[10]),
      .wr_data      (track_wr_reg),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign state_old   = track_rd_data[TRACK_W-1-:2];
  assign uw_end_old  = track_rd_data[TRACK_W-3-:SYMNUM_W];
  assign miss_old    = track_rd_data[4:1];
  assign tracked_old = track_rd_data[0];
  assign miss_limit  = cfg_reg[9][CFG_MISS+:4];
  assign miss_inc    = miss_old + 4'd1;
  assign uw_end_now  = (symnum_reg[9] == uw_end_old);

  always @(*) begin
    state_new       = state_old;
    uw_end_new      = uw_end_old;
    miss_new        = miss_old;
    tracked_new     = tracked_old;
    ev_verify_found = 1'b0;
    ev_lock_found   = 1'b0;
    ev_lock_miss    = 1'b0;
    ev_loss         = 1'b0;
    ev_track        = 1'b0;
    ev_verify_miss  = 1'b0;
    ev_hit          = 1'b0;
    case (state_old)
      FS_VERIFY: begin
        if (uw_end_now) begin
          if (found_d9_reg) begin
            state_new       = FS_LOCK;
            uw_end_new      = uw_end_old + {3'd0, frame_len[9]};
            miss_new        = 4'd0;
            tracked_new     = 1'b0;
            ev_verify_found = 1'b1;
          end else begin
            state_new      = FS_SEARCH;
            ev_verify_miss = 1'b1;
          end
        end
      end
      FS_LOCK: begin
        if (uw_end_now) begin
          uw_end_new = uw_end_old + {3'd0, frame_len[9]};
          if (found_d9_reg) begin
            miss_new      = 4'd0;
            tracked_new   = 1'b1;
            ev_lock_found = 1'b1;
            ev_track      = !tracked_old;
          end else if ((miss_inc >= miss_limit) || (miss_inc == 4'd0)) begin
            state_new = FS_SEARCH;
            miss_new  = 4'd0;
            ev_loss   = 1'b1;
          end else begin
            miss_new     = miss_inc;
            ev_lock_miss = 1'b1;
          end
        end
      end
      default: begin
        if (hit) begin
          state_new  = FS_VERIFY;
          uw_end_new = symnum_reg[9] + {3'd0, frame_len[9]};
          ev_hit     = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    track_wr_reg                   <= {state_new, uw_end_new, miss_new, tracked_new};
    event_reg[10]                  <= {EV_W{1'b0}};
    event_reg[10][EV_TRACK]        <= ev_track;
    event_reg[10][EV_LOSS]         <= ev_loss;
    event_reg[10][EV_LOCK_MISS]    <= ev_lock_miss;
    event_reg[10][EV_LOCK_FOUND]   <= ev_lock_found;
    event_reg[10][EV_VERIFY_FOUND] <= ev_verify_found;
    event_reg[10][EV_VERIFY_MISS]  <= ev_verify_miss;
    event_reg[10][EV_HIT]          <= ev_hit;
    for (stage = 11; stage < DEPTH; stage = stage + 1) begin
      event_reg[stage] <= event_reg[stage-1];
    end
  end

  // Drop slots of an old epoch at each write stage
  assign live10 = valid_reg[10] && (epoch_reg[10] == epoch_vec[ch_reg[10][IDX_W-1:0]]);
  assign live15 = valid_reg[15] && (epoch_reg[15] == epoch_vec[ch_reg[15][IDX_W-1:0]]);
  assign live16 = post_valid_reg && (post_epoch_reg == epoch_vec[post_ch_reg[IDX_W-1:0]]);

  // Publish the state of every channel
  always @(posedge clk) begin
    if (!rst_n) begin
      state_vec_reg <= {2 * NUM_CH{1'b0}};
    end else begin
      for (ch_idx = 0; ch_idx < NUM_CH; ch_idx = ch_idx + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          state_vec_reg[2*ch_idx+:2] <= FS_SEARCH;
        end else if (live10 && (ch_reg[10][IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          state_vec_reg[2*ch_idx+:2] <= track_wr_reg[TRACK_W-1-:2];
        end
      end
    end
  end

  assign fs_state_vec = state_vec_reg;

  // Post phase steps, mode changes and timing gears for S = E + 24. A hit
  // posts hold for j + 24; the next mode post of the channel comes at the end
  // of VERIFY, a whole frame later, so the hold has taken effect by then.
  assign ev15 = event_reg[15];

  always @(posedge clk) begin
    if (!rst_n) begin
      cstep_valid    <= 1'b0;
      cmode_valid    <= 1'b0;
      tgear_valid    <= 1'b0;
      desc_wr_reg    <= 1'b0;
      amp_wr_reg     <= 1'b0;
      post_valid_reg <= 1'b0;
    end else begin
      cstep_valid <= live15 && (ev15[EV_VERIFY_FOUND] || (ev15[EV_LOCK_FOUND] && lock_post) ||
                                ev15[EV_LOSS]);
      cmode_valid <= live15 && (ev15[EV_VERIFY_FOUND] || ev15[EV_LOSS] || ev15[EV_TRACK] ||
                                ev15[EV_VERIFY_MISS] || ev15[EV_HIT]);
      tgear_valid <= live15 && (ev15[EV_LOSS] || ev15[EV_TRACK]);
      desc_wr_reg <= live15 && (ev15[EV_VERIFY_FOUND] || ev15[EV_LOCK_FOUND] ||
                                ev15[EV_LOCK_MISS] || ev15[EV_LOSS]);
      amp_wr_reg <= live15 && (ev15[EV_VERIFY_FOUND] || ev15[EV_LOCK_FOUND]);
      post_valid_reg <= valid_reg[15];
    end
  end

  assign step_rot_full = lock_phase + 16'd32;

  always @(posedge clk) begin
    post_ch_reg <= ch_reg[15];
    post_epoch_reg <= epoch_reg[15];
    cstep_ch <= ch_reg[15];
    cstep_symnum <= symnum_reg[15] + STEP_OFFSET;
    cstep_phase <= ev15[EV_VERIFY_FOUND] ? verify_phase : (ev15[EV_LOSS] ? 16'd0 : lock_phase);
    cstep_freq <= ev15[EV_VERIFY_FOUND] ? verify_freq : 24'd0;
    cstep_clear <= ev15[EV_LOSS];
    cmode_ch <= ch_reg[15];
    cmode_symnum <= symnum_reg[15] + STEP_OFFSET;
    if (ev15[EV_VERIFY_FOUND]) begin
      cmode_mode <= CMODE_PHASE_ACQ;
    end else if (ev15[EV_TRACK]) begin
      cmode_mode <= CMODE_PHASE_TRACK;
    end else if (ev15[EV_HIT]) begin
      cmode_mode <= CMODE_HOLD;
    end else begin
      cmode_mode <= CMODE_FREQ;
    end
    cmode_clear <= ev15[EV_LOSS];
    tgear_ch <= ch_reg[15];
    tgear_symnum <= symnum_reg[15] + STEP_OFFSET;
    tgear_acq <= ev15[EV_LOSS];
    desc_wr_data_reg <= {
      symnum_reg[15],
      ev15[EV_LOCK_FOUND] || ev15[EV_LOCK_MISS],
      ev15[EV_LOCK_FOUND] && slip,
      (ev15[EV_LOCK_FOUND] && lock_post) ? step_rot_full[15:6] : {ROT_W{1'b0}}
    };
    amp_wr_data_reg <= {amp, noise};
  end

  // Frame descriptor and estimates of the last unique word
  ipk_ctx_pipe #(
      .WIDTH (FRAME_DESC_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_desc_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[14]),
      .rd_ch        (ch_reg[14]),
      .rd_data      (desc_rd_data),
      .rd_fresh     (unused_desc_fresh),
      .wr_valid     (desc_wr_reg && live16),
      .wr_ch        (post_ch_reg),
      .wr_data      (desc_wr_data_reg),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  ipk_ctx_pipe #(
      .WIDTH (32),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_amp_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[14]),
      .rd_ch        (ch_reg[14]),
      .rd_data      (amp_rd_data),
      .rd_fresh     (unused_amp_fresh),
      .wr_valid     (amp_wr_reg && live16),
      .wr_ch        (post_ch_reg),
      .wr_data      (amp_wr_data_reg),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Release the payload that follows a unique word in LOCK
  assign desc_uw_end  = desc_rd_data[FRAME_DESC_W-1-:SYMNUM_W];
  assign desc_release = desc_rd_data[ROT_W+1];
  assign desc_slip    = desc_rd_data[ROT_W];
  assign desc_rot     = desc_rd_data[ROT_W-1:0];
  assign frame_offset = symnum_reg[15] - desc_uw_end;
  assign payload_len  = {3'd0, frame_len[15]} - {9'd0, uw_len[15]};
  assign payload      = desc_release && (frame_offset != 16'd0) && (frame_offset <= payload_len);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_fs_valid <= 1'b0;
    end else begin
      m_fs_valid <= live15 && payload;
    end
  end

  always @(posedge clk) begin
    m_fs_ch        <= ch_reg[15];
    m_fs_epoch     <= epoch_reg[15];
    m_fs_i         <= sym_i_reg[15];
    m_fs_q         <= sym_q_reg[15];
    m_fs_mod       <= cfg_reg[15][CFG_MOD+:2];
    m_fs_llr_shift <= cfg_reg[15][CFG_LLR+:2];
    m_fs_sof       <= (frame_offset == 16'd1);
    m_fs_slip      <= (frame_offset == 16'd1) && desc_slip;
    m_fs_rot       <= (frame_offset < {11'd0, STEP_MARGIN[4:0]}) ? desc_rot : {ROT_W{1'b0}};
    m_fs_amp       <= amp_rd_data[31:16];
    m_fs_noise     <= amp_rd_data[15:0];
  end

endmodule
