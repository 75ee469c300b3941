// Demapper unit testbench


module tb_demapper;

  localparam integer NUM_CH = 64;
  localparam integer LATENCY = 10;
  localparam integer MAX_ROWS = 12288;
  localparam integer COLUMNS = 16;
  localparam real BIAS_TOL = 0.0625;
  localparam integer BIAS_MIN_COUNT = 400;

  typedef struct {
    int unsigned due;
    logic [5:0] ch;
    logic epoch;
    logic [1:0] mod;
    logic sof;
    logic slip;
    int llr[3];
    int exact[3];
    int gain;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_CH-1:0] epoch_vec = '0;
  logic s_fs_valid = 1'b0;
  logic [5:0] s_fs_ch = '0;
  logic s_fs_epoch = 1'b0;
  logic [11:0] s_fs_i = '0;
  logic [11:0] s_fs_q = '0;
  logic [1:0] s_fs_mod = '0;
  logic s_fs_sof = 1'b0;
  logic s_fs_slip = 1'b0;
  logic [9:0] s_fs_rot = '0;
  logic [15:0] s_fs_amp = '0;
  logic [15:0] s_fs_noise = '0;
  logic [1:0] s_fs_llr_shift = '0;
  wire m_dm_valid;
  wire [5:0] m_dm_ch;
  wire m_dm_epoch;
  wire [17:0] m_dm_llr;
  wire [1:0] m_dm_mod;
  wire m_dm_sof;
  wire m_dm_slip;

  int rows[MAX_ROWS][COLUMNS];
  int row_count;
  int amp_frac;
  int noise_shift;
  int exact_scale;
  real bias_sum[3][3];
  int bias_count[3][3];
  expect_t expected[$];
  int unsigned cycle = 0;
  int errors = 0;
  int checked = 0;
  int dropped_stale = 0;
  int worst = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  ipk_demapper #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .s_fs_valid    (s_fs_valid),
      .s_fs_ch       (s_fs_ch),
      .s_fs_epoch    (s_fs_epoch),
      .s_fs_i        (s_fs_i),
      .s_fs_q        (s_fs_q),
      .s_fs_mod      (s_fs_mod),
      .s_fs_sof      (s_fs_sof),
      .s_fs_slip     (s_fs_slip),
      .s_fs_rot      (s_fs_rot),
      .s_fs_amp      (s_fs_amp),
      .s_fs_noise    (s_fs_noise),
      .s_fs_llr_shift(s_fs_llr_shift),
      .m_dm_valid    (m_dm_valid),
      .m_dm_ch       (m_dm_ch),
      .m_dm_epoch    (m_dm_epoch),
      .m_dm_llr      (m_dm_llr),
      .m_dm_mod      (m_dm_mod),
      .m_dm_sof      (m_dm_sof),
      .m_dm_slip     (m_dm_slip)
  );

  task automatic load_vectors();
    string path;
    int fd;
    int status;
    if (!$value$plusargs("out=%s", path)) path = ".";
    fd = $fopen({path, "/vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s/vectors.txt", path);
    status = $fscanf(fd, "%d %d %d %d", row_count, amp_frac, noise_shift, exact_scale);
    if (row_count > MAX_ROWS) $fatal(1, "FAIL: %0d vectors, room for %0d", row_count, MAX_ROWS);
    for (int r = 0; r < row_count; r++) begin
      for (int c = 0; c < COLUMNS; c++) begin
        status = $fscanf(fd, "%d", rows[r][c]);
      end
    end
    $fclose(fd);
    $display("tb: loaded %0d vectors", row_count);
  endtask

  int drive_index = 0;

  // Sum the error against the unrounded model, leaving out saturated LLRs
  task automatic add_bias(logic [1:0] mod, int b, int got, int exact);
    int group;
    group = (mod == 2'd0) ? 0 : (mod == 2'd2) ? 2 : 1;
    if (b > group) return;
    if (exact >= 30 * exact_scale || exact <= -30 * exact_scale) return;
    bias_sum[group][b] += real'(got) - real'(exact) / exact_scale;
    bias_count[group][b]++;
  endtask

  // Hold the mean LLR error of every modulation and bit to a fraction of a
  // step, which catches a rounding offset of the wrong sign ahead of the metric.
  // Only slots where one unit of y moves the output by half a step or more count.
  task automatic check_bias();
    string names[3] = '{"BPSK", "QPSK", "8PSK"};
    real mean;
    for (int group = 0; group < 3; group++) begin
      for (int b = 0; b < 3; b++) begin
        if (bias_count[group][b] == 0) continue;
        mean = bias_sum[group][b] / bias_count[group][b];
        $display("tb: %s LLR%0d mean error %.4f over %0d", names[group], b, mean,
                 bias_count[group][b]);
        if (bias_count[group][b] < BIAS_MIN_COUNT) begin
          $error("%s LLR%0d: only %0d unsaturated values", names[group], b, bias_count[group][b]);
          errors++;
        end else if (mean > BIAS_TOL || mean < -BIAS_TOL) begin
          $error("%s LLR%0d: mean error %.4f, bound %.4f", names[group], b, mean, BIAS_TOL);
          errors++;
        end
      end
    end
  endtask

  // Drive one slot from a vector row
  task automatic drive_row(int r, bit stale);
    logic [5:0] ch;
    ch = 6'($urandom_range(0, NUM_CH - 1));
    drive_index    <= r;
    s_fs_valid     <= 1'b1;
    s_fs_ch        <= ch;
    s_fs_epoch     <= stale ? ~epoch_vec[ch] : epoch_vec[ch];
    s_fs_i         <= 12'(rows[r][0]);
    s_fs_q         <= 12'(rows[r][1]);
    s_fs_mod       <= 2'(rows[r][2]);
    s_fs_sof       <= 1'(rows[r][3]);
    s_fs_slip      <= 1'(rows[r][4]);
    s_fs_rot       <= 10'(rows[r][5]);
    s_fs_amp       <= 16'(rows[r][6]);
    s_fs_noise     <= 16'(rows[r][7]);
    s_fs_llr_shift <= 2'(rows[r][8]);
  endtask

  // Sample the slots that the design takes; an old epoch is a bubble
  always @(posedge clk) begin
    if (rst_n && s_fs_valid) begin
      if (s_fs_epoch != epoch_vec[s_fs_ch]) begin
        dropped_stale++;
      end else begin
        expect_t item;
        item.due   = cycle + LATENCY;
        item.ch    = s_fs_ch;
        item.epoch = s_fs_epoch;
        item.mod   = 2'(rows[drive_index][2]);
        item.sof   = 1'(rows[drive_index][3]);
        item.slip  = 1'(rows[drive_index][4]);
        for (int b = 0; b < 3; b++) item.llr[b] = rows[drive_index][9+b];
        for (int b = 0; b < 3; b++) item.exact[b] = rows[drive_index][12+b];
        item.gain = rows[drive_index][15];
        expected.push_back(item);
      end
    end
  end

  // Compare every output with the model
  always @(posedge clk) begin
    if (rst_n && m_dm_valid) begin
      expect_t item;
      if (expected.size() == 0) begin
        $error("unexpected output at cycle %0d", cycle);
        errors++;
      end else begin
        item = expected.pop_front();
        if (item.due != cycle) begin
          $error("latency: due %0d, seen %0d", item.due, cycle);
          errors++;
        end
        if (m_dm_ch !== item.ch || m_dm_epoch !== item.epoch || m_dm_mod !== item.mod ||
            m_dm_sof !== item.sof || m_dm_slip !== item.slip) begin
          $error("side band mismatch at cycle %0d", cycle);
          errors++;
        end
        for (int b = 0; b < 3; b++) begin
          int got;
          int diff;
          got  = int'($signed(m_dm_llr[6*b+:6]));
          diff = got - item.llr[b];
          if (diff < 0) diff = -diff;
          if (diff > worst) worst = diff;
          // Fields a modulation does not use must be exactly zero
          if (b >= ((item.mod == 2'd0) ? 1 : (item.mod == 2'd2) ? 3 : 2) && got != 0) diff = 99;
          if (diff > 1 || got == -32) begin
            $error("LLR%0d: expected %0d, got %0d (check %0d)", b, item.llr[b], got, checked);
            errors++;
          end
          if (2 * item.gain >= exact_scale) add_bias(item.mod, b, got, item.exact[b]);
        end
        checked++;
      end
    end
    if (rst_n && expected.size() != 0 && expected[0].due < cycle) begin
      $error("missing output due at cycle %0d", expected[0].due);
      void'(expected.pop_front());
      errors++;
    end
  end

  initial begin
    int r;
    load_vectors();
    if (noise_shift != u_dut.NOISE_SHIFT || amp_frac != u_dut.AMP_FRAC) begin
      $fatal(1, "FAIL: vectors use amplitude fraction %0d and noise shift %0d, design %0d and %0d",
             amp_frac, noise_shift, u_dut.AMP_FRAC, u_dut.NOISE_SHIFT);
    end

    // Slots during reset must not come out
    repeat (3) @(posedge clk);
    s_fs_valid  <= 1'b1;
    s_fs_epoch  <= 1'b0;
    drive_index <= 0;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;

    // First cycle after reset carries a slot
    $display("tb: slot in the first cycle after reset");
    r = 0;
    drive_row(r, 1'b0);
    r++;

    $display("tb: random slots, gaps, stale epochs and epoch flips");
    while (r < row_count) begin
      @(posedge clk);
      if ($urandom_range(0, 99) < 8) begin
        int flip_ch;
        flip_ch = $urandom_range(0, NUM_CH - 1);
        epoch_vec[flip_ch] <= ~epoch_vec[flip_ch];
      end
      if ($urandom_range(0, 99) < 25) begin
        s_fs_valid <= 1'b0;
        s_fs_i     <= 12'($urandom);
      end else begin
        drive_row(r, $urandom_range(0, 99) < 5);
        r++;
      end
      if (r % 2000 == 0) $display("tb: %0d slots driven", r);
    end
    @(posedge clk);
    s_fs_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);

    if (expected.size() != 0) errors++;
    check_bias();
    $display("tb: %0d LLR triplets checked, %0d stale slots dropped, worst difference %0d",
             checked, dropped_stale, worst);
    if (errors != 0 || checked + dropped_stale != row_count || dropped_stale == 0) begin
      $fatal(1, "FAIL: demapper, %0d errors", errors);
    end
    $display("PASS demapper");
    $finish;
  end

endmodule
