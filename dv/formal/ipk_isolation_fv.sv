// Channel isolation proof for the context pipe and mailbox

module ipk_isolation_fv #(
    parameter integer WIDTH  = 8,
    parameter integer NUM_CH = 4,
    parameter integer CH_W   = 6,
    parameter integer FORWARD = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             rd_valid,
    input wire [ CH_W-1:0] rd_ch,
    input wire             wr_valid,
    input wire [ CH_W-1:0] wr_ch,
    input wire [WIDTH-1:0] wr_data,
    input wire             restart_valid,
    input wire [ CH_W-1:0] restart_ch,
    input wire             post_valid,
    input wire [ CH_W-1:0] post_ch,
    input wire [WIDTH-1:0] post_data,
    input wire             look_valid,
    input wire [ CH_W-1:0] look_ch,
    input wire             take_valid,
    input wire [ CH_W-1:0] take_ch,
    input wire             box_restart_valid,
    input wire [ CH_W-1:0] box_restart_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer USE_FLOPS = (WIDTH * NUM_CH <= 4096) ? 1 : 0;
  localparam integer TILE_W = 64;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;

  wire [WIDTH-1:0] rd_data;
  wire             rd_fresh;
  wire             look_full;
  wire [WIDTH-1:0] look_data;

  // Isolation needs no input rule, so a pipe without forwarding is checked with any traffic
  ipk_ctx_pipe #(
      .WIDTH  (WIDTH),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(FORWARD)
  ) u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (rd_valid),
      .rd_ch        (rd_ch),
      .rd_data      (rd_data),
      .rd_fresh     (rd_fresh),
      .wr_valid     (wr_valid),
      .wr_ch        (wr_ch),
      .wr_data      (wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  ipk_mailbox #(
      .WIDTH (WIDTH),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_box (
      .clk          (clk),
      .rst_n        (rst_n),
      .post_valid   (post_valid),
      .post_ch      (post_ch),
      .post_data    (post_data),
      .look_valid   (look_valid),
      .look_ch      (look_ch),
      .look_full    (look_full),
      .look_data    (look_data),
      .take_valid   (take_valid),
      .take_ch      (take_ch),
      .restart_valid(box_restart_valid),
      .restart_ch   (box_restart_ch)
  );

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Keep channels in range, as the ingress does
  always @(*) begin
    if (rd_valid) assume (rd_ch < NUM_CH);
    if (wr_valid) assume (wr_ch < NUM_CH);
    if (restart_valid) assume (restart_ch < NUM_CH);
    if (post_valid) assume (post_ch < NUM_CH);
    if (look_valid) assume (look_ch < NUM_CH);
    if (take_valid) assume (take_ch < NUM_CH);
    if (box_restart_valid) assume (box_restart_ch < NUM_CH);
  end

  // Pick one arbitrary channel to watch
  reg [CH_W-1:0] watch_ch;
  wire [IDX_W-1:0] watch_index = watch_ch[IDX_W-1:0];

  always @(posedge clk) begin
    watch_ch <= watch_ch;
  end

  always @(*) begin
    assume (watch_ch < NUM_CH);
  end

  // Gather the stored state of the watched channel
  wire [WIDTH-1:0] ctx_word;
  wire [WIDTH-1:0] box_word;

  generate
    if (USE_FLOPS != 0) begin : g_flops
      assign ctx_word = u_ctx.u_ram.g_flops.mem[watch_index];
      assign box_word = u_box.u_store.u_ram.g_flops.mem[watch_index];
    end else begin : g_macros
      genvar col;
      wire [COLS*TILE_W-1:0] ctx_wide;
      wire [COLS*TILE_W-1:0] box_wide;
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        assign ctx_wide[col*TILE_W+:TILE_W] =
            u_ctx.u_ram.g_macros.g_row[0].g_col[col].g_tile64.u_tile.mem[watch_index];
        assign box_wide[col*TILE_W+:TILE_W] =
            u_box.u_store.u_ram.g_macros.g_row[0].g_col[col].g_tile64.u_tile.mem[watch_index];
      end
      assign ctx_word = ctx_wide[WIDTH-1:0];
      assign box_word = box_wide[WIDTH-1:0];
    end
  endgenerate

  wire ctx_fresh = u_ctx.fresh_reg[watch_index];
  wire box_full = u_box.full_reg[watch_index];
  wire box_fresh = u_box.u_store.fresh_reg[watch_index];

  // Note which cycles leave the watched channel alone
  wire ctx_touched = (wr_valid && (wr_ch == watch_ch)) ||
      (restart_valid && (restart_ch == watch_ch));
  wire box_touched = (post_valid && (post_ch == watch_ch)) ||
      (take_valid && (take_ch == watch_ch)) ||
      (box_restart_valid && (box_restart_ch == watch_ch));

  reg             ctx_kept;
  reg             box_kept;
  reg             past_ctx_fresh;
  reg [WIDTH-1:0] past_ctx_word;
  reg             past_box_full;
  reg             past_box_fresh;
  reg [WIDTH-1:0] past_box_word;

  always @(posedge clk) begin
    ctx_kept       <= rst_n && !ctx_touched;
    box_kept       <= rst_n && !box_touched;
    past_ctx_fresh <= ctx_fresh;
    past_ctx_word  <= ctx_word;
    past_box_full  <= box_full;
    past_box_fresh <= box_fresh;
    past_box_word  <= box_word;
  end

  // Check that other channels' traffic changed nothing
  always @(*) begin
    if (started && ctx_kept) begin
      assert (ctx_fresh == past_ctx_fresh);
      assert (ctx_word == past_ctx_word);
    end
    if (started && box_kept) begin
      assert (box_full == past_box_full);
      assert (box_fresh == past_box_fresh);
      assert (box_word == past_box_word);
    end
  end

endmodule
