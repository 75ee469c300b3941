// Apply sequencer, held commits and restart bus

module ipk_apply_seq #(
    parameter integer NUM_CH = 64
) (
    clk,
    rst_n,
    start_apply,
    start_defer,
    dec_ch,
    shadow_row,
    active_sps,
    enable_vec,
    switch_valid,
    switch_ch,
    session_valid,
    session_ch,
    applied_valid,
    applied_ch,
    apply_active,
    apply_last,
    cfg_valid,
    cfg_ch,
    cfg_word,
    cfg_data,
    cfg_bank,
    cfg_commit,
    commit_valid,
    commit_ch,
    apply_vec,
    pending_vec,
    bank_vec,
    sps_change_vec,
    set_used,
    restart_valid,
    restart_ch,
    entry_valid,
    entry_ch
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer STALL_CYCLES = 16;
  localparam integer COUNT_W = 5;
  localparam integer MODE_RRC_SET = 4;

  localparam integer READY_AT = STALL_CYCLES - 1;
  localparam integer LAST_WORD_AT = SHADOW_ROW_WORDS - 1;
  localparam [COUNT_W-1:0] READY_COUNT = READY_AT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LAST_WORD_COUNT = LAST_WORD_AT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] NOTICE_COUNT = READY_COUNT - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire start_apply;
  input wire start_defer;
  input wire [CH_W-1:0] dec_ch;
  input wire [SHADOW_ROW_W-1:0] shadow_row;
  input wire [SHADOW_WORD_W-1:0] active_sps;
  input wire [NUM_CH-1:0] enable_vec;
  input wire switch_valid;
  input wire [CH_W-1:0] switch_ch;
  input wire session_valid;
  input wire [CH_W-1:0] session_ch;
  input wire applied_valid;
  input wire [CH_W-1:0] applied_ch;
  output wire apply_active;
  output wire apply_last;
  output wire cfg_valid;
  output wire [CH_W-1:0] cfg_ch;
  output wire [CFG_WORD_W-1:0] cfg_word;
  output wire [31:0] cfg_data;
  output wire cfg_bank;
  output wire cfg_commit;
  output wire commit_valid;
  output wire [CH_W-1:0] commit_ch;
  output wire [NUM_CH-1:0] apply_vec;
  output wire [NUM_CH-1:0] pending_vec;
  output wire [NUM_CH-1:0] bank_vec;
  output wire [NUM_CH-1:0] sps_change_vec;
  output wire [MF_SETS-1:0] set_used;
  output wire restart_valid;
  output wire [CH_W-1:0] restart_ch;
  output wire entry_valid;
  output wire [CH_W-1:0] entry_ch;

  // Held commits and coefficient sets
  reg [NUM_CH-1:0] pending_reg;
  reg [NUM_CH-1:0] bank_reg;
  reg [NUM_CH-1:0] sps_change_reg;
  reg [RRC_SET_W-1:0] pending_set_reg[0:NUM_CH-1];
  reg [RRC_SET_W-1:0] active_set_reg[0:NUM_CH-1];
  reg [MF_SETS-1:0] set_used_reg;
  reg [MF_SETS-1:0] set_used_next;
  wire [IDX_W-1:0] dec_index;
  wire [IDX_W-1:0] applied_index;
  wire [IDX_W-1:0] switch_index;
  wire [IDX_W-1:0] session_index;
  wire [SHADOW_WORD_W-1:0] shadow_sps;
  wire [RRC_SET_W-1:0] shadow_set;

  // Restart bus
  reg bus_valid_reg;
  reg [CH_W-1:0] bus_ch_reg;

  // Apply sequencer
  reg apply_active_reg;
  reg apply_defer_reg;
  reg [COUNT_W-1:0] apply_count_reg;
  reg [CH_W-1:0] apply_ch_reg;
  wire [IDX_W-1:0] apply_index;
  reg [NUM_CH-1:0] apply_onehot;
  reg cfg_valid_reg;
  reg [CH_W-1:0] cfg_ch_reg;
  reg [CFG_WORD_W-1:0] cfg_word_reg;
  reg [31:0] cfg_data_reg;
  reg cfg_bank_reg;
  reg cfg_commit_reg;
  reg commit_valid_reg;

  assign dec_index = dec_ch[IDX_W-1:0];
  assign shadow_sps = shadow_row[SHADOW_SPS_LSB+:SHADOW_WORD_W];
  assign shadow_set = shadow_row[MODE_RRC_SET+:RRC_SET_W];

  // Track held commits: the bank that the next commit writes, and whether it changes SPS. A
  // held commit stays pending until the ingress switches at the switch beat, which comes after
  // the apply symbol, because until then the ingress still reads the bank that a further commit
  // would write. A restart cancels a held commit and returns every unit to bank 0, while a
  // session keeps the bank.
  assign applied_index = applied_ch[IDX_W-1:0];
  assign switch_index = switch_ch[IDX_W-1:0];
  assign session_index = session_ch[IDX_W-1:0];

  integer ch;
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= {NUM_CH{1'b0}};
      bank_reg       <= {NUM_CH{1'b0}};
      sps_change_reg <= {NUM_CH{1'b0}};
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        pending_set_reg[ch] <= {RRC_SET_W{1'b0}};
      end
    end else begin
      if (switch_valid) begin
        pending_reg[switch_index]    <= 1'b0;
        sps_change_reg[switch_index] <= 1'b0;
      end
      if (start_defer) begin
        pending_reg[dec_index]     <= 1'b1;
        bank_reg[dec_index]        <= ~bank_reg[dec_index];
        sps_change_reg[dec_index]  <= (shadow_sps != active_sps);
        pending_set_reg[dec_index] <= shadow_set;
      end
      if (start_apply) begin
        pending_reg[dec_index]    <= 1'b0;
        bank_reg[dec_index]       <= 1'b0;
        sps_change_reg[dec_index] <= 1'b0;
      end
    end
  end

  // Follow the set of every channel through restarts, sessions and apply symbols
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        active_set_reg[ch] <= {RRC_SET_W{1'b0}};
      end
    end else begin
      if (start_apply) begin
        active_set_reg[dec_index] <= shadow_set;
      end
      if (session_valid) begin
        active_set_reg[session_index] <= pending_set_reg[session_index];
      end
      if (applied_valid && pending_reg[applied_index]) begin
        active_set_reg[applied_index] <= pending_set_reg[applied_index];
      end
    end
  end

  // Broadcast a restart or a session in the cycle after it starts
  assign entry_valid = start_apply || session_valid;
  assign entry_ch    = session_valid ? session_ch : dec_ch;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_valid_reg <= 1'b0;
      bus_ch_reg    <= {CH_W{1'b0}};
    end else begin
      bus_valid_reg <= entry_valid;
      bus_ch_reg    <= entry_ch;
    end
  end

  // Mark the coefficient sets in use
  // A held commit keeps both sets of its channel marked after a disable, because the beats
  // already accepted can still carry the channel to the apply symbol.
  always @(*) begin
    set_used_next = {MF_SETS{1'b0}};
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (enable_vec[ch] || pending_reg[ch]) begin
        set_used_next[active_set_reg[ch]] = 1'b1;
      end
      if (pending_reg[ch]) begin
        set_used_next[pending_set_reg[ch]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      set_used_reg <= {MF_SETS{1'b0}};
    end else begin
      set_used_reg <= set_used_next;
    end
  end

  // Sequence the apply: restart pulse, input hold-off after the access cycle, shadow broadcast.
  // A held commit sends the shadow to the inactive bank and then notifies the frame sync.
  always @(posedge clk) begin
    if (!rst_n) begin
      apply_active_reg <= 1'b0;
      apply_defer_reg  <= 1'b0;
      apply_count_reg  <= {COUNT_W{1'b0}};
      apply_ch_reg     <= {CH_W{1'b0}};
      commit_valid_reg <= 1'b0;
      cfg_valid_reg    <= 1'b0;
      cfg_bank_reg     <= 1'b0;
      cfg_commit_reg   <= 1'b0;
      cfg_ch_reg       <= {CH_W{1'b0}};
      cfg_word_reg     <= {CFG_WORD_W{1'b0}};
      cfg_data_reg     <= 32'd0;
    end else begin
      commit_valid_reg <= apply_active_reg && apply_defer_reg && (apply_count_reg == NOTICE_COUNT);
      cfg_valid_reg    <= apply_active_reg && (apply_count_reg <= LAST_WORD_COUNT);
      if (start_apply || start_defer) begin
        apply_active_reg <= 1'b1;
        apply_defer_reg  <= start_defer;
        apply_count_reg  <= {COUNT_W{1'b0}};
        apply_ch_reg     <= dec_ch;
        cfg_bank_reg     <= start_defer && !bank_reg[dec_index];
        cfg_commit_reg   <= start_defer;
      end else if (apply_active_reg) begin
        apply_count_reg <= apply_count_reg + 1'b1;
        if (apply_count_reg == READY_COUNT) begin
          apply_active_reg <= 1'b0;
        end
      end
      if (apply_active_reg && (apply_count_reg <= LAST_WORD_COUNT)) begin
        cfg_ch_reg   <= apply_ch_reg;
        cfg_word_reg <= apply_count_reg + 1'b1;
        cfg_data_reg <= shadow_row[apply_count_reg*SHADOW_WORD_W+:SHADOW_WORD_W];
      end
    end
  end

  // Flag the channel under apply
  assign apply_index = apply_ch_reg[IDX_W-1:0];

  always @(*) begin
    apply_onehot = {NUM_CH{1'b0}};
    apply_onehot[apply_index] = apply_active_reg && !apply_defer_reg;
  end

  assign apply_active = apply_active_reg;
  assign apply_last = (apply_count_reg == READY_COUNT);
  assign cfg_valid = cfg_valid_reg;
  assign cfg_ch = cfg_ch_reg;
  assign cfg_word = cfg_word_reg;
  assign cfg_data = cfg_data_reg;
  assign cfg_bank = cfg_bank_reg;
  assign cfg_commit = cfg_commit_reg;
  assign commit_valid = commit_valid_reg;
  assign commit_ch = apply_ch_reg;
  assign apply_vec = apply_onehot;
  assign pending_vec = pending_reg;
  assign bank_vec = bank_reg;
  assign sps_change_vec = sps_change_reg;
  assign set_used = set_used_reg;
  assign restart_valid = bus_valid_reg;
  assign restart_ch = bus_ch_reg;

endmodule
