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
  localparam [ROW_W-1:0] CMD_MASK = {{HOLD_W{1'b0}}, {CMD_W{1'b1}}};
  localparam [ROW_W-1:0] HOLD_MASK = {{HOLD_W{1'b1}}, {CMD_W{1'b0}}};

  reg [NUM_CH-1:0] cmd_full_reg;
  reg [NUM_CH-1:0] hold_full_reg;
  reg [CH_W-1:0] look_ch_reg;
  reg queue_valid_reg;
  reg [CH_W-1:0] queue_ch_reg;
  reg [ROW_W-1:0] queue_mask_reg;
  reg [ROW_W-1:0] queue_data_reg;
  reg wr_valid;
  reg [CH_W-1:0] wr_ch;
  reg [ROW_W-1:0] wr_mask;
  reg [ROW_W-1:0] wr_data;
  wire [ROW_W-1:0] ram_data;
  wire [ROW_W-1:0] row_data;

  // Shape the post as a masked row write
  wire [ROW_W-1:0] post_mask = post_hold ? HOLD_MASK : CMD_MASK;
  wire [ROW_W-1:0] post_data = post_hold ? {post_symnum, {CMD_W{1'b0}}} : {{HOLD_W{1'b0}}, post_cmd};

  // A masked write to the row being read would leave the other field
  // undefined, so such a write waits in a one-entry queue. The queue entry
  // goes first when its row is free, and a post to the queued channel merges
  // into it, so one entry is always enough.
  wire queue_blocked = look_valid && (queue_ch_reg[IDX_W-1:0] == look_ch[IDX_W-1:0]);
  wire post_blocked = look_valid && (post_ch[IDX_W-1:0] == look_ch[IDX_W-1:0]);
  wire queue_write = queue_valid_reg && !queue_blocked;
  wire post_merge = queue_valid_reg && queue_blocked && post_valid && (post_ch[IDX_W-1:0] == queue_ch_reg[IDX_W-1:0]);
  wire post_write = post_valid && !queue_write && !post_merge && !post_blocked;

  always @(*) begin
    wr_valid = queue_write || post_write;
    if (queue_write) begin
      wr_ch   = queue_ch_reg;
      wr_mask = queue_mask_reg;
      wr_data = queue_data_reg;
    end else begin
      wr_ch   = post_ch;
      wr_mask = post_mask;
      wr_data = post_data;
    end
  end

  // Update the queue
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= 1'b0;
      queue_ch_reg    <= {CH_W{1'b0}};
      queue_mask_reg  <= {ROW_W{1'b0}};
      queue_data_reg  <= {ROW_W{1'b0}};
    end else if (post_merge) begin
      queue_mask_reg <= queue_mask_reg | post_mask;
      queue_data_reg <= (queue_data_reg & ~post_mask) | post_data;
    end else if (post_valid && !post_write) begin
      queue_valid_reg <= 1'b1;
      queue_ch_reg    <= post_ch;
      queue_mask_reg  <= post_mask;
      queue_data_reg  <= post_data;
    end else if (queue_write) begin
      queue_valid_reg <= 1'b0;
    end
  end

  ipk_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (look_valid),
      .rd_addr(look_ch[IDX_W-1:0]),
      .rd_data(ram_data),
      .wr_en  (wr_valid),
      .wr_addr(wr_ch[IDX_W-1:0]),
      .wr_mask(wr_mask),
      .wr_data(wr_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      look_ch_reg <= {CH_W{1'b0}};
    end else begin
      look_ch_reg <= look_ch;
    end
  end

  // Forward the queued fields of the channel read. Nothing of that channel
  // was written in the read cycle, so the queue holds every newer field.
  wire queue_hit = queue_valid_reg && (queue_ch_reg[IDX_W-1:0] == look_ch_reg[IDX_W-1:0]);
  assign row_data = queue_hit ? ((ram_data & ~queue_mask_reg) | queue_data_reg) : ram_data;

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
