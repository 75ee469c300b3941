// Ingress checker

module ipk_ingress_sva #(
    parameter integer NUM_CH = 64
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axis_tvalid,
    input wire [ 5:0] s_axis_tuser,
    input wire        in_accept,
    input wire        in_discard,
    input wire        m_smp_valid,
    input wire [ 5:0] m_smp_ch,
    input wire        gain_live,
    input wire [11:0] gain_next,
    input wire        box_take,
    input wire        post_valid,
    input wire [ 5:0] post_ch,
    input wire        post_parity,
    input wire        post_to_full
);

  localparam integer GAIN_MIN = -512;
  localparam integer GAIN_MAX = 1024;

  // Every beat is either accepted or discarded, one cycle later
  a_beat_counted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid |=> in_accept != in_discard)
  else $error("ingress: beat on channel %0d neither or both counted", $past(s_axis_tuser));

  a_no_beat_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_tvalid |=> !in_accept && !in_discard)
  else $error("ingress: count without a beat");

  // Nothing leaves while in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_smp_valid && !in_accept && !in_discard)
  else $error("ingress: activity after a reset cycle");

  // Output slots keep the channel rules
  a_out_ch_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_smp_valid |-> m_smp_ch < NUM_CH)
  else $error("ingress: output on channel %0d", m_smp_ch);

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) m_smp_valid && $past(
      m_smp_valid
  ) |-> m_smp_ch != $past(
      m_smp_ch
  ))
  else $error("ingress: channel %0d on two consecutive cycles", m_smp_ch);

  // The gain stays within -8 to +16
  a_gain_range :
  assert property (@(posedge clk) disable iff (!rst_n) gain_live |-> $signed(
      gain_next
  ) >= GAIN_MIN && $signed(
      gain_next
  ) <= GAIN_MAX)
  else $error("ingress: gain %0d out of range", $signed(gain_next));

  // An update is never posted over one not yet taken
  a_post_to_empty :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> !post_to_full)
  else $error("ingress: update for channel %0d parity %0d overwritten", post_ch, post_parity);

  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) box_take);
  c_gain_max :
  cover property (@(posedge clk) disable iff (!rst_n) gain_live && $signed(gain_next) == GAIN_MAX);
  c_gain_min :
  cover property (@(posedge clk) disable iff (!rst_n) gain_live && $signed(gain_next) == GAIN_MIN);

endmodule

bind ipk_ingress ipk_ingress_sva #(
    .NUM_CH(NUM_CH)
) u_ingress_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tuser(s_axis_tuser),
    .in_accept(in_accept),
    .in_discard(in_discard),
    .m_smp_valid(m_smp_valid),
    .m_smp_ch(m_smp_ch),
    .gain_live(gain_live),
    .gain_next(gain_next),
    .box_take(box_take),
    .post_valid(post_valid),
    .post_ch(post_ch),
    .post_parity(post_parity),
    .post_to_full(post_parity ? u_box_odd.full_reg[post_ch[$clog2(
        NUM_CH
    )-1:0]] : u_box_even.full_reg[post_ch[$clog2(
        NUM_CH
    )-1:0]])
);
