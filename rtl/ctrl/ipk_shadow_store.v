// Channel shadow registers

module ipk_shadow_store #(
    parameter integer NUM_CH = 64
) (
    clk,
    rst_n,
    rd_valid,
    rd_ch,
    sel_ch,
    sel_word,
    wr_valid,
    wr_data,
    sps_wr_valid,
    shadow_row,
    shadow_word,
    active_sps
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  localparam [SHADOW_ROW_W-1:0] RESET_ROW = {
    RST_THRESH,
    RST_AGC,
    RST_ACQ,
    RST_CLOOP,
    RST_TLOOP,
    RST_UW1,
    RST_UW0,
    RST_FRAME,
    RST_SPS,
    RST_MODE
  };

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire [CH_W-1:0] rd_ch;
  input wire [CH_W-1:0] sel_ch;
  input wire [4:0] sel_word;
  input wire wr_valid;
  input wire [SHADOW_WORD_W-1:0] wr_data;
  input wire sps_wr_valid;
  output wire [SHADOW_ROW_W-1:0] shadow_row;
  output reg [SHADOW_WORD_W-1:0] shadow_word;
  output wire [SHADOW_WORD_W-1:0] active_sps;

  reg [NUM_CH-1:0] fresh_reg;
  wire [IDX_W-1:0] sel_index;
  wire [SHADOW_ROW_W-1:0] shadow_ram_row;
  reg [SHADOW_ROW_W-1:0] shadow_row_next;
  wire [SHADOW_WORD_W-1:0] shadow_sps;

  assign sel_index = sel_ch[IDX_W-1:0];

  // Start RAM reads in the setup phase
  ipk_ram_1r1w #(
      .WIDTH (SHADOW_ROW_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_shadow_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_ch[IDX_W-1:0]),
      .rd_data(shadow_ram_row),
      .wr_en  (wr_valid),
      .wr_addr(sel_index),
      .wr_mask({(SHADOW_ROW_W) {1'b1}}),
      .wr_data(shadow_row_next)
  );

  // Keep the SPS of the newest applied or committed copy, to tell whether a commit changes it
  ipk_ram_1r1w #(
      .WIDTH (SHADOW_WORD_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_sps_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_ch[IDX_W-1:0]),
      .rd_data(active_sps),
      .wr_en  (sps_wr_valid),
      .wr_addr(sel_index),
      .wr_mask({(SHADOW_WORD_W) {1'b1}}),
      .wr_data(shadow_sps)
  );

  // Clear the fresh flag of a channel at its first shadow write
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {NUM_CH{1'b1}};
    end else if (wr_valid) begin
      fresh_reg[sel_index] <= 1'b0;
    end
  end

  // A channel that was never written reads its reset values
  assign shadow_row = fresh_reg[sel_index] ? RESET_ROW : shadow_ram_row;
  assign shadow_sps = shadow_row[SHADOW_SPS_LSB+:SHADOW_WORD_W];

  // Select the addressed shadow word and merge a write into the row
  integer word;
  always @(*) begin
    shadow_word = {SHADOW_WORD_W{1'b0}};
    shadow_row_next = shadow_row;
    for (word = 0; word < SHADOW_ROW_WORDS; word = word + 1) begin
      if (sel_word == word[4:0] + 5'd1) begin
        shadow_word = shadow_row[word*SHADOW_WORD_W+:SHADOW_WORD_W];
        shadow_row_next[word*SHADOW_WORD_W+:SHADOW_WORD_W] = wr_data;
      end
    end
  end

endmodule
