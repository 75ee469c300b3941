// Carrier mode and hold mailboxes in one row

module ipk_carrier_back_mailbox #(
    parameter integer CMD_W  = 19,
    parameter integer HOLD_W = 16,
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              post_valid,
    input  wire [  CH_W-1:0] post_ch,
    input  wire              post_hold,
    input  wire [ CMD_W-1:0] post_cmd,
    input  wire [HOLD_W-1:0] post_symnum,
    input  wire              look_valid,
    input  wire [  CH_W-1:0] look_ch,
    output wire              look_cmd_full,
    output wire [ CMD_W-1:0] look_cmd,
    output wire              look_hold_full,
    output wire [HOLD_W-1:0] look_symnum,
    input  wire              take_cmd,
    input  wire              take_hold,
    input  wire [  CH_W-1:0] take_ch,
    input  wire              restart_valid,
    input  wire [  CH_W-1:0] restart_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ROW_W = HOLD_W + CMD_W;
  localparam [63:0] FIELD_WIDTHS = {HOLD_W[31:0], CMD_W[31:0]};

  reg  [NUM_CH-1:0] cmd_full_reg;
  reg  [NUM_CH-1:0] hold_full_reg;
  reg  [  CH_W-1:0] look_ch_reg;
  wire [ ROW_W-1:0] row_data;

  // Keep both fields in one row, the command in lane 0 and the hold in lane 1
  ipk_lane_row #(
      .LANES      (2),
      .WIDTH      (ROW_W),
      .LANE_WIDTHS(FIELD_WIDTHS),
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .HAS_RESET  (0)
  ) u_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(look_valid),
      .rd_ch   (look_ch),
      .rd_data (row_data),
      .wr_valid(post_valid),
      .wr_ch   (post_ch),
      .wr_lanes({post_hold, !post_hold}),
      .wr_data ({post_symnum, post_cmd})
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
      cmd_full_reg  <= {NUM_CH{1'b0}};
      hold_full_reg <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          cmd_full_reg[ch]  <= 1'b0;
          hold_full_reg[ch] <= 1'b0;
        end else begin
          if (post_valid && !post_hold && (post_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
            cmd_full_reg[ch] <= 1'b1;
          end else if (take_cmd && (take_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
            cmd_full_reg[ch] <= 1'b0;
          end
          if (post_valid && post_hold && (post_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
            hold_full_reg[ch] <= 1'b1;
          end else if (take_hold && (take_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
            hold_full_reg[ch] <= 1'b0;
          end
        end
      end
    end
  end

  assign look_cmd_full  = cmd_full_reg[look_ch_reg[IDX_W-1:0]];
  assign look_hold_full = hold_full_reg[look_ch_reg[IDX_W-1:0]];
  assign look_cmd       = row_data[CMD_W-1:0];
  assign look_symnum    = row_data[ROW_W-1:CMD_W];

endmodule
