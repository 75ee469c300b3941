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
    output wire [        15:0] noise_value
);

  localparam integer ACC_W = 17;

  // Quarter sums, power and fields for the evaluation
  wire [8*ACC_W-1:0] sums;
  wire [       29:0] power_sum;
  wire [        6:0] uw_len4;
  wire [        7:0] verify_th4;
  wire [        1:0] mod4;
  wire               locked5;
  wire [        4:0] quarter_len9;
  wire [        1:0] mod9;

  // Pair sums of the quarter products
  wire [       98:0] pair_re;
  wire [       98:0] pair_im;

  // Decision and estimates of each unique word
  wire               found;
  wire [       15:0] verify_phase;
  wire [       23:0] verify_freq;
  wire [       15:0] corr_phase;
  wire [       15:0] lock_phase;
  wire               lock_post;
  wire               slip;
  wire               jumped;
  wire [       15:0] amp;
  wire [       15:0] noise;

  // Slot pipeline, window, search, state machines and release
  ipk_frame_sync_core #(
      .NUM_CH(NUM_CH)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (cfg_bank),
      .commit_valid  (commit_valid),
      .commit_ch     (commit_ch),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_sy_valid    (s_sy_valid),
      .s_sy_ch       (s_sy_ch),
      .s_sy_epoch    (s_sy_epoch),
      .s_sy_ontime   (s_sy_ontime),
      .s_sy_i        (s_sy_i),
      .s_sy_q        (s_sy_q),
      .s_sy_symnum   (s_sy_symnum),
      .s_sy_acq      (s_sy_acq),
      .s_sy_hold     (s_sy_hold),
      .s_sy_bank     (s_sy_bank),
      .s_sy_apply    (s_sy_apply),
      .cstep_valid   (cstep_valid),
      .cstep_ch      (cstep_ch),
      .cstep_symnum  (cstep_symnum),
      .cstep_phase   (cstep_phase),
      .cstep_freq    (cstep_freq),
      .cstep_clear   (cstep_clear),
      .cmode_valid   (cmode_valid),
      .cmode_ch      (cmode_ch),
      .cmode_symnum  (cmode_symnum),
      .cmode_mode    (cmode_mode),
      .cmode_clear   (cmode_clear),
      .tgear_valid   (tgear_valid),
      .tgear_ch      (tgear_ch),
      .tgear_symnum  (tgear_symnum),
      .tgear_acq     (tgear_acq),
      .fs_state_vec  (fs_state_vec),
      .apost_valid   (apost_valid),
      .apost_ch      (apost_ch),
      .apost_symnum  (apost_symnum),
      .apost_bank    (apost_bank),
      .applied_valid (applied_valid),
      .applied_ch    (applied_ch),
      .m_fs_valid    (m_fs_valid),
      .m_fs_ch       (m_fs_ch),
      .m_fs_epoch    (m_fs_epoch),
      .m_fs_i        (m_fs_i),
      .m_fs_q        (m_fs_q),
      .m_fs_mod      (m_fs_mod),
      .m_fs_sof      (m_fs_sof),
      .m_fs_slip     (m_fs_slip),
      .m_fs_rot      (m_fs_rot),
      .m_fs_amp      (m_fs_amp),
      .m_fs_noise    (m_fs_noise),
      .m_fs_llr_shift(m_fs_llr_shift),
      .event_valid   (event_valid),
      .event_ch      (event_ch),
      .event_lock    (event_lock),
      .event_loss    (event_loss),
      .event_slip    (event_slip),
      .event_miss    (event_miss),
      .noise_valid   (noise_valid),
      .noise_value   (noise_value),
      .sums          (sums),
      .power_sum     (power_sum),
      .uw_len4       (uw_len4),
      .verify_th4    (verify_th4),
      .mod4          (mod4),
      .locked5       (locked5),
      .quarter_len9  (quarter_len9),
      .mod9          (mod9),
      .found         (found),
      .verify_phase  (verify_phase),
      .verify_freq   (verify_freq),
      .corr_phase    (corr_phase),
      .lock_phase    (lock_phase),
      .lock_post     (lock_post),
      .slip          (slip),
      .jumped        (jumped),
      .amp           (amp),
      .noise         (noise)
  );

  // Quarter-to-quarter products and their pair sums
  ipk_frame_sync_pairs u_pairs (
      .clk    (clk),
      .p0_re  (sums[0*ACC_W+:ACC_W]),
      .p0_im  (sums[1*ACC_W+:ACC_W]),
      .p1_re  (sums[2*ACC_W+:ACC_W]),
      .p1_im  (sums[3*ACC_W+:ACC_W]),
      .p2_re  (sums[4*ACC_W+:ACC_W]),
      .p2_im  (sums[5*ACC_W+:ACC_W]),
      .p3_re  (sums[6*ACC_W+:ACC_W]),
      .p3_im  (sums[7*ACC_W+:ACC_W]),
      .pair_re(pair_re),
      .pair_im(pair_im)
  );

  // Evaluate the soft correlation
  ipk_frame_sync_eval u_eval (
      .clk             (clk),
      .p0_re           (sums[0*ACC_W+:ACC_W]),
      .p0_im           (sums[1*ACC_W+:ACC_W]),
      .p1_re           (sums[2*ACC_W+:ACC_W]),
      .p1_im           (sums[3*ACC_W+:ACC_W]),
      .p2_re           (sums[4*ACC_W+:ACC_W]),
      .p2_im           (sums[5*ACC_W+:ACC_W]),
      .p3_re           (sums[6*ACC_W+:ACC_W]),
      .p3_im           (sums[7*ACC_W+:ACC_W]),
      .pair_re         (pair_re),
      .pair_im         (pair_im),
      .power           (power_sum),
      .uw_len          (uw_len4),
      .verify_th       (verify_th4),
      .mod             (mod4),
      .locked          (locked5),
      .late_quarter_len(quarter_len9),
      .late_mod        (mod9),
      .found           (found),
      .verify_phase    (verify_phase),
      .verify_freq     (verify_freq),
      .corr_phase      (corr_phase),
      .lock_phase      (lock_phase),
      .lock_post       (lock_post),
      .slip            (slip),
      .jumped          (jumped),
      .amp             (amp),
      .noise           (noise)
  );

endmodule
