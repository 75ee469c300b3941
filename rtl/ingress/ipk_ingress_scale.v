// Ingress gain stages

module ipk_ingress_scale #(
    parameter integer GAIN_W = 12,
    parameter integer TAG_W  = 3,
    parameter integer AGC_W  = 12
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_valid,
    input  wire [       5:0] s_ch,
    input  wire              s_epoch,
    input  wire [GAIN_W-1:0] s_gain,
    input  wire [      15:0] s_i,
    input  wire [      15:0] s_q,
    input  wire              s_first,
    input  wire              s_last,
    input  wire              s_parity,
    input  wire [ TAG_W-1:0] s_tag,
    input  wire [ AGC_W-1:0] s_agc,
    output wire              m_valid,
    output wire [       5:0] m_ch,
    output wire              m_epoch,
    output wire [      11:0] m_i,
    output wire [      11:0] m_q,
    output wire              m_first,
    output wire              m_last,
    output wire              m_parity,
    output wire [ TAG_W-1:0] m_tag,
    output wire [ AGC_W-1:0] m_agc
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SHIFT_W = GAIN_W - 6;
  localparam integer MANT_W = 16;
  localparam integer PROD_W = IN_W + MANT_W + 1;
  localparam integer RSHIFT_W = 5;

  // The product holds 15 mantissa and 4 input format bits below the output LSB
  localparam signed [SHIFT_W:0] RSHIFT_ZERO = 19;

  localparam signed [PROD_W:0] SAMP_MAX = (1 << (SAMP_W - 1)) - 1;
  localparam signed [PROD_W:0] SAMP_MIN = -(1 << (SAMP_W - 1));

  // Exponent stage
  reg                        scale_valid_reg;
  reg         [    CH_W-1:0] scale_ch_reg;
  reg                        scale_epoch_reg;
  reg         [  GAIN_W-1:0] scale_gain_reg;
  reg         [    IN_W-1:0] scale_i_reg;
  reg         [    IN_W-1:0] scale_q_reg;
  reg                        scale_first_reg;
  reg                        scale_last_reg;
  reg                        scale_parity_reg;
  reg         [   TAG_W-1:0] scale_tag_reg;
  reg         [   AGC_W-1:0] scale_agc_reg;

  // Multiply stage
  wire        [ SHIFT_W-1:0] exp_shift;
  wire        [  MANT_W-1:0] exp_mant;
  reg                        mant_valid_reg;
  reg         [    CH_W-1:0] mant_ch_reg;
  reg                        mant_epoch_reg;
  reg signed  [    IN_W-1:0] mant_i_reg;
  reg signed  [    IN_W-1:0] mant_q_reg;
  reg                        mant_first_reg;
  reg                        mant_last_reg;
  reg                        mant_parity_reg;
  reg         [   TAG_W-1:0] mant_tag_reg;
  reg         [   AGC_W-1:0] mant_agc_reg;
  wire signed [  PROD_W-1:0] prod_i_next;
  wire signed [  PROD_W-1:0] prod_q_next;

  // The gain range -8 to +16 keeps the right shift within 3 to 27
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   SHIFT_W:0] rshift_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Rounding stage
  reg                        prod_valid_reg;
  reg         [    CH_W-1:0] prod_ch_reg;
  reg                        prod_epoch_reg;
  reg signed  [  PROD_W-1:0] prod_i_reg;
  reg signed  [  PROD_W-1:0] prod_q_reg;
  reg         [RSHIFT_W-1:0] prod_rshift_reg;
  reg                        prod_first_reg;
  reg                        prod_last_reg;
  reg                        prod_parity_reg;
  reg         [   TAG_W-1:0] prod_tag_reg;
  reg         [   AGC_W-1:0] prod_agc_reg;
  wire signed [    PROD_W:0] round_half;

  // Saturation stage
  reg                        round_valid_reg;
  reg         [    CH_W-1:0] round_ch_reg;
  reg                        round_epoch_reg;
  reg signed  [    PROD_W:0] round_i_reg;
  reg signed  [    PROD_W:0] round_q_reg;
  reg         [RSHIFT_W-1:0] round_rshift_reg;
  reg                        round_first_reg;
  reg                        round_last_reg;
  reg                        round_parity_reg;
  reg         [   TAG_W-1:0] round_tag_reg;
  reg         [   AGC_W-1:0] round_agc_reg;
  wire signed [    PROD_W:0] shifted_i;
  wire signed [    PROD_W:0] shifted_q;
  wire        [  SAMP_W-1:0] sat_i_next;
  wire        [  SAMP_W-1:0] sat_q_next;

  // Output stage
  reg                        out_valid_reg;
  reg         [    CH_W-1:0] out_ch_reg;
  reg                        out_epoch_reg;
  reg         [  SAMP_W-1:0] out_i_reg;
  reg         [  SAMP_W-1:0] out_q_reg;
  reg                        out_first_reg;
  reg                        out_last_reg;
  reg                        out_parity_reg;
  reg         [   TAG_W-1:0] out_tag_reg;
  reg         [   AGC_W-1:0] out_agc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
      scale_ch_reg    <= {CH_W{1'b0}};
      scale_epoch_reg <= 1'b0;
    end else begin
      scale_valid_reg <= s_valid;
      scale_ch_reg    <= s_ch;
      scale_epoch_reg <= s_epoch;
    end
  end

  always @(posedge clk) begin
    scale_gain_reg   <= s_gain;
    scale_i_reg      <= s_i;
    scale_q_reg      <= s_q;
    scale_first_reg  <= s_first;
    scale_last_reg   <= s_last;
    scale_parity_reg <= s_parity;
    scale_tag_reg    <= s_tag;
    scale_agc_reg    <= s_agc;
  end

  // Convert the gain to shift and mantissa
  ipk_exp2 #(
      .GAIN_W (GAIN_W),
      .SHIFT_W(SHIFT_W)
  ) u_exp2 (
      .clk      (clk),
      .in_gain  (scale_gain_reg),
      .out_shift(exp_shift),
      .out_mant (exp_mant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mant_valid_reg <= 1'b0;
      mant_ch_reg    <= {CH_W{1'b0}};
      mant_epoch_reg <= 1'b0;
    end else begin
      mant_valid_reg <= scale_valid_reg;
      mant_ch_reg    <= scale_ch_reg;
      mant_epoch_reg <= scale_epoch_reg;
    end
  end

  always @(posedge clk) begin
    mant_i_reg      <= scale_i_reg;
    mant_q_reg      <= scale_q_reg;
    mant_first_reg  <= scale_first_reg;
    mant_last_reg   <= scale_last_reg;
    mant_parity_reg <= scale_parity_reg;
    mant_tag_reg    <= scale_tag_reg;
    mant_agc_reg    <= scale_agc_reg;
  end

  // Multiply by the mantissa
  assign prod_i_next = mant_i_reg * $signed({1'b0, exp_mant});
  assign prod_q_next = mant_q_reg * $signed({1'b0, exp_mant});
  assign rshift_next = RSHIFT_ZERO - $signed(exp_shift);

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
      prod_ch_reg    <= {CH_W{1'b0}};
      prod_epoch_reg <= 1'b0;
    end else begin
      prod_valid_reg <= mant_valid_reg;
      prod_ch_reg    <= mant_ch_reg;
      prod_epoch_reg <= mant_epoch_reg;
    end
  end

  always @(posedge clk) begin
    prod_i_reg      <= prod_i_next;
    prod_q_reg      <= prod_q_next;
    prod_rshift_reg <= rshift_next[RSHIFT_W-1:0];
    prod_first_reg  <= mant_first_reg;
    prod_last_reg   <= mant_last_reg;
    prod_parity_reg <= mant_parity_reg;
    prod_tag_reg    <= mant_tag_reg;
    prod_agc_reg    <= mant_agc_reg;
  end

  // Add half an output LSB
  assign round_half = $signed({{PROD_W{1'b0}}, 1'b1} << (prod_rshift_reg - 1'b1));

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      round_ch_reg    <= {CH_W{1'b0}};
      round_epoch_reg <= 1'b0;
    end else begin
      round_valid_reg <= prod_valid_reg;
      round_ch_reg    <= prod_ch_reg;
      round_epoch_reg <= prod_epoch_reg;
    end
  end

  always @(posedge clk) begin
    round_i_reg      <= {prod_i_reg[PROD_W-1], prod_i_reg} + round_half;
    round_q_reg      <= {prod_q_reg[PROD_W-1], prod_q_reg} + round_half;
    round_rshift_reg <= prod_rshift_reg;
    round_first_reg  <= prod_first_reg;
    round_last_reg   <= prod_last_reg;
    round_parity_reg <= prod_parity_reg;
    round_tag_reg    <= prod_tag_reg;
    round_agc_reg    <= prod_agc_reg;
  end

  // Shift down and saturate to the sample width
  assign shifted_i = round_i_reg >>> round_rshift_reg;
  assign shifted_q = round_q_reg >>> round_rshift_reg;
  assign sat_i_next = (shifted_i > SAMP_MAX) ? SAMP_MAX[SAMP_W-1:0]
      : (shifted_i < SAMP_MIN) ? SAMP_MIN[SAMP_W-1:0] : shifted_i[SAMP_W-1:0];
  assign sat_q_next = (shifted_q > SAMP_MAX) ? SAMP_MAX[SAMP_W-1:0]
      : (shifted_q < SAMP_MIN) ? SAMP_MIN[SAMP_W-1:0] : shifted_q[SAMP_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_ch_reg    <= {CH_W{1'b0}};
      out_epoch_reg <= 1'b0;
    end else begin
      out_valid_reg <= round_valid_reg;
      out_ch_reg    <= round_ch_reg;
      out_epoch_reg <= round_epoch_reg;
    end
  end

  always @(posedge clk) begin
    out_i_reg      <= sat_i_next;
    out_q_reg      <= sat_q_next;
    out_first_reg  <= round_first_reg;
    out_last_reg   <= round_last_reg;
    out_parity_reg <= round_parity_reg;
    out_tag_reg    <= round_tag_reg;
    out_agc_reg    <= round_agc_reg;
  end

  assign m_valid  = out_valid_reg;
  assign m_ch     = out_ch_reg;
  assign m_epoch  = out_epoch_reg;
  assign m_i      = out_i_reg;
  assign m_q      = out_q_reg;
  assign m_first  = out_first_reg;
  assign m_last   = out_last_reg;
  assign m_parity = out_parity_reg;
  assign m_tag    = out_tag_reg;
  assign m_agc    = out_agc_reg;

endmodule
