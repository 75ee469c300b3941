// APB and apply sequencing checks

module ipk_control_sva #(
    parameter integer NUM_CH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pslverr,
    input logic irq,
    input logic [31:0] irq_events,
    input logic [31:0] irq_enable,
    input logic cfg_valid,
    input logic cfg_commit,
    input logic commit_valid,
    input logic [5:0] commit_ch,
    input logic applied_valid,
    input logic [5:0] applied_ch,
    input logic [NUM_CH-1:0] pending_vec,
    input logic coef_valid,
    input logic [NUM_CH-1:0] enable_vec,
    input logic [NUM_CH-1:0] apply_vec,
    input logic [NUM_CH-1:0] epoch_vec,
    input logic restart_valid,
    input logic [5:0] restart_ch,
    input logic apply_ready,
    input logic start_apply,
    input logic [5:0] start_ch,
    input logic switch_valid,
    input logic [5:0] switch_ch,
    input logic session_valid,
    input logic [5:0] session_ch,
    input logic [NUM_CH-1:0] sps_change_vec
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer HOLD = 256;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Idle during reset
  a_reset_pready :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_apb_pready && !s_apb_pslverr);

  // A transfer whose access phase spans a reset completes at once with an error
  a_reset_span :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n && s_apb_psel && s_apb_penable ##1 rst_n && s_apb_psel && s_apb_penable |->
      s_apb_pready && s_apb_pslverr && s_apb_prdata == 32'd0 && !apply_ready);

  a_reset_outputs :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |->
                   !restart_valid && !cfg_valid && !coef_valid && apply_vec == '0 && !irq);

  // Responses only in the access phase; data and error only with PREADY
  a_ready_in_access :
  assert property (s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_error_with_ready :
  assert property (s_apb_pslverr |-> s_apb_pready);

  a_data_with_ready :
  assert property (!s_apb_pready |-> s_apb_prdata == 32'd0);

  // The interrupt follows the enabled events one cycle later
  a_irq_follows :
  assert property ($past(rst_n) |-> irq == $past(|(irq_events & irq_enable)));

  // An apply stalls the transfer for 16 cycles and holds the input off for the 16 cycles after its
  // first access cycle
  a_apply_stall :
  assert property (start_apply |-> ##1 !s_apb_pready [* 15] ##1 s_apb_pready);

  a_apply_one_channel :
  assert property ($onehot0(apply_vec));

  a_apply_window :
  assert property (start_apply |-> apply_vec == '0 ##1
      (apply_vec == (NUM_CH'(1) << $past(start_ch[IDX_W-1:0]))) [* 16] ##1 apply_vec == '0);

  a_apply_with_restart :
  assert property ($rose(|apply_vec) |-> $past(start_apply));

  // An APB restart goes out on the restart bus in the next cycle, whatever the sessions do
  a_restart_broadcast :
  assert property (start_apply |-> ##1 restart_valid && restart_ch == $past(start_ch));

  // An apply waits only for a session of another channel, and at most NUM_CH - 1 cycles
  a_apply_wait :
  assert property (apply_ready && !start_apply |-> session_valid && session_ch != start_ch);

  // Count the cycles that an apply has waited
  logic [6:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n || !apply_ready || start_apply) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  a_apply_wait_bound :
  assert property (apply_ready |-> wait_count < NUM_CH);

  // A session is taken only for a held commit that changes SPS, never together with an APB
  // restart of its channel, and goes out on the restart bus in the next cycle
  a_switch_held :
  assert property (switch_valid |-> pending_vec[switch_ch[IDX_W-1:0]]);

  a_session_held :
  assert property (session_valid |-> switch_valid && switch_ch == session_ch &&
                   sps_change_vec[session_ch[IDX_W-1:0]]);

  a_session_not_restart :
  assert property (session_valid && start_apply |-> session_ch != start_ch);

  a_session_broadcast :
  assert property (session_valid |-> ##1 restart_valid && restart_ch == $past(session_ch));

  a_bus_one_pulse :
  assert property (!(session_valid && start_apply));

  a_cfg_in_apply :
  assert property (cfg_valid |-> (|apply_vec) || cfg_commit);

  // A held commit sends its words with no restart and no input hold-off, then
  // notifies the frame sync in the cycle that completes the write
  a_commit_words :
  assert property (cfg_valid && cfg_commit |-> apply_vec == '0 && !$past(start_apply));

  a_commit_notice :
  assert property (commit_valid |-> s_apb_pready && pending_vec[commit_ch[IDX_W-1:0]]);

  // Only a held commit is ever reported applied
  a_applied_pending :
  assert property (applied_valid |-> pending_vec[applied_ch[IDX_W-1:0]]);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic [8:0] since;
    logic seen;

    // Track the cycles since this channel's last restart
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since <= '0;
        seen  <= 1'b0;
      end else if (restart_valid && restart_ch[IDX_W-1:0] == ch) begin
        since <= '0;
        seen  <= 1'b1;
      end else if (since != 9'h1FF) begin
        since <= since + 1'b1;
      end
    end

    a_epoch_with_restart :
    assert property ($changed(epoch_vec[ch]) |-> $past(start_apply && start_ch[IDX_W-1:0] == ch) ||
                     $past(session_valid && session_ch[IDX_W-1:0] == ch));

    a_restart_spacing :
    assert property (restart_valid && restart_ch[IDX_W-1:0] == ch && seen |-> since >= HOLD - 1);
  end

endmodule

bind ipk_control ipk_control_sva #(
    .NUM_CH(NUM_CH)
) u_control_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .irq_events   (irq_events),
    .irq_enable   (irq_enable_reg),
    .cfg_valid    (cfg_valid),
    .cfg_commit   (cfg_commit),
    .commit_valid (commit_valid),
    .commit_ch    (commit_ch),
    .applied_valid(applied_valid),
    .applied_ch   (applied_ch),
    .pending_vec  (pending_vec),
    .coef_valid   (coef_valid),
    .enable_vec   (enable_vec),
    .apply_vec    (apply_vec),
    .epoch_vec    (epoch_vec),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch),
    .apply_ready  (apply_ready),
    .start_apply  (start_apply),
    .start_ch     (dec_ch_reg),
    .switch_valid (switch_valid),
    .switch_ch    (switch_ch),
    .session_valid(session_valid),
    .session_ch   (session_ch),
    .sps_change_vec(sps_change_vec)
);
