// Context pipe forwarding checker

module ipk_ctx_pipe_sva #(
    parameter integer             WIDTH       = 32,
    parameter integer             NUM_CH      = 64,
    parameter integer             CH_W        = 6,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter integer             FORWARD     = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             rd_valid,
    input wire [ CH_W-1:0] rd_ch,
    input wire [WIDTH-1:0] rd_data,
    input wire             rd_fresh,
    input wire             wr_valid,
    input wire [ CH_W-1:0] wr_ch,
    input wire [WIDTH-1:0] wr_data,
    input wire             restart_valid,
    input wire [ CH_W-1:0] restart_ch
);

  localparam integer SLOTS = 1 << CH_W;

  // Shadow of the last write and fresh flag per channel
  logic [WIDTH-1:0] last_data[SLOTS];
  logic             fresh    [SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < SLOTS; ch++) fresh[ch] <= 1'b1;
    end else begin
      if (wr_valid) begin
        last_data[wr_ch] <= wr_data;
        fresh[wr_ch]     <= 1'b0;
      end
      // A restart in the same cycle as a write to its channel wins.
      if (restart_valid) fresh[restart_ch] <= 1'b1;
    end
  end

  // Expected answer to this cycle's read, same-cycle write and restart included
  wire write_hit = wr_valid && wr_ch == rd_ch;
  wire restart_hit = restart_valid && restart_ch == rd_ch;
  wire expect_fresh = restart_hit || (!write_hit && fresh[rd_ch]);
  wire [WIDTH-1:0] expect_data  = expect_fresh ? RESET_VALUE : write_hit ? wr_data : last_data[rd_ch];

  // Channel indices stay in range
  a_rd_ch_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_ch < NUM_CH)
  else $error("ctx_pipe: read of channel %0d, NUM_CH %0d", rd_ch, NUM_CH);

  a_wr_ch_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_ch < NUM_CH)
  else $error("ctx_pipe: write of channel %0d, NUM_CH %0d", wr_ch, NUM_CH);

  a_restart_ch_range :
  assert property (@(posedge clk) disable iff (!rst_n) restart_valid |-> restart_ch < NUM_CH)
  else $error("ctx_pipe: restart of channel %0d, NUM_CH %0d", restart_ch, NUM_CH);

  // A pipe without forwarding never sees a read and a write of one channel
  // in the same cycle
  a_no_same_cycle_hit :
  assert property (@(posedge clk) disable iff (!rst_n) FORWARD == 0 |-> !(rd_valid && write_hit))
  else $error("ctx_pipe: read and write of channel %0d in one cycle without forwarding", rd_ch);

  // Read returns the last write, or the reset value when fresh
  a_forward_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> rd_fresh == $past(expect_fresh))
  else
    $error(
        "ctx_pipe: channel %0d fresh %0b, expected %0b", $past(rd_ch), rd_fresh, $past(expect_fresh)
    );

  a_forward_data :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> rd_data == $past(expect_data))
  else
    $error("ctx_pipe: channel %0d read %h, expected %h", $past(rd_ch), rd_data, $past(expect_data));

  // Forwarding cases reached
  c_forward_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && write_hit && !restart_hit);

  c_forward_next_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid ##1 rd_valid && rd_ch == $past(
      wr_ch
  ));

  c_restart_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) restart_valid && wr_valid && restart_ch == wr_ch);

endmodule

bind ipk_ctx_pipe ipk_ctx_pipe_sva #(
    .WIDTH      (WIDTH),
    .NUM_CH     (NUM_CH),
    .CH_W       (CH_W),
    .RESET_VALUE(RESET_VALUE),
    .FORWARD    (FORWARD)
) u_ctx_pipe_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_valid     (rd_valid),
    .rd_ch        (rd_ch),
    .rd_data      (rd_data),
    .rd_fresh     (rd_fresh),
    .wr_valid     (wr_valid),
    .wr_ch        (wr_ch),
    .wr_data      (wr_data),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch)
);
