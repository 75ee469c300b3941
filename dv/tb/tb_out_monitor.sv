// Output stream monitor and TREADY pattern

module tb_out_monitor (
    input  logic        clk,
    input  logic        rst_n,
    input  int          cycle,
    input  logic        m_axis_tvalid,
    output logic        m_axis_tready,
    input  logic [23:0] m_axis_tdata,
    input  logic [ 9:0] m_axis_tuser,
    output longint      beats,
    output longint      channel_beats[64],
    output int          last_beat_cycle
);

  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALL,
    READY_WINDOW
  } ready_mode_t;

  string       path;
  string       mode_name;
  int          file;
  ready_mode_t mode;
  int unsigned rng;
  int          seed;
  int          run_left;
  logic        run_ready;
  string       stall_text;
  int          stall_from[$];
  int          stall_until[$];

  // Parse FIRST-END[,FIRST-END...] into the stall windows
  function automatic void parse_stalls(input string text);
    string part;
    int    dash;
    int    first;
    int    last;
    part = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        dash = -1;
        for (int k = 0; k < part.len(); k++) if (part[k] == "-") dash = k;
        first = dash > 0 ? part.substr(0, dash - 1).atoi() : 0;
        last  = dash > 0 ? part.substr(dash + 1, part.len() - 1).atoi() : 0;
        if (dash <= 0 || last <= first)
          $fatal(1, "monitor: bad stall window '%s' in +stalls=%s", part, text);
        if (stall_until.size() > 0 && first < stall_until[$])
          $fatal(1, "monitor: stall windows in +stalls=%s overlap or are out of order", text);
        stall_from.push_back(first);
        stall_until.push_back(last);
        part = "";
      end else begin
        part = {part, string'(text[i])};
      end
    end
  endfunction

  function automatic logic in_stall(input int at);
    foreach (stall_from[i]) if (at >= stall_from[i] && at < stall_until[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  initial begin
    m_axis_tready   = 1'b0;
    beats           = 0;
    channel_beats   = '{default: 0};
    last_beat_cycle = -1;
    run_left        = 0;
    run_ready       = 1'b1;
    if (!$value$plusargs("dir=%s", path)) $fatal(1, "monitor: +dir= not given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tready=%s", mode_name)) mode_name = "always";
    case (mode_name)
      "always": mode = READY_ALWAYS;
      "random": mode = READY_RANDOM;
      "stall":  mode = READY_STALL;
      "window": mode = READY_WINDOW;
      default:  $fatal(1, "monitor: unknown +tready=%s", mode_name);
    endcase
    if (mode == READY_WINDOW) begin
      if (!$value$plusargs("stalls=%s", stall_text))
        $fatal(1, "monitor: +tready=window needs +stalls=FIRST-END[,FIRST-END...]");
      parse_stalls(stall_text);
      foreach (stall_from[i])
        $display("monitor: TREADY low from cycle %0d to %0d", stall_from[i], stall_until[i] - 1);
    end
    rng = 32'h9E37_79B9 ^ seed;
    if (rng == 0) rng = 1;
    path = {path, "/out.txt"};
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "monitor: cannot write %s", path);
    $display("monitor: TREADY %s, seed %0d, writing %s", mode_name, seed, path);
  end

  // Pick TREADY for the next cycle
  always @(negedge clk) begin
    if (!rst_n) m_axis_tready = 1'b0;
    else begin
      case (mode)
        READY_ALWAYS: m_axis_tready = 1'b1;
        READY_RANDOM: begin
          // Mix single-cycle toggles with short bursts
          if (run_left == 0) begin
            run_ready = next_random() % 2 == 0;
            run_left  = 1 + next_random() % ((next_random() % 4 == 0) ? 64 : 4);
          end
          run_left--;
          m_axis_tready = run_ready;
        end
        READY_WINDOW: m_axis_tready = !in_stall(cycle);
        default: begin
          // Stall for at least 1100 cycles, so a 16-entry FIFO overflows whenever its
          // channel emits a symbol every 64 cycles or faster
          if (run_left == 0) begin
            run_ready = !run_ready;
            run_left  = run_ready ? 5000 + next_random() % 15000 : 1100 + next_random() % 7000;
          end
          run_left--;
          m_axis_tready = run_ready;
        end
      endcase
    end
  end

  // Log each accepted beat
  logic signed [5:0] llr0;
  logic signed [5:0] llr1;
  logic signed [5:0] llr2;

  assign llr0 = m_axis_tdata[5:0];
  assign llr1 = m_axis_tdata[11:6];
  assign llr2 = m_axis_tdata[17:12];

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, m_axis_tuser[5:0], int'(llr0),
              int'(llr1), int'(llr2), m_axis_tuser[7:6], m_axis_tuser[8], m_axis_tuser[9]);
      beats++;
      channel_beats[m_axis_tuser[5:0]]++;
      last_beat_cycle = cycle;
    end
  end

  final $fclose(file);

endmodule
