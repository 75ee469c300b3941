// Carrier back checker

module ipk_carrier_back_sva #(
    parameter int NUM_CH = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NUM_CH-1:0] epoch_vec,
    input logic              cfg_valid,
    input logic [       5:0] cfg_ch,
    input logic [       4:0] cfg_word,
    input logic              cfg_bank,
    input logic              s_sy_valid,
    input logic              s_sy_epoch,
    input logic              s_sy_bank,
    input logic        s_sy_ontime,
    input logic [ 5:0] s_sy_ch,
    input logic [15:0] s_sy_symnum,
    input logic        held,
    input logic [ 7:0] prop_mantissa,
    input logic [ 7:0] int_mantissa,
    input logic        cring_wr_valid,
    input logic [ 5:0] cring_wr_ch,
    input logic [ 3:0] cring_wr_idx,
    input logic [23:0] cring_wr_data
);

  localparam int RING_LATENCY = 10;
  localparam int IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  `include "ipk_params.vh"

  // Track the MODE and CLOOP words held for the configuration row
  logic       mode_held_reg;
  logic       cloop_held_reg;
  logic [5:0] mode_ch_reg;
  logic [5:0] cloop_ch_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_held_reg  <= 1'b0;
      cloop_held_reg <= 1'b0;
      mode_ch_reg    <= '0;
      cloop_ch_reg   <= '0;
    end else if (cfg_valid) begin
      if (cfg_word == CFGW_MODE) begin
        mode_held_reg <= 1'b1;
        mode_ch_reg   <= cfg_ch;
      end
      if (cfg_word == CFGW_CLOOP) begin
        cloop_held_reg <= 1'b1;
        cloop_ch_reg   <= cfg_ch;
      end
      if (cfg_word == CFGW_ACQ) begin
        mode_held_reg  <= 1'b0;
        cloop_held_reg <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A ring write follows its on-time slot by exactly ten cycles
  a_ring_timing :
  assert property (cring_wr_valid |-> $past(
      s_sy_valid && s_sy_ontime, RING_LATENCY
  ) && cring_wr_ch == $past(
      s_sy_ch, RING_LATENCY
  ) && cring_wr_idx == $past(
      s_sy_symnum[3:0], RING_LATENCY
  ));

  // The row is written whole with ACQ, so MODE and CLOOP of the same channel
  // must come before it in the same apply
  a_cfg_row_complete :
  assert property (cfg_valid && cfg_word == CFGW_ACQ |->
                   mode_held_reg && cloop_held_reg && mode_ch_reg == cfg_ch && cloop_ch_reg == cfg_ch);

  // A configuration row is never written while a slot of the current epoch reads it
  a_cfg_read_stable :
  assert property (!(s_sy_valid && (s_sy_epoch == epoch_vec[s_sy_ch[IDX_W-1:0]]) &&
                     cfg_valid && (cfg_word == CFGW_ACQ) && (cfg_ch == s_sy_ch) &&
                     (cfg_bank == s_sy_bank)))
  else $error("carrier back: configuration of channel %0d written while in use", cfg_ch);

  // A held output adds nothing to the loop in any mode
  a_held_no_gain :
  assert property (held |-> prop_mantissa == 8'd0 && int_mantissa == 8'd0);

  a_ring_known :
  assert property (cring_wr_valid |-> !$isunknown({cring_wr_ch, cring_wr_idx, cring_wr_data}));

  a_ring_valid_known :
  assert property (!$isunknown(cring_wr_valid));

endmodule

bind ipk_carrier_back ipk_carrier_back_sva #(
    .NUM_CH(NUM_CH)
) u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .epoch_vec     (epoch_vec),
    .cfg_valid     (cfg_valid),
    .cfg_ch        (cfg_ch),
    .cfg_word      (cfg_word),
    .cfg_bank      (cfg_bank),
    .s_sy_valid    (s_sy_valid),
    .s_sy_epoch    (s_sy_epoch),
    .s_sy_bank     (s_sy_bank),
    .s_sy_ontime   (s_sy_ontime),
    .s_sy_ch       (s_sy_ch),
    .s_sy_symnum   (s_sy_symnum),
    .held          (held_reg[5]),
    .prop_mantissa (prop_mantissa),
    .int_mantissa  (int_mantissa),
    .cring_wr_valid(cring_wr_valid),
    .cring_wr_ch   (cring_wr_ch),
    .cring_wr_idx  (cring_wr_idx),
    .cring_wr_data (cring_wr_data)
);

// Carrier mailbox checker

module ipk_carrier_back_mailbox_sva #(
    parameter integer CMD_W  = 19,
    parameter integer HOLD_W = 16,
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              post_valid,
    input logic [  CH_W-1:0] post_ch,
    input logic              post_hold,
    input logic [ CMD_W-1:0] post_cmd,
    input logic [HOLD_W-1:0] post_symnum,
    input logic              look_valid,
    input logic [  CH_W-1:0] look_ch,
    input logic              look_cmd_full,
    input logic [ CMD_W-1:0] look_cmd,
    input logic              look_hold_full,
    input logic [HOLD_W-1:0] look_symnum,
    input logic              wr_valid,
    input logic [  CH_W-1:0] wr_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Keep the last post of each field per channel
  logic [ CMD_W-1:0] last_cmd     [NUM_CH];
  logic [HOLD_W-1:0] last_symnum  [NUM_CH];
  logic              look_reg;
  logic [ IDX_W-1:0] look_idx_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_reg     <= 1'b0;
      look_idx_reg <= '0;
    end else begin
      look_reg     <= look_valid;
      look_idx_reg <= look_ch[IDX_W-1:0];
      if (post_valid && post_hold) last_symnum[post_ch[IDX_W-1:0]] <= post_symnum;
      if (post_valid && !post_hold) last_cmd[post_ch[IDX_W-1:0]] <= post_cmd;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The row being read is never written in the same cycle
  a_no_read_write_collision :
  assert property (look_valid && wr_valid |-> look_ch[IDX_W-1:0] != wr_ch[IDX_W-1:0]);

  // A full field reads exactly the last post to it, same-cycle posts included
  a_cmd_exact :
  assert property (look_reg && look_cmd_full |-> look_cmd == last_cmd[look_idx_reg]);

  a_hold_exact :
  assert property (look_reg && look_hold_full |-> look_symnum == last_symnum[look_idx_reg]);

endmodule

bind ipk_carrier_back_mailbox ipk_carrier_back_mailbox_sva #(
    .CMD_W (CMD_W),
    .HOLD_W(HOLD_W),
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W)
) u_mailbox_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .post_valid    (post_valid),
    .post_ch       (post_ch),
    .post_hold     (post_hold),
    .post_cmd      (post_cmd),
    .post_symnum   (post_symnum),
    .look_valid    (look_valid),
    .look_ch       (look_ch),
    .look_cmd_full (look_cmd_full),
    .look_cmd      (look_cmd),
    .look_hold_full(look_hold_full),
    .look_symnum   (look_symnum),
    .wr_valid      (u_row.commit_valid),
    .wr_ch         (u_row.commit_ch)
);
