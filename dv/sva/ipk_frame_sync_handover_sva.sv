// Carrier handover checker

module ipk_frame_sync_handover_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       slot15_live,
    input logic       verify_found,
    input logic       lock_found,
    input logic       lock_miss,
    input logic       apply,
    input logic       in_range,
    input logic [2:0] stage_old,
    input logic [2:0] stage_new,
    input logic       refined_old,
    input logic       flag_old,
    input logic       flag_now,
    input logic       post_verify,
    input logic       post_refine,
    input logic       post_lock,
    input logic       mode_valid,
    input logic [1:0] mode,
    input logic       slip_counted,
    input logic       withhold
);

  localparam logic [2:0] ST_TRACK = 3'd0;
  localparam logic [2:0] ST_HOLD1 = 3'd1;
  localparam logic [2:0] ST_HOLD2 = 3'd2;
  localparam logic [2:0] ST_WAIT = 3'd3;
  localparam logic [2:0] ST_PULLIN = 3'd4;
  localparam logic [1:0] CMODE_PHASE_ACQ = 2'd1;
  localparam logic [1:0] CMODE_PHASE_TRACK = 2'd2;
  localparam logic [1:0] CMODE_HOLD = 2'd3;

  logic in_hold;

  assign in_hold = (stage_old == ST_HOLD1) || (stage_old == ST_HOLD2) || (stage_old == ST_WAIT);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_stage_code :
  assert property (slot15_live |-> stage_new <= ST_PULLIN);

  // A live slot posts at most one kind of phase step. The event fields of a
  // slot that is not live have no reset, and the release stage posts nothing
  // for it.
  a_one_step :
  assert property (slot15_live |-> $onehot0({post_verify, post_refine, post_lock}));

  // The refinement comes only from an unflagged second refinement word
  a_refine_source :
  assert property (post_refine |-> lock_found && stage_old == ST_HOLD2 && !flag_now);

  // A step with a new frequency comes from VERIFY, a restart or the refinement
  a_verify_source :
  assert property (post_verify |-> verify_found || (lock_found && (in_hold || stage_old == ST_PULLIN)));

  // The hold stages count no slip, post no slip step and release no frame
  a_hold_no_slip :
  assert property (in_hold |-> !slip_counted && !post_lock);

  a_hold_withheld :
  assert property (slot15_live && (lock_found || lock_miss) && in_hold |-> withhold);

  // The phase loop starts in acquisition only after the refinement or in the
  // direct handover, and tracks only from pull-in
  a_acq_source :
  assert property (mode_valid && mode == CMODE_PHASE_ACQ |->
                   post_refine || (post_verify && !in_range));

  a_track_source :
  assert property (mode_valid && mode == CMODE_PHASE_TRACK |->
                   lock_found && stage_old == ST_PULLIN);

  // A hold is posted only to a carrier in a phase mode
  a_hold_from_phase :
  assert property (mode_valid && mode == CMODE_HOLD |->
                   (lock_found && (stage_old == ST_PULLIN || stage_old == ST_TRACK)) ||
                   (lock_miss && stage_old == ST_PULLIN && flag_old));

  // The direct handover never restarts
  a_direct_no_restart :
  assert property (slot15_live && lock_found && !refined_old && !in_hold |-> !post_verify);

  // A flag restarts a pull-in and sends a second refinement word to Wait
  a_flag_restarts :
  assert property (slot15_live && lock_found && stage_old == ST_PULLIN && refined_old && flag_old
                   |-> post_verify);

  a_flag_waits :
  assert property (slot15_live && lock_found && stage_old == ST_HOLD2 && flag_now |->
                   stage_new == ST_WAIT && !post_verify && !post_refine);

  // A commit applied in the hold stages sends the channel to Wait
  a_apply_waits :
  assert property (slot15_live && apply && (stage_old == ST_HOLD1 || stage_old == ST_HOLD2) |->
                   stage_new == ST_WAIT);

  c_refine :
  cover property (slot15_live && post_refine);
  c_restart_wait :
  cover property (slot15_live && lock_found && stage_old == ST_WAIT);
  c_flag_wait :
  cover property (slot15_live && lock_found && stage_old == ST_HOLD2 && flag_now);
  c_apply_wait :
  cover property (slot15_live && apply && (stage_old == ST_HOLD1 || stage_old == ST_HOLD2));
  c_restart_late :
  cover property (slot15_live && lock_found && stage_old == ST_PULLIN && refined_old && flag_old);
  c_flagged_miss :
  cover property (slot15_live && lock_miss && stage_old == ST_PULLIN && flag_old);
  c_track_to_wait :
  cover property (slot15_live && lock_found && stage_old == ST_TRACK && stage_new == ST_WAIT);
  c_direct :
  cover property (slot15_live && verify_found && !in_range);

endmodule

bind ipk_frame_sync_handover ipk_frame_sync_handover_sva u_handover_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot15_live (slot15_live),
    .verify_found(verify_found),
    .lock_found  (lock_found),
    .lock_miss   (lock_miss),
    .apply       (apply),
    .in_range    (in_range),
    .stage_old   (stage_old),
    .stage_new   (stage_new),
    .refined_old (refined_old),
    .flag_old    (flag_old),
    .flag_now    (flag_now),
    .post_verify (post_verify),
    .post_refine (post_refine),
    .post_lock   (post_lock),
    .mode_valid  (mode_valid),
    .mode        (mode),
    .slip_counted(slip_counted),
    .withhold    (withhold)
);
