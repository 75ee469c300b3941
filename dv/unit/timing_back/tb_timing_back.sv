// Timing back unit testbench

`timescale 1ns / 1ps

module tb_timing_back;

  `include "ipk_params.vh"

  localparam integer NUM_CH = 64;
  localparam integer WRITE_LATENCY = 6;

  typedef struct packed {
    logic [31:0] cycle;
    logic [3:0]  idx;
    logic [63:0] value;
    logic [31:0] updates;
  } write_t;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [NUM_CH-1:0] epoch_vec = '0;
  reg cfg_valid = 1'b0;
  reg [CH_W-1:0] cfg_ch = '0;
  reg [CFG_WORD_W-1:0] cfg_word = '0;
  reg [31:0] cfg_data = '0;
  reg restart_valid = 1'b0;
  reg [CH_W-1:0] restart_ch = '0;
  reg s_sy_valid = 1'b0;
  reg [CH_W-1:0] s_sy_ch = '0;
  reg s_sy_epoch = 1'b0;
  reg s_sy_ontime = 1'b0;
  reg [SYM_W-1:0] s_sy_i = '0;
  reg [SYM_W-1:0] s_sy_q = '0;
  reg [SYMNUM_W-1:0] s_sy_symnum = '0;
  reg s_sy_acq = 1'b0;
  reg s_sy_hold = 1'b0;
  reg tgear_valid = 1'b0;
  reg [CH_W-1:0] tgear_ch = '0;
  reg [SYMNUM_W-1:0] tgear_symnum = '0;
  reg tgear_acq = 1'b0;
  wire tring_wr_valid;
  wire [CH_W-1:0] tring_wr_ch;
  wire [RING_IDX_W-1:0] tring_wr_idx;
  wire [TNCO_W-1:0] tring_wr_data;

  ipk_timing_back #(
      .NUM_CH(NUM_CH)
  ) dut (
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
      .s_sy_valid    (s_sy_valid),
      .s_sy_ch       (s_sy_ch),
      .s_sy_epoch    (s_sy_epoch),
      .s_sy_ontime   (s_sy_ontime),
      .s_sy_i        (s_sy_i),
      .s_sy_q        (s_sy_q),
      .s_sy_symnum   (s_sy_symnum),
      .s_sy_acq      (s_sy_acq),
      .s_sy_hold     (s_sy_hold),
      .s_sy_bank     (1'b0),
      .tgear_valid   (tgear_valid),
      .tgear_ch      (tgear_ch),
      .tgear_symnum  (tgear_symnum),
      .tgear_acq     (tgear_acq),
      .tring_wr_valid(tring_wr_valid),
      .tring_wr_ch   (tring_wr_ch),
      .tring_wr_idx  (tring_wr_idx),
      .tring_wr_data (tring_wr_data)
  );

  always #1 clk = ~clk;

  int ev_cycle[$];
  int ev_kind[$];
  longint ev_arg[$][6];
  write_t expected[NUM_CH][$];
  int last_cycle;
  int errors = 0;
  int checked = 0;
  real max_error = 0.0;
  int beats_fd;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("tb_timing_back: ERROR %s", what);
  endtask

  task automatic load_files(string dir);
    int fd;
    int code;
    int cycle;
    int kind;
    longint arg[6];
    int ch;
    int idx;
    int updates;
    real value;
    write_t w;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_timing_back: cannot open stim.txt");
    code = $fscanf(fd, "%d\n", last_cycle);
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d %d\n", cycle, kind, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5]
    ) == 8) begin
      ev_cycle.push_back(cycle);
      ev_kind.push_back(kind);
      ev_arg.push_back(arg);
    end
    $fclose(fd);
    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_timing_back: cannot open expected.txt");
    while ($fscanf(
        fd, "%d %d %d %f %d\n", ch, cycle, idx, value, updates
    ) == 5) begin
      w.cycle = cycle;
      w.idx = idx[3:0];
      w.value = $realtobits(value);
      w.updates = updates;
      expected[ch].push_back(w);
    end
    $fclose(fd);
    $display("tb_timing_back: loaded %0d events up to cycle %0d", ev_cycle.size(), last_cycle);
  endtask

  task automatic check_write(int cycle);
    write_t want;
    int ch;
    real diff;
    real tolerance;
    ch = int'(tring_wr_ch);
    $fdisplay(beats_fd, "%0d %0d %0d %0d", cycle, ch, tring_wr_idx, tring_wr_data);
    if (expected[ch].size() == 0) begin
      fail($sformatf("cycle %0d: unexpected ring write on channel %0d", cycle, ch));
      return;
    end
    want = expected[ch].pop_front();
    checked++;
    diff = real'(tring_wr_data) - $bitstoreal(want.value);
    if (diff < 0.0) diff = -diff;
    if (diff > max_error) max_error = diff;

    // Truncation in the integrator adds up to 2^-11 LSB per update
    tolerance = 2.0 + real'(want.updates) / 2048.0;
    if (cycle != int'(want.cycle) || tring_wr_idx != want.idx || diff > tolerance)
      fail($sformatf(
           "cycle %0d: channel %0d entry %0d value %0d, expected cycle %0d entry %0d value %.1f",
           cycle,
           ch,
           tring_wr_idx,
           tring_wr_data,
           want.cycle,
           want.idx,
           $bitstoreal(
               want.value
           )
           ));
  endtask

  initial begin
    int cycle;
    int next_event;
    string dir;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    load_files(dir);
    // Record every output beat, so two RTL versions can be compared
    beats_fd = $fopen({dir, "/beats.txt"}, "w");
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    next_event = 0;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      s_sy_valid = 1'b0;
      restart_valid = 1'b0;
      cfg_valid = 1'b0;
      tgear_valid = 1'b0;

      // Apply this cycle's events
      while (next_event < ev_cycle.size() && ev_cycle[next_event] == cycle) begin
        case (ev_kind[next_event])
          0: begin
            s_sy_valid = 1'b1;
            s_sy_ch = ev_arg[next_event][0][CH_W-1:0];
            s_sy_epoch = ev_arg[next_event][1][0];
            s_sy_ontime = ev_arg[next_event][2][0];
            s_sy_acq = ev_arg[next_event][2][1];
            s_sy_hold = ev_arg[next_event][2][2];
            s_sy_i = ev_arg[next_event][3][SYM_W-1:0];
            s_sy_q = ev_arg[next_event][4][SYM_W-1:0];
            s_sy_symnum = ev_arg[next_event][5][SYMNUM_W-1:0];
          end
          1: begin
            restart_valid = 1'b1;
            restart_ch = ev_arg[next_event][0][CH_W-1:0];
            epoch_vec[ev_arg[next_event][0]] = ~epoch_vec[ev_arg[next_event][0]];
          end
          2: begin
            cfg_valid = 1'b1;
            cfg_ch = ev_arg[next_event][0][CH_W-1:0];
            cfg_word = ev_arg[next_event][1][CFG_WORD_W-1:0];
            cfg_data = ev_arg[next_event][2][31:0];
          end
          default: begin
            tgear_valid = 1'b1;
            tgear_ch = ev_arg[next_event][0][CH_W-1:0];
            tgear_symnum = ev_arg[next_event][1][SYMNUM_W-1:0];
            tgear_acq = ev_arg[next_event][2][0];
          end
        endcase
        next_event++;
      end

      if (tring_wr_valid) check_write(cycle);
      if (cycle % 10000 == 0)
        $display("tb_timing_back: cycle %0d, %0d writes checked", cycle, checked);
    end

    for (int ch = 0; ch < NUM_CH; ch++)
    if (expected[ch].size() != 0)
      fail($sformatf("channel %0d: %0d expected writes never came", ch, expected[ch].size()));
    $display("tb_timing_back: %0d ring writes checked, worst difference %.2f LSB", checked,
             max_error);
    $fclose(beats_fd);
    if (errors != 0) $fatal(1, "tb_timing_back: FAIL with %0d errors", errors);
    $display("PASS tb_timing_back");
    $finish;
  end

endmodule
