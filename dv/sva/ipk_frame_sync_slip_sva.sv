// Frame sync slip checker

module ipk_frame_sync_slip_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       locked5,
    input logic [1:0] tail2,
    input logic       live9,
    input logic       uw_end_now,
    input logic [1:0] state_old,
    input logic       whole9,
    input logic       row_wr_valid,
    input logic       row_wr_slip,
    input logic       lock_found15
);

  localparam logic [1:0] FS_SEARCH = 2'd0;
  localparam logic [1:0] FS_LOCK = 2'd2;
  localparam int STATE_LAG = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The early lock flag that picks the quarters must agree with the state
  // window at every unique word end of VERIFY and LOCK, and is low while the
  // carrier handover takes all four quarters
  a_locked_at_end :
  assert property (live9 && uw_end_now && state_old != FS_SEARCH |-> $past(
      locked5, STATE_LAG
  ) == (state_old == FS_LOCK && !whole9));

  // Quarters are dropped only for a channel in LOCK
  a_tail_only_locked :
  assert property (!$past(locked5) |-> tail2 == 2'd0);

  // A slip is recorded only by a unique word found in LOCK
  a_slip_from_lock :
  assert property (row_wr_valid && row_wr_slip |-> lock_found15);

  c_tail_one :
  cover property (tail2 == 2'd1);
  c_tail_two :
  cover property (tail2 == 2'd2);
  c_tail_three :
  cover property (tail2 == 2'd3);
  c_slip :
  cover property (row_wr_valid && row_wr_slip);

endmodule

// The quarter choice lies in the evaluation and the lock flag in the core, so
// the checker is bound at the frame sync's top
bind ipk_frame_sync ipk_frame_sync_slip_sva u_slip_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .locked5     (u_core.locked5_reg),
    .tail2       (u_eval.tail_reg[2]),
    .live9       (u_core.live9),
    .uw_end_now  (u_core.u_lock.uw_end_now),
    .state_old   (u_core.state_old),
    .whole9      (u_core.whole_vec[u_core.ch_reg[9][$clog2(NUM_CH)-1:0]]),
    .row_wr_valid(u_core.u_release.row_wr_valid),
    .row_wr_slip (u_core.u_release.slip_counted),
    .lock_found15(u_core.u_release.ev_lock_found)
);
