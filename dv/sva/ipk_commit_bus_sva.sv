// Held commit checkers of the frame sync and the symbol bus

module ipk_commit_bus_sva #(
    parameter integer NUM_CH = 64
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_CH-1:0] epoch_vec,
    input wire [NUM_CH-1:0] pending_vec,
    input wire [NUM_CH-1:0] bank_vec,
    input wire              sy_valid,
    input wire [       5:0] sy_ch,
    input wire              sy_epoch,
    input wire              sy_ontime,
    input wire              sy_bank,
    input wire              sy_apply,
    input wire              restart_valid,
    input wire [       5:0] restart_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  wire sy_current = sy_valid && (sy_epoch == epoch_vec[sy_ch[IDX_W-1:0]]);
  reg [NUM_CH-1:0] seen_bank_reg;

  // Follow the bank of each channel's current slots on the symbol bus
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_bank_reg <= '0;
    end else begin
      if (sy_current) begin
        seen_bank_reg[sy_ch[IDX_W-1:0]] <= sy_bank;
      end
      // A restart returns to bank 0, a session keeps the committed bank
      if (restart_valid) begin
        seen_bank_reg[restart_ch[IDX_W-1:0]] <= bank_vec[restart_ch[IDX_W-1:0]];
      end
    end
  end

  // The apply tag rides on an on-time symbol
  a_tag_ontime :
  assert property (@(posedge clk) disable iff (!rst_n) sy_valid && sy_apply |-> sy_ontime);

  // A channel's bank changes on the symbol bus only at its apply tag
  a_bank_change_tagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_current && !restart_valid && (sy_bank != seen_bank_reg[sy_ch[IDX_W-1:0]]) |-> sy_apply)
  else $error("symbol bus: bank of channel %0d changed without an apply tag", sy_ch);

  // Without a held commit every current slot reads the bank that holds the active copy
  a_bank_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_current && !pending_vec[sy_ch[IDX_W-1:0]] |-> sy_bank == bank_vec[sy_ch[IDX_W-1:0]])
  else $error("symbol bus: channel %0d reads bank %0d, control holds %0d", sy_ch, sy_bank,
              bank_vec[sy_ch[IDX_W-1:0]]);

endmodule

bind ipk_demod ipk_commit_bus_sva #(
    .NUM_CH(NUM_CH)
) u_commit_bus_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .epoch_vec    (epoch_vec),
    .pending_vec  (u_control.pending_vec),
    .bank_vec     (u_control.bank_vec),
    .sy_valid     (sy_valid),
    .sy_ch        (sy_ch),
    .sy_epoch     (sy_epoch),
    .sy_ontime    (sy_ontime),
    .sy_bank      (sy_bank),
    .sy_apply     (sy_apply),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch)
);

module ipk_commit_fsync_sva #(
    parameter integer NUM_CH = 64
) (
    input wire       clk,
    input wire       rst_n,
    input wire       commit_valid,
    input wire [5:0] commit_ch,
    input wire       post_valid,
    input wire [5:0] post_ch,
    input wire       applied_valid,
    input wire [5:0] applied_ch,
    input wire       restart_valid,
    input wire [5:0] restart_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  reg [NUM_CH-1:0] noticed_reg;
  reg [NUM_CH-1:0] posted_reg;

  // Follow each held commit from notice to post to apply
  always @(posedge clk) begin
    if (!rst_n) begin
      noticed_reg <= '0;
      posted_reg  <= '0;
    end else begin
      if (commit_valid) noticed_reg[commit_ch[IDX_W-1:0]] <= 1'b1;
      if (post_valid) begin
        noticed_reg[post_ch[IDX_W-1:0]] <= 1'b0;
        posted_reg[post_ch[IDX_W-1:0]]  <= 1'b1;
      end
      if (applied_valid) posted_reg[applied_ch[IDX_W-1:0]] <= 1'b0;
      if (restart_valid) begin
        noticed_reg[restart_ch[IDX_W-1:0]] <= 1'b0;
        posted_reg[restart_ch[IDX_W-1:0]]  <= 1'b0;
      end
    end
  end

  a_notice_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> !noticed_reg[commit_ch[IDX_W-1:0]] && !posted_reg[commit_ch[IDX_W-1:0]]);

  a_post_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> noticed_reg[post_ch[IDX_W-1:0]])
  else $error("frame sync: apply point of channel %0d posted without a notice", post_ch);

  a_applied_after_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_valid |-> posted_reg[applied_ch[IDX_W-1:0]])
  else $error("frame sync: channel %0d applied without a posted apply point", applied_ch);

endmodule

bind ipk_frame_sync ipk_commit_fsync_sva #(
    .NUM_CH(NUM_CH)
) u_commit_fsync_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_valid (commit_valid),
    .commit_ch    (commit_ch),
    .post_valid   (apost_valid),
    .post_ch      (apost_ch),
    .applied_valid(applied_valid),
    .applied_ch   (applied_ch),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch)
);
