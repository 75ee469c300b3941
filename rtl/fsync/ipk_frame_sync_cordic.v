// Vectoring CORDIC for magnitude and angle

module ipk_frame_sync_cordic #(
    parameter integer IN_W  = 18,
    parameter integer GUARD = 2
) (
    input  wire                       clk,
    input  wire signed [    IN_W-1:0] in_x,
    input  wire signed [    IN_W-1:0] in_y,
    output wire signed [        15:0] angle,
    output wire        [IN_W+GUARD:0] mag
);

  localparam integer DATA_W = IN_W + 2 + GUARD;
  localparam integer ANG_W = 20;
  localparam integer STAGES = 7;
  localparam signed [ANG_W-1:0] QUARTER = 20'sd262144;
  localparam signed [ANG_W-1:0] ANG_ROUND = 20'sd8;

  // Angle of atan(2^-i) in 2^-20 cycles
  function automatic signed [ANG_W-1:0] atan_step;
    input integer iter;
    begin
      case (iter)
        0: atan_step = 20'sd131072;
        1: atan_step = 20'sd77376;
        2: atan_step = 20'sd40884;
        3: atan_step = 20'sd20753;
        4: atan_step = 20'sd10417;
        5: atan_step = 20'sd5213;
        6: atan_step = 20'sd2607;
        7: atan_step = 20'sd1304;
        8: atan_step = 20'sd652;
        9: atan_step = 20'sd326;
        10: atan_step = 20'sd163;
        11: atan_step = 20'sd81;
        default: atan_step = 20'sd41;
      endcase
    end
  endfunction

  reg signed  [DATA_W-1:0] x_reg  [0:STAGES-1];
  reg signed  [DATA_W-1:0] y_reg  [0:STAGES-1];
  reg signed  [ ANG_W-1:0] z_reg  [0:STAGES-1];
  wire signed [DATA_W-1:0] x_in;
  wire signed [DATA_W-1:0] y_in;
  wire signed [DATA_W-1:0] x_turn;
  wire signed [DATA_W-1:0] y_turn;
  wire signed [ ANG_W-1:0] z_turn;
  // Rounding drops the low angle bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ ANG_W-1:0] z_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_in   = {{2{in_x[IN_W-1]}}, in_x, {GUARD{1'b0}}};
  assign y_in   = {{2{in_y[IN_W-1]}}, in_y, {GUARD{1'b0}}};

  // Turn by 90 degrees into the right half plane
  assign x_turn = in_y[IN_W-1] ? -y_in : y_in;
  assign y_turn = in_y[IN_W-1] ? x_in : -x_in;
  assign z_turn = in_y[IN_W-1] ? -QUARTER : QUARTER;

  // Run iteration 0 with the turn, then two iterations per stage
  always @(posedge clk) begin
    if (!y_turn[DATA_W-1]) begin
      x_reg[0] <= x_turn + y_turn;
      y_reg[0] <= y_turn - x_turn;
      z_reg[0] <= z_turn + atan_step(0);
    end else begin
      x_reg[0] <= x_turn - y_turn;
      y_reg[0] <= y_turn + x_turn;
      z_reg[0] <= z_turn - atan_step(0);
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer ITER_A = 2 * stage - 1;
      localparam integer ITER_B = 2 * stage;
      // The last stage also adds the rounding of the output angle, inside its
      // constant, so the angle leaves a register with no adder after it
      localparam signed [ANG_W-1:0] ROUND_B = (stage == STAGES - 1) ? ANG_ROUND : {ANG_W{1'b0}};
      localparam signed [ANG_W-1:0] STEP_UP_B = atan_step(ITER_B) + ROUND_B;
      localparam signed [ANG_W-1:0] STEP_DOWN_B = atan_step(ITER_B) - ROUND_B;
      wire signed [DATA_W-1:0] x_mid;
      wire signed [DATA_W-1:0] y_mid;
      wire signed [ ANG_W-1:0] z_mid;
      wire                     y_neg;

      assign y_neg = y_reg[stage-1][DATA_W-1];
      assign x_mid = y_neg ? x_reg[stage-1] - (y_reg[stage-1] >>> ITER_A) :
                             x_reg[stage-1] + (y_reg[stage-1] >>> ITER_A);
      assign y_mid = y_neg ? y_reg[stage-1] + (x_reg[stage-1] >>> ITER_A) :
                             y_reg[stage-1] - (x_reg[stage-1] >>> ITER_A);
      assign z_mid = y_neg ? z_reg[stage-1] - atan_step(
          ITER_A
      ) : z_reg[stage-1] + atan_step(
          ITER_A
      );

      always @(posedge clk) begin
        if (y_mid[DATA_W-1]) begin
          x_reg[stage] <= x_mid - (y_mid >>> ITER_B);
          y_reg[stage] <= y_mid + (x_mid >>> ITER_B);
          z_reg[stage] <= z_mid - STEP_DOWN_B;
        end else begin
          x_reg[stage] <= x_mid + (y_mid >>> ITER_B);
          y_reg[stage] <= y_mid - (x_mid >>> ITER_B);
          z_reg[stage] <= z_mid + STEP_UP_B;
        end
      end
    end
  endgenerate

  // Take the rounded angle in 2^-16 cycles; the magnitude keeps the CORDIC gain
  // and the guard bits
  assign z_last = z_reg[STAGES-1];
  assign angle = z_last[ANG_W-1:ANG_W-16];
  assign mag = x_reg[STAGES-1][DATA_W-2:0];

endmodule
