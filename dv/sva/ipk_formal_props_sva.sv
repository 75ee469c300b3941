// Isolation, ordering, drop count and progress checkers

module ipk_ctx_isolation_sva #(
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_valid,
    input logic [  CH_W-1:0] wr_ch,
    input logic              restart_valid,
    input logic [  CH_W-1:0] restart_ch,
    input logic [NUM_CH-1:0] fresh
);

  default clocking cb @(posedge clk);
  endclocking

  // Only a write or restart of a channel moves its fresh flag
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_fresh_isolated :
    assert property (rst_n && !(wr_valid && wr_ch == ch) && !(restart_valid && restart_ch == ch)
                     |=> fresh[ch] == $past(fresh[ch]))
    else $error("ctx_pipe: fresh flag of channel %0d moved by another channel", ch);
  end

endmodule

bind ipk_ctx_pipe ipk_ctx_isolation_sva #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W)
) u_ctx_isolation_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_valid     (wr_valid),
    .wr_ch        (wr_ch),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch),
    .fresh        (fresh_reg)
);

module ipk_mailbox_isolation_sva #(
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              post_valid,
    input logic [  CH_W-1:0] post_ch,
    input logic              take_valid,
    input logic [  CH_W-1:0] take_ch,
    input logic              restart_valid,
    input logic [  CH_W-1:0] restart_ch,
    input logic [NUM_CH-1:0] full
);

  default clocking cb @(posedge clk);
  endclocking

  // Only a post, take or restart of a channel moves its full flag
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_full_isolated :
    assert property (rst_n && !(post_valid && post_ch == ch) && !(take_valid && take_ch == ch) &&
                     !(restart_valid && restart_ch == ch) |=> full[ch] == $past(full[ch]))
    else $error("mailbox: full flag of channel %0d moved by another channel", ch);
  end

endmodule

bind ipk_mailbox ipk_mailbox_isolation_sva #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W)
) u_mailbox_isolation_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .post_valid   (post_valid),
    .post_ch      (post_ch),
    .take_valid   (take_valid),
    .take_ch      (take_ch),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch),
    .full         (full_reg)
);

module ipk_ram_isolation_sva #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_mask,
    input logic [ WIDTH-1:0] wr_data
);

  default clocking cb @(posedge clk);
  endclocking

  // Shadow the last write to every bit of every address
  logic [WIDTH-1:0] last_data [DEPTH];
  logic [WIDTH-1:0] written   [DEPTH];
  logic             check_valid;
  logic [WIDTH-1:0] check_data;
  logic [WIDTH-1:0] check_bits;

  // Start with nothing written and no check pending, whatever the initial state
  initial begin
    for (int addr = 0; addr < DEPTH; addr++) written[addr] = '0;
    check_valid = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      last_data[wr_addr] <= (last_data[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      written[wr_addr]   <= written[wr_addr] | wr_mask;
    end
    check_valid <= rd_en && !(wr_en && wr_addr == rd_addr);
    check_data  <= last_data[rd_addr];
    check_bits  <= written[rd_addr];
  end

  // A read returns the last write to each bit of its own address, whatever else was written
  a_word_isolated :
  assert property (check_valid |-> ((rd_data ^ check_data) & check_bits) == '0)
  else $error("ram: read %h, last write to the address was %h", rd_data, check_data);

endmodule

bind ipk_ram_1r1w ipk_ram_isolation_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_isolation_sva (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_mask(wr_mask),
    .wr_data(wr_data)
);

module ipk_output_order_sva #(
    parameter integer NUM_CH = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic [23:0] m_axis_tdata,
    input logic [9:0] m_axis_tuser,
    input logic [21:0] in_entry,
    input logic       in_current,
    input logic [5:0] in_ch,
    input logic       wr_en,
    input logic [3:0] wr_ptr   [NUM_CH],
    input logic [3:0] rd_ptr   [NUM_CH],
    input logic [NUM_CH-1:0] full,
    input logic       issue,
    input logic [5:0] grant,
    input logic       rd_valid,
    input logic       rd_kill,
    input logic [5:0] rd_ch,
    input logic       queue_push,
    input logic [1:0] queue_head,
    input logic [1:0] queue_tail,
    input logic [2:0] queue_fill,
    input logic [3:0] queue_kill,
    input logic [5:0] queue_ch [4],
    input logic       restart_valid,
    input logic [5:0] restart_ch,
    input logic       drop_symbol_valid,
    input logic [5:0] drop_symbol_ch,
    input logic       drop_flush_valid,
    input logic [5:0] drop_flush_ch,
    input logic [4:0] drop_flush_count
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer FIFO_DEPTH = 16;
  localparam integer BOUND = FIFO_DEPTH * NUM_CH + 2;

  logic [NUM_CH-1:0][4:0] count;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      count[ch] = full[ch] ? 5'd16 : {1'b0, 4'(wr_ptr[ch] - rd_ptr[ch])};
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Number every written symbol and stamp its write cycle
  longint unsigned cycle;
  longint unsigned ready_since;
  int unsigned     next_seq   [NUM_CH];
  int unsigned     last_out   [NUM_CH];
  logic            any_out    [NUM_CH];
  int unsigned     fifo_seq   [NUM_CH*FIFO_DEPTH];
  logic [21:0]     fifo_entry [NUM_CH*FIFO_DEPTH];
  logic [21:0]     flight_entry;
  logic [21:0]     queue_entry[4];
  longint unsigned fifo_stamp [NUM_CH*FIFO_DEPTH];
  int unsigned     flight_seq;
  longint unsigned flight_stamp;
  int unsigned     queue_seq  [4];
  longint unsigned queue_stamp[4];
  int              balance    [NUM_CH];
  int              held       [NUM_CH];

  wire [IDX_W-1:0] wr_index = in_ch[IDX_W-1:0];
  wire [IDX_W-1:0] rd_index = grant[IDX_W-1:0];
  wire [5:0] out_ch = m_axis_tuser[5:0];
  wire beat = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || !m_axis_tready) ready_since <= cycle + 1;
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        balance[ch] <= 0;
        any_out[ch] <= 1'b0;
      end
    end else begin
      if (wr_en) begin
        fifo_seq[{wr_index, wr_ptr[wr_index]}]   <= next_seq[wr_index];
        fifo_entry[{wr_index, wr_ptr[wr_index]}] <= in_entry;
        fifo_stamp[{wr_index, wr_ptr[wr_index]}] <= cycle;
        next_seq[wr_index]                      <= next_seq[wr_index] + 1;
      end
      if (issue) begin
        flight_seq   <= fifo_seq[{rd_index, rd_ptr[rd_index]}];
        flight_entry <= fifo_entry[{rd_index, rd_ptr[rd_index]}];
        flight_stamp <= fifo_stamp[{rd_index, rd_ptr[rd_index]}];
      end
      if (queue_push) begin
        queue_seq[queue_tail]   <= flight_seq;
        queue_entry[queue_tail] <= flight_entry;
        queue_stamp[queue_tail] <= flight_stamp;
      end
      if (beat) begin
        last_out[out_ch[IDX_W-1:0]] <= queue_seq[queue_head];
        any_out[out_ch[IDX_W-1:0]]  <= 1'b1;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        balance[ch] <= balance[ch] + int'(in_current && in_ch == ch) - int'(beat && out_ch == ch) -
            int'(drop_symbol_valid && drop_symbol_ch == ch) -
            ((drop_flush_valid && drop_flush_ch == ch) ? int'(drop_flush_count) : 0);
      end
    end
  end

  initial begin
    cycle = 0;
    ready_since = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      next_seq[ch] = 0;
      last_out[ch] = 0;
    end
  end

  // Count what each channel still holds in the FIFO, read, queue and drop events
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      held[ch] = int'(count[ch]);
      if (rd_valid && !rd_kill && rd_ch == ch) held[ch]++;
      if (drop_symbol_valid && drop_symbol_ch == ch) held[ch]++;
      if (drop_flush_valid && drop_flush_ch == ch) held[ch] += int'(drop_flush_count);
      for (int slot = 0; slot < 4; slot++) begin
        if (3'(2'(slot - queue_head)) < queue_fill && !queue_kill[slot] && queue_ch[slot] == ch)
          held[ch]++;
      end
    end
  end

  // Beats of a channel leave in write order, each once
  a_order :
  assert property (beat && any_out[out_ch[IDX_W-1:0]] |-> queue_seq[queue_head] > last_out[out_ch[IDX_W-1:0]])
  else $error("output: channel %0d beat %0d after %0d", out_ch, queue_seq[queue_head],
              last_out[out_ch[IDX_W-1:0]]);

  // A beat carries the symbol that its sequence number was given to
  a_entry :
  assert property (beat |-> {m_axis_tuser[9:6], m_axis_tdata[17:0]} == queue_entry[queue_head])
  else $error("output: channel %0d beat %0d carries the wrong symbol", out_ch, queue_seq[queue_head]);

  // Every accepted symbol is delivered, counted as dropped or still held
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_counted :
    assert property (balance[ch] == held[ch])
    else $error("output: channel %0d accepted minus delivered and dropped %0d, held %0d", ch,
                balance[ch], held[ch]);
  end

  // With TREADY held high, a written symbol leaves within the bound
  a_progress :
  assert property (beat && ready_since <= queue_stamp[queue_head] |->
                   cycle - queue_stamp[queue_head] <= BOUND)
  else $error("output: channel %0d symbol took %0d cycles", out_ch, cycle - queue_stamp[queue_head]);

endmodule

bind ipk_output ipk_output_order_sva #(
    .NUM_CH(NUM_CH)
) u_output_order_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tuser     (m_axis_tuser),
    .in_entry         (in_entry_reg),
    .in_current       (in_current),
    .in_ch            (in_ch_reg),
    .wr_en            (wr_en),
    .wr_ptr           (wr_ptr_reg),
    .rd_ptr           (rd_ptr_reg),
    .full             (full_reg),
    .issue            (issue),
    .grant            ({{(6 - IDX_W) {1'b0}}, grant}),
    .rd_valid         (rd_valid_reg),
    .rd_kill          (rd_kill_reg),
    .rd_ch            (rd_ch_reg),
    .queue_push       (queue_push),
    .queue_head       (queue_head_reg),
    .queue_tail       (queue_tail_reg),
    .queue_fill       (queue_fill_reg),
    .queue_kill       (queue_kill_reg),
    .queue_ch         (queue_ch_reg),
    .restart_valid    (restart_valid),
    .restart_ch       (restart_ch),
    .drop_symbol_valid(drop_symbol_valid),
    .drop_symbol_ch   (drop_symbol_ch),
    .drop_flush_valid (drop_flush_valid),
    .drop_flush_ch    (drop_flush_ch),
    .drop_flush_count (drop_flush_count)
);
