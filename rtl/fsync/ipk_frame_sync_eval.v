// Unique word evaluation

module ipk_frame_sync_eval (
    input  wire               clk,
    input  wire signed [16:0] p0_re,
    input  wire signed [16:0] p0_im,
    input  wire signed [16:0] p1_re,
    input  wire signed [16:0] p1_im,
    input  wire signed [16:0] p2_re,
    input  wire signed [16:0] p2_im,
    input  wire signed [16:0] p3_re,
    input  wire signed [16:0] p3_im,
    input  wire        [98:0] pair_re,
    input  wire        [98:0] pair_im,
    input  wire        [29:0] power,
    input  wire        [ 6:0] uw_len,
    input  wire        [ 7:0] verify_th,
    input  wire        [ 1:0] mod,
    input  wire               locked,
    input  wire        [ 4:0] late_quarter_len,
    input  wire        [ 1:0] late_mod,
    output reg                found,
    output wire signed [15:0] verify_phase,
    output reg signed  [23:0] verify_freq,
    output wire signed [15:0] corr_phase,
    output reg signed  [15:0] lock_phase,
    output reg                lock_post,
    output reg                slip,
    output reg                jumped,
    output reg         [15:0] amp,
    output reg         [15:0] noise
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CORDIC_W = 18;
  localparam integer CORR_W = 19;
  localparam integer CORR_GUARD = 4;
  localparam integer MAG_W = CORR_W + 1 + CORR_GUARD;
  localparam integer TABLE_W = 18;
  localparam integer AMP_PROD_W = MAG_W + TABLE_W;
  localparam integer AMP_SHIFT = 20;
  localparam integer FINE_W = 18;
  localparam integer POWER_DROP = 8;
  localparam integer POWER_IN_W = 30 - POWER_DROP + 1;
  localparam integer POWER_SUM_W = POWER_IN_W + POWER_DROP;
  localparam integer NORM_PROD_W = POWER_IN_W + TABLE_W;
  localparam integer POWER_SHIFT = 15;
  localparam integer NORM_W = NORM_PROD_W - POWER_SHIFT;
  localparam integer SQUARE_W = 2 * FINE_W;
  localparam integer SQUARE_FRAC = 18;
  localparam integer NOISE_FRAC = 4;
  localparam integer FLOOR_SHIFT = SQUARE_FRAC + 10;
  localparam integer FLOOR_W = SQUARE_W - FLOOR_SHIFT + 1;
  localparam [AMP_PROD_W-1:0] AMP_ROUND = 1 << (AMP_SHIFT - 1);
  localparam [POWER_SUM_W-1:0] POWER_ROUND = 1 << (POWER_DROP - 1);
  // Half a unit of NOISE rides on the scaled power, so the difference below
  // rounds to the nearest unit when its fraction bits are dropped
  localparam [NORM_PROD_W-1:0] POWER_NORM_ROUND = (1 << (POWER_SHIFT - 1)) +
      (1 << (POWER_SHIFT + NOISE_FRAC - 1));
  localparam [SQUARE_W-1:0] FLOOR_ROUND = 1 << (FLOOR_SHIFT - 1);
  localparam integer PAIR_W = 33;
  localparam integer DSUM_W = 35;
  localparam integer DSCALE = 10;
  localparam signed [DSUM_W-DSCALE-1:0] D_MAX = 25'sd131071;
  localparam signed [DSUM_W-DSCALE-1:0] D_MIN = -25'sd131072;
  localparam integer NOISE_SUM_W = NORM_W + SQUARE_FRAC - NOISE_FRAC + 1;
  localparam integer NOISE_INT_W = NOISE_SUM_W - SQUARE_FRAC;

  integer                         stage;

  reg signed  [             18:0] c_re_reg;
  reg signed  [             18:0] c_im_reg;
  reg signed  [             18:0] tail1_re_reg;
  reg signed  [             18:0] tail1_im_reg;
  reg signed  [             17:0] tail2_re_reg;
  reg signed  [             17:0] tail2_im_reg;
  reg signed  [             16:0] tail3_re_reg;
  reg signed  [             16:0] tail3_im_reg;
  reg         [              1:0] jump_mod_reg;
  reg         [              1:0] jump_shift;
  wire signed [             34:0] jump_re           [ 1:3];
  wire signed [             34:0] jump_im           [ 1:3];
  wire        [              3:1] jump;
  reg         [              1:0] tail;
  reg signed  [       CORR_W-1:0] part_re;
  reg signed  [       CORR_W-1:0] part_im;
  reg signed  [       CORR_W-1:0] part_re_reg;
  reg signed  [       CORR_W-1:0] part_im_reg;
  reg         [              1:0] tail_reg          [ 2:9];
  wire signed [       PAIR_W-1:0] pair_re_sum       [ 0:2];
  wire signed [       PAIR_W-1:0] pair_im_sum       [ 0:2];
  reg         [             14:0] vtn_reg;
  reg         [             16:0] power13_reg;
  // Rounding drops the low power bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  POWER_SUM_W-1:0] power_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [   POWER_IN_W-1:0] power_reg;
  reg         [   POWER_IN_W-1:0] power_hold_reg;
  reg         [              4:0] power_quarter_reg;
  reg         [              1:0] mod_reg           [ 6:9];

  reg         [              4:0] quarter_len_reg   [ 6:9];
  wire        [      TABLE_W-1:0] power_scale;
  wire        [      TABLE_W-1:0] amp_scale;
  wire        [      TABLE_W-1:0] amp3_scale;
  reg         [      TABLE_W-1:0] amp_sel_reg;
  reg         [       FINE_W-1:0] amp_fine_next;
  wire        [             15:0] freq_scale;
  wire        [             15:0] phase_scale;
  // Each table copy serves only some of its columns
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      TABLE_W-1:0] unused_scale_copy [ 0:5];
  wire        [             15:0] unused_freq_copy  [ 0:3];
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [             15:0] cf_re;
  wire signed [             15:0] cf_im;
  reg         [             30:0] cf_re_sq_reg;
  reg         [             30:0] cf_im_sq_reg;
  reg         [             31:0] rhs_reg           [ 2:3];
  // Scaling drops the low-order bits of these
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [       DSUM_W-1:0] d_re_sum;
  reg signed  [       DSUM_W-1:0] d_im_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [  NORM_PROD_W-1:0] power_norm_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [       NORM_W-1:0] power_norm_reg    [3:11];
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             31:0] c_pow_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [DSUM_W-DSCALE-1:0] d_re_scaled;
  reg signed  [DSUM_W-DSCALE-1:0] d_im_scaled;
  reg signed  [     CORDIC_W-1:0] d_re_reg;
  reg signed  [     CORDIC_W-1:0] d_im_reg;

  wire signed [             15:0] c_angle;
  wire        [        MAG_W-1:0] c_mag;
  wire signed [             15:0] d_angle;
  // The magnitude of the frequency vector is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [     CORDIC_W+2:0] d_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [              1:0] log2m;
  reg         [             15:0] half_step;
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             15:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [              2:0] ambiguity;
  reg         [             15:0] step_phase;
  // Rounding drops the low product bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [   AMP_PROD_W-1:0] amp_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [       FINE_W-1:0] amp_fine_reg;
  reg                             amp_up_reg;
  wire                            amp_tie_down;
  wire        [         FINE_W:0] amp_sum;
  reg                             jumped_reg;
  reg signed  [             15:0] c_angle_reg;
  reg signed  [             15:0] lock_phase_reg;
  reg                             lock_post_reg;
  reg                             slip_reg;
  reg         [     SQUARE_W-1:0] amp_sq_reg;
  // The floor keeps only its rounded top bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       SQUARE_W:0] floor_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  // The fraction bits of the difference carry no information after the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [  NOISE_SUM_W-1:0] noise_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [  NOISE_INT_W-1:0] noise_round;
  wire        [      FLOOR_W-1:0] noise_floor;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [             31:0] freq_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [             31:0] phase_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [             15:0] phase_term_reg;
  reg signed  [             15:0] c_angle_d11_reg;

  // Unpack the pair sums of the three quarter boundaries
  genvar boundary;
  generate
    for (boundary = 0; boundary < 3; boundary = boundary + 1) begin : g_pair
      assign pair_re_sum[boundary] = pair_re[boundary*PAIR_W+:PAIR_W];
      assign pair_im_sum[boundary] = pair_im[boundary*PAIR_W+:PAIR_W];
    end
  endgenerate

  // Add the three pair sums of each rail
  always @(*) begin
    d_re_sum = ({{2{pair_re_sum[0][PAIR_W-1]}}, pair_re_sum[0]} +
                {{2{pair_re_sum[1][PAIR_W-1]}}, pair_re_sum[1]}) +
               {{2{pair_re_sum[2][PAIR_W-1]}}, pair_re_sum[2]};
    d_im_sum = ({{2{pair_im_sum[0][PAIR_W-1]}}, pair_im_sum[0]} +
                {{2{pair_im_sum[1][PAIR_W-1]}}, pair_im_sum[1]}) +
               {{2{pair_im_sum[2][PAIR_W-1]}}, pair_im_sum[2]};
  end

  // Round the power to 2^8 LSB^2
  assign power_round = {1'b0, power} + POWER_ROUND;

  // Sum the quarters
  always @(posedge clk) begin
    c_re_reg     <= ({{2{p0_re[16]}}, p0_re} + {{2{p1_re[16]}}, p1_re}) +
                    ({{2{p2_re[16]}}, p2_re} + {{2{p3_re[16]}}, p3_re});
    c_im_reg     <= ({{2{p0_im[16]}}, p0_im} + {{2{p1_im[16]}}, p1_im}) +
                    ({{2{p2_im[16]}}, p2_im} + {{2{p3_im[16]}}, p3_im});
    tail1_re_reg <= {{2{p1_re[16]}}, p1_re} + ({{2{p2_re[16]}}, p2_re} + {{2{p3_re[16]}}, p3_re});
    tail1_im_reg <= {{2{p1_im[16]}}, p1_im} + ({{2{p2_im[16]}}, p2_im} + {{2{p3_im[16]}}, p3_im});
    tail2_re_reg <= {p2_re[16], p2_re} + {p3_re[16], p3_re};
    tail2_im_reg <= {p2_im[16], p2_im} + {p3_im[16], p3_im};
    tail3_re_reg <= p3_re;
    tail3_im_reg <= p3_im;
    jump_mod_reg <= mod;
    vtn_reg <= uw_len * verify_th;
    power13_reg <= power[29:13];
    power_reg <= power_round[POWER_SUM_W-1:POWER_DROP];
    power_quarter_reg <= uw_len[6:2];
  end

  // Test each quarter boundary for a turn beyond atan(2^-s)
  always @(*) begin
    case (jump_mod_reg)
      MOD_BPSK: jump_shift = 2'd0;
      MOD_8PSK: jump_shift = 2'd2;
      default:  jump_shift = 2'd1;
    endcase
  end

  generate
    for (boundary = 1; boundary <= 3; boundary = boundary + 1) begin : g_jump
      assign jump_re[boundary] = {{2{pair_re_sum[boundary-1][PAIR_W-1]}}, pair_re_sum[boundary-1]};
      assign jump_im[boundary] = {{2{pair_im_sum[boundary-1][PAIR_W-1]}}, pair_im_sum[boundary-1]}
          <<< jump_shift;
      assign jump[boundary] = (jump_im[boundary] > jump_re[boundary]) ||
                              (-jump_im[boundary] > jump_re[boundary]);
    end
  endgenerate

  // Keep the quarters after the last jump; VERIFY always takes all four. Two
  // quarters are doubled and one is quadrupled, so that every kept sum but
  // that of three quarters scales like the whole word.
  always @(*) begin
    if (!locked) begin
      tail = 2'd0;
    end else if (jump[3]) begin
      tail = 2'd3;
    end else if (jump[2]) begin
      tail = 2'd2;
    end else if (jump[1]) begin
      tail = 2'd1;
    end else begin
      tail = 2'd0;
    end
    case (tail)
      2'd1: begin
        part_re = tail1_re_reg;
        part_im = tail1_im_reg;
      end
      2'd2: begin
        part_re = {tail2_re_reg, 1'b0};
        part_im = {tail2_im_reg, 1'b0};
      end
      2'd3: begin
        part_re = {tail3_re_reg, 2'b00};
        part_im = {tail3_im_reg, 2'b00};
      end
      default: begin
        part_re = c_re_reg;
        part_im = c_im_reg;
      end
    endcase
  end

  always @(posedge clk) begin
    part_re_reg <= part_re;
    part_im_reg <= part_im;
    tail_reg[2] <= tail;
    for (stage = 3; stage <= 9; stage = stage + 1) begin
      tail_reg[stage] <= tail_reg[stage-1];
    end
  end

  // Take the modulation and quarter length from the state window's copy
  always @(posedge clk) begin
    mod_reg[6] <= late_mod;
    quarter_len_reg[6] <= late_quarter_len;
    for (stage = 7; stage <= 9; stage = stage + 1) begin
      mod_reg[stage] <= mod_reg[stage-1];
    end
    for (stage = 7; stage <= 9; stage = stage + 1) begin
      quarter_len_reg[stage] <= quarter_len_reg[stage-1];
    end
  end

  // Look up each scale in the cycle before its use instead of delaying it
  ipk_frame_sync_recip u_recip_power (
      .clk        (clk),
      .quarter_len(power_quarter_reg),
      .amp_scale  (unused_scale_copy[0]),
      .amp3_scale (unused_scale_copy[1]),
      .power_scale(power_scale),
      .freq_scale (unused_freq_copy[0]),
      .phase_scale(unused_freq_copy[1])
  );

  ipk_frame_sync_recip u_recip_amp (
      .clk        (clk),
      .quarter_len(quarter_len_reg[7]),
      .amp_scale  (amp_scale),
      .amp3_scale (amp3_scale),
      .power_scale(unused_scale_copy[2]),
      .freq_scale (unused_freq_copy[2]),
      .phase_scale(unused_freq_copy[3])
  );

  ipk_frame_sync_recip u_recip_freq (
      .clk        (clk),
      .quarter_len(quarter_len_reg[9]),
      .amp_scale  (unused_scale_copy[3]),
      .amp3_scale (unused_scale_copy[4]),
      .power_scale(unused_scale_copy[5]),
      .freq_scale (freq_scale),
      .phase_scale(phase_scale)
  );

  // Square the correlation, scale the power and sum the products
  assign cf_re = c_re_reg[18:3];
  assign cf_im = c_im_reg[18:3];

  always @(*) begin
    power_norm_prod = power_hold_reg * power_scale + POWER_NORM_ROUND;
  end

  always @(posedge clk) begin
    cf_re_sq_reg <= cf_re * cf_re;
    cf_im_sq_reg <= cf_im * cf_im;
    rhs_reg[2] <= vtn_reg * power13_reg;
    rhs_reg[3] <= rhs_reg[2];
    d_re_scaled <= d_re_sum[DSUM_W-1:DSCALE];
    d_im_scaled <= d_im_sum[DSUM_W-1:DSCALE];
    power_hold_reg <= power_reg;
    power_norm_reg[3] <= power_norm_prod[NORM_PROD_W-1:POWER_SHIFT];
    for (stage = 4; stage <= 11; stage = stage + 1) begin
      power_norm_reg[stage] <= power_norm_reg[stage-1];
    end
  end


  always @(posedge clk) begin
    c_pow_reg <= {1'b0, cf_re_sq_reg} + {1'b0, cf_im_sq_reg};
    if (d_re_scaled > D_MAX) begin
      d_re_reg <= D_MAX[CORDIC_W-1:0];
    end else if (d_re_scaled < D_MIN) begin
      d_re_reg <= D_MIN[CORDIC_W-1:0];
    end else begin
      d_re_reg <= d_re_scaled[CORDIC_W-1:0];
    end
    if (d_im_scaled > D_MAX) begin
      d_im_reg <= D_MAX[CORDIC_W-1:0];
    end else if (d_im_scaled < D_MIN) begin
      d_im_reg <= D_MIN[CORDIC_W-1:0];
    end else begin
      d_im_reg <= d_im_scaled[CORDIC_W-1:0];
    end
  end

  // Compare |C|^2 with VERIFY_TH * W * N / 256 in scaled units
  always @(posedge clk) begin
    found <= ({c_pow_reg[30:0], 1'b0} >= rhs_reg[3]);
  end

  // Take angle and magnitude of the correlation and of the quarter products
  ipk_frame_sync_cordic #(
      .IN_W (CORR_W),
      .GUARD(CORR_GUARD)
  ) u_cordic_corr (
      .clk  (clk),
      .in_x (part_re_reg),
      .in_y (part_im_reg),
      .angle(c_angle),
      .mag  (c_mag)
  );

  ipk_frame_sync_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic_freq (
      .clk  (clk),
      .in_x (d_re_reg),
      .in_y (d_im_reg),
      .angle(d_angle),
      .mag  (d_mag)
  );

  // Round the residual phase to the nearest multiple of 1/M
  always @(*) begin
    case (mod_reg[9])
      MOD_BPSK: log2m = 2'd1;
      MOD_8PSK: log2m = 2'd3;
      default:  log2m = 2'd2;
    endcase
    half_step  = 16'h8000 >> log2m;
    rounded    = c_angle + half_step;
    ambiguity  = rounded[15:13] >> (2'd3 - log2m);
    step_phase = {ambiguity, 13'd0} << (2'd3 - log2m);
  end

  // Choose the scale of the quarters kept a cycle ahead of its product
  always @(posedge clk) begin
    amp_sel_reg <= (tail_reg[8] == 2'd1) ? amp3_scale : amp_scale;
  end

  // Scale the magnitude by the symbols of the quarters kept, to A * 2^6
  always @(*) begin
    amp_prod = c_mag * amp_sel_reg + AMP_ROUND;
    if (amp_prod[AMP_PROD_W-1:AMP_SHIFT+FINE_W] != 0) begin
      amp_fine_next = {FINE_W{1'b1}};
    end else begin
      amp_fine_next = amp_prod[AMP_SHIFT+:FINE_W];
    end
  end

  // Keep the amplitude, the residual and the slip decision
  always @(posedge clk) begin
    amp_fine_reg   <= amp_fine_next;
    amp_up_reg     <= !amp_prod[AMP_SHIFT-1];
    jumped_reg     <= (tail_reg[9] != 2'd0);
    c_angle_reg    <= c_angle;
    lock_phase_reg <= (mod_reg[9] == MOD_8PSK) ? c_angle : step_phase;
    lock_post_reg  <= (mod_reg[9] == MOD_8PSK) || (ambiguity != 3'd0);
    slip_reg       <= (ambiguity != 3'd0);
  end

  always @(*) begin
    freq_prod  = d_angle * $signed({1'b0, freq_scale});
    phase_prod = d_angle * $signed({1'b0, phase_scale});
  end

  // Round the amplitude to A * 2^4. A tie there goes the way that the first
  // rounding did not, so the result is that of a single rounding.
  assign amp_tie_down = amp_up_reg && (amp_fine_reg[1:0] == 2'b10);
  assign amp_sum = {1'b0, amp_fine_reg} + {{(FINE_W - 1) {1'b0}}, !amp_tie_down, amp_tie_down};

  // Square the amplitude and pass the estimates on
  always @(posedge clk) begin
    amp_sq_reg <= amp_fine_reg * amp_fine_reg;
    verify_freq <= freq_prod[31:8];
    phase_term_reg <= phase_prod[27:12];
    c_angle_d11_reg <= c_angle_reg;
    amp <= amp_sum[FINE_W] ? 16'hFFFF : amp_sum[FINE_W-1:2];
    lock_phase <= lock_phase_reg;
    lock_post <= lock_post_reg;
    slip <= slip_reg;
    jumped <= jumped_reg;
  end

  assign verify_phase = c_angle_d11_reg + phase_term_reg;
  assign corr_phase = c_angle_d11_reg;

  // Noise is W/N - A^2, floored at A^2 / 1024, rounded to units of 64 LSB^2
  assign floor_sum = {1'b0, amp_sq_reg} + FLOOR_ROUND;
  assign noise_floor = floor_sum[SQUARE_W:FLOOR_SHIFT];

  always @(*) begin
    noise_diff = $signed({1'b0, power_norm_reg[11], {(SQUARE_FRAC - NOISE_FRAC) {1'b0}}}) -
        $signed({{(NOISE_SUM_W - SQUARE_W) {1'b0}}, amp_sq_reg});
    noise_round = noise_diff[NOISE_SUM_W-1:SQUARE_FRAC];
    if (noise_round < $signed({{(NOISE_INT_W - FLOOR_W) {1'b0}}, noise_floor})) begin
      noise = {{(16 - FLOOR_W) {1'b0}}, noise_floor};
    end else if (noise_round > $signed({{(NOISE_INT_W - 16) {1'b0}}, 16'hFFFF})) begin
      noise = 16'hFFFF;
    end else begin
      noise = noise_round[15:0];
    end
  end

endmodule
