// Context pipe forwarding proof

module ipk_forward_fv #(
    parameter integer     WIDTH       = 8,
    parameter integer     NUM_CH      = 4,
    parameter integer     CH_W        = 6,
    parameter [WIDTH-1:0] RESET_VALUE = {1'b1, {(WIDTH - 2) {1'b0}}, 1'b1},
    parameter integer     FORWARD     = 1,
    parameter integer     SLOT_DELAY  = 3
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
    input wire             slot_valid,
    input wire [ CH_W-1:0] slot_ch
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer USE_FLOPS = (WIDTH * NUM_CH <= 4096) ? 1 : 0;
  localparam integer TILE_W = 64;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;

  wire [WIDTH-1:0] rd_data;
  wire             rd_fresh;
  wire             pipe_rd_valid;
  wire [ CH_W-1:0] pipe_rd_ch;

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // A pipe with forwarding takes any read pattern. A pipe without it relies on the input rule,
  // taken here as an assumption on the slots that leave the ingress: no two accepted beats in
  // consecutive cycles share a channel. The slots reach the read port after a fixed latency,
  // and a write-back is for the channel read in the cycle before.
  generate
    if (FORWARD != 0) begin : g_any_reads
      assign pipe_rd_valid = rd_valid;
      assign pipe_rd_ch    = rd_ch;
    end else begin : g_rule_reads
      reg [SLOT_DELAY-1:0] delay_valid;
      reg [      CH_W-1:0] delay_ch    [0:SLOT_DELAY-1];
      reg                  slot_prev_valid;
      reg [      CH_W-1:0] slot_prev_ch;
      reg                  read_prev_valid;
      reg [      CH_W-1:0] read_prev_ch;
      integer              stage;

      always @(posedge clk) begin
        if (!rst_n) begin
          delay_valid     <= {SLOT_DELAY{1'b0}};
          slot_prev_valid <= 1'b0;
          read_prev_valid <= 1'b0;
        end else begin
          delay_valid     <= {delay_valid[SLOT_DELAY-2:0], slot_valid};
          slot_prev_valid <= slot_valid;
          read_prev_valid <= pipe_rd_valid;
        end
        delay_ch[0] <= slot_ch;
        for (stage = 1; stage < SLOT_DELAY; stage = stage + 1) begin
          delay_ch[stage] <= delay_ch[stage-1];
        end
        slot_prev_ch <= slot_ch;
        read_prev_ch <= pipe_rd_ch;
      end

      assign pipe_rd_valid = delay_valid[SLOT_DELAY-1];
      assign pipe_rd_ch    = delay_ch[SLOT_DELAY-1];

      always @(*) begin
        if (slot_valid) assume (slot_ch < NUM_CH);
        if (slot_valid && slot_prev_valid) assume (slot_ch != slot_prev_ch);
        if (wr_valid) assume (read_prev_valid && (wr_ch == read_prev_ch));
      end

      // State the spacing inside the latency too, which the induction step needs
      always @(*) begin
        if (started && rst_n) begin
          if (slot_valid && delay_valid[0]) assert (slot_ch != delay_ch[0]);
          for (stage = 1; stage < SLOT_DELAY; stage = stage + 1) begin
            if (delay_valid[stage] && delay_valid[stage-1]) begin
              assert (delay_ch[stage] != delay_ch[stage-1]);
            end
          end
          if (pipe_rd_valid && read_prev_valid) assert (pipe_rd_ch != read_prev_ch);
        end
      end
    end
  endgenerate

  ipk_ctx_pipe #(
      .WIDTH      (WIDTH),
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .RESET_VALUE(RESET_VALUE),
      .FORWARD    (FORWARD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (pipe_rd_valid),
      .rd_ch        (pipe_rd_ch),
      .rd_data      (rd_data),
      .rd_fresh     (rd_fresh),
      .wr_valid     (wr_valid),
      .wr_ch        (wr_ch),
      .wr_data      (wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Keep channels in range, as the ingress does
  always @(*) begin
    if (pipe_rd_valid) assume (pipe_rd_ch < NUM_CH);
    if (wr_valid) assume (wr_ch < NUM_CH);
    if (restart_valid) assume (restart_ch < NUM_CH);
  end

  // Pick one arbitrary channel to watch
  reg [CH_W-1:0] watch_ch;

  always @(posedge clk) begin
    watch_ch <= watch_ch;
  end

  always @(*) begin
    assume (watch_ch < NUM_CH);
  end

  // Shadow the watched channel
  reg [WIDTH-1:0] watch_data;
  reg             watch_fresh;
  wire            watch_write = wr_valid && (wr_ch == watch_ch);
  wire            watch_restart = restart_valid && (restart_ch == watch_ch);

  always @(posedge clk) begin
    if (watch_write) watch_data <= wr_data;
    if (!rst_n || watch_restart) begin
      watch_fresh <= 1'b1;
    end else if (watch_write) begin
      watch_fresh <= 1'b0;
    end
  end

  // Expect the answer to a read of the watched channel one cycle later
  wire             watch_read = pipe_rd_valid && (pipe_rd_ch == watch_ch);
  wire             expect_fresh = !rst_n || watch_restart || (!watch_write && watch_fresh);
  wire [WIDTH-1:0] expect_data = expect_fresh ? RESET_VALUE : watch_write ? wr_data : watch_data;
  reg              check_valid;
  reg              check_fresh;
  reg  [WIDTH-1:0] check_data;

  always @(posedge clk) begin
    check_valid <= watch_read;
    check_fresh <= expect_fresh;
    check_data  <= expect_data;
  end

  always @(*) begin
    if (started && check_valid) begin
      assert (rd_fresh == check_fresh);
      assert (rd_data == check_data);
    end
  end

  // Tie the stored word of the watched channel to the shadow
  wire [WIDTH-1:0] stored;

  generate
    if (USE_FLOPS != 0) begin : g_flops
      assign stored = u_dut.u_ram.g_flops.mem[watch_ch[IDX_W-1:0]];
    end else begin : g_macros
      genvar col;
      wire [COLS*TILE_W-1:0] stored_wide;
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        assign stored_wide[col*TILE_W+:TILE_W] =
            u_dut.u_ram.g_macros.g_row[0].g_col[col].g_tile64.u_tile.mem[watch_ch[IDX_W-1:0]];
      end
      assign stored = stored_wide[WIDTH-1:0];
    end
  endgenerate

  always @(*) begin
    if (started) begin
      assert (u_dut.fresh_reg[watch_ch[IDX_W-1:0]] == watch_fresh);
      if (!watch_fresh) assert (stored == watch_data);
    end
  end

  generate
    if (FORWARD != 0) begin : g_forward_check
      always @(*) begin
        if (started && u_dut.g_forward.fwd_valid_reg &&
            (u_dut.g_forward.fwd_ch_reg == watch_ch)) begin
          assert (u_dut.g_forward.fwd_data_reg == watch_data);
        end
      end
    end
  endgenerate

  // Reach the write-back distances the units use
  reg [2:0] read_history;
  reg [2:0] write_history;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_history  <= 3'b000;
      write_history <= 3'b000;
    end else begin
      read_history  <= {read_history[1:0], watch_read};
      write_history <= {write_history[1:0], watch_write};
    end
  end

  always @(*) begin
    if (started && check_valid) begin
      cover (!check_fresh && read_history[2] && write_history[1] && !write_history[0]);
    end
  end

  // Only forwarding meets a write-back in the cycle of the read. Without it, reach a read two
  // cycles after the last one that returns its written word.
  generate
    if (FORWARD != 0) begin : g_forward_cover
      always @(*) begin
        if (started && check_valid) begin
          cover (!check_fresh && read_history[2] && write_history[0]);
          cover (!check_fresh && write_history[0] && (check_data != RESET_VALUE));
        end
      end
    end else begin : g_rule_cover
      always @(*) begin
        if (started && check_valid) begin
          cover (!check_fresh && read_history[2] && write_history[1] && (check_data != RESET_VALUE));
        end
      end
    end
  endgenerate

endmodule
