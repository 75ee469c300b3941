// Frame sync shift test

module ipk_frame_sync_realign #(
    parameter integer NUM_CH = 64
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       restart_valid,
    input  wire [5:0] restart_ch,
    input  wire       slot8_valid,
    input  wire [5:0] slot8_ch,
    input  wire       slot9_live,
    input  wire [5:0] slot9_ch,
    input  wire       locked,
    input  wire       hit,
    input  wire       lock_miss,
    input  wire       commit_held,
    input  wire [6:0] uw_len,
    output wire       miss_confirmed,
    output wire       move_valid,
    output wire       move_late
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TEST_W = 3;
  localparam integer TEST_HIT = 2;
  localparam integer TEST_CHECK = 1;
  localparam integer TEST_EARLY = 0;
  localparam [6:0] TEST_MIN_LEN = 7'd32;

  wire [TEST_W-1:0] test_rd_data;
  wire              unused_test_fresh;
  wire              hit_last_old;
  wire              check_old;
  wire              early_old;
  wire              long_word;
  wire              check_new;
  wire [TEST_W-1:0] test_wr_data;

  // Keep the last hit and a pending shift test per channel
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

  assign hit_last_old = test_rd_data[TEST_HIT];
  assign check_old    = test_rd_data[TEST_CHECK];
  assign early_old    = test_rd_data[TEST_EARLY];

  // Trust the hard decisions only on words of 32 symbols or more. Shorter words
  // of the reset pattern pass the search threshold too often on data and one
  // symbol off, so their misses are withheld and never move the timing.
  assign long_word = (uw_len >= TEST_MIN_LEN);
  assign miss_confirmed = hit && long_word;

  // Arm the test at a miss that stays in LOCK and has no hit at its own end
  assign check_new = lock_miss && !hit && long_word;

  // Move on the next symbol when exactly one neighbour of the end hits
  assign move_valid = slot9_live && check_old && locked && !commit_held && (early_old != hit);
  assign move_late = hit;

  assign test_wr_data = {hit, check_new, check_new ? hit_last_old : 1'b0};

endmodule
