// Timing front: NCO and two-lane interpolator

module ipk_timing_front #(
    parameter integer NUM_CH = 64,
    parameter integer NUM_HB = 3
) (
    clk,
    rst_n,
    epoch_vec,
    cfg_valid,
    cfg_ch,
    cfg_word,
    cfg_data,
    cfg_bank,
    bank_vec,
    restart_valid,
    restart_ch,
    s_smp_valid,
    s_smp_ch,
    s_smp_epoch,
    s_smp_k,
    s_smp_i,
    s_smp_q,
    tring_wr_valid,
    tring_wr_ch,
    tring_wr_idx,
    tring_wr_data,
    apost_valid,
    apost_ch,
    apost_symnum,
    apost_bank,
    spost_valid,
    spost_ch,
    spost_last,
    spost_bank,
    m_ip_valid,
    m_ip_ch,
    m_ip_epoch,
    m_ip_count,
    m_ip_ontime,
    m_ip_i0,
    m_ip_q0,
    m_ip_i1,
    m_ip_q1,
    m_ip_symnum,
    m_ip_bank,
    m_ip_apply
);

  `include "ipk_params.vh"

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer X6_W = 18;
  localparam integer SIXTH_W = 17;
  localparam [SIXTH_W-1:0] SIXTH = 17'd43691;
  localparam integer SIXTH_SHIFT = 10;
  localparam signed [SAMP_W+SIXTH_W:0] SIXTH_ROUND = 512;
  localparam integer PRE_W = 22;
  localparam integer TAP_W = 16;
  localparam integer TAP_SHIFT = 5;
  localparam signed [PRE_W-1:0] TAP_ROUND = 16;
  localparam integer MU_W = 16;
  localparam integer TAU_W = TNCO_W + 1;
  localparam [TNCO_W-1:0] ONE = 32'h4000_0000;
  localparam [SYMNUM_W-1:0] LIVE_SYMBOL = LOOP_DELAY[SYMNUM_W-1:0];
  localparam integer K_W = 2;
  localparam integer BEAT_W = 9;
  localparam integer CFG_W = 2 * TNCO_W;

  // The switch beat is 64 beats after the one that completes the tagged sample, and the
  // ingress watches for the beat before it
  localparam [BEAT_W-1:0] SWITCH_LAST = 9'd62;

  // Context fields
  localparam integer CTX_TAU = 0;
  localparam integer CTX_TCUR = CTX_TAU + TNCO_W;
  localparam integer CTX_TPEND = CTX_TCUR + TNCO_W;
  localparam integer CTX_NNEXT = CTX_TPEND + TNCO_W;
  localparam integer CTX_NEXT_MID = CTX_NNEXT + SYMNUM_W;
  localparam integer CTX_LIVE = CTX_NEXT_MID + 1;
  localparam integer CTX_LOADED = CTX_LIVE + 1;
  localparam integer CTX_X1 = CTX_LOADED + 1;
  localparam integer CTX_X2 = CTX_X1 + 2 * SAMP_W;
  localparam integer CTX_X3 = CTX_X2 + 2 * SAMP_W;
  localparam integer CTX_X3_SIXTH = CTX_X3 + 2 * SAMP_W;
  localparam integer CTX_BANK = CTX_X3_SIXTH + 2 * X6_W;
  localparam integer CTX_COUNT = CTX_BANK + 1;
  localparam integer CTX_W = CTX_COUNT + BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire cfg_valid;
  input wire [CH_W-1:0] cfg_ch;
  input wire [CFG_WORD_W-1:0] cfg_word;
  input wire [31:0] cfg_data;
  input wire cfg_bank;
  input wire [NUM_CH-1:0] bank_vec;
  input wire restart_valid;
  input wire [CH_W-1:0] restart_ch;
  input wire s_smp_valid;
  input wire [CH_W-1:0] s_smp_ch;
  input wire s_smp_epoch;
  input wire [K_W-1:0] s_smp_k;
  input wire [SAMP_W-1:0] s_smp_i;
  input wire [SAMP_W-1:0] s_smp_q;
  input wire tring_wr_valid;
  input wire [CH_W-1:0] tring_wr_ch;
  input wire [RING_IDX_W-1:0] tring_wr_idx;
  input wire [TNCO_W-1:0] tring_wr_data;
  input wire apost_valid;
  input wire [CH_W-1:0] apost_ch;
  input wire [SYMNUM_W-1:0] apost_symnum;
  input wire apost_bank;
  output wire spost_valid;
  output wire [CH_W-1:0] spost_ch;
  output wire [BEAT_W-1:0] spost_last;
  output wire spost_bank;
  output wire m_ip_valid;
  output wire [CH_W-1:0] m_ip_ch;
  output wire m_ip_epoch;
  output wire [1:0] m_ip_count;
  output wire [1:0] m_ip_ontime;
  output wire [SAMP_W-1:0] m_ip_i0;
  output wire [SAMP_W-1:0] m_ip_q0;
  output wire [SAMP_W-1:0] m_ip_i1;
  output wire [SAMP_W-1:0] m_ip_q1;
  output wire [SYMNUM_W-1:0] m_ip_symnum;
  output wire m_ip_bank;
  output wire m_ip_apply;

  // Scale a sample by one sixth, Q.8
  function automatic signed [X6_W-1:0] sixth;
    input signed [SAMP_W-1:0] value;
    reg signed [SAMP_W+SIXTH_W:0] product;
    begin
      product = value * $signed({1'b0, SIXTH});
      product = product + SIXTH_ROUND;
      sixth   = product[SIXTH_SHIFT+:X6_W];
    end
  endfunction

  // Sign-extend to the prefilter width
  function automatic signed [PRE_W-1:0] wide_sample;
    input signed [SAMP_W-1:0] value;
    begin
      wide_sample = {{(PRE_W - SAMP_W) {value[SAMP_W-1]}}, value};
    end
  endfunction

  function automatic signed [PRE_W-1:0] wide_sixth;
    input signed [X6_W-1:0] value;
    begin
      wide_sixth = {{(PRE_W - X6_W) {value[X6_W-1]}}, value};
    end
  endfunction

  // Stage 0: issue the context, config and sample scaling

  wire [CTX_W-1:0] ctx_rd_data;
  wire ctx_rd_fresh;
  wire ctx_wr_valid;
  wire [CTX_W-1:0] ctx_wr_data;
  wire [TNCO_W-1:0] cfg_tnom;
  wire [TNCO_W-1:0] cfg_tnom_in;
  wire [CFG_W-1:0] cfg_rd_data;
  wire [CFG_W-1:0] cfg_wr_mask;
  wire [TNCO_W-1:0] ring_rd_data;
  wire ring_rd_valid;
  wire [RING_IDX_W-1:0] ring_rd_idx;

  reg f1_valid_reg;
  reg [CH_W-1:0] f1_ch_reg;
  reg f1_epoch_reg;
  reg [K_W-1:0] f1_k_reg;
  reg signed [SAMP_W-1:0] f1_i_reg;
  reg signed [SAMP_W-1:0] f1_q_reg;
  reg signed [X6_W-1:0] f1_i6_reg;
  reg signed [X6_W-1:0] f1_q6_reg;
  reg f1_pending_reg;

  // Apply points posted by the frame sync: a flag per channel for a row
  // written since the last restart, and in the row the on-time output that
  // carries the tag and the bank that it switches to
  reg [NUM_CH-1:0] apply_pending_reg;
  wire [SYMNUM_W-1:0] apply_symnum;
  wire apply_bank;
  wire apply_due;
  wire apply_collide;

  ipk_timing_tnom #(
      .NUM_HB(NUM_HB)
  ) u_cfg_tnom (
      .sps (cfg_data),
      .tnom(cfg_tnom_in)
  );

  // Both banks of the nominal interval side by side, bank 1 on top
  assign cfg_wr_mask = {{(TNCO_W) {cfg_bank}}, {(TNCO_W) {!cfg_bank}}};

  ipk_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_cfg (
      .clk    (clk),
      .rd_en  (s_smp_valid),
      .rd_addr(s_smp_ch[IDX_W-1:0]),
      .rd_data(cfg_rd_data),
      .wr_en  (cfg_valid && (cfg_word == CFGW_SPS)),
      .wr_addr(cfg_ch[IDX_W-1:0]),
      .wr_mask(cfg_wr_mask),
      .wr_data({cfg_tnom_in, cfg_tnom_in})
  );

  ipk_loop_ring #(
      .WIDTH     (TNCO_W),
      .NUM_CH    (NUM_CH),
      .CH_W      (CH_W),
      .RING_IDX_W(RING_IDX_W)
  ) u_ring (
      .clk     (clk),
      .wr_valid(tring_wr_valid),
      .wr_ch   (tring_wr_ch),
      .wr_idx  (tring_wr_idx),
      .wr_data (tring_wr_data),
      .rd_valid(ring_rd_valid),
      .rd_ch   (f1_ch_reg),
      .rd_idx  (ring_rd_idx),
      .rd_data (ring_rd_data)
  );

  // A post that writes the row being read leaves the read undefined, so the
  // slot ignores the row and the channel's next visit takes the post
  assign apply_collide = apost_valid && (apost_ch[IDX_W-1:0] == s_smp_ch[IDX_W-1:0]);

  ipk_ram_1r1w #(
      .WIDTH (SYMNUM_W + 1),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_apply (
      .clk    (clk),
      .rd_en  (s_smp_valid),
      .rd_addr(s_smp_ch[IDX_W-1:0]),
      .rd_data({apply_bank, apply_symnum}),
      .wr_en  (apost_valid),
      .wr_addr(apost_ch[IDX_W-1:0]),
      .wr_mask({(SYMNUM_W + 1) {1'b1}}),
      .wr_data({apost_bank, apost_symnum})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg   <= 1'b0;
      f1_ch_reg      <= {CH_W{1'b0}};
      f1_epoch_reg   <= 1'b0;
      f1_k_reg       <= {K_W{1'b0}};
      f1_pending_reg <= 1'b0;
    end else begin
      f1_valid_reg   <= s_smp_valid;
      f1_ch_reg      <= s_smp_ch;
      f1_epoch_reg   <= s_smp_epoch;
      f1_k_reg       <= s_smp_k;
      f1_pending_reg <= apply_pending_reg[s_smp_ch[IDX_W-1:0]] && !apply_collide;
    end
  end

  always @(posedge clk) begin
    f1_i_reg  <= s_smp_i;
    f1_q_reg  <= s_smp_q;
    f1_i6_reg <= sixth(s_smp_i);
    f1_q6_reg <= sixth(s_smp_q);
  end

  // Stage 1: context data, NCO step, prefilter

  wire [TNCO_W-1:0] ctx_tau = ctx_rd_data[CTX_TAU+:TNCO_W];
  wire [TNCO_W-1:0] ctx_tcur = ctx_rd_data[CTX_TCUR+:TNCO_W];
  wire [TNCO_W-1:0] ctx_tpend = ctx_rd_data[CTX_TPEND+:TNCO_W];
  wire [SYMNUM_W-1:0] ctx_nnext = ctx_rd_data[CTX_NNEXT+:SYMNUM_W];
  wire ctx_next_mid = ctx_rd_data[CTX_NEXT_MID];
  wire ctx_live = ctx_rd_data[CTX_LIVE];
  wire ctx_loaded = ctx_rd_data[CTX_LOADED];
  wire signed [SAMP_W-1:0] x1_i = ctx_rd_data[CTX_X1+:SAMP_W];
  wire signed [SAMP_W-1:0] x1_q = ctx_rd_data[CTX_X1+SAMP_W+:SAMP_W];
  wire signed [SAMP_W-1:0] x2_i = ctx_rd_data[CTX_X2+:SAMP_W];
  wire signed [SAMP_W-1:0] x2_q = ctx_rd_data[CTX_X2+SAMP_W+:SAMP_W];
  wire signed [SAMP_W-1:0] x3_i = ctx_rd_data[CTX_X3+:SAMP_W];
  wire signed [SAMP_W-1:0] x3_q = ctx_rd_data[CTX_X3+SAMP_W+:SAMP_W];
  wire signed [X6_W-1:0] x3_i6 = ctx_rd_data[CTX_X3_SIXTH+:X6_W];
  wire signed [X6_W-1:0] x3_q6 = ctx_rd_data[CTX_X3_SIXTH+X6_W+:X6_W];
  wire [BEAT_W-1:0] ctx_count = ctx_rd_data[CTX_COUNT+:BEAT_W];

  // A session starts in the bank that holds the newest copy, which after a held commit that
  // changed SPS is the committed bank
  wire ctx_bank = ctx_rd_fresh ? bank_vec[f1_ch_reg[IDX_W-1:0]] : ctx_rd_data[CTX_BANK];
  assign cfg_tnom = ctx_bank ? cfg_rd_data[CFG_W-1:TNCO_W] : cfg_rd_data[TNCO_W-1:0];

  // Select the intervals that follow each output
  wire [TNCO_W-1:0] t_force = ctx_loaded ? ctx_tcur : cfg_tnom;
  wire a_emit = (ctx_tau[TNCO_W-1:TNCO_FRAC_W] == 2'd0);
  wire a_ontime = !ctx_next_mid;
  wire [TNCO_W-1:0] t_a = (a_ontime && ctx_live) ? ctx_tpend : t_force;
  wire [TNCO_W-1:0] t_b = a_ontime ? t_a : (ctx_live ? ctx_tpend : t_force);

  // Step to the second output
  wire [TAU_W-1:0] tau1 = {1'b0, ctx_tau} + {1'b0, t_a};
  wire b_emit = a_emit && (tau1[TAU_W-1:TNCO_FRAC_W] == 3'd0);
  wire on_emit = a_emit && (a_ontime || b_emit);

  // Step past the last output
  wire [TNCO_W-1:0] tau2 = ctx_tau + t_a + t_b;
  wire [TNCO_W-1:0] tau_last = b_emit ? tau2 : (a_emit ? tau1[TNCO_W-1:0] : ctx_tau);
  wire [TNCO_W-1:0] tau_next = tau_last - ONE;
  wire [TNCO_W-1:0] tcur_next = (on_emit && ctx_live) ? ctx_tpend : ctx_tcur;

  // Prefetch the correction for the next on-time output
  wire [SYMNUM_W-1:0] nnext_after = ctx_nnext + {{(SYMNUM_W - 1) {1'b0}}, on_emit};
  wire live_after = ctx_live || (nnext_after == LIVE_SYMBOL);
  wire loaded_after = ctx_loaded || (on_emit && ctx_live);

  assign ring_rd_valid = f1_valid_reg && live_after;
  assign ring_rd_idx   = nnext_after[RING_IDX_W-1:0];

  // Tag the on-time output at or past the posted symbol while the channel is
  // still in the other bank, and switch the bank on it. Comparing by age
  // rather than equality keeps a late post from hanging, and the bank keeps
  // the row from tagging again.
  wire [SYMNUM_W-1:0] apply_age = ctx_nnext - apply_symnum;
  assign apply_due = f1_pending_reg && on_emit && !apply_age[SYMNUM_W-1] && (ctx_bank != apply_bank);
  wire bank_after = ctx_bank ^ apply_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_pending_reg <= {NUM_CH{1'b0}};
    end else begin
      if (apost_valid) begin
        apply_pending_reg[apost_ch[IDX_W-1:0]] <= 1'b1;
      end
      if (restart_valid) begin
        apply_pending_reg[restart_ch[IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Form the polynomial taps from the sample history
  wire signed [PRE_W-1:0] x1_i_wide = wide_sample(x1_i);
  wire signed [PRE_W-1:0] x1_q_wide = wide_sample(x1_q);
  wire signed [PRE_W-1:0] x2_i_wide = wide_sample(x2_i);
  wire signed [PRE_W-1:0] x2_q_wide = wide_sample(x2_q);
  wire signed [PRE_W-1:0] x3_i6_wide = wide_sixth(x3_i6);
  wire signed [PRE_W-1:0] x3_q6_wide = wide_sixth(x3_q6);
  wire signed [PRE_W-1:0] x0_i6_wide = wide_sixth(f1_i6_reg);
  wire signed [PRE_W-1:0] x0_q6_wide = wide_sixth(f1_q6_reg);
  // The taps are rounded to Q.3 and their range fits TAP_W, so the low and
  // top bits of the full sums are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRE_W-1:0] lin_i_full = (x1_i_wide <<< 8) - (x2_i_wide <<< 7) - (x3_i6_wide <<< 1) - x0_i6_wide + TAP_ROUND;
  wire signed [PRE_W-1:0] lin_q_full = (x1_q_wide <<< 8) - (x2_q_wide <<< 7) - (x3_q6_wide <<< 1) - x0_q6_wide + TAP_ROUND;
  wire signed [PRE_W-1:0] cube_i_full = (x2_i_wide <<< 7) - (x1_i_wide <<< 7) - x3_i6_wide + x0_i6_wide + TAP_ROUND;
  wire signed [PRE_W-1:0] cube_q_full = (x2_q_wide <<< 7) - (x1_q_wide <<< 7) - x3_q6_wide + x0_q6_wide + TAP_ROUND;
  wire signed [PRE_W-1:0] sq_i_full = (wide_sample(x3_i) + x1_i_wide - (x2_i_wide <<< 1)) <<< 2;
  wire signed [PRE_W-1:0] sq_q_full = (wide_sample(x3_q) + x1_q_wide - (x2_q_wide <<< 1)) <<< 2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg f2_valid_reg;
  reg [CH_W-1:0] f2_ch_reg;
  reg f2_epoch_reg;
  reg f2_a_emit_reg;
  reg f2_b_emit_reg;
  reg f2_a_ontime_reg;
  reg f2_live_reg;
  reg f2_loaded_reg;
  reg [SYMNUM_W-1:0] f2_nnext_after_reg;
  reg f2_bank_reg;
  reg f2_apply_reg;
  reg [K_W-1:0] f2_k_reg;
  reg [BEAT_W-1:0] f2_count_reg;
  reg [TNCO_W-1:0] f2_tau_next_reg;
  reg [TNCO_W-1:0] f2_tcur_next_reg;
  reg [6*SAMP_W-1:0] f2_history_reg;
  reg [2*X6_W-1:0] f2_x3_sixth_reg;
  reg [MU_W-1:0] f2_mu0_reg;
  reg [MU_W-1:0] f2_mu1_reg;
  reg signed [TAP_W-1:0] f2_lin_i_reg;
  reg signed [TAP_W-1:0] f2_lin_q_reg;
  reg signed [TAP_W-1:0] f2_sq_i_reg;
  reg signed [TAP_W-1:0] f2_sq_q_reg;
  reg signed [TAP_W-1:0] f2_cube_i_reg;
  reg signed [TAP_W-1:0] f2_cube_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg       <= 1'b0;
      f2_ch_reg          <= {CH_W{1'b0}};
      f2_epoch_reg       <= 1'b0;
      f2_a_emit_reg      <= 1'b0;
      f2_b_emit_reg      <= 1'b0;
      f2_a_ontime_reg    <= 1'b0;
      f2_live_reg        <= 1'b0;
      f2_loaded_reg      <= 1'b0;
      f2_nnext_after_reg <= {SYMNUM_W{1'b0}};
      f2_bank_reg        <= 1'b0;
      f2_apply_reg       <= 1'b0;
      f2_k_reg           <= {K_W{1'b0}};
      f2_count_reg       <= {BEAT_W{1'b0}};
    end else begin
      f2_valid_reg       <= f1_valid_reg;
      f2_ch_reg          <= f1_ch_reg;
      f2_epoch_reg       <= f1_epoch_reg;
      f2_a_emit_reg      <= a_emit;
      f2_b_emit_reg      <= b_emit;
      f2_a_ontime_reg    <= a_ontime;
      f2_live_reg        <= live_after;
      f2_loaded_reg      <= loaded_after;
      f2_nnext_after_reg <= nnext_after;
      f2_bank_reg        <= bank_after;
      f2_apply_reg       <= apply_due;
      f2_k_reg           <= f1_k_reg;
      f2_count_reg       <= ctx_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    f2_tau_next_reg  <= tau_next;
    f2_tcur_next_reg <= tcur_next;
    f2_history_reg   <= {x2_q, x2_i, x1_q, x1_i, f1_q_reg, f1_i_reg};
    f2_x3_sixth_reg  <= {sixth(x2_q), sixth(x2_i)};
    f2_mu0_reg       <= ctx_tau[TNCO_FRAC_W-1-:MU_W];
    f2_mu1_reg       <= tau1[TNCO_FRAC_W-1-:MU_W];
    f2_lin_i_reg     <= lin_i_full[TAP_SHIFT+:TAP_W];
    f2_lin_q_reg     <= lin_q_full[TAP_SHIFT+:TAP_W];
    f2_sq_i_reg      <= sq_i_full[TAP_W-1:0];
    f2_sq_q_reg      <= sq_q_full[TAP_W-1:0];
    f2_cube_i_reg    <= cube_i_full[TAP_SHIFT+:TAP_W];
    f2_cube_q_reg    <= cube_q_full[TAP_SHIFT+:TAP_W];
  end

  // Stage 2: context write-back

  ipk_ctx_pipe #(
      .WIDTH (CTX_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_smp_valid),
      .rd_ch        (s_smp_ch),
      .rd_data      (ctx_rd_data),
      .rd_fresh     (ctx_rd_fresh),
      .wr_valid     (ctx_wr_valid),
      .wr_ch        (f2_ch_reg),
      .wr_data      (ctx_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  wire f2_current = (f2_epoch_reg == epoch_vec[f2_ch_reg[IDX_W-1:0]]);
  wire next_mid_next = f2_a_ontime_reg ^ (f2_a_emit_reg ^ f2_b_emit_reg) ^ 1'b1;

  assign ctx_wr_valid = f2_valid_reg && f2_current;
  assign ctx_wr_data = {
    f2_count_reg,
    f2_bank_reg,
    f2_x3_sixth_reg,
    f2_history_reg,
    f2_loaded_reg,
    f2_live_reg,
    next_mid_next,
    f2_nnext_after_reg,
    ring_rd_data,
    f2_tcur_next_reg,
    f2_tau_next_reg
  };

  // Post the switch beat of the tagged sample to the ingress. The count of decimated samples
  // and the beat index wrap at 512, well beyond the 64-beat margin.
  assign spost_valid = f2_apply_reg && ctx_wr_valid && !(restart_valid && (restart_ch == f2_ch_reg));
  assign spost_ch = f2_ch_reg;
  assign spost_last = (f2_count_reg << f2_k_reg) + SWITCH_LAST;
  assign spost_bank = f2_bank_reg;

  // Place the outputs on the lanes
  wire [1:0] count = {1'b0, f2_a_emit_reg} + {1'b0, f2_b_emit_reg};
  wire [1:0] ontime = {f2_b_emit_reg && !f2_a_ontime_reg, f2_a_emit_reg && f2_a_ontime_reg};
  // Number the slot with its latest on-time output
  wire [SYMNUM_W-1:0] symnum = f2_nnext_after_reg - 1'b1;

  reg f3_valid_reg;
  reg [CH_W-1:0] f3_ch_reg;
  reg f3_epoch_reg;
  reg [1:0] f3_count_reg;
  reg [1:0] f3_ontime_reg;
  reg [SYMNUM_W-1:0] f3_symnum_reg;
  reg f3_bank_reg;
  reg f3_apply_reg;
  reg f4_valid_reg;
  reg [CH_W-1:0] f4_ch_reg;
  reg f4_epoch_reg;
  reg [1:0] f4_count_reg;
  reg [1:0] f4_ontime_reg;
  reg [SYMNUM_W-1:0] f4_symnum_reg;
  reg f4_bank_reg;
  reg f4_apply_reg;
  reg out_valid_reg;
  reg [CH_W-1:0] out_ch_reg;
  reg out_epoch_reg;
  reg [1:0] out_count_reg;
  reg [1:0] out_ontime_reg;
  reg [SYMNUM_W-1:0] out_symnum_reg;
  reg out_bank_reg;
  reg out_apply_reg;

  // Carry the slot alongside the interpolator
  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg   <= 1'b0;
      f3_ch_reg      <= {CH_W{1'b0}};
      f3_epoch_reg   <= 1'b0;
      f3_count_reg   <= 2'd0;
      f3_ontime_reg  <= 2'd0;
      f3_symnum_reg  <= {SYMNUM_W{1'b0}};
      f3_bank_reg    <= 1'b0;
      f3_apply_reg   <= 1'b0;
      f4_valid_reg   <= 1'b0;
      f4_ch_reg      <= {CH_W{1'b0}};
      f4_epoch_reg   <= 1'b0;
      f4_count_reg   <= 2'd0;
      f4_ontime_reg  <= 2'd0;
      f4_symnum_reg  <= {SYMNUM_W{1'b0}};
      f4_bank_reg    <= 1'b0;
      f4_apply_reg   <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_ch_reg     <= {CH_W{1'b0}};
      out_epoch_reg  <= 1'b0;
      out_count_reg  <= 2'd0;
      out_ontime_reg <= 2'd0;
      out_symnum_reg <= {SYMNUM_W{1'b0}};
      out_bank_reg   <= 1'b0;
      out_apply_reg  <= 1'b0;
    end else begin
      f3_valid_reg   <= ctx_wr_valid;
      f3_ch_reg      <= f2_ch_reg;
      f3_epoch_reg   <= f2_epoch_reg;
      f3_count_reg   <= count;
      f3_ontime_reg  <= ontime;
      f3_symnum_reg  <= symnum;
      f3_bank_reg    <= f2_bank_reg;
      f3_apply_reg   <= f2_apply_reg;
      f4_valid_reg   <= f3_valid_reg;
      f4_ch_reg      <= f3_ch_reg;
      f4_epoch_reg   <= f3_epoch_reg;
      f4_count_reg   <= f3_count_reg;
      f4_ontime_reg  <= f3_ontime_reg;
      f4_symnum_reg  <= f3_symnum_reg;
      f4_bank_reg    <= f3_bank_reg;
      f4_apply_reg   <= f3_apply_reg;
      out_valid_reg  <= f4_valid_reg;
      out_ch_reg     <= f4_ch_reg;
      out_epoch_reg  <= f4_epoch_reg;
      out_count_reg  <= f4_count_reg;
      out_ontime_reg <= f4_ontime_reg;
      out_symnum_reg <= f4_symnum_reg;
      out_bank_reg   <= f4_bank_reg;
      out_apply_reg  <= f4_apply_reg;
    end
  end

  // Stages 2 to 4: interpolator lanes
  ipk_farrow u_farrow (
      .clk (clk),
      .mu0 (f2_mu0_reg),
      .mu1 (f2_mu1_reg),
      .w1_i(f2_lin_i_reg),
      .w1_q(f2_lin_q_reg),
      .w2_i(f2_sq_i_reg),
      .w2_q(f2_sq_q_reg),
      .w3_i(f2_cube_i_reg),
      .w3_q(f2_cube_q_reg),
      .x2_i(f2_history_reg[4*SAMP_W+:SAMP_W]),
      .x2_q(f2_history_reg[5*SAMP_W+:SAMP_W]),
      .y0_i(m_ip_i0),
      .y0_q(m_ip_q0),
      .y1_i(m_ip_i1),
      .y1_q(m_ip_q1)
  );

  assign m_ip_valid  = out_valid_reg;
  assign m_ip_ch     = out_ch_reg;
  assign m_ip_epoch  = out_epoch_reg;
  assign m_ip_count  = out_count_reg;
  assign m_ip_ontime = out_ontime_reg;
  assign m_ip_symnum = out_symnum_reg;
  assign m_ip_bank   = out_bank_reg;
  assign m_ip_apply  = out_apply_reg;

endmodule
