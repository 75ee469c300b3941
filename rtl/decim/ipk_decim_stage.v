// Time-shared folded filter stage

module ipk_decim_stage #(
    parameter integer            NUM_CH      = 64,
    parameter integer            TAPS        = 19,
    parameter integer            DECIMATE    = 1,
    parameter integer            TAG_W       = 3,
    parameter         [5*16-1:0] PAIR_COEFS  = {5{16'd0}},
    parameter         [    15:0] CENTRE_COEF = 16'd16384
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [NUM_CH-1:0] epoch_vec,
    input  wire              restart_valid,
    input  wire [       5:0] restart_ch,
    input  wire              s_valid,
    input  wire [       5:0] s_ch,
    input  wire              s_epoch,
    input  wire              s_use,
    input  wire [ TAG_W-1:0] s_tag,
    input  wire [      11:0] s_i,
    input  wire [      11:0] s_q,
    output wire              m_valid,
    output wire [       5:0] m_ch,
    output wire              m_epoch,
    output wire [ TAG_W-1:0] m_tag,
    output wire [      11:0] m_i,
    output wire [      11:0] m_q
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer CPLX_W = 2 * SAMP_W;
  localparam integer LINE_W = (TAPS - 1) * CPLX_W;
  localparam integer CTX_W = LINE_W + 1;
  localparam integer CENTRE = (TAPS - 1) / 2;
  localparam integer PAIRS = (CENTRE + 1) / 2;
  localparam integer MAX_PAIRS = 5;
  localparam integer COEF_BITS = 16;
  localparam integer PAIR_W = SAMP_W + 1;
  localparam integer PROD_W = PAIR_W + COEF_BITS;
  localparam integer ACC_W = 32;
  localparam integer FRAC_BITS = 15;
  localparam signed [ACC_W-1:0] ROUND_HALF = 1 << (FRAC_BITS - 1);
  localparam signed [ACC_W-1:0] SAMP_MAX = (1 << (SAMP_W - 1)) - 1;
  localparam signed [ACC_W-1:0] SAMP_MIN = -(1 << (SAMP_W - 1));

  // Window stage
  reg                             win_valid_reg;
  reg         [         CH_W-1:0] win_ch_reg;
  reg                             win_epoch_reg;
  reg                             win_use_reg;
  reg         [        TAG_W-1:0] win_tag_reg;
  reg         [       CPLX_W-1:0] win_sample_reg;
  wire        [        CTX_W-1:0] ctx_rd;
  wire        [        CTX_W-1:0] ctx_wr;
  wire                            unused_fresh;
  wire        [LINE_W+CPLX_W-1:0] window;
  wire                            phase;
  wire                            win_live;
  wire        [        IDX_W-1:0] win_index;
  wire                            emit;

  // Pre-add stage
  reg                             pre_valid_reg;
  reg         [         CH_W-1:0] pre_ch_reg;
  reg                             pre_epoch_reg;
  reg                             pre_use_reg;
  reg         [        TAG_W-1:0] pre_tag_reg;
  reg         [       CPLX_W-1:0] pre_sample_reg;

  // Product stage
  reg                             prod_valid_reg;
  reg         [         CH_W-1:0] prod_ch_reg;
  reg                             prod_epoch_reg;
  reg                             prod_use_reg;
  reg         [        TAG_W-1:0] prod_tag_reg;
  reg         [       CPLX_W-1:0] prod_sample_reg;
  wire signed [        ACC_W-1:0] prod_i          [0:MAX_PAIRS];
  wire signed [        ACC_W-1:0] prod_q          [0:MAX_PAIRS];
  reg signed  [       PROD_W-1:0] centre_i_reg;
  reg signed  [       PROD_W-1:0] centre_q_reg;

  // Partial sum stage
  reg                             part_valid_reg;
  reg         [         CH_W-1:0] part_ch_reg;
  reg                             part_epoch_reg;
  reg                             part_use_reg;
  reg         [        TAG_W-1:0] part_tag_reg;
  reg         [       CPLX_W-1:0] part_sample_reg;
  reg signed  [        ACC_W-1:0] part_i_reg      [        0:1];
  reg signed  [        ACC_W-1:0] part_q_reg      [        0:1];
  wire signed [        ACC_W-1:0] total_i;
  wire signed [        ACC_W-1:0] total_q;
  wire signed [        ACC_W-1:0] scaled_i;
  wire signed [        ACC_W-1:0] scaled_q;
  wire        [       SAMP_W-1:0] filt_i;
  wire        [       SAMP_W-1:0] filt_q;

  // Output stage
  reg                             out_valid_reg;
  reg         [         CH_W-1:0] out_ch_reg;
  reg                             out_epoch_reg;
  reg         [        TAG_W-1:0] out_tag_reg;
  reg         [       CPLX_W-1:0] out_sample_reg;

  // Delay line and decimation phase per channel
  ipk_ctx_pipe #(
      .WIDTH (CTX_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_line_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_valid && s_use),
      .rd_ch        (s_ch),
      .rd_data      (ctx_rd),
      .rd_fresh     (unused_fresh),
      .wr_valid     (win_live && win_use_reg),
      .wr_ch        (win_ch_reg),
      .wr_data      (ctx_wr),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid_reg <= 1'b0;
      win_ch_reg    <= {CH_W{1'b0}};
      win_epoch_reg <= 1'b0;
      win_use_reg   <= 1'b0;
    end else begin
      win_valid_reg <= s_valid;
      win_ch_reg    <= s_ch;
      win_epoch_reg <= s_epoch;
      win_use_reg   <= s_use;
    end
  end

  always @(posedge clk) begin
    win_tag_reg    <= s_tag;
    win_sample_reg <= {s_q, s_i};
  end

  // Shift the new sample into the line; an old epoch leaves as a bubble
  assign window = {ctx_rd[LINE_W-1:0], win_sample_reg};
  assign phase = ctx_rd[CTX_W-1];
  assign win_index = win_ch_reg[IDX_W-1:0];
  assign win_live = win_valid_reg && (win_epoch_reg == epoch_vec[win_index])
      && !(restart_valid && (restart_ch == win_ch_reg));
  assign ctx_wr = {~phase, window[LINE_W-1:0]};
  assign emit = win_live && (!win_use_reg || (DECIMATE == 0) || phase);

  // Fold the symmetric taps and multiply; odd taps off the centre are zero,
  // and pairs beyond this filter's length are left out
  genvar pair;
  generate
    for (pair = 0; pair < MAX_PAIRS; pair = pair + 1) begin : g_pair
      if (pair < PAIRS) begin : g_used
        localparam integer NEAR = 2 * pair * CPLX_W;
        localparam integer FAR = (TAPS - 1 - 2 * pair) * CPLX_W;
        localparam signed [COEF_BITS-1:0] COEF = PAIR_COEFS[pair*COEF_BITS+:COEF_BITS];
        reg signed [PAIR_W-1:0] sum_i_reg;
        reg signed [PAIR_W-1:0] sum_q_reg;
        reg signed [PROD_W-1:0] term_i_reg;
        reg signed [PROD_W-1:0] term_q_reg;

        always @(posedge clk) begin
          sum_i_reg  <= $signed(window[NEAR+:SAMP_W]) + $signed(window[FAR+:SAMP_W]);
          sum_q_reg  <= $signed(window[NEAR+SAMP_W+:SAMP_W]) + $signed(window[FAR+SAMP_W+:SAMP_W]);
          term_i_reg <= sum_i_reg * COEF;
          term_q_reg <= sum_q_reg * COEF;
        end

        assign prod_i[pair] = {{(ACC_W - PROD_W) {term_i_reg[PROD_W-1]}}, term_i_reg};
        assign prod_q[pair] = {{(ACC_W - PROD_W) {term_q_reg[PROD_W-1]}}, term_q_reg};
      end else begin : g_unused
        assign prod_i[pair] = {ACC_W{1'b0}};
        assign prod_q[pair] = {ACC_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pre_valid_reg <= 1'b0;
      pre_ch_reg    <= {CH_W{1'b0}};
      pre_epoch_reg <= 1'b0;
      pre_use_reg   <= 1'b0;
    end else begin
      pre_valid_reg <= emit;
      pre_ch_reg    <= win_ch_reg;
      pre_epoch_reg <= win_epoch_reg;
      pre_use_reg   <= win_use_reg;
    end
  end

  always @(posedge clk) begin
    pre_tag_reg    <= win_tag_reg;
    pre_sample_reg <= win_use_reg ? window[CENTRE*CPLX_W+:CPLX_W] : win_sample_reg;
  end

  // Multiply the centre tap
  always @(posedge clk) begin
    centre_i_reg <= $signed(pre_sample_reg[SAMP_W-1:0]) * $signed(CENTRE_COEF);
    centre_q_reg <= $signed(pre_sample_reg[CPLX_W-1:SAMP_W]) * $signed(CENTRE_COEF);
  end

  assign prod_i[MAX_PAIRS] = {{(ACC_W - PROD_W) {centre_i_reg[PROD_W-1]}}, centre_i_reg};
  assign prod_q[MAX_PAIRS] = {{(ACC_W - PROD_W) {centre_q_reg[PROD_W-1]}}, centre_q_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
      prod_ch_reg    <= {CH_W{1'b0}};
      prod_epoch_reg <= 1'b0;
      prod_use_reg   <= 1'b0;
    end else begin
      prod_valid_reg <= pre_valid_reg;
      prod_ch_reg    <= pre_ch_reg;
      prod_epoch_reg <= pre_epoch_reg;
      prod_use_reg   <= pre_use_reg;
    end
  end

  always @(posedge clk) begin
    prod_tag_reg    <= pre_tag_reg;
    prod_sample_reg <= pre_sample_reg;
  end

  // Add the first two tree levels, the rounding constant included
  always @(posedge clk) begin
    part_i_reg[0] <= (prod_i[0] + prod_i[1]) + (prod_i[2] + prod_i[3]);
    part_i_reg[1] <= (prod_i[4] + prod_i[5]) + ROUND_HALF;
    part_q_reg[0] <= (prod_q[0] + prod_q[1]) + (prod_q[2] + prod_q[3]);
    part_q_reg[1] <= (prod_q[4] + prod_q[5]) + ROUND_HALF;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
      part_ch_reg    <= {CH_W{1'b0}};
      part_epoch_reg <= 1'b0;
      part_use_reg   <= 1'b0;
    end else begin
      part_valid_reg <= prod_valid_reg;
      part_ch_reg    <= prod_ch_reg;
      part_epoch_reg <= prod_epoch_reg;
      part_use_reg   <= prod_use_reg;
    end
  end

  always @(posedge clk) begin
    part_tag_reg    <= prod_tag_reg;
    part_sample_reg <= prod_sample_reg;
  end

  // Finish the sum, round and saturate
  assign total_i = part_i_reg[0] + part_i_reg[1];
  assign total_q = part_q_reg[0] + part_q_reg[1];
  assign scaled_i = total_i >>> FRAC_BITS;
  assign scaled_q = total_q >>> FRAC_BITS;
  assign filt_i = (scaled_i > SAMP_MAX) ? SAMP_MAX[SAMP_W-1:0]
      : (scaled_i < SAMP_MIN) ? SAMP_MIN[SAMP_W-1:0] : scaled_i[SAMP_W-1:0];
  assign filt_q = (scaled_q > SAMP_MAX) ? SAMP_MAX[SAMP_W-1:0]
      : (scaled_q < SAMP_MIN) ? SAMP_MIN[SAMP_W-1:0] : scaled_q[SAMP_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_ch_reg    <= {CH_W{1'b0}};
      out_epoch_reg <= 1'b0;
    end else begin
      out_valid_reg <= part_valid_reg;
      out_ch_reg    <= part_ch_reg;
      out_epoch_reg <= part_epoch_reg;
    end
  end

  always @(posedge clk) begin
    out_tag_reg    <= part_tag_reg;
    out_sample_reg <= part_use_reg ? {filt_q, filt_i} : part_sample_reg;
  end

  assign m_valid = out_valid_reg;
  assign m_ch    = out_ch_reg;
  assign m_epoch = out_epoch_reg;
  assign m_tag   = out_tag_reg;
  assign m_i     = out_sample_reg[SAMP_W-1:0];
  assign m_q     = out_sample_reg[CPLX_W-1:SAMP_W];

endmodule
