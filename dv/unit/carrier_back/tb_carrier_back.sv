// Carrier back unit testbench

module tb_carrier_back;

  localparam int NUM_CH = 8;
  localparam int ABS_TOL = 1700;
  localparam int REL_TOL_DIV = 100;

  typedef struct packed {
    logic [31:0] sess;
    logic [31:0] idx;
    logic [31:0] freq;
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
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_sy_valid    (sy_valid),
      .s_sy_ch       (sy_ch),
      .s_sy_epoch    (sy_epoch),
      .s_sy_ontime   (sy_ontime),
      .s_sy_i        (sy_i),
      .s_sy_q        (sy_q),
      .s_sy_symnum   (sy_symnum),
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
  int checked;
  int worst;
  string out_dir;

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Compare one ring write with the model's loop output for that symbol
  task automatic check_write();
    rec_t want;
    int   got;
    int   diff;
    int   ch = int'(cring_wr_ch);
    if (expect_q[ch].size() == 0) begin
      fail($sformatf("ch %0d: unexpected ring write", ch));
      return;
    end
    want = expect_q[ch].pop_front();
    got  = int'($signed(cring_wr_data));
    diff = got - int'($signed(want.freq));
    if (diff < 0) diff = -diff;
    if (diff > worst) worst = diff;
    if (want.sess != session[ch] || want.idx != cring_wr_idx ||
        diff > ABS_TOL + ((got < 0) ? -got : got) / REL_TOL_DIV) begin
      fail($sformatf(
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
    checked++;
  endtask

  initial begin
    int fd;
    int ch;
    int sess;
    int idx;
    int freq;
    int v[18];
    rec_t rec;
    int cycle;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    fd = $fopen({out_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    while ($fscanf(
        fd, "%d %d %d %d", ch, sess, idx, freq
    ) == 4) begin
      rec.sess = sess;
      rec.idx  = idx;
      rec.freq = freq;
      expect_q[ch].push_back(rec);
    end
    $fclose(fd);
    $display("carrier_back: loaded expected ring writes");

    fd = $fopen({out_dir, "/slots.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open slots.txt");
    epoch_vec = '0;
    session = '{default: 0};
    {sy_valid, sy_ch, sy_epoch, sy_ontime, sy_i, sy_q, sy_symnum} = '0;
    {restart_valid, restart_ch, cfg_valid, cfg_ch, cfg_word, cfg_data} = '0;
    {cmode_valid, cmode_ch, cmode_symnum, cmode_mode, cmode_clear} = '0;
    errors = 0;
    checked = 0;
    worst = 0;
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

    for (int c = 0; c < NUM_CH; c++) begin
      if (expect_q[c].size() != 0)
        fail($sformatf("ch %0d: %0d ring writes missing", c, expect_q[c].size()));
    end
    $display("carrier_back: %0d ring writes checked, worst difference %0d LSB", checked, worst);
    if (errors != 0) $fatal(1, "carrier_back: %0d errors", errors);
    if (checked < 5000) $fatal(1, "carrier_back: too few ring writes checked");
    $display("PASS carrier_back");
    $finish;
  end

endmodule
