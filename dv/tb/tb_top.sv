// Demodulator top-level testbench

module tb_top #(
    parameter integer NUM_CH  = 64,
    parameter integer MAX_SPS = 32
);

  timeunit 1ns; timeprecision 1ps;

  localparam real CLK_PERIOD = 3.0;
  localparam integer RESET_CYCLES = 16;
  localparam integer DRAIN_CYCLES = 4000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        active = 1'b0;
  int          cycle;
  int          reset_at;
  int          reset_length;
  int          resets[$];
  string       reset_list;

  logic        s_axis_tvalid;
  logic [31:0] s_axis_tdata;
  logic [ 5:0] s_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [23:0] m_axis_tdata;
  logic [ 9:0] m_axis_tuser;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [15:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  logic        s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pslverr;
  logic        irq;

  logic        slots_done;
  logic        apb_done;
  longint      beats_in;
  longint      beats_out;
  longint      channel_beats_out[64];
  int          last_beat_cycle;
  int          apb_transfers;
  int          apb_refused;
  int          apb_mismatches;
  int          drain;
  int          idle_cycles;
  logic [63:0] signature;

  // Clock and reset
  always #(CLK_PERIOD / 2) clk = ~clk;

  initial begin
    // Take one reset cycle or a comma-separated list, in increasing order
    reset_at = -1;
    if ($value$plusargs("reset_at=%s", reset_list)) begin
      int from;
      from = 0;
      for (int i = 0; i <= reset_list.len(); i++) begin
        if (i == reset_list.len() || reset_list[i] == ",") begin
          resets.push_back(reset_list.substr(from, i - 1).atoi());
          from = i + 1;
        end
      end
      foreach (resets[i])
        if (resets[i] <= 0 || (i > 0 && resets[i] <= resets[i-1] + RESET_CYCLES))
          $fatal(1, "tb_top: bad reset list %s", reset_list);
      reset_at = resets[$];
    end
    if (!$value$plusargs("reset_length=%d", reset_length)) reset_length = RESET_CYCLES;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n  <= 1'b1;
    active <= 1'b1;
  end

  // Cycle 0 is the first cycle with rst_n high. Cycles count on through a later reset.
  always @(posedge clk) cycle <= active ? cycle + 1 : 0;

  // Resets in mid-traffic, each for cycles r to r + reset_length - 1
  always @(posedge clk) begin
    if (active) begin
      foreach (resets[i]) begin
        if (cycle + 1 == resets[i]) begin
          rst_n <= 1'b0;
          $display("tb_top: reset from cycle %0d for %0d cycles", resets[i], reset_length);
        end
        if (cycle + 1 == resets[i] + reset_length) rst_n <= 1'b1;
      end
    end
  end

  ipk_demod #(
      .NUM_CH (NUM_CH),
      .MAX_SPS(MAX_SPS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  tb_channelizer u_channelizer (
      .clk          (clk),
      .active       (active),
      .cycle        (cycle),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .done         (slots_done),
      .beats        (beats_in)
  );

  tb_apb_driver u_apb_driver (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .psel         (s_apb_psel),
      .penable      (s_apb_penable),
      .pwrite       (s_apb_pwrite),
      .paddr        (s_apb_paddr),
      .pwdata       (s_apb_pwdata),
      .pstrb        (s_apb_pstrb),
      .pprot        (s_apb_pprot),
      .pready       (s_apb_pready),
      .prdata       (s_apb_prdata),
      .pslverr      (s_apb_pslverr),
      .irq          (irq),
      .beats_out    (beats_out),
      .channel_beats(channel_beats_out),
      .done         (apb_done),
      .transfers    (apb_transfers),
      .refused      (apb_refused),
      .mismatches   (apb_mismatches)
  );

  tb_out_monitor u_out_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .beats          (beats_out),
      .channel_beats  (channel_beats_out),
      .last_beat_cycle(last_beat_cycle)
  );

  tb_watchdog u_watchdog (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .stimulus_done(slots_done),
      .m_axis_tvalid(m_axis_tvalid),
      .beats_out    (beats_out)
  );

  tb_output_signature u_output_signature (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq),
      .signature    (signature)
  );

  initial begin
    if (!$value$plusargs("drain=%d", drain)) drain = DRAIN_CYCLES;
    idle_cycles = 0;
    $display("tb_top: NUM_CH %0d, MAX_SPS %0d, reset for %0d cycles", NUM_CH, MAX_SPS, RESET_CYCLES);
  end

  // Finish once the stimulus is replayed and the output has been idle for the drain time
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_tvalid || !slots_done || !apb_done || cycle < reset_at + reset_length)
        idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles >= drain) begin
        $display("tb_top: %0d beats in, %0d beats out, %0d APB transfers (%0d refused), %0d cycles",
                 beats_in, beats_out, apb_transfers, apb_refused, cycle);
        $display("tb_top: last output beat in cycle %0d", last_beat_cycle);
        $display("tb_top: output signature %016h", signature);
        // End a run with APB mismatches through $finish too, so that its output files are complete
        if (apb_mismatches > 0) $display("TB FAIL: %0d APB mismatches", apb_mismatches);
        else $display("TB PASS");
        $finish;
      end
    end
  end

  // Progress report
  always @(posedge clk) begin
    if (rst_n && cycle > 0 && cycle % 100000 == 0)
      $display("tb_top: cycle %0d, %0d beats in, %0d beats out", cycle, beats_in, beats_out);
  end

endmodule
