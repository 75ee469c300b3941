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
  localparam integer PROD_W = 32;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer DSUM_W = 35;
  localparam integer DSCALE = 10;
  localparam signed [DSUM_W-DSCALE-1:0] D_MAX = 25'sd131071;
  localparam signed [DSUM_W-DSCALE-1:0] D_MIN = -25'sd131072;
  localparam integer NOISE_SUM_W = 23;

  integer                         stage;

  // Shortened quarter sums for the frequency products
  wire                            unused_power_bits;
  wire signed [             15:0] q0_re;
  wire signed [             15:0] q0_im;
  wire signed [             15:0] q1_re;
  wire signed [             15:0] q1_im;
  wire signed [             15:0] q2_re;
  wire signed [             15:0] q2_im;
  wire signed [             15:0] q3_re;
  wire signed [             15:0] q3_im;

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
  // The CORDIC drops the lowest bit of the selected sum
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [             18:0] part_re;
  reg signed  [             18:0] part_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [             17:0] part_re_reg;
  reg signed  [             17:0] part_im_reg;
  reg         [              1:0] tail_reg          [ 2:9];
  reg signed  [       PROD_W-1:0] prod              [0:11];
  reg signed  [       PAIR_W-1:0] pair_re_reg       [ 0:2];
  reg signed  [       PAIR_W-1:0] pair_im_reg       [ 0:2];
  reg         [             14:0] vtn_reg;
  reg         [             16:0] power13_reg;
  reg         [             17:0] power12_reg;
  reg         [              1:0] mod_reg           [ 6:9];

  reg         [              4:0] quarter_len_reg   [ 6:9];
  wire        [             15:0] power_scale;
  wire        [             15:0] amp_scale;
  wire        [             15:0] amp3_scale;
  reg         [             15:0] amp_sel;
  reg         [             15:0] amp_next;
  wire        [             15:0] freq_scale;
  wire        [             15:0] phase_scale;
  // Each table copy serves only some of its columns
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [             15:0] unused_power_copy [ 0:3];
  wire        [             15:0] unused_amp_copy   [ 0:2];
  wire        [             15:0] unused_freq_copy  [ 0:2];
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
  reg         [             33:0] power_norm_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [             23:0] power_norm_reg    [2:11];
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             31:0] c_pow_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [DSUM_W-DSCALE-1:0] d_re_scaled;
  reg signed  [DSUM_W-DSCALE-1:0] d_im_scaled;
  reg signed  [     CORDIC_W-1:0] d_re_reg;
  reg signed  [     CORDIC_W-1:0] d_im_reg;

  wire signed [             15:0] c_angle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       CORDIC_W:0] c_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [             15:0] d_angle;
  // The top magnitude bit of the frequency vector is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       CORDIC_W:0] d_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [              1:0] log2m;
  reg         [             15:0] half_step;
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             15:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [              2:0] ambiguity;
  reg         [             15:0] step_phase;
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             31:0] amp_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [             15:0] amp_reg;
  reg                             jumped_reg;
  reg signed  [             15:0] c_angle_reg;
  reg signed  [             15:0] lock_phase_reg;
  reg                             lock_post_reg;
  reg                             slip_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [             31:0] amp_sq_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [  NOISE_SUM_W-1:0] noise_diff;
  wire        [              7:0] noise_floor;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [             31:0] freq_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [             31:0] phase_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [             15:0] phase_term_reg;
  reg signed  [             15:0] c_angle_d11_reg;

  assign unused_power_bits = &{1'b0, power[11:0]};
  assign q0_re = p0_re[16:1];
  assign q0_im = p0_im[16:1];
  assign q1_re = p1_re[16:1];
  assign q1_im = p1_im[16:1];
  assign q2_re = p2_re[16:1];
  assign q2_im = p2_im[16:1];
  assign q3_re = p3_re[16:1];
  assign q3_im = p3_im[16:1];

  // Form the quarter-to-quarter products
  always @(*) begin
    prod[0]  = q1_re * q0_re;
    prod[1]  = q1_im * q0_im;
    prod[2]  = q1_im * q0_re;
    prod[3]  = q1_re * q0_im;
    prod[4]  = q2_re * q1_re;
    prod[5]  = q2_im * q1_im;
    prod[6]  = q2_im * q1_re;
    prod[7]  = q2_re * q1_im;
    prod[8]  = q3_re * q2_re;
    prod[9]  = q3_im * q2_im;
    prod[10] = q3_im * q2_re;
    prod[11] = q3_re * q2_im;
  end

  // Add the three pair sums of each rail
  always @(*) begin
    d_re_sum = ({{2{pair_re_reg[0][PAIR_W-1]}}, pair_re_reg[0]} +
                {{2{pair_re_reg[1][PAIR_W-1]}}, pair_re_reg[1]}) +
               {{2{pair_re_reg[2][PAIR_W-1]}}, pair_re_reg[2]};
    d_im_sum = ({{2{pair_im_reg[0][PAIR_W-1]}}, pair_im_reg[0]} +
                {{2{pair_im_reg[1][PAIR_W-1]}}, pair_im_reg[1]}) +
               {{2{pair_im_reg[2][PAIR_W-1]}}, pair_im_reg[2]};
  end

  // Sum the quarters and combine each product pair
  always @(posedge clk) begin
    c_re_reg     <= ({{2{p0_re[16]}}, p0_re} + {{2{p1_re[16]}}, p1_re}) +
                    ({{2{p2_re[16]}}, p2_re} + {{2{p3_re[16]}}, p3_re});
    c_im_reg     <= ({{2{p0_im[16]}}, p0_im} + {{2{p1_im[16]}}, p1_im}) +
                    ({{2{p2_im[16]}}, p2_im} + {{2{p3_im[16]}}, p3_im});
    for (stage = 0; stage < 3; stage = stage + 1) begin
      pair_re_reg[stage] <= {prod[4*stage][PROD_W-1], prod[4*stage]} +
          {prod[4*stage+1][PROD_W-1], prod[4*stage+1]};
      pair_im_reg[stage] <= {prod[4*stage+2][PROD_W-1], prod[4*stage+2]} -
          {prod[4*stage+3][PROD_W-1], prod[4*stage+3]};
    end
    tail1_re_reg <= {{2{p1_re[16]}}, p1_re} + ({{2{p2_re[16]}}, p2_re} + {{2{p3_re[16]}}, p3_re});
    tail1_im_reg <= {{2{p1_im[16]}}, p1_im} + ({{2{p2_im[16]}}, p2_im} + {{2{p3_im[16]}}, p3_im});
    tail2_re_reg <= {p2_re[16], p2_re} + {p3_re[16], p3_re};
    tail2_im_reg <= {p2_im[16], p2_im} + {p3_im[16], p3_im};
    tail3_re_reg <= p3_re;
    tail3_im_reg <= p3_im;
    jump_mod_reg <= mod;
    vtn_reg <= uw_len * verify_th;
    power13_reg <= power[29:13];
    power12_reg <= power[29:12];
  end

  // Test each quarter boundary for a turn beyond atan(2^-s)
  always @(*) begin
    case (jump_mod_reg)
      MOD_BPSK: jump_shift = 2'd0;
      MOD_8PSK: jump_shift = 2'd2;
      default:  jump_shift = 2'd1;
    endcase
  end

  genvar boundary;
  generate
    for (boundary = 1; boundary <= 3; boundary = boundary + 1) begin : g_jump
      assign jump_re[boundary] = {{2{pair_re_reg[boundary-1][PAIR_W-1]}}, pair_re_reg[boundary-1]};
      assign jump_im[boundary] = {{2{pair_im_reg[boundary-1][PAIR_W-1]}}, pair_im_reg[boundary-1]}
          <<< jump_shift;
      assign jump[boundary] = (jump_im[boundary] > jump_re[boundary]) ||
                              (-jump_im[boundary] > jump_re[boundary]);
    end
  endgenerate

  // Keep the quarters after the last jump; VERIFY always takes all four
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
        part_re = {tail2_re_reg[17], tail2_re_reg};
        part_im = {tail2_im_reg[17], tail2_im_reg};
      end
      2'd3: begin
        part_re = {{2{tail3_re_reg[16]}}, tail3_re_reg};
        part_im = {{2{tail3_im_reg[16]}}, tail3_im_reg};
      end
      default: begin
        part_re = c_re_reg;
        part_im = c_im_reg;
      end
    endcase
  end

  always @(posedge clk) begin
    part_re_reg <= part_re[18:1];
    part_im_reg <= part_im[18:1];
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
      .quarter_len(uw_len[6:2]),
      .amp_scale  (unused_power_copy[0]),
      .amp3_scale (unused_power_copy[3]),
      .power_scale(power_scale),
      .freq_scale (unused_power_copy[1]),
      .phase_scale(unused_power_copy[2])
  );

  ipk_frame_sync_recip u_recip_amp (
      .clk        (clk),
      .quarter_len(quarter_len_reg[8]),
      .amp_scale  (amp_scale),
      .amp3_scale (amp3_scale),
      .power_scale(unused_amp_copy[0]),
      .freq_scale (unused_amp_copy[1]),
      .phase_scale(unused_amp_copy[2])
  );

  ipk_frame_sync_recip u_recip_freq (
      .clk        (clk),
      .quarter_len(quarter_len_reg[9]),
      .amp_scale  (unused_freq_copy[0]),
      .amp3_scale (unused_freq_copy[2]),
      .power_scale(unused_freq_copy[1]),
      .freq_scale (freq_scale),
      .phase_scale(phase_scale)
  );

  // Square the correlation, scale the power and sum the products
  assign cf_re = c_re_reg[18:3];
  assign cf_im = c_im_reg[18:3];

  always @(*) begin
    power_norm_prod = power12_reg * power_scale;
  end

  always @(posedge clk) begin
    cf_re_sq_reg <= cf_re * cf_re;
    cf_im_sq_reg <= cf_im * cf_im;
    rhs_reg[2] <= vtn_reg * power13_reg;
    rhs_reg[3] <= rhs_reg[2];
    d_re_scaled <= d_re_sum[DSUM_W-1:DSCALE];
    d_im_scaled <= d_im_sum[DSUM_W-1:DSCALE];
    power_norm_reg[2] <= power_norm_prod[33:10];
    for (stage = 3; stage <= 11; stage = stage + 1) begin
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
      .IN_W(CORDIC_W)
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

  // Scale the magnitude by the symbols of the quarters kept
  always @(*) begin
    amp_sel  = (tail_reg[9] == 2'd1) ? amp3_scale : amp_scale;
    amp_prod = c_mag[CORDIC_W:3] * amp_sel;
    case (tail_reg[9])
      2'd2:    amp_next = (amp_prod[31:27] != 5'd0) ? 16'hFFFF : amp_prod[26:11];
      2'd3:    amp_next = (amp_prod[31:26] != 6'd0) ? 16'hFFFF : amp_prod[25:10];
      default: amp_next = (amp_prod[31:28] != 4'd0) ? 16'hFFFF : amp_prod[27:12];
    endcase
  end

  // Keep the amplitude, the residual and the slip decision
  always @(posedge clk) begin
    amp_reg        <= amp_next;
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

  always @(posedge clk) begin
    amp_sq_reg <= amp_reg * amp_reg;
    verify_freq <= freq_prod[31:8];
    phase_term_reg <= phase_prod[27:12];
    c_angle_d11_reg <= c_angle_reg;
    amp <= amp_reg;
    lock_phase <= lock_phase_reg;
    lock_post <= lock_post_reg;
    slip <= slip_reg;
    jumped <= jumped_reg;
  end

  assign verify_phase = c_angle_d11_reg + phase_term_reg;
  assign corr_phase   = c_angle_d11_reg;

  // Noise is W/N - A^2, floored at A^2 / 1024, in units of 64 LSB^2
  assign noise_floor  = amp_sq_reg[31:24];

  always @(*) begin
    noise_diff = $signed({1'b0, power_norm_reg[11][NOISE_SUM_W-2:0]}) -
        $signed({5'd0, amp_sq_reg[31:14]});
    if (noise_diff < $signed({15'd0, noise_floor})) begin
      noise = {8'd0, noise_floor};
    end else if (noise_diff > 23'sd65535) begin
      noise = 16'hFFFF;
    end else begin
      noise = noise_diff[15:0];
    end
  end

endmodule
