// Carrier front unit testbench


module tb_carrier_front;

  localparam integer NUM_CH = 64;
  localparam integer STIM_FIELDS = 23;
  localparam integer EXP_FIELDS = 12;
  localparam integer TOLERANCE = 2;
  localparam integer REPLAY_CYCLES = 400;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [NUM_CH-1:0] epoch_vec = '0;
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
  reg cring_wr_valid = 1'b0;
  reg [5:0] cring_wr_ch = '0;
  reg [3:0] cring_wr_idx = '0;
  reg [23:0] cring_wr_data = '0;
  reg cstep_valid = 1'b0;
  reg [5:0] cstep_ch = '0;
  reg [15:0] cstep_symnum = '0;
  reg [15:0] cstep_phase = '0;
  reg [23:0] cstep_freq = '0;
  reg cstep_clear = 1'b0;
  wire m_ip_valid;
  wire [5:0] m_ip_ch;
  wire m_ip_epoch;
  wire [1:0] m_ip_count;
  wire [1:0] m_ip_ontime;
  wire [11:0] m_ip_i0;
  wire [11:0] m_ip_q0;
  wire [11:0] m_ip_i1;
  wire [11:0] m_ip_q1;
  wire [15:0] m_ip_symnum;

  always #1 clk = ~clk;

  ipk_carrier_front #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_ip_valid    (s_ip_valid),
      .s_ip_ch       (s_ip_ch),
      .s_ip_epoch    (s_ip_epoch),
      .s_ip_count    (s_ip_count),
      .s_ip_ontime   (s_ip_ontime),
      .s_ip_i0       (s_ip_i0),
      .s_ip_q0       (s_ip_q0),
      .s_ip_i1       (s_ip_i1),
      .s_ip_q1       (s_ip_q1),
      .s_ip_symnum   (s_ip_symnum),
      .s_ip_bank     (1'b0),
      .s_ip_apply    (1'b0),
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
      .m_ip_valid    (m_ip_valid),
      .m_ip_ch       (m_ip_ch),
      .m_ip_epoch    (m_ip_epoch),
      .m_ip_count    (m_ip_count),
      .m_ip_ontime   (m_ip_ontime),
      .m_ip_i0       (m_ip_i0),
      .m_ip_q0       (m_ip_q0),
      .m_ip_i1       (m_ip_i1),
      .m_ip_q1       (m_ip_q1),
      .m_ip_symnum   (m_ip_symnum),
      .m_ip_bank     (),
      .m_ip_apply    ()
  );

  typedef logic [63:0] row_t[];

  row_t stim[$];
  row_t expect_rows[$];
  logic [47:0] first_session[int];
  int errors = 0;
  int checked_slots = 0;
  int checked_lanes = 0;
  int checked_pairs = 0;
  int worst_error = 0;
  int beats_fd = 0;

  // Log every output beat for comparison across RTL revisions
  always @(negedge clk) begin
    if (beats_fd != 0 && rst_n && m_ip_valid === 1'b1) begin
      $fwrite(beats_fd, "%0d %0d %0d %0d %0d %h %h %h %h\n", m_ip_ch, m_ip_epoch, m_ip_count,
              m_ip_ontime, m_ip_symnum, m_ip_i0, m_ip_q0, m_ip_i1, m_ip_q1);
    end
  end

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
    s_ip_valid     = row[0][0];
    s_ip_ch        = row[1][5:0];
    s_ip_epoch     = row[2][0];
    s_ip_count     = row[3][1:0];
    s_ip_ontime    = row[4][1:0];
    s_ip_i0        = row[5][11:0];
    s_ip_q0        = row[6][11:0];
    s_ip_i1        = row[7][11:0];
    s_ip_q1        = row[8][11:0];
    s_ip_symnum    = row[9][15:0];
    cring_wr_valid = row[10][0];
    cring_wr_ch    = row[11][5:0];
    cring_wr_idx   = row[12][3:0];
    cring_wr_data  = row[13][23:0];
    cstep_valid    = row[14][0];
    cstep_ch       = row[15][5:0];
    cstep_symnum   = row[16][15:0];
    cstep_phase    = row[17][15:0];
    cstep_freq     = row[18][23:0];
    cstep_clear    = row[19][0];
    restart_valid  = row[20][0];
    restart_ch     = row[21][5:0];
    epoch_vec      = row[22][NUM_CH-1:0];
  endtask

  task automatic drive_idle();
    s_ip_valid     = 1'b0;
    cring_wr_valid = 1'b0;
    cstep_valid    = 1'b0;
    restart_valid  = 1'b0;
  endtask

  function automatic int lane_error(input logic [11:0] got, input logic [63:0] want);
    int diff;
    diff = $signed(got) - $signed(want[11:0]);
    return (diff < 0) ? -diff : diff;
  endfunction

  // Compare the outputs of one cycle with the model
  task automatic check(input int cycle, input row_t want);
    logic [11:0] got[4];
    int err;
    got = '{m_ip_i0, m_ip_q0, m_ip_i1, m_ip_q1};
    if (want[0] == 2) return;
    if (m_ip_valid !== want[0][0]) begin
      errors++;
      if (errors < 20)
        $display("cycle %0d: m_ip_valid %b, expected %0d", cycle, m_ip_valid, want[0]);
      return;
    end
    if (want[0] == 0) return;
    checked_slots++;
    if (m_ip_ch !== want[1][5:0] || m_ip_epoch !== want[2][0] || m_ip_count !== want[3][1:0] ||
        m_ip_ontime !== want[4][1:0] || m_ip_symnum !== want[5][15:0]) begin
      errors++;
      if (errors < 20)
        $display(
            "cycle %0d: control ch %0d epoch %0d count %0d ontime %0d symnum %0d, expected %0d %0d %0d %0d %0d",
            cycle,
            m_ip_ch,
            m_ip_epoch,
            m_ip_count,
            m_ip_ontime,
            m_ip_symnum,
            want[1],
            want[2],
            want[3],
            want[4],
            want[5]
        );
    end
    for (int lane = 0; lane < int'(want[3]); lane++) begin
      for (int part = 0; part < 2; part++) begin
        err = lane_error(got[2*lane+part], want[6+2*lane+part]);
        checked_lanes++;
        if (err > worst_error) worst_error = err;
        if (err > TOLERANCE) begin
          errors++;
          if (errors < 20)
            $display(
                "cycle %0d: ch %0d lane %0d part %0d got %0d expected %0d",
                cycle,
                m_ip_ch,
                lane,
                part,
                $signed(
                    got[2*lane+part]
                ),
                $signed(
                    want[6+2*lane+part][11:0]
                )
            );
        end
      end
    end
    // Same channel, same samples: the replay among other channels must match bit for bit
    if (want[10] == 1) begin
      first_session[int'(want[11])] = {m_ip_i0, m_ip_q0, m_ip_i1, m_ip_q1};
    end else if (want[10] == 2) begin
      checked_pairs++;
      if (first_session[int'(want[11])] !== {m_ip_i0, m_ip_q0, m_ip_i1, m_ip_q1}) begin
        errors++;
        if (errors < 20)
          $display("cycle %0d: replayed slot %0d differs from the channel alone", cycle, want[11]);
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
    $display("tb_carrier_front: %0d cycles of stimulus", stim.size());
    beats_fd = $fopen({out_dir, "/beats.txt"}, "w");
    if (beats_fd == 0) $fatal(1, "cannot open beats.txt");

    // Leave reset and run the whole stimulus
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < stim.size(); cycle++) begin
      @(negedge clk);
      check(cycle, expect_rows[cycle]);
      drive(stim[cycle]);
      if (cycle % 500 == 0)
        $display(
            "tb_carrier_front: cycle %0d, %0d slots checked, %0d errors",
            cycle,
            checked_slots,
            errors
        );
    end

    // Reset in mid-traffic, then replay the start with a slot in the first cycle
    $display("tb_carrier_front: reset in mid-traffic and replay of the first %0d cycles",
             REPLAY_CYCLES);
    for (int cycle = 0; cycle < 40; cycle++) begin
      @(negedge clk);
      drive(stim[cycle+600]);
    end
    @(negedge clk);
    rst_n = 1'b0;
    drive(stim[640]);
    for (int cycle = 0; cycle < 3; cycle++) begin
      @(negedge clk);
      if (m_ip_valid !== 1'b0) begin
        errors++;
        $display("m_ip_valid is %b during reset", m_ip_valid);
      end
      drive(stim[641+cycle]);
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < REPLAY_CYCLES; cycle++) begin
      if (cycle > 0) @(negedge clk);
      if (cycle > 0) check(cycle, expect_rows[cycle]);
      drive(stim[cycle]);
    end
    @(negedge clk);
    drive_idle();
    $fclose(beats_fd);
    beats_fd = 0;

    $display(
        "tb_carrier_front: %0d slots, %0d lanes, %0d replayed slots checked, worst lane error %0d LSB",
        checked_slots, checked_lanes, checked_pairs, worst_error);
    if (errors != 0 || checked_slots < 1000 || checked_pairs < 200) begin
      $fatal(1, "FAIL tb_carrier_front: %0d errors", errors);
    end
    $display("PASS tb_carrier_front");
    $finish;
  end

endmodule
