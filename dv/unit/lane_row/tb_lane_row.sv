// Lane row unit testbench

module tb_lane_row;

  timeunit 1ns; timeprecision 1ps;

  localparam integer CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Configuration-style row in tiles, with a reset value
  lane_row_bench #(
      .NAME       ("tiles"),
      .LANE_W     (4),
      .LANES      (11),
      .NUM_CH     (64),
      .HAS_RESET  (1),
      .RESET_VALUE(44'h270_1000_0000),
      .SEED       (5)
  ) u_tiles (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Mailbox-style row in flip-flops, without one
  lane_row_bench #(
      .NAME       ("flops"),
      .LANE_W     (12),
      .LANES      (2),
      .NUM_CH     (8),
      .HAS_RESET  (0),
      .RESET_VALUE(24'h0),
      .SEED       (9)
  ) u_flops (
      .clk  (clk),
      .rst_n(rst_n)
  );

  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    u_tiles.finish();
    u_flops.finish();
    $display("PASS tb_lane_row: %0d and %0d reads matched", u_tiles.checked, u_flops.checked);
    $finish;
  end

endmodule

// Random reads that keep the slot rule, random lane writes and a model
module lane_row_bench #(
    parameter string                     NAME        = "row",
    parameter integer                    LANE_W      = 4,
    parameter integer                    LANES       = 11,
    parameter integer                    NUM_CH      = 64,
    parameter integer                    HAS_RESET   = 1,
    parameter         [LANE_W*LANES-1:0] RESET_VALUE = '0,
    parameter integer                    SEED        = 1
) (
    input logic clk,
    input logic rst_n
);

  localparam integer WIDTH = LANE_W * LANES;

  logic             rd_valid;
  logic [      5:0] rd_ch;
  logic [WIDTH-1:0] rd_data;
  logic             wr_valid;
  logic [      5:0] wr_ch;
  logic [LANES-1:0] wr_lanes;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] model_data    [NUM_CH];
  logic [WIDTH-1:0] model_known   [NUM_CH];
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_mask;
  logic             expect_valid;
  int               checked = 0;
  int               held = 0;
  int               held_read = 0;
  int               rng;
  logic [      5:0] last_rd_ch;
  logic [      5:0] burst_ch;
  int               burst;

  ipk_lane_row #(
      .LANE_W     (LANE_W),
      .LANES      (LANES),
      .NUM_CH     (NUM_CH),
      .CH_W       (6),
      .HAS_RESET  (HAS_RESET),
      .RESET_VALUE(RESET_VALUE)
  ) u_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(rd_valid),
      .rd_ch   (rd_ch),
      .rd_data (rd_data),
      .wr_valid(wr_valid),
      .wr_ch   (wr_ch),
      .wr_lanes(wr_lanes),
      .wr_data (wr_data)
  );

  function automatic logic [WIDTH-1:0] lane_bits(input logic [LANES-1:0] lanes);
    for (int lane = 0; lane < LANES; lane++) lane_bits[lane*LANE_W+:LANE_W] = {LANE_W{lanes[lane]}};
  endfunction

  initial rng = SEED;

  // Drive a read on most cycles, never the same channel twice in a row, and
  // writes that often aim at the channel being read or come in bursts
  always @(negedge clk) begin
    if (!rst_n) begin
      rd_valid   <= 1'b0;
      wr_valid   <= 1'b0;
      last_rd_ch <= '0;
      burst      <= 0;
    end else begin
      logic [5:0] next_rd;
      next_rd = 6'($urandom(rng) % NUM_CH);
      rng = rng + 1;
      if (next_rd == last_rd_ch) next_rd = 6'((next_rd + 1) % NUM_CH);
      rd_valid   <= ($urandom(rng) % 8) != 0;
      rd_ch      <= next_rd;
      last_rd_ch <= next_rd;
      if (burst > 0) begin
        burst <= burst - 1;
        wr_ch <= burst_ch;
      end else if (($urandom(rng) % 16) == 0) begin
        burst    <= 1 + ($urandom(rng) % 10);
        burst_ch <= next_rd;
        wr_ch    <= next_rd;
      end else begin
        wr_ch <= (($urandom(rng) % 2) == 0) ? next_rd : 6'($urandom(rng) % NUM_CH);
      end
      wr_valid <= ($urandom(rng) % 3) != 0;
      wr_lanes <= LANES'($urandom(rng));
      for (int word = 0; word < (WIDTH + 31) / 32; word++) begin
        wr_data[word*32+:32] <= $urandom(rng);
      end
    end
  end

  // Keep the model and the expected answer to each read
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        model_data[ch]  <= RESET_VALUE;
        model_known[ch] <= (HAS_RESET != 0) ? '1 : '0;
      end
      expect_valid <= 1'b0;
    end else begin
      logic [WIDTH-1:0] bits;
      bits = wr_valid ? lane_bits(wr_lanes) : '0;
      if (rd_valid && wr_valid && wr_ch == rd_ch) begin
        expect_data <= (model_data[rd_ch] & ~bits) | (wr_data & bits);
        expect_mask <= model_known[rd_ch] | bits;
      end else begin
        expect_data <= model_data[rd_ch];
        expect_mask <= model_known[rd_ch];
      end
      expect_valid <= rd_valid;
      if (wr_valid) begin
        model_data[wr_ch]  <= (model_data[wr_ch] & ~bits) | (wr_data & bits);
        model_known[wr_ch] <= model_known[wr_ch] | bits;
      end
      if (u_row.held_valid_reg) held++;
      if (u_row.held_hit) held_read++;
    end
  end

  // Compare every read with the model
  always @(posedge clk) begin
    if (rst_n && expect_valid) begin
      if (((rd_data ^ expect_data) & expect_mask) != '0)
        $fatal(
            1,
            "tb_lane_row %s: read %h, expected %h under %h",
            NAME,
            rd_data,
            expect_data,
            expect_mask
        );
      checked++;
    end
  end

  // Require that the test reached the held-write paths
  task automatic finish();
    $display("tb_lane_row %s: %0d reads, %0d cycles with a held write, %0d reads of a held row",
             NAME, checked, held, held_read);
    if (checked == 0 || held == 0 || held_read == 0)
      $fatal(1, "tb_lane_row %s: held-write paths not reached", NAME);
  endtask

endmodule
