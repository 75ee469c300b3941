// Multichannel PSK demodulator top level

module ipk_demod #(
    parameter integer NUM_CH  = 64,
    parameter integer MAX_SPS = 32
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_axis_tvalid,
    input  wire [31:0] s_axis_tdata,
    input  wire [ 5:0] s_axis_tuser,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [23:0] m_axis_tdata,
    output wire [ 9:0] m_axis_tuser,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    output wire        irq
);

  `include "ipk_params.vh"

  localparam integer NUM_HB = (MAX_SPS > 16) ? 3 : 2;

  // Control broadcasts
  wire                  cfg_valid;
  wire [      CH_W-1:0] cfg_ch;
  wire [CFG_WORD_W-1:0] cfg_word;
  wire [          31:0] cfg_data;
  wire                  cfg_bank;
  // Every unit now takes held commits into its own bank, so only the control checker reads the
  // commit flag of the broadcast
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  cfg_commit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  coef_valid;
  wire [           1:0] coef_set;
  wire [           4:0] coef_idx;
  wire [    COEF_W-1:0] coef_data;
  wire [    NUM_CH-1:0] enable_vec;
  wire [    NUM_CH-1:0] apply_vec;
  wire [    NUM_CH-1:0] epoch_vec;
  wire                  restart_valid;
  wire [      CH_W-1:0] restart_ch;

  // Events and status for registers
  wire                  in_accept;
  wire                  in_discard;
  wire                  in_spacing_valid;
  wire [      CH_W-1:0] in_spacing_ch;
  wire                  out_symbol;
  wire                  drop_symbol_valid;
  wire [      CH_W-1:0] drop_symbol_ch;
  wire                  drop_frame_valid;
  wire [      CH_W-1:0] drop_frame_ch;
  wire                  drop_flush_valid;
  wire [      CH_W-1:0] drop_flush_ch;
  wire [           4:0] drop_flush_count;
  wire [  2*NUM_CH-1:0] fs_state_vec;
  wire                  fs_event_valid;
  wire [      CH_W-1:0] fs_event_ch;
  wire                  fs_event_lock;
  wire                  fs_event_loss;
  wire                  fs_event_slip;
  wire                  fs_event_miss;
  wire                  fs_noise_valid;
  wire [          15:0] fs_noise_value;
  wire                  carrier_valid;
  wire [      CH_W-1:0] carrier_ch;
  wire [           1:0] carrier_mode;
  wire [    FREQ_W-1:0] carrier_freq;
  wire                  agc_valid;
  wire [      CH_W-1:0] agc_ch;
  wire [          11:0] agc_gain;

  // Ingress to decimator
  wire                  smp0_valid;
  wire [      CH_W-1:0] smp0_ch;
  wire                  smp0_epoch;
  wire [           2:0] smp0_tag;
  wire [    SAMP_W-1:0] smp0_i;
  wire [    SAMP_W-1:0] smp0_q;

  // Decimator to timing front
  wire                  smp1_valid;
  wire [      CH_W-1:0] smp1_ch;
  wire                  smp1_epoch;
  wire [           1:0] smp1_k;
  wire [    SAMP_W-1:0] smp1_i;
  wire [    SAMP_W-1:0] smp1_q;

  // Timing front to carrier front
  wire                  ip0_valid;
  wire [      CH_W-1:0] ip0_ch;
  wire                  ip0_epoch;
  wire [           1:0] ip0_count;
  wire [           1:0] ip0_ontime;
  wire [    SAMP_W-1:0] ip0_i0;
  wire [    SAMP_W-1:0] ip0_q0;
  wire [    SAMP_W-1:0] ip0_i1;
  wire [    SAMP_W-1:0] ip0_q1;
  wire [  SYMNUM_W-1:0] ip0_symnum;
  wire                  ip0_bank;
  wire                  ip0_apply;

  // Carrier front to matched filter
  wire                  ip1_valid;
  wire [      CH_W-1:0] ip1_ch;
  wire                  ip1_epoch;
  wire [           1:0] ip1_count;
  wire [           1:0] ip1_ontime;
  wire [    SAMP_W-1:0] ip1_i0;
  wire [    SAMP_W-1:0] ip1_q0;
  wire [    SAMP_W-1:0] ip1_i1;
  wire [    SAMP_W-1:0] ip1_q1;
  wire [  SYMNUM_W-1:0] ip1_symnum;
  wire                  ip1_bank;
  wire                  ip1_apply;

  // Matched filter to timing back, carrier back and frame sync
  wire                  sy_valid;
  wire [      CH_W-1:0] sy_ch;
  wire                  sy_epoch;
  wire                  sy_ontime;
  wire [     SYM_W-1:0] sy_i;
  wire [     SYM_W-1:0] sy_q;
  wire [  SYMNUM_W-1:0] sy_symnum;
  wire                  sy_acq;
  wire                  sy_hold;
  wire                  sy_bank;
  wire                  sy_apply;

  // Loop rings
  wire                  tring_wr_valid;
  wire [      CH_W-1:0] tring_wr_ch;
  wire [RING_IDX_W-1:0] tring_wr_idx;
  wire [    TNCO_W-1:0] tring_wr_data;
  wire                  cring_wr_valid;
  wire [      CH_W-1:0] cring_wr_ch;
  wire [RING_IDX_W-1:0] cring_wr_idx;
  wire [    FREQ_W-1:0] cring_wr_data;

  // Frame sync posts
  wire                  cstep_valid;
  wire [      CH_W-1:0] cstep_ch;
  wire [  SYMNUM_W-1:0] cstep_symnum;
  wire [   PHASE_W-1:0] cstep_phase;
  wire [    FREQ_W-1:0] cstep_freq;
  wire                  cstep_clear;
  wire                  cmode_valid;
  wire [      CH_W-1:0] cmode_ch;
  wire [  SYMNUM_W-1:0] cmode_symnum;
  wire [           1:0] cmode_mode;
  wire                  cmode_clear;
  wire                  tgear_valid;
  wire [      CH_W-1:0] tgear_ch;
  wire [  SYMNUM_W-1:0] tgear_symnum;
  wire                  tgear_acq;
  wire                  apost_valid;
  wire [      CH_W-1:0] apost_ch;
  wire [  SYMNUM_W-1:0] apost_symnum;
  wire                  apost_bank;

  // Held commits between control and frame sync
  wire                  commit_valid;
  wire [      CH_W-1:0] commit_ch;
  wire                  applied_valid;
  wire [      CH_W-1:0] applied_ch;

  // Frame sync to demapper
  wire                  fs_valid;
  wire [      CH_W-1:0] fs_ch;
  wire                  fs_epoch;
  wire [     SYM_W-1:0] fs_i;
  wire [     SYM_W-1:0] fs_q;
  wire [           1:0] fs_mod;
  wire                  fs_sof;
  wire                  fs_slip;
  wire [     ROT_W-1:0] fs_rot;
  wire [   SCALE_W-1:0] fs_amp;
  wire [   SCALE_W-1:0] fs_noise;
  wire [           1:0] fs_llr_shift;

  // Demapper to output FIFOs
  wire                  dm_valid;
  wire [      CH_W-1:0] dm_ch;
  wire                  dm_epoch;
  wire [   3*LLR_W-1:0] dm_llr;
  wire [           1:0] dm_mod;
  wire                  dm_sof;
  wire                  dm_slip;

  // Switch beats and sessions between the control, ingress and timing front
  wire                  restart_now_valid;
  wire [      CH_W-1:0] restart_now_ch;
  wire                  switch_valid;
  wire [      CH_W-1:0] switch_ch;
  wire                  session_valid;
  wire [      CH_W-1:0] session_ch;
  wire [    NUM_CH-1:0] sps_change_vec;
  wire [    NUM_CH-1:0] bank_vec;
  wire                  spost_valid;
  wire [      CH_W-1:0] spost_ch;
  wire [           8:0] spost_last;
  wire                  spost_bank;

  ipk_control #(
      .NUM_CH (NUM_CH),
      .MAX_SPS(MAX_SPS),
      .NUM_HB (NUM_HB)
  ) u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .cfg_valid        (cfg_valid),
      .cfg_ch           (cfg_ch),
      .cfg_word         (cfg_word),
      .cfg_data         (cfg_data),
      .cfg_bank         (cfg_bank),
      .cfg_commit       (cfg_commit),
      .commit_valid     (commit_valid),
      .commit_ch        (commit_ch),
      .applied_valid    (applied_valid),
      .applied_ch       (applied_ch),
      .coef_valid       (coef_valid),
      .coef_set         (coef_set),
      .coef_idx         (coef_idx),
      .coef_data        (coef_data),
      .enable_vec       (enable_vec),
      .apply_vec        (apply_vec),
      .epoch_vec        (epoch_vec),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .restart_now_valid(restart_now_valid),
      .restart_now_ch   (restart_now_ch),
      .switch_valid     (switch_valid),
      .switch_ch        (switch_ch),
      .session_valid    (session_valid),
      .session_ch       (session_ch),
      .sps_change_vec   (sps_change_vec),
      .bank_vec         (bank_vec),
      .in_accept        (in_accept),
      .in_discard       (in_discard),
      .in_spacing_valid (in_spacing_valid),
      .in_spacing_ch    (in_spacing_ch),
      .out_symbol       (out_symbol),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_frame_ch    (drop_frame_ch),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count),
      .fs_state_vec     (fs_state_vec),
      .fs_event_valid   (fs_event_valid),
      .fs_event_ch      (fs_event_ch),
      .fs_event_lock    (fs_event_lock),
      .fs_event_loss    (fs_event_loss),
      .fs_event_slip    (fs_event_slip),
      .fs_event_miss    (fs_event_miss),
      .fs_noise_valid   (fs_noise_valid),
      .fs_noise         (fs_noise_value),
      .beat_valid       (m_axis_tvalid),
      .beat_ready       (m_axis_tready),
      .beat_ch          (m_axis_tuser[5:0]),
      .carrier_valid    (carrier_valid),
      .carrier_ch       (carrier_ch),
      .carrier_mode     (carrier_mode),
      .carrier_freq     (carrier_freq),
      .agc_valid        (agc_valid),
      .agc_ch           (agc_ch),
      .agc_gain         (agc_gain)
  );

  ipk_ingress #(
      .NUM_CH(NUM_CH),
      .NUM_HB(NUM_HB)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .enable_vec       (enable_vec),
      .apply_vec        (apply_vec),
      .epoch_vec        (epoch_vec),
      .cfg_valid        (cfg_valid),
      .cfg_ch           (cfg_ch),
      .cfg_word         (cfg_word),
      .cfg_data         (cfg_data),
      .cfg_bank         (cfg_bank),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .restart_now_valid(restart_now_valid),
      .restart_now_ch   (restart_now_ch),
      .sps_change_vec   (sps_change_vec),
      .spost_valid      (spost_valid),
      .spost_ch         (spost_ch),
      .spost_last       (spost_last),
      .spost_bank       (spost_bank),
      .switch_valid     (switch_valid),
      .switch_ch        (switch_ch),
      .session_valid    (session_valid),
      .session_ch       (session_ch),
      .in_accept        (in_accept),
      .in_discard       (in_discard),
      .spacing_valid    (in_spacing_valid),
      .spacing_ch       (in_spacing_ch),
      .m_smp_valid      (smp0_valid),
      .m_smp_ch         (smp0_ch),
      .m_smp_epoch      (smp0_epoch),
      .m_smp_tag        (smp0_tag),
      .m_smp_i          (smp0_i),
      .m_smp_q          (smp0_q),
      .agc_valid        (agc_valid),
      .agc_ch           (agc_ch),
      .agc_gain         (agc_gain)
  );

  ipk_decimator #(
      .NUM_CH(NUM_CH),
      .NUM_HB(NUM_HB)
  ) u_decimator (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_smp_valid  (smp0_valid),
      .s_smp_ch     (smp0_ch),
      .s_smp_epoch  (smp0_epoch),
      .s_smp_tag    (smp0_tag),
      .s_smp_i      (smp0_i),
      .s_smp_q      (smp0_q),
      .m_smp_valid  (smp1_valid),
      .m_smp_ch     (smp1_ch),
      .m_smp_epoch  (smp1_epoch),
      .m_smp_k      (smp1_k),
      .m_smp_i      (smp1_i),
      .m_smp_q      (smp1_q)
  );

  ipk_timing_front #(
      .NUM_CH(NUM_CH),
      .NUM_HB(NUM_HB)
  ) u_timing_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (cfg_bank),
      .bank_vec      (bank_vec),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_smp_valid   (smp1_valid),
      .s_smp_ch      (smp1_ch),
      .s_smp_epoch   (smp1_epoch),
      .s_smp_k       (smp1_k),
      .s_smp_i       (smp1_i),
      .s_smp_q       (smp1_q),
      .tring_wr_valid(tring_wr_valid),
      .tring_wr_ch   (tring_wr_ch),
      .tring_wr_idx  (tring_wr_idx),
      .tring_wr_data (tring_wr_data),
      .apost_valid   (apost_valid),
      .apost_ch      (apost_ch),
      .apost_symnum  (apost_symnum),
      .apost_bank    (apost_bank),
      .spost_valid   (spost_valid),
      .spost_ch      (spost_ch),
      .spost_last    (spost_last),
      .spost_bank    (spost_bank),
      .m_ip_valid    (ip0_valid),
      .m_ip_ch       (ip0_ch),
      .m_ip_epoch    (ip0_epoch),
      .m_ip_count    (ip0_count),
      .m_ip_ontime   (ip0_ontime),
      .m_ip_i0       (ip0_i0),
      .m_ip_q0       (ip0_q0),
      .m_ip_i1       (ip0_i1),
      .m_ip_q1       (ip0_q1),
      .m_ip_symnum   (ip0_symnum),
      .m_ip_bank     (ip0_bank),
      .m_ip_apply    (ip0_apply)
  );

  ipk_carrier_front #(
      .NUM_CH(NUM_CH)
  ) u_carrier_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_ip_valid    (ip0_valid),
      .s_ip_ch       (ip0_ch),
      .s_ip_epoch    (ip0_epoch),
      .s_ip_count    (ip0_count),
      .s_ip_ontime   (ip0_ontime),
      .s_ip_i0       (ip0_i0),
      .s_ip_q0       (ip0_q0),
      .s_ip_i1       (ip0_i1),
      .s_ip_q1       (ip0_q1),
      .s_ip_symnum   (ip0_symnum),
      .s_ip_bank     (ip0_bank),
      .s_ip_apply    (ip0_apply),
      .cring_wr_valid(cring_wr_valid),
      .cring_wr_ch   (cring_wr_ch),
      .cring_wr_idx  (cring_wr_idx),
      .cring_wr_data (cring_wr_data),
      .cstep_valid   (cstep_valid),
      .cstep_ch      (cstep_ch),
      .cstep_symnum  (cstep_symnum),
      .cstep_phase   (cstep_phase),
      .cstep_freq    (cstep_freq),
      .cstep_clear   (cstep_clear),
      .m_ip_valid    (ip1_valid),
      .m_ip_ch       (ip1_ch),
      .m_ip_epoch    (ip1_epoch),
      .m_ip_count    (ip1_count),
      .m_ip_ontime   (ip1_ontime),
      .m_ip_i0       (ip1_i0),
      .m_ip_q0       (ip1_q0),
      .m_ip_i1       (ip1_i1),
      .m_ip_q1       (ip1_q1),
      .m_ip_symnum   (ip1_symnum),
      .m_ip_bank     (ip1_bank),
      .m_ip_apply    (ip1_apply)
  );

  ipk_matched_filter #(
      .NUM_CH(NUM_CH)
  ) u_matched_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .cfg_valid    (cfg_valid),
      .cfg_ch       (cfg_ch),
      .cfg_bank     (cfg_bank),
      .cfg_word     (cfg_word),
      .cfg_data     (cfg_data),
      .coef_valid   (coef_valid),
      .coef_set     (coef_set),
      .coef_idx     (coef_idx),
      .coef_data    (coef_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_ip_valid   (ip1_valid),
      .s_ip_ch      (ip1_ch),
      .s_ip_epoch   (ip1_epoch),
      .s_ip_count   (ip1_count),
      .s_ip_ontime  (ip1_ontime),
      .s_ip_i0      (ip1_i0),
      .s_ip_q0      (ip1_q0),
      .s_ip_i1      (ip1_i1),
      .s_ip_q1      (ip1_q1),
      .s_ip_symnum  (ip1_symnum),
      .s_ip_bank    (ip1_bank),
      .s_ip_apply   (ip1_apply),
      .m_sy_valid   (sy_valid),
      .m_sy_ch      (sy_ch),
      .m_sy_epoch   (sy_epoch),
      .m_sy_ontime  (sy_ontime),
      .m_sy_i       (sy_i),
      .m_sy_q       (sy_q),
      .m_sy_symnum  (sy_symnum),
      .m_sy_acq     (sy_acq),
      .m_sy_hold    (sy_hold),
      .m_sy_bank    (sy_bank),
      .m_sy_apply   (sy_apply)
  );

  ipk_timing_back #(
      .NUM_CH(NUM_CH),
      .NUM_HB(NUM_HB)
  ) u_timing_back (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (cfg_bank),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_sy_valid    (sy_valid),
      .s_sy_ch       (sy_ch),
      .s_sy_epoch    (sy_epoch),
      .s_sy_ontime   (sy_ontime),
      .s_sy_i        (sy_i),
      .s_sy_q        (sy_q),
      .s_sy_symnum   (sy_symnum),
      .s_sy_acq      (sy_acq),
      .s_sy_hold     (sy_hold),
      .s_sy_bank     (sy_bank),
      .tgear_valid   (tgear_valid),
      .tgear_ch      (tgear_ch),
      .tgear_symnum  (tgear_symnum),
      .tgear_acq     (tgear_acq),
      .tring_wr_valid(tring_wr_valid),
      .tring_wr_ch   (tring_wr_ch),
      .tring_wr_idx  (tring_wr_idx),
      .tring_wr_data (tring_wr_data)
  );

  ipk_carrier_back #(
      .NUM_CH(NUM_CH)
  ) u_carrier_back (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (cfg_bank),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_sy_valid    (sy_valid),
      .s_sy_ch       (sy_ch),
      .s_sy_epoch    (sy_epoch),
      .s_sy_ontime   (sy_ontime),
      .s_sy_i        (sy_i),
      .s_sy_q        (sy_q),
      .s_sy_symnum   (sy_symnum),
      .s_sy_acq      (sy_acq),
      .s_sy_hold     (sy_hold),
      .s_sy_bank     (sy_bank),
      .cmode_valid   (cmode_valid),
      .cmode_ch      (cmode_ch),
      .cmode_symnum  (cmode_symnum),
      .cmode_mode    (cmode_mode),
      .cmode_clear   (cmode_clear),
      .cring_wr_valid(cring_wr_valid),
      .cring_wr_ch   (cring_wr_ch),
      .cring_wr_idx  (cring_wr_idx),
      .cring_wr_data (cring_wr_data),
      .status_valid  (carrier_valid),
      .status_ch     (carrier_ch),
      .status_mode   (carrier_mode),
      .status_freq   (carrier_freq)
  );

  ipk_frame_sync #(
      .NUM_CH(NUM_CH)
  ) u_frame_sync (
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
      .s_sy_valid    (sy_valid),
      .s_sy_ch       (sy_ch),
      .s_sy_epoch    (sy_epoch),
      .s_sy_ontime   (sy_ontime),
      .s_sy_i        (sy_i),
      .s_sy_q        (sy_q),
      .s_sy_symnum   (sy_symnum),
      .s_sy_acq      (sy_acq),
      .s_sy_hold     (sy_hold),
      .s_sy_bank     (sy_bank),
      .s_sy_apply    (sy_apply),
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
      .m_fs_valid    (fs_valid),
      .m_fs_ch       (fs_ch),
      .m_fs_epoch    (fs_epoch),
      .m_fs_i        (fs_i),
      .m_fs_q        (fs_q),
      .m_fs_mod      (fs_mod),
      .m_fs_sof      (fs_sof),
      .m_fs_slip     (fs_slip),
      .m_fs_rot      (fs_rot),
      .m_fs_amp      (fs_amp),
      .m_fs_noise    (fs_noise),
      .m_fs_llr_shift(fs_llr_shift),
      .event_valid   (fs_event_valid),
      .event_ch      (fs_event_ch),
      .event_lock    (fs_event_lock),
      .event_loss    (fs_event_loss),
      .event_slip    (fs_event_slip),
      .event_miss    (fs_event_miss),
      .noise_valid   (fs_noise_valid),
      .noise_value   (fs_noise_value)
  );

  ipk_demapper #(
      .NUM_CH(NUM_CH)
  ) u_demapper (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .s_fs_valid    (fs_valid),
      .s_fs_ch       (fs_ch),
      .s_fs_epoch    (fs_epoch),
      .s_fs_i        (fs_i),
      .s_fs_q        (fs_q),
      .s_fs_mod      (fs_mod),
      .s_fs_sof      (fs_sof),
      .s_fs_slip     (fs_slip),
      .s_fs_rot      (fs_rot),
      .s_fs_amp      (fs_amp),
      .s_fs_noise    (fs_noise),
      .s_fs_llr_shift(fs_llr_shift),
      .m_dm_valid    (dm_valid),
      .m_dm_ch       (dm_ch),
      .m_dm_epoch    (dm_epoch),
      .m_dm_llr      (dm_llr),
      .m_dm_mod      (dm_mod),
      .m_dm_sof      (dm_sof),
      .m_dm_slip     (dm_slip)
  );

  ipk_output #(
      .NUM_CH(NUM_CH)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .epoch_vec        (epoch_vec),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .s_dm_valid       (dm_valid),
      .s_dm_ch          (dm_ch),
      .s_dm_epoch       (dm_epoch),
      .s_dm_llr         (dm_llr),
      .s_dm_mod         (dm_mod),
      .s_dm_sof         (dm_sof),
      .s_dm_slip        (dm_slip),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .out_symbol       (out_symbol),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_frame_ch    (drop_frame_ch),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count)
  );

endmodule
