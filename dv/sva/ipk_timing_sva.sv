// Timing unit checkers

module ipk_timing_front_sva #(
    parameter integer NUM_CH = 64
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_CH-1:0] epoch_vec,
    input wire              cfg_rd_valid,
    input wire [       5:0] cfg_rd_ch,
    input wire              cfg_use_valid,
    input wire [       5:0] cfg_use_ch,
    input wire              cfg_use_epoch,
    input wire              cfg_wr_valid,
    input wire [       5:0] cfg_wr_ch,
    input wire              restart_valid,
    input wire [       5:0] restart_ch,
    input wire              tring_wr_valid,
    input wire [       5:0] tring_wr_ch,
    input wire [       3:0] tring_wr_idx,
    input wire              ring_rd_valid,
    input wire [       5:0] ring_rd_ch,
    input wire [       3:0] ring_rd_idx,
    input wire              load_early,
    input wire              commit_valid,
    input wire [       5:0] commit_ch,
    input wire [      15:0] commit_symnum
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ENTRIES = NUM_CH * 16;

  reg  [ENTRIES-1:0] written_reg;
  reg  [ENTRIES-1:0] unused_reg;
  reg  [ NUM_CH-1:0] held_ok_reg;
  reg  [        3:0] held_idx_reg                                      [NUM_CH];
  reg                rd_valid_reg;
  reg                rd_ok_reg;
  reg  [        3:0] rd_idx_reg;
  reg                commit_load;
  reg                cfg_collide_reg;

  wire [  IDX_W+3:0] wr_entry = {tring_wr_ch[IDX_W-1:0], tring_wr_idx};
  wire [  IDX_W+3:0] rd_entry = {ring_rd_ch[IDX_W-1:0], ring_rd_idx};
  wire [  IDX_W-1:0] use_ch = commit_ch[IDX_W-1:0];
  wire [  IDX_W+3:0] use_entry = {use_ch, commit_symnum[3:0]};

  // Track, per entry, a write in this session and a write not yet used
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg  <= '0;
      unused_reg   <= '0;
      held_ok_reg  <= '0;
      rd_valid_reg <= 1'b0;
      rd_ok_reg    <= 1'b0;
      rd_idx_reg   <= '0;
      commit_load  <= 1'b0;
      cfg_collide_reg <= 1'b0;
    end else begin
      commit_load  <= load_early;
      cfg_collide_reg <= cfg_rd_valid && cfg_wr_valid && (cfg_rd_ch == cfg_wr_ch);
      rd_valid_reg <= ring_rd_valid;
      rd_ok_reg    <= written_reg[rd_entry] && unused_reg[rd_entry];
      rd_idx_reg   <= ring_rd_idx;
      if (tring_wr_valid) begin
        written_reg[wr_entry] <= 1'b1;
        unused_reg[wr_entry]  <= 1'b1;
      end
      if (commit_valid) begin
        if (commit_load) unused_reg[use_entry] <= 1'b0;
        held_ok_reg[use_ch]  <= rd_valid_reg && rd_ok_reg;
        held_idx_reg[use_ch] <= rd_idx_reg;
      end
      if (restart_valid) begin
        for (int e = 0; e < 16; e++) begin
          written_reg[{restart_ch[IDX_W-1:0], 4'(e)}] <= 1'b0;
          unused_reg[{restart_ch[IDX_W-1:0], 4'(e)}]  <= 1'b0;
        end
        held_ok_reg[restart_ch[IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // A loaded correction was read after its write in this session
  ring_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_load |->
      held_ok_reg[use_ch] && (held_idx_reg[use_ch] == commit_symnum[3:0]))
  else
    $error(
        "timing front: ring entry %0d of channel %0d used before it was written",
        commit_symnum[3:0],
        use_ch
    );

  // The ring never reads the entry it writes in the same cycle
  ring_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ring_rd_valid && tring_wr_valid && (rd_entry == wr_entry)));

  // A held commit writes the other bank of a row that the channel's slots keep reading, which
  // leaves those reads undefined. Only a slot of the current epoch that has not yet loaded a
  // ring value uses the row, and such a read must never meet a write.
  config_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cfg_collide_reg && cfg_use_valid &&
        (cfg_use_epoch == epoch_vec[cfg_use_ch[IDX_W-1:0]])))
  else $error("timing front: configuration of channel %0d written while in use", cfg_use_ch);

endmodule

module ipk_timing_back_sva #(
    parameter integer NUM_CH = 64
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_CH-1:0] epoch_vec,
    input wire              s_sy_valid,
    input wire              s_sy_ontime,
    input wire [      15:0] s_sy_symnum,
    input wire              tring_valid,
    input wire [       3:0] tring_idx,
    input wire              slot_valid,
    input wire [       5:0] slot_ch,
    input wire              slot_epoch,
    input wire              slot_ontime,
    input wire              stored_mid,
    input wire              slot_hold,
    input wire              slot_large,
    input wire              slot_update,
    input wire              slot_bank,
    input wire              cfg_wr_valid,
    input wire [       5:0] cfg_wr_ch,
    input wire              cfg_wr_bank
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  wire slot_current = slot_valid && (slot_epoch == epoch_vec[slot_ch[IDX_W-1:0]]);

  // The history keeps one sample, so a mid output must follow an on-time output
  mid_follows_ontime :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_current && !slot_ontime && stored_mid))
  else $error("timing back: two mid outputs of channel %0d in a row", slot_ch);

  // A held or large output never updates the loop
  hold_no_update :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid && (slot_hold || slot_large) |->
                   !slot_update)
  else $error("timing back: held output of channel %0d updates the loop", slot_ch);

  // A ring write comes exactly six cycles after its on-time output
  ring_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tring_valid |-> $past(
      s_sy_valid && s_sy_ontime, 6
  ) && (tring_idx == $past(
      s_sy_symnum[3:0], 6
  )));

  // A configuration row is never written while a slot of the current epoch reads it
  config_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_current && cfg_wr_valid && (slot_ch == cfg_wr_ch) && (slot_bank == cfg_wr_bank)))
  else $error("timing back: configuration of channel %0d written while in use", cfg_wr_ch);

endmodule

bind ipk_timing_front ipk_timing_front_sva #(
    .NUM_CH(NUM_CH)
) u_timing_front_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .epoch_vec     (epoch_vec),
    .cfg_rd_valid  (s_smp_valid),
    .cfg_rd_ch     (s_smp_ch),
    .cfg_use_valid (f1_valid_reg && !ctx_loaded),
    .cfg_use_ch    (f1_ch_reg),
    .cfg_use_epoch (f1_epoch_reg),
    .cfg_wr_valid  (cfg_valid && (cfg_word == CFGW_SPS)),
    .cfg_wr_ch     (cfg_ch),
    .restart_valid (restart_valid),
    .restart_ch    (restart_ch),
    .tring_wr_valid(tring_wr_valid),
    .tring_wr_ch   (tring_wr_ch),
    .tring_wr_idx  (tring_wr_idx),
    .ring_rd_valid (ring_rd_valid),
    .ring_rd_ch    (f1_ch_reg),
    .ring_rd_idx   (ring_rd_idx),
    .load_early    (on_emit && ctx_live),
    .commit_valid  (ctx_wr_valid),
    .commit_ch     (f2_ch_reg),
    .commit_symnum (symnum)
);

bind ipk_timing_back ipk_timing_back_sva #(
    .NUM_CH(NUM_CH)
) u_timing_back_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .epoch_vec   (epoch_vec),
    .s_sy_valid  (s_sy_valid),
    .s_sy_ontime (s_sy_ontime),
    .s_sy_symnum (s_sy_symnum),
    .tring_valid (tring_valid_reg),
    .tring_idx   (tring_idx_reg),
    .slot_valid  (b1_valid_reg),
    .slot_ch     (b1_ch_reg),
    .slot_epoch  (b1_epoch_reg),
    .slot_ontime (b1_ontime_reg),
    .stored_mid  (his_mid_valid),
    .slot_hold   (b1_hold_reg),
    .slot_large  (large_on || large_mid),
    .slot_update (update),
    .slot_bank   (b1_bank_reg),
    .cfg_wr_valid(cfg_wr_en),
    .cfg_wr_ch   (cfg_ch),
    .cfg_wr_bank (cfg_bank)
);
