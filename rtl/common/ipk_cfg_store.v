// Two-bank configuration row store

module ipk_cfg_store #(
    parameter integer WIDTH  = 32,
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6
) (
    input  wire             clk,
    input  wire             wr_valid,
    input  wire             wr_bank,
    input  wire [ CH_W-1:0] wr_ch,
    input  wire [WIDTH-1:0] wr_mask,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_valid,
    input  wire             rd_bank,
    input  wire [ CH_W-1:0] rd_ch,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Keep both banks of every channel, the bank on the top address bit
  ipk_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (2 * NUM_CH),
      .ADDR_W(IDX_W + 1)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr({rd_bank, rd_ch[IDX_W-1:0]}),
      .rd_data(rd_data),
      .wr_en  (wr_valid),
      .wr_addr({wr_bank, wr_ch[IDX_W-1:0]}),
      .wr_mask(wr_mask),
      .wr_data(wr_data)
  );

endmodule
