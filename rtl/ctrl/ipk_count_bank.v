// Per-channel event counters of one source

module ipk_count_bank #(
    parameter integer NUM_CH  = 64,
    parameter integer CH_W    = 6,
    parameter integer FIELDS  = 1,
    parameter integer INC_W   = 1,
    parameter integer FIELD_W = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    ev_valid,
    input  wire [        CH_W-1:0] ev_ch,
    input  wire [FIELDS*INC_W-1:0] ev_inc,
    input  wire [      FIELDS-1:0] ev_load,
    input  wire [            31:0] ev_value,
    input  wire                    rd_valid,
    input  wire [        CH_W-1:0] rd_ch,
    input  wire [     FIELD_W-1:0] rd_field,
    output wire [            31:0] rd_value,
    output wire                    wr_valid,
    output wire [        CH_W-1:0] wr_ch,
    output wire [   FIELDS*32-1:0] wr_row
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer ROW_W = FIELDS * 32;

  reg                     update_valid_reg;
  reg  [        CH_W-1:0] update_ch_reg;
  reg  [FIELDS*INC_W-1:0] update_inc_reg;
  reg  [      FIELDS-1:0] update_load_reg;
  reg  [            31:0] update_value_reg;
  wire [       ROW_W-1:0] old_row;
  reg  [       ROW_W-1:0] new_row;

  wire [       ROW_W-1:0] copy_row;
  reg  [      NUM_CH-1:0] copy_fresh_reg;
  reg  [        CH_W-1:0] rd_ch_reg;
  reg                     rd_hit_reg;
  reg  [            31:0] rd_hit_value_reg;
  reg  [     FIELD_W-1:0] rd_field_reg;
  reg  [            31:0] copy_value;
  reg  [            31:0] new_value;
  wire                    unused_fresh;

  // Read the count as the event arrives
  ipk_ctx_pipe #(
      .WIDTH  (ROW_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(1)
  ) u_count_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (ev_valid),
      .rd_ch        (ev_ch),
      .rd_data      (old_row),
      .rd_fresh     (unused_fresh),
      .wr_valid     (update_valid_reg),
      .wr_ch        (update_ch_reg),
      .wr_data      (new_row),
      .restart_valid(1'b0),
      .restart_ch   ({CH_W{1'b0}})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= ev_valid;
    end
  end

  always @(posedge clk) begin
    update_ch_reg    <= ev_ch;
    update_inc_reg   <= ev_inc;
    update_load_reg  <= ev_load;
    update_value_reg <= ev_value;
  end

  // Add the increments and write back one cycle after the read
  integer field;
  always @(*) begin
    for (field = 0; field < FIELDS; field = field + 1) begin
      if (update_load_reg[field]) begin
        new_row[field*32+:32] = update_value_reg;
      end else begin
        new_row[field*32+:32] = old_row[field*32+:32] +
            {{(32 - INC_W) {1'b0}}, update_inc_reg[field*INC_W+:INC_W]};
      end
    end
  end

  // Keep a copy for register reads, so that a read never takes the event port
  ipk_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_copy_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_ch[IDX_W-1:0]),
      .rd_data(copy_row),
      .wr_en  (update_valid_reg),
      .wr_addr(update_ch_reg[IDX_W-1:0]),
      .wr_mask({ROW_W{1'b1}}),
      .wr_data(new_row)
  );

  integer ch;
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_fresh_reg <= {NUM_CH{1'b1}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (update_valid_reg && (update_ch_reg[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          copy_fresh_reg[ch] <= 1'b0;
        end
      end
    end
  end

  // Select the field being read, from the RAM and from this cycle's write
  always @(*) begin
    copy_value = 32'd0;
    new_value  = 32'd0;
    for (field = 0; field < FIELDS; field = field + 1) begin
      if (rd_field_reg == field[FIELD_W-1:0]) begin
        copy_value = copy_row[field*32+:32];
      end
      if (rd_field == field[FIELD_W-1:0]) begin
        new_value = new_row[field*32+:32];
      end
    end
  end

  // A write to the row being read takes the place of the RAM data
  always @(posedge clk) begin
    if (rd_valid) begin
      rd_ch_reg        <= rd_ch;
      rd_field_reg     <= rd_field;
      rd_hit_reg       <= update_valid_reg && (update_ch_reg == rd_ch);
      rd_hit_value_reg <= new_value;
    end
  end

  assign rd_value = copy_fresh_reg[rd_ch_reg[IDX_W-1:0]] ? 32'd0 :
      (rd_hit_reg ? rd_hit_value_reg : copy_value);
  assign wr_valid = update_valid_reg;
  assign wr_ch = update_ch_reg;
  assign wr_row = new_row;

endmodule
