// Lane row checker

module ipk_lane_row_sva #(
    parameter integer                LANE_W      = 12,
    parameter integer                LANES       = 2,
    parameter integer                WIDTH       = LANE_W * LANES,
    parameter         [32*LANES-1:0] LANE_WIDTHS = {LANES{LANE_W}},
    parameter integer                NUM_CH      = 64,
    parameter integer                CH_W        = 6,
    parameter integer                HAS_RESET   = 1,
    parameter         [   WIDTH-1:0] RESET_VALUE = '0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             rd_valid,
    input wire [ CH_W-1:0] rd_ch,
    input wire [WIDTH-1:0] rd_data,
    input wire             wr_valid,
    input wire [ CH_W-1:0] wr_ch,
    input wire [LANES-1:0] wr_lanes,
    input wire [WIDTH-1:0] wr_data,
    input wire             held_valid,
    input wire [ CH_W-1:0] held_ch
);

  localparam integer SLOTS = 1 << CH_W;

  // Expand a lane mask to bits, lane 0 lowest
  function automatic logic [WIDTH-1:0] lane_bits(input logic [LANES-1:0] lanes);
    int base = 0;
    lane_bits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bit_idx = 0; bit_idx < int'(LANE_WIDTHS[32*lane+:32]); bit_idx++) begin
        lane_bits[base+bit_idx] = lanes[lane];
      end
      base += int'(LANE_WIDTHS[32*lane+:32]);
    end
  endfunction

  // The lanes must fill the row exactly
  initial begin
    int total = 0;
    for (int lane = 0; lane < LANES; lane++) total += int'(LANE_WIDTHS[32*lane+:32]);
    if (total != WIDTH)
      $fatal(1, "lane_row: lane widths add up to %0d, row is %0d bits", total, WIDTH);
  end

  // Shadow of every row and which of its bits hold a write
  logic [WIDTH-1:0] row_data [SLOTS];
  logic [WIDTH-1:0] row_known[SLOTS];
  logic [WIDTH-1:0] wr_bits;

  assign wr_bits = lane_bits(wr_lanes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < SLOTS; ch++) begin
        row_data[ch]  <= RESET_VALUE;
        row_known[ch] <= (HAS_RESET != 0) ? '1 : '0;
      end
    end else if (wr_valid) begin
      row_data[wr_ch]  <= (row_data[wr_ch] & ~wr_bits) | (wr_data & wr_bits);
      row_known[wr_ch] <= row_known[wr_ch] | wr_bits;
    end
  end

  // Expected answer to this cycle's read, a write in the same cycle included
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_mask;

  always_comb begin
    if (wr_valid && wr_ch == rd_ch) begin
      expect_data = (row_data[rd_ch] & ~wr_bits) | (wr_data & wr_bits);
      expect_mask = row_known[rd_ch] | wr_bits;
    end else begin
      expect_data = row_data[rd_ch];
      expect_mask = row_known[rd_ch];
    end
  end

  logic             check_reg;
  logic [ CH_W-1:0] check_ch_reg;
  logic [WIDTH-1:0] check_data_reg;
  logic [WIDTH-1:0] check_mask_reg;

  always_ff @(posedge clk) begin
    check_reg      <= rst_n && rd_valid;
    check_ch_reg   <= rd_ch;
    check_data_reg <= expect_data;
    check_mask_reg <= expect_mask;
  end

  // Every written lane reads back its last write
  a_read_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) check_reg |->
      ((rd_data ^ check_data_reg) & check_mask_reg) == '0)
  else
    $error(
        "lane_row: channel %0d read %h, expected %h under mask %h",
        check_ch_reg,
        rd_data,
        check_data_reg,
        check_mask_reg
    );

  // A held write waits for at most two cycles while no channel is read in two
  // cycles running, which the slot rule gives every unit. A mailbox testbench
  // may repeat reads, and the write then waits for as long as they repeat.
  logic            read1_reg;
  logic            read2_reg;
  logic [CH_W-1:0] read1_ch_reg;
  logic [CH_W-1:0] read2_ch_reg;
  logic            repeat_read;

  always_ff @(posedge clk) begin
    read1_reg    <= rst_n && rd_valid;
    read2_reg    <= read1_reg;
    read1_ch_reg <= rd_ch;
    read2_ch_reg <= read1_ch_reg;
  end

  assign repeat_read = read1_reg && read2_reg && (read1_ch_reg == read2_ch_reg);

  a_held_short :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid && $past(
      held_valid
  ) && $past(
      held_valid, 2
  ) && !repeat_read |-> !(held_ch == $past(
      held_ch
  ) && held_ch == $past(
      held_ch, 2
  )))
  else $error("lane_row: write for channel %0d held three cycles", held_ch);

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_valid);
  c_held_read :
  cover property (@(posedge clk) disable iff (!rst_n) held_valid && rd_valid && held_ch == rd_ch);

endmodule

bind ipk_lane_row ipk_lane_row_sva #(
    .LANE_W     (LANE_W),
    .LANES      (LANES),
    .WIDTH      (WIDTH),
    .LANE_WIDTHS(LANE_WIDTHS),
    .NUM_CH     (NUM_CH),
    .CH_W       (CH_W),
    .HAS_RESET  (HAS_RESET),
    .RESET_VALUE(RESET_VALUE)
) u_lane_row_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rd_valid  (rd_valid),
    .rd_ch     (rd_ch),
    .rd_data   (rd_data),
    .wr_valid  (wr_valid),
    .wr_ch     (wr_ch),
    .wr_lanes  (wr_lanes),
    .wr_data   (wr_data),
    .held_valid(held_valid_reg),
    .held_ch   (held_ch_reg)
);
