// Output FIFO and AXI4-Stream checks

module ipk_output_sva #(
    parameter integer NUM_CH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [23:0] m_axis_tdata,
    input logic [9:0] m_axis_tuser,
    input logic [3:0] wr_ptr[NUM_CH],
    input logic [3:0] rd_ptr[NUM_CH],
    input logic [NUM_CH-1:0] full,
    input logic wr_en,
    input logic [5:0] wr_ch,
    input logic issue,
    input logic [5:0] grant,
    input logic restart_valid,
    input logic [5:0] restart_ch,
    input logic in_current,
    input logic [2:0] queue_fill,
    input logic queue_push,
    input logic queue_pop,
    input logic drop_symbol_valid,
    input logic [5:0] drop_symbol_ch,
    input logic drop_frame_valid,
    input logic [5:0] drop_frame_ch,
    input logic drop_flush_valid,
    input logic [4:0] drop_flush_count
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  logic [NUM_CH-1:0][4:0] count;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      count[ch] = full[ch] ? 5'd16 : {1'b0, 4'(wr_ptr[ch] - rd_ptr[ch])};
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hold the beat while TREADY is low
  a_axis_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));

  a_axis_reset_idle :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_axis_tvalid);

  a_tdata_pad :
  assert property (m_axis_tvalid |-> m_axis_tdata[23:18] == 6'd0);

  // Never write a full FIFO or read an empty one
  a_no_overflow :
  assert property (wr_en |-> count[wr_ch[IDX_W-1:0]] < 5'd16);

  a_no_underflow :
  assert property (issue |-> count[grant[IDX_W-1:0]] != 5'd0);

  a_write_not_restarted :
  assert property (restart_valid && in_current |-> wr_ch != restart_ch);

  // Follow every fill level by its writes, reads and restarts
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_full_pointers :
    assert property (full[ch] |-> wr_ptr[ch] == rd_ptr[ch]);

    a_count_step :
    assert property (!(restart_valid && restart_ch[IDX_W-1:0] == ch) |=>
        count[ch] == $past(count[ch]) + 5'($past(wr_en && wr_ch[IDX_W-1:0] == ch)) -
        5'($past(issue && grant[IDX_W-1:0] == ch)));

    a_restart_empties :
    assert property (restart_valid && restart_ch[IDX_W-1:0] == ch |=> count[ch] == 5'd0);
  end

  // Staging queue stays in range
  a_queue_range :
  assert property (queue_fill <= 3'd4);

  a_queue_no_overflow :
  assert property (queue_push && !queue_pop |-> queue_fill < 3'd4);

  a_queue_no_underflow :
  assert property (queue_pop |-> queue_fill != 3'd0);

  // A flush holds at most the FIFO, the read in flight and three queued beats
  a_flush_range :
  assert property (drop_flush_valid |-> drop_flush_count != 5'd0 && drop_flush_count <= 5'd20);

  // A dropped frame is also a dropped symbol
  a_frame_with_symbol :
  assert property (drop_frame_valid |-> drop_symbol_valid && drop_symbol_ch == drop_frame_ch);

endmodule

bind ipk_output ipk_output_sva #(
    .NUM_CH(NUM_CH)
) u_output_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tuser     (m_axis_tuser),
    .wr_ptr           (wr_ptr_reg),
    .rd_ptr           (rd_ptr_reg),
    .full             (full_reg),
    .wr_en            (wr_en),
    .wr_ch            (in_ch_reg),
    .issue            (issue),
    .grant            (grant),
    .restart_valid    (restart_valid),
    .restart_ch       (restart_ch),
    .in_current       (in_current),
    .queue_fill       (queue_fill_reg),
    .queue_push       (queue_push),
    .queue_pop        (queue_pop),
    .drop_symbol_valid(drop_symbol_valid),
    .drop_symbol_ch   (drop_symbol_ch),
    .drop_frame_valid (drop_frame_valid),
    .drop_frame_ch    (drop_frame_ch),
    .drop_flush_valid (drop_flush_valid),
    .drop_flush_count (drop_flush_count)
);
