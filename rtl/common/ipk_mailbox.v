// Per-channel one-entry mailbox with valid flags

module ipk_mailbox #(
    parameter integer WIDTH  = 32,
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             post_valid,
    input  wire [ CH_W-1:0] post_ch,
    input  wire [WIDTH-1:0] post_data,
    input  wire             look_valid,
    input  wire [ CH_W-1:0] look_ch,
    output wire             look_full,
    output wire [WIDTH-1:0] look_data,
    input  wire             take_valid,
    input  wire [ CH_W-1:0] take_ch,
    input  wire             restart_valid,
    input  wire [ CH_W-1:0] restart_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  reg  [NUM_CH-1:0] full_reg;
  reg  [  CH_W-1:0] look_ch_reg;
  wire              unused_fresh;

  ipk_ctx_pipe #(
      .WIDTH (WIDTH),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (look_valid),
      .rd_ch        (look_ch),
      .rd_data      (look_data),
      .rd_fresh     (unused_fresh),
      .wr_valid     (post_valid),
      .wr_ch        (post_ch),
      .wr_data      (post_data),
      .restart_valid(1'b0),
      .restart_ch   ({CH_W{1'b0}})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      look_ch_reg <= {CH_W{1'b0}};
    end else begin
      look_ch_reg <= look_ch;
    end
  end

  // Update full flags; restart beats post, post beats take
  integer ch;
  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          full_reg[ch] <= 1'b0;
        end else if (post_valid && (post_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          full_reg[ch] <= 1'b1;
        end else if (take_valid && (take_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          full_reg[ch] <= 1'b0;
        end
      end
    end
  end

  assign look_full = full_reg[look_ch_reg[IDX_W-1:0]];

endmodule
