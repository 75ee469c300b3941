// Frame sync accumulation window

module ipk_frame_sync_window #(
    parameter integer NUM_CH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire        [NUM_CH-1:0] epoch_vec,
    input  wire                     restart_valid,
    input  wire        [       5:0] restart_ch,
    input  wire signed [      11:0] sym1_i,
    input  wire signed [      11:0] sym1_q,
    input  wire                     slot2_valid,
    input  wire        [       5:0] slot2_ch,
    input  wire                     slot3_valid,
    input  wire        [       5:0] slot3_ch,
    input  wire                     slot3_epoch,
    input  wire        [      15:0] slot3_symnum,
    input  wire signed [      11:0] sym3_i,
    input  wire signed [      11:0] sym3_q,
    input  wire                     slot3_apply,
    input  wire                     slot4_valid,
    input  wire        [       5:0] slot4_ch,
    input  wire                     slot4_epoch,
    input  wire        [      63:0] pattern,
    input  wire        [       6:0] uw_len,
    input  wire        [      12:0] frame_len,
    input  wire                     note_full,
    input  wire        [      17:0] note_look,
    output reg         [      63:0] hist_i_new,
    output reg         [      63:0] hist_q_new,
    output reg         [       6:0] seen_new,
    output wire        [  8*17-1:0] sums,
    output reg         [      29:0] power_reg,
    output wire                     accum_live,
    output reg                      note_take_reg
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ACC_W = 17;
  localparam integer POWER_W = 30;
  localparam integer SEEN_W = 7;
  localparam integer ACCUM_W = 2 * UW_MAX + SEEN_W + 8 * ACC_W + POWER_W + SYMNUM_W;
  localparam integer FRAME_W_EXT = SYMNUM_W - FRAME_W;
  localparam integer NOTE_TAG_W = 2;

  integer                      stage;

  reg         [          22:0] sq_i_reg;
  reg         [          22:0] sq_q_reg;
  reg         [   POWER_W-1:0] sym_power_reg;
  wire        [  SYMNUM_W-1:0] offset;
  wire                         in_uw;
  wire                         first;
  wire        [           1:0] quarter;
  wire                         uw_neg;
  wire        [   ACCUM_W-1:0] accum_rd_data;
  wire                         unused_accum_fresh;
  // The oldest history bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    UW_MAX-1:0] hist_i_old;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    UW_MAX-1:0] hist_q_old;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [    SEEN_W-1:0] seen_old;
  wire        [   POWER_W-1:0] power_old;
  wire        [  SYMNUM_W-1:0] win_end_old;
  reg signed  [     ACC_W-1:0] acc_old            [0:7];
  reg signed  [     ACC_W-1:0] acc_new            [0:7];
  reg         [   POWER_W-1:0] power_new;
  reg signed  [     ACC_W-1:0] acc_reg            [0:7];
  reg signed  [     ACC_W-1:0] acc_kept           [0:7];
  reg         [  SYMNUM_W-1:0] win_end_new;
  wire                         accum_live3;
  wire signed [     ACC_W-1:0] sym_i_ext;
  wire signed [     ACC_W-1:0] sym_q_ext;
  wire        [   ACCUM_W-1:0] accum_wr_data;
  wire        [  SYMNUM_W-1:0] note_end;
  wire        [NOTE_TAG_W-1:0] note_tag;
  wire                         note_take;

  // Square the symbol ahead of the window
  always @(posedge clk) begin
    sq_i_reg      <= sym1_i * sym1_i;
    sq_q_reg      <= sym1_q * sym1_q;
    sym_power_reg <= {7'd0, sq_i_reg} + {7'd0, sq_q_reg};
  end

  // Keep history, quarter sums, power and unique word end per channel
  ipk_ctx_pipe #(
      .WIDTH  (ACCUM_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_accum_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (slot2_valid),
      .rd_ch        (slot2_ch),
      .rd_data      (accum_rd_data),
      .rd_fresh     (unused_accum_fresh),
      .wr_valid     (accum_live3),
      .wr_ch        (slot3_ch),
      .wr_data      (accum_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign accum_live3 = slot3_valid && (slot3_epoch == epoch_vec[slot3_ch[IDX_W-1:0]]);
  assign accum_live = slot4_valid && (slot4_epoch == epoch_vec[slot4_ch[IDX_W-1:0]]);
  assign hist_i_old = accum_rd_data[ACCUM_W-1-:UW_MAX];
  assign hist_q_old = accum_rd_data[ACCUM_W-1-UW_MAX-:UW_MAX];
  assign seen_old = accum_rd_data[ACCUM_W-1-2*UW_MAX-:SEEN_W];
  assign power_old = accum_rd_data[SYMNUM_W+:POWER_W];
  assign win_end_old = accum_rd_data[SYMNUM_W-1:0];
  assign sym_i_ext = {{(ACC_W - SYM_W) {sym3_i[SYM_W-1]}}, sym3_i};
  assign sym_q_ext = {{(ACC_W - SYM_W) {sym3_q[SYM_W-1]}}, sym3_q};

  // Locate the symbol in the expected unique word window
  assign offset = slot3_symnum - win_end_old + {9'd0, uw_len} - 16'd1;
  assign in_uw = (offset < {9'd0, uw_len});
  assign first = (offset == 16'd0);
  assign quarter = {1'b0, (offset >= {11'd0, uw_len[6:2]})} +
                   {1'b0, (offset >= {10'd0, uw_len[6:1]})} +
                   {1'b0, (offset >= ({9'd0, uw_len} - {11'd0, uw_len[6:2]}))};
  assign uw_neg = pattern[offset[5:0]];

  // Add u_i y_i to the quarter sum; a window start clears all sums
  always @(*) begin
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_old[stage] = first ? {ACC_W{1'b0}} :
          accum_rd_data[SYMNUM_W+POWER_W+(7-stage)*ACC_W+:ACC_W];
      acc_new[stage] = acc_old[stage];
    end
    power_new = first ? {POWER_W{1'b0}} : power_old;
    if (in_uw) begin
      acc_new[2*quarter]   = acc_old[2*quarter] + (uw_neg ? -sym_i_ext : sym_i_ext);
      acc_new[2*quarter+1] = acc_old[2*quarter+1] + (uw_neg ? -sym_q_ext : sym_q_ext);
      power_new            = power_new + sym_power_reg;
    end else begin
      power_new = power_old;
    end
  end

  // Keep a copy of the unique word end for the window. It advances by itself
  // at each end, as the state window's does in VERIFY and LOCK, and a search
  // hit sets it from a note. The note is taken on the fourth symbol after the
  // hit, the first one sure to see it, so no result depends on slot spacing.
  // The note carries the end that the state window set at the hit, because a
  // held commit can switch FRAME_LEN between the hit and the taking symbol.
  assign {note_end, note_tag} = note_look;
  assign note_take = note_full && (slot3_symnum[NOTE_TAG_W-1:0] == note_tag);

  // Form the next window state, write it back in this cycle and keep it for
  // the search and the evaluation
  always @(*) begin
    hist_i_new = {hist_i_old[UW_MAX-2:0], sym3_i[SYM_W-1]};
    hist_q_new = {hist_q_old[UW_MAX-2:0], sym3_q[SYM_W-1]};
    seen_new   = (seen_old == UW_MAX[SEEN_W-1:0]) ? seen_old : seen_old + 1'b1;
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_kept[stage] = in_uw ? acc_new[stage] : acc_old[stage];
    end
    if (note_take) begin
      win_end_new = note_end;
    end else if (slot3_apply) begin
      win_end_new = slot3_symnum - 16'd1 + {{FRAME_W_EXT{1'b0}}, frame_len};
    end else if (slot3_symnum == win_end_old) begin
      win_end_new = win_end_old + {{FRAME_W_EXT{1'b0}}, frame_len};
    end else begin
      win_end_new = win_end_old;
    end
  end

  assign accum_wr_data = {
    hist_i_new,
    hist_q_new,
    seen_new,
    acc_kept[0],
    acc_kept[1],
    acc_kept[2],
    acc_kept[3],
    acc_kept[4],
    acc_kept[5],
    acc_kept[6],
    acc_kept[7],
    power_new,
    win_end_new
  };

  always @(posedge clk) begin
    for (stage = 0; stage < 8; stage = stage + 1) begin
      acc_reg[stage] <= acc_kept[stage];
    end
    power_reg     <= power_new;
    note_take_reg <= note_take;
  end

  assign sums = {
    acc_reg[7], acc_reg[6], acc_reg[5], acc_reg[4], acc_reg[3], acc_reg[2], acc_reg[1], acc_reg[0]
  };

endmodule
