// Carrier back unit testbench

module tb_carrier_back;

  localparam int NUM_CH = 8;
  localparam int ABS_TOL = 1700;
  localparam int REL_TOL_DIV = 100;
  localparam int STEP_TOL = 400;
  localparam real BIAS_TOL = 1.0;
  localparam int BIAS_MIN_CH = 2;
  localparam int CM_FREQ = 0;
  localparam int SESSIONS = 4;
  localparam int ERRORS_SHOWN = 4;

  typedef struct packed {
    logic [31:0] sess;
    logic [31:0] idx;
    logic [31:0] freq;
    logic [31:0] mode;
  } rec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NUM_CH-1:0] epoch_vec;
  logic cfg_valid;
  logic [5:0] cfg_ch;
  logic [4:0] cfg_word;
  logic [31:0] cfg_data;
  logic restart_valid;
  logic [5:0] restart_ch;
  logic sy_valid;
  logic [5:0] sy_ch;
  logic sy_epoch;
  logic sy_ontime;
  logic [11:0] sy_i;
  logic [11:0] sy_q;
  logic [15:0] sy_symnum;
  logic sy_acq;
  logic sy_hold;
  logic cmode_valid;
  logic [5:0] cmode_ch;
  logic [15:0] cmode_symnum;
  logic [1:0] cmode_mode;
  logic cmode_clear;
  logic cring_wr_valid;
  logic [5:0] cring_wr_ch;
  logic [3:0] cring_wr_idx;
  logic [23:0] cring_wr_data;

  ipk_carrier_back #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (1'b0),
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
      .s_sy_bank     (1'b0),
      .cmode_valid   (cmode_valid),
      .cmode_ch      (cmode_ch),
      .cmode_symnum  (cmode_symnum),
      .cmode_mode    (cmode_mode),
      .cmode_clear   (cmode_clear),
      .cring_wr_valid(cring_wr_valid),
      .cring_wr_ch   (cring_wr_ch),
      .cring_wr_idx  (cring_wr_idx),
      .cring_wr_data (cring_wr_data)
  );

  rec_t expect_q[NUM_CH][$];
  int session[NUM_CH];
  int errors;
  int session_errors[NUM_CH][SESSIONS];
  int checked;
  int worst;
  int worst_step;
  bit have_prev[NUM_CH];
  rec_t prev_want[NUM_CH];
  int prev_got[NUM_CH];
  real freq_step_sum[NUM_CH];
  real freq_step_sq[NUM_CH];
  int freq_steps[NUM_CH];
  string out_dir;
  int beats_fd = 0;

  // Count every error, but print only the first few of each channel and
  // session, so that one run lists every failing session
  task automatic fail(int ch, string msg);
    int sess = (ch < 0) ? 0 : ((session[ch] < SESSIONS) ? session[ch] : SESSIONS - 1);
    errors++;
    if (ch < 0) begin
      $display("ERROR: %s", msg);
      return;
    end
    session_errors[ch][sess]++;
    if (session_errors[ch][sess] <= ERRORS_SHOWN) $display("ERROR: %s", msg);
  endtask

  // Compare one ring write with the model's loop output for that symbol
  task automatic check_write();
    rec_t want;
    int   got;
    int   diff;
    int   ch = int'(cring_wr_ch);
    if (beats_fd != 0)
      $fwrite(beats_fd, "%0t %0d %0d %h\n", $time, cring_wr_ch, cring_wr_idx, cring_wr_data);
    if (expect_q[ch].size() == 0) begin
      fail(ch, $sformatf("ch %0d: unexpected ring write", ch));
      return;
    end
    want = expect_q[ch].pop_front();
    got  = int'($signed(cring_wr_data));
    diff = got - int'($signed(want.freq));
    if (diff < 0) diff = -diff;
    if (diff > worst) worst = diff;
    if (want.sess != session[ch] || want.idx != cring_wr_idx ||
        diff > ABS_TOL + ((got < 0) ? -got : got) / REL_TOL_DIV) begin
      fail(ch, $sformatf(
           "ch %0d sess %0d idx %0d: got %0d want sess %0d idx %0d freq %0d",
           ch,
           session[ch],
           cring_wr_idx,
           got,
           want.sess,
           want.idx,
           $signed(
               want.freq
           )
           ));
    end
    check_step(ch, got, want);
    checked++;
  endtask

  // Compare the change from the previous write of the same session and mode,
  // because the absolute check above scales with the integrator value
  task automatic check_step(int ch, int got, rec_t want);
    int step;
    if (have_prev[ch] && want.sess == prev_want[ch].sess && want.mode == prev_want[ch].mode &&
        want.idx == ((prev_want[ch].idx + 1) & 15)) begin
      step = (got - prev_got[ch]) - (int'($signed(want.freq)) - int'($signed(prev_want[ch].freq)));
      if (want.mode == CM_FREQ) begin
        freq_step_sum[ch] += real'(step);
        freq_step_sq[ch] += real'(step) * real'(step);
        freq_steps[ch]++;
      end
      if (step < 0) step = -step;
      if (step > worst_step) worst_step = step;
      if (step > STEP_TOL)
        fail(ch, $sformatf(
             "ch %0d sess %0d idx %0d mode %0d: step off by %0d LSB",
             ch,
             want.sess,
             want.idx,
             want.mode,
             step
             ));
    end
    have_prev[ch] = 1'b1;
    prev_want[ch] = want;
    prev_got[ch]  = got;
  endtask

  // Hold the mean frequency-mode step to the model, which catches a rounding
  // offset of the wrong sign in the discriminator. One LSB of the detector
  // output is 8 ring LSB at the reset FLL gain. A channel whose mean is too
  // noisy to resolve the bound is reported but not held.
  task automatic check_bias();
    real mean;
    real spread;
    int  held = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (freq_steps[c] < 2) continue;
      mean   = freq_step_sum[c] / freq_steps[c];
      spread = $sqrt(freq_step_sq[c] / freq_steps[c] - mean * mean) / $sqrt(real'(freq_steps[c]));
      $display(
          "carrier_back: ch %0d frequency-mode step bias %.3f LSB over %0d steps, standard error %.3f",
          c, mean, freq_steps[c], spread);
      if (3.0 * spread > BIAS_TOL) continue;
      held++;
      if (mean > BIAS_TOL || mean < -BIAS_TOL)
        fail(-1, $sformatf("ch %0d: frequency-mode step bias %.3f LSB", c, mean));
    end
    if (held < BIAS_MIN_CH) fail(-1, $sformatf("frequency-mode bias held on %0d channels only", held));
  endtask

  initial begin
    int fd;
    int ch;
    int sess;
    int idx;
    int freq;
    int mode;
    int v[18];
    rec_t rec;
    int cycle;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    fd = $fopen({out_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    while ($fscanf(
        fd, "%d %d %d %d %d", ch, sess, idx, freq, mode
    ) == 5) begin
      rec.sess = sess;
      rec.idx  = idx;
      rec.freq = freq;
      rec.mode = mode;
      expect_q[ch].push_back(rec);
    end
    $fclose(fd);
    $display("carrier_back: loaded expected ring writes");

    fd = $fopen({out_dir, "/slots.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open slots.txt");
    beats_fd = $fopen({out_dir, "/beats.txt"}, "w");
    if (beats_fd == 0) $fatal(1, "cannot open beats.txt");
    epoch_vec = '0;
    session = '{default: 0};
    {sy_valid, sy_ch, sy_epoch, sy_ontime, sy_i, sy_q, sy_symnum, sy_acq, sy_hold} = '0;
    {restart_valid, restart_ch, cfg_valid, cfg_ch, cfg_word, cfg_data} = '0;
    {cmode_valid, cmode_ch, cmode_symnum, cmode_mode, cmode_clear} = '0;
    errors = 0;
    session_errors = '{default: '{default: 0}};
    checked = 0;
    worst = 0;
    worst_step = 0;
    have_prev = '{default: 1'b0};
    freq_step_sum = '{default: 0.0};
    freq_step_sq = '{default: 0.0};
    freq_steps = '{default: 0};
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while ($fscanf(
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
    ) == 18) begin
      sy_valid      = v[0][0];
      sy_ch         = v[1][5:0];
      sy_epoch      = v[2][0];
      sy_ontime     = v[3][0];
      sy_acq        = v[3][1];
      sy_hold       = v[3][2];
      sy_i          = v[4][11:0];
      sy_q          = v[5][11:0];
      sy_symnum     = v[6][15:0];
      restart_valid = v[7][0];
      restart_ch    = v[8][5:0];
      cfg_valid     = v[9][0];
      cfg_ch        = v[10][5:0];
      cfg_word      = v[11][4:0];
      cfg_data      = v[12];
      cmode_valid   = v[13][0];
      cmode_ch      = v[14][5:0];
      cmode_symnum  = v[15][15:0];
      cmode_mode    = v[16][1:0];
      cmode_clear   = v[17][0];
      if (restart_valid) epoch_vec[restart_ch] = ~epoch_vec[restart_ch];
      @(posedge clk);
      if (cring_wr_valid) check_write();
      if (restart_valid) begin
        session[restart_ch]++;
        $display("carrier_back: cycle %0d restart of channel %0d", cycle, restart_ch);
      end
      if (cycle % 4000 == 0)
        $display("carrier_back: cycle %0d, %0d ring writes checked", cycle, checked);
      @(negedge clk);
      cycle++;
    end
    {sy_valid, restart_valid, cfg_valid, cmode_valid} = '0;
    repeat (20) begin
      @(posedge clk);
      if (cring_wr_valid) check_write();
    end

    $fclose(beats_fd);
    beats_fd = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (expect_q[c].size() != 0)
        fail(-1, $sformatf("ch %0d: %0d ring writes missing", c, expect_q[c].size()));
    end
    check_bias();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (session_errors[c][s] != 0)
          $display("carrier_back: ch %0d sess %0d, %0d errors", c, s, session_errors[c][s]);
      end
    end
    $display("carrier_back: %0d ring writes checked, worst difference %0d LSB, worst step %0d LSB",
             checked, worst, worst_step);
    if (errors != 0) $fatal(1, "carrier_back: %0d errors", errors);
    if (checked < 5000) $fatal(1, "carrier_back: too few ring writes checked");
    $display("PASS carrier_back");
    $finish;
  end

endmodule
