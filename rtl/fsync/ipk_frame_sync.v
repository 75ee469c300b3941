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
    input  wire                cfg_bank,
    input  wire                commit_valid,
    input  wire [         5:0] commit_ch,
    input  wire                restart_valid,
    input  wire [         5:0] restart_ch,
    input  wire                s_sy_valid,
    input  wire [         5:0] s_sy_ch,
    input  wire                s_sy_epoch,
    input  wire                s_sy_ontime,
    input  wire [        11:0] s_sy_i,
    input  wire [        11:0] s_sy_q,
    input  wire [        15:0] s_sy_symnum,
    input  wire                s_sy_acq,
    input  wire                s_sy_bank,
    input  wire                s_sy_apply,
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
    output reg                 apost_valid,
    output reg  [         5:0] apost_ch,
    output reg  [        15:0] apost_symnum,
    output reg                 apost_bank,
    output reg                 applied_valid,
    output reg  [         5:0] applied_ch,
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
    output reg  [         1:0] m_fs_llr_shift,
    output wire                event_valid,
    output wire [         5:0] event_ch,
    output wire                event_lock,
    output wire                event_loss,
    output wire                event_slip,
    output wire                event_miss,
    output wire                noise_valid,
    output wire [        15:0] noise_value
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
  localparam integer ACCUM_W = 2 * UW_MAX + SEEN_W + 8 * ACC_W + POWER_W + SYMNUM_W;
  localparam integer TRACK_W = 2 + SYMNUM_W + 4 + 1 + SYMNUM_W + 1;
  localparam integer FRAME_W_EXT = SYMNUM_W - FRAME_W;
  localparam integer NOTE_TAG_W = 2;
  localparam integer NOTE_W = SYMNUM_W + NOTE_TAG_W;
  localparam integer ROW_W = 1 + ROT_W + 16 + 16;
  localparam [SYMNUM_W-1:0] STEP_OFFSET = STEP_MARGIN[SYMNUM_W-1:0];

  // Side ring of the slot's symbol, number, channel and epoch
  localparam integer SIDE_DEPTH = 64;
  localparam integer SIDE_ADDR_W = 6;
  localparam integer SIDE_W = 2 * SYM_W + SYMNUM_W + CH_W + 1;
  localparam [SIDE_ADDR_W-1:0] SIDE_LAG = 6'd11;
  localparam [SIDE_ADDR_W-1:0] LATE_LAG = 6'd4;

  // Event vector fields
  localparam integer EV_TRACK = 0;
  localparam integer EV_LOSS = 1;
  localparam integer EV_LOCK_MISS = 2;
  localparam integer EV_LOCK_FOUND = 3;
  localparam integer EV_VERIFY_FOUND = 4;
  localparam integer EV_VERIFY_MISS = 5;
  localparam integer EV_HIT = 6;
  localparam integer EV_W = 7;

  // Configuration row fields
  localparam integer CFG_UW = 0;
  localparam integer CFG_FLEN = 64;
  localparam integer CFG_NLEN = 77;
  localparam integer CFG_MOD = 84;
  localparam integer CFG_LLR = 86;
  localparam integer CFG_MISS = 88;
  localparam integer CFG_STH = 92;
  localparam integer CFG_VTH = 100;
  localparam integer CFG_W = 108;

  // Fields carried from the configuration register to the state window
  localparam integer LATE_MOD = 0;
  localparam integer LATE_LLR = 2;
  localparam integer LATE_MISS = 4;
  localparam integer LATE_FLEN = 8;
  localparam integer LATE_NLEN = 21;
  localparam integer LATE_W = 28;
  localparam integer LATE_RING_W = SYMNUM_W + 1 + LATE_W;

  // Fields carried from the state window to the release stage
  localparam integer REL_MOD = 0;
  localparam integer REL_LLR = 2;
  localparam integer REL_PAYLOAD = 4;
  localparam integer REL_SOF = 5;
  localparam integer REL_ROT = 6;
  localparam integer REL_W = 7;

  integer stage;
  integer ch_idx;

  // Held commits: a notice from the control unit waits for the next on-time
  // symbol, which decides the apply point. A channel is armed when its apply
  // point follows an expected unique word end.
  localparam [SYMNUM_W-1:0] APPLY_GAP = APPLY_MARGIN[SYMNUM_W-1:0];
  localparam [SYMNUM_W-1:0] APPLY_NEAR = APPLY_MARGIN[SYMNUM_W-1:0] + MF_DELAY[SYMNUM_W-1:0];
  localparam [SYMNUM_W-1:0] APPLY_NEXT = MF_DELAY[SYMNUM_W-1:0] + 16'd1;
  reg         [     NUM_CH-1:0] notice_reg;
  reg         [     NUM_CH-1:0] armed_reg;
  wire                          take0;
  reg                           take_reg           [       1:9];
  reg                           apply_reg          [       1:9];
  reg                           bank_reg           [       1:9];
  wire        [   SYMNUM_W-1:0] apply_gap;
  wire                          apply_far;
  reg         [   SYMNUM_W-1:0] apply_target;
  wire                          applied_now;

  // Slot pipeline, index k holds the slot in cycle k after the port. Each
  // field is kept only as far as its last use: the symbol to cycle 3, the
  // number to cycle 4, the epoch to cycle 10 and the channel to cycle 14. The
  // late ring returns the number in cycle 9 and the side ring returns the
  // symbol, number, channel and epoch in cycle 15.
  reg                           valid_reg          [ 1:DEPTH-1];
  reg         [       CH_W-1:0] ch_reg             [ 1:DEPTH-2];
  reg                           epoch_reg          [      1:10];
  reg         [   SYMNUM_W-1:0] symnum_reg         [       1:4];
  wire        [   SYMNUM_W-1:0] symnum9;
  reg                           acq_reg            [       1:4];
  wire                          acq9;
  reg signed  [      SYM_W-1:0] sym_i_reg          [       1:3];
  reg signed  [      SYM_W-1:0] sym_q_reg          [       1:3];
  reg         [SIDE_ADDR_W-1:0] side_wr_addr_reg;
  wire        [SIDE_ADDR_W-1:0] side_rd_addr;
  wire        [     SIDE_W-1:0] side_wr_data;
  wire        [     SIDE_W-1:0] side_rd_data;
  wire        [       CH_W-1:0] ch15;
  wire                          epoch15;
  wire        [   SYMNUM_W-1:0] symnum15;
  wire signed [      SYM_W-1:0] sym_i15;
  wire signed [      SYM_W-1:0] sym_q15;

  // Configuration row and its carried fields
  reg                           cfg_wr_valid;
  reg         [      CFG_W-1:0] cfg_wr_mask;
  reg         [      CFG_W-1:0] cfg_wr_data;
  wire        [      CFG_W-1:0] cfg_now;
  reg         [     LATE_W-1:0] late4_reg;
  reg         [            7:0] verify_th4_reg;
  wire        [LATE_RING_W-1:0] late_wr_data;
  wire        [LATE_RING_W-1:0] late_rd_data;
  wire        [     LATE_W-1:0] late9;
  reg         [      REL_W-1:0] rel_reg            [10:DEPTH-1];
  wire                          unused_cfg_bits;
  wire        [     UW_MAX-1:0] pattern3;
  wire        [            6:0] uw_len3;
  wire        [    FRAME_W-1:0] frame_len3;
  wire        [            6:0] uw_len9;
  wire        [    FRAME_W-1:0] frame_len9;

  // Accumulation window
  reg         [           22:0] sq_i_reg;
  reg         [           22:0] sq_q_reg;
  reg         [    POWER_W-1:0] sym_power_reg;
  wire        [   SYMNUM_W-1:0] offset;
  wire                          in_uw;
  wire                          first;
  wire        [            1:0] quarter;
  wire                          uw_neg;
  wire        [    ACCUM_W-1:0] accum_rd_data;
  wire                          unused_accum_fresh;
  wire                          accum_live;
  // The oldest history bit and the rounded-off phase bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [     UW_MAX-1:0] hist_i_old;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [     UW_MAX-1:0] hist_q_old;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [     SEEN_W-1:0] seen_old;
  wire        [    POWER_W-1:0] power_old;
  wire        [   SYMNUM_W-1:0] win_end_old;
  reg signed  [      ACC_W-1:0] acc_old            [       0:7];
  reg signed  [      ACC_W-1:0] acc_new            [       0:7];
  reg         [    POWER_W-1:0] power_new;
  reg signed  [      ACC_W-1:0] acc_reg            [       0:7];
  reg         [    POWER_W-1:0] power_reg;
  reg         [     UW_MAX-1:0] hist_i_new;
  reg         [     UW_MAX-1:0] hist_q_new;
  reg         [     SEEN_W-1:0] seen_new;
  reg signed  [      ACC_W-1:0] acc_kept           [       0:7];
  reg         [   SYMNUM_W-1:0] win_end_new;
  wire                          accum_live3;
  reg                           note_take_reg;
  wire signed [      ACC_W-1:0] sym_i_ext;
  wire signed [      ACC_W-1:0] sym_q_ext;
  wire        [    ACCUM_W-1:0] accum_wr_data;

  // Hit notes from the state window
  wire                          note_post;
  wire        [     NOTE_W-1:0] note_post_data;
  wire                          note_full;
  wire        [     NOTE_W-1:0] note_look;
  wire        [   SYMNUM_W-1:0] note_end;
  wire        [ NOTE_TAG_W-1:0] note_tag;
  wire                          note_take;

  // Search and evaluation
  wire                          hit8;
  reg                           hit_reg;
  wire                          found;
  reg                           found_d9_reg;
  wire signed [           15:0] verify_phase;
  wire signed [           23:0] verify_freq;
  wire signed [           15:0] lock_phase;
  wire                          lock_post;
  wire                          slip;
  wire        [           15:0] amp;
  wire        [           15:0] noise;
  reg                           locked5_reg;

  // State window
  wire        [    TRACK_W-1:0] track_rd_data;
  wire                          unused_track_fresh;
  wire        [            1:0] state_old;
  wire        [   SYMNUM_W-1:0] uw_end_old;
  wire        [            3:0] miss_old;
  wire                          tracked_old;
  wire        [   SYMNUM_W-1:0] desc_end_old;
  wire                          release_old;
  wire        [            3:0] miss_limit;
  wire        [            3:0] miss_inc;
  wire                          uw_end_now;
  reg         [            1:0] state_new;
  reg         [   SYMNUM_W-1:0] uw_end_new;
  reg         [            3:0] miss_new;
  reg                           tracked_new;
  reg                           ev_verify_found;
  reg                           ev_lock_found;
  reg                           ev_lock_miss;
  reg                           ev_loss;
  reg                           ev_track;
  reg                           ev_verify_miss;
  reg                           ev_hit;
  wire                          desc_update;
  wire        [   SYMNUM_W-1:0] frame_offset;
  wire        [   SYMNUM_W-1:0] payload_len;
  wire                          payload;
  wire        [    TRACK_W-1:0] track_wr_data;
  reg         [            1:0] state10_reg;
  reg         [       EV_W-1:0] event_reg          [10:DEPTH-1];
  wire        [       EV_W-1:0] ev15;
  reg         [   2*NUM_CH-1:0] state_vec_reg;
  wire                          live9;
  wire                          live10;
  wire                          live15;

  // Posts and estimates of the last unique word
  wire                          row_wr_valid;
  wire        [      ROW_W-1:0] row_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [           15:0] step_rot_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [      ROW_W-1:0] row_rd_data;
  wire                          unused_row_fresh;
  wire                          row_slip;
  wire        [      ROT_W-1:0] row_rot;
  wire        [           15:0] row_amp;
  wire        [           15:0] row_noise;
  wire                          amp_update;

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

  // Take a waiting notice with the first on-time symbol of the current epoch
  assign take0 = s_sy_valid && s_sy_ontime && notice_reg[s_sy_ch[IDX_W-1:0]] &&
      (s_sy_epoch == epoch_vec[s_sy_ch[IDX_W-1:0]]);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= 9; stage = stage + 1) begin
        take_reg[stage]  <= 1'b0;
        apply_reg[stage] <= 1'b0;
      end
    end else begin
      take_reg[1]  <= take0;
      apply_reg[1] <= s_sy_valid && s_sy_ontime && s_sy_apply;
      for (stage = 2; stage <= 9; stage = stage + 1) begin
        take_reg[stage]  <= take_reg[stage-1];
        apply_reg[stage] <= apply_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    bank_reg[1] <= s_sy_bank;
    for (stage = 2; stage <= 9; stage = stage + 1) begin
      bank_reg[stage] <= bank_reg[stage-1];
    end
    ch_reg[1]     <= s_sy_ch;
    epoch_reg[1]  <= s_sy_epoch;
    symnum_reg[1] <= s_sy_symnum;
    acq_reg[1]    <= s_sy_acq;
    sym_i_reg[1]  <= s_sy_i;
    sym_q_reg[1]  <= s_sy_q;
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      sym_i_reg[stage] <= sym_i_reg[stage-1];
      sym_q_reg[stage] <= sym_q_reg[stage-1];
    end
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      symnum_reg[stage] <= symnum_reg[stage-1];
      acq_reg[stage]    <= acq_reg[stage-1];
    end
    for (stage = 2; stage <= 10; stage = stage + 1) begin
      epoch_reg[stage] <= epoch_reg[stage-1];
    end
    for (stage = 2; stage < DEPTH - 1; stage = stage + 1) begin
      ch_reg[stage] <= ch_reg[stage-1];
    end
  end

  // Write the cycle-3 slot into the side ring and read it back 11 cycles
  // later. Both ports run in every cycle, so the read address never meets the
  // write address and the data equals a 12-stage delay.
  always @(posedge clk) begin
    if (!rst_n) begin
      side_wr_addr_reg <= {SIDE_ADDR_W{1'b0}};
    end else begin
      side_wr_addr_reg <= side_wr_addr_reg + 1'b1;
    end
  end

  assign side_rd_addr = side_wr_addr_reg - SIDE_LAG;
  assign side_wr_data = {epoch_reg[3], ch_reg[3], symnum_reg[3], sym_q_reg[3], sym_i_reg[3]};

  ipk_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (SIDE_DEPTH),
      .ADDR_W(SIDE_ADDR_W)
  ) u_side (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(side_rd_addr),
      .rd_data(side_rd_data),
      .wr_en  (1'b1),
      .wr_addr(side_wr_addr_reg),
      .wr_mask({SIDE_W{1'b1}}),
      .wr_data(side_wr_data)
  );

  assign {epoch15, ch15, symnum15, sym_q15, sym_i15} = side_rd_data;

  // Write MODE, FRAME, UW0, UW1 and THRESH into one row per channel
  always @(*) begin
    cfg_wr_valid = cfg_valid;
    cfg_wr_mask  = {CFG_W{1'b0}};
    cfg_wr_data  = {CFG_W{1'b0}};
    case (cfg_word)
      CFGW_MODE: begin
        cfg_wr_mask[CFG_MOD+:2]  = 2'b11;
        cfg_wr_mask[CFG_LLR+:2]  = 2'b11;
        cfg_wr_mask[CFG_MISS+:4] = 4'hF;
        cfg_wr_data[CFG_MOD+:2]  = cfg_data[1:0];
        cfg_wr_data[CFG_LLR+:2]  = cfg_data[9:8];
        cfg_wr_data[CFG_MISS+:4] = cfg_data[15:12];
      end
      CFGW_FRAME: begin
        cfg_wr_mask[CFG_FLEN+:FRAME_W] = {FRAME_W{1'b1}};
        cfg_wr_mask[CFG_NLEN+:7]       = 7'h7F;
        cfg_wr_data[CFG_FLEN+:FRAME_W] = cfg_data[FRAME_W-1:0];
        cfg_wr_data[CFG_NLEN+:7]       = cfg_data[22:16];
      end
      CFGW_UW0: begin
        cfg_wr_mask[CFG_UW+:32] = 32'hFFFF_FFFF;
        cfg_wr_data[CFG_UW+:32] = cfg_data;
      end
      CFGW_UW1: begin
        cfg_wr_mask[CFG_UW+32+:32] = 32'hFFFF_FFFF;
        cfg_wr_data[CFG_UW+32+:32] = cfg_data;
      end
      CFGW_THRESH: begin
        cfg_wr_mask[CFG_STH+:8] = 8'hFF;
        cfg_wr_mask[CFG_VTH+:8] = 8'hFF;
        cfg_wr_data[CFG_STH+:8] = cfg_data[7:0];
        cfg_wr_data[CFG_VTH+:8] = cfg_data[15:8];
      end
      default: begin
        cfg_wr_valid = 1'b0;
      end
    endcase
  end

  // Read the row with the accumulation context, so it arrives in cycle 3
  ipk_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (2 * NUM_CH),
      .ADDR_W(IDX_W + 1)
  ) u_cfg_row (
      .clk    (clk),
      .rd_en  (valid_reg[2]),
      .rd_addr({bank_reg[2], ch_reg[2][IDX_W-1:0]}),
      .rd_data(cfg_now),
      .wr_en  (cfg_wr_valid),
      .wr_addr({cfg_bank, cfg_ch[IDX_W-1:0]}),
      .wr_mask(cfg_wr_mask),
      .wr_data(cfg_wr_data)
  );

  assign unused_cfg_bits = &{1'b0, cfg_data[31:23], cfg_data[15:13], cfg_data[11:10], cfg_data[7:2]};
  assign pattern3 = cfg_now[CFG_UW+:UW_MAX];
  assign uw_len3 = cfg_now[CFG_NLEN+:7];
  assign frame_len3 = cfg_now[CFG_FLEN+:FRAME_W];

  // Keep the fields that the evaluation and the state window use
  always @(posedge clk) begin
    late4_reg <= {
      cfg_now[CFG_NLEN+:7],
      cfg_now[CFG_FLEN+:FRAME_W],
      cfg_now[CFG_MISS+:4],
      cfg_now[CFG_LLR+:2],
      cfg_now[CFG_MOD+:2]
    };
    verify_th4_reg <= cfg_now[CFG_VTH+:8];
  end

  // Carry the number, the acquired mark and the fields that the state window
  // uses from cycle 4 to cycle 9 in the late ring, which runs like the side ring
  assign late_wr_data = {symnum_reg[4], acq_reg[4], late4_reg};

  ipk_ram_1r1w #(
      .WIDTH (LATE_RING_W),
      .DEPTH (SIDE_DEPTH),
      .ADDR_W(SIDE_ADDR_W)
  ) u_late (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(side_wr_addr_reg - LATE_LAG),
      .rd_data(late_rd_data),
      .wr_en  (1'b1),
      .wr_addr(side_wr_addr_reg),
      .wr_mask({LATE_RING_W{1'b1}}),
      .wr_data(late_wr_data)
  );

  assign {symnum9, acq9, late9} = late_rd_data;
  assign uw_len9 = late9[LATE_NLEN+:7];
  assign frame_len9 = late9[LATE_FLEN+:FRAME_W];

  // Square the symbol ahead of the accumulation window
  always @(posedge clk) begin
    sq_i_reg      <= sym_i_reg[1] * sym_i_reg[1];
    sq_q_reg      <= sym_q_reg[1] * sym_q_reg[1];
    sym_power_reg <= {7'd0, sq_i_reg} + {7'd0, sq_q_reg};
  end

  // Accumulation window: history, quarter sums, power and unique word end
  ipk_ctx_pipe #(
      .WIDTH  (ACCUM_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_accum_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[2]),
      .rd_ch        (ch_reg[2]),
      .rd_data      (accum_rd_data),
      .rd_fresh     (unused_accum_fresh),
      .wr_valid     (accum_live3),
      .wr_ch        (ch_reg[3]),
      .wr_data      (accum_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign accum_live3 = valid_reg[3] && (epoch_reg[3] == epoch_vec[ch_reg[3][IDX_W-1:0]]);
  assign accum_live = valid_reg[4] && (epoch_reg[4] == epoch_vec[ch_reg[4][IDX_W-1:0]]);
  assign hist_i_old = accum_rd_data[ACCUM_W-1-:UW_MAX];
  assign hist_q_old = accum_rd_data[ACCUM_W-1-UW_MAX-:UW_MAX];
  assign seen_old = accum_rd_data[ACCUM_W-1-2*UW_MAX-:SEEN_W];
  assign power_old = accum_rd_data[SYMNUM_W+:POWER_W];
  assign win_end_old = accum_rd_data[SYMNUM_W-1:0];
  assign sym_i_ext = {{(ACC_W - SYM_W) {sym_i_reg[3][SYM_W-1]}}, sym_i_reg[3]};
  assign sym_q_ext = {{(ACC_W - SYM_W) {sym_q_reg[3][SYM_W-1]}}, sym_q_reg[3]};

  // Locate the symbol in the expected unique word window
  assign offset = symnum_reg[3] - win_end_old + {9'd0, uw_len3} - 16'd1;
  assign in_uw = (offset < {9'd0, uw_len3});
  assign first = (offset == 16'd0);
  assign quarter = {1'b0, (offset >= {11'd0, uw_len3[6:2]})} +
                   {1'b0, (offset >= {10'd0, uw_len3[6:1]})} +
                   {1'b0, (offset >= ({9'd0, uw_len3} - {11'd0, uw_len3[6:2]}))};
  assign uw_neg = pattern3[offset[5:0]];

  // Add u_i y_i to the quarter sum; a window start clears all sums
  always @(*) begin
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_old[stage] = first ? {ACC_W{1'b0}} :
          accum_rd_data[SYMNUM_W+POWER_W+(7-stage)*ACC_W+:ACC_W];
      acc_new[stage] = acc_old[stage];
    end
    power_new = first ? {POWER_W{1'b0}} : power_old;
    if (in_uw) begin
      acc_new[2*quarter]   = acc_old[2*quarter] + (uw_neg ? -sym_i_ext : sym_i_ext);
      acc_new[2*quarter+1] = acc_old[2*quarter+1] + (uw_neg ? -sym_q_ext : sym_q_ext);
      power_new            = power_new + sym_power_reg;
    end else begin
      power_new = power_old;
    end
  end

  // Keep a copy of the unique word end for the window. It advances by itself
  // at each end, as the state window's does in VERIFY and LOCK, and a search
  // hit sets it from a note. The note is taken on the fourth symbol after the
  // hit, the first one sure to see it, so no result depends on slot spacing.
  // The note carries the end that the state window set at the hit, because a
  // held commit can switch FRAME_LEN between the hit and the taking symbol.
  assign {note_end, note_tag} = note_look;
  assign note_take = note_full && (symnum_reg[3][NOTE_TAG_W-1:0] == note_tag);

  // Form the next window state, write it back in this cycle and keep it for
  // the search and the evaluation
  always @(*) begin
    hist_i_new = {hist_i_old[UW_MAX-2:0], sym_i_reg[3][SYM_W-1]};
    hist_q_new = {hist_q_old[UW_MAX-2:0], sym_q_reg[3][SYM_W-1]};
    seen_new   = (seen_old == UW_MAX[SEEN_W-1:0]) ? seen_old : seen_old + 1'b1;
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_kept[stage] = in_uw ? acc_new[stage] : acc_old[stage];
    end
    if (note_take) begin
      win_end_new = note_end;
    end else if (apply_reg[3] && armed_reg[ch_reg[3][IDX_W-1:0]]) begin
      win_end_new = symnum_reg[3] - 16'd1 + {{FRAME_W_EXT{1'b0}}, frame_len3};
    end else if (symnum_reg[3] == win_end_old) begin
      win_end_new = win_end_old + {{FRAME_W_EXT{1'b0}}, frame_len3};
    end else begin
      win_end_new = win_end_old;
    end
  end

  assign accum_wr_data = {
    hist_i_new,
    hist_q_new,
    seen_new,
    acc_kept[0],
    acc_kept[1],
    acc_kept[2],
    acc_kept[3],
    acc_kept[4],
    acc_kept[5],
    acc_kept[6],
    acc_kept[7],
    power_new,
    win_end_new
  };

  always @(posedge clk) begin
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_reg[stage] <= acc_kept[stage];
    end
    power_reg     <= power_new;
    note_take_reg <= note_take;
  end

  // Pass each search hit back to the accumulation window
  ipk_mailbox #(
      .WIDTH (NOTE_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_hit_note (
      .clk          (clk),
      .rst_n        (rst_n),
      .post_valid   (note_post),
      .post_ch      (ch_reg[9]),
      .post_data    (note_post_data),
      .look_valid   (valid_reg[2]),
      .look_ch      (ch_reg[2]),
      .look_full    (note_full),
      .look_data    (note_look),
      .take_valid   (accum_live && note_take_reg),
      .take_ch      (ch_reg[4]),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign note_post = live9 && ev_hit;
  assign note_post_data = {uw_end_new, symnum9[NOTE_TAG_W-1:0]};

  // Search the hard decisions and evaluate the soft correlation. The search
  // starts from the window's next state in cycle 3, one cycle ahead of the
  // evaluation, so its hit is delayed by one cycle.
  ipk_frame_sync_search u_search (
      .clk      (clk),
      .hist_i   (hist_i_new),
      .hist_q   (hist_q_new),
      .seen     (seen_new),
      .pattern  (pattern3),
      .uw_len   (uw_len3),
      .search_th(cfg_now[CFG_STH+:8]),
      .hit      (hit8)
  );

  ipk_frame_sync_eval u_eval (
      .clk             (clk),
      .p0_re           (acc_reg[0]),
      .p0_im           (acc_reg[1]),
      .p1_re           (acc_reg[2]),
      .p1_im           (acc_reg[3]),
      .p2_re           (acc_reg[4]),
      .p2_im           (acc_reg[5]),
      .p3_re           (acc_reg[6]),
      .p3_im           (acc_reg[7]),
      .power           (power_reg),
      .uw_len          (late4_reg[LATE_NLEN+:7]),
      .verify_th       (verify_th4_reg),
      .mod             (late4_reg[LATE_MOD+:2]),
      .locked          (locked5_reg),
      .late_quarter_len(uw_len9[6:2]),
      .late_mod        (late9[LATE_MOD+:2]),
      .found           (found),
      .verify_phase    (verify_phase),
      .verify_freq     (verify_freq),
      .lock_phase      (lock_phase),
      .lock_post       (lock_post),
      .slip            (slip),
      .amp             (amp),
      .noise           (noise)
  );

  always @(posedge clk) begin
    hit_reg      <= hit8;
    found_d9_reg <= found;
  end

  // Read the lock state for the quarter selection ahead of the state window.
  // At a unique word end it equals the state window's, because the state last
  // changed a whole frame earlier and a restart makes the slot stale.
  always @(posedge clk) begin
    locked5_reg <= (state_vec_reg[2*ch_reg[4][IDX_W-1:0]+:2] == FS_LOCK);
  end

  // State window: lock state, next unique word end and the released frame
  ipk_ctx_pipe #(
      .WIDTH  (TRACK_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_track_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[8]),
      .rd_ch        (ch_reg[8]),
      .rd_data      (track_rd_data),
      .rd_fresh     (unused_track_fresh),
      .wr_valid     (live9),
      .wr_ch        (ch_reg[9]),
      .wr_data      (track_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign state_old    = track_rd_data[TRACK_W-1-:2];
  assign uw_end_old   = track_rd_data[TRACK_W-3-:SYMNUM_W];
  assign miss_old     = track_rd_data[SYMNUM_W+5-:4];
  assign tracked_old  = track_rd_data[SYMNUM_W+1];
  assign desc_end_old = track_rd_data[SYMNUM_W:1];
  assign release_old  = track_rd_data[0];
  assign miss_limit   = late9[LATE_MISS+:4];
  assign miss_inc     = miss_old + 4'd1;
  assign uw_end_now   = (symnum9 == uw_end_old);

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
            uw_end_new      = uw_end_old + {3'd0, frame_len9};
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
          uw_end_new = uw_end_old + {3'd0, frame_len9};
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
        if (hit_reg && acq9) begin
          state_new  = FS_VERIFY;
          uw_end_new = symnum9 + {3'd0, frame_len9};
          ev_hit     = 1'b1;
        end
      end
    endcase

    // The frame after an apply point has the new length
    if (apply_reg[9] && armed_reg[ch_reg[9][IDX_W-1:0]] && (state_old == FS_LOCK)) begin
      uw_end_new = symnum9 - 16'd1 + {3'd0, frame_len9};
    end
  end

  // Choose the apply point of a held commit and post its on-time output to the
  // timing front, which is MF_DELAY symbols ahead of the matched filter output
  assign apply_gap = uw_end_old - symnum9;
  assign apply_far = !apply_gap[SYMNUM_W-1] && (apply_gap >= APPLY_GAP);

  always @(*) begin
    if (state_old == FS_SEARCH) begin
      apply_target = symnum9 + APPLY_NEAR;
    end else if (apply_far) begin
      apply_target = uw_end_old + APPLY_NEXT;
    end else begin
      apply_target = uw_end_old + {3'd0, frame_len9} + APPLY_NEXT;
    end
  end

  // Report the apply symbol of the current epoch to the control unit
  assign applied_now = s_sy_valid && s_sy_ontime && s_sy_apply &&
      (s_sy_epoch == epoch_vec[s_sy_ch[IDX_W-1:0]]);

  always @(posedge clk) begin
    if (!rst_n) begin
      apost_valid   <= 1'b0;
      apost_ch      <= {CH_W{1'b0}};
      apost_symnum  <= {SYMNUM_W{1'b0}};
      apost_bank    <= 1'b0;
      applied_valid <= 1'b0;
      applied_ch    <= {CH_W{1'b0}};
    end else begin
      apost_valid   <= live9 && take_reg[9];
      apost_ch      <= ch_reg[9];
      apost_symnum  <= apply_target;
      apost_bank    <= !bank_reg[9];
      applied_valid <= applied_now;
      applied_ch    <= s_sy_ch;
    end
  end

  // Track notices and armed channels; a restart cancels both
  always @(posedge clk) begin
    if (!rst_n) begin
      notice_reg <= {NUM_CH{1'b0}};
      armed_reg  <= {NUM_CH{1'b0}};
    end else begin
      if (take0) begin
        notice_reg[s_sy_ch[IDX_W-1:0]] <= 1'b0;
      end
      if (commit_valid) begin
        notice_reg[commit_ch[IDX_W-1:0]] <= 1'b1;
      end
      if (live9 && apply_reg[9]) begin
        armed_reg[ch_reg[9][IDX_W-1:0]] <= 1'b0;
      end
      if (live9 && take_reg[9] && (state_old != FS_SEARCH)) begin
        armed_reg[ch_reg[9][IDX_W-1:0]] <= 1'b1;
      end

      // Disarm on a fall to SEARCH
      // A later hit sets both windows' ends, so the apply must then move neither. This clear
      // wins over an arm by a decision taken at the same unique word end.
      if (live9 && (ev_verify_miss || ev_loss)) begin
        armed_reg[ch_reg[9][IDX_W-1:0]] <= 1'b0;
      end
      if (restart_valid) begin
        notice_reg[restart_ch[IDX_W-1:0]] <= 1'b0;
        armed_reg[restart_ch[IDX_W-1:0]]  <= 1'b0;
      end
    end
  end

  // Release the payload that follows a unique word in LOCK
  assign desc_update = ev_verify_found || ev_lock_found || ev_lock_miss || ev_loss;
  assign frame_offset = symnum9 - desc_end_old;
  assign payload_len = {3'd0, frame_len9} - {9'd0, uw_len9};
  assign payload = release_old && (frame_offset != 16'd0) && (frame_offset <= payload_len);

  assign track_wr_data = {
    state_new,
    uw_end_new,
    miss_new,
    tracked_new,
    desc_update ? symnum9 : desc_end_old,
    desc_update ? (ev_lock_found || ev_lock_miss) : release_old
  };

  always @(posedge clk) begin
    state10_reg <= state_new;
    event_reg[10] <= {EV_W{1'b0}};
    event_reg[10][EV_TRACK] <= ev_track;
    event_reg[10][EV_LOSS] <= ev_loss;
    event_reg[10][EV_LOCK_MISS] <= ev_lock_miss;
    event_reg[10][EV_LOCK_FOUND] <= ev_lock_found;
    event_reg[10][EV_VERIFY_FOUND] <= ev_verify_found;
    event_reg[10][EV_VERIFY_MISS] <= ev_verify_miss;
    event_reg[10][EV_HIT] <= ev_hit;
    rel_reg[10] <= {
      frame_offset < {11'd0, STEP_MARGIN[4:0]},
      frame_offset == 16'd1,
      payload,
      late9[LATE_LLR+:2],
      late9[LATE_MOD+:2]
    };
    for (stage = 11; stage < DEPTH; stage = stage + 1) begin
      event_reg[stage] <= event_reg[stage-1];
      rel_reg[stage]   <= rel_reg[stage-1];
    end
  end

  // Drop slots of an old epoch at each write stage
  assign live9  = valid_reg[9] && (epoch_reg[9] == epoch_vec[ch_reg[9][IDX_W-1:0]]);
  assign live10 = valid_reg[10] && (epoch_reg[10] == epoch_vec[ch_reg[10][IDX_W-1:0]]);
  assign live15 = valid_reg[15] && (epoch15 == epoch_vec[ch15[IDX_W-1:0]]);

  // Publish the state of every channel
  always @(posedge clk) begin
    if (!rst_n) begin
      state_vec_reg <= {2 * NUM_CH{1'b0}};
    end else begin
      for (ch_idx = 0; ch_idx < NUM_CH; ch_idx = ch_idx + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          state_vec_reg[2*ch_idx+:2] <= FS_SEARCH;
        end else if (live10 && (ch_reg[10][IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          state_vec_reg[2*ch_idx+:2] <= state10_reg;
        end
      end
    end
  end

  assign fs_state_vec = state_vec_reg;

  // Post phase steps, mode changes and timing gears for S = E + 24. A hit
  // posts hold for j + 24; the next mode post of the channel comes at the end
  // of VERIFY, a whole frame later, so the hold has taken effect by then.
  assign ev15 = event_reg[15];
  assign amp_update = ev15[EV_VERIFY_FOUND] || ev15[EV_LOCK_FOUND];

  always @(posedge clk) begin
    if (!rst_n) begin
      cstep_valid <= 1'b0;
      cmode_valid <= 1'b0;
      tgear_valid <= 1'b0;
    end else begin
      cstep_valid <= live15 && (ev15[EV_VERIFY_FOUND] || (ev15[EV_LOCK_FOUND] && lock_post) ||
                                ev15[EV_LOSS]);
      cmode_valid <= live15 && (ev15[EV_VERIFY_FOUND] || ev15[EV_LOSS] || ev15[EV_TRACK] ||
                                ev15[EV_VERIFY_MISS] || ev15[EV_HIT]);
      tgear_valid <= live15 && (ev15[EV_LOSS] || ev15[EV_TRACK]);
    end
  end

  assign step_rot_full = lock_phase + 16'd32;

  always @(posedge clk) begin
    cstep_ch <= ch15;
    cstep_symnum <= symnum15 + STEP_OFFSET;
    cstep_phase <= ev15[EV_VERIFY_FOUND] ? verify_phase : (ev15[EV_LOSS] ? 16'd0 : lock_phase);
    cstep_freq <= ev15[EV_VERIFY_FOUND] ? verify_freq : 24'd0;
    cstep_clear <= ev15[EV_LOSS];
    cmode_ch <= ch15;
    cmode_symnum <= symnum15 + STEP_OFFSET;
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
    tgear_ch <= ch15;
    tgear_symnum <= symnum15 + STEP_OFFSET;
    tgear_acq <= ev15[EV_LOSS];
  end

  // Write the estimates back in the release cycle
  assign row_wr_valid = live15 && (ev15[EV_VERIFY_FOUND] || ev15[EV_LOCK_FOUND] ||
                                   ev15[EV_LOCK_MISS] || ev15[EV_LOSS]);
  assign row_wr_data = {
    ev15[EV_LOCK_FOUND] && slip,
    (ev15[EV_LOCK_FOUND] && lock_post) ? step_rot_full[15:6] : {ROT_W{1'b0}},
    amp_update ? amp : row_amp,
    amp_update ? noise : row_noise
  };

  // Report unique-word events and the new noise estimate for the registers
  assign event_valid = row_wr_valid;
  assign event_ch = ch15;
  assign event_lock = ev15[EV_VERIFY_FOUND];
  assign event_loss = ev15[EV_LOSS];
  assign event_slip = ev15[EV_LOCK_FOUND] && slip;
  assign event_miss = ev15[EV_LOCK_MISS] || ev15[EV_LOSS];
  assign noise_valid = amp_update;
  assign noise_value = noise;

  // Rotation, slip flag and estimates of the last unique word
  ipk_ctx_pipe #(
      .WIDTH  (ROW_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_est_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (valid_reg[14]),
      .rd_ch        (ch_reg[14]),
      .rd_data      (row_rd_data),
      .rd_fresh     (unused_row_fresh),
      .wr_valid     (row_wr_valid),
      .wr_ch        (ch15),
      .wr_data      (row_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign row_slip  = row_rd_data[ROW_W-1];
  assign row_rot   = row_rd_data[ROW_W-2-:ROT_W];
  assign row_amp   = row_rd_data[31:16];
  assign row_noise = row_rd_data[15:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_fs_valid <= 1'b0;
    end else begin
      m_fs_valid <= live15 && rel_reg[15][REL_PAYLOAD];
    end
  end

  always @(posedge clk) begin
    m_fs_ch        <= ch15;
    m_fs_epoch     <= epoch15;
    m_fs_i         <= sym_i15;
    m_fs_q         <= sym_q15;
    m_fs_mod       <= rel_reg[15][REL_MOD+:2];
    m_fs_llr_shift <= rel_reg[15][REL_LLR+:2];
    m_fs_sof       <= rel_reg[15][REL_SOF];
    m_fs_slip      <= rel_reg[15][REL_SOF] && row_slip;
    m_fs_rot       <= rel_reg[15][REL_ROT] ? row_rot : {ROT_W{1'b0}};
    m_fs_amp       <= row_amp;
    m_fs_noise     <= row_noise;
  end

endmodule
