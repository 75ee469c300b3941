// Frame sync shift test

module ipk_frame_sync_realign #(
    parameter integer NUM_CH = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              restart_valid,
    input  wire        [5:0] restart_ch,
    input  wire              slot8_valid,
    input  wire        [5:0] slot8_ch,
    input  wire              slot9_live,
    input  wire        [5:0] slot9_ch,
    input  wire              locked,
    input  wire              hit,
    input  wire              lock_miss,
    input  wire              commit_held,
    input  wire        [6:0] uw_len,
    output wire              miss_confirmed,
    output wire              move_valid,
    output wire signed [2:0] move_shift
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TEST_W = 7;
  localparam [6:0] TEST_MIN_LEN = 7'd32;

  // Test steps after a miss at E
  localparam [1:0] STEP_IDLE = 2'd0;
  localparam [1:0] STEP_NEXT = 2'd1;
  localparam [1:0] STEP_LAST = 2'd2;

  wire [TEST_W-1:0] test_rd_data;
  wire              unused_test_fresh;
  wire              hit1_old;
  wire              hit2_old;
  wire [       1:0] step_old;
  wire              early2_old;
  wire              early1_old;
  wire              late1_old;
  wire              long_word;
  wire              arm;
  reg  [       1:0] step_new;
  reg               early2_new;
  reg               early1_new;
  reg               late1_new;
  wire [       2:0] hits;
  wire              one_hit;
  wire [TEST_W-1:0] test_wr_data;

  // Keep the last two hits and a pending shift test per channel
  ipk_ctx_pipe #(
      .WIDTH  (TEST_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_test_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (slot8_valid),
      .rd_ch        (slot8_ch),
      .rd_data      (test_rd_data),
      .rd_fresh     (unused_test_fresh),
      .wr_valid     (slot9_live),
      .wr_ch        (slot9_ch),
      .wr_data      (test_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign {hit1_old, hit2_old, step_old, early2_old, early1_old, late1_old} = test_rd_data;

  // Trust the hard decisions only on words of 32 symbols or more. Shorter words
  // of the reset pattern pass the search threshold too often on data and one
  // symbol off, so their misses are withheld and never move the timing.
  assign long_word = (uw_len >= TEST_MIN_LEN);
  assign miss_confirmed = hit && long_word;

  // Arm the test at a miss that stays in LOCK and has no hit at its own end
  assign arm = lock_miss && !hit && long_word;

  // Collect the hits of E - 2, E - 1 and E + 1, then decide at E + 2
  always @(*) begin
    step_new   = STEP_IDLE;
    early2_new = 1'b0;
    early1_new = 1'b0;
    late1_new  = 1'b0;
    if (arm) begin
      step_new   = STEP_NEXT;
      early2_new = hit2_old;
      early1_new = hit1_old;
    end else if (step_old == STEP_NEXT) begin
      step_new   = STEP_LAST;
      early2_new = early2_old;
      early1_new = early1_old;
      late1_new  = hit;
    end
  end

  // Move by the one offset whose hit is set; none or several move nothing
  assign hits = {1'b0, early2_old} + {1'b0, early1_old} + {1'b0, late1_old} + {2'b00, hit};
  assign one_hit = (hits == 3'd1);
  assign move_valid = slot9_live && (step_old == STEP_LAST) && locked && !commit_held && one_hit;
  assign move_shift = early2_old ? -3'sd2 : (early1_old ? -3'sd1 : (late1_old ? 3'sd1 : 3'sd2));

  assign test_wr_data = {hit, hit1_old, step_new, early2_new, early1_new, late1_new};

endmodule
