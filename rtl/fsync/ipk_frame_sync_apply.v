// Frame sync apply point of held commits

module ipk_frame_sync_apply #(
    parameter integer NUM_CH = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [NUM_CH-1:0] epoch_vec,
    input  wire              commit_valid,
    input  wire [       5:0] commit_ch,
    input  wire              restart_valid,
    input  wire [       5:0] restart_ch,
    input  wire              s_sy_valid,
    input  wire [       5:0] s_sy_ch,
    input  wire              s_sy_epoch,
    input  wire              s_sy_ontime,
    input  wire              s_sy_bank,
    input  wire              s_sy_apply,
    input  wire [       5:0] slot3_ch,
    input  wire              slot9_live,
    input  wire [       5:0] slot9_ch,
    input  wire [      15:0] slot9_symnum,
    input  wire [       1:0] state_old,
    input  wire [      15:0] uw_end_old,
    input  wire [      12:0] frame_len,
    input  wire              fall,
    output wire              slot2_bank,
    output wire              slot3_apply,
    output wire              slot9_apply,
    output wire              slot9_held,
    output reg               apost_valid,
    output reg  [       5:0] apost_ch,
    output reg  [      15:0] apost_symnum,
    output reg               apost_bank,
    output reg               applied_valid,
    output reg  [       5:0] applied_ch
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Held commits: a notice from the control unit waits for the next on-time
  // symbol, which decides the apply point. A channel is armed when its apply
  // point follows an expected unique word end.
  localparam [SYMNUM_W-1:0] APPLY_GAP = APPLY_MARGIN[SYMNUM_W-1:0];
  localparam [SYMNUM_W-1:0] APPLY_NEAR = APPLY_MARGIN[SYMNUM_W-1:0] + MF_DELAY[SYMNUM_W-1:0];
  localparam [SYMNUM_W-1:0] APPLY_NEXT = MF_DELAY[SYMNUM_W-1:0] + 16'd1;

  integer                stage;

  reg     [  NUM_CH-1:0] notice_reg;
  reg     [  NUM_CH-1:0] armed_reg;
  wire                   take0;
  reg                    take_reg     [1:9];
  reg                    apply_reg    [1:9];
  reg                    bank_reg     [1:9];
  wire    [SYMNUM_W-1:0] apply_gap;
  wire                   apply_far;
  reg     [SYMNUM_W-1:0] apply_target;
  wire                   applied_now;

  // Take a waiting notice with the first on-time symbol of the current epoch
  assign take0 = s_sy_valid && s_sy_ontime && notice_reg[s_sy_ch[IDX_W-1:0]] &&
      (s_sy_epoch == epoch_vec[s_sy_ch[IDX_W-1:0]]);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= 9; stage = stage + 1) begin
        take_reg[stage]  <= 1'b0;
        apply_reg[stage] <= 1'b0;
      end
    end else begin
      take_reg[1]  <= take0;
      apply_reg[1] <= s_sy_valid && s_sy_ontime && s_sy_apply;
      for (stage = 2; stage <= 9; stage = stage + 1) begin
        take_reg[stage]  <= take_reg[stage-1];
        apply_reg[stage] <= apply_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    bank_reg[1] <= s_sy_bank;
    for (stage = 2; stage <= 9; stage = stage + 1) begin
      bank_reg[stage] <= bank_reg[stage-1];
    end
  end

  assign slot2_bank  = bank_reg[2];
  assign slot3_apply = apply_reg[3] && armed_reg[slot3_ch[IDX_W-1:0]];
  assign slot9_apply = apply_reg[9] && armed_reg[slot9_ch[IDX_W-1:0]];
  assign slot9_held  = armed_reg[slot9_ch[IDX_W-1:0]] || take_reg[9];

  // Choose the apply point of a held commit and post its on-time output to the
  // timing front, which is MF_DELAY symbols ahead of the matched filter output
  assign apply_gap   = uw_end_old - slot9_symnum;
  assign apply_far   = !apply_gap[SYMNUM_W-1] && (apply_gap >= APPLY_GAP);

  always @(*) begin
    if (state_old == FS_SEARCH) begin
      apply_target = slot9_symnum + APPLY_NEAR;
    end else if (apply_far) begin
      apply_target = uw_end_old + APPLY_NEXT;
    end else begin
      apply_target = uw_end_old + {3'd0, frame_len} + APPLY_NEXT;
    end
  end

  // Report the apply symbol of the current epoch to the control unit
  assign applied_now = s_sy_valid && s_sy_ontime && s_sy_apply &&
      (s_sy_epoch == epoch_vec[s_sy_ch[IDX_W-1:0]]);

  always @(posedge clk) begin
    if (!rst_n) begin
      apost_valid   <= 1'b0;
      apost_ch      <= {CH_W{1'b0}};
      apost_symnum  <= {SYMNUM_W{1'b0}};
      apost_bank    <= 1'b0;
      applied_valid <= 1'b0;
      applied_ch    <= {CH_W{1'b0}};
    end else begin
      apost_valid   <= slot9_live && take_reg[9];
      apost_ch      <= slot9_ch;
      apost_symnum  <= apply_target;
      apost_bank    <= !bank_reg[9];
      applied_valid <= applied_now;
      applied_ch    <= s_sy_ch;
    end
  end

  // Track notices and armed channels; a restart cancels both
  always @(posedge clk) begin
    if (!rst_n) begin
      notice_reg <= {NUM_CH{1'b0}};
      armed_reg  <= {NUM_CH{1'b0}};
    end else begin
      if (take0) begin
        notice_reg[s_sy_ch[IDX_W-1:0]] <= 1'b0;
      end
      if (commit_valid) begin
        notice_reg[commit_ch[IDX_W-1:0]] <= 1'b1;
      end
      if (slot9_live && apply_reg[9]) begin
        armed_reg[slot9_ch[IDX_W-1:0]] <= 1'b0;
      end
      if (slot9_live && take_reg[9] && (state_old != FS_SEARCH)) begin
        armed_reg[slot9_ch[IDX_W-1:0]] <= 1'b1;
      end

      // Disarm on a fall to SEARCH
      // A later hit sets both windows' ends, so the apply must then move neither. This clear
      // wins over an arm by a decision taken at the same unique word end.
      if (slot9_live && fall) begin
        armed_reg[slot9_ch[IDX_W-1:0]] <= 1'b0;
      end
      if (restart_valid) begin
        notice_reg[restart_ch[IDX_W-1:0]] <= 1'b0;
        armed_reg[restart_ch[IDX_W-1:0]]  <= 1'b0;
      end
    end
  end

endmodule
