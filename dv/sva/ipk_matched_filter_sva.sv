// Matched filter and symbol gain checker

module ipk_matched_filter_sva #(
    parameter integer NUM_CH = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NUM_CH-1:0] epoch_vec,
    input logic              s_ip_valid,
    input logic [       5:0] s_ip_ch,
    input logic [       1:0] s_ip_count,
    input logic [       1:0] s_ip_ontime,
    input logic [      15:0] s_ip_symnum,
    input logic              m_sy_valid,
    input logic [       5:0] m_sy_ch,
    input logic              m_sy_ontime,
    input logic [      15:0] m_sy_symnum,
    input logic              m_sy_acq,
    input logic              m_sy_hold,
    input logic              line_wr_valid,
    input logic [       5:0] s1_ch_reg,
    input logic              s1_epoch_reg,
    input logic              gain_wr_valid,
    input logic [       5:0] gain_ch,
    input logic              gain_epoch,
    input logic              gain_last,
    input logic [       3:0] gain_count,
    input logic              gain_update_full
);

  localparam integer LATENCY = 7;
  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the slot rules of the input
  a_no_back_to_back :
  assert property (s_ip_valid && $past(s_ip_valid) |-> s_ip_ch != $past(s_ip_ch));

  a_count_legal :
  assert property (s_ip_valid |-> s_ip_count != 2'd3);

  // Check the fixed latency, the symbol number and the output kind
  a_latency :
  assert property (m_sy_valid |-> $past(
      s_ip_valid, LATENCY
  ) && $past(
      s_ip_count, LATENCY
  ) != 2'd0 && m_sy_ch == $past(
      s_ip_ch, LATENCY
  ) && m_sy_symnum == $past(
      s_ip_symnum, LATENCY
  ) - 16'd8);

  a_ontime_kind :
  assert property (m_sy_valid |-> m_sy_ontime == ($past(s_ip_ontime, LATENCY) != 2'b00));

  // Check that only current-epoch slots write a context
  a_line_current_epoch :
  assert property (line_wr_valid |-> s1_epoch_reg == epoch_vec[s1_ch_reg[IDX_W-1:0]]);

  a_gain_current_epoch :
  assert property (gain_wr_valid |-> gain_epoch == epoch_vec[gain_ch[IDX_W-1:0]]);

  // Check that a block update has been posted before the last output of the
  // next block. Blocks 9 and 11 on post, so blocks 10 and 12 on must find one.
  a_update_in_time :
  assert property (gain_wr_valid && gain_last && (gain_count == 4'd10 || gain_count == 4'd12) |->
                   gain_update_full);

  a_no_update_early :
  assert property (gain_wr_valid && gain_last && gain_count != 4'd10 && gain_count != 4'd12 |->
                   !gain_update_full);

  // Only on-time outputs carry the acquired mark
  a_acq_ontime :
  assert property (m_sy_valid && m_sy_acq |-> m_sy_ontime);

  // The level hold comes only on marked on-time outputs
  a_hold_marked :
  assert property (m_sy_valid && m_sy_hold |-> m_sy_ontime && m_sy_acq);

  // Check that the output is idle right after reset and never unknown
  a_idle_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_sy_valid);

  a_valid_known :
  assert property (!$isunknown(m_sy_valid));

endmodule

bind ipk_matched_filter ipk_matched_filter_sva #(
    .NUM_CH(NUM_CH)
) u_matched_filter_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .epoch_vec       (epoch_vec),
    .s_ip_valid      (s_ip_valid),
    .s_ip_ch         (s_ip_ch),
    .s_ip_count      (s_ip_count),
    .s_ip_ontime     (s_ip_ontime),
    .s_ip_symnum     (s_ip_symnum),
    .m_sy_valid      (m_sy_valid),
    .m_sy_ch         (m_sy_ch),
    .m_sy_ontime     (m_sy_ontime),
    .m_sy_symnum     (m_sy_symnum),
    .m_sy_acq        (m_sy_acq),
    .m_sy_hold       (m_sy_hold),
    .line_wr_valid   (u_filter.u_fold.line_wr_valid),
    .s1_ch_reg       (u_filter.u_fold.s1_ch_reg),
    .s1_epoch_reg    (u_filter.u_fold.s1_epoch_reg),
    .gain_wr_valid   (u_gain.ctx_wr_valid),
    .gain_ch         (u_gain.g1_ch_reg),
    .gain_epoch      (u_gain.g1_epoch_reg),
    .gain_last       (u_gain.block_last),
    .gain_count      (u_gain.block_count),
    .gain_update_full(u_gain.delta_full)
);
