// Per-channel context read, forward and write-back

module ipk_ctx_pipe #(
    parameter integer             WIDTH       = 32,
    parameter integer             NUM_CH      = 64,
    parameter integer             CH_W        = 6,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter integer             FORWARD     = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rd_valid,
    input  wire [ CH_W-1:0] rd_ch,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_fresh,
    input  wire             wr_valid,
    input  wire [ CH_W-1:0] wr_ch,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             restart_valid,
    input  wire [ CH_W-1:0] restart_ch
);

  reg  [  CH_W-1:0] rd_ch_reg;
  wire [ WIDTH-1:0] fwd_data;
  reg  [NUM_CH-1:0] fresh_reg;
  wire [ WIDTH-1:0] ram_data;
  wire              fwd_hit;

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  ipk_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_ch[IDX_W-1:0]),
      .rd_data(ram_data),
      .wr_en  (wr_valid),
      .wr_addr(wr_ch[IDX_W-1:0]),
      .wr_mask({(WIDTH) {1'b1}}),
      .wr_data(wr_data)
  );

  // Track the read and the write that share its sampling edge
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ch_reg <= {CH_W{1'b0}};
    end else begin
      rd_ch_reg <= rd_ch;
    end
  end

  // A pipe whose write trails its read by one stage can only collide when one
  // channel takes two consecutive slots, which the input rule forbids. Such a
  // pipe is built with FORWARD = 0 and keeps no copy of the write data.
  generate
    if (FORWARD != 0) begin : g_forward
      reg             fwd_valid_reg;
      reg [ CH_W-1:0] fwd_ch_reg;
      reg [WIDTH-1:0] fwd_data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          fwd_valid_reg <= 1'b0;
          fwd_ch_reg    <= {CH_W{1'b0}};
        end else begin
          fwd_valid_reg <= wr_valid;
          fwd_ch_reg    <= wr_ch;
        end
      end

      always @(posedge clk) begin
        if (wr_valid) begin
          fwd_data_reg <= wr_data;
        end
      end

      assign fwd_hit  = fwd_valid_reg && (fwd_ch_reg == rd_ch_reg);
      assign fwd_data = fwd_data_reg;
    end else begin : g_no_forward
      assign fwd_hit  = 1'b0;
      assign fwd_data = {WIDTH{1'b0}};
    end
  endgenerate

  // Update fresh bits; a restart wins over a write in the same cycle
  integer ch;
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {NUM_CH{1'b1}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          fresh_reg[ch] <= 1'b1;
        end else if (wr_valid && (wr_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          fresh_reg[ch] <= 1'b0;
        end
      end
    end
  end

  // Select reset value, forwarded write or RAM data
  assign rd_fresh = fresh_reg[rd_ch_reg[IDX_W-1:0]];
  assign rd_data  = rd_fresh ? RESET_VALUE : (fwd_hit ? fwd_data : ram_data);

endmodule
