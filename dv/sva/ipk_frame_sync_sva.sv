// Frame sync checker

module ipk_frame_sync_sva #(
    parameter int NUM_CH = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_sy_valid,
    input logic                s_sy_ontime,
    input logic [         5:0] s_sy_ch,
    input logic [        15:0] s_sy_symnum,
    input logic                cstep_valid,
    input logic [         5:0] cstep_ch,
    input logic [        15:0] cstep_symnum,
    input logic                cmode_valid,
    input logic [         5:0] cmode_ch,
    input logic [        15:0] cmode_symnum,
    input logic [         1:0] cmode_mode,
    input logic                cmode_clear,
    input logic                tgear_valid,
    input logic [         5:0] tgear_ch,
    input logic [2*NUM_CH-1:0] fs_state_vec,
    input logic                m_fs_valid,
    input logic [         5:0] m_fs_ch,
    input logic [        11:0] m_fs_i,
    input logic [        11:0] m_fs_q,
    input logic                m_fs_sof,
    input logic                m_fs_slip,
    input logic                restart_valid,
    input logic [         5:0] restart_ch,
    input logic                note_post,
    input logic [         5:0] note_post_ch,
    input logic [         1:0] note_post_tag,
    input logic                note_visit,
    input logic [         5:0] note_visit_ch,
    input logic [        15:0] note_visit_symnum,
    input logic                note_take
);

  localparam int POST_LATENCY = 16;
  localparam int REFINE_LATENCY = 7;
  localparam int STEP_LATENCY = POST_LATENCY + REFINE_LATENCY;
  localparam int STEP_MARGIN = 24;
  localparam logic [1:0] CMODE_HOLD = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every mode and gear post comes 16 cycles after the on-time slot of its
  // unique word end, and every phase step 7 cycles later, after the refinement
  a_step_timing :
  assert property (cstep_valid |-> $past(
      s_sy_valid && s_sy_ontime, STEP_LATENCY
  ) && cstep_ch == $past(
      s_sy_ch, STEP_LATENCY
  ) && cstep_symnum == 16'($past(
      s_sy_symnum, STEP_LATENCY
  ) + STEP_MARGIN));

  a_mode_timing :
  assert property (cmode_valid |-> $past(
      s_sy_valid && s_sy_ontime, POST_LATENCY
  ) && cmode_ch == $past(
      s_sy_ch, POST_LATENCY
  ) && cmode_symnum == 16'($past(
      s_sy_symnum, POST_LATENCY
  ) + STEP_MARGIN));

  a_gear_timing :
  assert property (tgear_valid |-> $past(
      s_sy_valid && s_sy_ontime, POST_LATENCY
  ) && tgear_ch == $past(
      s_sy_ch, POST_LATENCY
  ));

  // A hold never comes with a clear or a timing gear
  a_hold_alone :
  assert property (cmode_valid && cmode_mode == CMODE_HOLD |-> !cmode_clear && !tgear_valid);

  // Released symbols follow their on-time slot by the same latency
  a_release_timing :
  assert property (m_fs_valid |-> $past(
      s_sy_valid && s_sy_ontime, POST_LATENCY
  ) && m_fs_ch == $past(
      s_sy_ch, POST_LATENCY
  ));

  a_release_known :
  assert property (m_fs_valid |-> !$isunknown({m_fs_i, m_fs_q, m_fs_sof}));
  a_slip_on_sof :
  assert property (m_fs_valid && m_fs_slip |-> m_fs_sof);

  // A hit note is taken on the fourth symbol after its hit, never later, so
  // the accumulation window copy of the unique word end does not depend on
  // how the channel's slots are spaced
  localparam int NOTE_DELAY = 4;
  localparam int NOTE_LATENCY = 9;

  logic [15:0] note_post_symnum;

  assign note_post_symnum = $past(s_sy_symnum, NOTE_LATENCY);

  a_note_tag :
  assert property (note_post |-> note_post_tag == note_post_symnum[1:0]);

  logic        note_pending[NUM_CH];
  logic [15:0] note_symnum [NUM_CH];
  logic [15:0] note_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) note_pending[ch] <= 1'b0;
    end else begin
      if (note_visit && note_take) note_pending[note_visit_ch] <= 1'b0;
      if (note_post) begin
        note_pending[note_post_ch] <= 1'b1;
        note_symnum[note_post_ch]  <= note_post_symnum;
      end
      if (restart_valid) note_pending[restart_ch] <= 1'b0;
    end
  end

  assign note_age = note_visit_symnum - note_symnum[note_visit_ch];

  a_note_on_time :
  assert property (note_visit && note_pending[note_visit_ch] |->
                   (note_age >= 16'd1) && (note_age <= 16'(NOTE_DELAY)) &&
                   (note_take == (note_age == 16'(NOTE_DELAY))))
  else
    $error(
        "frame_sync: channel %0d hit note of symbol %0d at symbol %0d, take %0b",
        note_visit_ch,
        note_symnum[note_visit_ch],
        note_visit_symnum,
        note_take
    );

  a_note_only_pending :
  assert property (note_visit && note_take |-> note_pending[note_visit_ch]);

  c_note_take :
  cover property (note_visit && note_take);

  // No channel ever reports the unused state code
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_state
    a_state_code :
    assert property (fs_state_vec[2*ch+:2] != 2'd3);
  end

endmodule

bind ipk_frame_sync_core ipk_frame_sync_sva #(
    .NUM_CH(NUM_CH)
) u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_sy_valid       (s_sy_valid),
    .s_sy_ontime      (s_sy_ontime),
    .s_sy_ch          (s_sy_ch),
    .s_sy_symnum      (s_sy_symnum),
    .cstep_valid      (cstep_valid),
    .cstep_ch         (cstep_ch),
    .cstep_symnum     (cstep_symnum),
    .cmode_valid      (cmode_valid),
    .cmode_ch         (cmode_ch),
    .cmode_symnum     (cmode_symnum),
    .cmode_mode       (cmode_mode),
    .cmode_clear      (cmode_clear),
    .tgear_valid      (tgear_valid),
    .tgear_ch         (tgear_ch),
    .fs_state_vec     (fs_state_vec),
    .m_fs_valid       (m_fs_valid),
    .m_fs_ch          (m_fs_ch),
    .m_fs_i           (m_fs_i),
    .m_fs_q           (m_fs_q),
    .m_fs_sof         (m_fs_sof),
    .m_fs_slip        (m_fs_slip),
    .restart_valid    (restart_valid),
    .restart_ch       (restart_ch),
    .note_post        (note_post),
    .note_post_ch     (ch_reg[9]),
    .note_post_tag    (note_post_data[1:0]),
    .note_visit       (accum_live),
    .note_visit_ch    (ch_reg[4]),
    .note_visit_symnum(symnum_reg[4]),
    .note_take        (note_taken)
);
