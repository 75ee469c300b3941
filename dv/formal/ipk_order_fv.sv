// Output ordering and counted drops proof

module ipk_order_fv #(
    parameter integer NUM_CH      = 4,
    parameter integer RESTART_GAP = 17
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
    input wire        m_axis_tready
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam [1:0] TAG_NONE = 2'b00;
  localparam [1:0] TAG_FIRST = 2'b01;
  localparam [1:0] TAG_SECOND = 2'b10;
  localparam integer BALANCE_W = 8;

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

  // Tag two symbols of the watched channel, the first ahead of the second
  wire [1:0] s_dm_tag = s_dm_llr[1:0];
  reg        first_sent;
  reg        second_sent;

  always @(*) begin
    if (s_dm_valid && (s_dm_ch != watch_ch)) assume (s_dm_tag == TAG_NONE);
    if (s_dm_valid) assume (s_dm_tag != 2'b11);
    if (s_dm_valid && (s_dm_tag == TAG_FIRST)) assume (!first_sent);
    if (s_dm_valid && (s_dm_tag == TAG_SECOND)) assume (first_sent && !second_sent);
  end

  always @(posedge clk) begin
    if (!started) begin
      first_sent  <= 1'b0;
      second_sent <= 1'b0;
    end else begin
      if (s_dm_valid && (s_dm_tag == TAG_FIRST)) first_sent <= 1'b1;
      if (s_dm_valid && (s_dm_tag == TAG_SECOND)) second_sent <= 1'b1;
    end
  end

  // Follow each symbol to the accept stage
  reg       in_valid;
  reg [5:0] in_ch;
  reg       in_epoch;
  reg [1:0] in_tag;

  always @(posedge clk) begin
    in_valid <= rst_n && s_dm_valid;
    in_ch    <= s_dm_ch;
    in_epoch <= s_dm_epoch;
    in_tag   <= s_dm_tag;
  end

  wire watch_accept = in_valid && (in_ch == watch_ch) && (in_epoch == epoch_vec[watch_index]);
  wire watch_restart = restart_valid && (restart_ch == watch_ch);
  wire beat = m_axis_tvalid && m_axis_tready;
  wire [1:0] beat_tag = m_axis_tdata[1:0];
  wire beat_watch = beat && (m_axis_tuser[5:0] == watch_ch);
  wire watch_drop = drop_symbol_valid && (drop_symbol_ch == watch_ch);
  wire watch_flush = drop_flush_valid && (drop_flush_ch == watch_ch);

  // Follow each tagged symbol through the FIFO, the read in flight and the queue
  localparam [1:0] AT_NONE = 2'd0;
  localparam [1:0] AT_FIFO = 2'd1;
  localparam [1:0] AT_FLIGHT = 2'd2;
  localparam [1:0] AT_QUEUE = 2'd3;

  wire [3:0] watch_rd_ptr = u_env.u_dut.rd_ptr_reg[watch_index];
  wire [3:0] watch_wr_ptr = u_env.u_dut.wr_ptr_reg[watch_index];
  wire [4:0] watch_count = u_env.u_dut.full_reg[watch_index] ? 5'd16 :
      {1'b0, 4'(watch_wr_ptr - watch_rd_ptr)};
  wire       watch_issue = u_env.u_dut.issue && (u_env.u_dut.grant == watch_index);
  wire [1:0] head = u_env.u_dut.queue_head_reg;

  reg  [1:0] first_at;
  reg  [3:0] first_ptr;
  reg  [1:0] first_slot;
  reg  [1:0] second_at;
  reg  [3:0] second_ptr;
  reg  [1:0] second_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_at  <= AT_NONE;
      second_at <= AT_NONE;
    end else begin
      case (first_at)
        AT_NONE: begin
          if (u_env.u_dut.wr_en && (in_tag == TAG_FIRST)) begin
            first_at  <= AT_FIFO;
            first_ptr <= watch_wr_ptr;
          end
        end
        AT_FIFO: begin
          if (watch_restart) first_at <= AT_NONE;
          else if (watch_issue && (watch_rd_ptr == first_ptr)) first_at <= AT_FLIGHT;
        end
        AT_FLIGHT: begin
          if (watch_restart) begin
            first_at <= AT_NONE;
          end else begin
            first_at   <= AT_QUEUE;
            first_slot <= u_env.u_dut.queue_tail_reg;
          end
        end
        default: begin
          if (beat && (head == first_slot)) first_at <= AT_NONE;
          else if (watch_restart && !(m_axis_tvalid && (head == first_slot))) first_at <= AT_NONE;
        end
      endcase
      case (second_at)
        AT_NONE: begin
          if (u_env.u_dut.wr_en && (in_tag == TAG_SECOND)) begin
            second_at  <= AT_FIFO;
            second_ptr <= watch_wr_ptr;
          end
        end
        AT_FIFO: begin
          if (watch_restart) second_at <= AT_NONE;
          else if (watch_issue && (watch_rd_ptr == second_ptr)) second_at <= AT_FLIGHT;
        end
        AT_FLIGHT: begin
          if (watch_restart) begin
            second_at <= AT_NONE;
          end else begin
            second_at   <= AT_QUEUE;
            second_slot <= u_env.u_dut.queue_tail_reg;
          end
        end
        default: begin
          if (beat && (head == second_slot)) second_at <= AT_NONE;
          else if (watch_restart && !(m_axis_tvalid && (head == second_slot))) second_at <= AT_NONE;
        end
      endcase
    end
  end

  // Check that tagged beats of the watched channel leave once and in order
`ifdef CHECK_ORDER
  always @(*) begin
    if (started && beat_watch) begin
      if (beat_tag == TAG_FIRST) assert ((first_at == AT_QUEUE) && (head == first_slot));
      if (beat_tag == TAG_SECOND) begin
        assert ((second_at == AT_QUEUE) && (head == second_slot));
        assert (first_at == AT_NONE);
      end
    end
  end
`endif

  // Hold the FIFO and queue pointers consistent
  integer index;

  always @(*) begin
    if (started && rst_n) begin
      for (index = 0; index < NUM_CH; index = index + 1) begin
        if (u_env.u_dut.full_reg[index]) begin
          assert (u_env.u_dut.wr_ptr_reg[index] == u_env.u_dut.rd_ptr_reg[index]);
        end
      end
      assert (u_env.u_dut.queue_fill_reg <= 3'd4);
      assert (({1'b0, u_env.u_dut.queue_fill_reg} + {3'b000, u_env.u_dut.rd_valid_reg}) <= 4'd4);
      assert (2'(u_env.u_dut.queue_tail_reg - head) == u_env.u_dut.queue_fill_reg[1:0]);
      if (drop_flush_valid) assert (drop_flush_count <= 5'd20);
      for (index = 0; index < 4; index = index + 1) begin
        if ({1'b0, 2'(index[1:0] - head)} < u_env.u_dut.queue_fill_reg) begin
          assert (u_env.u_dut.queue_ch_reg[index] < NUM_CH);
        end
      end
      assert (u_env.u_dut.in_valid_reg == in_valid);
      assert (u_env.u_dut.in_ch_reg == in_ch);
      assert (u_env.u_dut.in_epoch_reg == in_epoch);
      assert (u_env.u_dut.in_entry_reg[1:0] == in_tag);
      if (in_valid) assert (in_ch < NUM_CH);
      if (u_env.u_dut.rd_valid_reg) assert (u_env.u_dut.rd_ch_reg < NUM_CH);
      if (restart_valid) begin
        assert (apply_gap == RESTART_GAP[4:0] - 5'd1);
        assert (restart_ch < NUM_CH);
        if (in_valid && (in_ch == restart_ch)) assert (in_epoch != epoch_vec[in_ch[IDX_W-1:0]]);
      end
    end
  end

  // Send the tags in order
  always @(*) begin
    if (started && second_sent) assert (first_sent);
  end

`ifdef CHECK_ORDER
  // Place each tagged symbol exactly where the ghost says
  wire [1:0] flight_tag = u_env.u_dut.rd_entry[1:0];
  wire       flight_watch = u_env.u_dut.rd_valid_reg && !u_env.u_dut.rd_kill_reg && (u_env.u_dut.rd_ch_reg == watch_ch);
  reg  [1:0] word_tag;
  reg        word_live;
  wire [1:0] fifo_tag  [0:15];

  // Read the watched channel's FIFO words from the flop array or the single tile
  genvar word;
  generate
    for (word = 0; word < 16; word = word + 1) begin : g_word
      if (NUM_CH * 16 * 22 <= 1024) begin : g_flops
        assign fifo_tag[word] = u_env.u_dut.u_fifo_ram.g_flops.mem[{watch_index, word[3:0]}][1:0];
      end else begin : g_macros
        assign fifo_tag[word] =
            u_env.u_dut.u_fifo_ram.g_macros.g_row[0].g_col[0].g_tile64.u_tile.mem[{watch_index, word[3:0]}][1:0];
      end
    end
  endgenerate
  reg        slot_live;

  always @(*) begin
    word_tag  = TAG_NONE;
    word_live = 1'b0;
    slot_live = 1'b0;
    if (started && rst_n) begin
      if (!first_sent) assert (first_at == AT_NONE);
      if (!second_sent) assert (second_at == AT_NONE);
      if (in_valid && (in_tag == TAG_FIRST)) assert ((first_at == AT_NONE) && !second_sent);
      if (in_valid && (in_tag == TAG_SECOND)) assert (second_at == AT_NONE);
      if (in_valid && (in_tag != TAG_NONE)) assert (in_ch == watch_ch);

      if (first_at == AT_FIFO) assert ({1'b0, 4'(first_ptr - watch_rd_ptr)} < watch_count);
      if (second_at == AT_FIFO) assert ({1'b0, 4'(second_ptr - watch_rd_ptr)} < watch_count);
      for (index = 0; index < 16; index = index + 1) begin
        word_tag  = fifo_tag[index];
        word_live = {1'b0, 4'(index[3:0] - watch_rd_ptr)} < watch_count;
        if ((first_at == AT_FIFO) && (first_ptr == index[3:0])) assert (word_tag == TAG_FIRST);
        else if ((second_at == AT_FIFO) && (second_ptr == index[3:0])) assert (word_tag == TAG_SECOND);
        else if (word_live) assert (word_tag == TAG_NONE);
      end

      if (first_at == AT_FLIGHT) assert (flight_watch && (flight_tag == TAG_FIRST));
      else if (second_at == AT_FLIGHT) assert (flight_watch && (flight_tag == TAG_SECOND));
      else if (flight_watch) assert (flight_tag == TAG_NONE);

      for (index = 0; index < 4; index = index + 1) begin
        word_tag  = u_env.u_dut.queue_entry_reg[index][1:0];
        slot_live = ({1'b0, 2'(index[1:0] - head)} < u_env.u_dut.queue_fill_reg) &&
            !u_env.u_dut.queue_kill_reg[index] && (u_env.u_dut.queue_ch_reg[index] == watch_ch);
        if ((first_at == AT_QUEUE) && (first_slot == index[1:0])) begin
          assert (slot_live && (word_tag == TAG_FIRST));
        end else if ((second_at == AT_QUEUE) && (second_slot == index[1:0])) begin
          assert (slot_live && (word_tag == TAG_SECOND));
        end else if (slot_live) begin
          assert (word_tag == TAG_NONE);
        end
      end

      if ((first_at != AT_NONE) && (second_at != AT_NONE)) begin
        assert (first_at >= second_at);
        assert (!((first_at == AT_FLIGHT) && (second_at == AT_FLIGHT)));
        if ((first_at == AT_FIFO) && (second_at == AT_FIFO)) begin
          assert (4'(first_ptr - watch_rd_ptr) < 4'(second_ptr - watch_rd_ptr));
        end
        if ((first_at == AT_QUEUE) && (second_at == AT_QUEUE)) begin
          assert (2'(first_slot - head) < 2'(second_slot - head));
        end
      end
    end
  end

`endif

  // Count symbols of the watched channel still held in the unit
  reg [BALANCE_W-1:0] balance;
  reg [BALANCE_W-1:0] held;
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      balance <= {BALANCE_W{1'b0}};
    end else begin
      balance <= balance + {{(BALANCE_W - 1) {1'b0}}, watch_accept} -
          {{(BALANCE_W - 1) {1'b0}}, beat_watch} - {{(BALANCE_W - 1) {1'b0}}, watch_drop} -
          (watch_flush ? {3'b000, drop_flush_count} : {BALANCE_W{1'b0}});
    end
  end

  always @(*) begin
    held = {3'b000, watch_count};
    if (u_env.u_dut.rd_valid_reg && !u_env.u_dut.rd_kill_reg && (u_env.u_dut.rd_ch_reg == watch_ch)) begin
      held = held + 1'b1;
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (({1'b0, 2'(slot[1:0] - u_env.u_dut.queue_head_reg)} < u_env.u_dut.queue_fill_reg) &&
          !u_env.u_dut.queue_kill_reg[slot] && (u_env.u_dut.queue_ch_reg[slot] == watch_ch)) begin
        held = held + 1'b1;
      end
    end
    if (watch_drop) held = held + 1'b1;
    if (watch_flush) held = held + {3'b000, drop_flush_count};
  end

  // Check that every accepted symbol is delivered, counted as dropped or still held
`ifdef CHECK_COUNT
  always @(*) begin
    if (started && rst_n) assert (balance == held);
  end
`endif

endmodule
