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
  int          stall_from;
  int          stall_until;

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
      if (!$value$plusargs("stall_from=%d", stall_from) ||
          !$value$plusargs("stall_until=%d", stall_until) || stall_until <= stall_from)
        $fatal(1, "monitor: +tready=window needs +stall_from= below +stall_until=");
      $display("monitor: TREADY low from cycle %0d to %0d", stall_from, stall_until - 1);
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
        READY_WINDOW: m_axis_tready = cycle < stall_from || cycle >= stall_until;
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
