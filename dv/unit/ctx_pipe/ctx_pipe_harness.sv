// Context pipe stimulus and reference model

module ctx_pipe_harness #(
    parameter string              NAME        = "ctx_pipe",
    parameter integer             WIDTH       = 32,
    parameter integer             NUM_CH      = 64,
    parameter integer             CH_W        = 6,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter integer             SEED        = 1,
    parameter integer             PHASES      = 48,
    parameter integer             PHASE_LEN   = 1200,
    parameter integer             FORWARD     = 1
) (
    input  logic clk,
    output logic done
);

  timeunit 1ns; timeprecision 1ps;

  localparam integer MAX_LAG = 4;
  localparam integer RESET_PHASE = PHASES / 2;

  // Slot patterns
  localparam integer PAT_SINGLE = 0;
  localparam integer PAT_EVERY_SECOND = 1;
  localparam integer PAT_HOT_SET = 2;
  localparam integer PAT_RANDOM = 3;
  localparam integer PAT_ROUND_ROBIN = 4;
  localparam integer PAT_FIXED_DISTANCE = 5;
  localparam integer NUM_PATTERNS = 6;

  logic             rst_n;
  logic             rd_valid;
  logic [ CH_W-1:0] rd_ch;
  logic [WIDTH-1:0] rd_data;
  logic             rd_fresh;
  logic             wr_valid;
  logic [ CH_W-1:0] wr_ch;
  logic [WIDTH-1:0] wr_data;
  logic             restart_valid;
  logic [ CH_W-1:0] restart_ch;

  ipk_ctx_pipe #(
      .WIDTH      (WIDTH),
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .RESET_VALUE(RESET_VALUE),
      .FORWARD    (FORWARD)
  ) u_dut (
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

  // Reference model
  logic        [WIDTH-1:0] model_data               [ NUM_CH];
  logic                    model_fresh              [ NUM_CH];

  // Read in flight
  logic                    check_valid;
  logic        [ CH_W-1:0] check_ch;
  logic        [WIDTH-1:0] check_data;
  logic                    check_fresh;

  // Write-back pipe of visited channels
  logic                    lag_valid                [MAX_LAG];
  logic        [ CH_W-1:0] lag_ch                   [MAX_LAG];

  // Phase settings
  int unsigned             pattern;
  int unsigned             lag;
  int unsigned             restart_rate;
  int unsigned             idle_rate;
  int unsigned             hot_size;
  logic        [ CH_W-1:0] hot_ch                   [      4];
  logic        [ CH_W-1:0] anchor_ch;
  int unsigned             distance;
  int unsigned             rr_ch;

  int unsigned             rng;
  int                      cycle;
  int                      phase;
  int                      phase_cycle;
  int                      reset_left;

  // Case counters
  int unsigned             reads_checked;
  int unsigned             fresh_reads;
  int unsigned             same_cycle_forwards;
  int unsigned             distance1_reads;
  int unsigned             distance2_reads;
  int unsigned             restart_reads;
  int unsigned             restart_write_collisions;
  int unsigned             mid_run_resets;

  logic                    prev_wr_valid            [      2];
  logic        [ CH_W-1:0] prev_wr_ch               [      2];

  // Last visit, for pipes without forwarding
  logic                    last_visit_valid;
  logic        [ CH_W-1:0] last_visit_ch;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return next_random() % range;
  endfunction

  function automatic logic [CH_W-1:0] random_ch();
    return CH_W'(pick(NUM_CH));
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32)
    value[bit_index+:32] = next_random();
    // Write the reset value now and then so that only rd_fresh tells the cases apart
    if (pick(16) == 0) return RESET_VALUE;
    return value[WIDTH-1:0];
  endfunction

  // Choose the slot pattern and write lag of one phase
  task automatic start_phase();
    pattern = pick(NUM_PATTERNS);
    lag     = pick(MAX_LAG + 1);
    // Write one cycle after the read, as the design does for a pipe without forwarding
    if (FORWARD == 0) lag = 1;
    // A restart rate of 0 turns restarts off
    restart_rate = (pick(3) == 0) ? 0 : (pick(2) == 0) ? 8 : 64;
    idle_rate    = pick(4);
    hot_size     = 1 + pick(4);
    for (int i = 0; i < 4; i++) hot_ch[i] = random_ch();
    anchor_ch = random_ch();
    distance  = 1 + pick(6);
    rr_ch     = pick(NUM_CH);
    if ($test$plusargs("verbose"))
      $display(
          "%s: phase %0d pattern %0d lag %0d restart rate %0d hot %0d distance %0d",
          NAME,
          phase,
          pattern,
          lag,
          restart_rate,
          hot_size,
          distance
      );
  endtask

  // Channel visited in this slot, or none
  task automatic pick_visit(output logic valid, output logic [CH_W-1:0] ch);
    valid = 1'b1;
    ch    = '0;
    case (pattern)
      PAT_SINGLE: ch = anchor_ch;
      PAT_EVERY_SECOND: begin
        if (phase_cycle % 2 == 0) ch = anchor_ch;
        else begin
          ch    = random_ch();
          valid = ch != anchor_ch && pick(4) >= idle_rate;
        end
      end
      PAT_HOT_SET: begin
        ch    = hot_ch[pick(hot_size)];
        valid = pick(8) >= idle_rate;
      end
      PAT_RANDOM: begin
        ch    = random_ch();
        valid = pick(4) >= idle_rate;
      end
      PAT_ROUND_ROBIN: begin
        ch    = CH_W'(rr_ch);
        rr_ch = (rr_ch + 1) % NUM_CH;
      end
      PAT_FIXED_DISTANCE: ch = CH_W'((int'(anchor_ch) + phase_cycle % distance) % NUM_CH);
      default: ch = anchor_ch;
    endcase

    // Keep the input rule for a pipe without forwarding: no channel in two consecutive slots
    if (FORWARD == 0 && last_visit_valid && ch == last_visit_ch) valid = 1'b0;
    last_visit_valid = valid;
    last_visit_ch    = ch;
  endtask

  // Drive idle inputs
  task automatic drive_idle();
    rd_valid      <= 1'b0;
    rd_ch         <= '0;
    wr_valid      <= 1'b0;
    wr_ch         <= '0;
    wr_data       <= '0;
    restart_valid <= 1'b0;
    restart_ch    <= '0;
  endtask

  task automatic clear_lag();
    for (int i = 0; i < MAX_LAG; i++) begin
      lag_valid[i] = 1'b0;
      lag_ch[i]    = '0;
    end
    last_visit_valid = 1'b0;
    last_visit_ch    = '0;
  endtask

  // Drive the next cycle's read, write and restart
  task automatic drive_slot();
    logic            visit_valid;
    logic [CH_W-1:0] visit_ch;
    logic            next_wr_valid;
    logic [CH_W-1:0] next_wr_ch;
    logic            next_restart_valid;
    logic [CH_W-1:0] next_restart_ch;

    pick_visit(visit_valid, visit_ch);

    // Write back each visit after the phase's lag, or write freely when the lag is 0
    if (lag == 0) begin
      next_wr_valid = pick(4) != 0;
      next_wr_ch    = (pick(2) == 0) ? visit_ch : hot_ch[pick(hot_size)];
    end else begin
      next_wr_valid = lag_valid[lag-1] && pick(16) != 0;
      next_wr_ch    = lag_ch[lag-1];
    end
    for (int i = MAX_LAG - 1; i > 0; i--) begin
      lag_valid[i] = lag_valid[i-1];
      lag_ch[i]    = lag_ch[i-1];
    end
    lag_valid[0] = visit_valid;
    lag_ch[0]    = visit_ch;

    // Restart the written, the read or any channel
    next_restart_valid = restart_rate != 0 && pick(restart_rate) == 0;
    case (pick(
        4
    ))
      0, 1:    next_restart_ch = next_wr_ch;
      2:       next_restart_ch = visit_ch;
      default: next_restart_ch = random_ch();
    endcase

    rd_valid      <= visit_valid && pick(16) != 0;
    rd_ch         <= visit_ch;
    wr_valid      <= next_wr_valid;
    wr_ch         <= next_wr_ch;
    wr_data       <= random_data();
    restart_valid <= next_restart_valid;
    restart_ch    <= next_restart_ch;
  endtask

  // Compare the read returned in this cycle
  task automatic check_read();
    if (rd_fresh !== check_fresh || rd_data !== check_data) begin
      $fatal(1, "%s: cycle %0d channel %0d: expected fresh %0b data %h, got fresh %0b data %h",
             NAME, cycle, check_ch, check_fresh, check_data, rd_fresh, rd_data);
    end
    reads_checked++;
    if (check_fresh) fresh_reads++;
  endtask

  // Record this cycle's request and update the model
  task automatic model_cycle();
    logic write_hit;
    logic restart_hit;

    write_hit   = wr_valid && wr_ch == rd_ch;
    restart_hit = restart_valid && restart_ch == rd_ch;
    check_valid <= rd_valid;
    check_ch    <= rd_ch;
    if (restart_hit || (!write_hit && model_fresh[rd_ch])) begin
      check_fresh <= 1'b1;
      check_data  <= RESET_VALUE;
    end else begin
      check_fresh <= 1'b0;
      check_data  <= write_hit ? wr_data : model_data[rd_ch];
    end

    if (rd_valid) begin
      if (write_hit && !restart_hit) same_cycle_forwards++;
      if (restart_hit) restart_reads++;
      if (prev_wr_valid[0] && prev_wr_ch[0] == rd_ch) distance1_reads++;
      if (prev_wr_valid[1] && prev_wr_ch[1] == rd_ch) distance2_reads++;
    end
    if (restart_valid && wr_valid && restart_ch == wr_ch) restart_write_collisions++;
    prev_wr_valid[1] = prev_wr_valid[0];
    prev_wr_ch[1]    = prev_wr_ch[0];
    prev_wr_valid[0] = wr_valid;
    prev_wr_ch[0]    = wr_ch;

    if (wr_valid) begin
      model_data[wr_ch]  = wr_data;
      model_fresh[wr_ch] = 1'b0;
    end
    if (restart_valid) model_fresh[restart_ch] = 1'b1;
  endtask

  task automatic model_reset();
    for (int ch = 0; ch < NUM_CH; ch++) model_fresh[ch] = 1'b1;
    check_valid <= 1'b0;
    prev_wr_valid[0] = 1'b0;
    prev_wr_valid[1] = 1'b0;
    clear_lag();
  endtask

  // Require every forwarding case to have been reached
  task automatic report();
    $display(
        "%s: %0d reads checked, %0d fresh, %0d same-cycle forwards, %0d at distance 1, %0d at distance 2, %0d restart reads, %0d restart-write collisions, %0d resets",
        NAME, reads_checked, fresh_reads, same_cycle_forwards, distance1_reads, distance2_reads,
        restart_reads, restart_write_collisions, mid_run_resets);
    if (fresh_reads == 0 || (FORWARD != 0 && same_cycle_forwards == 0) || distance1_reads == 0 ||
        distance2_reads == 0 || restart_reads == 0 || restart_write_collisions == 0 ||
        mid_run_resets == 0 || reads_checked < PHASES * PHASE_LEN / 4)
      $fatal(1, "%s: a forwarding case was not reached", NAME);
    if (FORWARD == 0 && same_cycle_forwards != 0)
      $fatal(1, "%s: a read met a write of its channel in a pipe without forwarding", NAME);
  endtask

  initial begin
    rng = SEED;
    for (int i = 0; i < 8; i++) void'(next_random());
    rst_n                    = 1'b0;
    done                     = 1'b0;
    cycle                    = 0;
    phase                    = 0;
    phase_cycle              = 0;
    reset_left               = 4;
    check_valid              = 1'b0;
    reads_checked            = 0;
    fresh_reads              = 0;
    same_cycle_forwards      = 0;
    distance1_reads          = 0;
    distance2_reads          = 0;
    restart_reads            = 0;
    restart_write_collisions = 0;
    mid_run_resets           = 0;
    drive_idle();
    model_reset();
    start_phase();
  end

  always @(posedge clk) begin
    if (!done) begin
      cycle <= cycle + 1;
      if (!rst_n) begin
        model_reset();
        if (reset_left > 0) begin
          reset_left <= reset_left - 1;
          drive_idle();
        end else begin
          rst_n <= 1'b1;
          drive_slot();
        end
      end else begin
        if (check_valid) check_read();
        model_cycle();
        phase_cycle++;
        if (phase_cycle == PHASE_LEN) begin
          phase_cycle = 0;
          phase++;
          if (phase % 16 == 0) $display("%s: phase %0d of %0d", NAME, phase, PHASES);
          if (phase < PHASES) start_phase();
        end
        if (phase == PHASES) begin
          report();
          done <= 1'b1;
          drive_idle();
        end else if (phase == RESET_PHASE && phase_cycle == 0) begin
          // Reset in mid-traffic, then expect every channel fresh again
          $display("%s: reset in mid-traffic at cycle %0d", NAME, cycle);
          mid_run_resets++;
          rst_n      <= 1'b0;
          reset_left <= 2;
          drive_idle();
        end else begin
          drive_slot();
        end
      end
    end
  end

endmodule
