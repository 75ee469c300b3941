// Ingress and AGC unit testbench

module tb_ingress;

  timeunit 1ns; timeprecision 1ps;

  localparam integer LATENCY = 7;
  localparam integer LOG2_LATENCY = 3;
  localparam integer SMALL_CH = 8;
  localparam integer WATCH_CH = 0;

  logic         clk = 1'b0;
  logic         rst_n;
  logic         s_valid;
  logic  [31:0] s_data;
  logic  [ 5:0] s_ch;
  logic  [63:0] enable_vec;
  logic  [63:0] apply_vec;
  logic  [63:0] epoch_vec;
  logic         cfg_valid;
  logic  [ 5:0] cfg_ch;
  logic  [ 4:0] cfg_word;
  logic  [31:0] cfg_data;
  logic         cfg_bank;
  logic         spost_valid;
  logic  [ 5:0] spost_ch;
  logic  [ 8:0] spost_last;
  logic         spost_bank;
  logic         restart_valid;
  logic  [ 5:0] restart_ch;
  logic         small_restart;
  logic  [ 1:0] accept;
  logic  [ 1:0] discard;
  logic  [ 1:0] spacing_valid;
  logic  [ 5:0] spacing_ch    [2];
  logic  [ 1:0] switch_valid;
  logic  [ 5:0] switch_ch     [2];
  logic  [ 1:0] out_valid;
  logic  [ 5:0] out_ch        [2];
  logic  [ 1:0] out_epoch;
  logic  [11:0] out_i         [2];
  logic  [11:0] out_q         [2];
  int           accepted      [2];
  int           discarded     [2];
  int           spacing_count [2] [64];
  int           line_index;
  int           switch_line   [2] [$];
  int           switch_at_ch  [2] [$];
  logic  [31:0] log2_in;
  logic  [11:0] log2_out;
  logic  [11:0] exp2_in;
  logic  [ 5:0] exp2_shift;
  logic  [15:0] exp2_mant;
  string        dir;
  int           runs;
  int           fd;

  always #1 clk = ~clk;

  assign small_restart = restart_valid && (restart_ch < SMALL_CH);

  // Large build
  ipk_ingress #(
      .NUM_CH(64)
  ) u_large (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_valid),
      .s_axis_tdata (s_data),
      .s_axis_tuser (s_ch),
      .enable_vec   (enable_vec),
      .apply_vec    (apply_vec),
      .epoch_vec    (epoch_vec),
      .cfg_valid    (cfg_valid),
      .cfg_ch       (cfg_ch),
      .cfg_word     (cfg_word),
      .cfg_data     (cfg_data),
      .cfg_bank     (cfg_bank),
      .restart_now_valid(1'b0),
      .restart_now_ch(6'd0),
      .sps_change_vec('0),
      .spost_valid  (spost_valid),
      .spost_ch     (spost_ch),
      .spost_last   (spost_last),
      .spost_bank   (spost_bank),
      .switch_valid (switch_valid[0]),
      .switch_ch    (switch_ch[0]),
      .session_valid(),
      .session_ch   (),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .in_accept    (accept[0]),
      .in_discard   (discard[0]),
      .spacing_valid(spacing_valid[0]),
      .spacing_ch   (spacing_ch[0]),
      .m_smp_valid  (out_valid[0]),
      .m_smp_ch     (out_ch[0]),
      .m_smp_epoch  (out_epoch[0]),
      .m_smp_i      (out_i[0]),
      .m_smp_q      (out_q[0])
  );

  // Small build on the same beats
  ipk_ingress #(
      .NUM_CH(SMALL_CH)
  ) u_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_valid),
      .s_axis_tdata (s_data),
      .s_axis_tuser (s_ch),
      .enable_vec   (enable_vec[SMALL_CH-1:0]),
      .apply_vec    (apply_vec[SMALL_CH-1:0]),
      .epoch_vec    (epoch_vec[SMALL_CH-1:0]),
      .cfg_valid    (cfg_valid),
      .cfg_ch       (cfg_ch),
      .cfg_word     (cfg_word),
      .cfg_data     (cfg_data),
      .cfg_bank     (cfg_bank),
      .restart_now_valid(1'b0),
      .restart_now_ch(6'd0),
      .sps_change_vec('0),
      .spost_valid  (spost_valid),
      .spost_ch     (spost_ch),
      .spost_last   (spost_last),
      .spost_bank   (spost_bank),
      .switch_valid (switch_valid[1]),
      .switch_ch    (switch_ch[1]),
      .session_valid(),
      .session_ch   (),
      .restart_valid(small_restart),
      .restart_ch   (restart_ch),
      .in_accept    (accept[1]),
      .in_discard   (discard[1]),
      .spacing_valid(spacing_valid[1]),
      .spacing_ch   (spacing_ch[1]),
      .m_smp_valid  (out_valid[1]),
      .m_smp_ch     (out_ch[1]),
      .m_smp_epoch  (out_epoch[1]),
      .m_smp_i      (out_i[1]),
      .m_smp_q      (out_q[1])
  );

  smp_checker #(
      .NAME     ("ingress large"),
      .LATENCY  (LATENCY),
      .MAX_TRUNC(3),
      .WATCH_CH (WATCH_CH)
  ) u_check_large (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_valid),
      .in_ch    (s_ch),
      .out_valid(out_valid[0]),
      .out_ch   (out_ch[0]),
      .out_epoch(out_epoch[0]),
      .out_i    (out_i[0]),
      .out_q    (out_q[0])
  );

  smp_checker #(
      .NAME     ("ingress small"),
      .LATENCY  (LATENCY),
      .MAX_TRUNC(3),
      .WATCH_CH (WATCH_CH)
  ) u_check_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_valid),
      .in_ch    (s_ch),
      .out_valid(out_valid[1]),
      .out_ch   (out_ch[1]),
      .out_epoch(out_epoch[1]),
      .out_i    (out_i[1]),
      .out_q    (out_q[1])
  );

  // Helpers on their own
  ipk_log2 #(
      .IN_W (32),
      .OUT_W(12)
  ) u_log2 (
      .clk     (clk),
      .in_value(log2_in),
      .out_log (log2_out)
  );

  ipk_exp2 #(
      .GAIN_W (12),
      .SHIFT_W(6)
  ) u_exp2 (
      .clk      (clk),
      .in_gain  (exp2_in),
      .out_shift(exp2_shift),
      .out_mant (exp2_mant)
  );

  // Count accept and discard pulses once reset has cleared them
  always @(posedge clk) begin
    if (rst_n) for (int b = 0; b < 2; b++) begin
      if (accept[b] && discard[b]) $fatal(1, "tb_ingress: accept and discard in one cycle");
      if (spacing_valid[b] && !discard[b]) $fatal(1, "tb_ingress: spacing event without a discard");
      if (accept[b]) accepted[b]++;
      if (discard[b]) discarded[b]++;
      if (spacing_valid[b]) spacing_count[b][spacing_ch[b]]++;
    end
  end

  // Note each switch beat by its stimulus line
  always @(posedge clk) begin
    if (rst_n) for (int b = 0; b < 2; b++) begin
      if (switch_valid[b]) begin
        switch_line[b].push_back(line_index);
        switch_at_ch[b].push_back(int'(switch_ch[b]));
      end
    end
  end

  // Check the logarithm against its vectors
  task automatic test_log2();
    int          fd;
    logic [31:0] value;
    int          expected;
    logic [11:0] pipe     [$];
    int          count;
    fd = $fopen({dir, "/log2_vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ingress: no log2 vectors");
    count = 0;
    while ($fscanf(
        fd, "%h %d", value, expected
    ) == 2) begin
      @(negedge clk);
      log2_in = value;
      repeat (LOG2_LATENCY) @(negedge clk);
      if (log2_out !== expected[11:0])
        $fatal(1, "tb_ingress: log2(%0d) gave %0d, expected %0d", value, log2_out, expected);
      count++;
    end
    $fclose(fd);
    $display("tb_ingress: log2 matched %0d vectors", count);
  endtask

  // Check the gain split for every gain in range
  task automatic test_exp2();
    int fd;
    int gain;
    int shift;
    int mant;
    int count;
    fd = $fopen({dir, "/exp2_vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ingress: no exp2 vectors");
    count = 0;
    while ($fscanf(
        fd, "%d %d %d", gain, shift, mant
    ) == 3) begin
      @(negedge clk);
      exp2_in = gain[11:0];
      @(negedge clk);
      if (exp2_shift !== shift[5:0] || exp2_mant !== mant[15:0])
        $fatal(
            1,
            "tb_ingress: exp2(%0d) gave %0d %0d, expected %0d %0d",
            gain,
            $signed(
                exp2_shift
            ),
            exp2_mant,
            shift,
            mant
        );
      count++;
    end
    $fclose(fd);
    $display("tb_ingress: exp2 matched %0d gains", count);
  endtask

  task automatic idle();
    s_valid       <= 1'b0;
    s_data        <= '0;
    s_ch          <= '0;
    restart_valid <= 1'b0;
    restart_ch    <= '0;
    cfg_valid     <= 1'b0;
    cfg_ch        <= '0;
    cfg_word      <= '0;
    cfg_data      <= '0;
    cfg_bank      <= 1'b0;
    spost_valid   <= 1'b0;
    spost_ch      <= '0;
    spost_last    <= '0;
    spost_bank    <= 1'b0;
  endtask

  // Replay one stimulus file, one line per cycle
  task automatic replay(input int run);
    int           fd;
    int           valid;
    int           ch;
    int           sample_i;
    int           sample_q;
    int           restart;
    int           restart_target;
    int           cfg;
    int           cfg_target;
    int           word;
    logic  [31:0] data;
    logic  [63:0] enables;
    logic  [63:0] applies;
    int           bank;
    int           post;
    int           post_target;
    int           post_last;
    int           post_bank;
    int           cycles;
    string        path;
    path = $sformatf("%s/stim_%0d.txt", dir, run);
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_ingress: cannot open %s", path);
    cycles = 0;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %h %h %h %d %d %d %d %d",
        valid,
        ch,
        sample_i,
        sample_q,
        restart,
        restart_target,
        cfg,
        cfg_target,
        word,
        data,
        enables,
        applies,
        bank,
        post,
        post_target,
        post_last,
        post_bank
    ) == 17) begin
      @(negedge clk);
      line_index = cycles;
      if (restart != 0) epoch_vec[restart_target] = ~epoch_vec[restart_target];
      s_valid       <= valid[0];
      s_ch          <= ch[5:0];
      s_data        <= {sample_q[15:0], sample_i[15:0]};
      restart_valid <= restart[0];
      restart_ch    <= restart_target[5:0];
      cfg_valid     <= cfg[0];
      cfg_ch        <= cfg_target[5:0];
      cfg_word      <= word[4:0];
      cfg_data      <= data;
      enable_vec    <= enables;
      apply_vec     <= applies;
      cfg_bank      <= bank[0];
      spost_valid   <= post[0];
      spost_ch      <= post_target[5:0];
      spost_last    <= post_last[8:0];
      spost_bank    <= post_bank[0];
      cycles++;
    end
    $fclose(fd);
    @(negedge clk);
    idle();
    $display("tb_ingress: run %0d replayed %0d cycles", run, cycles);
  endtask

  // Compare accept and discard counts with the model
  task automatic check_counts(input int run);
    int    fd;
    int    expect_accepted;
    int    expect_discarded;
    string build;
    for (int b = 0; b < 2; b++) begin
      build = (b == 0) ? "large" : "small";
      fd = $fopen($sformatf("%s/counts_%0d_%s.txt", dir, run, build), "r");
      if (fd == 0 || $fscanf(fd, "%d %d", expect_accepted, expect_discarded) != 2)
        $fatal(1, "tb_ingress: no counts for run %0d", run);
      $fclose(fd);
      if (accepted[b] != expect_accepted || discarded[b] != expect_discarded)
        $fatal(
            1,
            "tb_ingress: %s run %0d counted %0d accepted, %0d discarded, expected %0d, %0d",
            build,
            run,
            accepted[b],
            discarded[b],
            expect_accepted,
            expect_discarded
        );
      $display("tb_ingress: %s run %0d counts %0d accepted, %0d discarded", build, run,
               accepted[b], discarded[b]);
    end
  endtask

  // Compare spacing events per channel with the model
  task automatic check_spacing(input int run);
    int    fd;
    int    total;
    int    ch;
    int    count;
    int    seen;
    int    expect_count [64];
    string build;
    for (int b = 0; b < 2; b++) begin
      build = (b == 0) ? "large" : "small";
      expect_count = '{default: 0};
      fd = $fopen($sformatf("%s/spacing_%0d_%s.txt", dir, run, build), "r");
      if (fd == 0 || $fscanf(fd, "%d", total) != 1)
        $fatal(1, "tb_ingress: no spacing events for run %0d", run);
      while ($fscanf(fd, "%d %d", ch, count) == 2) expect_count[ch] = count;
      $fclose(fd);
      seen = 0;
      for (int c = 0; c < 64; c++) begin
        if (spacing_count[b][c] != expect_count[c])
          $fatal(1, "tb_ingress: %s run %0d channel %0d raised %0d spacing events, expected %0d",
                 build, run, c, spacing_count[b][c], expect_count[c]);
        seen += spacing_count[b][c];
      end
      if (seen != total)
        $fatal(1, "tb_ingress: %s run %0d spacing events %0d, expected %0d", build, run, seen, total);
      $display("tb_ingress: %s run %0d spacing events %0d", build, run, seen);
    end
  endtask

  // Compare switch beats with the model, line and channel
  task automatic check_switches(input int run);
    int    fd;
    int    total;
    int    at;
    int    ch;
    int    index;
    string build;
    for (int b = 0; b < 2; b++) begin
      build = (b == 0) ? "large" : "small";
      fd = $fopen($sformatf("%s/switches_%0d_%s.txt", dir, run, build), "r");
      if (fd == 0 || $fscanf(fd, "%d", total) != 1)
        $fatal(1, "tb_ingress: no switch beats for run %0d", run);
      index = 0;
      while ($fscanf(fd, "%d %d", at, ch) == 2) begin
        if (index >= switch_line[b].size())
          $fatal(1, "tb_ingress: %s run %0d missed the switch of channel %0d at line %0d", build,
                 run, ch, at);
        if (switch_line[b][index] != at || switch_at_ch[b][index] != ch)
          $fatal(1, "tb_ingress: %s run %0d switched channel %0d at line %0d, expected %0d at %0d",
                 build, run, switch_at_ch[b][index], switch_line[b][index], ch, at);
        index++;
      end
      $fclose(fd);
      if (index != total || switch_line[b].size() != total)
        $fatal(1, "tb_ingress: %s run %0d made %0d switches, expected %0d", build, run,
               switch_line[b].size(), total);
      $display("tb_ingress: %s run %0d switches %0d", build, run, total);
    end
  endtask

  initial begin
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    idle();
    rst_n      = 1'b0;
    enable_vec = '0;
    apply_vec  = '0;
    epoch_vec  = '0;
    log2_in    = '0;
    exp2_in    = '0;
    test_log2();
    test_exp2();
    fd = $fopen({dir, "/runs.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d", runs) != 1) $fatal(1, "tb_ingress: no run count");
    $fclose(fd);
    for (int run = 0; run < runs; run++) begin
      $display("tb_ingress: run %0d reset", run);
      rst_n      = 1'b0;
      epoch_vec  = '0;
      enable_vec = '0;
      apply_vec  = '0;
      repeat (4) @(negedge clk);
      u_check_large.load(run, $sformatf("%s/expect_%0d_large.txt", dir, run));
      u_check_small.load(run, $sformatf("%s/expect_%0d_small.txt", dir, run));
      accepted      = '{0, 0};
      discarded     = '{0, 0};
      spacing_count = '{default: 0};
      for (int b = 0; b < 2; b++) begin
        switch_line[b].delete();
        switch_at_ch[b].delete();
      end
      rst_n = 1'b1;
      replay(run);
      repeat (20) @(negedge clk);
      u_check_large.finish();
      u_check_small.finish();
      check_counts(run);
      check_spacing(run);
      check_switches(run);
    end
    u_check_large.compare_watch();
    u_check_small.compare_watch();
    $display("PASS tb_ingress: %0d large and %0d small samples matched",
             u_check_large.total_checked, u_check_small.total_checked);
    $finish;
  end

  // Bound the run time
  initial begin
    #(3.0 * 400000);
    $fatal(1, "tb_ingress: time-out");
  end

endmodule
