// Control unit testbench


module control_env #(
    parameter integer NUM_CH  = 8,
    parameter integer MAX_SPS = 16,
    parameter integer NUM_HB  = 2,
    parameter string  NAME    = "small"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int SHADOW_WORDS = 10;
  localparam int STALL = 16;
  localparam int HOLD_OFF = 16;
  localparam int RESTART_GAP = 256;
  // Loop-gain reset values come from the shared constants; the others are fixed
  `include "ipk_params.vh"
  localparam logic [31:0] RESET_SHADOW[1:SHADOW_WORDS] = '{
      32'h0000_3301,
      32'h1000_0000,
      32'h0020_0100,
      32'hD4F2_08B8,
      32'h7A68_7E0E,
      RST_TLOOP,
      RST_CLOOP,
      RST_ACQ,
      32'h0000_0270,
      32'h0000_40A0
  };

  typedef struct {
    int idx;
    int ch;
    int word;
    logic [31:0] data;
    bit bank;
    bit commit;
  } cfg_event_t;

  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire cfg_valid;
  wire [5:0] cfg_ch;
  wire [4:0] cfg_word;
  wire [31:0] cfg_data;
  wire cfg_bank;
  wire cfg_commit;
  wire commit_valid;
  wire [5:0] commit_ch;
  logic applied_valid = 1'b0;
  logic [5:0] applied_ch = '0;
  logic switch_valid = 1'b0;
  logic [5:0] switch_ch = '0;
  logic session_valid = 1'b0;
  logic [5:0] session_ch = '0;
  wire restart_now_valid;
  wire [5:0] restart_now_ch;
  wire [NUM_CH-1:0] sps_change_vec;
  wire [NUM_CH-1:0] bank_vec;
  wire coef_valid;
  wire [1:0] coef_set;
  wire [4:0] coef_idx;
  wire [15:0] coef_data;
  wire [NUM_CH-1:0] enable_vec;
  wire [NUM_CH-1:0] apply_vec;
  wire [NUM_CH-1:0] epoch_vec;
  wire restart_valid;
  wire [5:0] restart_ch;
  logic in_accept = 1'b0;
  logic in_discard = 1'b0;
  logic in_spacing_valid = 1'b0;
  logic [5:0] in_spacing_ch = '0;
  logic out_symbol = 1'b0;
  logic [2*NUM_CH-1:0] fs_state_vec = '0;

  // Event and status sources
  logic fs_event_valid = 1'b0;
  logic [5:0] fs_event_ch = '0;
  logic fs_event_lock = 1'b0;
  logic fs_event_loss = 1'b0;
  logic fs_event_slip = 1'b0;
  logic fs_event_miss = 1'b0;
  logic fs_noise_valid = 1'b0;
  logic [15:0] fs_noise = '0;
  logic drop_symbol_valid = 1'b0;
  logic [5:0] drop_symbol_ch = '0;
  logic drop_frame_valid = 1'b0;
  logic drop_flush_valid = 1'b0;
  logic [5:0] drop_flush_ch = '0;
  logic [4:0] drop_flush_count = '0;
  logic beat_valid = 1'b0;
  logic beat_ready = 1'b0;
  logic [5:0] beat_ch = '0;
  logic carrier_valid = 1'b0;
  logic [5:0] carrier_ch = '0;
  logic [1:0] carrier_mode = '0;
  logic [23:0] carrier_freq = '0;
  logic agc_valid = 1'b0;
  logic [5:0] agc_ch = '0;
  logic [11:0] agc_gain = '0;

  ipk_control #(
      .NUM_CH (NUM_CH),
      .MAX_SPS(MAX_SPS),
      .NUM_HB (NUM_HB)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pprot      (3'b000),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .irq              (irq),
      .cfg_valid        (cfg_valid),
      .cfg_ch           (cfg_ch),
      .cfg_word         (cfg_word),
      .cfg_data         (cfg_data),
      .cfg_bank         (cfg_bank),
      .cfg_commit       (cfg_commit),
      .commit_valid     (commit_valid),
      .commit_ch        (commit_ch),
      .applied_valid    (applied_valid),
      .applied_ch       (applied_ch),
      .coef_valid       (coef_valid),
      .coef_set         (coef_set),
      .coef_idx         (coef_idx),
      .coef_data        (coef_data),
      .enable_vec       (enable_vec),
      .apply_vec        (apply_vec),
      .epoch_vec        (epoch_vec),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .restart_now_valid(restart_now_valid),
      .restart_now_ch   (restart_now_ch),
      .switch_valid     (switch_valid),
      .switch_ch        (switch_ch),
      .session_valid    (session_valid),
      .session_ch       (session_ch),
      .sps_change_vec   (sps_change_vec),
      .bank_vec         (bank_vec),
      .in_accept        (in_accept),
      .in_discard       (in_discard),
      .in_spacing_valid (in_spacing_valid),
      .in_spacing_ch    (in_spacing_ch),
      .out_symbol       (out_symbol),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_frame_ch    (drop_symbol_ch),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count),
      .fs_state_vec     (fs_state_vec),
      .fs_event_valid   (fs_event_valid),
      .fs_event_ch      (fs_event_ch),
      .fs_event_lock    (fs_event_lock),
      .fs_event_loss    (fs_event_loss),
      .fs_event_slip    (fs_event_slip),
      .fs_event_miss    (fs_event_miss),
      .fs_noise_valid   (fs_noise_valid),
      .fs_noise         (fs_noise),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat_ch          (beat_ch),
      .carrier_valid    (carrier_valid),
      .carrier_ch       (carrier_ch),
      .carrier_mode     (carrier_mode),
      .carrier_freq     (carrier_freq),
      .agc_valid        (agc_valid),
      .agc_ch           (agc_ch),
      .agc_gain         (agc_gain)
  );

  // Counter, status and interrupt model, updated from the sources and the bus
  localparam int W_STATUS = 16;
  localparam int W_FREQ = 17;
  localparam int W_NOISE = 18;
  localparam int W_AGC_GAIN = 19;
  localparam int W_DROP_FRAMES = 20;
  localparam int W_DROP_SYMBOLS = 21;
  localparam int W_SLIPS = 22;
  localparam int W_UW_MISSES = 23;
  localparam int W_LOSSES = 24;
  localparam int W_SYMBOLS_OUT = 25;
  localparam int W_CH_IRQ_STATUS = 26;
  localparam int W_CH_IRQ_ENABLE = 27;

  logic [31:0] cnt_drop_frames[NUM_CH];
  logic [31:0] cnt_drop_symbols[NUM_CH];
  logic [31:0] cnt_slips[NUM_CH];
  logic [31:0] cnt_misses[NUM_CH];
  logic [31:0] cnt_losses[NUM_CH];
  logic [31:0] cnt_symbols_out[NUM_CH];
  logic [15:0] noise_value[NUM_CH];
  bit noise_known[NUM_CH];
  logic [1:0] mode_value[NUM_CH];
  logic [23:0] freq_value[NUM_CH];
  bit carrier_known[NUM_CH];
  logic [11:0] gain_value[NUM_CH];
  bit gain_known[NUM_CH];
  logic [4:0] ch_irq_status[NUM_CH];
  logic [4:0] ch_irq_enable[NUM_CH];
  bit irq_discard;
  bit irq_refused;
  bit irq_model[3];
  int events_mode = 0;
  int quiet_ch = -1;
  int burst_ch = 0;
  bit w1c_event = 1'b0;
  int w1c_event_ch = 0;
  logic [31:0] window[3];
  int window_checks = 0;
  int spacing_events = 0;
  int irq_checks = 0;

  task automatic model_clear_registers();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cnt_drop_frames[ch] = '0;
      cnt_drop_symbols[ch] = '0;
      cnt_slips[ch] = '0;
      cnt_misses[ch] = '0;
      cnt_losses[ch] = '0;
      cnt_symbols_out[ch] = '0;
      noise_known[ch] = 1'b0;
      carrier_known[ch] = 1'b0;
      gain_known[ch] = 1'b0;
      ch_irq_status[ch] = '0;
      ch_irq_enable[ch] = '0;
    end
    irq_discard = 1'b0;
    irq_refused = 1'b0;
  endtask

  function automatic bit channel_pending(int ch);
    return |(ch_irq_status[ch] & ch_irq_enable[ch]);
  endfunction

  function automatic logic [31:0] channel_summary(int first);
    logic [31:0] value = '0;
    for (int ch = first; ch < first + 32 && ch < NUM_CH; ch++) begin
      value[ch-first] = channel_pending(ch);
    end
    return value;
  endfunction

  function automatic logic [31:0] irq_status_value();
    bit any = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) any |= channel_pending(ch);
    return {29'd0, irq_refused, irq_discard, any};
  endfunction

  // Registers whose value moves while a transfer is in flight
  function automatic bit moving(logic [15:0] addr);
    int word = addr[6:2];
    if (addr == 16'h0008 || addr == 16'h001C || addr == 16'h0020) return 1'b1;
    return addr >= 16'h2000 && addr < 16'h4000 && addr[12:7] < NUM_CH && word >= W_STATUS &&
        word <= W_CH_IRQ_STATUS;
  endfunction

  function automatic logic [31:0] moving_value(logic [15:0] addr);
    int ch = addr[12:7];
    if (addr == 16'h0008) return irq_status_value();
    if (addr == 16'h001C) return channel_summary(0);
    if (addr == 16'h0020) return channel_summary(32);
    case (int'(addr[6:2]))
      W_STATUS: return carrier_known[ch] ? {22'd0, mode_value[ch], 8'd0} : 32'd0;
      W_FREQ: return carrier_known[ch] ? {{8{freq_value[ch][23]}}, freq_value[ch]} : 32'd0;
      W_NOISE: return noise_known[ch] ? {16'd0, noise_value[ch]} : 32'd0;
      W_AGC_GAIN: return gain_known[ch] ? {{20{gain_value[ch][11]}}, gain_value[ch]} : 32'd0;
      W_DROP_FRAMES: return cnt_drop_frames[ch];
      W_DROP_SYMBOLS: return cnt_drop_symbols[ch];
      W_SLIPS: return cnt_slips[ch];
      W_UW_MISSES: return cnt_misses[ch];
      W_LOSSES: return cnt_losses[ch];
      W_SYMBOLS_OUT: return cnt_symbols_out[ch];
      W_CH_IRQ_STATUS: return {27'd0, ch_irq_status[ch]};
      default: return 32'd0;
    endcase
  endfunction

  // Apply one cycle: W1C clears first, then events, so an event in the cycle of a clear wins
  task automatic model_cycle();
    int ch;
    int word;
    bit complete = psel && penable && pready;
    ch   = paddr[12:7];
    word = paddr[6:2];
    if (complete && pwrite && !pslverr) begin
      if (paddr == 16'h0008) begin
        if (pwdata[1]) irq_discard = 1'b0;
        if (pwdata[2]) irq_refused = 1'b0;
      end else if (paddr >= 16'h2000 && paddr < 16'h4000 && word == W_CH_IRQ_STATUS) begin
        ch_irq_status[ch] &= ~pwdata[4:0];
      end else if (paddr >= 16'h2000 && paddr < 16'h4000 && word == W_CH_IRQ_ENABLE) begin
        ch_irq_enable[ch] = pwdata[4:0];
      end
    end
    if (complete && pslverr) irq_refused = 1'b1;
    if (in_discard) irq_discard = 1'b1;
    if (restart_valid) begin
      noise_known[restart_ch] = 1'b0;
      carrier_known[restart_ch] = 1'b0;
      gain_known[restart_ch] = 1'b0;
    end
    if (fs_event_valid) begin
      ch = fs_event_ch;
      cnt_slips[ch] += fs_event_slip;
      cnt_misses[ch] += fs_event_miss;
      cnt_losses[ch] += fs_event_loss;
      if (fs_noise_valid) begin
        noise_value[ch] = fs_noise;
        noise_known[ch] = 1'b1;
      end
      ch_irq_status[ch] |= {1'b0, fs_event_slip, fs_event_loss, fs_event_lock};
    end
    if (drop_symbol_valid) begin
      ch = drop_symbol_ch;
      cnt_drop_symbols[ch] += 1;
      cnt_drop_frames[ch] += drop_frame_valid;
      if (drop_frame_valid) ch_irq_status[ch][3] = 1'b1;
    end
    if (in_spacing_valid) begin
      ch_irq_status[in_spacing_ch][4] = 1'b1;
      spacing_events++;
    end
    if (drop_flush_valid) cnt_drop_symbols[drop_flush_ch] += drop_flush_count;
    if (beat_valid && beat_ready) cnt_symbols_out[beat_ch] += 1;
    if (carrier_valid) begin
      mode_value[carrier_ch] = carrier_mode;
      freq_value[carrier_ch] = carrier_freq;
      carrier_known[carrier_ch] = 1'b1;
    end
    if (agc_valid) begin
      gain_value[agc_ch] = agc_gain;
      gain_known[agc_ch] = 1'b1;
    end
  endtask


  // Register model
  logic [31:0] shadow[NUM_CH][1:SHADOW_WORDS];
  logic [15:0] coef[4][17];
  bit enable[NUM_CH];
  bit epoch[NUM_CH];
  int active_set[NUM_CH];
  bit pending[NUM_CH];
  bit bank[NUM_CH];
  bit sps_change[NUM_CH];
  logic [31:0] active_sps[NUM_CH];
  int pending_set[NUM_CH];
  int last_apply[NUM_CH];
  logic [31:0] irq_enable;
  logic [31:0] count_accept = 0;
  logic [31:0] count_discard = 0;
  logic [31:0] count_out = 0;
  bit pulses_on = 1'b0;

  // Monitor
  int cycle = 0;
  int restart_idx[$];
  int restart_chs[$];
  int notice_idx[$];
  int notice_chs[$];
  cfg_event_t cfg_events[$];
  int coef_events = 0;
  int apply_first[NUM_CH];
  int apply_last[NUM_CH];
  int access_cycle;
  int checks = 0;
  int held_checks = 0;
  int disabled_pending_refusals = 0;
  int applied_checks = 0;
  int session_checks = 0;
  int reset_span_checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      count_accept  <= count_accept + in_accept;
      count_discard <= count_discard + in_discard;
      count_out     <= count_out + out_symbol;
      if (restart_valid) begin
        restart_idx.push_back(cycle - 1);
        restart_chs.push_back(restart_ch);
      end
      if (cfg_valid) begin
        cfg_event_t item;
        item.idx  = cycle - 1;
        item.ch   = cfg_ch;
        item.word = cfg_word;
        item.data = cfg_data;
        item.bank = cfg_bank;
        item.commit = cfg_commit;
        cfg_events.push_back(item);
      end
      if (commit_valid) begin
        notice_idx.push_back(cycle - 1);
        notice_chs.push_back(commit_ch);
      end
      if (coef_valid) begin
        coef_events++;
        if (coef_data !== coef[coef_set][coef_idx]) begin
          $error("%s: coefficient broadcast %0d/%0d data %h, model %h", NAME, coef_set, coef_idx,
                 coef_data, coef[coef_set][coef_idx]);
          errors++;
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (apply_vec[ch]) begin
          if (apply_first[ch] < 0) apply_first[ch] = cycle - 1;
          apply_last[ch] = cycle - 1;
        end
      end
      // The interrupt follows the model within three cycles
      if (irq !== irq_model[0] && irq !== irq_model[1] && irq !== irq_model[2]) begin
        $error("%s: irq %0d, model %0d %0d %0d", NAME, irq, irq_model[0], irq_model[1],
               irq_model[2]);
        errors++;
      end
      if (irq_model[0] == irq_model[1] && irq_model[1] == irq_model[2] && irq !== irq_model[0])
      begin
        $error("%s: irq %0d, model steady at %0d", NAME, irq, irq_model[0]);
        errors++;
      end
      irq_checks++;
      if (psel && !penable) window[0] = moving_value(paddr);
      model_cycle();
      if (psel && !penable) window[1] = moving_value(paddr);
      if (psel && penable && pready) window[2] = moving_value(paddr);
      irq_model[2] = irq_model[1];
      irq_model[1] = irq_model[0];
      irq_model[0] = |(irq_status_value() & irq_enable[2:0]);
    end else begin
      model_clear_registers();
      irq_model = '{1'b0, 1'b0, 1'b0};
    end
  end

  // Drive the event and status sources
  always @(posedge clk) begin
    int ch;
    int kind;
    fs_event_valid <= 1'b0;
    drop_symbol_valid <= 1'b0;
    drop_frame_valid <= 1'b0;
    drop_flush_valid <= 1'b0;
    beat_valid <= 1'b0;
    carrier_valid <= 1'b0;
    agc_valid <= 1'b0;
    if (events_mode != 0) begin
      // Frame sync: lock, found with or without a slip, miss, or loss with its miss
      ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
      if (ch != quiet_ch && (events_mode == 2 || $urandom_range(0, 99) < 30)) begin
        kind = $urandom_range(0, 3);
        fs_event_valid <= 1'b1;
        fs_event_ch    <= 6'(ch);
        fs_event_lock  <= kind == 0;
        fs_event_slip  <= kind == 1 && $urandom_range(0, 1);
        fs_event_miss  <= kind >= 2;
        fs_event_loss  <= kind == 3;
        fs_noise_valid <= kind <= 1;
        fs_noise       <= 16'($urandom);
      end
      ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
      if (events_mode == 2 || $urandom_range(0, 99) < 30) begin
        drop_symbol_valid <= 1'b1;
        drop_symbol_ch    <= 6'(ch);
        drop_frame_valid  <= $urandom_range(0, 99) < 30;
      end
      ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
      if ($urandom_range(0, 99) < 5) begin
        drop_flush_valid <= 1'b1;
        drop_flush_ch    <= 6'(ch);
        drop_flush_count <= 5'($urandom_range(1, 16));
      end
      ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
      if (events_mode == 2 || $urandom_range(0, 99) < 50) begin
        beat_valid <= 1'b1;
        beat_ch    <= 6'(ch);
        beat_ready <= (events_mode == 2) || $urandom_range(0, 99) < 70;
      end
      ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
      if (ch != quiet_ch && $urandom_range(0, 99) < 40) begin
        carrier_valid <= 1'b1;
        carrier_ch    <= 6'(ch);
        carrier_mode  <= 2'($urandom);
        carrier_freq  <= 24'($urandom);
      end
      ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
      if (ch != quiet_ch && $urandom_range(0, 99) < 20) begin
        agc_valid <= 1'b1;
        agc_ch    <= 6'(ch);
        agc_gain  <= 12'($urandom);
      end
    end
    // A frame drop of one channel in the access cycle of a W1C write to it
    if (w1c_event && psel && !penable) begin
      drop_symbol_valid <= 1'b1;
      drop_symbol_ch    <= 6'(w1c_event_ch);
      drop_frame_valid  <= 1'b1;
    end
  end

  // Random counter events; an input-rule discard is a discard with a channel event
  always @(posedge clk) begin
    int ch;
    bit spacing;
    ch = (events_mode == 2) ? burst_ch : $urandom_range(0, NUM_CH - 1);
    spacing = events_mode != 0 && ch != quiet_ch && $urandom_range(0, 99) < 5;
    in_accept        <= pulses_on && ($urandom_range(0, 99) < 40);
    in_discard       <= pulses_on && (spacing || $urandom_range(0, 99) < 15);
    in_spacing_valid <= pulses_on && spacing;
    in_spacing_ch    <= 6'(ch);
    out_symbol       <= pulses_on && ($urandom_range(0, 99) < 30);
  end

  task automatic model_reset();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int w = 1; w <= SHADOW_WORDS; w++) shadow[ch][w] = RESET_SHADOW[w];
      enable[ch] = 1'b0;
      epoch[ch] = 1'b0;
      active_set[ch] = 0;
      pending[ch] = 1'b0;
      bank[ch] = 1'b0;
      sps_change[ch] = 1'b0;
      active_sps[ch] = RESET_SHADOW[2];
      pending_set[ch] = 0;
      last_apply[ch] = -100000;
      apply_first[ch] = -1;
      apply_last[ch] = -1;
    end
    for (int s = 0; s < 4; s++) for (int t = 0; t < 17; t++) coef[s][t] = 16'd0;
    irq_enable = 32'd0;
  endtask

  // Drive the setup phase and enter the access phase, recording its first cycle
  task automatic start_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                                input logic [3:0] strb);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    access_cycle = cycle;
  endtask

  // Hold the access phase until PREADY; returns the wait cycles
  task automatic wait_ready(input string what, output int waits);
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 40) begin
        $error("%s: PREADY stuck low%s", NAME, what);
        errors++;
        break;
      end
    end
  endtask

  // Return the bus to idle
  task automatic end_transfer();
    psel    <= 1'b0;
    penable <= 1'b0;
    pwdata  <= 32'($urandom);
  endtask

  // One APB transfer; returns the wait cycles and records the first access cycle
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    start_transfer(write, addr, data, strb);
    wait_ready("", waits);
    rdata = prdata;
    err   = pslverr;
    end_transfer();
  endtask

  function automatic logic [15:0] chan_addr(int ch, int word);
    return 16'(32'h2000 + 32'h80 * ch + 4 * word);
  endfunction

  function automatic logic [15:0] coef_addr(int set, int tap);
    return 16'(32'h1000 + 32'h80 * set + 4 * tap);
  endfunction

  // Expected read value of a mapped address from the model, or refusal
  task automatic expect_read(logic [15:0] addr, output logic [31:0] value, output bit err);
    int word;
    int ch;
    value = 32'd0;
    err   = 1'b0;
    word  = addr[6:2];
    if (addr < 16'h1000) begin
      case (addr[15:2])
        0: value = 32'h4950_4B31;
        1: value = 32'(NUM_CH) | (32'(MAX_SPS) << 8) | (32'(NUM_HB) << 16);
        2: value = irq_status_value();
        3: value = irq_enable;
        4: value = count_accept;
        5: value = count_discard;
        6: value = count_out;
        7: value = channel_summary(0);
        8: value = channel_summary(32);
        default: err = 1'b1;
      endcase
    end else if (addr < 16'h1200) begin
      if (word < 17) value = {16'd0, coef[addr[8:7]][word]};
      else err = 1'b1;
    end else if (addr >= 16'h2000 && addr < 16'h4000) begin
      ch = addr[12:7];
      if (ch >= NUM_CH) err = 1'b1;
      else if (word == 0) value = {31'd0, enable[ch]};
      else if (word <= SHADOW_WORDS) value = shadow[ch][word];
      else if (word == 16) begin
        value = {
          27'd0,
          (access_cycle - last_apply[ch]) < RESTART_GAP,
          pending[ch],
          1'b0,
          fs_state_vec[2*ch+:2]
        };
      end else if (word >= W_FREQ && word <= W_CH_IRQ_STATUS) value = moving_value(addr);
      else if (word == W_CH_IRQ_ENABLE) value = {27'd0, ch_irq_enable[ch]};
      else err = 1'b1;
    end else begin
      err = 1'b1;
    end
  endtask

  task automatic check_read(logic [15:0] addr);
    logic [31:0] got;
    logic [31:0] want;
    logic [31:0] fixed;
    bit err;
    bit want_err;
    bit bad;
    int waits;
    apb(1'b0, addr, 32'd0, 4'h0, got, err, waits);
    expect_read(addr, want, want_err);
    checks++;
    // A moving register may return its value at any cycle of the transfer; only the carrier
    // mode field of STATUS moves
    bad = got !== (want_err ? 32'd0 : want);
    if (!want_err && moving(addr)) begin
      window_checks++;
      fixed = (addr[6:2] == W_STATUS) ? ~32'h0000_0300 : 32'd0;
      bad = ((got ^ want) & fixed) != 0 ||
          ((got & ~fixed) !== window[0] && (got & ~fixed) !== window[1] &&
           (got & ~fixed) !== window[2]);
    end
    if (err !== want_err || bad || waits != 0) begin
      $error("%s: read %h got %h err %0d waits %0d, model %h err %0d", NAME, addr, got, err, waits,
             want, want_err);
      errors++;
    end
  endtask

  // Check the restart pulse, input hold-off and shadow broadcast of one apply
  task automatic check_apply(int ch, int at, int waits);
    int words;
    if (waits != STALL) begin
      $error("%s: apply on ch %0d stalled %0d cycles", NAME, ch, waits);
      errors++;
    end
    repeat (3) @(posedge clk);
    if (restart_idx.size() != 1 || restart_idx[0] != at + 1 || restart_chs[0] != ch) begin
      $error("%s: apply on ch %0d at %0d: %0d restart pulses, first at %0d", NAME, ch, at,
             restart_idx.size(), restart_idx.size() ? restart_idx[0] : -1);
      errors++;
    end
    if (apply_first[ch] != at + 1 || apply_last[ch] != at + HOLD_OFF) begin
      $error("%s: apply_vec of ch %0d high %0d..%0d, expected %0d..%0d", NAME, ch, apply_first[ch],
             apply_last[ch], at + 1, at + HOLD_OFF);
      errors++;
    end
    words = 0;
    foreach (cfg_events[k]) begin
      cfg_event_t item;
      item = cfg_events[k];
      if (item.ch != ch || item.idx < at + 1 || item.idx >= at + HOLD_OFF ||
          item.word != words + 1 || item.data !== shadow[ch][item.word] || item.bank ||
          item.commit) begin
        $error("%s: broadcast ch %0d word %0d data %h at %0d does not match the model", NAME,
               item.ch, item.word, item.data, item.idx);
        errors++;
      end
      words++;
    end
    if (words != SHADOW_WORDS) begin
      $error("%s: apply on ch %0d broadcast %0d words", NAME, ch, words);
      errors++;
    end
    if (enable_vec[ch] !== enable[ch] || epoch_vec[ch] !== epoch[ch]) begin
      $error("%s: ch %0d enable %0d epoch %0d, model %0d %0d", NAME, ch, enable_vec[ch],
             epoch_vec[ch], enable[ch], epoch[ch]);
      errors++;
    end
    restart_idx.delete();
    restart_chs.delete();
    cfg_events.delete();
    apply_first[ch] = -1;
    apply_last[ch]  = -1;
  endtask

  // Check a held commit: a stall, the shadow sent to the new bank with no
  // restart or hold-off, and the frame sync notice in the completing cycle
  task automatic check_commit(int ch, int at, int waits);
    int words;
    held_checks++;
    if (waits != STALL) begin
      $error("%s: held commit on ch %0d stalled %0d cycles", NAME, ch, waits);
      errors++;
    end
    repeat (3) @(posedge clk);
    if (restart_idx.size() != 0 || apply_first[ch] >= 0) begin
      $error("%s: held commit on ch %0d restarted or held the input off", NAME, ch);
      errors++;
    end
    if (notice_idx.size() != 1 || notice_idx[0] != at + STALL || notice_chs[0] != ch) begin
      $error("%s: held commit on ch %0d at %0d: %0d notices, first at %0d", NAME, ch, at,
             notice_idx.size(), notice_idx.size() ? notice_idx[0] : -1);
      errors++;
    end
    words = 0;
    foreach (cfg_events[k]) begin
      cfg_event_t item;
      item = cfg_events[k];
      if (item.ch != ch || item.idx < at + 1 || item.idx >= at + HOLD_OFF ||
          item.word != words + 1 || item.data !== shadow[ch][item.word] ||
          item.bank != bank[ch] || !item.commit) begin
        $error("%s: held commit ch %0d word %0d bank %0d at %0d does not match the model", NAME,
               item.ch, item.word, item.bank, item.idx);
        errors++;
      end
      words++;
    end
    if (words != SHADOW_WORDS) begin
      $error("%s: held commit on ch %0d sent %0d words", NAME, ch, words);
      errors++;
    end
    if (enable_vec[ch] !== enable[ch] || epoch_vec[ch] !== epoch[ch]) begin
      $error("%s: ch %0d enable %0d epoch %0d after a held commit, model %0d %0d", NAME, ch,
             enable_vec[ch], epoch_vec[ch], enable[ch], epoch[ch]);
      errors++;
    end
    cfg_events.delete();
    notice_idx.delete();
    notice_chs.delete();
  endtask

  // Report a held commit applied, as the frame sync does at the apply symbol. The commit stays
  // pending until the ingress reports its switch beat, which starts a session for a new SPS.
  task automatic model_applied(int ch);
    if (!pending[ch]) return;
    @(posedge clk);
    applied_valid <= 1'b1;
    applied_ch    <= 6'(ch);
    @(posedge clk);
    applied_valid <= 1'b0;
    active_set[ch] = pending_set[ch];
    applied_checks++;
    @(posedge clk);
    if (pending_vec_bit(ch) !== 1'b1) begin
      $error("%s: ch %0d not pending between its apply symbol and switch beat", NAME, ch);
      errors++;
    end
    if (sps_change[ch]) begin
      model_session(ch);
    end else begin
      @(posedge clk);
      switch_valid <= 1'b1;
      switch_ch    <= 6'(ch);
      @(posedge clk);
      switch_valid <= 1'b0;
      @(posedge clk);
      pending[ch] = 1'b0;
      if (pending_vec_bit(ch) !== 1'b0 || epoch_vec[ch] !== epoch[ch]) begin
        $error("%s: ch %0d pending %0d, epoch %0d after its switch beat", NAME, ch,
               pending_vec_bit(ch), epoch_vec[ch]);
        errors++;
      end
    end
  endtask

  function automatic bit pending_vec_bit(int ch);
    return u_dut.pending_vec[ch];
  endfunction

  // Start the new session of a committed SPS, as the ingress does at the switch beat
  task automatic model_session(int ch);
    bit epoch_before;

    // A channel reaches VERIFY only long after its restart, so its session does too
    while (cycle - last_apply[ch] < RESTART_GAP) @(posedge clk);
    epoch_before = epoch_vec[ch];
    @(posedge clk);
    switch_valid  <= 1'b1;
    switch_ch     <= 6'(ch);
    session_valid <= 1'b1;
    session_ch    <= 6'(ch);
    last_apply[ch] = cycle;
    @(posedge clk);
    switch_valid  <= 1'b0;
    session_valid <= 1'b0;
    repeat (2) @(posedge clk);
    epoch[ch] = !epoch[ch];
    pending[ch] = 1'b0;
    sps_change[ch] = 1'b0;
    if (epoch_vec[ch] == epoch_before || u_dut.pending_vec[ch] || sps_change_vec[ch] ||
        bank_vec[ch] != bank[ch]) begin
      $error("%s: session of ch %0d: epoch %0d to %0d, pending %0d, SPS change %0d, bank %0d",
             NAME, ch, epoch_before, epoch_vec[ch], u_dut.pending_vec[ch], sps_change_vec[ch],
             bank_vec[ch]);
      errors++;
    end
    if (restart_idx.size() == 0 || restart_chs[$] != ch) begin
      $error("%s: session of ch %0d sent no restart pulse", NAME, ch);
      errors++;
    end
    restart_idx.delete();
    restart_chs.delete();
    session_checks++;
  endtask

  // Drive sessions of the listed channels in consecutive cycles from a given cycle
  task automatic drive_sessions(int at, int chs[$]);
    while (cycle != at) @(posedge clk);
    foreach (chs[k]) begin
      switch_valid  <= 1'b1;
      switch_ch     <= 6'(chs[k]);
      session_valid <= 1'b1;
      session_ch    <= 6'(chs[k]);
      last_apply[chs[k]] = cycle;
      @(posedge clk);
    end
    switch_valid  <= 1'b0;
    session_valid <= 1'b0;
  endtask

  // Hold a commit of a new SPS on each listed channel, restarting it first
  task automatic hold_sps_commits(int chs[$]);
    foreach (chs[k]) model_applied(chs[k]);
    access_at(cycle + 300);
    foreach (chs[k]) model_write(chan_addr(chs[k], 0), 32'h3);
    foreach (chs[k]) begin
      fs_state_vec[2*chs[k]+:2] <= 2'd2;
      model_write(chan_addr(chs[k], 2), active_sps[chs[k]] ^ 32'h0010_0000);
    end
    foreach (chs[k]) begin
      model_write(chan_addr(chs[k], 0), 32'h5);
      if (!pending[chs[k]] || !sps_change[chs[k]]) begin
        $error("%s: commit of a new SPS on ch %0d was not held", NAME, chs[k]);
        errors++;
      end
    end
  endtask

  // Move a channel's frame sync to LOCK in a given cycle
  task automatic lock_at(int at, int ch);
    while (cycle != at) @(posedge clk);
    fs_state_vec[2*ch+:2] <= 2'd2;
  endtask

  // Restart one channel while the listed channels start sessions in the first access cycles.
  // The apply waits for them, its pulse still comes in the cycle after it starts, and every
  // session keeps its own pulse in the cycle after its beat. A commit in SEARCH whose channel
  // locks during the wait is still applied by the restart, because the state of the setup
  // phase decides.
  task automatic restart_among_sessions(int ch, int chs[$], logic [31:0] data = 32'h3,
                                        bit lock_in_wait = 1'b0);
    logic [31:0] unused;
    bit err;
    int waits;
    int at;
    int start;
    int want_idx[$];
    int want_chs[$];
    restart_idx.delete();
    restart_chs.delete();
    notice_idx.delete();
    notice_chs.delete();
    cfg_events.delete();
    apply_first[ch] = -1;
    apply_last[ch] = -1;
    at = cycle + 10;
    access_at(at);
    fork
      drive_sessions(at, chs);
      if (lock_in_wait) lock_at(at + 1, ch);
    join_none
    apb(1'b1, chan_addr(ch, 0), data, 4'hF, unused, err, waits);
    repeat (3) @(posedge clk);
    if (access_cycle != at) begin
      $error("%s: restart among sessions began its access at %0d, not %0d", NAME, access_cycle, at);
      errors++;
    end
    start = at + chs.size();
    foreach (chs[k]) begin
      want_idx.push_back(at + k + 1);
      want_chs.push_back(chs[k]);
    end
    want_idx.push_back(start + 1);
    want_chs.push_back(ch);
    if (err || waits != STALL + chs.size()) begin
      $error("%s: CTRL %h to ch %0d among %0d sessions: err %0d, %0d waits", NAME, data, ch,
             chs.size(), err, waits);
      errors++;
    end
    if (notice_idx.size() != 0) begin
      $error("%s: CTRL %h to ch %0d among %0d sessions was held as a commit", NAME, data, ch,
             chs.size());
      errors++;
    end
    if (restart_idx != want_idx || restart_chs != want_chs) begin
      $error("%s: restart of ch %0d among %0d sessions: pulses %p on channels %p, expected %p on %p",
             NAME, ch, chs.size(), restart_idx, restart_chs, want_idx, want_chs);
      errors++;
    end
    if (apply_first[ch] != start + 1 || apply_last[ch] != start + HOLD_OFF) begin
      $error("%s: apply_vec of ch %0d high %0d..%0d among sessions, expected %0d..%0d", NAME, ch,
             apply_first[ch], apply_last[ch], start + 1, start + HOLD_OFF);
      errors++;
    end

    // Update the model for the sessions and the restart
    foreach (chs[k]) begin
      epoch[chs[k]] = !epoch[chs[k]];
      pending[chs[k]] = 1'b0;
      sps_change[chs[k]] = 1'b0;
      active_set[chs[k]] = pending_set[chs[k]];
    end
    enable[ch] = 1'b1;
    epoch[ch] = !epoch[ch];
    active_set[ch] = shadow[ch][1][5:4];
    last_apply[ch] = start;
    pending[ch] = 1'b0;
    bank[ch] = 1'b0;
    sps_change[ch] = 1'b0;
    active_sps[ch] = shadow[ch][2];
    for (int c = 0; c < NUM_CH; c++) begin
      if (epoch_vec[c] !== epoch[c] || u_dut.pending_vec[c] !== pending[c]) begin
        $error("%s: ch %0d epoch %0d pending %0d after the restart among sessions, model %0d %0d",
               NAME, c, epoch_vec[c], u_dut.pending_vec[c], epoch[c], pending[c]);
        errors++;
      end
    end
    restart_idx.delete();
    restart_chs.delete();
    cfg_events.delete();
    apply_first[ch] = -1;
    apply_last[ch] = -1;
    session_checks += chs.size();
  endtask

  // Return the model to its reset state in the first cycle after a reset
  task automatic model_after_reset();
    model_reset();
    count_accept = 0;
    count_discard = 0;
    count_out = 0;
    restart_idx.delete();
    restart_chs.delete();
    notice_idx.delete();
    notice_chs.delete();
    cfg_events.delete();
    coef_events = 0;
  endtask

  // Write with a reset of 16 cycles from the given access cycle on, the request held through it,
  // and the access phase held after it until PREADY. Returns PSLVERR and the cycles that the
  // transfer took after the reset.
  task automatic write_across_reset(logic [15:0] addr, logic [31:0] data, int cut, output bit err,
                                    output int late);
    start_transfer(1'b1, addr, data, 4'hF);
    for (int k = 1; k < cut; k++) begin
      @(posedge clk);
      if (pready) begin
        $error("%s: write %h completed in access cycle %0d, before its reset", NAME, addr, k);
        errors++;
      end
    end

    // Reset from access cycle cut on; a frame sync in reset returns to SEARCH
    rst_n <= 1'b0;
    fs_state_vec <= '0;
    repeat (16) @(posedge clk);
    if (pready !== 1'b0 || pslverr !== 1'b0) begin
      $error("%s: PREADY %0d PSLVERR %0d in reset", NAME, pready, pslverr);
      errors++;
    end
    rst_n <= 1'b1;
    model_after_reset();

    // Hold the access phase until PREADY
    wait_ready(" after a reset", late);
    err = pslverr;
    if (prdata !== 32'd0) begin
      $error("%s: write across a reset returned data %h", NAME, prdata);
      errors++;
    end
    end_transfer();
  endtask

  // Reset a channel's held commit or enable rise in its stall. The transfer completes in the
  // first cycle after the reset with an error and changes nothing, and the writes after it are
  // taken as after any reset.
  task automatic reset_in_stall(int ch, bit held, int cut);
    string name;
    logic [31:0] got;
    logic [31:0] mode;
    bit err;
    int late;
    int waits;
    int tap;
    name = held ? "held commit" : "enable rise";
    if (held) begin
      if (!enable[ch]) begin
        access_at(cycle + RESTART_GAP);
        model_write(chan_addr(ch, 0), 32'h1);
      end
      fs_state_vec[2*ch+:2] <= 2'd2;
      @(posedge clk);
      check_read(chan_addr(ch, W_STATUS));
    end else begin
      if (enable[ch]) model_write(chan_addr(ch, 0), 32'h0);
      access_at(cycle + RESTART_GAP);
    end
    write_across_reset(chan_addr(ch, 0), held ? 32'h5 : 32'h1, cut, err, late);
    reset_span_checks++;
    if (!err || late != 0) begin
      $error("%s: %s on ch %0d, reset from access cycle %0d: done %0d cycles late, PSLVERR %0d",
             NAME, name, ch, cut, late, err);
      errors++;
    end

    // Nothing started after the reset
    repeat (3) @(posedge clk);
    if (restart_idx.size() != 0 || cfg_events.size() != 0 || notice_idx.size() != 0 ||
        enable_vec !== '0 || apply_vec !== '0 || u_dut.pending_vec !== '0) begin
      $error("%s: %s on ch %0d, reset from access cycle %0d: %0d restarts, %0d words, %0d %s",
             NAME, name, ch, cut, restart_idx.size(), cfg_events.size(), notice_idx.size(),
             $sformatf("notices, enable %h, pending %h", enable_vec, u_dut.pending_vec));
      errors++;
    end
    apb(1'b0, chan_addr(ch, 0), 32'd0, 4'h0, got, err, waits);
    if (got !== 32'd0 || err) begin
      $error("%s: %s on ch %0d, reset from access cycle %0d: CTRL reads %h err %0d", NAME, name,
             ch, cut, got, err);
      errors++;
    end
    apb(1'b0, chan_addr(ch, W_STATUS), 32'd0, 4'h0, got, err, waits);
    if (got !== 32'd0 || err) begin
      $error("%s: %s on ch %0d, reset from access cycle %0d: STATUS reads %h err %0d", NAME, name,
             ch, cut, got, err);
      errors++;
    end

    // Shadow, coefficient and enable writes are taken and applied
    mode = (RESET_SHADOW[1] & ~32'h0000_0330) | (32'(cut % 4) << 8);
    tap  = cut % 17;
    model_write(chan_addr(ch, 1), mode);
    model_write(coef_addr(0, tap), 32'h0100 + 32'(cut));
    check_read(coef_addr(0, tap));
    model_write(chan_addr(ch, 0), 32'h1);
    check_read(chan_addr(ch, 0));
    check_read(chan_addr(ch, 1));
  endtask

  // Write through the model: decide refusal, side effects and the apply
  task automatic model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic [31:0] dummy;
    bit err;
    bit want_err;
    bit apply;
    bit restart;
    bit commit;
    bit held;
    bit set_by_enabled = 1'b0;
    bit set_by_disabled = 1'b0;
    int waits;
    int ch;
    int word;
    int at;
    expect_read(addr, dummy, want_err);
    word  = addr[6:2];
    ch    = addr[12:7];
    apply = 1'b0;
    if (strb != 4'hF) want_err = 1'b1;
    if (addr < 16'h1000 && addr[15:2] != 2 && addr[15:2] != 3) want_err = 1'b1;
    if (addr >= 16'h2000 && addr < 16'h4000 && word >= W_STATUS && word <= W_SYMBOLS_OUT) begin
      want_err = 1'b1;
    end
    if (!want_err && addr >= 16'h1000 && addr < 16'h1200) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (enable[c] && active_set[c] == addr[8:7]) set_by_enabled = 1'b1;
        if (pending[c] && (pending_set[c] == addr[8:7] || active_set[c] == addr[8:7])) begin
          if (enable[c]) set_by_enabled = 1'b1;
          else set_by_disabled = 1'b1;
        end
      end
      want_err = set_by_enabled || set_by_disabled;
      if (set_by_disabled && !set_by_enabled) disabled_pending_refusals++;
    end
    if (!want_err && addr >= 16'h2000 && word >= 1 && word <= SHADOW_WORDS && pending[ch]) begin
      want_err = 1'b1;
    end

    restart_idx.delete();
    restart_chs.delete();
    notice_idx.delete();
    notice_chs.delete();
    cfg_events.delete();
    coef_events = 0;
    // Keep unit events off a channel while it restarts, since a live unit never reports one then
    if (apply) quiet_ch = ch;
    apb(1'b1, addr, data, strb, unused, err, waits);
    quiet_ch = -1;
    at = access_cycle;

    // A commit to a running channel in VERIFY or LOCK is held; the state is stable during the write
    restart = 1'b0;
    held = 1'b0;
    if (!want_err && addr >= 16'h2000 && word == 0) begin
      restart = (data[0] && !enable[ch]) || data[1];
      commit = data[2] && !restart;
      if (commit && pending[ch]) want_err = 1'b1;
      held = commit && data[0] && enable[ch] &&
          (fs_state_vec[2*ch+:2] == 2'd1 || fs_state_vec[2*ch+:2] == 2'd2) && !pending[ch];
      apply = restart || (commit && !held && !pending[ch]);
    end
    if (apply && at - last_apply[ch] < RESTART_GAP) want_err = 1'b1;
    checks++;

    if (err !== want_err) begin
      $error("%s: write %h data %h strb %h err %0d, model %0d", NAME, addr, data, strb, err,
             want_err);
      errors++;
    end
    if (want_err) begin
      if (waits != 0) errors++;
      repeat (3) @(posedge clk);
      if (restart_idx.size() != 0 || cfg_events.size() != 0 || coef_events != 0) begin
        $error("%s: refused write %h changed state", NAME, addr);
        errors++;
      end
      return;
    end

    if (addr < 16'h1000) begin
      if (addr[15:2] == 3) irq_enable = data;
    end else if (addr < 16'h1200) begin
      coef[addr[8:7]][word] = data[15:0];
      repeat (2) @(posedge clk);
      if (coef_events != 1) begin
        $error("%s: coefficient write %h gave %0d broadcasts", NAME, addr, coef_events);
        errors++;
      end
    end else if (word == 0) begin
      enable[ch] = data[0];
      if (apply) begin
        epoch[ch] = !epoch[ch];
        active_set[ch] = shadow[ch][1][5:4];
        last_apply[ch] = at;
        pending[ch] = 1'b0;
        bank[ch] = 1'b0;
        sps_change[ch] = 1'b0;
        active_sps[ch] = shadow[ch][2];
        check_apply(ch, at, waits);
      end else if (held) begin
        pending[ch] = 1'b1;
        bank[ch] = !bank[ch];
        sps_change[ch] = (shadow[ch][2] != active_sps[ch]);
        active_sps[ch] = shadow[ch][2];
        pending_set[ch] = shadow[ch][1][5:4];
        check_commit(ch, at, waits);
      end else if (waits != 0) begin
        $error("%s: CTRL write without apply stalled", NAME);
        errors++;
      end
    end else if (word <= SHADOW_WORDS) begin
      shadow[ch][word] = data;
    end
  endtask

  // Wait until the next transfer's access phase falls on a given cycle
  task automatic access_at(int target);
    while (cycle < target - 2) @(posedge clk);
  endtask

  task automatic read_all();
    for (int a = 0; a < 16'h0028; a += 4) check_read(16'(a));
    for (int s = 0; s < 4; s++) for (int t = 0; t < 17; t++) check_read(coef_addr(s, t));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int w = 0; w <= SHADOW_WORDS; w++) check_read(chan_addr(ch, w));
      for (int w = W_STATUS; w <= W_CH_IRQ_ENABLE + 1; w++) check_read(chan_addr(ch, w));
    end
  endtask

  initial begin
    logic [31:0] data;
    bit err;
    int waits;
    int ch;
    int at;
    int held_set;
    done   = 1'b0;
    errors = 0;
    model_reset();

    // Reset with a transfer pending, then an access and a beat in the first cycle after
    repeat (3) @(posedge clk);
    psel  <= 1'b1;
    paddr <= 16'h0000;
    repeat (3) @(posedge clk);
    if (pready !== 1'b0) begin
      $error("%s: PREADY high during reset", NAME);
      errors++;
    end
    psel  <= 1'b0;
    rst_n <= 1'b1;
    pulses_on = 1'b1;
    $display("tb %s: access in the first cycle after reset", NAME);
    check_read(16'h0000);

    $display("tb %s: reset values of every register", NAME);
    read_all();
    events_mode = 1;

    $display("tb %s: write and read back, with refused writes", NAME);
    for (int k = 0; k < 40 * NUM_CH; k++) begin
      ch = $urandom_range(0, NUM_CH - 1);
      case ($urandom_range(
          0, 5
      ))
        0: model_write(chan_addr(ch, $urandom_range(1, SHADOW_WORDS)), $urandom);
        1:
        model_write(chan_addr(ch, $urandom_range(1, SHADOW_WORDS)), $urandom, 4'($urandom_range(
                    0, 14)));
        2: model_write(coef_addr($urandom_range(0, 3), $urandom_range(0, 16)), $urandom);
        3: model_write(16'($urandom_range(0, 16'h3FFF) & 16'hFFFC), $urandom);
        4: check_read(16'($urandom_range(0, 16'hFFFF) & 16'hFFFC));
        default: check_read(chan_addr(ch, $urandom_range(0, 16)));
      endcase
    end
    model_write(16'h000C, 32'hA5A5_0F0F);
    model_write(16'h0008, 32'hFFFF_FFFF);
    model_write(16'h0000, 32'h1);
    model_write(16'h0004, 32'h1);
    model_write(16'h0010, 32'h1);
    model_write(chan_addr(0, 16), 32'h1);
    model_write(16'h1044, 32'h1);
    model_write(16'h202C, 32'h1);
    model_write(16'h8000, 32'h1);
    if (NUM_CH < 64) model_write(chan_addr(NUM_CH, 1), 32'h1);
    read_all();

    $display("tb %s: enable, restart and commit applies", NAME);
    for (int c = 0; c < NUM_CH; c++) begin
      model_write(chan_addr(c, 1), (shadow[c][1] & ~32'h30) | (32'(c % 3) << 4));
    end
    for (int c = 0; c < NUM_CH; c++) model_write(chan_addr(c, 0), 32'h1);
    model_write(chan_addr(0, 0), 32'h1);
    access_at(cycle + 300);
    model_write(chan_addr(1 % NUM_CH, 0), 32'h3);
    access_at(cycle + 300);
    model_write(chan_addr(2 % NUM_CH, 0), 32'h5);
    access_at(cycle + 300);
    model_write(chan_addr(3 % NUM_CH, 0), 32'h0);
    model_write(chan_addr(3 % NUM_CH, 0), 32'h2);

    $display("tb %s: restarts inside and just outside 256 cycles", NAME);
    ch = NUM_CH - 1;
    access_at(cycle + 300);
    model_write(chan_addr(ch, 0), 32'h3);
    at = last_apply[ch];
    access_at(at + 40);
    model_write(chan_addr(ch, 0), 32'h3);
    check_read(chan_addr(ch, 16));
    model_write(chan_addr(0, 0), 32'h3);
    access_at(at + RESTART_GAP - 1);
    model_write(chan_addr(ch, 0), 32'h5);
    if (access_cycle != at + RESTART_GAP - 1 || last_apply[ch] != at) begin
      $error("%s: restart 255 cycles after the last was accepted", NAME);
      errors++;
    end
    access_at(cycle + RESTART_GAP);
    model_write(chan_addr(ch, 0), 32'h3);
    at = last_apply[ch];
    access_at(at + RESTART_GAP);
    model_write(chan_addr(ch, 0), 32'h5);
    if (access_cycle != at + RESTART_GAP || last_apply[ch] != at + RESTART_GAP) begin
      $error("%s: restart 256 cycles after the last was refused", NAME);
      errors++;
    end
    check_read(chan_addr(ch, 16));

    $display("tb %s: coefficient writes against enabled sets", NAME);
    for (int s = 0; s < 4; s++) for (int t = 0; t < 17; t++) model_write(coef_addr(s, t), $urandom);
    for (int c = 0; c < NUM_CH; c++) model_write(chan_addr(c, 0), 32'h0);
    for (int s = 0; s < 4; s++) for (int t = 0; t < 17; t++) model_write(coef_addr(s, t), $urandom);
    model_write(chan_addr(0, 1), (shadow[0][1] & ~32'h30) | 32'h30);
    access_at(cycle + 300);
    model_write(chan_addr(0, 0), 32'h1);
    model_write(coef_addr(3, 5), 32'h1234);
    model_write(coef_addr(2, 5), 32'h1234);

    $display("tb %s: random traffic with status and counters", NAME);
    for (int k = 0; k < 30 * NUM_CH; k++) begin
      ch = $urandom_range(0, NUM_CH - 1);
      fs_state_vec[2*ch+:2] <= 2'($urandom_range(0, 2));
      case ($urandom_range(
          0, 8
      ))
        0: model_write(chan_addr(ch, 0), 32'($urandom_range(0, 7)));
        7: model_write(chan_addr(ch, 0), 32'h5);
        8: if (pending[ch]) model_applied(ch);
        1: model_write(chan_addr(ch, $urandom_range(1, SHADOW_WORDS)), $urandom);
        2: model_write(coef_addr($urandom_range(0, 3), $urandom_range(0, 16)), $urandom);
        3: check_read(16'h0008 + 16'(4 * $urandom_range(0, 6)));
        4: check_read(chan_addr(ch, $urandom_range(W_STATUS, W_CH_IRQ_ENABLE)));
        5: model_write(chan_addr(ch, $urandom_range(W_CH_IRQ_STATUS, W_CH_IRQ_ENABLE)), $urandom);
        default: model_write(16'h0008 + 16'(4 * $urandom_range(0, 1)), $urandom);
      endcase
    end
    read_all();

    $display("tb %s: one channel with an event of every source in every cycle", NAME);
    burst_ch = NUM_CH / 2 + 1;
    model_write(chan_addr(burst_ch, W_CH_IRQ_ENABLE), 32'h1F);
    model_write(16'h000C, 32'h1);
    events_mode = 2;
    begin
      int moved = 0;
      for (int k = 0; k < 60; k++) begin
        check_read(chan_addr(burst_ch, W_NOISE + k % 8));
        if (window[0] !== window[2]) moved++;
      end
      $display("tb %s: %0d of 60 reads met a count that moved during the transfer", NAME, moved);
      if (moved < 30) begin
        $error("%s: only %0d reads of a counting channel saw it count", NAME, moved);
        errors++;
      end
    end
    events_mode = 1;
    read_all();

    $display("tb %s: a W1C write meets an event of its bit", NAME);
    ch = 3 % NUM_CH;
    events_mode = 0;
    model_write(chan_addr(ch, W_CH_IRQ_ENABLE), 32'hF);
    model_write(16'h000C, 32'h1);
    w1c_event_ch = ch;
    w1c_event = 1'b1;
    model_write(chan_addr(ch, W_CH_IRQ_STATUS), 32'h1F);
    w1c_event = 1'b0;
    check_read(chan_addr(ch, W_CH_IRQ_STATUS));
    if (ch_irq_status[ch] !== 5'b01000) begin
      $error("%s: DROP of ch %0d not left set by an event in the cycle of its clear", NAME, ch);
      errors++;
    end
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) begin
      $error("%s: irq low with DROP of ch %0d pending and enabled", NAME, ch);
      errors++;
    end
    model_write(chan_addr(ch, W_CH_IRQ_STATUS), 32'h8);
    check_read(chan_addr(ch, W_CH_IRQ_STATUS));
    if (ch_irq_status[ch] !== 5'b00000) begin
      $error("%s: DROP of ch %0d not cleared by a W1C write alone", NAME, ch);
      errors++;
    end
    model_write(16'h000C, 32'h0);
    events_mode = 1;

    $display("tb %s: held commits, refusals while pending, apply and cancel", NAME);
    ch = 1 % NUM_CH;
    access_at(cycle + 300);
    model_write(chan_addr(ch, 0), 32'h3);
    model_write(chan_addr(ch, 1), (shadow[ch][1] & ~32'h30) | 32'h10);
    model_write(chan_addr(ch, 7), 32'h1234_5678);
    fs_state_vec[2*ch+:2] <= 2'd2;
    model_write(chan_addr(ch, 0), 32'h5);
    if (!pending[ch]) begin
      $error("%s: commit in LOCK after a restart was not held", NAME);
      errors++;
    end
    check_read(chan_addr(ch, 16));
    model_write(chan_addr(ch, 3), 32'h0020_0100);
    model_write(chan_addr(ch, 0), 32'h5);
    model_write(coef_addr(1, 3), 32'h0042);
    model_write(chan_addr(ch, 0), 32'h0);
    check_read(chan_addr(ch, 16));
    model_write(chan_addr(ch, 0), 32'h1);
    check_read(chan_addr(ch, 16));
    fs_state_vec[2*ch+:2] <= 2'd1;
    access_at(cycle + 300);
    model_write(chan_addr(ch, 0), 32'h5);
    model_applied(ch);
    check_read(chan_addr(ch, 16));
    model_write(chan_addr(ch, 8), 32'h0021_0A51);
    model_write(chan_addr(ch, 0), 32'h5);
    model_write(chan_addr(ch, 2), 32'h1400_0000);
    model_write(chan_addr(ch, 0), 32'h5);
    check_read(chan_addr(ch, 16));

    // A held commit that changes SPS stays pending past its apply symbol, and its session
    // counts for the 256-cycle rule
    model_applied(ch);
    model_write(chan_addr(ch, 2), 32'h1400_0000);
    model_write(chan_addr(ch, 0), 32'h5);
    check_read(chan_addr(ch, 16));
    model_applied(ch);
    check_read(chan_addr(ch, 16));
    model_write(chan_addr(ch, 0), 32'h3);
    access_at(cycle + 300);
    fs_state_vec[2*ch+:2] <= 2'd0;
    access_at(cycle + 300);
    model_write(chan_addr(ch, 0), 32'h5);
    check_read(chan_addr(ch, 16));

    $display("tb %s: held commit's set after the channel is disabled", NAME);
    for (int c = 0; c < NUM_CH; c++) begin
      model_applied(c);
      if (c != ch && enable[c]) model_write(chan_addr(c, 0), 32'h0);
    end
    held_set = (active_set[ch] + 1) % 4;
    access_at(cycle + 300);
    model_write(chan_addr(ch, 0), 32'h1);
    model_write(chan_addr(ch, 1), (shadow[ch][1] & ~32'h30) | (32'(held_set) << 4));
    fs_state_vec[2*ch+:2] <= 2'd2;
    model_write(chan_addr(ch, 0), 32'h5);
    if (!pending[ch] || pending_set[ch] != held_set) begin
      $error("%s: commit in LOCK to coefficient set %0d was not held", NAME, held_set);
      errors++;
    end
    check_read(chan_addr(ch, 16));
    model_write(coef_addr(held_set, 0), 32'h0051);
    model_write(chan_addr(ch, 0), 32'h0);
    check_read(chan_addr(ch, 16));
    model_write(coef_addr(held_set, 0), 32'h0052);
    check_read(coef_addr(held_set, 0));
    model_write(coef_addr(active_set[ch], 1), 32'h0054);
    check_read(coef_addr(active_set[ch], 1));
    model_applied(ch);
    check_read(chan_addr(ch, 16));
    model_write(coef_addr(held_set, 0), 32'h0053);
    check_read(coef_addr(held_set, 0));
    fs_state_vec[2*ch+:2] <= 2'd0;

    $display("tb %s: a restart among sessions in consecutive cycles", NAME);
    events_mode = 0;
    begin
      int others[$];
      for (int c = 1; c < NUM_CH && c <= 17; c++) others.push_back(c);
      hold_sps_commits(others);
      access_at(cycle + 300);
      restart_among_sessions(0, others);

      // Every session within 256 cycles still counts for the 256-cycle rule
      $display("tb %s: %0d restarts and sessions within 256 cycles", NAME, others.size() + 1);
      at = last_apply[others[$]];
      foreach (others[k]) begin
        if (k % 4 == 3 || k == others.size() - 1) begin
          model_write(chan_addr(others[k], 0), 32'h3);
          check_read(chan_addr(others[k], 16));
        end
      end
      access_at(last_apply[others[0]] + RESTART_GAP - 1);
      model_write(chan_addr(others[0], 0), 32'h3);
      if (access_cycle != last_apply[others[0]] + RESTART_GAP - 1) begin
        $error("%s: restart 255 cycles after a session was accepted", NAME);
        errors++;
      end
      access_at(at + RESTART_GAP);
      model_write(chan_addr(others[$], 0), 32'h3);
      if (access_cycle != at + RESTART_GAP || last_apply[others[$]] != at + RESTART_GAP) begin
        $error("%s: restart 256 cycles after a session was refused", NAME);
        errors++;
      end
      foreach (others[k]) fs_state_vec[2*others[k]+:2] <= 2'd0;
    end

    $display("tb %s: a commit in SEARCH waits for sessions while its channel locks", NAME);
    begin
      int others[$] = '{1, 2, 3};
      hold_sps_commits(others);
      fs_state_vec[1:0] <= 2'd0;
      model_write(chan_addr(0, 10), shadow[0][10] ^ 32'h0000_0101);
      access_at(cycle + RESTART_GAP);
      restart_among_sessions(0, others, 32'h5, 1'b1);
      check_read(chan_addr(0, W_STATUS));
      fs_state_vec[1:0] <= 2'd0;
      foreach (others[k]) fs_state_vec[2*others[k]+:2] <= 2'd0;
    end
    events_mode = 1;

    $display("tb %s: reset during an apply", NAME);
    events_mode = 0;
    access_at(cycle + 300);
    fork
      model_write(chan_addr(0, 0), 32'h2);
    join_none
    repeat (8) @(posedge clk);
    rst_n <= 1'b0;
    disable fork;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (4) @(posedge clk);
    if (apply_vec !== '0 || enable_vec !== '0 || epoch_vec !== '0 || pready !== 1'b0) begin
      $error("%s: outputs not idle in reset", NAME);
      errors++;
    end
    rst_n <= 1'b1;
    model_reset();
    count_accept = 0;
    count_discard = 0;
    count_out = 0;
    restart_idx.delete();
    restart_chs.delete();
    cfg_events.delete();
    check_read(16'h0010);
    read_all();
    model_write(chan_addr(0, 0), 32'h1);
    events_mode = 1;
    repeat (200) @(posedge clk);
    read_all();

    $display("tb %s: writes whose access phase spans a reset", NAME);
    events_mode = 0;
    ch = NUM_CH - 2;
    for (int cut = 1; cut <= 14; cut++) begin
      reset_in_stall(ch, 1'b1, cut);
      reset_in_stall(ch, 1'b0, cut);
    end
    $display("tb %s: %0d writes across a reset checked", NAME, reset_span_checks);
    events_mode = 1;
    read_all();

    $display(
        "tb %s: %0d accesses checked, %0d of them on moving registers, irq checked in %0d cycles",
        NAME, checks, window_checks, irq_checks);

    $display("tb %s: %0d accesses checked, %0d held commits, %0d applied, %0d sessions", NAME,
             checks, held_checks, applied_checks, session_checks);
    if (held_checks == 0 || applied_checks == 0) begin
      $error("%s: no held commit was exercised", NAME);
      errors++;
    end
    if (session_checks == 0) begin
      $error("%s: no held commit changed SPS", NAME);
      errors++;
    end
    $display("tb %s: %0d input-rule events", NAME, spacing_events);
    if (spacing_events == 0) begin
      $error("%s: no input-rule event was driven", NAME);
      errors++;
    end
    $display("tb %s: %0d coefficient writes refused only for a disabled channel's held commit",
             NAME, disabled_pending_refusals);
    if (disabled_pending_refusals == 0) begin
      $error("%s: no coefficient write met the set of a disabled channel's held commit", NAME);
      errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_control;

  logic clk = 1'b0;
  logic done_large;
  logic done_small;
  int   errors_large;
  int   errors_small;

  always #1 clk = ~clk;

  control_env #(
      .NUM_CH (64),
      .MAX_SPS(32),
      .NUM_HB (3),
      .NAME   ("large")
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  control_env #(
      .NUM_CH (8),
      .MAX_SPS(16),
      .NUM_HB (2),
      .NAME   ("small")
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  initial begin
    wait (done_large && done_small);
    if (errors_large != 0 || errors_small != 0) begin
      $fatal(1, "FAIL: control, %0d errors", errors_large + errors_small);
    end
    $display("PASS control");
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL: control, timeout");
  end

endmodule
