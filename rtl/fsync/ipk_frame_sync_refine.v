// Carrier frequency refinement

module ipk_frame_sync_refine (
    input  wire               clk,
    input  wire signed [15:0] first_phase,
    input  wire signed [23:0] first_freq,
    input  wire signed [15:0] second_phase,
    input  wire signed [23:0] second_freq,
    input  wire        [13:0] span,
    input  wire        [ 6:0] uw_len,
    output reg signed  [15:0] step_phase,
    output reg signed  [23:0] step_freq
);

  localparam integer SUM_W = 25;
  localparam integer THIRD_W = 16;
  localparam integer TURN_W = SUM_W + THIRD_W + 1;
  localparam integer REFINED_W = 30;
  localparam integer PROD_W = REFINED_W + 17;
  localparam integer SPAN_W = 32;
  localparam integer LEAD_W = 4;
  localparam integer RECIP_BASE = 7;
  // 2^16 / 3, rounded down
  localparam [15:0] ONE_THIRD = 16'd21845;

  integer                     stage;

  // Leading bits of the span
  reg         [          6:0] lead_index;
  reg         [   LEAD_W-1:0] lead_pos;
  reg         [          6:0] lead_index_reg;
  wire        [         15:0] recip;
  reg         [         15:0] recip_reg       [2:3];

  // Data carried down the stages
  reg signed  [         15:0] first_phase_reg [1:2];
  reg signed  [         15:0] second_phase_reg[1:6];
  reg         [   LEAD_W-1:0] lead_pos_reg    [1:4];
  reg         [          6:0] uw_len_reg      [1:5];

  // Arithmetic stages
  reg signed  [    SUM_W-1:0] sum_reg;
  // A third of the span is kept to 2^-4 symbols
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [         29:0] third_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [   TURN_W-1:0] turn_reg;
  // The turn keeps whole cycles and 2^-16 fractions only
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   TURN_W-1:0] turn_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [REFINED_W-1:0] turn_ext;
  wire        [         15:0] offset;
  wire signed [REFINED_W-1:0] offset_ext;
  reg signed  [REFINED_W-1:0] refined_reg;
  reg signed  [   PROD_W-1:0] scaled_reg;
  // The shift keeps 24 of the product bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   PROD_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [          4:0] shift_amount;
  reg signed  [         23:0] freq_reg        [5:6];
  wire signed [          7:0] span_factor;
  // Only the bits from the phase LSB up are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [   SPAN_W-1:0] span_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Normalize the span to its eight leading bits; the span is never below 64
  always @(*) begin
    if (span[13]) begin
      lead_pos   = 4'd13;
      lead_index = span[12:6];
    end else if (span[12]) begin
      lead_pos   = 4'd12;
      lead_index = span[11:5];
    end else if (span[11]) begin
      lead_pos   = 4'd11;
      lead_index = span[10:4];
    end else if (span[10]) begin
      lead_pos   = 4'd10;
      lead_index = span[9:3];
    end else if (span[9]) begin
      lead_pos   = 4'd9;
      lead_index = span[8:2];
    end else if (span[8]) begin
      lead_pos   = 4'd8;
      lead_index = span[7:1];
    end else if (span[7]) begin
      lead_pos   = 4'd7;
      lead_index = span[6:0];
    end else begin
      lead_pos   = 4'd6;
      lead_index = {span[5:0], 1'b0};
    end
  end

  // Stage 1: sum of the two quarter estimates and a third of the span
  always @(posedge clk) begin
    sum_reg <= $signed({first_freq[23], first_freq}) + $signed({second_freq[23], second_freq});
    third_reg <= span * ONE_THIRD;
    first_phase_reg[1] <= first_phase;
    lead_index_reg <= lead_index;
    lead_pos_reg[1] <= lead_pos;
    uw_len_reg[1] <= uw_len;
  end

  ipk_frame_sync_frame_rom u_frame_rom (
      .index(lead_index_reg),
      .value(recip)
  );

  // Stage 2: D (df2 + df3) / 3, the third kept to 2^-4 symbols
  always @(posedge clk) begin
    turn_reg           <= sum_reg * $signed({1'b0, third_reg[27:12]});
    recip_reg[2]       <= recip;
    first_phase_reg[2] <= first_phase_reg[1];
  end

  // Stage 3: ph2 + n, taken as the turn moved to the nearest value of ph2
  // modulo one cycle. A tie goes up, as floor(x + 1/2) does.
  assign turn_phase = turn_reg >>> 12;
  assign turn_ext = turn_phase[REFINED_W-1:0];
  assign offset = first_phase_reg[2] - turn_phase[15:0];
  assign offset_ext = (offset == 16'h8000) ? 30'sd32768 : {{(REFINED_W - 16) {offset[15]}}, offset};

  always @(posedge clk) begin
    refined_reg  <= turn_ext + offset_ext;
    recip_reg[3] <= recip_reg[2];
  end

  // Stage 4: divide by D8 through the reciprocal of its leading bits
  always @(posedge clk) begin
    scaled_reg <= refined_reg * $signed({1'b0, recip_reg[3]});
  end

  // Stage 5: scale to 2^-24 cycles per symbol
  assign shift_amount = RECIP_BASE[4:0] + {1'b0, lead_pos_reg[4]};
  assign shifted = scaled_reg >>> shift_amount;

  always @(posedge clk) begin
    freq_reg[5] <= shifted[23:0];
  end

  // Stage 6: frequency times (N - 1) / 2 + 24, the halving left to the shift
  assign span_factor = $signed({1'b0, uw_len_reg[5]}) + 8'sd47;

  always @(posedge clk) begin
    span_reg    <= freq_reg[5] * span_factor;
    freq_reg[6] <= freq_reg[5];
  end

  // Stage 7: phase at the step symbol
  always @(posedge clk) begin
    step_phase <= second_phase_reg[6] + $signed(span_reg[24:9]);
    step_freq  <= freq_reg[6];
  end

  // Carry the phase, position and length along
  always @(posedge clk) begin
    second_phase_reg[1] <= second_phase;
    for (stage = 2; stage <= 6; stage = stage + 1) begin
      second_phase_reg[stage] <= second_phase_reg[stage-1];
    end
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      lead_pos_reg[stage] <= lead_pos_reg[stage-1];
    end
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      uw_len_reg[stage] <= uw_len_reg[stage-1];
    end
  end

endmodule
