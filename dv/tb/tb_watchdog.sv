// Run length and output progress watchdog

module tb_watchdog (
    input logic   clk,
    input logic   rst_n,
    input int     cycle,
    input logic   stimulus_done,
    input logic   m_axis_tvalid,
    input longint beats_out
);

  int budget;
  int quiet_limit;
  int first_output;
  int quiet_cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", budget)) $fatal(1, "watchdog: +cycles= not given");
    if (!$value$plusargs("quiet=%d", quiet_limit)) quiet_limit = 0;
    if (!$value$plusargs("first_output=%d", first_output)) first_output = -1;
    quiet_cycles = 0;
    $display("watchdog: budget %0d cycles, quiet limit %0d", budget, quiet_limit);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle >= budget) $fatal(1, "watchdog: run exceeds its budget of %0d cycles", budget);

      // Count cycles without an output offer while input still flows. Outputs are
      // expected after the first beat or after +first_output, whichever comes first.
      if (m_axis_tvalid || stimulus_done) quiet_cycles = 0;
      else if (beats_out > 0 || (first_output >= 0 && cycle >= first_output)) quiet_cycles++;
      if (quiet_limit > 0 && quiet_cycles > quiet_limit)
        $fatal(1, "watchdog: no output for %0d cycles at cycle %0d, %0d beats so far", quiet_limit,
               cycle, beats_out);
    end
  end

endmodule
