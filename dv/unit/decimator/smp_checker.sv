// Per-channel sample stream scoreboard

module smp_checker #(
    parameter string  NAME      = "dut",
    parameter integer LATENCY   = 7,
    parameter integer MAX_TRUNC = 4,
    parameter integer WATCH_CH  = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [ 5:0] in_ch,
    input logic        out_valid,
    input logic [ 5:0] out_ch,
    input logic        out_epoch,
    input logic [11:0] out_i,
    input logic [11:0] out_q
);

  typedef struct {
    int          session;
    logic [11:0] i;
    logic [11:0] q;
  } item_t;

  item_t        expect_q      [     64] [$];
  logic  [23:0] watch_q       [      2] [$];
  logic         hist_valid    [LATENCY];
  logic  [ 5:0] hist_ch       [LATENCY];
  int           run_index;
  int           checked;
  int           truncated;
  int           total_checked;
  bit           active;

  // Load the expected streams of one run
  task automatic load(input int run, input string path);
    int fd;
    int ch;
    int session;
    int sample_i;
    int sample_q;
    int count;
    item_t item;
    for (int c = 0; c < 64; c++) expect_q[c].delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s", NAME, path);
    count = 0;
    while ($fscanf(
        fd, "%d %d %d %d", ch, session, sample_i, sample_q
    ) == 4) begin
      item.session = session;
      item.i = sample_i[11:0];
      item.q = sample_q[11:0];
      expect_q[ch].push_back(item);
      count++;
    end
    $fclose(fd);
    run_index = run;
    checked   = 0;
    truncated = 0;
    if (run < 2) watch_q[run].delete();
    for (int k = 0; k < LATENCY; k++) hist_valid[k] = 1'b0;
    active = 1'b1;
    $display("%s: run %0d expects %0d samples", NAME, run, count);
  endtask

  // Drop the rest of a session that a restart cut short
  task automatic drop_session(input int ch);
    int session;
    int dropped;
    session = expect_q[ch][0].session;
    dropped = 0;
    while (expect_q[ch].size() > 0 && expect_q[ch][0].session == session) begin
      void'(expect_q[ch].pop_front());
      dropped++;
    end
    if (dropped > MAX_TRUNC)
      $fatal(
          1,
          "%s: run %0d channel %0d session %0d lost %0d samples",
          NAME,
          run_index,
          ch,
          session,
          dropped
      );
    truncated += dropped;
  endtask

  // Check that nothing is left over at the end of a run
  task automatic finish();
    for (int c = 0; c < 64; c++) begin
      while (expect_q[c].size() > 0) begin
        if (expect_q[c][$].session == expect_q[c][0].session)
          $fatal(
              1,
              "%s: run %0d channel %0d missing %0d samples of session %0d",
              NAME,
              run_index,
              c,
              expect_q[c].size(),
              expect_q[c][0].session
          );
        drop_session(c);
      end
    end
    if (checked == 0) $fatal(1, "%s: run %0d checked no samples", NAME, run_index);
    total_checked += checked;
    active = 1'b0;
    $display("%s: run %0d matched %0d samples, %0d cut by restarts", NAME, run_index, checked,
             truncated);
  endtask

  // Compare the watched channel alone with the same channel among others
  task automatic compare_watch();
    if (watch_q[0].size() == 0)
      $fatal(1, "%s: watched channel %0d produced nothing", NAME, WATCH_CH);
    if (watch_q[0].size() != watch_q[1].size())
      $fatal(
          1,
          "%s: channel %0d gave %0d samples among others, %0d alone",
          NAME,
          WATCH_CH,
          watch_q[0].size(),
          watch_q[1].size()
      );
    foreach (watch_q[0][k]) begin
      if (watch_q[0][k] !== watch_q[1][k])
        $fatal(1, "%s: channel %0d sample %0d differs alone", NAME, WATCH_CH, k);
    end
    $display("%s: channel %0d identical alone and among others, %0d samples", NAME, WATCH_CH,
             watch_q[0].size());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LATENCY; k++) hist_valid[k] <= 1'b0;
    end else if (active) begin
      // Match the output with the input slot one latency earlier
      if (out_valid) begin
        if (!hist_valid[LATENCY-1] || hist_ch[LATENCY-1] != out_ch)
          $fatal(
              1,
              "%s: output of channel %0d without an input %0d cycles before",
              NAME,
              out_ch,
              LATENCY
          );
        while (expect_q[out_ch].size() > 0 && (expect_q[out_ch][0].session % 2) != out_epoch)
        drop_session(out_ch);
        if (expect_q[out_ch].size() == 0)
          $fatal(1, "%s: run %0d unexpected output on channel %0d", NAME, run_index, out_ch);
        if (expect_q[out_ch][0].i !== out_i || expect_q[out_ch][0].q !== out_q)
          $fatal(
              1,
              "%s: run %0d channel %0d session %0d got (%0d, %0d), expected (%0d, %0d)",
              NAME,
              run_index,
              out_ch,
              expect_q[out_ch][0].session,
              $signed(
                  out_i
              ),
              $signed(
                  out_q
              ),
              $signed(
                  expect_q[out_ch][0].i
              ),
              $signed(
                  expect_q[out_ch][0].q
              )
          );
        if (out_ch == WATCH_CH && expect_q[out_ch][0].session == 0 && run_index < 2)
          watch_q[run_index].push_back({out_q, out_i});
        void'(expect_q[out_ch].pop_front());
        checked++;
      end
      hist_valid[0] <= in_valid;
      hist_ch[0] <= in_ch;
      for (int k = 1; k < LATENCY; k++) begin
        hist_valid[k] <= hist_valid[k-1];
        hist_ch[k] <= hist_ch[k-1];
      end
    end
  end

endmodule
