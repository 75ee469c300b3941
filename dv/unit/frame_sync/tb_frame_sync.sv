// Frame sync unit testbench

module tb_frame_sync;

  localparam int NUM_CH = 8;
  localparam int KINDS = 7;
  localparam int FIELDS = 7;
  localparam int K_REL = 0;
  localparam int K_STEP = 1;
  localparam int K_MODE = 2;
  localparam int K_GEAR = 3;
  localparam int K_STATE = 4;
  localparam int K_POST = 5;
  localparam int K_APPLIED = 6;
  localparam int PHASE_TOL = 200;
  localparam int FREQ_TOL = 600;
  localparam int ROT_TOL = 3;
  // Amplitude and noise are expected in sixteenths of their output steps. The
  // symbols are the model's own, so NOISE must lie within the 2 units of its
  // bound (interface specification, Comparison with the reference model), and
  // the amplitude within one step of its 1/16 LSB format.
  localparam int EST_FRAC = 16;
  localparam int AMP_TOL = EST_FRAC;
  localparam int NOISE_TOL = 2 * EST_FRAC;
  localparam int MAIN = 0;
  localparam int ALONE = 1;
  localparam int HELD = 2;
  localparam int HANDOVER = 3;
  localparam int SHIFT = 4;
  localparam int INSTANCES = 5;

  typedef struct packed {
    logic [31:0] sess;
    logic [FIELDS-1:0][31:0] f;
  } rec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Five instances: all channels interleaved, channel 0 alone, the held
  // commits that meet a search hit near their apply symbol, the carrier
  // handover cases, and framing shifts of one symbol in LOCK
  logic [NUM_CH-1:0] epoch_vec[INSTANCES];
  logic cfg_valid[INSTANCES];
  logic [5:0] cfg_ch[INSTANCES];
  logic [4:0] cfg_word[INSTANCES];
  logic [31:0] cfg_data[INSTANCES];
  logic restart_valid[INSTANCES];
  logic [5:0] restart_ch[INSTANCES];
  logic sy_valid[INSTANCES];
  logic [5:0] sy_ch[INSTANCES];
  logic sy_epoch[INSTANCES];
  logic sy_ontime[INSTANCES];
  logic sy_acq[INSTANCES];
  logic sy_hold[INSTANCES];
  logic [11:0] sy_i[INSTANCES];
  logic [11:0] sy_q[INSTANCES];
  logic [15:0] sy_symnum[INSTANCES];
  logic cfg_bank[INSTANCES];
  logic sy_bank[INSTANCES];
  logic sy_apply[INSTANCES];
  logic commit_valid[INSTANCES];
  logic [5:0] commit_ch[INSTANCES];
  logic apost_valid[INSTANCES];
  logic [5:0] apost_ch[INSTANCES];
  logic [15:0] apost_symnum[INSTANCES];
  logic apost_bank[INSTANCES];
  logic applied_valid[INSTANCES];
  logic [5:0] applied_ch[INSTANCES];

  logic cstep_valid[INSTANCES];
  logic [5:0] cstep_ch[INSTANCES];
  logic [15:0] cstep_symnum[INSTANCES];
  logic [15:0] cstep_phase[INSTANCES];
  logic [23:0] cstep_freq[INSTANCES];
  logic cstep_clear[INSTANCES];
  logic cmode_valid[INSTANCES];
  logic [5:0] cmode_ch[INSTANCES];
  logic [15:0] cmode_symnum[INSTANCES];
  logic [1:0] cmode_mode[INSTANCES];
  logic cmode_clear[INSTANCES];
  logic tgear_valid[INSTANCES];
  logic [5:0] tgear_ch[INSTANCES];
  logic [15:0] tgear_symnum[INSTANCES];
  logic tgear_acq[INSTANCES];
  logic [2*NUM_CH-1:0] state_vec[INSTANCES];
  logic fs_valid[INSTANCES];
  logic [5:0] fs_ch[INSTANCES];
  logic fs_epoch[INSTANCES];
  logic [11:0] fs_i[INSTANCES];
  logic [11:0] fs_q[INSTANCES];
  logic [1:0] fs_mod[INSTANCES];
  logic fs_sof[INSTANCES];
  logic fs_slip[INSTANCES];
  logic [9:0] fs_rot[INSTANCES];
  logic [15:0] fs_amp[INSTANCES];
  logic [15:0] fs_noise[INSTANCES];
  logic [1:0] fs_llr_shift[INSTANCES];

  for (genvar d = 0; d < INSTANCES; d++) begin : g_dut
    ipk_frame_sync #(
        .NUM_CH(NUM_CH)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .epoch_vec     (epoch_vec[d]),
        .cfg_valid     (cfg_valid[d]),
        .cfg_ch        (cfg_ch[d]),
        .cfg_word      (cfg_word[d]),
        .cfg_data      (cfg_data[d]),
        .cfg_bank      (cfg_bank[d]),
        .commit_valid  (commit_valid[d]),
        .commit_ch     (commit_ch[d]),
        .restart_valid (restart_valid[d]),
        .restart_ch    (restart_ch[d]),
        .s_sy_valid    (sy_valid[d]),
        .s_sy_ch       (sy_ch[d]),
        .s_sy_epoch    (sy_epoch[d]),
        .s_sy_ontime   (sy_ontime[d]),
        .s_sy_i        (sy_i[d]),
        .s_sy_q        (sy_q[d]),
        .s_sy_symnum   (sy_symnum[d]),
        .s_sy_acq      (sy_acq[d]),
        .s_sy_hold     (sy_hold[d]),
        .s_sy_bank     (sy_bank[d]),
        .s_sy_apply    (sy_apply[d]),
        .cstep_valid   (cstep_valid[d]),
        .cstep_ch      (cstep_ch[d]),
        .cstep_symnum  (cstep_symnum[d]),
        .cstep_phase   (cstep_phase[d]),
        .cstep_freq    (cstep_freq[d]),
        .cstep_clear   (cstep_clear[d]),
        .cmode_valid   (cmode_valid[d]),
        .cmode_ch      (cmode_ch[d]),
        .cmode_symnum  (cmode_symnum[d]),
        .cmode_mode    (cmode_mode[d]),
        .cmode_clear   (cmode_clear[d]),
        .tgear_valid   (tgear_valid[d]),
        .tgear_ch      (tgear_ch[d]),
        .tgear_symnum  (tgear_symnum[d]),
        .tgear_acq     (tgear_acq[d]),
        .fs_state_vec  (state_vec[d]),
        .apost_valid   (apost_valid[d]),
        .apost_ch      (apost_ch[d]),
        .apost_symnum  (apost_symnum[d]),
        .apost_bank    (apost_bank[d]),
        .applied_valid (applied_valid[d]),
        .applied_ch    (applied_ch[d]),
        .m_fs_valid    (fs_valid[d]),
        .m_fs_ch       (fs_ch[d]),
        .m_fs_epoch    (fs_epoch[d]),
        .m_fs_i        (fs_i[d]),
        .m_fs_q        (fs_q[d]),
        .m_fs_mod      (fs_mod[d]),
        .m_fs_sof      (fs_sof[d]),
        .m_fs_slip     (fs_slip[d]),
        .m_fs_rot      (fs_rot[d]),
        .m_fs_amp      (fs_amp[d]),
        .m_fs_noise    (fs_noise[d]),
        .m_fs_llr_shift(fs_llr_shift[d])
    );
  end

  rec_t expect_q[INSTANCES][NUM_CH][KINDS][$];
  logic [FIELDS-1:0][31:0] trace_q[2][KINDS][$];
  int trace_count;
  int session[INSTANCES][NUM_CH];
  logic [1:0] state_seen[INSTANCES][NUM_CH];
  int checked[INSTANCES][KINDS];
  logic [1:0] mod_cfg[INSTANCES][NUM_CH];
  int slips_seen[NUM_CH];
  int handover_released[NUM_CH];
  int errors;
  int cycle;
  int amp_error_max;
  int noise_error_max;
  string out_dir;

  function automatic int abs_int(int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic int wrap_diff(int a, int b, int modulus);
    int d = (a - b) % modulus;
    if (d < 0) d += modulus;
    if (d > modulus / 2) d -= modulus;
    return d;
  endfunction

  function automatic string fields(logic [FIELDS-1:0][31:0] v);
    string s = "";
    for (int k = 0; k < FIELDS; k++) s = {s, $sformatf(" %0d", $signed(v[k]))};
    return s;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Compare one observed event with the next expected one of its kind
  task automatic check(int d, int ch, int kind, logic [FIELDS-1:0][31:0] got);
    rec_t want;
    string what;
    bit bad;
    int amp_error;
    int noise_error;
    if (expect_q[d][ch][kind].size() == 0) begin
      fail($sformatf("instance %0d ch %0d kind %0d: unexpected event %p", d, ch, kind, got));
      return;
    end
    want = expect_q[d][ch][kind].pop_front();
    bad  = (want.sess != session[d][ch]);
    case (kind)
      K_REL: begin
        bad |= (got[0] != want.f[0]) || (got[1] != want.f[1]) || (got[2] != want.f[2]) ||
               (got[3] != want.f[3]);
        bad |= abs_int(wrap_diff(int'(got[4]), int'(want.f[4]), 1024)) > ROT_TOL;
        amp_error   = int'(got[5]) * EST_FRAC - int'(want.f[5]);
        noise_error = int'(got[6]) * EST_FRAC - int'(want.f[6]);
        bad |= abs_int(amp_error) > AMP_TOL;
        bad |= abs_int(noise_error) > NOISE_TOL;
        if (abs_int(amp_error) > abs_int(amp_error_max)) amp_error_max = amp_error;
        if (abs_int(noise_error) > abs_int(noise_error_max)) noise_error_max = noise_error;
      end
      K_STEP: begin
        bad |= (got[0] != want.f[0]) || (got[3] != want.f[3]);
        bad |= abs_int(wrap_diff(int'(got[1]), int'(want.f[1]), 65536)) > PHASE_TOL;
        bad |= abs_int(int'(got[2]) - int'(want.f[2])) > FREQ_TOL;
      end
      default: begin
        bad |= (got[2:0] != want.f[2:0]);
      end
    endcase
    if (bad) begin
      fail($sformatf(
           "instance %0d ch %0d kind %0d sess %0d: got %s want %s",
           d,
           ch,
           kind,
           session[d][ch],
           fields(
               got
           ),
           fields(
               want.f
           )
           ));
    end
    checked[d][kind]++;
  endtask

  // Drive one cycle of a slot file line into instance d
  task automatic drive(int d, int fd, output bit done);
    int v [18];
    int n;
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10],
        v[11],
        v[12],
        v[13],
        v[14],
        v[15],
        v[16],
        v[17]
    );
    done = (n != 18);
    if (done) v = '{default: 0};
    sy_valid[d]      = v[0][0];
    sy_ch[d]         = v[1][5:0];
    sy_epoch[d]      = v[2][0];
    sy_ontime[d]     = v[3][0];
    sy_acq[d]        = v[3][1];
    sy_hold[d]       = v[3][2];
    sy_i[d]          = v[4][11:0];
    sy_q[d]          = v[5][11:0];
    sy_symnum[d]     = v[6][15:0];
    restart_valid[d] = v[7][0];
    restart_ch[d]    = v[8][5:0];
    cfg_valid[d]     = v[9][0];
    cfg_ch[d]        = v[10][5:0];
    cfg_word[d]      = v[11][4:0];
    cfg_data[d]      = v[12];
    cfg_bank[d]      = v[13][0];
    sy_bank[d]       = v[14][0];
    sy_apply[d]      = v[15][0];
    commit_valid[d]  = v[16][0];
    commit_ch[d]     = v[17][5:0];
    if (v[7][0]) epoch_vec[d][v[8]] = ~epoch_vec[d][v[8]];
    if (v[9][0] && v[11] == 1) mod_cfg[d][v[10]] = v[12][1:0];
  endtask

  // Log every output of an instance in order, for the alone comparison
  task automatic trace(int d);
    if (fs_valid[d] && fs_ch[d] == 0)
      trace_q[d][K_REL].push_back({
                                  32'(K_REL),
                                  32'(fs_i[d]),
                                  32'(fs_q[d]),
                                  32'({fs_sof[d], fs_slip[d]}),
                                  32'(fs_rot[d]),
                                  32'(fs_amp[d]),
                                  32'(fs_noise[d])
                                  });
    if (cstep_valid[d] && cstep_ch[d] == 0)
      trace_q[d][K_STEP].push_back({
                                   32'(K_STEP),
                                   32'(cstep_symnum[d]),
                                   32'(cstep_phase[d]),
                                   32'(cstep_freq[d]),
                                   32'(cstep_clear[d]),
                                   32'd0,
                                   32'd0
                                   });
    if (cmode_valid[d] && cmode_ch[d] == 0)
      trace_q[d][K_MODE].push_back({
                                   32'(K_MODE),
                                   32'(cmode_symnum[d]),
                                   32'(cmode_mode[d]),
                                   32'(cmode_clear[d]),
                                   32'd0,
                                   32'd0,
                                   32'd0
                                   });
    if (tgear_valid[d] && tgear_ch[d] == 0)
      trace_q[d][K_GEAR].push_back(
          {32'(K_GEAR), 32'(tgear_symnum[d]), 32'(tgear_acq[d]), 32'd0, 32'd0, 32'd0, 32'd0});
  endtask

  // Load the expected events of one instance
  task automatic load_expect(int d, string name);
    int   fd;
    int   kind;
    int   ch;
    int   sess;
    int   vals [FIELDS];
    rec_t rec;
    fd = $fopen({out_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        kind,
        ch,
        sess,
        vals[0],
        vals[1],
        vals[2],
        vals[3],
        vals[4],
        vals[5],
        vals[6]
    ) == 10) begin
      rec.sess = sess;
      for (int k = 0; k < FIELDS; k++) rec.f[k] = vals[k];
      expect_q[d][ch][kind].push_back(rec);
    end
    $fclose(fd);
    $display("frame_sync: loaded expected events of instance %0d from %s", d, name);
  endtask

  // Check the outputs of instance d in the cycle that just ended
  task automatic check_outputs(int d);
    logic [FIELDS-1:0][31:0] got;
    if (fs_valid[d]) begin
      got = {
        32'(fs_noise[d]),
        32'(fs_amp[d]),
        32'(fs_rot[d]),
        32'(fs_slip[d]),
        32'(fs_sof[d]),
        32'($signed(fs_q[d])),
        32'($signed(fs_i[d]))
      };
      if (fs_mod[d] != mod_cfg[d][fs_ch[d]] || fs_llr_shift[d] != 2'd3 ||
          fs_epoch[d] !== sy_epoch_of(
              d, fs_ch[d]
          ))
        fail("released symbol carries wrong mode, shift or epoch");
      if (d == MAIN && fs_slip[d]) slips_seen[fs_ch[d]]++;
      if (d == HANDOVER) handover_released[fs_ch[d]]++;
      check(d, fs_ch[d], K_REL, got);
    end
    if (cstep_valid[d])
      check(d, cstep_ch[d], K_STEP, {
            96'd0,
            32'(cstep_clear[d]),
            32'($signed(cstep_freq[d])),
            32'(cstep_phase[d]),
            32'(cstep_symnum[d])
            });
    if (cmode_valid[d])
      check(d, cmode_ch[d], K_MODE, {
            128'd0, 32'(cmode_clear[d]), 32'(cmode_mode[d]), 32'(cmode_symnum[d])});
    if (tgear_valid[d])
      check(d, tgear_ch[d], K_GEAR, {160'd0, 32'(tgear_acq[d]), 32'(tgear_symnum[d])});
    if (apost_valid[d])
      check(d, apost_ch[d], K_POST, {160'd0, 32'(apost_bank[d]), 32'(apost_symnum[d])});
    if (applied_valid[d]) check(d, applied_ch[d], K_APPLIED, {224'd0});
    for (int c = 0; c < NUM_CH; c++) begin
      if (state_vec[d][2*c+:2] != state_seen[d][c]) begin
        state_seen[d][c] = state_vec[d][2*c+:2];
        check(d, c, K_STATE, {192'd0, 32'(state_seen[d][c])});
      end
    end
    if (restart_valid[d]) begin
      session[d][restart_ch[d]]++;
      state_seen[d][restart_ch[d]] = 2'd0;
      $display("frame_sync: cycle %0d restart of channel %0d", cycle, restart_ch[d]);
    end
  endtask

  initial begin
    int fd_slots;
    int fd_alone;
    int fd_held;
    int fd_handover;
    bit done_main;
    bit done_alone;
    bit done_held;
    bit done_handover;
    int fd_shift;
    bit done_shift;
    int pending;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    load_expect(MAIN, "expect.txt");
    load_expect(HELD, "held_expect.txt");
    load_expect(HANDOVER, "handover_expect.txt");
    load_expect(SHIFT, "shift_expect.txt");

    fd_slots = $fopen({out_dir, "/slots.txt"}, "r");
    fd_alone = $fopen({out_dir, "/alone.txt"}, "r");
    fd_held = $fopen({out_dir, "/held_slots.txt"}, "r");
    fd_handover = $fopen({out_dir, "/handover_slots.txt"}, "r");
    fd_shift = $fopen({out_dir, "/shift_slots.txt"}, "r");
    if (fd_slots == 0 || fd_alone == 0 || fd_held == 0 || fd_handover == 0 || fd_shift == 0)
      $fatal(1, "cannot open slot files");

    for (int d = 0; d < INSTANCES; d++) begin
      epoch_vec[d] = '0;
      drive(d, 0, done_main);
    end
    session = '{default: 0};
    slips_seen = '{default: 0};
    handover_released = '{default: 0};
    state_seen = '{default: 2'd0};
    errors = 0;
    checked = '{default: 0};
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    done_main = 1'b0;
    done_alone = 1'b0;
    done_held = 1'b0;
    done_handover = 1'b0;
    done_shift = 1'b0;
    cycle = 0;
    while (!done_main || !done_alone || !done_held || !done_handover || !done_shift) begin
      if (!done_main) drive(MAIN, fd_slots, done_main);
      else drive(MAIN, 0, done_main);
      if (!done_alone) drive(ALONE, fd_alone, done_alone);
      else drive(ALONE, 0, done_alone);
      if (!done_held) drive(HELD, fd_held, done_held);
      else drive(HELD, 0, done_held);
      if (!done_handover) drive(HANDOVER, fd_handover, done_handover);
      else drive(HANDOVER, 0, done_handover);
      if (!done_shift) drive(SHIFT, fd_shift, done_shift);
      else drive(SHIFT, 0, done_shift);
      @(posedge clk);

      check_outputs(MAIN);
      check_outputs(HELD);
      check_outputs(HANDOVER);
      check_outputs(SHIFT);
      if (apost_valid[ALONE] || applied_valid[ALONE]) fail("channel 0 alone posted an apply point");
      trace(MAIN);
      trace(ALONE);
      if (cycle % 5000 == 0) begin
        $display("frame_sync: cycle %0d, checked rel %0d step %0d mode %0d gear %0d state %0d",
                 cycle, checked[MAIN][0], checked[MAIN][1], checked[MAIN][2], checked[MAIN][3],
                 checked[MAIN][4]);
      end
      @(negedge clk);
      cycle++;
    end
    repeat (40) @(posedge clk);

    pending = 0;
    foreach (expect_q[d, c, k]) begin
      if (expect_q[d][c][k].size() != 0) begin
        pending += expect_q[d][c][k].size();
        $display("ERROR: instance %0d ch %0d kind %0d: %0d expected events never seen, next %p", d,
                 c, k, expect_q[d][c][k].size(), expect_q[d][c][k][0]);
      end
    end
    if (pending != 0) errors++;

    // Channel 0 alone must post and release exactly as among the others. The
    // order between kinds is free, because phase steps leave 7 cycles after
    // mode posts and released symbols.
    trace_count = 0;
    for (int k = 0; k < KINDS; k++) begin
      trace_count += trace_q[1][k].size();
      if (trace_q[0][k].size() != trace_q[1][k].size()) begin
        fail($sformatf(
             "channel 0 alone gave %0d events of kind %0d, interleaved %0d",
             trace_q[1][k].size(),
             k,
             trace_q[0][k].size()
             ));
        continue;
      end
      foreach (trace_q[0][k][e]) begin
        if (trace_q[0][k][e] != trace_q[1][k][e]) begin
          fail($sformatf(
               "channel 0 alone differs at event %0d of kind %0d: alone%s interleaved%s",
               e,
               k,
               fields(
                   trace_q[1][k][e]
               ),
               fields(
                   trace_q[0][k][e]
               )
               ));
          break;
        end
      end
    end
    if (trace_count == 0) fail("channel 0 alone gave no events");

    $display("frame_sync: checked rel %0d step %0d mode %0d gear %0d state %0d, alone events %0d",
             checked[MAIN][0], checked[MAIN][1], checked[MAIN][2], checked[MAIN][3],
             checked[MAIN][4], trace_count);
    for (int c = 0; c < NUM_CH; c++) begin
      if (slips_seen[c] != 0) $display("frame_sync: channel %0d slip flags %0d", c, slips_seen[c]);
    end
    $display("frame_sync: checked apply posts %0d, applied %0d", checked[MAIN][K_POST],
             checked[MAIN][K_APPLIED]);
    $display("frame_sync: held commits, checked rel %0d state %0d apply posts %0d applied %0d",
             checked[HELD][K_REL], checked[HELD][K_STATE], checked[HELD][K_POST],
             checked[HELD][K_APPLIED]);
    $display("frame_sync: framing shifts, checked rel %0d state %0d apply posts %0d applied %0d",
             checked[SHIFT][K_REL], checked[SHIFT][K_STATE], checked[SHIFT][K_POST],
             checked[SHIFT][K_APPLIED]);
    $display("frame_sync: largest amplitude error %0d/%0d step, largest NOISE error %0d/%0d unit",
             amp_error_max, EST_FRAC, noise_error_max, EST_FRAC);
    if (errors != 0) $fatal(1, "frame_sync: %0d errors", errors);
    if (checked[MAIN][K_REL] < 1000 || checked[MAIN][K_STEP] < 10 || checked[MAIN][K_MODE] < 15 ||
        checked[MAIN][K_STATE] < 10 || checked[MAIN][K_POST] != 3 || checked[MAIN][K_APPLIED] != 3)
      $fatal(1, "frame_sync: too few events checked");
    if (checked[HELD][K_REL] < 1000 || checked[HELD][K_STATE] != 15 ||
        checked[HELD][K_POST] != 5 || checked[HELD][K_APPLIED] != 5)
      $fatal(1, "frame_sync: too few held commit events checked");
    $display("frame_sync: handover cases, checked rel %0d step %0d mode %0d gear %0d state %0d",
             checked[HANDOVER][K_REL], checked[HANDOVER][K_STEP], checked[HANDOVER][K_MODE],
             checked[HANDOVER][K_GEAR], checked[HANDOVER][K_STATE]);
    for (int c = 0; c < NUM_CH; c++) begin
      $display("frame_sync: handover channel %0d released %0d symbols", c, handover_released[c]);
      if (handover_released[c] == 0)
        $fatal(1, "frame_sync: handover channel %0d released nothing", c);
    end
    if (checked[HANDOVER][K_STEP] < 25 || checked[HANDOVER][K_MODE] < 25)
      $fatal(1, "frame_sync: too few handover events checked");
    if (checked[SHIFT][K_REL] < 3000 || checked[SHIFT][K_STATE] != 19 ||
        checked[SHIFT][K_POST] != 2 || checked[SHIFT][K_APPLIED] != 2)
      $fatal(1, "frame_sync: too few framing shift events checked");
    $display("PASS frame_sync");
    $finish;
  end

  function automatic logic sy_epoch_of(int d, logic [5:0] ch);
    return epoch_vec[d][ch[2:0]];
  endfunction

endmodule
