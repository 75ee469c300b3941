// Frame sync slot pipeline, search, state and release

module ipk_frame_sync_core #(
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
    input  wire                s_sy_hold,
    input  wire                s_sy_bank,
    input  wire                s_sy_apply,
    output wire                cstep_valid,
    output wire [         5:0] cstep_ch,
    output wire [        15:0] cstep_symnum,
    output wire [        15:0] cstep_phase,
    output wire [        23:0] cstep_freq,
    output wire                cstep_clear,
    output wire                cmode_valid,
    output wire [         5:0] cmode_ch,
    output wire [        15:0] cmode_symnum,
    output wire [         1:0] cmode_mode,
    output wire                cmode_clear,
    output wire                tgear_valid,
    output wire [         5:0] tgear_ch,
    output wire [        15:0] tgear_symnum,
    output wire                tgear_acq,
    output wire [2*NUM_CH-1:0] fs_state_vec,
    output wire                apost_valid,
    output wire [         5:0] apost_ch,
    output wire [        15:0] apost_symnum,
    output wire                apost_bank,
    output wire                applied_valid,
    output wire [         5:0] applied_ch,
    output wire                m_fs_valid,
    output wire [         5:0] m_fs_ch,
    output wire                m_fs_epoch,
    output wire [        11:0] m_fs_i,
    output wire [        11:0] m_fs_q,
    output wire [         1:0] m_fs_mod,
    output wire                m_fs_sof,
    output wire                m_fs_slip,
    output wire [         9:0] m_fs_rot,
    output wire [        15:0] m_fs_amp,
    output wire [        15:0] m_fs_noise,
    output wire [         1:0] m_fs_llr_shift,
    output wire                event_valid,
    output wire [         5:0] event_ch,
    output wire                event_lock,
    output wire                event_loss,
    output wire                event_slip,
    output wire                event_miss,
    output wire                noise_valid,
    output wire [        15:0] noise_value,
    output wire [       135:0] sums,
    output wire [        29:0] power_sum,
    output wire [         6:0] uw_len4,
    output wire [         7:0] verify_th4,
    output wire [         1:0] mod4,
    output wire                locked5,
    output wire [         4:0] quarter_len9,
    output wire [         1:0] mod9,
    input  wire                found,
    input  wire [        15:0] verify_phase,
    input  wire [        23:0] verify_freq,
    input  wire [        15:0] corr_phase,
    input  wire [        15:0] lock_phase,
    input  wire                lock_post,
    input  wire                slip,
    input  wire                jumped,
    input  wire [        15:0] amp,
    input  wire [        15:0] noise
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer DEPTH = 16;
  localparam integer SEEN_W = 7;
  localparam integer NOTE_TAG_W = 2;
  localparam integer NOTE_W = SYMNUM_W + NOTE_TAG_W;

  // Side ring of the slot's symbol, number, channel and epoch
  localparam integer SIDE_W = 2 * SYM_W + SYMNUM_W + CH_W + 1;

  // Event vector fields
  localparam integer EV_TRACK = 0;
  localparam integer EV_LOSS = 1;
  localparam integer EV_LOCK_MISS = 2;
  localparam integer EV_LOCK_FOUND = 3;
  localparam integer EV_VERIFY_FOUND = 4;
  localparam integer EV_VERIFY_MISS = 5;
  localparam integer EV_HIT = 6;
  localparam integer EV_MARK_WINDOW = 7;
  localparam integer EV_MARK_LATE = 8;
  localparam integer EV_APPLY = 9;
  localparam integer EV_W = 10;

  // Held outputs this many symbols after a unique word end set the level flag
  localparam [SYMNUM_W-1:0] LATE_SPAN = 16'd96;
  localparam signed [SYM_W-1:0] SYM_MAX = 12'sd2047;
  localparam signed [SYM_W-1:0] SYM_MIN = -12'sd2048;

  // Fields carried from the configuration register to the state window
  localparam integer LATE_MOD = 0;
  localparam integer LATE_LLR = 2;
  localparam integer LATE_MISS = 4;
  localparam integer LATE_FLEN = 8;
  localparam integer LATE_NLEN = 21;
  localparam integer LATE_W = 28;
  localparam integer LATE_RING_W = SYMNUM_W + 3 + LATE_W;

  // Fields carried from the state window to the release stage
  localparam integer REL_MOD = 0;
  localparam integer REL_LLR = 2;
  localparam integer REL_PAYLOAD = 4;
  localparam integer REL_SOF = 5;
  localparam integer REL_ROT = 6;
  localparam integer REL_W = 7;

  integer                       stage;
  integer                       ch_idx;

  // Slot pipeline, index k holds the slot in cycle k after the port. Each
  // field is kept only as far as its last use: the symbol to cycle 3, the
  // number to cycle 4, the epoch to cycle 10 and the channel to cycle 14. The
  // late ring returns the number in cycle 9 and the side ring returns the
  // symbol, number, channel and epoch in cycle 15.
  reg                           valid_reg       [ 1:DEPTH-1];
  reg         [       CH_W-1:0] ch_reg          [ 1:DEPTH-2];
  reg                           epoch_reg       [      1:10];
  reg         [   SYMNUM_W-1:0] symnum_reg      [       1:4];
  wire        [   SYMNUM_W-1:0] symnum9;
  reg                           acq_reg         [       1:4];
  wire                          acq9;
  reg                           hold_reg        [       1:4];
  reg                           saturated4_reg;
  wire                          hold9;
  wire                          saturated9;
  reg signed  [      SYM_W-1:0] sym_i_reg       [       1:3];
  reg signed  [      SYM_W-1:0] sym_q_reg       [       1:3];
  wire        [     SIDE_W-1:0] side_wr_data;
  wire        [     SIDE_W-1:0] side_rd_data;
  wire        [       CH_W-1:0] ch15;
  wire                          epoch15;
  wire        [   SYMNUM_W-1:0] symnum15;
  wire signed [      SYM_W-1:0] sym_i15;
  wire signed [      SYM_W-1:0] sym_q15;
  wire                          slot2_bank;
  wire                          slot3_apply;
  wire                          slot9_apply;
  wire                          slot9_held;

  // Configuration row and its carried fields
  wire        [     UW_MAX-1:0] pattern3;
  wire        [            6:0] uw_len3;
  wire        [    FRAME_W-1:0] frame_len3;
  wire        [            1:0] mod3;
  wire        [            1:0] llr_shift3;
  wire        [            3:0] miss_limit3;
  wire        [            7:0] search_th3;
  wire        [            7:0] verify_th3;
  reg         [     LATE_W-1:0] late4_reg;
  reg         [            7:0] verify_th4_reg;
  wire        [LATE_RING_W-1:0] late_wr_data;
  wire        [LATE_RING_W-1:0] late_rd_data;
  wire        [     LATE_W-1:0] late9;
  reg         [      REL_W-1:0] rel_reg         [10:DEPTH-1];
  wire        [            6:0] uw_len9;
  wire        [    FRAME_W-1:0] frame_len9;
  reg         [            6:0] uw_len_reg      [     10:15];
  reg         [    FRAME_W-1:0] frame_len_reg   [     10:15];

  // Accumulation window
  wire        [     UW_MAX-1:0] hist_i_new;
  wire        [     UW_MAX-1:0] hist_q_new;
  wire        [     SEEN_W-1:0] seen_new;
  wire                          accum_live;
  wire                          note_taken;

  // Hit notes from the state window
  wire                          note_post;
  wire        [     NOTE_W-1:0] note_post_data;
  wire                          note_full;
  wire        [     NOTE_W-1:0] note_look;

  // Search and evaluation
  wire                          hit8;
  reg                           hit_reg;
  reg                           found_d9_reg;
  reg                           locked5_reg;

  // State window
  wire        [            1:0] state_old;
  wire        [   SYMNUM_W-1:0] uw_end_old;
  wire        [            1:0] state_new;
  wire        [   SYMNUM_W-1:0] uw_end_new;
  wire                          ev_verify_found;
  wire                          ev_lock_found;
  wire                          ev_lock_miss;
  wire                          ev_loss;
  wire                          ev_track;
  wire                          ev_verify_miss;
  wire                          ev_hit;
  wire        [   SYMNUM_W-1:0] frame_offset;
  wire                          miss_confirmed;
  wire                          move_valid;
  wire        [            2:0] move_shift;
  wire                          payload;
  wire                          mark_window9;
  wire                          mark_late9;
  reg         [            1:0] state10_reg;
  reg         [       EV_W-1:0] event_reg       [10:DEPTH-1];
  wire        [       EV_W-1:0] ev15;
  reg         [   2*NUM_CH-1:0] state_vec_reg;
  wire                          live9;
  wire                          live10;
  wire                          live15;

  // Release stage
  wire        [     NUM_CH-1:0] whole_vec;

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
    acq_reg[1]    <= s_sy_acq;
    hold_reg[1]   <= s_sy_hold;
    sym_i_reg[1]  <= s_sy_i;
    sym_q_reg[1]  <= s_sy_q;
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      sym_i_reg[stage] <= sym_i_reg[stage-1];
      sym_q_reg[stage] <= sym_q_reg[stage-1];
    end
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      symnum_reg[stage] <= symnum_reg[stage-1];
      acq_reg[stage]    <= acq_reg[stage-1];
      hold_reg[stage]   <= hold_reg[stage-1];
    end
    for (stage = 2; stage <= 10; stage = stage + 1) begin
      epoch_reg[stage] <= epoch_reg[stage-1];
    end
    for (stage = 2; stage < DEPTH - 1; stage = stage + 1) begin
      ch_reg[stage] <= ch_reg[stage-1];
    end
  end

  // Carry the cycle-3 slot to cycle 15 in the side ring
  assign side_wr_data = {epoch_reg[3], ch_reg[3], symnum_reg[3], sym_q_reg[3], sym_i_reg[3]};

  assign {epoch15, ch15, symnum15, sym_q15, sym_i15} = side_rd_data;

  // Keep MODE, FRAME, UW0, UW1 and THRESH in one row per channel and bank
  ipk_frame_sync_config #(
      .NUM_CH(NUM_CH)
  ) u_config (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_valid (cfg_valid),
      .cfg_ch    (cfg_ch),
      .cfg_word  (cfg_word),
      .cfg_data  (cfg_data),
      .cfg_bank  (cfg_bank),
      .rd_valid  (valid_reg[2]),
      .rd_ch     (ch_reg[2]),
      .rd_bank   (slot2_bank),
      .pattern   (pattern3),
      .frame_len (frame_len3),
      .uw_len    (uw_len3),
      .mod       (mod3),
      .llr_shift (llr_shift3),
      .miss_limit(miss_limit3),
      .search_th (search_th3),
      .verify_th (verify_th3)
  );

  // Keep the fields that the evaluation and the state window use
  always @(posedge clk) begin
    late4_reg <= {uw_len3, frame_len3, miss_limit3, llr_shift3, mod3};
    verify_th4_reg <= verify_th3;
  end

  // Mark an output with a component at either limit of its range
  always @(posedge clk) begin
    saturated4_reg <= (sym_i_reg[3] == SYM_MAX) || (sym_i_reg[3] == SYM_MIN) ||
        (sym_q_reg[3] == SYM_MAX) || (sym_q_reg[3] == SYM_MIN);
  end

  // Carry the number, the acquired mark, the level marks and the fields that
  // the state window uses from cycle 4 to cycle 9 in the late ring
  assign late_wr_data = {symnum_reg[4], acq_reg[4], hold_reg[4], saturated4_reg, late4_reg};

  ipk_frame_sync_rings #(
      .SIDE_W(SIDE_W),
      .LATE_W(LATE_RING_W)
  ) u_rings (
      .clk         (clk),
      .rst_n       (rst_n),
      .side_wr_data(side_wr_data),
      .side_rd_data(side_rd_data),
      .late_wr_data(late_wr_data),
      .late_rd_data(late_rd_data)
  );

  assign {symnum9, acq9, hold9, saturated9, late9} = late_rd_data;
  assign uw_len9 = late9[LATE_NLEN+:7];
  assign frame_len9 = late9[LATE_FLEN+:FRAME_W];

  // Accumulate the unique word window of each channel
  ipk_frame_sync_window #(
      .NUM_CH(NUM_CH)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .sym1_i       (sym_i_reg[1]),
      .sym1_q       (sym_q_reg[1]),
      .slot2_valid  (valid_reg[2]),
      .slot2_ch     (ch_reg[2]),
      .slot3_valid  (valid_reg[3]),
      .slot3_ch     (ch_reg[3]),
      .slot3_epoch  (epoch_reg[3]),
      .slot3_symnum (symnum_reg[3]),
      .sym3_i       (sym_i_reg[3]),
      .sym3_q       (sym_q_reg[3]),
      .slot3_apply  (slot3_apply),
      .slot4_valid  (valid_reg[4]),
      .slot4_ch     (ch_reg[4]),
      .slot4_epoch  (epoch_reg[4]),
      .pattern      (pattern3),
      .uw_len       (uw_len3),
      .frame_len    (frame_len3),
      .note_full    (note_full),
      .note_look    (note_look),
      .hist_i_new   (hist_i_new),
      .hist_q_new   (hist_q_new),
      .seen_new     (seen_new),
      .sums         (sums),
      .power_reg    (power_sum),
      .accum_live   (accum_live),
      .note_take_reg(note_taken)
  );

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
      .take_valid   (accum_live && note_taken),
      .take_ch      (ch_reg[4]),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign note_post = live9 && (ev_hit || move_valid);
  assign note_post_data = {uw_end_new, symnum9[NOTE_TAG_W-1:0]};

  // Search the hard decisions. The search starts from the window's next state
  // in cycle 3, one cycle ahead of the evaluation, so its hit is delayed by one
  // cycle.
  ipk_frame_sync_search u_search (
      .clk      (clk),
      .hist_i   (hist_i_new),
      .hist_q   (hist_q_new),
      .seen     (seen_new),
      .pattern  (pattern3),
      .uw_len   (uw_len3),
      .search_th(search_th3),
      .hit      (hit8)
  );

  // Pass the window's sums and the carried fields to the evaluation
  assign uw_len4 = late4_reg[LATE_NLEN+:7];
  assign verify_th4 = verify_th4_reg;
  assign mod4 = late4_reg[LATE_MOD+:2];
  assign locked5 = locked5_reg;
  assign quarter_len9 = uw_len9[6:2];
  assign mod9 = late9[LATE_MOD+:2];

  always @(posedge clk) begin
    hit_reg      <= hit8;
    found_d9_reg <= found;
  end

  // Read the lock state for the quarter selection ahead of the state window.
  // At a unique word end it equals the state window's, because the state last
  // changed a whole frame earlier and a restart makes the slot stale. The
  // handover takes all four quarters in its hold stages.
  always @(posedge clk) begin
    locked5_reg <= (state_vec_reg[2*ch_reg[4][IDX_W-1:0]+:2] == FS_LOCK) &&
        !whole_vec[ch_reg[4][IDX_W-1:0]];
  end

  // Run the lock state machine of each channel
  ipk_frame_sync_lock #(
      .NUM_CH(NUM_CH)
  ) u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart_valid  (restart_valid),
      .restart_ch     (restart_ch),
      .slot8_valid    (valid_reg[8]),
      .slot8_ch       (ch_reg[8]),
      .slot9_live     (live9),
      .slot9_ch       (ch_reg[9]),
      .slot9_symnum   (symnum9),
      .slot9_acq      (acq9),
      .slot9_apply    (slot9_apply),
      .frame_len      (frame_len9),
      .uw_len         (uw_len9),
      .miss_limit     (late9[LATE_MISS+:4]),
      .hit            (hit_reg),
      .found          (found_d9_reg),
      .miss_release   (miss_confirmed),
      .move_valid     (move_valid),
      .move_shift     (move_shift),
      .state_old      (state_old),
      .uw_end_old     (uw_end_old),
      .state_new      (state_new),
      .uw_end_new     (uw_end_new),
      .ev_verify_found(ev_verify_found),
      .ev_lock_found  (ev_lock_found),
      .ev_lock_miss   (ev_lock_miss),
      .ev_loss        (ev_loss),
      .ev_track       (ev_track),
      .ev_verify_miss (ev_verify_miss),
      .ev_hit         (ev_hit),
      .frame_offset   (frame_offset),
      .payload        (payload)
  );

  // Test the neighbours of a unique word missed in LOCK
  ipk_frame_sync_realign #(
      .NUM_CH(NUM_CH)
  ) u_realign (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .slot8_valid   (valid_reg[8]),
      .slot8_ch      (ch_reg[8]),
      .slot9_live    (live9),
      .slot9_ch      (ch_reg[9]),
      .locked        (state_old == FS_LOCK),
      .hit           (hit_reg),
      .lock_miss     (ev_lock_miss),
      .commit_held   (slot9_held),
      .uw_len        (uw_len9),
      .miss_confirmed(miss_confirmed),
      .move_valid    (move_valid),
      .move_shift    (move_shift)
  );

  // Hold commits and choose their apply points
  ipk_frame_sync_apply #(
      .NUM_CH(NUM_CH)
  ) u_apply (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .commit_valid (commit_valid),
      .commit_ch    (commit_ch),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_sy_valid   (s_sy_valid),
      .s_sy_ch      (s_sy_ch),
      .s_sy_epoch   (s_sy_epoch),
      .s_sy_ontime  (s_sy_ontime),
      .s_sy_bank    (s_sy_bank),
      .s_sy_apply   (s_sy_apply),
      .slot3_ch     (ch_reg[3]),
      .slot9_live   (live9),
      .slot9_ch     (ch_reg[9]),
      .slot9_symnum (symnum9),
      .state_old    (state_old),
      .uw_end_old   (uw_end_old),
      .frame_len    (frame_len9),
      .fall         (ev_verify_miss || ev_loss),
      .slot2_bank   (slot2_bank),
      .slot3_apply  (slot3_apply),
      .slot9_apply  (slot9_apply),
      .slot9_held   (slot9_held),
      .apost_valid  (apost_valid),
      .apost_ch     (apost_ch),
      .apost_symnum (apost_symnum),
      .apost_bank   (apost_bank),
      .applied_valid(applied_valid),
      .applied_ch   (applied_ch)
  );

  // Mark held or saturated outputs of an expected unique word, and held
  // outputs just after a unique word end
  assign mark_window9 = (state_old != FS_SEARCH) && (hold9 || saturated9) &&
      ((uw_end_old - symnum9) < {9'd0, uw_len9});
  assign mark_late9 = hold9 && (frame_offset != 16'd0) && (frame_offset <= LATE_SPAN);

  // Carry the events and release fields to the release stage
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
    event_reg[10][EV_MARK_WINDOW] <= mark_window9;
    event_reg[10][EV_MARK_LATE] <= mark_late9;
    event_reg[10][EV_APPLY] <= slot9_apply;
    uw_len_reg[10] <= uw_len9;
    frame_len_reg[10] <= frame_len9;
    rel_reg[10] <= {
      frame_offset < {11'd0, STEP_MARGIN[4:0]},
      frame_offset == 16'd1,
      payload,
      late9[LATE_LLR+:2],
      late9[LATE_MOD+:2]
    };
    for (stage = 11; stage < DEPTH; stage = stage + 1) begin
      event_reg[stage]     <= event_reg[stage-1];
      rel_reg[stage]       <= rel_reg[stage-1];
      uw_len_reg[stage]    <= uw_len_reg[stage-1];
      frame_len_reg[stage] <= frame_len_reg[stage-1];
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

  assign ev15 = event_reg[15];
  // Confirm, hand over, post and release from cycle 15
  ipk_frame_sync_release #(
      .NUM_CH(NUM_CH)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .epoch_vec       (epoch_vec),
      .restart_valid   (restart_valid),
      .restart_ch      (restart_ch),
      .slot12_frame_len(frame_len_reg[12]),
      .slot14_valid    (valid_reg[14]),
      .slot14_ch       (ch_reg[14]),
      .slot15_live     (live15),
      .slot15_ch       (ch15),
      .slot15_epoch    (epoch15),
      .slot15_symnum   (symnum15),
      .sym15_i         (sym_i15),
      .sym15_q         (sym_q15),
      .ev_track        (ev15[EV_TRACK]),
      .ev_loss         (ev15[EV_LOSS]),
      .ev_lock_miss    (ev15[EV_LOCK_MISS]),
      .ev_lock_found   (ev15[EV_LOCK_FOUND]),
      .ev_verify_found (ev15[EV_VERIFY_FOUND]),
      .ev_verify_miss  (ev15[EV_VERIFY_MISS]),
      .ev_hit          (ev15[EV_HIT]),
      .ev_apply        (ev15[EV_APPLY]),
      .mark_window     (ev15[EV_MARK_WINDOW]),
      .mark_late       (ev15[EV_MARK_LATE]),
      .mod             (rel_reg[15][REL_MOD+:2]),
      .llr_shift       (rel_reg[15][REL_LLR+:2]),
      .payload         (rel_reg[15][REL_PAYLOAD]),
      .sof             (rel_reg[15][REL_SOF]),
      .rot_valid       (rel_reg[15][REL_ROT]),
      .uw_len          (uw_len_reg[15]),
      .frame_len       (frame_len_reg[15]),
      .verify_phase    (verify_phase),
      .verify_freq     (verify_freq),
      .corr_phase      (corr_phase),
      .lock_phase      (lock_phase),
      .lock_post       (lock_post),
      .slip            (slip),
      .jumped          (jumped),
      .amp             (amp),
      .noise           (noise),
      .cstep_valid     (cstep_valid),
      .cstep_ch        (cstep_ch),
      .cstep_symnum    (cstep_symnum),
      .cstep_phase     (cstep_phase),
      .cstep_freq      (cstep_freq),
      .cstep_clear     (cstep_clear),
      .cmode_valid     (cmode_valid),
      .cmode_ch        (cmode_ch),
      .cmode_symnum    (cmode_symnum),
      .cmode_mode      (cmode_mode),
      .cmode_clear     (cmode_clear),
      .tgear_valid     (tgear_valid),
      .tgear_ch        (tgear_ch),
      .tgear_symnum    (tgear_symnum),
      .tgear_acq       (tgear_acq),
      .whole_vec       (whole_vec),
      .m_fs_valid      (m_fs_valid),
      .m_fs_ch         (m_fs_ch),
      .m_fs_epoch      (m_fs_epoch),
      .m_fs_i          (m_fs_i),
      .m_fs_q          (m_fs_q),
      .m_fs_mod        (m_fs_mod),
      .m_fs_sof        (m_fs_sof),
      .m_fs_slip       (m_fs_slip),
      .m_fs_rot        (m_fs_rot),
      .m_fs_amp        (m_fs_amp),
      .m_fs_noise      (m_fs_noise),
      .m_fs_llr_shift  (m_fs_llr_shift),
      .event_valid     (event_valid),
      .event_ch        (event_ch),
      .event_lock      (event_lock),
      .event_loss      (event_loss),
      .event_slip      (event_slip),
      .event_miss      (event_miss),
      .noise_valid     (noise_valid),
      .noise_value     (noise_value)
  );

endmodule
