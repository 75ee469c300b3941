// Frame sync shift test checker

module ipk_frame_sync_realign_sva #(
    parameter int NUM_CH = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        restart_valid,
    input logic [ 5:0] restart_ch,
    input logic        live9,
    input logic [ 5:0] ch9,
    input logic [ 1:0] state_old,
    input logic        uw_end_now,
    input logic        hit,
    input logic [ 6:0] uw_len,
    input logic        lock_miss,
    input logic        held,
    input logic        apply9,
    input logic        move_valid,
    input logic [ 2:0] move_shift,
    input logic [15:0] uw_end_old,
    input logic [15:0] uw_end_new,
    input logic        release_new,
    input logic        desc_update,
    input logic        note_post,
    input logic        live15,
    input logic [ 5:0] ch15,
    input logic        lock_found15,
    input logic        other_end15,
    input logic        confirmed15,
    input logic        event_slip,
    input logic        cstep_valid,
    input logic        m_fs_valid
);

  localparam logic [1:0] FS_LOCK = 2'd2;
  localparam int IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int TEST_MIN_LEN = 32;

  logic [NUM_CH-1:0] hit1_q;
  logic [NUM_CH-1:0] hit2_q;
  logic [NUM_CH-1:0] next_q;
  logic [NUM_CH-1:0] last_q;
  logic [NUM_CH-1:0] early2_q;
  logic [NUM_CH-1:0] early1_q;
  logic [NUM_CH-1:0] late1_q;
  logic [NUM_CH-1:0] unconfirmed_q;
  logic [IDX_W-1:0] idx9;
  logic long_word;
  logic arm;
  logic one_hit;
  logic [2:0] want_shift;

  assign idx9 = ch9[IDX_W-1:0];
  assign long_word = (uw_len >= TEST_MIN_LEN);
  assign arm = lock_miss && !hit && long_word;
  assign one_hit = (int'(early2_q[idx9]) + int'(early1_q[idx9]) + int'(late1_q[idx9]) + int'(hit)) == 1;
  assign want_shift = early2_q[idx9] ? 3'b110 : early1_q[idx9] ? 3'b111 : late1_q[idx9] ? 3'b001 : 3'b010;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Follow each channel's symbols apart from the context RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit1_q   <= '0;
      hit2_q   <= '0;
      next_q   <= '0;
      last_q   <= '0;
      early2_q <= '0;
      early1_q <= '0;
      late1_q  <= '0;
    end else begin
      if (live9) begin
        hit1_q[idx9] <= hit;
        hit2_q[idx9] <= hit1_q[idx9];
        next_q[idx9] <= arm;
        last_q[idx9] <= !arm && next_q[idx9];
        if (arm) begin
          early2_q[idx9] <= hit2_q[idx9];
          early1_q[idx9] <= hit1_q[idx9];
          late1_q[idx9]  <= 1'b0;
        end else if (next_q[idx9]) begin
          late1_q[idx9] <= hit;
        end
      end
      if (restart_valid) begin
        hit1_q[restart_ch[IDX_W-1:0]]   <= 1'b0;
        hit2_q[restart_ch[IDX_W-1:0]]   <= 1'b0;
        next_q[restart_ch[IDX_W-1:0]]   <= 1'b0;
        last_q[restart_ch[IDX_W-1:0]]   <= 1'b0;
        early2_q[restart_ch[IDX_W-1:0]] <= 1'b0;
        early1_q[restart_ch[IDX_W-1:0]] <= 1'b0;
        late1_q[restart_ch[IDX_W-1:0]]  <= 1'b0;
      end
    end
  end

  // A move comes two symbols after a miss with no hit at its end
  a_move_after_miss :
  assert property (move_valid |-> live9 && last_q[idx9]);

  // Exactly one offset of -2 to +2 hit, and the move goes to it
  a_move_one_offset :
  assert property (move_valid |-> one_hit && (move_shift == want_shift));

  // Every such symbol in LOCK moves unless a commit is held
  a_move_taken :
  assert property (live9 && last_q[idx9] && state_old == FS_LOCK && !held && one_hit |-> move_valid);

  // No move in another state, at an end or against a held commit
  a_move_in_lock :
  assert property (move_valid |-> state_old == FS_LOCK && !uw_end_now && !held && !apply9);

  // The next end moves by the offset and the window is told
  a_move_end :
  assert property (move_valid |-> uw_end_new == 16'(uw_end_old + {{13{move_shift[2]}}, move_shift}) &&
                   note_post);

  // A miss releases its frame exactly when the hard decisions of a long
  // enough word hit at its end
  a_miss_release :
  assert property (live9 && lock_miss |-> desc_update && (release_new == (hit && long_word)));

  // Follow the frames after an unconfirmed jump, and release nothing from them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unconfirmed_q <= '0;
    end else begin
      if (live15 && (lock_found15 || other_end15)) begin
        unconfirmed_q[ch15[IDX_W-1:0]] <= lock_found15 && !confirmed15;
      end
      if (restart_valid) begin
        unconfirmed_q[restart_ch[IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  a_unconfirmed_no_slip :
  assert property (live15 && lock_found15 && !confirmed15 |-> !event_slip ##1 !cstep_valid);

  a_unconfirmed_withheld :
  assert property (live15 && unconfirmed_q[ch15[IDX_W-1:0]] |=> !m_fs_valid);

  c_found_unconfirmed :
  cover property (live15 && lock_found15 && !confirmed15);

  c_move_early :
  cover property (move_valid && move_shift[2]);
  c_move_late :
  cover property (move_valid && !move_shift[2]);
  c_move_two :
  cover property (move_valid && (move_shift == 3'b110 || move_shift == 3'b010));
  c_miss_withheld :
  cover property (live9 && lock_miss && !hit);
  c_miss_released :
  cover property (live9 && lock_miss && hit);
  c_move_held :
  cover property (live9 && last_q[idx9] && held && one_hit);
  c_miss_short :
  cover property (live9 && lock_miss && hit && !long_word);

endmodule

bind ipk_frame_sync_core ipk_frame_sync_realign_sva #(
    .NUM_CH(NUM_CH)
) u_realign_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch),
    .live9        (live9),
    .ch9          (ch_reg[9]),
    .state_old    (state_old),
    .uw_end_now   (u_lock.uw_end_now),
    .hit          (hit_reg),
    .uw_len       (uw_len9),
    .lock_miss    (ev_lock_miss),
    .held         (slot9_held),
    .apply9       (slot9_apply),
    .move_valid   (move_valid),
    .move_shift   (move_shift),
    .uw_end_old   (uw_end_old),
    .uw_end_new   (uw_end_new),
    .release_new  (u_lock.track_wr_data[0]),
    .desc_update  (u_lock.desc_update),
    .note_post    (note_post),
    .live15       (live15),
    .ch15         (ch15),
    .lock_found15 (ev15[EV_LOCK_FOUND]),
    .other_end15  (ev15[EV_VERIFY_FOUND] || ev15[EV_LOCK_MISS] || ev15[EV_LOSS]),
    .confirmed15  (u_release.lock_confirmed),
    .event_slip   (event_slip),
    .cstep_valid  (cstep_valid),
    .m_fs_valid   (m_fs_valid)
);
