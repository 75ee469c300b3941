// Frame sync phase step delay

module ipk_frame_sync_step #(
    parameter integer NUM_CH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire        [NUM_CH-1:0] epoch_vec,
    input  wire                     post_valid,
    input  wire                     post_verify,
    input  wire                     post_refine,
    input  wire                     post_clear,
    input  wire                     post_epoch,
    input  wire        [       5:0] post_ch,
    input  wire        [      15:0] post_symnum,
    input  wire signed [      15:0] verify_phase,
    input  wire signed [      23:0] verify_freq,
    input  wire signed [      15:0] lock_phase,
    input  wire signed [      15:0] refine_phase,
    input  wire signed [      23:0] refine_freq,
    output reg                      cstep_valid,
    output reg         [       5:0] cstep_ch,
    output reg         [      15:0] cstep_symnum,
    output reg         [      15:0] cstep_phase,
    output reg         [      23:0] cstep_freq,
    output reg                      cstep_clear
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  // Cycles of the refinement unit
  localparam integer DELAY = 7;

  integer        stage;

  reg            valid_reg [1:DELAY];
  reg            refine_reg[1:DELAY];
  reg            clear_reg [1:DELAY];
  reg            epoch_reg [1:DELAY];
  reg     [ 5:0] ch_reg    [1:DELAY];
  reg     [15:0] symnum_reg[1:DELAY];
  reg     [15:0] phase_reg [1:DELAY];
  reg     [23:0] freq_reg  [1:DELAY];

  // Delay every phase step by the cycles of the refinement, so that steps
  // leave in slot order and never meet at the port
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DELAY; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
      cstep_valid <= 1'b0;
    end else begin
      valid_reg[1] <= post_valid;
      for (stage = 2; stage <= DELAY; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
      cstep_valid <= valid_reg[DELAY] && (epoch_reg[DELAY] == epoch_vec[ch_reg[DELAY][IDX_W-1:0]]);
    end
  end

  // Pick the step of the unique word and carry it along
  always @(posedge clk) begin
    refine_reg[1] <= post_refine;
    clear_reg[1]  <= post_clear;
    epoch_reg[1]  <= post_epoch;
    ch_reg[1]     <= post_ch;
    symnum_reg[1] <= post_symnum;
    if (post_verify) begin
      phase_reg[1] <= verify_phase;
      freq_reg[1]  <= verify_freq;
    end else if (post_clear) begin
      phase_reg[1] <= 16'd0;
      freq_reg[1]  <= 24'd0;
    end else begin
      phase_reg[1] <= lock_phase;
      freq_reg[1]  <= 24'd0;
    end
    for (stage = 2; stage <= DELAY; stage = stage + 1) begin
      refine_reg[stage] <= refine_reg[stage-1];
      clear_reg[stage]  <= clear_reg[stage-1];
      epoch_reg[stage]  <= epoch_reg[stage-1];
      ch_reg[stage]     <= ch_reg[stage-1];
      symnum_reg[stage] <= symnum_reg[stage-1];
      phase_reg[stage]  <= phase_reg[stage-1];
      freq_reg[stage]   <= freq_reg[stage-1];
    end
    cstep_ch     <= ch_reg[DELAY];
    cstep_symnum <= symnum_reg[DELAY];
    cstep_phase  <= refine_reg[DELAY] ? refine_phase : phase_reg[DELAY];
    cstep_freq   <= refine_reg[DELAY] ? refine_freq : freq_reg[DELAY];
    cstep_clear  <= clear_reg[DELAY];
  end

endmodule
