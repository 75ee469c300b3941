// CORDIC derotator, one lane

module ipk_cordic #(
    parameter integer SAMP_W  = 12,
    parameter integer ANGLE_W = 25
) (
    input  wire               clk,
    input  wire [ SAMP_W-1:0] s_i,
    input  wire [ SAMP_W-1:0] s_q,
    input  wire [ANGLE_W-1:0] s_angle,
    output wire [ SAMP_W-1:0] m_i,
    output wire [ SAMP_W-1:0] m_q
);

  // Vector datapath: 13 integer and 5 fraction bits
  localparam integer XY_FRAC = 5;
  localparam integer XY_W = SAMP_W + 1 + XY_FRAC;
  localparam integer Z_W = ANGLE_W - 1;

  // Residual bounds after stages 2, 3 and 4 are 2476042, 664100 and 166832,
  // so those registers keep only the bits below the sign copies
  localparam integer Z2_W = Z_W - 1;
  localparam integer Z3_W = Z_W - 3;
  localparam integer Z4_W = Z_W - 5;

  // Inverse of the gain of eight iterations, 2^16 / 1.6467435
  localparam integer GAIN_W = 17;
  localparam signed [GAIN_W-1:0] INV_GAIN = 17'sd39797;
  localparam integer GAIN_SHIFT = 16 - XY_FRAC;
  localparam integer PROD_W = SAMP_W + GAIN_W;

  // Arc tangents of 2^-i in 2^-25 cycles
  localparam signed [Z_W-1:0] ATAN_0 = 24'sd4194304;
  localparam signed [Z_W-1:0] ATAN_1 = 24'sd2476042;
  localparam signed [Z_W-1:0] ATAN_2 = 24'sd1308273;
  localparam signed [Z_W-1:0] ATAN_3 = 24'sd664100;
  localparam signed [Z_W-1:0] ATAN_4 = 24'sd333339;
  localparam signed [Z_W-1:0] ATAN_5 = 24'sd166832;
  localparam signed [Z_W-1:0] ATAN_6 = 24'sd83436;

  // Residual angle in 2^-22 rad: cycles times 2 pi / 8 in Q0.16, and the
  // last two arc tangents in radians
  localparam integer RAD_W = 19;
  localparam integer RAD_SHIFT = 16;
  localparam signed [17:0] CYCLE_TO_RAD = 18'sd51472;
  localparam signed [RAD_W-1:0] ATAN_RAD_6 = 19'sd65531;
  localparam signed [RAD_W-1:0] ATAN_RAD_7 = 19'sd32767;
  localparam integer RAD_FRAC = 22;

  localparam integer ACC_W = XY_W + RAD_FRAC + 2;
  localparam integer OUT_SHIFT = RAD_FRAC + XY_FRAC;
  localparam integer ROUND_W = ACC_W - OUT_SHIFT;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (SAMP_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (SAMP_W - 1));

  // Rotate by -atan(2^-shift) when the residual is positive, else by +atan
  function automatic [2*XY_W-1:0] rotate;
    input signed [XY_W-1:0] x;
    input signed [XY_W-1:0] y;
    input positive;
    input integer shift;
    reg signed [XY_W-1:0] x_shifted;
    reg signed [XY_W-1:0] y_shifted;
    begin
      x_shifted = x >>> shift;
      y_shifted = y >>> shift;
      if (positive) begin
        rotate = {y - x_shifted, x + y_shifted};
      end else begin
        rotate = {y + x_shifted, x - y_shifted};
      end
    end
  endfunction

  function automatic signed [Z_W-1:0] step_angle;
    input signed [Z_W-1:0] z;
    input signed [Z_W-1:0] atan;
    begin
      step_angle = z[Z_W-1] ? z + atan : z - atan;
    end
  endfunction

  // Stage 0: hold the sample while the angle is computed
  reg [SAMP_W-1:0] i0_reg;
  reg [SAMP_W-1:0] q0_reg;

  always @(posedge clk) begin
    i0_reg <= s_i;
    q0_reg <= s_q;
  end

  // Stage 1: remove the CORDIC gain up front. The sample waits at its input
  // width, so the gain multiply sits in this stage.
  /* verilator lint_off UNUSEDSIGNAL */
  // Product fraction bits below the datapath are dropped
  wire signed [PROD_W-1:0] scaled_i = $signed(i0_reg) * INV_GAIN;
  wire signed [PROD_W-1:0] scaled_q = $signed(q0_reg) * INV_GAIN;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [  XY_W-1:0] x1_reg;
  reg signed  [  XY_W-1:0] y1_reg;

  always @(posedge clk) begin
    x1_reg <= scaled_i[GAIN_SHIFT+:XY_W];
    y1_reg <= scaled_q[GAIN_SHIFT+:XY_W];
  end

  // Stage 2: rotate by the nearest quarter cycle, then iterations 0 and 1
  localparam [ANGLE_W-1:0] EIGHTH = {3'b001, {(ANGLE_W - 3) {1'b0}}};
  wire        [ANGLE_W-1:0] angle_offset = s_angle + EIGHTH;
  wire        [        1:0] quadrant = angle_offset[ANGLE_W-1-:2];
  wire signed [    Z_W-1:0] residual = {1'b0, angle_offset[ANGLE_W-3:0]} - $signed(EIGHTH[Z_W-1:0]);

  // Invert rather than negate to keep an adder out of this path; the error
  // is one datapath LSB, 1/32 of an output LSB
  reg signed  [   XY_W-1:0] x_quad;
  reg signed  [   XY_W-1:0] y_quad;

  always @(*) begin
    case (quadrant)
      2'd0: begin
        x_quad = x1_reg;
        y_quad = y1_reg;
      end
      2'd1: begin
        x_quad = y1_reg;
        y_quad = ~x1_reg;
      end
      2'd2: begin
        x_quad = ~x1_reg;
        y_quad = ~y1_reg;
      end
      default: begin
        x_quad = ~y1_reg;
        y_quad = x1_reg;
      end
    endcase
  end

  wire [2*XY_W-1:0] iter0 = rotate(x_quad, y_quad, !residual[Z_W-1], 0);
  wire signed [Z_W-1:0] z_iter0 = step_angle(residual, ATAN_0);
  wire [2*XY_W-1:0] iter1 = rotate(iter0[XY_W-1:0], iter0[2*XY_W-1:XY_W], !z_iter0[Z_W-1], 1);

  reg signed [XY_W-1:0] x2_reg;
  reg signed [XY_W-1:0] y2_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sign copies above the bound
  wire signed [Z_W-1:0] z2_next = step_angle(z_iter0, ATAN_1);
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [Z2_W-1:0] z2_reg;

  always @(posedge clk) begin
    x2_reg <= iter1[XY_W-1:0];
    y2_reg <= iter1[2*XY_W-1:XY_W];
    z2_reg <= z2_next[Z2_W-1:0];
  end

  wire signed [Z_W-1:0] z2 = {{(Z_W - Z2_W) {z2_reg[Z2_W-1]}}, z2_reg};

  // Stage 3: iterations 2 and 3
  wire [2*XY_W-1:0] iter2 = rotate(x2_reg, y2_reg, !z2[Z_W-1], 2);
  wire signed [Z_W-1:0] z_iter2 = step_angle(z2, ATAN_2);
  wire [2*XY_W-1:0] iter3 = rotate(iter2[XY_W-1:0], iter2[2*XY_W-1:XY_W], !z_iter2[Z_W-1], 3);

  reg signed [XY_W-1:0] x3_reg;
  reg signed [XY_W-1:0] y3_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sign copies above the bound
  wire signed [Z_W-1:0] z3_next = step_angle(z_iter2, ATAN_3);
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [Z3_W-1:0] z3_reg;

  always @(posedge clk) begin
    x3_reg <= iter3[XY_W-1:0];
    y3_reg <= iter3[2*XY_W-1:XY_W];
    z3_reg <= z3_next[Z3_W-1:0];
  end

  wire signed [Z_W-1:0] z3 = {{(Z_W - Z3_W) {z3_reg[Z3_W-1]}}, z3_reg};

  // Stage 4: iterations 4 and 5
  wire [2*XY_W-1:0] iter4 = rotate(x3_reg, y3_reg, !z3[Z_W-1], 4);
  wire signed [Z_W-1:0] z_iter4 = step_angle(z3, ATAN_4);
  wire [2*XY_W-1:0] iter5 = rotate(iter4[XY_W-1:0], iter4[2*XY_W-1:XY_W], !z_iter4[Z_W-1], 5);

  reg signed [XY_W-1:0] x4_reg;
  reg signed [XY_W-1:0] y4_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sign copies above the bound
  wire signed [Z_W-1:0] z4_next = step_angle(z_iter4, ATAN_5);
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [Z4_W-1:0] z4_reg;

  always @(posedge clk) begin
    x4_reg <= iter5[XY_W-1:0];
    y4_reg <= iter5[2*XY_W-1:XY_W];
    z4_reg <= z4_next[Z4_W-1:0];
  end

  wire signed [Z_W-1:0] z4 = {{(Z_W - Z4_W) {z4_reg[Z4_W-1]}}, z4_reg};

  // Stage 5: iterations 6 and 7, residual converted to radians on the side.
  // The conversion starts from the stage input and subtracts the two radian
  // arc tangents, so no multiply waits for the angle adds.
  wire positive6 = !z4[Z_W-1];
  wire [2*XY_W-1:0] iter6 = rotate(x4_reg, y4_reg, positive6, 6);
  wire signed [Z_W-1:0] z_iter6 = step_angle(z4, ATAN_6);
  wire positive7 = !z_iter6[Z_W-1];
  wire [2*XY_W-1:0] iter7 = rotate(iter6[XY_W-1:0], iter6[2*XY_W-1:XY_W], positive7, 7);

  /* verilator lint_off UNUSEDSIGNAL */
  // The residual is bounded by atan(2^-5), so the top bits are sign copies
  wire signed [Z_W+18-1:0] z_scaled = z4 * CYCLE_TO_RAD;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RAD_W-1:0] z_rad_base = z_scaled[RAD_SHIFT+:RAD_W];
  wire signed [RAD_W-1:0] z_rad_6 = positive6 ? -ATAN_RAD_6 : ATAN_RAD_6;
  wire signed [RAD_W-1:0] z_rad_7 = positive7 ? -ATAN_RAD_7 : ATAN_RAD_7;

  reg signed [XY_W-1:0] x5_reg;
  reg signed [XY_W-1:0] y5_reg;
  reg signed [RAD_W-1:0] z5_reg;

  always @(posedge clk) begin
    x5_reg <= iter7[XY_W-1:0];
    y5_reg <= iter7[2*XY_W-1:XY_W];
    z5_reg <= z_rad_base + z_rad_6 + z_rad_7;
  end

  // Stage 6: first-order rotation by the residual, round and saturate
  localparam signed [ACC_W-1:0] HALF = {
    {(ACC_W - OUT_SHIFT) {1'b0}}, 1'b1, {(OUT_SHIFT - 1) {1'b0}}
  };

  wire signed [ACC_W-1:0] x_wide = {
    {(ACC_W - XY_W - RAD_FRAC) {x5_reg[XY_W-1]}}, x5_reg, {RAD_FRAC{1'b0}}
  };
  wire signed [ACC_W-1:0] y_wide = {
    {(ACC_W - XY_W - RAD_FRAC) {y5_reg[XY_W-1]}}, y5_reg, {RAD_FRAC{1'b0}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  // Rounded away below the output LSB
  wire signed [ACC_W-1:0] x_acc = x_wide + z5_reg * y5_reg + HALF;
  wire signed [ACC_W-1:0] y_acc = y_wide - z5_reg * x5_reg + HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] x_round = x_acc[ACC_W-1:OUT_SHIFT];
  wire signed [ROUND_W-1:0] y_round = y_acc[ACC_W-1:OUT_SHIFT];

  reg [SAMP_W-1:0] i_reg;
  reg [SAMP_W-1:0] q_reg;

  always @(posedge clk) begin
    if (x_round > OUT_MAX) begin
      i_reg <= OUT_MAX[SAMP_W-1:0];
    end else if (x_round < OUT_MIN) begin
      i_reg <= OUT_MIN[SAMP_W-1:0];
    end else begin
      i_reg <= x_round[SAMP_W-1:0];
    end
    if (y_round > OUT_MAX) begin
      q_reg <= OUT_MAX[SAMP_W-1:0];
    end else if (y_round < OUT_MIN) begin
      q_reg <= OUT_MIN[SAMP_W-1:0];
    end else begin
      q_reg <= y_round[SAMP_W-1:0];
    end
  end

  assign m_i = i_reg;
  assign m_q = q_reg;

endmodule
