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
    input logic        move_late,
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

  logic [NUM_CH-1:0] last_hit_q;
  logic [NUM_CH-1:0] pending_q;
  logic [NUM_CH-1:0] early_q;
  logic [NUM_CH-1:0] unconfirmed_q;
  logic [IDX_W-1:0] idx9;
  logic long_word;

  assign idx9 = ch9[IDX_W-1:0];
  assign long_word = (uw_len >= TEST_MIN_LEN);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Follow each channel's symbols apart from the context RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_hit_q <= '0;
      pending_q  <= '0;
      early_q    <= '0;
    end else begin
      if (live9) begin
        last_hit_q[idx9] <= hit;
        pending_q[idx9]  <= lock_miss && !hit && long_word;
        early_q[idx9]    <= last_hit_q[idx9];
      end
      if (restart_valid) begin
        last_hit_q[restart_ch[IDX_W-1:0]] <= 1'b0;
        pending_q[restart_ch[IDX_W-1:0]]  <= 1'b0;
        early_q[restart_ch[IDX_W-1:0]]    <= 1'b0;
      end
    end
  end

  // A move follows a miss with no hit at its end, on the channel's next symbol
  a_move_after_miss :
  assert property (move_valid |-> live9 && pending_q[idx9]);

  // Exactly one neighbour of the missed end hit, and the move goes to it
  a_move_one_side :
  assert property (move_valid |-> (early_q[idx9] != hit) && (move_late == hit));

  // Every symbol that follows such a miss in LOCK moves unless a commit is held
  a_move_taken :
  assert property (live9 && pending_q[idx9] && state_old == FS_LOCK && !held &&
                   (early_q[idx9] != hit) |-> move_valid);

  // No move in another state, at an end or against a held commit
  a_move_in_lock :
  assert property (move_valid |-> state_old == FS_LOCK && !uw_end_now && !held && !apply9);

  // The next end moves by exactly one symbol and the window is told
  a_move_end :
  assert property (move_valid |-> uw_end_new == 16'(uw_end_old + (move_late ? 16'd1 : 16'hFFFF)) &&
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
  cover property (move_valid && !move_late);
  c_move_late :
  cover property (move_valid && move_late);
  c_miss_withheld :
  cover property (live9 && lock_miss && !hit);
  c_miss_released :
  cover property (live9 && lock_miss && hit);
  c_move_held :
  cover property (live9 && pending_q[idx9] && held && (early_q[idx9] != hit));
  c_miss_short :
  cover property (live9 && lock_miss && hit && !long_word);

endmodule

bind ipk_frame_sync ipk_frame_sync_realign_sva #(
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
    .move_late    (move_late),
    .uw_end_old   (uw_end_old),
    .uw_end_new   (uw_end_new),
    .release_new  (u_lock.track_wr_data[0]),
    .desc_update  (u_lock.desc_update),
    .note_post    (note_post),
    .live15       (live15),
    .ch15         (ch15),
    .lock_found15 (ev15[EV_LOCK_FOUND]),
    .other_end15  (ev15[EV_VERIFY_FOUND] || ev15[EV_LOCK_MISS] || ev15[EV_LOSS]),
    .confirmed15  (lock_confirmed),
    .event_slip   (event_slip),
    .cstep_valid  (cstep_valid),
    .m_fs_valid   (m_fs_valid)
);
