// Matched filter and symbol gain unit testbench


module tb_matched_filter;

  localparam integer NUM_CH = 64;
  localparam integer STIM_FIELDS = 21;
  localparam integer EXP_FIELDS = 11;
  localparam integer REPLAY_CYCLES = 600;
  localparam integer RESET_AT = 1200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [NUM_CH-1:0] epoch_vec = '0;
  reg cfg_valid = 1'b0;
  reg [5:0] cfg_ch = '0;
  reg [4:0] cfg_word = '0;
  reg [31:0] cfg_data = '0;
  reg coef_valid = 1'b0;
  reg [1:0] coef_set = '0;
  reg [4:0] coef_idx = '0;
  reg [15:0] coef_data = '0;
  reg restart_valid = 1'b0;
  reg [5:0] restart_ch = '0;
  reg s_ip_valid = 1'b0;
  reg [5:0] s_ip_ch = '0;
  reg s_ip_epoch = 1'b0;
  reg [1:0] s_ip_count = '0;
  reg [1:0] s_ip_ontime = '0;
  reg [11:0] s_ip_i0 = '0;
  reg [11:0] s_ip_q0 = '0;
  reg [11:0] s_ip_i1 = '0;
  reg [11:0] s_ip_q1 = '0;
  reg [15:0] s_ip_symnum = '0;
  wire m_sy_valid;
  wire [5:0] m_sy_ch;
  wire m_sy_epoch;
  wire m_sy_ontime;
  wire [11:0] m_sy_i;
  wire [11:0] m_sy_q;
  wire [15:0] m_sy_symnum;
  wire m_sy_acq;
  wire m_sy_hold;

  always #1 clk = ~clk;

  ipk_matched_filter #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .cfg_valid    (cfg_valid),
      .cfg_ch       (cfg_ch),
      .cfg_bank     (1'b0),
      .cfg_word     (cfg_word),
      .cfg_data     (cfg_data),
      .coef_valid   (coef_valid),
      .coef_set     (coef_set),
      .coef_idx     (coef_idx),
      .coef_data    (coef_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_ip_valid   (s_ip_valid),
      .s_ip_ch      (s_ip_ch),
      .s_ip_epoch   (s_ip_epoch),
      .s_ip_count   (s_ip_count),
      .s_ip_ontime  (s_ip_ontime),
      .s_ip_i0      (s_ip_i0),
      .s_ip_q0      (s_ip_q0),
      .s_ip_i1      (s_ip_i1),
      .s_ip_q1      (s_ip_q1),
      .s_ip_symnum  (s_ip_symnum),
      .s_ip_bank    (1'b0),
      .s_ip_apply   (1'b0),
      .m_sy_valid   (m_sy_valid),
      .m_sy_ch      (m_sy_ch),
      .m_sy_epoch   (m_sy_epoch),
      .m_sy_ontime  (m_sy_ontime),
      .m_sy_i       (m_sy_i),
      .m_sy_q       (m_sy_q),
      .m_sy_symnum  (m_sy_symnum),
      .m_sy_acq     (m_sy_acq),
      .m_sy_hold    (m_sy_hold),
      .m_sy_bank    (),
      .m_sy_apply   ()
  );

  typedef logic [63:0] row_t[];

  row_t stim[$];
  row_t expect_rows[$];
  logic [23:0] first_session[int];
  int errors = 0;
  int checked = 0;
  int checked_ontime = 0;
  int checked_pairs = 0;
  int checked_acq = 0;
  int checked_hold = 0;
  int saturated = 0;

  // Read whitespace-separated hex rows
  task automatic load(input string path, input int fields, ref row_t rows[$]);
    int fd;
    int code;
    logic [63:0] value;
    row_t row;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      row  = new[fields];
      code = 0;
      for (int k = 0; k < fields; k++) begin
        code += $fscanf(fd, "%h", value);
        row[k] = value;
      end
      if (code == fields) rows.push_back(row);
    end
    $fclose(fd);
  endtask

  task automatic drive(input row_t row);
    s_ip_valid    = row[0][0];
    s_ip_ch       = row[1][5:0];
    s_ip_epoch    = row[2][0];
    s_ip_count    = row[3][1:0];
    s_ip_ontime   = row[4][1:0];
    s_ip_i0       = row[5][11:0];
    s_ip_q0       = row[6][11:0];
    s_ip_i1       = row[7][11:0];
    s_ip_q1       = row[8][11:0];
    s_ip_symnum   = row[9][15:0];
    coef_valid    = row[10][0];
    coef_set      = row[11][1:0];
    coef_idx      = row[12][4:0];
    coef_data     = row[13][15:0];
    cfg_valid     = row[14][0];
    cfg_ch        = row[15][5:0];
    cfg_word      = row[16][4:0];
    cfg_data      = row[17][31:0];
    restart_valid = row[18][0];
    restart_ch    = row[19][5:0];
    epoch_vec     = row[20][NUM_CH-1:0];
  endtask

  // Compare the outputs of one cycle with the model, bit for bit
  task automatic check(input int cycle, input row_t want);
    if (want[0] == 2) return;
    if (m_sy_valid !== want[0][0]) begin
      errors++;
      if (errors < 20)
        $display("cycle %0d: m_sy_valid %b, expected %0d", cycle, m_sy_valid, want[0]);
      return;
    end
    if (want[0] == 0) return;
    checked++;
    if (m_sy_ontime) checked_ontime++;
    if (m_sy_i == 12'h7FF || m_sy_i == 12'h800) saturated++;
    if (m_sy_acq) checked_acq++;
    if (m_sy_hold) checked_hold++;
    if (m_sy_hold !== want[10][0]) begin
      errors++;
      if (errors < 20)
        $display(
            "cycle %0d: ch %0d level hold %b, expected %0d", cycle, m_sy_ch, m_sy_hold, want[10]
        );
    end
    if (m_sy_acq !== want[9][0]) begin
      errors++;
      if (errors < 20)
        $display(
            "cycle %0d: ch %0d acquired mark %b, expected %0d", cycle, m_sy_ch, m_sy_acq, want[9]
        );
    end
    if (m_sy_ch !== want[1][5:0] || m_sy_epoch !== want[2][0] || m_sy_ontime !== want[3][0] ||
        m_sy_i !== want[4][11:0] || m_sy_q !== want[5][11:0] || m_sy_symnum !== want[6][15:0]) begin
      errors++;
      if (errors < 20)
        $display(
            "cycle %0d: ch %0d epoch %0d ontime %0d i %0d q %0d symnum %0d, expected %0d %0d %0d %0d %0d %0d",
            cycle,
            m_sy_ch,
            m_sy_epoch,
            m_sy_ontime,
            $signed(
                m_sy_i
            ),
            $signed(
                m_sy_q
            ),
            m_sy_symnum,
            want[1],
            want[2],
            want[3],
            $signed(
                want[4][11:0]
            ),
            $signed(
                want[5][11:0]
            ),
            want[6]
        );
    end
    // Same channel, same samples: the replay among other channels must match bit for bit
    if (want[7] == 1) begin
      first_session[int'(want[8])] = {m_sy_i, m_sy_q};
    end else if (want[7] == 2) begin
      checked_pairs++;
      if (first_session[int'(want[8])] !== {m_sy_i, m_sy_q}) begin
        errors++;
        if (errors < 20)
          $display("cycle %0d: replayed slot %0d differs from the channel alone", cycle, want[8]);
      end
    end
  endtask

  initial begin
    string out_dir;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    load({out_dir, "/stim.txt"}, STIM_FIELDS, stim);
    load({out_dir, "/expect.txt"}, EXP_FIELDS, expect_rows);
    if (stim.size() == 0 || stim.size() != expect_rows.size())
      $fatal(1, "vector files are empty or differ in length");
    $display("tb_matched_filter: %0d cycles of stimulus", stim.size());

    // Leave reset and run the whole stimulus
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < stim.size(); cycle++) begin
      @(negedge clk);
      check(cycle, expect_rows[cycle]);
      drive(stim[cycle]);
      if (cycle % 500 == 0)
        $display(
            "tb_matched_filter: cycle %0d, %0d outputs checked, %0d errors", cycle, checked, errors
        );
    end

    // Reset in mid-traffic, then replay the start with a beat in the first cycle
    $display("tb_matched_filter: reset in mid-traffic and replay of the first %0d cycles",
             REPLAY_CYCLES);
    for (int cycle = 0; cycle < 30; cycle++) begin
      @(negedge clk);
      drive(stim[RESET_AT+cycle]);
    end
    @(negedge clk);
    rst_n = 1'b0;
    for (int cycle = 0; cycle < 3; cycle++) begin
      drive(stim[RESET_AT+30+cycle]);
      @(negedge clk);
      if (m_sy_valid !== 1'b0) begin
        errors++;
        $display("m_sy_valid is %b during reset", m_sy_valid);
      end
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < REPLAY_CYCLES; cycle++) begin
      if (cycle > 0) begin
        @(negedge clk);
        check(cycle, expect_rows[cycle]);
      end
      drive(stim[cycle]);
    end
    @(negedge clk);
    s_ip_valid = 1'b0;

    $display(
        "tb_matched_filter: %0d outputs (%0d on-time, %0d saturated I), %0d replayed outputs checked",
        checked, checked_ontime, saturated, checked_pairs);
    $display("tb_matched_filter: %0d outputs marked as acquired, %0d held", checked_acq,
             checked_hold);
    if (errors != 0 || checked < 2000 || checked_pairs < 300 || saturated == 0 ||
        checked_acq == 0 || checked_hold == 0) begin
      $fatal(1, "FAIL tb_matched_filter: %0d errors", errors);
    end
    $display("PASS tb_matched_filter");
    $finish;
  end

endmodule
