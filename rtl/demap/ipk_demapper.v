// Soft-decision demapper

module ipk_demapper #(
    parameter integer NUM_CH = 64
) (
    clk,
    rst_n,
    epoch_vec,
    s_fs_valid,
    s_fs_ch,
    s_fs_epoch,
    s_fs_i,
    s_fs_q,
    s_fs_mod,
    s_fs_sof,
    s_fs_slip,
    s_fs_rot,
    s_fs_amp,
    s_fs_noise,
    s_fs_llr_shift,
    m_dm_valid,
    m_dm_ch,
    m_dm_epoch,
    m_dm_llr,
    m_dm_mod,
    m_dm_sof,
    m_dm_slip
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Frame sync formats: amplitude A * 2^AMP_FRAC, noise sigma2 / 2^NOISE_SHIFT
  localparam integer AMP_FRAC = 4;
  localparam integer NOISE_SHIFT = 6;

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer LATENCY = 10;
  localparam integer QUAD_W = SYM_W + 1;
  localparam integer TRIG_W = 16;
  localparam integer TRIG_FRAC = 14;
  localparam integer ROT_FRAC = 2;
  // cos and sin never exceed 2^14, so a product needs one bit less than its operands
  localparam integer PROD_W = QUAD_W + TRIG_W - 1;
  localparam integer YR_W = 16;
  localparam integer SUM_W = YR_W + 1;
  localparam integer HALF_W = 16;
  localparam integer HALF_FRAC = 15;
  localparam [HALF_W-1:0] INV_SQRT2 = 16'd23170;
  localparam integer METRIC_W = 16;
  localparam integer EXP_W = 4;
  localparam integer AMP_PROD_W = 2 * SCALE_W;
  localparam integer AMP_EXP_W = 5;
  localparam integer SHIFT_W = 7;
  localparam integer LLR_PROD_W = 32;
  localparam integer SHAMT_W = 5;
  localparam integer SIDE_W = CH_W + 1 + 2 + 1 + 1 + 2;
  localparam integer OUT_SIDE_W = SIDE_W - 2;
  localparam integer SHIFT_STAGE = 6;
  localparam integer SHIFT_BASE = 2 * SCALE_W - 3 + NOISE_SHIFT + AMP_FRAC;
  // The shift is at least SHIFT_BASE - 31 - 1 = 7, because the amplitude exponent is at most 31
  // and the other terms are not negative, so the seven low product bits never reach an LLR
  localparam integer SHAMT_MIN = 7;
  localparam integer KEEP_W = LLR_PROD_W - SHAMT_MIN;
  // Any half-step value beyond seven bits saturates the LLR anyway
  localparam integer HALF_KEEP_W = LLR_W + 1;
  localparam signed [KEEP_W-1:0] HALF_KEEP_MAX = (1 <<< (HALF_KEEP_W - 1)) - 1;
  localparam signed [KEEP_W-1:0] HALF_KEEP_MIN = -(1 <<< (HALF_KEEP_W - 1));
  localparam signed [LLR_PROD_W-1:0] LLR_MAX = 31;
  localparam signed [LLR_PROD_W-1:0] LLR_MIN = -31;
  localparam signed [PROD_W-1:0] ROT_ROUND = 1 <<< (TRIG_FRAC - ROT_FRAC - 1);
  localparam signed [SUM_W+HALF_W:0] HALF_ROUND = 1 <<< (HALF_FRAC - 1);

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire s_fs_valid;
  input wire [CH_W-1:0] s_fs_ch;
  input wire s_fs_epoch;
  input wire [SYM_W-1:0] s_fs_i;
  input wire [SYM_W-1:0] s_fs_q;
  input wire [1:0] s_fs_mod;
  input wire s_fs_sof;
  input wire s_fs_slip;
  input wire [ROT_W-1:0] s_fs_rot;
  input wire [SCALE_W-1:0] s_fs_amp;
  input wire [SCALE_W-1:0] s_fs_noise;
  input wire [1:0] s_fs_llr_shift;
  output wire m_dm_valid;
  output wire [CH_W-1:0] m_dm_ch;
  output wire m_dm_epoch;
  output wire [3*LLR_W-1:0] m_dm_llr;
  output wire [1:0] m_dm_mod;
  output wire m_dm_sof;
  output wire m_dm_slip;

  // Valid and side-band pipe
  reg [LATENCY:1] valid_reg;
  reg [SIDE_W-1:0] side_reg[1:SHIFT_STAGE];
  reg [OUT_SIDE_W-1:0] side_out_reg[SHIFT_STAGE+1:LATENCY];
  wire [SIDE_W-1:0] side_in;
  wire slot_current;

  // Rotation
  reg signed [QUAD_W-1:0] quad_i_reg;
  reg signed [QUAD_W-1:0] quad_q_reg;
  reg [TRIG_W-2:0] cos_reg;
  reg [TRIG_W-2:0] sin_reg;
  reg signed [PROD_W-1:0] prod_ic_reg;
  reg signed [PROD_W-1:0] prod_qs_reg;
  reg signed [PROD_W-1:0] prod_qc_reg;
  reg signed [PROD_W-1:0] prod_is_reg;
  reg signed [YR_W-1:0] rot_i_reg;
  reg signed [YR_W-1:0] rot_q_reg;
  reg signed [QUAD_W-1:0] quad_i_next;
  reg signed [QUAD_W-1:0] quad_q_next;
  wire [ROT_W-3:0] fine_index;
  wire [14:0] cos_value;
  wire [14:0] sin_value;

  // Sums are wider than any rotated value and their low bits are rounded off
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] rot_i_full;
  wire signed [PROD_W-1:0] rot_q_full;
  wire signed [SUM_W+HALF_W:0] u_full;
  wire signed [SUM_W+HALF_W:0] v_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Metrics
  reg signed [SUM_W-1:0] sum_reg;
  reg signed [SUM_W-1:0] diff_reg;
  reg signed [YR_W-1:0] y_i5_reg;
  // The sum and difference are exact, so half their sum and difference are the rotated parts
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W:0] twice_i;
  wire signed [SUM_W:0] twice_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [YR_W-1:0] y_q5_reg;
  reg signed [METRIC_W-1:0] u_reg;
  reg signed [METRIC_W-1:0] v_reg;

  // Level-one comparisons
  reg signed [METRIC_W-1:0] pair_max_reg;
  reg signed [METRIC_W-1:0] pair_min_reg;
  reg signed [METRIC_W-1:0] set0_max_reg;
  reg signed [METRIC_W-1:0] set0_min_reg;
  reg signed [METRIC_W-1:0] set1_max_reg;
  reg signed [METRIC_W-1:0] set1_min_reg;
  reg signed [METRIC_W-1:0] outer_reg;
  reg signed [METRIC_W-1:0] inner_reg;
  wire signed [METRIC_W-1:0] neg_q;
  wire signed [METRIC_W-1:0] neg_v;
  wire signed [METRIC_W-1:0] abs_i;
  wire signed [METRIC_W-1:0] abs_q;
  wire signed [METRIC_W-1:0] abs_u;
  wire signed [METRIC_W-1:0] abs_v;
  wire [1:0] mod5;

  // Bit metrics
  reg signed [METRIC_W-1:0] metric0_reg;
  reg signed [METRIC_W-1:0] metric1_reg;
  reg signed [METRIC_W-1:0] metric2_reg;
  reg signed [METRIC_W-1:0] metric0_next;
  reg signed [METRIC_W-1:0] metric1_next;
  reg signed [METRIC_W-1:0] metric2_next;

  // Scale
  reg [SCALE_W-1:0] amp_reg[1:5];
  reg [EXP_W-1:0] noise_exp6_reg;
  reg [AMP_PROD_W-1:0] amp_prod_reg;
  reg [SCALE_W-1:0] scale_reg;
  reg [SHAMT_W-1:0] shamt_reg;
  reg [SHAMT_W-1:0] shamt8_reg;
  reg [SCALE_W-1:0] scale_next;
  reg [AMP_EXP_W-1:0] amp_exp_next;
  wire [SCALE_W-1:0] noise_mantissa;
  wire [EXP_W-1:0] noise_exp;
  wire signed [SHIFT_W-1:0] shift_full;

  // Output
  reg signed [KEEP_W-1:0] llr_prod_reg[0:2];
  reg signed [HALF_KEEP_W-1:0] llr_half_reg[0:2];
  reg signed [HALF_KEEP_W-1:0] llr_half_next[0:2];
  reg signed [KEEP_W-1:0] llr_shifted[0:2];
  wire [SHAMT_W-1:0] shamt_rest;
  reg [LLR_W-1:0] llr_reg[0:2];
  reg [LLR_W-1:0] llr_next[0:2];
  reg signed [LLR_PROD_W-1:0] llr_half_wide[0:2];
  reg signed [LLR_PROD_W-1:0] llr_round[0:2];
  // The product bits below the minimum shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [LLR_PROD_W-1:0] llr_full[0:2];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [METRIC_W-1:0] metric[0:2];

  // Drop slots of an old epoch
  assign slot_current = s_fs_valid && (s_fs_epoch == epoch_vec[s_fs_ch[IDX_W-1:0]]);
  assign side_in = {s_fs_ch, s_fs_epoch, s_fs_mod, s_fs_sof, s_fs_slip, s_fs_llr_shift};

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], slot_current};
    end
  end

  // Drop the LLR shift from the side band once the shift amount is formed
  always @(posedge clk) begin
    side_reg[1] <= side_in;
    for (stage = 2; stage <= SHIFT_STAGE; stage = stage + 1) begin
      side_reg[stage] <= side_reg[stage-1];
    end
    side_out_reg[SHIFT_STAGE+1] <= side_reg[SHIFT_STAGE][SIDE_W-1:2];
    for (stage = SHIFT_STAGE + 2; stage <= LATENCY; stage = stage + 1) begin
      side_out_reg[stage] <= side_out_reg[stage-1];
    end
  end

  // Rotate by the quadrant, exp(-j pi/2 q)
  always @(*) begin
    case (s_fs_rot[ROT_W-1-:2])
      2'd1: begin
        quad_i_next = {s_fs_q[SYM_W-1], s_fs_q};
        quad_q_next = -{s_fs_i[SYM_W-1], s_fs_i};
      end
      2'd2: begin
        quad_i_next = -{s_fs_i[SYM_W-1], s_fs_i};
        quad_q_next = -{s_fs_q[SYM_W-1], s_fs_q};
      end
      2'd3: begin
        quad_i_next = -{s_fs_q[SYM_W-1], s_fs_q};
        quad_q_next = {s_fs_i[SYM_W-1], s_fs_i};
      end
      default: begin
        quad_i_next = {s_fs_i[SYM_W-1], s_fs_i};
        quad_q_next = {s_fs_q[SYM_W-1], s_fs_q};
      end
    endcase
  end

  // Look up the fine angle; sin(k) = cos(256 - k)
  assign fine_index = s_fs_rot[ROT_W-3:0];

  ipk_demap_cos_rom u_cos_rom (
      .index({1'b0, fine_index}),
      .value(cos_value)
  );

  ipk_demap_cos_rom u_sin_rom (
      .index(9'd256 - {1'b0, fine_index}),
      .value(sin_value)
  );

  // Rotate by the fine angle, keeping two fraction bits
  assign rot_i_full = prod_ic_reg + prod_qs_reg + ROT_ROUND;
  assign rot_q_full = prod_qc_reg - prod_is_reg + ROT_ROUND;

  always @(posedge clk) begin
    quad_i_reg  <= quad_i_next;
    quad_q_reg  <= quad_q_next;
    cos_reg     <= cos_value;
    sin_reg     <= sin_value;

    prod_ic_reg <= quad_i_reg * $signed({1'b0, cos_reg});
    prod_qs_reg <= quad_q_reg * $signed({1'b0, sin_reg});
    prod_qc_reg <= quad_q_reg * $signed({1'b0, cos_reg});
    prod_is_reg <= quad_i_reg * $signed({1'b0, sin_reg});

    rot_i_reg   <= rot_i_full[TRIG_FRAC-ROT_FRAC+:YR_W];
    rot_q_reg   <= rot_q_full[TRIG_FRAC-ROT_FRAC+:YR_W];
  end

  // Form the 8PSK diagonals u = (I + Q) / sqrt2 and v = (I - Q) / sqrt2
  assign u_full  = sum_reg * $signed({1'b0, INV_SQRT2}) + HALF_ROUND;
  assign v_full  = diff_reg * $signed({1'b0, INV_SQRT2}) + HALF_ROUND;

  assign twice_i = sum_reg + diff_reg;
  assign twice_q = sum_reg - diff_reg;

  always @(posedge clk) begin
    sum_reg  <= rot_i_reg + rot_q_reg;
    diff_reg <= rot_i_reg - rot_q_reg;

    y_i5_reg <= twice_i[YR_W:1];
    y_q5_reg <= twice_q[YR_W:1];
    u_reg    <= u_full[HALF_FRAC+:METRIC_W];
    v_reg    <= v_full[HALF_FRAC+:METRIC_W];
  end

  // Compare metric pairs
  assign neg_q = -y_q5_reg;
  assign neg_v = -v_reg;
  assign abs_i = y_i5_reg[YR_W-1] ? -y_i5_reg : y_i5_reg;
  assign abs_q = y_q5_reg[YR_W-1] ? -y_q5_reg : y_q5_reg;
  assign abs_u = u_reg[METRIC_W-1] ? -u_reg : u_reg;
  assign abs_v = v_reg[METRIC_W-1] ? -v_reg : v_reg;

  // BPSK and QPSK slots carry their two metrics in the pair registers
  assign mod5  = side_reg[5][5:4];

  always @(posedge clk) begin
    if (mod5 == MOD_8PSK) begin
      pair_max_reg <= (y_i5_reg > u_reg) ? y_i5_reg : u_reg;
      pair_min_reg <= (y_i5_reg > u_reg) ? u_reg : y_i5_reg;
    end else if (mod5 == MOD_BPSK) begin
      pair_max_reg <= y_i5_reg <<< 1;
      pair_min_reg <= {METRIC_W{1'b0}};
    end else begin
      pair_max_reg <= y_i5_reg + y_q5_reg;
      pair_min_reg <= y_i5_reg - y_q5_reg;
    end
    set0_max_reg <= (y_q5_reg > neg_v) ? y_q5_reg : neg_v;
    set0_min_reg <= (y_q5_reg > neg_v) ? neg_v : y_q5_reg;
    set1_max_reg <= (neg_q > v_reg) ? neg_q : v_reg;
    set1_min_reg <= (neg_q > v_reg) ? v_reg : neg_q;
    outer_reg    <= (abs_i > abs_v) ? abs_i : abs_v;
    inner_reg    <= (abs_q > abs_u) ? abs_q : abs_u;
  end

  // Select the bit metrics of the modulation; code 3 is QPSK
  always @(*) begin
    metric0_next = pair_max_reg;
    metric1_next = pair_min_reg;
    metric2_next = {METRIC_W{1'b0}};
    case (side_reg[6][5:4])
      MOD_8PSK: begin
        metric0_next = ((pair_max_reg > set0_max_reg) ? pair_max_reg : set0_max_reg) +
            ((pair_min_reg < set0_min_reg) ? pair_min_reg : set0_min_reg);
        metric1_next = ((pair_max_reg > set1_max_reg) ? pair_max_reg : set1_max_reg) +
            ((pair_min_reg < set1_min_reg) ? pair_min_reg : set1_min_reg);
        metric2_next = outer_reg - inner_reg;
      end
      default: begin
        metric0_next = pair_max_reg;
      end
    endcase
  end

  always @(posedge clk) begin
    metric0_reg <= metric0_next;
    metric1_reg <= metric1_next;
    metric2_reg <= metric2_next;
  end

  // Reciprocal of the noise estimate
  ipk_recip u_recip (
      .clk     (clk),
      .value   (s_fs_noise),
      .mantissa(noise_mantissa),
      .exponent(noise_exp)
  );

  // Normalize 2A / sigma2 to a mantissa and a right shift
  integer bit_index;
  always @(*) begin
    scale_next   = {SCALE_W{1'b0}};
    amp_exp_next = {AMP_EXP_W{1'b0}};
    for (bit_index = SCALE_W - 1; bit_index < AMP_PROD_W; bit_index = bit_index + 1) begin
      if (amp_prod_reg[bit_index]) begin
        scale_next   = amp_prod_reg[bit_index-:SCALE_W];
        amp_exp_next = bit_index[AMP_EXP_W-1:0];
      end
    end
    if (amp_prod_reg[AMP_PROD_W-1:SCALE_W-1] == {(AMP_PROD_W - SCALE_W + 1) {1'b0}}) begin
      scale_next   = amp_prod_reg[SCALE_W-1:0];
      amp_exp_next = SCALE_W[AMP_EXP_W-1:0] - 5'd1;
    end
  end

  assign shift_full = SHIFT_BASE[SHIFT_W-1:0] + {3'b000, noise_exp6_reg} +
      {5'b00000, side_reg[6][1:0]} - {2'b00, amp_exp_next} - 7'sd1;

  always @(posedge clk) begin
    amp_reg[1]     <= s_fs_amp;
    amp_reg[2]     <= amp_reg[1];
    amp_reg[3]     <= amp_reg[2];
    amp_reg[4]     <= amp_reg[3];
    amp_reg[5]     <= amp_reg[4];
    noise_exp6_reg <= noise_exp;
    amp_prod_reg   <= amp_reg[5] * noise_mantissa;

    scale_reg      <= scale_next;
    if (shift_full < 0) begin
      shamt_reg <= {SHAMT_W{1'b0}};
    end else if (shift_full > 7'sd31) begin
      shamt_reg <= {SHAMT_W{1'b1}};
    end else begin
      shamt_reg <= shift_full[SHAMT_W-1:0];
    end
    shamt8_reg <= shamt_reg;
  end

  // Scale, shift, round and saturate
  assign metric[0]  = metric0_reg;
  assign metric[1]  = metric1_reg;
  assign metric[2]  = metric2_reg;

  assign shamt_rest = shamt8_reg - SHAMT_MIN[SHAMT_W-1:0];

  integer bit_pos;
  always @(*) begin
    for (bit_pos = 0; bit_pos < 3; bit_pos = bit_pos + 1) begin
      llr_full[bit_pos] = $signed({1'b0, scale_reg}) * metric[bit_pos];
      llr_shifted[bit_pos] = llr_prod_reg[bit_pos] >>> shamt_rest;
      if (llr_shifted[bit_pos] > HALF_KEEP_MAX) begin
        llr_half_next[bit_pos] = HALF_KEEP_MAX[HALF_KEEP_W-1:0];
      end else if (llr_shifted[bit_pos] < HALF_KEEP_MIN) begin
        llr_half_next[bit_pos] = HALF_KEEP_MIN[HALF_KEEP_W-1:0];
      end else begin
        llr_half_next[bit_pos] = llr_shifted[bit_pos][HALF_KEEP_W-1:0];
      end
      llr_half_wide[bit_pos] = {
        {(LLR_PROD_W - HALF_KEEP_W) {llr_half_reg[bit_pos][HALF_KEEP_W-1]}}, llr_half_reg[bit_pos]
      };
      llr_round[bit_pos] = (llr_half_wide[bit_pos] + 1) >>> 1;
      if (llr_round[bit_pos] > LLR_MAX) begin
        llr_next[bit_pos] = LLR_MAX[LLR_W-1:0];
      end else if (llr_round[bit_pos] < LLR_MIN) begin
        llr_next[bit_pos] = LLR_MIN[LLR_W-1:0];
      end else begin
        llr_next[bit_pos] = llr_round[bit_pos][LLR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    for (bit_pos = 0; bit_pos < 3; bit_pos = bit_pos + 1) begin
      llr_prod_reg[bit_pos] <= llr_full[bit_pos][LLR_PROD_W-1:SHAMT_MIN];
      llr_half_reg[bit_pos] <= llr_half_next[bit_pos];
      llr_reg[bit_pos]      <= llr_next[bit_pos];
    end
  end

  assign m_dm_valid = valid_reg[LATENCY];
  assign {m_dm_ch, m_dm_epoch, m_dm_mod, m_dm_sof, m_dm_slip} = side_out_reg[LATENCY];
  assign m_dm_llr = {llr_reg[2], llr_reg[1], llr_reg[0]};

endmodule
