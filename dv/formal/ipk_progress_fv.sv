// Output progress bound proof

module ipk_progress_fv #(
    parameter integer NUM_CH      = 4,
    parameter integer RESTART_GAP = 17,
    parameter integer FIFO_DEPTH  = 16
) (
    input wire        clk,
    input wire        rst_n,
    input wire        apply_valid,
    input wire [ 5:0] apply_ch,
    input wire        s_dm_valid,
    input wire [ 5:0] s_dm_ch,
    input wire        s_dm_epoch,
    input wire [17:0] s_dm_llr,
    input wire [ 1:0] s_dm_mod,
    input wire        s_dm_sof,
    input wire        s_dm_slip,
    input wire        pick
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer BOUND = FIFO_DEPTH * NUM_CH + 2;
  localparam integer AGE_W = 8;

  wire              m_axis_tready = 1'b1;
  wire              started;
  wire [NUM_CH-1:0] epoch_vec;
  wire              restart_valid;
  wire [       5:0] restart_ch;
  wire [       4:0] apply_gap;
  wire [       5:0] watch_ch;
  wire              m_axis_tvalid;
  wire [      23:0] m_axis_tdata;
  wire [       9:0] m_axis_tuser;
  wire              out_symbol;
  wire              drop_symbol_valid;
  wire [       5:0] drop_symbol_ch;
  wire              drop_frame_valid;
  wire [       5:0] drop_frame_ch;
  wire              drop_flush_valid;
  wire [       5:0] drop_flush_ch;
  wire [       4:0] drop_flush_count;
  wire [IDX_W-1:0] watch_index = watch_ch[IDX_W-1:0];

  ipk_output_env_fv #(
      .NUM_CH     (NUM_CH),
      .RESTART_GAP(RESTART_GAP)
  ) u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .apply_valid      (apply_valid),
      .apply_ch         (apply_ch),
      .s_dm_valid       (s_dm_valid),
      .s_dm_ch          (s_dm_ch),
      .s_dm_epoch       (s_dm_epoch),
      .s_dm_llr         (s_dm_llr),
      .s_dm_mod         (s_dm_mod),
      .s_dm_sof         (s_dm_sof),
      .s_dm_slip        (s_dm_slip),
      .m_axis_tready    (m_axis_tready),
      .started          (started),
      .epoch_vec        (epoch_vec),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .apply_gap        (apply_gap),
      .watch_ch         (watch_ch),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .out_symbol       (out_symbol),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_frame_ch    (drop_frame_ch),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count)
  );

  // Follow one written symbol of the watched channel, picked freely
  localparam [1:0] AT_NONE = 2'd0;
  localparam [1:0] AT_FIFO = 2'd1;
  localparam [1:0] AT_FLIGHT = 2'd2;
  localparam [1:0] AT_QUEUE = 2'd3;

  wire [      3:0] watch_rd_ptr = u_env.u_dut.rd_ptr_reg[watch_index];
  wire [      3:0] watch_wr_ptr = u_env.u_dut.wr_ptr_reg[watch_index];
  wire [      4:0] watch_count = u_env.u_dut.full_reg[watch_index] ? 5'd16 :
      {1'b0, 4'(watch_wr_ptr - watch_rd_ptr)};
  wire             watch_issue = u_env.u_dut.issue && (u_env.u_dut.grant == watch_index);
  wire             watch_restart = restart_valid && (restart_ch == watch_ch);
  wire             watch_write = u_env.u_dut.wr_en && (u_env.u_dut.in_ch_reg == watch_ch);
  wire [      1:0] head = u_env.u_dut.queue_head_reg;
  wire             beat = m_axis_tvalid && m_axis_tready;
  reg  [      1:0] symbol_at;
  reg  [      3:0] symbol_ptr;
  reg  [      1:0] symbol_slot;
  reg  [AGE_W-1:0] age;

  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_at <= AT_NONE;
      age       <= {AGE_W{1'b0}};
    end else begin
      age <= age + 1'b1;
      case (symbol_at)
        AT_NONE: begin
          if (watch_write && pick) begin
            symbol_at  <= AT_FIFO;
            symbol_ptr <= watch_wr_ptr;
            age        <= {{(AGE_W - 1) {1'b0}}, 1'b1};
          end
        end
        AT_FIFO: begin
          if (watch_restart) symbol_at <= AT_NONE;
          else if (watch_issue && (watch_rd_ptr == symbol_ptr)) symbol_at <= AT_FLIGHT;
        end
        AT_FLIGHT: begin
          if (watch_restart) begin
            symbol_at <= AT_NONE;
          end else begin
            symbol_at   <= AT_QUEUE;
            symbol_slot <= u_env.u_dut.queue_tail_reg;
          end
        end
        default: begin
          if (beat && (head == symbol_slot)) symbol_at <= AT_NONE;
          else if (watch_restart && !(m_axis_tvalid && (head == symbol_slot))) symbol_at <= AT_NONE;
        end
      endcase
    end
  end

  // Check the bound on the symbol's time from write to handshake
  always @(*) begin
    if (started && rst_n && (symbol_at != AT_NONE)) assert (age <= BOUND);
  end

  // Count cycles that the watched channel waits for a grant
  reg [2:0] wait_cycles;
  wire [IDX_W-1:0] turn_gap = watch_index - u_env.u_dut.last_grant_reg;
  wire [3:0] distance = (turn_gap == {IDX_W{1'b0}}) ? NUM_CH[3:0] : {{(4 - IDX_W) {1'b0}}, turn_gap};

  always @(posedge clk) begin
    if (!rst_n || watch_issue || watch_restart || (watch_count == 5'd0)) begin
      wait_cycles <= 3'd0;
    end else begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // Hold the pointers, the queue and the round robin consistent
  integer index;
  wire [3:0] symbol_depth = 4'(symbol_ptr - watch_rd_ptr);

  always @(*) begin
    if (started && rst_n) begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        if (u_env.u_dut.full_reg[index]) begin
          assert (u_env.u_dut.wr_ptr_reg[index] == u_env.u_dut.rd_ptr_reg[index]);
        end
      end
      assert (u_env.u_dut.queue_fill_reg <= 3'd1);
      assert (2'(u_env.u_dut.queue_tail_reg - head) == u_env.u_dut.queue_fill_reg[1:0]);
      assert (u_env.u_dut.last_grant_reg < NUM_CH);
      if (u_env.u_dut.rd_valid_reg) assert (u_env.u_dut.rd_ch_reg < NUM_CH);
      if (u_env.u_dut.in_valid_reg) assert (u_env.u_dut.in_ch_reg < NUM_CH);
      if (watch_count == 5'd0) assert (wait_cycles == 3'd0);
      else assert ({1'b0, wait_cycles} + distance <= NUM_CH[3:0]);
      if (restart_valid) begin
        assert (restart_ch < NUM_CH);
        if (u_env.u_dut.in_valid_reg && (u_env.u_dut.in_ch_reg == restart_ch)) begin
          assert (u_env.u_dut.in_epoch_reg != epoch_vec[u_env.u_dut.in_ch_reg[IDX_W-1:0]]);
        end
      end
      if (symbol_at == AT_FIFO) begin
        assert ({1'b0, symbol_depth} < watch_count);
        assert ((age + 4 * symbol_depth) <= (4 * (FIFO_DEPTH - 1) + 1 + wait_cycles));
      end
      if (symbol_at == AT_FLIGHT) begin
        assert (u_env.u_dut.rd_valid_reg && !u_env.u_dut.rd_kill_reg && (u_env.u_dut.rd_ch_reg == watch_ch));
        assert (age <= BOUND - 1);
      end
      if (symbol_at == AT_QUEUE) begin
        assert ((head == symbol_slot) && (u_env.u_dut.queue_fill_reg == 3'd1));
        assert (!u_env.u_dut.queue_kill_reg[symbol_slot] && (u_env.u_dut.queue_ch_reg[symbol_slot] == watch_ch));
        assert (age <= BOUND);
      end
    end
  end

endmodule
