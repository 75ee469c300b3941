// Per-channel status mirror

module ipk_status_mirror #(
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6,
    parameter integer WIDTH  = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_valid,
    input  wire [ CH_W-1:0] wr_ch,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             restart_valid,
    input  wire [ CH_W-1:0] restart_ch,
    input  wire             rd_valid,
    input  wire [ CH_W-1:0] rd_ch,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer FLOP_LIMIT = 1024;

  // Widen a narrow mirror of 64 channels just past the flop limit of the RAM
  // wrapper, so that it is placed in a tile instead of costing flip-flops
  localparam integer RAM_W = ((NUM_CH >= 64) && (WIDTH * NUM_CH <= FLOP_LIMIT)) ?
      (FLOP_LIMIT / NUM_CH + 1) : WIDTH;

  // The padding bits are never read back
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAM_W-1:0] ram_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAM_W-1:0] wr_row;
  wire [RAM_W-1:0] wr_mask;
  reg [NUM_CH-1:0] valid_reg;
  reg [CH_W-1:0] rd_ch_reg;
  reg rd_hit_reg;
  reg [WIDTH-1:0] rd_hit_data_reg;

  generate
    if (RAM_W > WIDTH) begin : g_pad
      assign wr_row  = {{(RAM_W - WIDTH) {1'b0}}, wr_data};
      assign wr_mask = {{(RAM_W - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
    end else begin : g_no_pad
      assign wr_row  = wr_data;
      assign wr_mask = {WIDTH{1'b1}};
    end
  endgenerate

  ipk_ram_1r1w #(
      .WIDTH (RAM_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_ch[IDX_W-1:0]),
      .rd_data(ram_row),
      .wr_en  (wr_valid),
      .wr_addr(wr_ch[IDX_W-1:0]),
      .wr_mask(wr_mask),
      .wr_data(wr_row)
  );

  // Mark a channel valid at its write; a restart clears it and wins
  integer ch;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          valid_reg[ch] <= 1'b0;
        end else if (wr_valid && (wr_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          valid_reg[ch] <= 1'b1;
        end
      end
    end
  end

  // A write to the row being read takes the place of the RAM data
  always @(posedge clk) begin
    if (rd_valid) begin
      rd_ch_reg       <= rd_ch;
      rd_hit_reg      <= wr_valid && (wr_ch == rd_ch);
      rd_hit_data_reg <= wr_data;
    end
  end

  assign rd_data = !valid_reg[rd_ch_reg[IDX_W-1:0]] ? {WIDTH{1'b0}} :
      (rd_hit_reg ? rd_hit_data_reg : ram_row[WIDTH-1:0]);

endmodule
