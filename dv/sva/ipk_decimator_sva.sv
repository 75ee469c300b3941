// Decimator checker

module ipk_decimator_sva #(
    parameter integer NUM_CH = 64,
    parameter integer NUM_HB = 3
) (
    input wire       clk,
    input wire       rst_n,
    input wire       s_smp_valid,
    input wire [5:0] s_smp_ch,
    input wire       s_smp_epoch,
    input wire       m_smp_valid,
    input wire [5:0] m_smp_ch,
    input wire       m_smp_epoch
);

  `include "ipk_decim_coefs.vh"

  localparam integer LATENCY = 1 + 5 * (NUM_HB + 1);

  // The folded stages skip the odd taps off the centre, so they must be zero
  initial begin
    a_odd_taps_zero :
    assert ((HB_A_H1 | HB_B_H1 | HB_B_H3 | HB_C_H1 | HB_C_H3 | HB_C_H5 | HB_C_H7
             | AA_H1 | AA_H3 | AA_H5 | AA_H7) == 16'sd0)
    else $fatal(1, "decimator: a coefficient off the centre at odd distance is not zero");
  end

  // Nothing leaves while in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_smp_valid)
  else $error("decimator: output after a reset cycle");

  // Every output comes from an input of its channel one fixed latency before
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_smp_valid |-> $past(
      s_smp_valid, LATENCY
  ) && $past(
      s_smp_ch, LATENCY
  ) == m_smp_ch && $past(
      s_smp_epoch, LATENCY
  ) == m_smp_epoch)
  else
    $error(
        "decimator: output of channel %0d without an input %0d cycles before", m_smp_ch, LATENCY
    );

  a_out_ch_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_smp_valid |-> m_smp_ch < NUM_CH)
  else $error("decimator: output on channel %0d", m_smp_ch);

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) m_smp_valid && $past(
      m_smp_valid
  ) |-> m_smp_ch != $past(
      m_smp_ch
  ))
  else $error("decimator: channel %0d on two consecutive cycles", m_smp_ch);

  c_output :
  cover property (@(posedge clk) disable iff (!rst_n) m_smp_valid);

endmodule

bind ipk_decimator ipk_decimator_sva #(
    .NUM_CH(NUM_CH),
    .NUM_HB(NUM_HB)
) u_decimator_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_smp_valid(s_smp_valid),
    .s_smp_ch   (s_smp_ch),
    .s_smp_epoch(s_smp_epoch),
    .m_smp_valid(m_smp_valid),
    .m_smp_ch   (m_smp_ch),
    .m_smp_epoch(m_smp_epoch)
);
