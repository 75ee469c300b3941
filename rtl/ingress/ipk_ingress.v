// Input intake and per-channel gain

module ipk_ingress #(
    parameter integer NUM_CH = 64,
    parameter integer NUM_HB = 3
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_axis_tvalid,
    input  wire [      31:0] s_axis_tdata,
    input  wire [       5:0] s_axis_tuser,
    input  wire [NUM_CH-1:0] enable_vec,
    input  wire [NUM_CH-1:0] apply_vec,
    input  wire [NUM_CH-1:0] epoch_vec,
    input  wire              cfg_valid,
    input  wire [       5:0] cfg_ch,
    input  wire [       4:0] cfg_word,
    input  wire [      31:0] cfg_data,
    input  wire              cfg_bank,
    input  wire              restart_valid,
    input  wire [       5:0] restart_ch,
    input  wire              restart_now_valid,
    input  wire [       5:0] restart_now_ch,
    input  wire [NUM_CH-1:0] sps_change_vec,
    input  wire              spost_valid,
    input  wire [       5:0] spost_ch,
    input  wire [       8:0] spost_last,
    input  wire              spost_bank,
    output wire              switch_valid,
    output wire [       5:0] switch_ch,
    output wire              session_valid,
    output wire [       5:0] session_ch,
    output wire              in_accept,
    output wire              in_discard,
    output wire              spacing_valid,
    output wire [       5:0] spacing_ch,
    output wire              m_smp_valid,
    output wire [       5:0] m_smp_ch,
    output wire              m_smp_epoch,
    output wire [       2:0] m_smp_tag,
    output wire [      11:0] m_smp_i,
    output wire [      11:0] m_smp_q,
    output reg               agc_valid,
    output reg  [       5:0] agc_ch,
    output reg  [      11:0] agc_gain
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer ch;

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam [CH_W:0] CH_LIMIT = NUM_CH[CH_W:0];
  localparam integer GAIN_W = 12;
  localparam integer DELTA_W = 12;
  localparam integer COUNT_W = 8;
  localparam integer BEAT_W = COUNT_W + 1;
  localparam integer GAIN_CTX_W = 3 + COUNT_W + GAIN_W;
  localparam signed [GAIN_W:0] GAIN_MIN = -13'sd512;
  localparam signed [GAIN_W:0] GAIN_MAX = 13'sd1024;
  localparam [COUNT_W-1:0] COUNT_LAST = {COUNT_W{1'b1}};
  localparam integer TARGET_W = 8;
  localparam integer ASHIFT_W = 4;
  localparam integer AGC_W = TARGET_W + ASHIFT_W;
  localparam integer SPS_W = 32;
  localparam integer SPS_FRAC = 26;
  localparam [SPS_W-1:0] AA_LIMIT = 32'd187904819;
  localparam integer K_W = 2;
  localparam integer TAG_W = K_W + 1;

  // Configuration row: the SPS word in lanes 0 to 7, the AGC fields in 8 to 10
  localparam integer CFG_LANE_W = 4;
  localparam integer CFG_LANES = 11;
  localparam integer CFG_W = CFG_LANE_W * CFG_LANES;
  localparam [CFG_LANES-1:0] CFG_SPS_LANES = 11'b000_1111_1111;
  localparam [CFG_LANES-1:0] CFG_AGC_LANES = 11'b111_0000_0000;
  localparam [CFG_W-1:0] CFG_RESET = {RST_AGC[AGC_W-1:0], RST_SPS};

  // Bank 1 row holds the configuration fields only
  localparam [CFG_W-1:0] BANK1_SPS_MASK = {{(AGC_W) {1'b0}}, {(SPS_W) {1'b1}}};
  localparam [CFG_W-1:0] BANK1_AGC_MASK = {{(AGC_W) {1'b1}}, {(SPS_W) {1'b0}}};

  // Post row: the switch beat and bank posted by the timing front
  localparam integer POST_W = BEAT_W + 1;

  // Count the decimator's halfband stages for a Q6.26 samples-per-symbol
  // word; the small build has no stage A, so 16.0 there takes two stages and
  // the anti-alias filter
  function [K_W-1:0] sps_stages;
    input [SPS_W-1:0] sps;
    reg [K_W-1:0] stages;
    begin
      if ((NUM_HB >= 3) && (sps >= (32'd16 << SPS_FRAC))) begin
        stages = 2'd3;
      end else if ((NUM_HB >= 2) && (sps >= (32'd8 << SPS_FRAC))) begin
        stages = 2'd2;
      end else if (sps >= (32'd4 << SPS_FRAC)) begin
        stages = 2'd1;
      end else begin
        stages = 2'd0;
      end
      sps_stages = stages;
    end
  endfunction

  // Compare SPS with the code of 2.8 shifted by k, so that a ratio written as
  // 2.80 (just below 2.8 after rounding) still takes the anti-alias filter
  function sps_anti_alias;
    input [SPS_W-1:0] sps;
    input [K_W-1:0] stages;
    begin
      sps_anti_alias = (sps >= (AA_LIMIT << stages));
    end
  endfunction

  // Intake stage
  reg                          accept_reg;
  reg                          discard_reg;
  reg                          spacing_reg;
  reg                          intake_valid_reg;
  reg         [      CH_W-1:0] intake_ch_reg;
  reg                          intake_epoch_reg;
  reg         [      IN_W-1:0] intake_i_reg;
  reg         [      IN_W-1:0] intake_q_reg;
  wire                         beat_in_range;
  wire                         unused_fresh;
  wire        [     IDX_W-1:0] beat_index;
  wire                         beat_repeat;
  wire                         beat_accept;
  wire                         cfg_in_range;
  wire                         cfg_write;
  wire        [ CFG_LANES-1:0] cfg_lanes;

  // Switch beat posts and bank 1
  reg         [    NUM_CH-1:0] armed_reg;
  reg         [    NUM_CH-1:0] switch_reg;
  wire                         post_write;
  wire        [    POST_W-1:0] post_wr_data;
  wire        [    POST_W-1:0] post_rd;
  wire                         post_meets_read;
  wire                         cfg1_write;
  wire        [     CFG_W-1:0] bank1_wr_mask;
  wire        [     CFG_W-1:0] bank1_rd;
  wire                         beat_switch;
  wire                         beat_restart;
  wire                         beat_session;
  reg                          intake_switch_reg;

  // Gain stage
  reg                          gain_valid_reg;
  reg         [      CH_W-1:0] gain_ch_reg;
  reg                          gain_epoch_reg;
  reg                          gain_switch_reg;
  reg                          gain_armed_reg;
  wire        [    BEAT_W-1:0] gain_beat;
  wire                         gain_bank;
  wire                         bank_now;
  wire        [    BEAT_W-1:0] post_last;
  wire                         post_bank;
  wire                         switch_detect;
  wire        [     CFG_W-1:0] cfg_sel;
  reg         [      IN_W-1:0] gain_i_reg;
  reg         [      IN_W-1:0] gain_q_reg;
  wire        [GAIN_CTX_W-1:0] gain_ctx_rd;
  wire        [GAIN_CTX_W-1:0] gain_ctx_wr;
  wire                         gain_parity;
  wire                         gain_settled;
  wire                         settled_next;
  wire        [   COUNT_W-1:0] gain_count;
  wire signed [    GAIN_W-1:0] gain_stored;
  wire                         gain_first;
  wire                         gain_last;
  wire                         gain_live;
  wire        [     IDX_W-1:0] gain_index;
  wire        [     CFG_W-1:0] cfg_rd;
  wire        [     SPS_W-1:0] cfg_sps;
  wire        [       K_W-1:0] cfg_k;
  wire        [     TAG_W-1:0] gain_tag;
  wire        [     AGC_W-1:0] gain_agc;
  wire        [  ASHIFT_W-1:0] cfg_ashift;
  wire        [  ASHIFT_W-1:0] gain_ashift;
  reg         [    NUM_CH-1:0] full_even_reg;
  reg         [    NUM_CH-1:0] full_odd_reg;
  wire        [ 2*DELTA_W-1:0] box_rd;
  wire                         box_even_full;
  wire                         box_odd_full;
  wire        [   DELTA_W-1:0] box_even_data;
  wire        [   DELTA_W-1:0] box_odd_data;
  wire                         box_full;
  wire signed [   DELTA_W-1:0] box_delta;
  wire                         box_take;
  wire signed [      GAIN_W:0] gain_sum;
  wire signed [    GAIN_W-1:0] gain_clamped;
  wire signed [    GAIN_W-1:0] gain_next;
  wire                         parity_next;
  wire        [   COUNT_W-1:0] count_next;

  // Scaled samples
  wire                         scaled_valid;
  wire        [      CH_W-1:0] scaled_ch;
  wire                         scaled_epoch;
  wire        [    SAMP_W-1:0] scaled_i;
  wire        [    SAMP_W-1:0] scaled_q;
  wire                         scaled_first;
  wire                         scaled_last;
  wire                         scaled_parity;
  wire        [     TAG_W-1:0] scaled_tag;
  wire        [     AGC_W-1:0] scaled_agc;

  // Meter posts
  wire                         post_valid;
  wire        [      CH_W-1:0] post_ch;
  wire                         post_parity;
  wire        [   DELTA_W-1:0] post_delta;

  // Classify the beat. A beat of the channel accepted in the previous cycle is refused, so a run
  // of one channel keeps its first, third and fifth beats.
  assign beat_in_range = ({1'b0, s_axis_tuser} < CH_LIMIT);
  assign beat_index = s_axis_tuser[IDX_W-1:0];
  assign beat_repeat = s_axis_tvalid && intake_valid_reg && (s_axis_tuser == intake_ch_reg);
  assign beat_accept = s_axis_tvalid && beat_in_range && enable_vec[beat_index]
      && !apply_vec[beat_index] && !beat_repeat;

  // Mark the switch beat. Its flag is set by the beat before it, which can reach the gain stage
  // in this very cycle. A committed SPS starts the new session with this beat, in the new
  // epoch, unless an APB restart of the channel starts in the same cycle and wins.
  assign beat_switch = beat_accept && (switch_reg[beat_index] ||
      (switch_detect && (gain_ch_reg == s_axis_tuser)));
  assign beat_restart = restart_now_valid && (restart_now_ch == s_axis_tuser);
  assign beat_session = beat_switch && sps_change_vec[beat_index] && !beat_restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg        <= 1'b0;
      discard_reg       <= 1'b0;
      spacing_reg       <= 1'b0;
      intake_valid_reg  <= 1'b0;
      intake_ch_reg     <= {CH_W{1'b0}};
      intake_epoch_reg  <= 1'b0;
      intake_switch_reg <= 1'b0;
    end else begin
      accept_reg        <= beat_accept;
      discard_reg       <= s_axis_tvalid && !beat_accept;
      spacing_reg       <= beat_repeat;
      intake_valid_reg  <= beat_accept;
      intake_ch_reg     <= s_axis_tuser;
      intake_epoch_reg  <= epoch_vec[beat_index] ^ beat_session;
      intake_switch_reg <= beat_switch;
    end
  end

  always @(posedge clk) begin
    intake_i_reg <= s_axis_tdata[IN_W-1:0];
    intake_q_reg <= s_axis_tdata[2*IN_W-1:IN_W];
  end

  // Gain and block position per channel
  ipk_ctx_pipe #(
      .WIDTH (GAIN_CTX_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_gain_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (intake_valid_reg),
      .rd_ch        (intake_ch_reg),
      .rd_data      (gain_ctx_rd),
      .rd_fresh     (unused_fresh),
      .wr_valid     (gain_live),
      .wr_ch        (gain_ch_reg),
      .wr_data      (gain_ctx_wr),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Store the SPS and AGC words of each channel in the bank that the control names
  assign cfg_in_range = ({1'b0, cfg_ch} < CH_LIMIT);
  assign cfg_write = cfg_valid && cfg_in_range && ((cfg_word == CFGW_SPS) || (cfg_word == CFGW_AGC));
  assign cfg_lanes = (cfg_word == CFGW_AGC) ? CFG_AGC_LANES : CFG_SPS_LANES;
  assign cfg1_write = cfg_write && cfg_bank;

  ipk_lane_row #(
      .LANE_W     (CFG_LANE_W),
      .LANES      (CFG_LANES),
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .HAS_RESET  (1),
      .RESET_VALUE(CFG_RESET)
  ) u_cfg_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(intake_valid_reg),
      .rd_ch   (intake_ch_reg),
      .rd_data (cfg_rd),
      .wr_valid(cfg_write && !cfg_bank),
      .wr_ch   (cfg_ch),
      .wr_lanes(cfg_lanes),
      .wr_data ({cfg_data[AGC_W-1:0], cfg_data})
  );

  // Write every switch beat post at once into its own row, unless a restart of its channel meets it
  assign post_write   = spost_valid && !(restart_valid && (restart_ch == spost_ch));
  assign post_wr_data = {spost_bank, spost_last};

  // The armed flag of a channel rises the cycle after its post is written, so a read that meets
  // the write never uses the post row
  ipk_ram_1r1w #(
      .WIDTH (POST_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_post_row (
      .clk    (clk),
      .rd_en  (intake_valid_reg),
      .rd_addr(intake_ch_reg[IDX_W-1:0]),
      .rd_data(post_rd),
      .wr_en  (post_write),
      .wr_addr(spost_ch[IDX_W-1:0]),
      .wr_mask({POST_W{1'b1}}),
      .wr_data(post_wr_data)
  );

  assign bank1_wr_mask = (cfg_word == CFGW_AGC) ? BANK1_AGC_MASK : BANK1_SPS_MASK;

  // Bank 1 is written only while it is the inactive bank of its channel, and its fields are used
  // only from the switch beat on, so it needs neither reset nor forwarding
  ipk_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_bank1_row (
      .clk    (clk),
      .rd_en  (intake_valid_reg),
      .rd_addr(intake_ch_reg[IDX_W-1:0]),
      .rd_data(bank1_rd),
      .wr_en  (cfg1_write),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask(bank1_wr_mask),
      .wr_data({cfg_data[AGC_W-1:0], cfg_data})
  );

  // Arm a channel by its post, flag the beat after the one that precedes the switch beat, and
  // clear both on a restart
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg  <= {NUM_CH{1'b0}};
      switch_reg <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          armed_reg[ch]  <= 1'b0;
          switch_reg[ch] <= 1'b0;
        end else begin
          if (post_write && (spost_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
            armed_reg[ch] <= 1'b1;
          end
          if (switch_detect && (gain_index == ch[IDX_W-1:0])) begin
            armed_reg[ch]  <= 1'b0;
            switch_reg[ch] <= !(beat_switch && (beat_index == ch[IDX_W-1:0]));
          end else if (beat_switch && (beat_index == ch[IDX_W-1:0])) begin
            switch_reg[ch] <= 1'b0;
          end
        end
      end
    end
  end

  // Gain updates for blocks of even and odd parity, one lane each
  ipk_lane_row #(
      .LANE_W   (DELTA_W),
      .LANES    (2),
      .NUM_CH   (NUM_CH),
      .CH_W     (CH_W),
      .HAS_RESET(0)
  ) u_box_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(intake_valid_reg),
      .rd_ch   (intake_ch_reg),
      .rd_data (box_rd),
      .wr_valid(post_valid),
      .wr_ch   (post_ch),
      .wr_lanes({post_parity, !post_parity}),
      .wr_data ({post_delta, post_delta})
  );

  // Update the full flags, where a restart beats a post and a post beats a take
  always @(posedge clk) begin
    if (!rst_n) begin
      full_even_reg <= {NUM_CH{1'b0}};
      full_odd_reg  <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          full_even_reg[ch] <= 1'b0;
          full_odd_reg[ch]  <= 1'b0;
        end else begin
          if (post_valid && (post_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
            full_even_reg[ch] <= full_even_reg[ch] || !post_parity;
            full_odd_reg[ch]  <= full_odd_reg[ch] || post_parity;
          end
          if (box_take && (gain_index == ch[IDX_W-1:0])
              && !(post_valid && (post_ch == gain_ch_reg) && (post_parity == gain_parity))) begin
            if (gain_parity) begin
              full_odd_reg[ch] <= 1'b0;
            end else begin
              full_even_reg[ch] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Sample the armed flag with the post row read, dropping a read that meets a post of its row
  assign post_meets_read = post_write && (spost_ch == intake_ch_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_valid_reg  <= 1'b0;
      gain_ch_reg     <= {CH_W{1'b0}};
      gain_epoch_reg  <= 1'b0;
      gain_switch_reg <= 1'b0;
      gain_armed_reg  <= 1'b0;
    end else begin
      gain_valid_reg <= intake_valid_reg;
      gain_ch_reg <= intake_ch_reg;
      gain_epoch_reg <= intake_epoch_reg;
      gain_switch_reg <= intake_switch_reg;
      gain_armed_reg <= armed_reg[intake_ch_reg[IDX_W-1:0]] && !post_meets_read;
    end
  end

  always @(posedge clk) begin
    gain_i_reg <= intake_i_reg;
    gain_q_reg <= intake_q_reg;
  end

  // Drop slots of an old epoch before they write
  assign gain_index = gain_ch_reg[IDX_W-1:0];
  assign gain_live = gain_valid_reg && (gain_epoch_reg == epoch_vec[gain_index])
      && !(restart_valid && (restart_ch == gain_ch_reg));

  assign gain_bank = gain_ctx_rd[GAIN_CTX_W-1];
  assign gain_parity = gain_ctx_rd[GAIN_CTX_W-2];
  assign gain_settled = gain_ctx_rd[GAIN_CTX_W-3];
  assign gain_count = gain_ctx_rd[GAIN_W+:COUNT_W];
  assign gain_stored = gain_ctx_rd[GAIN_W-1:0];
  assign gain_first = (gain_count == {COUNT_W{1'b0}});
  assign gain_last = (gain_count == COUNT_LAST);

  // Apply the update measured two blocks back at the first sample of a block
  assign box_even_full = full_even_reg[gain_index];
  assign box_odd_full = full_odd_reg[gain_index];
  assign box_even_data = box_rd[DELTA_W-1:0];
  assign box_odd_data = box_rd[2*DELTA_W-1:DELTA_W];
  assign box_full = gain_parity ? box_odd_full : box_even_full;
  assign box_delta = gain_parity ? box_odd_data : box_even_data;
  assign box_take = gain_live && gain_first && box_full;
  assign gain_sum = {gain_stored[GAIN_W-1], gain_stored} + {box_delta[DELTA_W-1], box_delta};
  assign gain_clamped = (gain_sum < GAIN_MIN) ? GAIN_MIN[GAIN_W-1:0]
      : (gain_sum > GAIN_MAX) ? GAIN_MAX[GAIN_W-1:0] : gain_sum[GAIN_W-1:0];
  assign gain_next = box_take ? gain_clamped : gain_stored;

  // Report each gain update for the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      agc_valid <= 1'b0;
    end else begin
      agc_valid <= box_take;
    end
  end

  always @(posedge clk) begin
    agc_ch   <= gain_ch_reg;
    agc_gain <= gain_clamped;
  end

  // Advance the block position
  assign count_next = gain_count + 1'b1;
  assign parity_next = gain_parity ^ gain_last;
  assign settled_next = gain_settled || (gain_parity && gain_last);
  assign gain_ctx_wr = {bank_now, parity_next, settled_next, count_next, gain_next};

  // Switch to the posted bank at the switch beat. The beat before it is found by its index in
  // the session, modulo 512, which the block position holds.
  assign gain_beat = {gain_parity, gain_count};
  assign post_last = post_rd[BEAT_W-1:0];
  assign post_bank = post_rd[POST_W-1];
  assign bank_now = gain_switch_reg ? post_bank : gain_bank;
  assign switch_detect = gain_live && gain_armed_reg && (gain_beat == post_last)
      && (gain_bank != post_bank);
  assign cfg_sel = bank_now ? bank1_rd : cfg_rd;

  // Tag the decimator's stage count and anti-alias enable, and carry the AGC fields
  assign cfg_sps = cfg_sel[SPS_W-1:0];
  assign cfg_k = sps_stages(cfg_sps);
  assign gain_tag = {sps_anti_alias(cfg_sps, cfg_k), cfg_k};
  assign cfg_ashift = cfg_sel[CFG_W-1-:ASHIFT_W];

  // Measure block 0 with AGC_SHIFT 0 for the acquisition step. Block 1 is
  // measured with AGC_SHIFT 15, whose update always rounds to 0, because its
  // samples still carry the start gain.
  assign gain_ashift = gain_settled ? cfg_ashift : (gain_parity ? {ASHIFT_W{1'b1}} : {ASHIFT_W{1'b0}});
  assign gain_agc = {gain_ashift, cfg_sel[SPS_W+:TARGET_W]};

  // Apply the gain to the sample
  ipk_ingress_scale #(
      .GAIN_W(GAIN_W),
      .TAG_W (TAG_W),
      .AGC_W (AGC_W)
  ) u_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (gain_live),
      .s_ch    (gain_ch_reg),
      .s_epoch (gain_epoch_reg),
      .s_gain  (gain_next),
      .s_i     (gain_i_reg),
      .s_q     (gain_q_reg),
      .s_first (gain_first),
      .s_last  (gain_last),
      .s_parity(gain_parity),
      .s_tag   (gain_tag),
      .s_agc   (gain_agc),
      .m_valid (scaled_valid),
      .m_ch    (scaled_ch),
      .m_epoch (scaled_epoch),
      .m_i     (scaled_i),
      .m_q     (scaled_q),
      .m_first (scaled_first),
      .m_last  (scaled_last),
      .m_parity(scaled_parity),
      .m_tag   (scaled_tag),
      .m_agc   (scaled_agc)
  );

  // Measure block power and post gain updates
  ipk_agc_meter #(
      .NUM_CH (NUM_CH),
      .DELTA_W(DELTA_W)
  ) u_meter (
      .clk          (clk),
      .rst_n        (rst_n),
      .epoch_vec    (epoch_vec),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .s_valid      (scaled_valid),
      .s_ch         (scaled_ch),
      .s_epoch      (scaled_epoch),
      .s_i          (scaled_i),
      .s_q          (scaled_q),
      .s_first      (scaled_first),
      .s_last       (scaled_last),
      .s_parity     (scaled_parity),
      .s_target     (scaled_agc[TARGET_W-1:0]),
      .s_ashift     (scaled_agc[AGC_W-1:TARGET_W]),
      .post_valid   (post_valid),
      .post_ch      (post_ch),
      .post_parity  (post_parity),
      .post_delta   (post_delta)
  );

  assign switch_valid  = beat_switch && !beat_restart;
  assign switch_ch     = s_axis_tuser;
  assign session_valid = beat_session;
  assign session_ch    = s_axis_tuser;
  assign in_accept     = accept_reg;
  assign in_discard    = discard_reg;
  assign spacing_valid = spacing_reg;
  assign spacing_ch    = intake_ch_reg;
  assign m_smp_valid   = scaled_valid;
  assign m_smp_ch      = scaled_ch;
  assign m_smp_epoch   = scaled_epoch;
  assign m_smp_tag     = scaled_tag;
  assign m_smp_i       = scaled_i;
  assign m_smp_q       = scaled_q;

endmodule
