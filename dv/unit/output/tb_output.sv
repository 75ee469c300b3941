// Output FIFO unit testbench


module output_env #(
    parameter integer NUM_CH = 64,
    parameter string  NAME   = "large"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam integer FIFO_DEPTH = 16;
  localparam integer RESTART_SPACING = 18;
  localparam integer PILE_RESTARTS = 6;

  typedef struct {
    logic [21:0] entry;
    int seq;
  } symbol_t;

  logic rst_n = 1'b0;
  logic [NUM_CH-1:0] epoch_vec = '0;
  logic restart_valid = 1'b0;
  logic [5:0] restart_ch = '0;
  logic s_dm_valid = 1'b0;
  logic [5:0] s_dm_ch = '0;
  logic s_dm_epoch = 1'b0;
  logic [17:0] s_dm_llr = '0;
  logic [1:0] s_dm_mod = '0;
  logic s_dm_sof = 1'b0;
  logic s_dm_slip = 1'b0;
  logic m_axis_tready = 1'b0;
  wire m_axis_tvalid;
  wire [23:0] m_axis_tdata;
  wire [9:0] m_axis_tuser;
  wire out_symbol;
  wire drop_symbol_valid;
  wire [5:0] drop_symbol_ch;
  wire drop_frame_valid;
  wire [5:0] drop_frame_ch;
  wire drop_flush_valid;
  wire [5:0] drop_flush_ch;
  wire [4:0] drop_flush_count;

  ipk_output #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .epoch_vec        (epoch_vec),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .s_dm_valid       (s_dm_valid),
      .s_dm_ch          (s_dm_ch),
      .s_dm_epoch       (s_dm_epoch),
      .s_dm_llr         (s_dm_llr),
      .s_dm_mod         (s_dm_mod),
      .s_dm_sof         (s_dm_sof),
      .s_dm_slip        (s_dm_slip),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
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

  // Stimulus state
  int seq[NUM_CH];
  int frame_pos[NUM_CH];
  int frame_len[NUM_CH];
  int last_ch = -1;
  int rate[NUM_CH];
  int ready_percent = 100;
  bit restarts_on = 1'b0;

  // Reference model
  symbol_t pending[NUM_CH][$];
  bit staged_valid = 1'b0;
  logic [5:0] staged_ch;
  logic staged_epoch;
  symbol_t staged_symbol;
  int model_drops[NUM_CH];
  int model_frames[NUM_CH];
  int seen_drops[NUM_CH];
  int seen_frames[NUM_CH];
  int delivered[NUM_CH];
  int whole_after_drop[NUM_CH];
  int run_after_drop[NUM_CH];
  bit restarted[NUM_CH];
  int beats = 0;
  int out_pulses = 0;
  int flushed = 0;

  task automatic clear_model();
    staged_valid = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pending[ch].delete();
      model_drops[ch] = 0;
      model_frames[ch] = 0;
      seen_drops[ch] = 0;
      seen_frames[ch] = 0;
      delivered[ch] = 0;
      whole_after_drop[ch] = 0;
      run_after_drop[ch] = -1;
      restarted[ch] = 1'b0;
    end
  endtask

  // Account for a run of dropped symbols ahead of a delivered one
  task automatic take_gap(int ch, int gap);
    if (gap == 0) return;
    model_drops[ch] += gap;
    model_frames[ch] += 1;
    for (int k = 1; k < gap; k++) begin
      if (pending[ch][k].entry[20]) model_frames[ch] += 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_axis_tvalid) begin
        $error("%s: TVALID high during reset", NAME);
        errors++;
      end
      clear_model();
    end else begin
      // Symbols enter the FIFO one cycle after they are offered
      if (staged_valid && staged_epoch == epoch_vec[staged_ch] &&
          !(restart_valid && restart_ch == staged_ch)) begin
        pending[staged_ch].push_back(staged_symbol);
      end
      staged_valid = s_dm_valid;
      staged_ch = s_dm_ch;
      staged_epoch = s_dm_epoch;
      staged_symbol.entry = {s_dm_slip, s_dm_sof, s_dm_mod, s_dm_llr};
      staged_symbol.seq = int'(s_dm_llr[15:0]);

      // Delivered beat: find it, everything ahead of it was dropped
      if (m_axis_tvalid && m_axis_tready) begin
        int ch;
        int pos;
        ch  = int'(m_axis_tuser[5:0]);
        pos = -1;
        beats++;
        for (int k = 0; k < pending[ch].size(); k++) begin
          if (pending[ch][k].entry == {m_axis_tuser[9:6], m_axis_tdata[17:0]}) begin
            pos = k;
            break;
          end
        end
        if (pos < 0 || m_axis_tdata[23:18] != 0) begin
          $error("%s: beat ch %0d seq %0d not expected (duplicate, order or data)", NAME, ch,
                 m_axis_tdata[15:0]);
          errors++;
        end else begin
          if (pos > 0 && !restarted[ch] && !m_axis_tuser[8]) begin
            $error("%s: ch %0d resumed after a drop without a frame start", NAME, ch);
            errors++;
          end
          take_gap(ch, pos);
          if (pos > 0) begin
            run_after_drop[ch] = 0;
          end else if (run_after_drop[ch] >= 0) begin
            if (m_axis_tuser[8] && run_after_drop[ch] > 0) begin
              whole_after_drop[ch]++;
              run_after_drop[ch] = -1;
            end else begin
              run_after_drop[ch]++;
            end
          end
          for (int k = 0; k <= pos; k++) void'(pending[ch].pop_front());
          delivered[ch]++;
        end
      end

      // Restart: the beat on m_axis stays, the rest of the channel is flushed
      if (restart_valid) begin
        int ch;
        symbol_t keep[$];
        ch = int'(restart_ch);
        keep.delete();
        restarted[ch] = 1'b1;
        for (int k = 0; k < pending[ch].size(); k++) begin
          if (m_axis_tvalid && !m_axis_tready && m_axis_tuser[5:0] == restart_ch &&
              pending[ch][k].entry == {m_axis_tuser[9:6], m_axis_tdata[17:0]}) begin
            keep.push_back(pending[ch][k]);
          end else begin
            model_drops[ch]++;
            flushed++;
          end
        end
        pending[ch] = keep;
      end

      if (drop_symbol_valid) seen_drops[drop_symbol_ch]++;
      if (drop_flush_valid) seen_drops[drop_flush_ch] += int'(drop_flush_count);
      if (drop_frame_valid) begin
        seen_frames[drop_frame_ch]++;
        if (!restarted[drop_frame_ch] && pending[drop_frame_ch].size() < FIFO_DEPTH) begin
          $error("%s: ch %0d dropped a frame with only %0d symbols waiting", NAME, drop_frame_ch,
                 pending[drop_frame_ch].size());
          errors++;
        end
      end
      if (out_symbol) out_pulses++;
    end
  end

  // Drive one cycle of input; a channel never uses two cycles in a row
  task automatic drive_cycle();
    int ch;
    int pick;
    int total;
    total = 0;
    for (int c = 0; c < NUM_CH; c++) if (c != last_ch) total += rate[c];
    pick = $urandom_range(0, 999);
    ch   = -1;
    if (pick < total) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (c != last_ch) begin
          if (pick < rate[c]) begin
            ch = c;
            break;
          end
          pick -= rate[c];
        end
      end
    end
    last_ch = ch;
    m_axis_tready <= ($urandom_range(0, 99) < ready_percent);
    if (ch < 0) begin
      s_dm_valid <= 1'b0;
      s_dm_llr   <= 18'($urandom);
      return;
    end
    s_dm_valid <= 1'b1;
    s_dm_ch    <= 6'(ch);
    s_dm_epoch <= epoch_vec[ch];
    s_dm_mod   <= 2'($urandom);
    s_dm_slip  <= 1'($urandom_range(0, 9) == 0);
    s_dm_sof   <= (frame_pos[ch] == 0);
    s_dm_llr   <= {2'($urandom), 16'(seq[ch])};
    seq[ch]       = (seq[ch] + 1) % 65536;
    frame_pos[ch] = (frame_pos[ch] + 1) % frame_len[ch];
  endtask

  // Restart a channel now and then, with its epoch flipped in the same cycle
  task automatic maybe_restart();
    if (restarts_on && $urandom_range(0, 99) == 0) begin
      int ch;
      ch = $urandom_range(0, NUM_CH - 1);
      restart_valid <= 1'b1;
      restart_ch <= 6'(ch);
      epoch_vec[ch] <= ~epoch_vec[ch];
      frame_pos[ch] = 0;
    end else begin
      restart_valid <= 1'b0;
    end
  endtask

  // Restart one channel in the next cycle
  task automatic restart_channel(int ch);
    @(posedge clk);
    drive_cycle();
    restart_valid <= 1'b1;
    restart_ch <= 6'(ch);
    epoch_vec[ch] <= ~epoch_vec[ch];
    frame_pos[ch] = 0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      drive_cycle();
      maybe_restart();
    end
  endtask

  // Drain until the stream has been idle for a while
  task automatic drain();
    int idle;
    @(posedge clk);
    s_dm_valid <= 1'b0;
    restart_valid <= 1'b0;
    m_axis_tready <= 1'b1;
    idle = 0;
    while (idle < 100) begin
      @(posedge clk);
      idle = m_axis_tvalid ? 0 : idle + 1;
    end
  endtask

  // Compare drop counts once everything has drained
  task automatic check_totals(string phase);
    int drops;
    drops = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      take_gap(ch, pending[ch].size());
      pending[ch].delete();
      if (seen_drops[ch] != model_drops[ch]) begin
        $error("%s %s: ch %0d dropped %0d symbols, model %0d", NAME, phase, ch, seen_drops[ch],
               model_drops[ch]);
        errors++;
      end
      if (!restarted[ch] && seen_frames[ch] != model_frames[ch]) begin
        $error("%s %s: ch %0d dropped %0d frames, model %0d", NAME, phase, ch, seen_frames[ch],
               model_frames[ch]);
        errors++;
      end
      drops += seen_drops[ch];
    end
    if (out_pulses != beats) begin
      $error("%s %s: %0d out_symbol pulses for %0d beats", NAME, phase, out_pulses, beats);
      errors++;
    end
    $display("tb %s: %s done, %0d beats, %0d drops, %0d flushed", NAME, phase, beats, drops,
             flushed);
  endtask

  task automatic set_rates(int hot, int hot_rate, int cold_rate);
    for (int ch = 0; ch < NUM_CH; ch++) rate[ch] = (ch == hot) ? hot_rate : cold_rate;
  endtask

  initial begin
    int hot;
    done   = 1'b0;
    errors = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      seq[ch] = 0;
      frame_pos[ch] = 0;
      frame_len[ch] = $urandom_range(8, 40);
    end
    clear_model();
    repeat (4) @(posedge clk);

    // Offer a symbol during reset and one in the first cycle after it
    s_dm_valid <= 1'b1;
    s_dm_ch    <= 6'd1;
    @(posedge clk);
    rst_n <= 1'b1;
    set_rates(-1, 0, 400 / NUM_CH + 1);
    ready_percent = 100;
    $display("tb %s: symbol in the first cycle after reset", NAME);
    drive_cycle();
    run(300);
    drain();
    check_totals("first cycle");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (seen_drops[ch] != 0) begin
        $error("%s: drop without backpressure on ch %0d", NAME, ch);
        errors++;
      end
    end
    if (beats == 0) errors++;

    // One channel overflows while the others flow
    clear_model();
    beats = 0;
    out_pulses = 0;
    hot = NUM_CH / 2 + 1;
    $display("tb %s: channel %0d overflows under backpressure", NAME, hot);
    set_rates(hot, 480, 120 / NUM_CH + 1);
    ready_percent = 40;
    run(6000);
    set_rates(hot, 480, 0);
    ready_percent = 100;
    run(400);
    drain();
    check_totals("overflow");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch != hot && seen_drops[ch] != 0) begin
        $error("%s: ch %0d dropped while only ch %0d should", NAME, ch, hot);
        errors++;
      end
    end
    if (seen_frames[hot] == 0 || whole_after_drop[hot] == 0) begin
      $error("%s: hot channel saw %0d frame drops and %0d whole frames after a drop", NAME,
             seen_frames[hot], whole_after_drop[hot]);
      errors++;
    end

    // Restarts in mid-traffic with random backpressure
    clear_model();
    beats = 0;
    out_pulses = 0;
    $display("tb %s: restarts in mid-traffic", NAME);
    set_rates(3 % NUM_CH, 300, 600 / NUM_CH + 1);
    ready_percent = 45;
    restarts_on   = 1'b1;
    run(8000);
    restarts_on = 1'b0;
    drain();
    check_totals("restart");
    if (flushed == 0) begin
      $error("%s: no restart flushed anything", NAME);
      errors++;
    end

    // Restarts pile up while an offered symbol is dropped in every cycle; a restarted
    // channel stays quiet, so its refill never leaves a cycle free of drops
    clear_model();
    beats = 0;
    out_pulses = 0;
    flushed = 0;
    $display("tb %s: restarts while every FIFO overflows", NAME);
    for (int ch = 0; ch < NUM_CH; ch++) frame_pos[ch] = 0;
    set_rates(-1, 0, 1000 / (NUM_CH - 1) + 1);
    ready_percent = 0;
    run(2 * FIFO_DEPTH * NUM_CH);
    for (int k = 0; k < PILE_RESTARTS; k++) begin
      restart_channel(k);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        rate[ch] = (ch <= k) ? 0 : 1000 / (NUM_CH - k - 2) + 1;
      end
      run(RESTART_SPACING - 1);
    end
    drain();
    check_totals("restart pile-up");
    if (flushed < PILE_RESTARTS * FIFO_DEPTH) begin
      $error("%s: restarts flushed only %0d symbols", NAME, flushed);
      errors++;
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    $display("tb %s: reset in mid-traffic", NAME);
    ready_percent = 20;
    run(500);
    rst_n <= 1'b0;
    epoch_vec <= '0;
    run(5);
    rst_n <= 1'b1;
    beats = 0;
    out_pulses = 0;
    flushed = 0;
    ready_percent = 60;
    run(2000);
    drain();
    check_totals("after reset");

    done = 1'b1;
  end

endmodule

// Round-robin pick against a cyclic search
module arbiter_env #(
    parameter integer NUM_CH = 64,
    parameter string  NAME   = "large"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam integer IDX_W = $clog2(NUM_CH);

  logic [NUM_CH-1:0] request = '0;
  logic [IDX_W-1:0] last = '0;
  wire [IDX_W-1:0] grant;
  wire found;

  ipk_output_arbiter #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .request(request),
      .last   (last),
      .grant  (grant),
      .found  (found)
  );

  initial begin
    int want;
    done   = 1'b0;
    errors = 0;
    for (int k = 0; k < 20000; k++) begin
      @(posedge clk);
      for (int ch = 0; ch < NUM_CH; ch++) request[ch] = ($urandom_range(0, 99) < (k % 10) * 5);
      last = IDX_W'($urandom_range(0, NUM_CH - 1));
      #0.1;
      want = -1;
      for (int step = 1; step <= NUM_CH; step++) begin
        if (request[(last+step)%NUM_CH]) begin
          want = (last + step) % NUM_CH;
          break;
        end
      end
      if (found !== (want >= 0) || (want >= 0 && grant !== IDX_W'(want))) begin
        $error("%s arbiter: request %h last %0d gave %0d, expected %0d", NAME, request, last,
               grant, want);
        errors++;
      end
    end
    $display("tb %s: 20000 arbiter picks checked", NAME);
    done = 1'b1;
  end

endmodule

module tb_output;

  logic clk = 1'b0;
  logic done_large;
  logic done_small;
  int   errors_large;
  int   errors_small;

  always #1 clk = ~clk;

  output_env #(
      .NUM_CH(64),
      .NAME  ("large")
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  output_env #(
      .NUM_CH(8),
      .NAME  ("small")
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  arbiter_env #(
      .NUM_CH(64),
      .NAME  ("large")
  ) u_arb_large (
      .clk   (clk),
      .done  (done_arb_large),
      .errors(errors_arb_large)
  );

  arbiter_env #(
      .NUM_CH(8),
      .NAME  ("small")
  ) u_arb_small (
      .clk   (clk),
      .done  (done_arb_small),
      .errors(errors_arb_small)
  );

  initial begin
    wait (done_large && done_small && done_arb_large && done_arb_small);
    if (errors_large + errors_small + errors_arb_large + errors_arb_small != 0) begin
      $fatal(1, "FAIL: output, %0d errors",
             errors_large + errors_small + errors_arb_large + errors_arb_small);
    end
    $display("PASS output");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL: output, timeout");
  end

endmodule
