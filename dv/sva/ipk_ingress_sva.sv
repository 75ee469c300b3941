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
    input wire        spacing_valid,
    input wire [ 5:0] spacing_ch,
    input wire        m_smp_valid,
    input wire [ 5:0] m_smp_ch,
    input wire        gain_live,
    input wire [11:0] gain_next,
    input wire        box_take,
    input wire        post_valid,
    input wire [ 5:0] post_ch,
    input wire        post_parity,
    input wire        post_to_full,
    input wire        intake_valid,
    input wire [ 5:0] intake_ch,
    input wire        cfg1_write,
    input wire [ 5:0] cfg_ch,
    input wire        bank_now,
    input wire        gain_switch,
    input wire        switch_post_write,
    input wire [ 5:0] switch_post_ch,
    input wire        switch_post_armed,
    input wire        switch_post_switching
);

  localparam integer GAIN_MIN = -512;
  localparam integer GAIN_MAX = 1024;

  logic       prev_valid_reg;
  logic [5:0] prev_ch_reg;
  wire        beat_repeat;

  always_ff @(posedge clk) begin
    prev_valid_reg <= s_axis_tvalid;
    prev_ch_reg    <= s_axis_tuser;
  end

  // A beat of the channel accepted in the previous cycle, whose acceptance shows as in_accept now
  assign beat_repeat = s_axis_tvalid && prev_valid_reg && in_accept && (s_axis_tuser == prev_ch_reg);

  // Every beat is either accepted or discarded, one cycle later
  a_beat_counted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid |=> in_accept != in_discard)
  else $error("ingress: beat on channel %0d neither or both counted", $past(s_axis_tuser));

  a_no_beat_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_tvalid |=> !in_accept && !in_discard)
  else $error("ingress: count without a beat");

  // Refuse a beat of the channel accepted in the previous cycle, and report its channel
  a_repeat_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_repeat |=> in_discard && spacing_valid && spacing_ch == $past(
      s_axis_tuser
  ))
  else $error("ingress: channel %0d accepted in two consecutive cycles", $past(s_axis_tuser));

  a_spacing_only_on_repeat :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_repeat |=> !spacing_valid)
  else $error("ingress: spacing event for channel %0d without a repeated beat", spacing_ch);

  // Nothing leaves while in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_smp_valid && !in_accept && !in_discard
      && !spacing_valid)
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

  // A live slot never takes bank 1 from a read that met a write of its row
  a_bank1_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && cfg1_write && cfg_ch == intake_ch |=> !(gain_live && bank_now))
  else
    $error("ingress: live read of channel %0d used bank 1 while it was written", $past(intake_ch));

  // A switch post lands only on a channel with no switch under way, so the read that meets it
  // can drop its armed flag
  a_post_on_idle_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_post_write |-> !switch_post_armed && !switch_post_switching)
  else $error("ingress: switch post for a channel already armed or switching");

  a_post_read_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_post_write && intake_valid && switch_post_ch == intake_ch |=> !gain_switch)
  else
    $error("ingress: switch beat of channel %0d read its post row while posted", $past(intake_ch));

  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) box_take);
  c_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) beat_repeat);
  c_bank1_write_meets_read :
  cover property (@(posedge clk) disable iff (!rst_n) intake_valid && cfg1_write && cfg_ch == intake_ch);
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
    .spacing_valid(spacing_valid),
    .spacing_ch(spacing_ch),
    .m_smp_valid(m_smp_valid),
    .m_smp_ch(m_smp_ch),
    .gain_live(gain_live),
    .gain_next(gain_next),
    .box_take(box_take),
    .post_valid(post_valid),
    .post_ch(post_ch),
    .post_parity(post_parity),
    .post_to_full(post_parity ? full_odd_reg[post_ch[$clog2(
        NUM_CH
    )-1:0]] : full_even_reg[post_ch[$clog2(
        NUM_CH
    )-1:0]]),
    .intake_valid(intake_valid_reg),
    .intake_ch(intake_ch_reg),
    .cfg1_write(cfg1_write),
    .cfg_ch(cfg_ch),
    .bank_now(bank_now),
    .gain_switch(gain_switch_reg),
    .switch_post_write(post_write),
    .switch_post_ch(spost_ch),
    .switch_post_armed(armed_reg[spost_ch[$clog2(NUM_CH)-1:0]]),
    .switch_post_switching(switch_reg[spost_ch[$clog2(NUM_CH)-1:0]])
);

// Switch beat checker: counts each channel's beats in its session on its own

module ipk_ingress_switch_sva #(
    parameter integer NUM_CH = 64
) (
    input wire       clk,
    input wire       rst_n,
    input wire       beat_accept,
    input wire [5:0] beat_ch,
    input wire       beat_switch,
    input wire       beat_session,
    input wire       restart_now_valid,
    input wire [5:0] restart_now_ch,
    input wire       restart_valid,
    input wire [5:0] restart_ch,
    input wire       spost_valid,
    input wire [5:0] spost_ch,
    input wire [8:0] spost_last,
    input wire       post_write
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer MARGIN = 64;

  logic [8:0] count_reg[NUM_CH];
  logic [8:0] last_reg[NUM_CH];
  logic [NUM_CH-1:0] armed_reg;

  wire [IDX_W-1:0] beat_index = beat_ch[IDX_W-1:0];
  wire [IDX_W-1:0] post_index = spost_ch[IDX_W-1:0];
  wire [8:0] post_ahead = spost_last - count_reg[post_index];
  wire post_kept = spost_valid && !(restart_valid && (restart_ch == spost_ch));
  wire beat_restart = restart_now_valid && (restart_now_ch == beat_ch);
  wire beat_due = beat_accept && armed_reg[beat_index] &&
      (count_reg[beat_index] == last_reg[beat_index] + 9'd1);

  // Count accepted beats from the first beat of each session, and follow each post as it arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        count_reg[ch] <= '0;
        last_reg[ch]  <= '0;
      end
    end else begin
      if (beat_accept) begin
        count_reg[beat_index] <= beat_session ? 9'd1 : count_reg[beat_index] + 9'd1;
      end
      if (restart_now_valid) begin
        count_reg[restart_now_ch[IDX_W-1:0]] <= '0;
      end
      if (post_kept) begin
        armed_reg[post_index] <= 1'b1;
        last_reg[post_index]  <= spost_last;
      end
      if (beat_switch) begin
        armed_reg[beat_index] <= 1'b0;
      end
      if (restart_valid) begin
        armed_reg[restart_ch[IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // A post lands before the beat ahead of its switch beat has been taken
  a_post_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) post_kept |-> post_ahead < MARGIN)
  else
    $error(
        "ingress: switch post of channel %0d for beat %0d lands at beat %0d",
        spost_ch,
        spost_last + 9'd1,
        count_reg[post_index]
    );

  // The bank switches exactly at the switch beat, and never without a post
  a_switch_at_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_switch |-> beat_due)
  else
    $error(
        "ingress: channel %0d switched at beat %0d, posted for beat %0d",
        beat_ch,
        count_reg[beat_index],
        last_reg[beat_index] + 9'd1
    );

  a_switch_taken :
  assert property (@(posedge clk) disable iff (!rst_n) beat_due && !beat_restart |-> beat_switch)
  else $error("ingress: channel %0d passed its switch beat without switching", beat_ch);

  // Every post is written in the cycle it arrives
  a_post_written :
  assert property (@(posedge clk) disable iff (!rst_n) post_kept |-> post_write)
  else $error("ingress: switch post of channel %0d lost", spost_ch);

  c_switch :
  cover property (@(posedge clk) disable iff (!rst_n) beat_switch);
  c_session :
  cover property (@(posedge clk) disable iff (!rst_n) beat_session);

endmodule

bind ipk_ingress ipk_ingress_switch_sva #(
    .NUM_CH(NUM_CH)
) u_ingress_switch_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .beat_accept      (beat_accept),
    .beat_ch          (s_axis_tuser),
    .beat_switch      (beat_switch),
    .beat_session     (beat_session),
    .restart_now_valid(restart_now_valid),
    .restart_now_ch   (restart_now_ch),
    .restart_valid    (restart_valid),
    .restart_ch       (restart_ch),
    .spost_valid      (spost_valid),
    .spost_ch         (spost_ch),
    .spost_last       (spost_last),
    .post_write       (post_write)
);
