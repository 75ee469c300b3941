// Output drop event serializer

module ipk_output_drops #(
    parameter integer JOB_DEPTH = 4
) (
    clk,
    rst_n,
    symbol_valid,
    symbol_ch,
    frame_valid,
    frame_ch,
    job_valid,
    job_ch,
    job_count,
    drop_symbol_valid,
    drop_symbol_ch,
    drop_frame_valid,
    drop_frame_ch
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer JOB_COUNT_W = 5;
  localparam integer JOB_PTR_W = (JOB_DEPTH > 1) ? $clog2(JOB_DEPTH) : 1;
  localparam integer JOB_FILL_W = JOB_PTR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire symbol_valid;
  input wire [CH_W-1:0] symbol_ch;
  input wire frame_valid;
  input wire [CH_W-1:0] frame_ch;
  input wire job_valid;
  input wire [CH_W-1:0] job_ch;
  input wire [JOB_COUNT_W-1:0] job_count;
  output wire drop_symbol_valid;
  output wire [CH_W-1:0] drop_symbol_ch;
  output wire drop_frame_valid;
  output wire [CH_W-1:0] drop_frame_ch;

  reg [CH_W-1:0] job_ch_reg[0:JOB_DEPTH-1];
  reg [JOB_COUNT_W-1:0] job_count_reg[0:JOB_DEPTH-1];
  reg [JOB_PTR_W-1:0] job_head_reg;
  reg [JOB_PTR_W-1:0] job_tail_reg;
  reg [JOB_FILL_W-1:0] job_fill_reg;
  reg symbol_valid_reg;
  reg [CH_W-1:0] symbol_ch_reg;
  reg frame_valid_reg;
  reg [CH_W-1:0] frame_ch_reg;

  wire job_pending;
  wire job_emit;
  wire job_done;
  wire job_push;

  // Serve a flush job only in cycles without a live drop
  assign job_pending = (job_fill_reg != {JOB_FILL_W{1'b0}});
  assign job_emit = job_pending && !symbol_valid;
  assign job_done = job_emit && (job_count_reg[job_head_reg] == {{(JOB_COUNT_W - 1) {1'b0}}, 1'b1});
  assign job_push = job_valid && (job_count != {JOB_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      job_head_reg <= {JOB_PTR_W{1'b0}};
      job_tail_reg <= {JOB_PTR_W{1'b0}};
      job_fill_reg <= {JOB_FILL_W{1'b0}};
    end else begin
      if (job_push) begin
        job_tail_reg <= job_tail_reg + 1'b1;
      end
      if (job_done) begin
        job_head_reg <= job_head_reg + 1'b1;
      end
      job_fill_reg <= job_fill_reg + {{(JOB_FILL_W - 1) {1'b0}}, job_push} -
          {{(JOB_FILL_W - 1) {1'b0}}, job_done};
    end
  end

  // Count the head job down; a push never lands on the head being served
  always @(posedge clk) begin
    if (job_push) begin
      job_ch_reg[job_tail_reg]    <= job_ch;
      job_count_reg[job_tail_reg] <= job_count;
    end
    if (job_emit && !job_done) begin
      job_count_reg[job_head_reg] <= job_count_reg[job_head_reg] - 1'b1;
    end
  end

  // Register the pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_valid_reg <= 1'b0;
      frame_valid_reg  <= 1'b0;
    end else begin
      symbol_valid_reg <= symbol_valid || job_emit;
      frame_valid_reg  <= frame_valid;
    end
  end

  always @(posedge clk) begin
    symbol_ch_reg <= symbol_valid ? symbol_ch : job_ch_reg[job_head_reg];
    frame_ch_reg  <= frame_ch;
  end

  assign drop_symbol_valid = symbol_valid_reg;
  assign drop_symbol_ch    = symbol_ch_reg;
  assign drop_frame_valid  = frame_valid_reg;
  assign drop_frame_ch     = frame_ch_reg;

endmodule
