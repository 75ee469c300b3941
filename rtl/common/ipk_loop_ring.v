// Per-channel loop correction ring

module ipk_loop_ring #(
    parameter integer WIDTH      = 32,
    parameter integer NUM_CH     = 64,
    parameter integer CH_W       = 6,
    parameter integer RING_IDX_W = 4
) (
    input  wire                  clk,
    input  wire                  wr_valid,
    input  wire [      CH_W-1:0] wr_ch,
    input  wire [RING_IDX_W-1:0] wr_idx,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_valid,
    input  wire [      CH_W-1:0] rd_ch,
    input  wire [RING_IDX_W-1:0] rd_idx,
    output wire [     WIDTH-1:0] rd_data
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ADDR_W = IDX_W + RING_IDX_W;

  // Entries are never read in the cycle they are written, so no forwarding
  ipk_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (NUM_CH << RING_IDX_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr({rd_ch[IDX_W-1:0], rd_idx}),
      .rd_data(rd_data),
      .wr_en  (wr_valid),
      .wr_addr({wr_ch[IDX_W-1:0], wr_idx}),
      .wr_mask({(WIDTH) {1'b1}}),
      .wr_data(wr_data)
  );

endmodule
