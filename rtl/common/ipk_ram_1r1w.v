// One-read one-write RAM wrapper

module ipk_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire [ WIDTH-1:0] wr_data
);

  // Arrays above this many bits go to register-file tiles
  localparam integer FLOP_LIMIT = 1024;
  localparam integer USE_FLOPS = (WIDTH * DEPTH <= FLOP_LIMIT) ? 1 : 0;
  localparam integer TILE_W = 64;
  localparam integer TILE_D = (DEPTH <= 64) ? 64 : 128;
  localparam integer TILE_A = (DEPTH <= 64) ? 6 : 7;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_FLOPS != 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Read-during-write to one address is undefined for the macros, so the
      // flop array reports X in simulation to keep both mappings alike
      always @(posedge clk) begin
        if (rd_en) begin
`ifndef SYNTHESIS
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_reg <= {WIDTH{1'bx}};
          end else begin
            rd_data_reg <= mem[rd_addr];
          end
`else
          rd_data_reg <= mem[rd_addr];
`endif
        end
      end

      // Write the bits selected by the mask
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [COLS*TILE_W-1:0] wr_data_wide;
      wire [COLS*TILE_W-1:0] wr_mask_wide;
      wire [COLS*TILE_W-1:0] rd_data_row  [0:ROWS-1];
      reg  [      ROW_W-1:0] rd_row_reg;
      wire [      ROW_W-1:0] rd_row;
      wire [      ROW_W-1:0] wr_row;
      wire [     TILE_A-1:0] rd_tile_addr;
      wire [     TILE_A-1:0] wr_tile_addr;

      // Pad the last tile column with zeros, masked off
      if (COLS * TILE_W > WIDTH) begin : g_pad
        assign wr_data_wide = {{(COLS * TILE_W - WIDTH) {1'b0}}, wr_data};
        assign wr_mask_wide = {{(COLS * TILE_W - WIDTH) {1'b0}}, wr_mask};
      end else begin : g_no_pad
        assign wr_data_wide = wr_data;
        assign wr_mask_wide = wr_mask;
      end

      // Split addresses into row select and tile address
      if (ROWS > 1) begin : g_rows
        assign rd_row = rd_addr[ADDR_W-1:TILE_A];
        assign wr_row = wr_addr[ADDR_W-1:TILE_A];
        assign rd_tile_addr = rd_addr[TILE_A-1:0];
        assign wr_tile_addr = wr_addr[TILE_A-1:0];
      end else begin : g_one_row
        assign rd_row = 1'b0;
        assign wr_row = 1'b0;
        assign rd_tile_addr = {{(TILE_A - ADDR_W) {1'b0}}, rd_addr};
        assign wr_tile_addr = {{(TILE_A - ADDR_W) {1'b0}}, wr_addr};
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_rd_en = rd_en && (rd_row == row);
        wire row_wr_en = wr_en && (wr_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_D == 64) begin : g_tile64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_tile_addr),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data_wide[col*TILE_W+:TILE_W]),
                .wmask_in (wr_mask_wide[col*TILE_W+:TILE_W]),
                .rdata_out(rd_data_row[row][col*TILE_W+:TILE_W])
            );
          end else begin : g_tile128
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_tile_addr),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data_wide[col*TILE_W+:TILE_W]),
                .wmask_in (wr_mask_wide[col*TILE_W+:TILE_W]),
                .rdata_out(rd_data_row[row][col*TILE_W+:TILE_W])
            );
          end
        end
      end

      // The padding bits of the last tile column are never read back
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*TILE_W-1:0] rd_data_sel = rd_data_row[rd_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_sel[WIDTH-1:0];
    end
  endgenerate

endmodule
