// Decimator unit testbench

module tb_decimator;

  timeunit 1ns; timeprecision 1ps;

  localparam integer LAT_LARGE = 21;
  localparam integer LAT_SMALL = 16;
  localparam integer SMALL_CH = 8;
  localparam integer WATCH_CH = 1;

  logic         clk = 1'b0;
  logic         rst_n;
  logic  [63:0] epoch_vec;
  logic  [ 2:0] large_tag;
  logic  [ 2:0] small_tag;
  logic         restart_valid;
  logic  [ 5:0] restart_ch;
  logic         s_valid;
  logic  [ 5:0] s_ch;
  logic         s_epoch;
  logic  [11:0] s_i;
  logic  [11:0] s_q;
  logic         small_valid;
  logic         small_restart;
  logic         large_valid;
  logic  [ 5:0] large_ch;
  logic         large_epoch;
  logic  [11:0] large_i;
  logic  [11:0] large_q;
  logic         small_out_valid;
  logic  [ 5:0] small_ch;
  logic         small_epoch;
  logic  [11:0] small_i;
  logic  [11:0] small_q;
  string        dir;
  int           runs;

  always #1 clk = ~clk;

  assign small_valid   = s_valid && (s_ch < SMALL_CH);
  assign small_restart = restart_valid && (restart_ch < SMALL_CH);

  // Large build
  ipk_decimator #(
      .NUM_CH(64),
      .NUM_HB(3)
  ) u_large (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_smp_valid  (s_valid),
      .s_smp_ch     (s_ch),
      .s_smp_epoch  (s_epoch),
      .s_smp_tag    (large_tag),
      .s_smp_i      (s_i),
      .s_smp_q      (s_q),
      .m_smp_valid  (large_valid),
      .m_smp_ch     (large_ch),
      .m_smp_epoch  (large_epoch),
      .m_smp_k      (),
      .m_smp_i      (large_i),
      .m_smp_q      (large_q)
  );

  // Small build sees only its own channels
  ipk_decimator #(
      .NUM_CH(SMALL_CH),
      .NUM_HB(2)
  ) u_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec[SMALL_CH-1:0]),
      .restart_valid(small_restart),
      .restart_ch   (restart_ch),
      .s_smp_valid  (small_valid),
      .s_smp_ch     (s_ch),
      .s_smp_epoch  (s_epoch),
      .s_smp_tag    (small_tag),
      .s_smp_i      (s_i),
      .s_smp_q      (s_q),
      .m_smp_valid  (small_out_valid),
      .m_smp_ch     (small_ch),
      .m_smp_epoch  (small_epoch),
      .m_smp_k      (),
      .m_smp_i      (small_i),
      .m_smp_q      (small_q)
  );

  smp_checker #(
      .NAME     ("decimator large"),
      .LATENCY  (LAT_LARGE),
      .MAX_TRUNC(12),
      .WATCH_CH (WATCH_CH)
  ) u_check_large (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_valid),
      .in_ch    (s_ch),
      .out_valid(large_valid),
      .out_ch   (large_ch),
      .out_epoch(large_epoch),
      .out_i    (large_i),
      .out_q    (large_q)
  );

  smp_checker #(
      .NAME     ("decimator small"),
      .LATENCY  (LAT_SMALL),
      .MAX_TRUNC(12),
      .WATCH_CH (WATCH_CH)
  ) u_check_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (small_valid),
      .in_ch    (s_ch),
      .out_valid(small_out_valid),
      .out_ch   (small_ch),
      .out_epoch(small_epoch),
      .out_i    (small_i),
      .out_q    (small_q)
  );

  // Drive idle inputs
  task automatic idle();
    s_valid       <= 1'b0;
    s_ch          <= '0;
    s_epoch       <= 1'b0;
    s_i           <= '0;
    s_q           <= '0;
    restart_valid <= 1'b0;
    restart_ch    <= '0;
    large_tag     <= '0;
    small_tag     <= '0;
  endtask

  // Replay one stimulus file, one line per cycle
  task automatic replay(input int run);
    int fd;
    int valid;
    int ch;
    int sample_i;
    int sample_q;
    int restart;
    int restart_target;
    int tag_large;
    int tag_small;
    int cycles;
    string path;
    path = $sformatf("%s/stim_%0d.txt", dir, run);
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_decimator: cannot open %s", path);
    cycles = 0;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d",
        valid,
        ch,
        sample_i,
        sample_q,
        restart,
        restart_target,
        tag_large,
        tag_small
    ) == 8) begin
      @(negedge clk);
      if (restart != 0) epoch_vec[restart_target] = ~epoch_vec[restart_target];
      s_valid       <= valid[0];
      s_ch          <= ch[5:0];
      s_epoch       <= epoch_vec[ch[5:0]];
      s_i           <= sample_i[11:0];
      s_q           <= sample_q[11:0];
      restart_valid <= restart[0];
      restart_ch    <= restart_target[5:0];
      large_tag     <= tag_large[2:0];
      small_tag     <= tag_small[2:0];
      cycles++;
    end
    $fclose(fd);
    @(negedge clk);
    idle();
    $display("tb_decimator: run %0d replayed %0d cycles", run, cycles);
  endtask

  initial begin
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    runs = 2;
    idle();
    epoch_vec = '0;
    for (int run = 0; run < runs; run++) begin
      $display("tb_decimator: run %0d reset", run);
      rst_n = 1'b0;
      epoch_vec = '0;
      repeat (4) @(negedge clk);
      u_check_large.load(run, $sformatf("%s/expect_%0d_large.txt", dir, run));
      u_check_small.load(run, $sformatf("%s/expect_%0d_small.txt", dir, run));
      rst_n = 1'b1;
      replay(run);
      repeat (40) @(negedge clk);
      u_check_large.finish();
      u_check_small.finish();
    end
    u_check_large.compare_watch();
    u_check_small.compare_watch();
    $display("PASS tb_decimator: %0d large and %0d small samples matched",
             u_check_large.total_checked, u_check_small.total_checked);
    $finish;
  end

  // Bound the run time
  initial begin
    #(3.0 * 200000);
    $fatal(1, "tb_decimator: time-out");
  end

endmodule
