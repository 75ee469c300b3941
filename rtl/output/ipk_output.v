// Output FIFOs and round-robin arbiter

module ipk_output #(
    parameter integer NUM_CH = 64
) (
    clk,
    rst_n,
    epoch_vec,
    restart_valid,
    restart_ch,
    s_dm_valid,
    s_dm_ch,
    s_dm_epoch,
    s_dm_llr,
    s_dm_mod,
    s_dm_sof,
    s_dm_slip,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    out_symbol,
    drop_symbol_valid,
    drop_symbol_ch,
    drop_frame_valid,
    drop_frame_ch,
    drop_flush_valid,
    drop_flush_ch,
    drop_flush_count
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer FIFO_DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam integer COUNT_W = PTR_W + 1;
  localparam integer LLRS_W = 3 * LLR_W;
  localparam integer ENTRY_W = LLRS_W + 4;
  localparam integer ADDR_W = IDX_W + PTR_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer QUEUE_FILL_W = QUEUE_PTR_W + 1;
  localparam integer FLUSH_W = COUNT_W;
  localparam [QUEUE_FILL_W:0] QUEUE_LIMIT = QUEUE_DEPTH[QUEUE_FILL_W:0];
  localparam [COUNT_W-1:0] COUNT_FULL = FIFO_DEPTH[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire restart_valid;
  input wire [CH_W-1:0] restart_ch;
  input wire s_dm_valid;
  input wire [CH_W-1:0] s_dm_ch;
  input wire s_dm_epoch;
  input wire [LLRS_W-1:0] s_dm_llr;
  input wire [1:0] s_dm_mod;
  input wire s_dm_sof;
  input wire s_dm_slip;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [OUT_DATA_W-1:0] m_axis_tdata;
  output wire [OUT_USER_W-1:0] m_axis_tuser;
  output wire out_symbol;
  output wire drop_symbol_valid;
  output wire [CH_W-1:0] drop_symbol_ch;
  output wire drop_frame_valid;
  output wire [CH_W-1:0] drop_frame_ch;
  output wire drop_flush_valid;
  output wire [CH_W-1:0] drop_flush_ch;
  output wire [FLUSH_W-1:0] drop_flush_count;

  // Per-channel FIFO state
  reg [PTR_W-1:0] wr_ptr_reg[0:NUM_CH-1];
  reg [PTR_W-1:0] rd_ptr_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] full_reg;
  reg [NUM_CH-1:0] discard_reg;
  reg [NUM_CH-1:0] nonempty;

  // Write side
  reg in_valid_reg;
  reg [CH_W-1:0] in_ch_reg;
  reg in_epoch_reg;
  reg [ENTRY_W-1:0] in_entry_reg;
  wire [IDX_W-1:0] in_index;
  wire in_sof;
  wire in_current;
  wire in_restarted;
  wire in_full;
  wire in_discarding;
  wire wr_en;
  wire ovf_symbol;
  wire ovf_frame;

  // Arbiter and read issue
  reg [IDX_W-1:0] last_grant_reg;
  wire [IDX_W-1:0] grant;
  wire grant_found;
  wire issue;
  wire issue_killed;
  reg rd_valid_reg;
  reg [CH_W-1:0] rd_ch_reg;
  reg rd_kill_reg;
  wire [ENTRY_W-1:0] rd_entry;

  // Staging queue; the head is the beat on m_axis
  reg [ENTRY_W-1:0] queue_entry_reg[0:QUEUE_DEPTH-1];
  reg [CH_W-1:0] queue_ch_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_kill_reg;
  reg [QUEUE_PTR_W-1:0] queue_head_reg;
  reg [QUEUE_PTR_W-1:0] queue_tail_reg;
  reg [QUEUE_FILL_W-1:0] queue_fill_reg;
  wire queue_push;
  wire queue_push_kill;
  wire queue_pop;
  wire head_live;
  wire beat_taken;
  reg out_symbol_reg;

  // Restart flush
  wire [IDX_W-1:0] restart_index;
  reg [FLUSH_W-1:0] flush_count;

  assign restart_index = restart_ch[IDX_W-1:0];

  // Register the incoming symbol
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_dm_valid;
    end
  end

  always @(posedge clk) begin
    in_ch_reg    <= s_dm_ch;
    in_epoch_reg <= s_dm_epoch;
    in_entry_reg <= {s_dm_slip, s_dm_sof, s_dm_mod, s_dm_llr};
  end

  // Accept, drop or discard; a restart of the channel wins
  assign in_index = in_ch_reg[IDX_W-1:0];
  assign in_sof = in_entry_reg[LLRS_W+2];
  assign in_current = in_valid_reg && (in_epoch_reg == epoch_vec[in_index]);
  assign in_restarted = restart_valid && (restart_index == in_index);
  assign in_full = full_reg[in_index];
  assign in_discarding = discard_reg[in_index] && !in_sof;
  assign wr_en = in_current && !in_restarted && !in_discarding && !in_full;
  assign ovf_symbol = in_current && !in_restarted && (in_discarding || in_full);
  assign ovf_frame = in_current && !in_restarted && !in_discarding && in_full;

  // Equal pointers mean empty unless the full flag is set
  integer ch;
  always @(*) begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      nonempty[ch] = full_reg[ch] || (wr_ptr_reg[ch] != rd_ptr_reg[ch]);
    end
  end

  // Pick the next non-empty channel after the last grant
  ipk_output_arbiter #(
      .NUM_CH(NUM_CH)
  ) u_arbiter (
      .request(nonempty),
      .last   (last_grant_reg),
      .grant  (grant),
      .found  (grant_found)
  );

  // Issue only with room in the queue for every read in flight
  assign issue = grant_found &&
      (({1'b0, queue_fill_reg} + {{QUEUE_FILL_W{1'b0}}, rd_valid_reg}) < QUEUE_LIMIT);
  assign issue_killed = restart_valid && (restart_index == grant);

  // Update per-channel state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        wr_ptr_reg[ch]  <= {PTR_W{1'b0}};
        rd_ptr_reg[ch]  <= {PTR_W{1'b0}};
        full_reg[ch]    <= 1'b0;
        discard_reg[ch] <= 1'b0;
      end
      last_grant_reg <= {IDX_W{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_index == ch[IDX_W-1:0])) begin
          wr_ptr_reg[ch]  <= {PTR_W{1'b0}};
          rd_ptr_reg[ch]  <= {PTR_W{1'b0}};
          full_reg[ch]    <= 1'b0;
          discard_reg[ch] <= 1'b0;
        end else begin
          if (wr_en && (in_index == ch[IDX_W-1:0])) begin
            wr_ptr_reg[ch] <= wr_ptr_reg[ch] + 1'b1;
          end
          if (issue && (grant == ch[IDX_W-1:0])) begin
            rd_ptr_reg[ch] <= rd_ptr_reg[ch] + 1'b1;
          end
          if (issue && (grant == ch[IDX_W-1:0])) begin
            full_reg[ch] <= 1'b0;
          end else if (wr_en && (in_index == ch[IDX_W-1:0])) begin
            full_reg[ch] <= ((wr_ptr_reg[ch] + 1'b1) == rd_ptr_reg[ch]);
          end
          if (in_current && (in_index == ch[IDX_W-1:0])) begin
            discard_reg[ch] <= ovf_symbol;
          end
        end
      end
      if (issue) begin
        last_grant_reg <= grant;
      end
    end
  end

  ipk_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (NUM_CH * FIFO_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo_ram (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr({grant, rd_ptr_reg[grant]}),
      .rd_data(rd_entry),
      .wr_en  (wr_en),
      .wr_addr({in_index, wr_ptr_reg[in_index]}),
      .wr_mask({(ENTRY_W) {1'b1}}),
      .wr_data(in_entry_reg)
  );

  // Track the read in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    rd_ch_reg   <= {{(CH_W - IDX_W) {1'b0}}, grant};
    rd_kill_reg <= issue_killed;
  end

  // Move reads into the queue and beats out of it
  assign queue_push = rd_valid_reg;
  assign queue_push_kill = rd_kill_reg || (restart_valid && (restart_ch == rd_ch_reg));
  assign head_live = (queue_fill_reg != {QUEUE_FILL_W{1'b0}}) && !queue_kill_reg[queue_head_reg];
  assign beat_taken = head_live && m_axis_tready;
  assign queue_pop = beat_taken ||
      ((queue_fill_reg != {QUEUE_FILL_W{1'b0}}) && queue_kill_reg[queue_head_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg <= {QUEUE_PTR_W{1'b0}};
      queue_tail_reg <= {QUEUE_PTR_W{1'b0}};
      queue_fill_reg <= {QUEUE_FILL_W{1'b0}};
      queue_kill_reg <= {QUEUE_DEPTH{1'b0}};
      out_symbol_reg <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      queue_fill_reg <= queue_fill_reg + {{(QUEUE_FILL_W - 1) {1'b0}}, queue_push} -
          {{(QUEUE_FILL_W - 1) {1'b0}}, queue_pop};
      for (ch = 0; ch < QUEUE_DEPTH; ch = ch + 1) begin
        if (queue_push && (queue_tail_reg == ch[QUEUE_PTR_W-1:0])) begin
          queue_kill_reg[ch] <= queue_push_kill;
        end else if (restart_valid && (queue_ch_reg[ch] == restart_ch) &&
                     !(head_live && (queue_head_reg == ch[QUEUE_PTR_W-1:0]))) begin
          queue_kill_reg[ch] <= 1'b1;
        end
      end
      out_symbol_reg <= beat_taken;
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_entry_reg[queue_tail_reg] <= rd_entry;
      queue_ch_reg[queue_tail_reg]    <= rd_ch_reg;
    end
  end

  // Count what a restart flushes; the beat on m_axis stays and is not counted
  integer slot;
  always @(*) begin
    flush_count = full_reg[restart_index] ? COUNT_FULL :
        {1'b0, wr_ptr_reg[restart_index] - rd_ptr_reg[restart_index]};
    if (rd_valid_reg && !rd_kill_reg && (rd_ch_reg == restart_ch)) begin
      flush_count = flush_count + 1'b1;
    end
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if ((slot < queue_fill_reg) && (slot != 0) &&
          !queue_kill_reg[queue_head_reg+slot[QUEUE_PTR_W-1:0]] &&
          (queue_ch_reg[queue_head_reg+slot[QUEUE_PTR_W-1:0]] == restart_ch)) begin
        flush_count = flush_count + 1'b1;
      end
    end
  end

  ipk_output_drops #(
      .FLUSH_W(FLUSH_W)
  ) u_drops (
      .clk              (clk),
      .rst_n            (rst_n),
      .symbol_valid     (ovf_symbol),
      .symbol_ch        (in_ch_reg),
      .frame_valid      (ovf_frame),
      .frame_ch         (in_ch_reg),
      .flush_valid      (restart_valid),
      .flush_ch         (restart_ch),
      .flush_count      (flush_count),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_frame_ch    (drop_frame_ch),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count)
  );

  assign m_axis_tvalid = rst_n && head_live;
  assign m_axis_tdata = {
    {(OUT_DATA_W - LLRS_W) {1'b0}}, queue_entry_reg[queue_head_reg][LLRS_W-1:0]
  };
  assign m_axis_tuser = {
    queue_entry_reg[queue_head_reg][ENTRY_W-1:LLRS_W], queue_ch_reg[queue_head_reg]
  };
  assign out_symbol = out_symbol_reg;

endmodule
