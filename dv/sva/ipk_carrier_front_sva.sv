// Carrier front checker

module ipk_carrier_front_sva #(
    parameter integer NUM_CH = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NUM_CH-1:0] epoch_vec,
    input logic              restart_valid,
    input logic [       5:0] restart_ch,
    input logic              s_ip_valid,
    input logic [       5:0] s_ip_ch,
    input logic [       1:0] s_ip_count,
    input logic [       1:0] s_ip_ontime,
    input logic [      15:0] s_ip_symnum,
    input logic              m_ip_valid,
    input logic [       5:0] m_ip_ch,
    input logic [       1:0] m_ip_count,
    input logic [      15:0] m_ip_symnum,
    input logic              cring_wr_valid,
    input logic [       5:0] cring_wr_ch,
    input logic [       3:0] cring_wr_idx,
    input logic [       5:0] s1_ch_reg,
    input logic              s1_has_ontime,
    input logic              ring_rd_valid,
    input logic [       3:0] ring_rd_idx,
    input logic              s2_use_ring_reg,
    input logic              step_take,
    input logic              step_full,
    input logic              ctx_wr_valid,
    input logic [       5:0] s2_ch_reg,
    input logic              s2_epoch_reg
);

  localparam integer LATENCY = 8;
  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ENTRIES = NUM_CH * 16;

  // Track, per ring entry, a write in this session and a write not yet used
  logic [ENTRIES-1:0] written_reg;
  logic [ENTRIES-1:0] unused_reg;
  logic               rd_ok_reg;
  logic [  IDX_W+3:0] rd_entry_reg;

  wire  [  IDX_W+3:0] wr_entry = {cring_wr_ch[IDX_W-1:0], cring_wr_idx};
  wire  [  IDX_W+3:0] rd_entry = {s1_ch_reg[IDX_W-1:0], ring_rd_idx};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg  <= '0;
      unused_reg   <= '0;
      rd_ok_reg    <= 1'b0;
      rd_entry_reg <= '0;
    end else begin
      rd_ok_reg    <= written_reg[rd_entry] && unused_reg[rd_entry];
      rd_entry_reg <= rd_entry;
      if (ctx_wr_valid && s2_use_ring_reg) unused_reg[rd_entry_reg] <= 1'b0;
      if (cring_wr_valid) begin
        written_reg[wr_entry] <= 1'b1;
        unused_reg[wr_entry]  <= 1'b1;
      end
      if (restart_valid) begin
        for (int e = 0; e < 16; e++) begin
          written_reg[{restart_ch[IDX_W-1:0], 4'(e)}] <= 1'b0;
          unused_reg[{restart_ch[IDX_W-1:0], 4'(e)}]  <= 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the slot rules of the input
  a_no_back_to_back :
  assert property (s_ip_valid && $past(s_ip_valid) |-> s_ip_ch != $past(s_ip_ch));

  a_count_legal :
  assert property (s_ip_valid |-> s_ip_count != 2'd3);

  a_two_sample_slot_alternates :
  assert property (s_ip_valid && s_ip_count == 2'd2 |-> s_ip_ontime == 2'b01 || s_ip_ontime == 2'b10);

  // Check the fixed latency and the pass-through fields
  a_latency :
  assert property (m_ip_valid |-> $past(
      s_ip_valid, LATENCY
  ) && m_ip_ch == $past(
      s_ip_ch, LATENCY
  ) && m_ip_count == $past(
      s_ip_count, LATENCY
  ) && m_ip_symnum == $past(
      s_ip_symnum, LATENCY
  ));

  // Check that only current-epoch slots write a context
  a_write_current_epoch :
  assert property (ctx_wr_valid |-> s2_epoch_reg == epoch_vec[s2_ch_reg[IDX_W-1:0]]);

  // Check that a step is taken only when posted and due at an on-time sample
  a_take_needs_entry :
  assert property (step_take |-> step_full && s1_has_ontime);

  // Check that the ring entry read is never written in the same cycle
  a_ring_no_collision :
  assert property (ring_rd_valid && cring_wr_valid |-> rd_entry != wr_entry);

  // Check that a ring entry used by the loop was written in this session and
  // not used before
  a_ring_read_after_write :
  assert property (ctx_wr_valid && s2_use_ring_reg |-> rd_ok_reg)
  else
    $error(
        "carrier front: ring entry %0d of channel %0d used before it was written",
        rd_entry_reg[3:0],
        s2_ch_reg
    );

  // Check that the output is idle right after reset and never unknown
  a_idle_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_ip_valid);

  a_valid_known :
  assert property (!$isunknown(m_ip_valid));

endmodule

bind ipk_carrier_front ipk_carrier_front_sva #(.NUM_CH(NUM_CH)) u_carrier_front_sva (.*);
