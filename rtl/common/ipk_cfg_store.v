// Two-bank configuration row store

module ipk_cfg_store #(
    parameter integer             WIDTH       = 32,
    parameter integer             NUM_CH      = 64,
    parameter integer             CH_W        = 6,
    parameter integer             HAS_RESET   = 0,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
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
  localparam integer ROWS = 2 * NUM_CH;

  // Keep both banks of every channel, the bank on the top address bit
  generate
    if (HAS_RESET != 0) begin : g_reset
      // Rows that must hold a defined value from reset are kept in flip-flops
      reg     [WIDTH-1:0] row_reg     [0:ROWS-1];
      reg     [WIDTH-1:0] rd_data_reg;
      wire    [  IDX_W:0] wr_row;
      wire    [  IDX_W:0] rd_row;
      integer             row;

      assign wr_row = {wr_bank, wr_ch[IDX_W-1:0]};
      assign rd_row = {rd_bank, rd_ch[IDX_W-1:0]};

      always @(posedge clk) begin
        if (!rst_n) begin
          for (row = 0; row < ROWS; row = row + 1) begin
            row_reg[row] <= RESET_VALUE;
          end
        end else if (wr_valid) begin
          row_reg[wr_row] <= (row_reg[wr_row] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always @(posedge clk) begin
        if (rd_valid) begin
          rd_data_reg <= row_reg[rd_row];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_ram
      wire unused_rst_n = rst_n;

      ipk_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (ROWS),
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
    end
  endgenerate

endmodule
