// Frame sync release stage

module ipk_frame_sync_release #(
    parameter integer NUM_CH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire        [NUM_CH-1:0] epoch_vec,
    input  wire                     restart_valid,
    input  wire        [       5:0] restart_ch,
    input  wire        [      12:0] slot12_frame_len,
    input  wire                     slot14_valid,
    input  wire        [       5:0] slot14_ch,
    input  wire                     slot15_live,
    input  wire        [       5:0] slot15_ch,
    input  wire                     slot15_epoch,
    input  wire        [      15:0] slot15_symnum,
    input  wire signed [      11:0] sym15_i,
    input  wire signed [      11:0] sym15_q,
    input  wire                     ev_track,
    input  wire                     ev_loss,
    input  wire                     ev_lock_miss,
    input  wire                     ev_lock_found,
    input  wire                     ev_verify_found,
    input  wire                     ev_verify_miss,
    input  wire                     ev_hit,
    input  wire                     ev_apply,
    input  wire                     mark_window,
    input  wire                     mark_late,
    input  wire        [       1:0] mod,
    input  wire        [       1:0] llr_shift,
    input  wire                     payload,
    input  wire                     sof,
    input  wire                     rot_valid,
    input  wire        [       6:0] uw_len,
    input  wire        [      12:0] frame_len,
    input  wire signed [      15:0] verify_phase,
    input  wire signed [      23:0] verify_freq,
    input  wire signed [      15:0] corr_phase,
    input  wire signed [      15:0] lock_phase,
    input  wire                     lock_post,
    input  wire                     slip,
    input  wire                     jumped,
    input  wire        [      15:0] amp,
    input  wire        [      15:0] noise,
    output wire                     cstep_valid,
    output wire        [       5:0] cstep_ch,
    output wire        [      15:0] cstep_symnum,
    output wire        [      15:0] cstep_phase,
    output wire        [      23:0] cstep_freq,
    output wire                     cstep_clear,
    output reg                      cmode_valid,
    output reg         [       5:0] cmode_ch,
    output reg         [      15:0] cmode_symnum,
    output reg         [       1:0] cmode_mode,
    output reg                      cmode_clear,
    output reg                      tgear_valid,
    output reg         [       5:0] tgear_ch,
    output reg         [      15:0] tgear_symnum,
    output reg                      tgear_acq,
    output wire        [NUM_CH-1:0] whole_vec,
    output reg                      m_fs_valid,
    output reg         [       5:0] m_fs_ch,
    output reg                      m_fs_epoch,
    output reg         [      11:0] m_fs_i,
    output reg         [      11:0] m_fs_q,
    output reg         [       1:0] m_fs_mod,
    output reg                      m_fs_sof,
    output reg                      m_fs_slip,
    output reg         [       9:0] m_fs_rot,
    output reg         [      15:0] m_fs_amp,
    output reg         [      15:0] m_fs_noise,
    output reg         [       1:0] m_fs_llr_shift,
    output wire                     event_valid,
    output wire        [       5:0] event_ch,
    output wire                     event_lock,
    output wire                     event_loss,
    output wire                     event_slip,
    output wire                     event_miss,
    output wire                     noise_valid,
    output wire        [      15:0] noise_value
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ROW_W = 1 + ROT_W + 16 + 16;
  localparam [SYMNUM_W-1:0] STEP_OFFSET = STEP_MARGIN[SYMNUM_W-1:0];

  // Jump confirmation
  wire                       lock_confirmed;
  wire                       lock_ok15;
  wire                       withhold15;

  // Posts and estimates of the last unique word
  wire                       row_wr_valid;
  wire        [   ROW_W-1:0] row_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [        15:0] step_rot_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [   ROW_W-1:0] row_rd_data;
  wire                       unused_row_fresh;
  wire                       row_slip;
  wire        [   ROT_W-1:0] row_rot;
  wire        [        15:0] row_amp;
  wire        [        15:0] row_noise;
  wire                       amp_update;

  // Carrier handover
  wire                       post_verify;
  wire                       post_refine;
  wire                       post_lock;
  wire                       handover_mode_valid;
  wire        [         1:0] handover_mode;
  wire                       slip_counted;
  wire signed [        15:0] refine_phase;
  wire signed [        23:0] refine_freq;
  wire        [  NUM_CH-1:0] withhold_vec;
  wire        [        16:0] freq_bound;

  // Phase step posts on their way to the port
  wire                       post15;
  wire        [SYMNUM_W-1:0] step_symnum;

  assign amp_update = ev_verify_found || lock_ok15;

  // Confirm a jump in LOCK before its step, slip and payload are used
  ipk_frame_sync_confirm #(
      .NUM_CH(NUM_CH)
  ) u_confirm (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .slot15_live  (slot15_live),
      .slot15_ch    (slot15_ch),
      .lock_found   (ev_lock_found),
      .other_end    (ev_verify_found || ev_lock_miss || ev_loss),
      .jumped       (jumped),
      .amp          (amp),
      .amp_last     (row_amp),
      .confirmed    (lock_confirmed),
      .withhold     (withhold15)
  );

  assign lock_ok15 = ev_lock_found && lock_confirmed;

  // Take 1 / (2 L8) for the slot in cycle 15
  ipk_frame_sync_bound u_bound (
      .clk      (clk),
      .frame_len(slot12_frame_len),
      .bound    (freq_bound)
  );

  // Hand the carrier over from the frequency loop to the phase loop
  ipk_frame_sync_handover #(
      .NUM_CH(NUM_CH)
  ) u_handover (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .slot14_valid (slot14_valid),
      .slot14_ch    (slot14_ch),
      .slot15_live  (slot15_live),
      .slot15_ch    (slot15_ch),
      .slot15_symnum(slot15_symnum),
      .mod          (mod),
      .uw_len       (uw_len),
      .frame_len    (frame_len),
      .hit          (ev_hit),
      .verify_found (ev_verify_found),
      .lock_found   (ev_lock_found),
      .lock_miss    (ev_lock_miss),
      .loss         (ev_loss),
      .apply        (ev_apply),
      .slip         (slip && lock_confirmed),
      .lock_post    (lock_post && lock_confirmed),
      .mark_window  (mark_window),
      .mark_late    (mark_late),
      .quarter_freq (verify_freq),
      .bound        (freq_bound),
      .corr_phase   (corr_phase),
      .post_verify  (post_verify),
      .post_refine  (post_refine),
      .post_lock    (post_lock),
      .mode_valid   (handover_mode_valid),
      .mode         (handover_mode),
      .slip_counted (slip_counted),
      .refine_phase (refine_phase),
      .refine_freq  (refine_freq),
      .whole_vec    (whole_vec),
      .withhold_vec (withhold_vec)
  );

  // Post mode changes and timing gears for S = E + 24. A hit posts hold for
  // j + 24, a whole frame before the next mode post of the channel.
  always @(posedge clk) begin
    if (!rst_n) begin
      cmode_valid <= 1'b0;
      tgear_valid <= 1'b0;
    end else begin
      cmode_valid <= slot15_live && (ev_loss || ev_verify_miss || ev_hit || handover_mode_valid);
      tgear_valid <= slot15_live && (ev_loss || ev_track);
    end
  end

  always @(posedge clk) begin
    cmode_ch <= slot15_ch;
    cmode_symnum <= slot15_symnum + STEP_OFFSET;
    if (ev_loss || ev_verify_miss) begin
      cmode_mode <= CMODE_FREQ;
    end else if (ev_hit) begin
      cmode_mode <= CMODE_HOLD;
    end else begin
      cmode_mode <= handover_mode;
    end
    cmode_clear <= ev_loss;
    tgear_ch <= slot15_ch;
    tgear_symnum <= slot15_symnum + STEP_OFFSET;
    tgear_acq <= ev_loss;
  end

  // Delay every phase step by the cycles of the refinement
  assign post15 = slot15_live && (post_verify || post_refine || post_lock || ev_loss);
  assign step_rot_full = lock_phase + 16'd32;
  assign step_symnum = slot15_symnum + STEP_OFFSET;

  ipk_frame_sync_step #(
      .NUM_CH(NUM_CH)
  ) u_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .epoch_vec   (epoch_vec),
      .post_valid  (post15),
      .post_verify (post_verify),
      .post_refine (post_refine),
      .post_clear  (ev_loss),
      .post_epoch  (slot15_epoch),
      .post_ch     (slot15_ch),
      .post_symnum (step_symnum),
      .verify_phase(verify_phase),
      .verify_freq (verify_freq),
      .lock_phase  (lock_phase),
      .refine_phase(refine_phase),
      .refine_freq (refine_freq),
      .cstep_valid (cstep_valid),
      .cstep_ch    (cstep_ch),
      .cstep_symnum(cstep_symnum),
      .cstep_phase (cstep_phase),
      .cstep_freq  (cstep_freq),
      .cstep_clear (cstep_clear)
  );

  // Write the estimates back in the release cycle
  assign row_wr_valid = slot15_live && (ev_verify_found || ev_lock_found || ev_lock_miss ||
                                        ev_loss);
  assign row_wr_data = {
    slip_counted,
    post_lock ? step_rot_full[15:6] : {ROT_W{1'b0}},
    amp_update ? amp : row_amp,
    amp_update ? noise : row_noise
  };

  // Report unique-word events and the new noise estimate for the registers
  assign event_valid = row_wr_valid;
  assign event_ch = slot15_ch;
  assign event_lock = ev_verify_found;
  assign event_loss = ev_loss;
  assign event_slip = slip_counted;
  assign event_miss = ev_lock_miss || ev_loss;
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
      .rd_valid     (slot14_valid),
      .rd_ch        (slot14_ch),
      .rd_data      (row_rd_data),
      .rd_fresh     (unused_row_fresh),
      .wr_valid     (row_wr_valid),
      .wr_ch        (slot15_ch),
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
      m_fs_valid <= slot15_live && payload && !withhold_vec[slot15_ch[IDX_W-1:0]] && !withhold15;
    end
  end

  always @(posedge clk) begin
    m_fs_ch        <= slot15_ch;
    m_fs_epoch     <= slot15_epoch;
    m_fs_i         <= sym15_i;
    m_fs_q         <= sym15_q;
    m_fs_mod       <= mod;
    m_fs_llr_shift <= llr_shift;
    m_fs_sof       <= sof;
    m_fs_slip      <= sof && row_slip;
    m_fs_rot       <= rot_valid ? row_rot : {ROT_W{1'b0}};
    m_fs_amp       <= row_amp;
    m_fs_noise     <= row_noise;
  end

endmodule
