// Carrier mailbox unit testbench

module tb_carrier_mailbox;

  localparam int NUM_CH = 64;
  localparam int CMD_W = 19;
  localparam int HOLD_W = 16;
  localparam int CYCLES = 200000;
  localparam int HOT_CH = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic post_valid = 1'b0;
  logic [5:0] post_ch = '0;
  logic post_hold = 1'b0;
  logic [CMD_W-1:0] post_cmd = '0;
  logic [HOLD_W-1:0] post_symnum = '0;
  logic look_valid = 1'b0;
  logic [5:0] look_ch = '0;
  logic take_cmd = 1'b0;
  logic take_hold = 1'b0;
  logic [5:0] take_ch = '0;
  logic restart_valid = 1'b0;
  logic [5:0] restart_ch = '0;

  wire dut_cmd_full;
  wire [CMD_W-1:0] dut_cmd;
  wire dut_hold_full;
  wire [HOLD_W-1:0] dut_symnum;
  wire ref_cmd_full;
  wire [CMD_W-1:0] ref_cmd;
  wire ref_hold_full;
  wire [HOLD_W-1:0] ref_symnum;

  ipk_carrier_back_mailbox #(
      .CMD_W (CMD_W),
      .HOLD_W(HOLD_W),
      .NUM_CH(NUM_CH),
      .CH_W  (6)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .post_valid    (post_valid),
      .post_ch       (post_ch),
      .post_hold     (post_hold),
      .post_cmd      (post_cmd),
      .post_symnum   (post_symnum),
      .look_valid    (look_valid),
      .look_ch       (look_ch),
      .look_cmd_full (dut_cmd_full),
      .look_cmd      (dut_cmd),
      .look_hold_full(dut_hold_full),
      .look_symnum   (dut_symnum),
      .take_cmd      (take_cmd),
      .take_hold     (take_hold),
      .take_ch       (take_ch),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch)
  );

  // Reference: one mailbox per field, as two separate stores
  ipk_mailbox #(
      .WIDTH (CMD_W),
      .NUM_CH(NUM_CH),
      .CH_W  (6)
  ) u_ref_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .post_valid   (post_valid && !post_hold),
      .post_ch      (post_ch),
      .post_data    (post_cmd),
      .look_valid   (look_valid),
      .look_ch      (look_ch),
      .look_full    (ref_cmd_full),
      .look_data    (ref_cmd),
      .take_valid   (take_cmd),
      .take_ch      (take_ch),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  ipk_mailbox #(
      .WIDTH (HOLD_W),
      .NUM_CH(NUM_CH),
      .CH_W  (6)
  ) u_ref_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .post_valid   (post_valid && post_hold),
      .post_ch      (post_ch),
      .post_data    (post_symnum),
      .look_valid   (look_valid),
      .look_ch      (look_ch),
      .look_full    (ref_hold_full),
      .look_data    (ref_symnum),
      .take_valid   (take_hold),
      .take_ch      (take_ch),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  int   errors = 0;
  int   compared = 0;
  int   collisions = 0;
  int   held = 0;
  logic look_reg = 1'b0;

  // Pick a channel, mostly from a few hot ones so that posts meet reads
  function automatic logic [5:0] pick_ch();
    if ($urandom_range(0, 9) < 8) return 6'($urandom_range(0, HOT_CH - 1));
    return 6'($urandom_range(0, NUM_CH - 1));
  endfunction

  task automatic compare(input int cycle);
    compared++;
    if (dut_cmd_full !== ref_cmd_full || dut_hold_full !== ref_hold_full ||
        (ref_cmd_full && dut_cmd !== ref_cmd) || (ref_hold_full && dut_symnum !== ref_symnum)) begin
      errors++;
      if (errors < 20)
        $display(
            "cycle %0d: full %b %b data %h %h, reference full %b %b data %h %h",
            cycle,
            dut_cmd_full,
            dut_hold_full,
            dut_cmd,
            dut_symnum,
            ref_cmd_full,
            ref_hold_full,
            ref_cmd,
            ref_symnum
        );
    end
  endtask

  initial begin
    void'($urandom(7));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (look_reg) compare(cycle);
      if (dut.u_row.held_valid_reg) held++;

      // Drive the next cycle
      look_valid    = ($urandom_range(0, 9) < 8);
      look_ch       = pick_ch();
      post_valid    = ($urandom_range(0, 9) < 5);
      post_ch       = pick_ch();
      post_hold     = $urandom_range(0, 1);
      post_cmd      = CMD_W'($urandom);
      post_symnum   = HOLD_W'($urandom);
      take_cmd      = ($urandom_range(0, 9) < 2);
      take_hold     = ($urandom_range(0, 9) < 2);
      take_ch       = pick_ch();
      restart_valid = ($urandom_range(0, 999) == 0);
      restart_ch    = pick_ch();
      look_reg      = look_valid;
      if (look_valid && post_valid && look_ch == post_ch) collisions++;
      if (cycle % 50000 == 0)
        $display(
            "tb_carrier_mailbox: cycle %0d, %0d reads compared, %0d errors", cycle, compared, errors
        );
    end
    @(negedge clk);
    if (look_reg) compare(CYCLES);

    $display(
        "tb_carrier_mailbox: %0d reads compared, %0d post and read collisions, %0d cycles with a held post",
        compared, collisions, held);
    if (errors != 0 || compared < CYCLES / 2 || collisions < 1000 || held < 1000)
      $fatal(1, "FAIL tb_carrier_mailbox: %0d errors", errors);
    $display("PASS tb_carrier_mailbox");
    $finish;
  end

endmodule
