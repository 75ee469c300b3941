// Frame sync delay rings

module ipk_frame_sync_rings #(
    parameter integer SIDE_W = 47,
    parameter integer LATE_W = 47
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [SIDE_W-1:0] side_wr_data,
    output wire [SIDE_W-1:0] side_rd_data,
    input  wire [LATE_W-1:0] late_wr_data,
    output wire [LATE_W-1:0] late_rd_data
);

  localparam integer DEPTH = 64;
  localparam integer ADDR_W = 6;
  localparam [ADDR_W-1:0] SIDE_LAG = 6'd11;
  localparam [ADDR_W-1:0] LATE_LAG = 6'd4;

  reg  [ADDR_W-1:0] wr_addr_reg;
  wire [ADDR_W-1:0] side_rd_addr;
  wire [ADDR_W-1:0] late_rd_addr;

  // Step the shared write address in every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      wr_addr_reg <= wr_addr_reg + 1'b1;
    end
  end

  // Both ports of each ring run in every cycle, so the read address never meets
  // the write address and the data equals a delay of the lag plus one cycle.
  assign side_rd_addr = wr_addr_reg - SIDE_LAG;
  assign late_rd_addr = wr_addr_reg - LATE_LAG;

  ipk_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_side (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(side_rd_addr),
      .rd_data(side_rd_data),
      .wr_en  (1'b1),
      .wr_addr(wr_addr_reg),
      .wr_mask({SIDE_W{1'b1}}),
      .wr_data(side_wr_data)
  );

  ipk_ram_1r1w #(
      .WIDTH (LATE_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_late (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(late_rd_addr),
      .rd_data(late_rd_data),
      .wr_en  (1'b1),
      .wr_addr(wr_addr_reg),
      .wr_mask({LATE_W{1'b1}}),
      .wr_data(late_wr_data)
  );

endmodule
