// Tracking probe of the timing and carrier fronts

module tb_track_probe #(
    parameter integer NUM_CH = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ip0_valid,
    input logic [         5:0] ip0_ch,
    input logic                ip0_epoch,
    input logic [         1:0] ip0_ontime,
    input logic [        15:0] ip0_symnum,
    input logic [        15:0] mu0,
    input logic [        15:0] mu1,
    input logic                ip1_valid,
    input logic [         5:0] ip1_ch,
    input logic                ip1_epoch,
    input logic [         1:0] ip1_ontime,
    input logic [        15:0] ip1_symnum,
    input logic [        24:0] angle0,
    input logic [        24:0] angle1,
    input logic                sy_valid,
    input logic [         5:0] sy_ch,
    input logic                sy_epoch,
    input logic                sy_ontime,
    input logic [        15:0] sy_symnum,
    input logic [2*NUM_CH-1:0] fs_state_vec
);

  // Cycles from the interpolator's mu inputs to the timing front's outputs,
  // and from the derotator's angle inputs to the carrier front's outputs
  localparam integer MU_LATENCY = 3;
  localparam integer ANGLE_LATENCY = 5;
  localparam integer RING = 64;

  string              path;
  int                 file;
  longint             lines;

  logic        [15:0] mu0_history    [   0:MU_LATENCY];
  logic        [15:0] mu1_history    [   0:MU_LATENCY];
  logic        [24:0] angle0_history [0:ANGLE_LATENCY];
  logic        [24:0] angle1_history [0:ANGLE_LATENCY];

  // Sessions of each channel, counted at the timing front's output
  logic               seen           [         NUM_CH];
  logic               epoch          [         NUM_CH];
  int                 session        [         NUM_CH];
  int unsigned        samples        [         NUM_CH];

  // Front values of the last on-time outputs, by channel and symbol number
  logic        [15:0] timing_symnum  [         NUM_CH] [RING];
  int                 timing_session [         NUM_CH] [RING];
  int unsigned        timing_sample  [         NUM_CH] [RING];
  logic        [15:0] timing_mu      [         NUM_CH] [RING];
  int                 carrier_session[         NUM_CH] [RING];
  logic        [15:0] carrier_symnum [         NUM_CH] [RING];
  logic        [24:0] carrier_theta  [         NUM_CH] [RING];

  initial begin
    file  = 0;
    lines = 0;
    if ($value$plusargs("track=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "tb_track_probe: cannot open %s", path);
      $fdisplay(file, "# ch session symbol state sample mu theta joined");
      $display("tb_track_probe: writing %s", path);
    end
    foreach (seen[ch]) begin
      seen[ch]    = 1'b0;
      epoch[ch]   = 1'b0;
      session[ch] = 0;
      samples[ch] = 0;
    end
  end

  final begin
    if (file != 0) begin
      $display("tb_track_probe: %0d symbols written", lines);
      $fclose(file);
    end
  end

  // Session of a slot further down the pipeline, from its epoch. A slot of the
  // old epoch can still be in flight when the new session reaches the timing
  // front's output.
  function automatic int session_of(input int slot, input logic slot_epoch);
    return (seen[slot] && epoch[slot] != slot_epoch) ? session[slot] - 1 : session[slot];
  endfunction

  always @(posedge clk) begin
    int   slot;
    int   index;
    int   symbol_session;
    logic joined;
    logic use_second;

    // Shift the lane inputs so that they line up with the slot outputs
    for (int stage = MU_LATENCY; stage > 0; stage--) begin
      mu0_history[stage] = mu0_history[stage-1];
      mu1_history[stage] = mu1_history[stage-1];
    end
    mu0_history[0] = mu0;
    mu1_history[0] = mu1;
    for (int stage = ANGLE_LATENCY; stage > 0; stage--) begin
      angle0_history[stage] = angle0_history[stage-1];
      angle1_history[stage] = angle1_history[stage-1];
    end
    angle0_history[0] = angle0;
    angle1_history[0] = angle1;

    if (file != 0 && !rst_n) begin
      foreach (seen[ch]) begin
        if (seen[ch]) session[ch] = session[ch] + 1;
        seen[ch]    = 1'b0;
        samples[ch] = 0;
      end
    end else if (file != 0) begin
      // Count the session's samples and note each on-time output's instant
      if (ip0_valid) begin
        slot = int'(ip0_ch) % NUM_CH;
        if (seen[slot] && epoch[slot] != ip0_epoch) begin
          session[slot] = session[slot] + 1;
          samples[slot] = 0;
        end
        seen[slot]  = 1'b1;
        epoch[slot] = ip0_epoch;
        if (ip0_ontime != 2'd0) begin
          index = int'(ip0_symnum) % RING;
          timing_symnum[slot][index] = ip0_symnum;
          timing_session[slot][index] = session[slot];
          timing_sample[slot][index] = samples[slot];
          timing_mu[slot][index]      = ip0_ontime[0] ? mu0_history[MU_LATENCY] : mu1_history[MU_LATENCY];
        end
        samples[slot] = samples[slot] + 1;
      end

      // Note the phase that the derotator applied to each on-time output
      if (ip1_valid && ip1_ontime != 2'd0) begin
        slot = int'(ip1_ch) % NUM_CH;
        index = int'(ip1_symnum) % RING;
        use_second = !ip1_ontime[0];
        carrier_session[slot][index] = session_of(slot, ip1_epoch);
        carrier_symnum[slot][index] = ip1_symnum;
        carrier_theta[slot][index]  = use_second ? angle1_history[ANGLE_LATENCY] : angle0_history[ANGLE_LATENCY];
      end

      // Write each symbol as it meets the frame sync, with the state it meets
      if (sy_valid && sy_ontime) begin
        slot = int'(sy_ch) % NUM_CH;
        index = int'(sy_symnum) % RING;
        symbol_session = session_of(slot, sy_epoch);
        joined = timing_symnum[slot][index] == sy_symnum && carrier_symnum[slot][index] == sy_symnum
            && timing_session[slot][index] == symbol_session
            && carrier_session[slot][index] == symbol_session;
        $fdisplay(file, "%0d %0d %0d %0d %0d %0d %0d %0d", slot, symbol_session, sy_symnum,
                  fs_state_vec[2*slot+:2], timing_sample[slot][index], timing_mu[slot][index],
                  carrier_theta[slot][index], joined);
        lines = lines + 1;
      end
    end
  end

endmodule

bind ipk_demod tb_track_probe #(
    .NUM_CH(NUM_CH)
) u_track_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .ip0_valid   (ip0_valid),
    .ip0_ch      (ip0_ch),
    .ip0_epoch   (ip0_epoch),
    .ip0_ontime  (ip0_ontime),
    .ip0_symnum  (ip0_symnum),
    .mu0         (u_timing_front.u_farrow.mu0),
    .mu1         (u_timing_front.u_farrow.mu1),
    .ip1_valid   (ip1_valid),
    .ip1_ch      (ip1_ch),
    .ip1_epoch   (ip1_epoch),
    .ip1_ontime  (ip1_ontime),
    .ip1_symnum  (ip1_symnum),
    .angle0      (u_carrier_front.u_cordic0.s_angle),
    .angle1      (u_carrier_front.u_cordic1.s_angle),
    .sy_valid    (sy_valid),
    .sy_ch       (sy_ch),
    .sy_epoch    (sy_epoch),
    .sy_ontime   (sy_ontime),
    .sy_symnum   (sy_symnum),
    .fs_state_vec(fs_state_vec)
);
