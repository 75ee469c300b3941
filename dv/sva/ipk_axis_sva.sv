// Stream port checker

module ipk_axis_sva #(
    parameter integer NUM_CH = 64
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axis_tvalid,
    input wire [ 5:0] s_axis_tuser,
    input wire        m_axis_tvalid,
    input wire        m_axis_tready,
    input wire [23:0] m_axis_tdata,
    input wire [ 9:0] m_axis_tuser
);

  localparam [1:0] MOD_BPSK = 2'd0;
  localparam [1:0] MOD_8PSK = 2'd2;
  localparam [5:0] LLR_MIN = 6'b100000;

  wire [5:0] llr0 = m_axis_tdata[5:0];
  wire [5:0] llr1 = m_axis_tdata[11:6];
  wire [5:0] llr2 = m_axis_tdata[17:12];
  wire [1:0] out_mod = m_axis_tuser[7:6];

  // Output idle in reset
  a_m_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("axis: m_axis_tvalid high during reset");

  // Output beat held until taken
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ))
  else $error("axis: m_axis beat changed or withdrawn while stalled");

  // Output beat fields
  a_m_pad_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tdata[23:18] == 6'd0)
  else $error("axis: m_axis_tdata[23:18] is %h", m_axis_tdata[23:18]);

  a_m_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser[5:0] < NUM_CH)
  else $error("axis: output channel %0d, NUM_CH %0d", m_axis_tuser[5:0], NUM_CH);

  a_m_llr_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> llr0 != LLR_MIN && llr1 != LLR_MIN && llr2 != LLR_MIN)
  else $error("axis: LLR -32 on channel %0d", m_axis_tuser[5:0]);

  a_m_unused_llr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_mod != MOD_8PSK |-> llr2 == 6'd0 && (out_mod != MOD_BPSK || llr1 == 6'd0))
  else $error("axis: unused LLR field nonzero, modulation %0d", out_mod);

  // Stream cases reached
  c_m_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_m_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready ##1 m_axis_tvalid && m_axis_tready);

  c_s_every_second :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid ##2 s_axis_tvalid && s_axis_tuser == $past(
      s_axis_tuser, 2
  ));

endmodule

bind ipk_demod ipk_axis_sva #(
    .NUM_CH(NUM_CH)
) u_axis_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser)
);
