// Output drop event register

module ipk_output_drops #(
    parameter integer FLUSH_W = 5
) (
    clk,
    rst_n,
    symbol_valid,
    symbol_ch,
    frame_valid,
    frame_ch,
    flush_valid,
    flush_ch,
    flush_count,
    drop_symbol_valid,
    drop_symbol_ch,
    drop_frame_valid,
    drop_frame_ch,
    drop_flush_valid,
    drop_flush_ch,
    drop_flush_count
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire symbol_valid;
  input wire [CH_W-1:0] symbol_ch;
  input wire frame_valid;
  input wire [CH_W-1:0] frame_ch;
  input wire flush_valid;
  input wire [CH_W-1:0] flush_ch;
  input wire [FLUSH_W-1:0] flush_count;
  output wire drop_symbol_valid;
  output wire [CH_W-1:0] drop_symbol_ch;
  output wire drop_frame_valid;
  output wire [CH_W-1:0] drop_frame_ch;
  output wire drop_flush_valid;
  output wire [CH_W-1:0] drop_flush_ch;
  output wire [FLUSH_W-1:0] drop_flush_count;

  reg symbol_valid_reg;
  reg [CH_W-1:0] symbol_ch_reg;
  reg frame_valid_reg;
  reg [CH_W-1:0] frame_ch_reg;
  reg flush_valid_reg;
  reg [CH_W-1:0] flush_ch_reg;
  reg [FLUSH_W-1:0] flush_count_reg;

  // Report a whole flush in one event, so it never waits behind symbol drops
  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_valid_reg <= 1'b0;
      frame_valid_reg  <= 1'b0;
      flush_valid_reg  <= 1'b0;
    end else begin
      symbol_valid_reg <= symbol_valid;
      frame_valid_reg  <= frame_valid;
      flush_valid_reg  <= flush_valid && (flush_count != {FLUSH_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    symbol_ch_reg   <= symbol_ch;
    frame_ch_reg    <= frame_ch;
    flush_ch_reg    <= flush_ch;
    flush_count_reg <= flush_count;
  end

  assign drop_symbol_valid = symbol_valid_reg;
  assign drop_symbol_ch    = symbol_ch_reg;
  assign drop_frame_valid  = frame_valid_reg;
  assign drop_frame_ch     = frame_ch_reg;
  assign drop_flush_valid  = flush_valid_reg;
  assign drop_flush_ch     = flush_ch_reg;
  assign drop_flush_count  = flush_count_reg;

endmodule
