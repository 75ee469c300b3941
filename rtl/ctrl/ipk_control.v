// APB4 registers, apply sequencing and epochs

module ipk_control #(
    parameter integer NUM_CH  = 64,
    parameter integer MAX_SPS = 32,
    parameter integer NUM_HB  = 3
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_pready,
    s_apb_prdata,
    s_apb_pslverr,
    irq,
    cfg_valid,
    cfg_ch,
    cfg_word,
    cfg_data,
    cfg_bank,
    cfg_commit,
    commit_valid,
    commit_ch,
    applied_valid,
    applied_ch,
    coef_valid,
    coef_set,
    coef_idx,
    coef_data,
    enable_vec,
    apply_vec,
    epoch_vec,
    restart_valid,
    restart_ch,
    restart_now_valid,
    restart_now_ch,
    switch_valid,
    switch_ch,
    session_valid,
    session_ch,
    sps_change_vec,
    bank_vec,
    in_accept,
    in_discard,
    in_spacing_valid,
    in_spacing_ch,
    out_symbol,
    drop_symbol_valid,
    drop_symbol_ch,
    drop_frame_valid,
    drop_frame_ch,
    drop_flush_valid,
    drop_flush_ch,
    drop_flush_count,
    fs_state_vec,
    fs_event_valid,
    fs_event_ch,
    fs_event_lock,
    fs_event_loss,
    fs_event_slip,
    fs_event_miss,
    fs_noise_valid,
    fs_noise,
    beat_valid,
    beat_ready,
    beat_ch,
    carrier_valid,
    carrier_ch,
    carrier_mode,
    carrier_freq,
    agc_valid,
    agc_ch,
    agc_gain
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer TAP_W = 5;
  localparam integer COEF_ADDR_W = RRC_SET_W + TAP_W;
  localparam integer COEF_SLOTS = 1 << COEF_ADDR_W;
  localparam integer COEF_USED = MF_SETS * MF_UNIQUE;
  localparam integer RESTART_HOLD = 256;

  localparam [31:0] ID_VALUE = 32'h4950_4B31;
  localparam [31:0] BUILD_VALUE = {12'd0, NUM_HB[3:0], MAX_SPS[7:0], NUM_CH[7:0]};

  // Address kinds and global word indices
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_GLOBAL = 2'd1;
  localparam [1:0] KIND_COEF = 2'd2;
  localparam [1:0] KIND_CHAN = 2'd3;
  localparam [3:0] GW_ID = 4'd0;
  localparam [3:0] GW_BUILD = 4'd1;
  localparam [3:0] GW_IRQ_STATUS = 4'd2;
  localparam [3:0] GW_IRQ_ENABLE = 4'd3;
  localparam [3:0] GW_IN_ACCEPTED = 4'd4;
  localparam [3:0] GW_IN_DISCARDED = 4'd5;
  localparam [3:0] GW_OUT_SYMBOLS = 4'd6;
  localparam [3:0] GW_IRQ_CHANNELS0 = 4'd7;
  localparam [3:0] GW_IRQ_CHANNELS1 = 4'd8;

  // CTRL and STATUS fields
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_RESTART = 1;
  localparam integer CTRL_COMMIT = 2;
  localparam integer STATUS_PENDING = 3;

  localparam [4:0] TAP_LIMIT = MF_UNIQUE[4:0];
  localparam [CH_W:0] CH_LIMIT = NUM_CH[CH_W:0];

  input wire clk;
  input wire rst_n;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  // Address bits [1:0] and PPROT are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [2:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  output wire s_apb_pready;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pslverr;
  output wire irq;
  output wire cfg_valid;
  output wire [CH_W-1:0] cfg_ch;
  output wire [CFG_WORD_W-1:0] cfg_word;
  output wire [31:0] cfg_data;
  output wire cfg_bank;
  output wire cfg_commit;
  output wire commit_valid;
  output wire [CH_W-1:0] commit_ch;
  input wire applied_valid;
  input wire [CH_W-1:0] applied_ch;
  output wire coef_valid;
  output wire [1:0] coef_set;
  output wire [4:0] coef_idx;
  output wire [COEF_W-1:0] coef_data;
  output wire [NUM_CH-1:0] enable_vec;
  output wire [NUM_CH-1:0] apply_vec;
  output wire [NUM_CH-1:0] epoch_vec;
  output wire restart_valid;
  output wire [CH_W-1:0] restart_ch;
  output wire restart_now_valid;
  output wire [CH_W-1:0] restart_now_ch;
  input wire switch_valid;
  input wire [CH_W-1:0] switch_ch;
  input wire session_valid;
  input wire [CH_W-1:0] session_ch;
  output wire [NUM_CH-1:0] sps_change_vec;
  output wire [NUM_CH-1:0] bank_vec;
  input wire in_accept;
  input wire in_discard;
  input wire in_spacing_valid;
  input wire [CH_W-1:0] in_spacing_ch;
  input wire out_symbol;
  input wire drop_symbol_valid;
  input wire [CH_W-1:0] drop_symbol_ch;
  input wire drop_frame_valid;
  input wire [CH_W-1:0] drop_frame_ch;
  input wire drop_flush_valid;
  input wire [CH_W-1:0] drop_flush_ch;
  input wire [4:0] drop_flush_count;
  input wire [2*NUM_CH-1:0] fs_state_vec;
  input wire fs_event_valid;
  input wire [CH_W-1:0] fs_event_ch;
  input wire fs_event_lock;
  input wire fs_event_loss;
  input wire fs_event_slip;
  input wire fs_event_miss;
  input wire fs_noise_valid;
  input wire [15:0] fs_noise;
  input wire beat_valid;
  input wire beat_ready;
  input wire [CH_W-1:0] beat_ch;
  input wire carrier_valid;
  input wire [CH_W-1:0] carrier_ch;
  input wire [1:0] carrier_mode;
  input wire [FREQ_W-1:0] carrier_freq;
  input wire agc_valid;
  input wire [CH_W-1:0] agc_ch;
  input wire [11:0] agc_gain;

  // Setup-phase decode
  reg dec_valid_reg;
  reg [1:0] dec_kind_reg;
  reg dec_write_reg;
  reg [4:0] dec_word_reg;
  reg [CH_W-1:0] dec_ch_reg;
  reg [31:0] dec_wdata_reg;
  reg dec_strb_reg;
  reg dec_apply_reg;
  reg dec_go_reg;
  reg dec_busy_reg;
  reg dec_defer_reg;
  reg dec_locked_reg;
  reg dec_pending_reg;
  wire apply_next;
  wire go_next;
  wire ctrl_next;
  wire restart_next;
  wire commit_next;
  wire hold_next;
  wire defer_next;
  wire locked_next;
  wire [1:0] state_next;
  reg [1:0] kind_next;
  wire setup;
  wire access;
  wire [CH_W-1:0] addr_ch;
  wire [4:0] addr_word;

  // Register storage
  reg [NUM_CH-1:0] enable_reg;
  reg [NUM_CH-1:0] epoch_reg;
  wire [IDX_W-1:0] dec_index;
  wire [COEF_ADDR_W-1:0] dec_coef;
  wire [COEF_ADDR_W-1:0] coef_slot;
  wire [MF_SETS-1:0] set_used;
  reg [COEF_USED-1:0] coef_written_reg;
  reg [31:0] irq_enable_reg;
  reg [31:0] in_accepted_reg;
  reg [31:0] in_discarded_reg;
  reg [31:0] out_symbols_reg;
  reg irq_reg;
  wire [31:0] irq_events;
  wire [63:0] irq_channels;
  wire [31:0] count_value;
  wire [31:0] status_value;
  wire [31:0] irq_value;
  wire chan_read;
  wire [SHADOW_ROW_W-1:0] shadow_row;
  wire [SHADOW_WORD_W-1:0] shadow_word;
  wire [COEF_W-1:0] coef_ram_data;
  wire [COEF_W-1:0] coef_value;

  // Commits held for the next unique word
  wire [NUM_CH-1:0] pending_vec;
  wire start_defer;
  wire [SHADOW_WORD_W-1:0] active_sps;

  // Sessions that a committed SPS starts at the switch beat
  wire [IDX_W-1:0] session_index;
  wire session_here;
  wire entry_valid;
  wire [CH_W-1:0] entry_ch;

  // Access checks
  reg read_only;
  reg refused;
  reg [31:0] read_value;
  wire ctrl_write;
  wire shadow_write;
  wire restart_busy;
  wire lookup_busy;
  wire apply_ready;
  wire start_apply;
  wire complete;
  wire commit_write;

  // Apply sequencer and coefficient broadcast
  wire apply_active;
  wire apply_last;
  reg coef_valid_reg;
  reg [1:0] coef_set_reg;
  reg [4:0] coef_idx_reg;
  reg [COEF_W-1:0] coef_data_reg;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign addr_ch = s_apb_paddr[12:7];
  assign addr_word = s_apb_paddr[6:2];

  // Classify the address in the setup phase
  always @(*) begin
    kind_next = KIND_NONE;
    if ((s_apb_paddr[15:6] == 10'd0) && (s_apb_paddr[5:2] <= GW_IRQ_CHANNELS1)) begin
      kind_next = KIND_GLOBAL;
    end else if ((s_apb_paddr[15:9] == 7'b0001_000) && (addr_word < TAP_LIMIT)) begin
      kind_next = KIND_COEF;
    end else if ((s_apb_paddr[15:13] == 3'b001) && ({1'b0, addr_ch} < CH_LIMIT) &&
                 ((addr_word <= CFGW_THRESH) ||
                  ((addr_word >= CFGW_STATUS) && (addr_word <= CFGW_CH_IRQ_ENABLE)))) begin
      kind_next = KIND_CHAN;
    end
  end

  // Mark the decode valid at the first setup phase after reset. The other decode registers and
  // the reads started in setup are not reset, so an access phase that spans a reset finds this
  // flag clear and is refused without acting on them.
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg <= 1'b0;
    end else if (setup) begin
      dec_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      dec_kind_reg  <= kind_next;
      dec_write_reg <= s_apb_pwrite;
      dec_word_reg  <= addr_word;
      dec_ch_reg    <= addr_ch;
      dec_wdata_reg <= s_apb_pwdata;
      dec_strb_reg  <= &s_apb_pstrb;
      dec_apply_reg <= apply_next;
      dec_go_reg    <= go_next;
      dec_busy_reg  <= lookup_busy;
      dec_defer_reg <= defer_next;
      dec_locked_reg <= locked_next;
      dec_pending_reg <= pending_vec[addr_ch[IDX_W-1:0]];
    end
  end

  // Take the channel index and coefficient address from the decoded fields
  assign dec_index = dec_ch_reg[IDX_W-1:0];
  assign dec_coef  = {dec_ch_reg[RRC_SET_W-1:0], dec_word_reg};

  // Start the shadow and coefficient reads in the setup phase
  ipk_shadow_store #(
      .NUM_CH(NUM_CH)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (setup && (kind_next == KIND_CHAN)),
      .rd_ch       (addr_ch),
      .sel_ch      (dec_ch_reg),
      .sel_word    (dec_word_reg),
      .wr_valid    (commit_write && shadow_write),
      .wr_data     (dec_wdata_reg),
      .sps_wr_valid(start_apply || start_defer),
      .shadow_row  (shadow_row),
      .shadow_word (shadow_word),
      .active_sps  (active_sps)
  );

  ipk_ram_1r1w #(
      .WIDTH (COEF_W),
      .DEPTH (COEF_SLOTS),
      .ADDR_W(COEF_ADDR_W)
  ) u_coef_ram (
      .clk    (clk),
      .rd_en  (setup && (kind_next == KIND_COEF)),
      .rd_addr(s_apb_paddr[8:2]),
      .rd_data(coef_ram_data),
      .wr_en  (commit_write && (dec_kind_reg == KIND_COEF)),
      .wr_addr(dec_coef),
      .wr_mask({(COEF_W) {1'b1}}),
      .wr_data(dec_wdata_reg[COEF_W-1:0])
  );

  assign coef_slot = dec_coef[TAP_W+:RRC_SET_W] * MF_UNIQUE[TAP_W-1:0] + {2'b00, dec_word_reg};
  assign coef_value = ((dec_word_reg < TAP_LIMIT) && coef_written_reg[coef_slot]) ? coef_ram_data :
      {COEF_W{1'b0}};

  // Check the access
  assign ctrl_write = dec_write_reg && (dec_kind_reg == KIND_CHAN) && (dec_word_reg == CFGW_CTRL);
  assign shadow_write = (dec_kind_reg == KIND_CHAN) && (dec_word_reg >= CFGW_MODE) &&
      (dec_word_reg <= CFGW_THRESH);
  // Decide an apply in the setup phase, so it can start in the first access cycle
  assign ctrl_next = s_apb_pwrite && (kind_next == KIND_CHAN) && (addr_word == CFGW_CTRL);
  assign restart_next = ctrl_next && ((s_apb_pwdata[CTRL_ENABLE] &&
      !enable_reg[addr_ch[IDX_W-1:0]]) || s_apb_pwdata[CTRL_RESTART]);
  assign commit_next = ctrl_next && s_apb_pwdata[CTRL_COMMIT] && !restart_next;
  assign state_next = fs_state_vec[2*addr_ch[IDX_W-1:0]+:2];

  // Hold a commit to a running, synchronized channel for its next unique word
  assign hold_next = commit_next && s_apb_pwdata[CTRL_ENABLE] && enable_reg[addr_ch[IDX_W-1:0]] &&
      ((state_next == FS_VERIFY) || (state_next == FS_LOCK));
  assign locked_next = pending_vec[addr_ch[IDX_W-1:0]] && (commit_next ||
      ((kind_next == KIND_CHAN) && (addr_word >= CFGW_MODE) && (addr_word <= CFGW_THRESH)));
  assign apply_next = restart_next || (commit_next && !hold_next && !locked_next);
  assign go_next = apply_next && (&s_apb_pstrb) && !lookup_busy;
  assign defer_next = hold_next && !locked_next && (&s_apb_pstrb);

  // A session in the setup cycle has not reached the table yet, so it is matched here
  assign session_here = session_valid && (session_ch == addr_ch);
  assign lookup_busy = restart_busy || session_here;

  // Enter every restart and session; the two never share a cycle
  ipk_restart_table #(
      .NUM_CH(NUM_CH),
      .HOLD  (RESTART_HOLD)
  ) u_restart_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .lookup_ch  (addr_ch),
      .busy       (restart_busy),
      .entry_valid(entry_valid),
      .entry_ch   (entry_ch)
  );

  always @(*) begin
    read_only = 1'b0;
    case (dec_kind_reg)
      KIND_GLOBAL: begin
        read_only = (dec_word_reg[3:0] != GW_IRQ_STATUS) && (dec_word_reg[3:0] != GW_IRQ_ENABLE);
      end
      KIND_CHAN: begin
        read_only = (dec_word_reg >= CFGW_STATUS) && (dec_word_reg <= CFGW_CNT_SYMBOLS_OUT);
      end
      default: begin
        read_only = 1'b0;
      end
    endcase
    refused = !dec_valid_reg || (dec_kind_reg == KIND_NONE) ||
        (dec_write_reg && (!dec_strb_reg || read_only ||
                           ((dec_kind_reg == KIND_COEF) && set_used[dec_coef[TAP_W+:RRC_SET_W]]) ||
                           (dec_apply_reg && !dec_go_reg) || dec_locked_reg));
  end

  // An accepted apply or held commit stalls the transfer; anything else completes at once.
  // An apply waits while the ingress starts another channel's session, so that the restart bus
  // never has two pulses for one cycle. No commit can be written meanwhile, so every session
  // that it waits for was already pending and the wait ends within NUM_CH - 1 cycles.
  assign apply_ready = rst_n && access && dec_valid_reg && !apply_active && dec_go_reg;
  assign start_apply = apply_ready && !session_valid;
  assign start_defer = rst_n && access && dec_valid_reg && !apply_active && dec_defer_reg;
  assign complete = access && (apply_active ? apply_last : !(apply_ready || start_defer));
  assign commit_write = rst_n && access && !apply_active && !apply_ready && !start_defer &&
      !refused && dec_write_reg;

  // Read data
  always @(*) begin
    read_value = 32'd0;
    case (dec_kind_reg)
      KIND_GLOBAL: begin
        case (dec_word_reg[3:0])
          GW_ID: read_value = ID_VALUE;
          GW_BUILD: read_value = BUILD_VALUE;
          GW_IRQ_STATUS: read_value = irq_events;
          GW_IRQ_ENABLE: read_value = irq_enable_reg;
          GW_IN_ACCEPTED: read_value = in_accepted_reg;
          GW_IN_DISCARDED: read_value = in_discarded_reg;
          GW_OUT_SYMBOLS: read_value = out_symbols_reg;
          GW_IRQ_CHANNELS0: read_value = irq_channels[31:0];
          GW_IRQ_CHANNELS1: read_value = irq_channels[63:32];
          default: read_value = 32'd0;
        endcase
      end
      KIND_COEF: begin
        read_value = {{(32 - COEF_W) {1'b0}}, coef_value};
      end
      KIND_CHAN: begin
        if (dec_word_reg == CFGW_CTRL) begin
          read_value = {31'd0, enable_reg[dec_index]};
        end else if (dec_word_reg == CFGW_STATUS) begin
          read_value = {27'd0, dec_busy_reg, 1'b0, 1'b0, fs_state_vec[2*dec_index+:2]};
          read_value[STATUS_PENDING] = dec_pending_reg;
        end else begin
          read_value = shadow_word;
        end
      end
      default: begin
        read_value = 32'd0;
      end
    endcase

    // Merge the status, counter and interrupt words of the channel block
    if (dec_kind_reg == KIND_CHAN) begin
      read_value = read_value | status_value | count_value | irq_value;
    end
  end

  assign s_apb_pready = rst_n && complete;
  assign s_apb_pslverr = rst_n && complete && !apply_active && refused;
  assign s_apb_prdata = (rst_n && complete && !apply_active && !refused && !dec_write_reg) ?
      read_value : 32'd0;

  // Per-channel state and coefficient bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= {NUM_CH{1'b0}};
      epoch_reg        <= {NUM_CH{1'b0}};
      coef_written_reg <= {COEF_USED{1'b0}};
      irq_enable_reg   <= 32'd0;
    end else begin
      if (start_apply) begin
        enable_reg[dec_index] <= dec_wdata_reg[CTRL_ENABLE];
        epoch_reg[dec_index]  <= ~epoch_reg[dec_index];
      end
      if (session_valid) begin
        epoch_reg[session_index] <= ~epoch_reg[session_index];
      end
      if (commit_write && ctrl_write) begin
        enable_reg[dec_index] <= dec_wdata_reg[CTRL_ENABLE];
      end
      if (commit_write && (dec_kind_reg == KIND_COEF)) begin
        coef_written_reg[coef_slot] <= 1'b1;
      end
      if (commit_write && (dec_kind_reg == KIND_GLOBAL) && (dec_word_reg[3:0] == GW_IRQ_ENABLE)) begin
        irq_enable_reg <= dec_wdata_reg;
      end
    end
  end

  // Apply restarts and commits, hold commits for the unique word and drive the restart bus
  assign session_index = session_ch[IDX_W-1:0];

  ipk_apply_seq #(
      .NUM_CH(NUM_CH)
  ) u_apply_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_apply   (start_apply),
      .start_defer   (start_defer),
      .dec_ch        (dec_ch_reg),
      .shadow_row    (shadow_row),
      .active_sps    (active_sps),
      .enable_vec    (enable_reg),
      .switch_valid  (switch_valid),
      .switch_ch     (switch_ch),
      .session_valid (session_valid),
      .session_ch    (session_ch),
      .applied_valid (applied_valid),
      .applied_ch    (applied_ch),
      .apply_active  (apply_active),
      .apply_last    (apply_last),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (cfg_bank),
      .cfg_commit    (cfg_commit),
      .commit_valid  (commit_valid),
      .commit_ch     (commit_ch),
      .apply_vec     (apply_vec),
      .pending_vec   (pending_vec),
      .bank_vec      (bank_vec),
      .sps_change_vec(sps_change_vec),
      .set_used      (set_used),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .entry_valid   (entry_valid),
      .entry_ch      (entry_ch)
  );

  // Broadcast accepted coefficient writes
  always @(posedge clk) begin
    if (!rst_n) begin
      coef_valid_reg <= 1'b0;
      coef_set_reg   <= 2'd0;
      coef_idx_reg   <= 5'd0;
      coef_data_reg  <= {COEF_W{1'b0}};
    end else begin
      coef_valid_reg <= commit_write && (dec_kind_reg == KIND_COEF);
      if (commit_write && (dec_kind_reg == KIND_COEF)) begin
        coef_set_reg  <= dec_coef[TAP_W+:RRC_SET_W];
        coef_idx_reg  <= dec_coef[TAP_W-1:0];
        coef_data_reg <= dec_wdata_reg[COEF_W-1:0];
      end
    end
  end

  // Count events
  always @(posedge clk) begin
    if (!rst_n) begin
      in_accepted_reg  <= 32'd0;
      in_discarded_reg <= 32'd0;
      out_symbols_reg  <= 32'd0;
      irq_reg          <= 1'b0;
    end else begin
      in_accepted_reg  <= in_accepted_reg + {31'd0, in_accept};
      in_discarded_reg <= in_discarded_reg + {31'd0, in_discard};
      out_symbols_reg  <= out_symbols_reg + {31'd0, out_symbol};
      irq_reg          <= |(irq_events & irq_enable_reg);
    end
  end

  // Read status and counter copies in the setup phase of a channel access
  assign chan_read = setup && (kind_next == KIND_CHAN);

  ipk_counters #(
      .NUM_CH(NUM_CH)
  ) u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .fs_event_valid   (fs_event_valid),
      .fs_event_ch      (fs_event_ch),
      .fs_event_slip    (fs_event_slip),
      .fs_event_miss    (fs_event_miss),
      .fs_event_loss    (fs_event_loss),
      .fs_noise_valid   (fs_noise_valid),
      .fs_noise         (fs_noise),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat_ch          (beat_ch),
      .rd_valid         (chan_read),
      .rd_ch            (addr_ch),
      .rd_word          (addr_word),
      .dec_ch           (dec_ch_reg),
      .dec_word         (dec_word_reg),
      .rd_value         (count_value)
  );

  ipk_status #(
      .NUM_CH(NUM_CH)
  ) u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .carrier_valid(carrier_valid),
      .carrier_ch   (carrier_ch),
      .carrier_mode (carrier_mode),
      .carrier_freq (carrier_freq),
      .agc_valid    (agc_valid),
      .agc_ch       (agc_ch),
      .agc_gain     (agc_gain),
      .rd_valid     (chan_read),
      .rd_ch        (addr_ch),
      .dec_word     (dec_word_reg),
      .rd_value     (status_value)
  );

  // Interrupt events, W1C clears and enables
  ipk_irq #(
      .NUM_CH(NUM_CH)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .fs_event_valid(fs_event_valid),
      .fs_event_ch(fs_event_ch),
      .fs_event_lock(fs_event_lock),
      .fs_event_loss(fs_event_loss),
      .fs_event_slip(fs_event_slip),
      .drop_frame_valid(drop_frame_valid),
      .drop_frame_ch(drop_frame_ch),
      .spacing_valid(in_spacing_valid),
      .spacing_ch(in_spacing_ch),
      .discard_event(in_discard),
      .refused_event(s_apb_pslverr),
      .global_clear_valid(commit_write && (dec_kind_reg == KIND_GLOBAL) &&
                          (dec_word_reg[3:0] == GW_IRQ_STATUS)),
      .ch_clear_valid    (commit_write && (dec_kind_reg == KIND_CHAN) &&
                          (dec_word_reg == CFGW_CH_IRQ_STATUS)),
      .ch_enable_valid   (commit_write && (dec_kind_reg == KIND_CHAN) &&
                          (dec_word_reg == CFGW_CH_IRQ_ENABLE)),
      .write_ch(dec_ch_reg),
      .write_data(dec_wdata_reg),
      .dec_ch(dec_ch_reg),
      .dec_word(dec_word_reg),
      .rd_value(irq_value),
      .channels(irq_channels),
      .events(irq_events)
  );

  assign irq = irq_reg && rst_n;
  assign coef_valid = coef_valid_reg;
  assign coef_set = coef_set_reg;
  assign coef_idx = coef_idx_reg;
  assign coef_data = coef_data_reg;
  assign enable_vec = enable_reg;
  assign epoch_vec = epoch_reg;
  assign restart_now_valid = apply_ready;
  assign restart_now_ch = dec_ch_reg;

endmodule
