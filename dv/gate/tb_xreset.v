// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_xreset;

  // Reset length of the specification and run lengths
  localparam integer RESET_CYCLES = 16;
  localparam integer IDLE_CYCLES = 64;
  localparam integer READ_LIMIT = 16;
  localparam integer READS = 9;
  localparam integer ADDR_W = 16;
  localparam integer DATA_W = 32;
  localparam integer NAME_W = 8 * 160;

  reg                  clk;
  reg                  rst_n;
  reg                  s_axis_tvalid;
  reg     [      31:0] s_axis_tdata;
  reg     [       5:0] s_axis_tuser;
  wire                 m_axis_tvalid;
  reg                  m_axis_tready;
  wire    [      23:0] m_axis_tdata;
  wire    [       9:0] m_axis_tuser;
  reg                  s_apb_psel;
  reg                  s_apb_penable;
  reg                  s_apb_pwrite;
  reg     [ADDR_W-1:0] s_apb_paddr;
  reg     [DATA_W-1:0] s_apb_pwdata;
  reg     [       3:0] s_apb_pstrb;
  reg     [       2:0] s_apb_pprot;
  wire                 s_apb_pready;
  wire    [DATA_W-1:0] s_apb_prdata;
  wire                 s_apb_pslverr;
  wire                 irq;

  integer              cycle;
  integer              errors;
  integer              control_flops;
  integer              control_unknown;
  integer              other_flops;
  integer              other_unknown;
  integer              output_checks;
  integer              output_unknown;
  integer              read_index;
  integer              wait_cycles;
  integer              first_known     [      0:3];
  reg     [ADDR_W-1:0] read_addr       [0:READS-1];
  reg     [DATA_W-1:0] read_expect     [0:READS-1];
  reg                  read_error      [0:READS-1];

  ipk_demod u_dut (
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

  // Report one control output that is not 0 or 1
  task check_output;
    input [NAME_W-1:0] name;
    input value;
    begin
      output_checks = output_checks + 1;
      if (value !== 1'b0 && value !== 1'b1) begin
        output_unknown = output_unknown + 1;
        if (output_unknown <= 20) $display("xreset: %0s is %b in cycle %0d", name, value, cycle);
        errors = errors + 1;
      end
    end
  endtask

  // Report one flip-flop of control state that is not 0 or 1
  task check_flop;
    input control;
    input [NAME_W-1:0] name;
    input value;
    begin
      if (control) begin
        control_flops = control_flops + 1;
        if (value !== 1'b0 && value !== 1'b1) begin
          control_unknown = control_unknown + 1;
          if (control_unknown <= 50)
            $display("xreset: flip-flop %0s is %b in cycle %0d", name, value, cycle);
          errors = errors + 1;
        end
      end else begin
        other_flops = other_flops + 1;
        if (value !== 1'b0 && value !== 1'b1) other_unknown = other_unknown + 1;
      end
    end
  endtask

  // Check every flip-flop, the control state against the name list
  task check_state;
    begin
      control_flops   = 0;
      control_unknown = 0;
      other_flops     = 0;
      other_unknown   = 0;
      `include "xreset_flops.vh"
      $display(
          "xreset: cycle %0d, %0d of %0d control-state flip-flops unknown, %0d of %0d other flip-flops unknown",
          cycle, control_unknown, control_flops, other_unknown, other_flops);
    end
  endtask

  // Check the control outputs
  task check_outputs;
    begin
      check_output("m_axis_tvalid", m_axis_tvalid);
      check_output("s_apb_pready", s_apb_pready);
      check_output("s_apb_pslverr", s_apb_pslverr);
      check_output("irq", irq);
    end
  endtask

  // Note the first reset cycle in which each control output is known
  task note_known;
    input integer index;
    input value;
    begin
      if (first_known[index] == 0 && (value === 1'b0 || value === 1'b1)) first_known[index] = cycle;
    end
  endtask

  // Count reset edges up to the cycle given
  function integer known_edge;
    input integer known_cycle;
    begin
      known_edge = (known_cycle == 0) ? 0 : known_cycle + RESET_CYCLES;
    end
  endfunction

  always #1.5 clk = !clk;

  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    s_axis_tvalid  = 1'b0;
    s_axis_tdata   = 32'd0;
    s_axis_tuser   = 6'd0;
    m_axis_tready  = 1'b1;
    s_apb_psel     = 1'b0;
    s_apb_penable  = 1'b0;
    s_apb_pwrite   = 1'b0;
    s_apb_paddr    = {ADDR_W{1'b0}};
    s_apb_pwdata   = {DATA_W{1'b0}};
    s_apb_pstrb    = 4'hF;
    s_apb_pprot    = 3'd0;
    errors         = 0;
    output_checks  = 0;
    output_unknown = 0;
    first_known[0] = 0;
    first_known[1] = 0;
    first_known[2] = 0;
    first_known[3] = 0;

    // Set the reads of the first cycles after reset
    read_addr[0]   = 16'h0000;
    read_expect[0] = 32'h4950_4B31;
    read_error[0]  = 1'b0;
    read_addr[1]   = 16'h0008;
    read_expect[1] = 32'd0;
    read_error[1]  = 1'b0;
    read_addr[2]   = 16'h000C;
    read_expect[2] = 32'd0;
    read_error[2]  = 1'b0;
    read_addr[3]   = 16'h0010;
    read_expect[3] = 32'd0;
    read_error[3]  = 1'b0;
    read_addr[4]   = 16'h0014;
    read_expect[4] = 32'd0;
    read_error[4]  = 1'b0;
    read_addr[5]   = 16'h0018;
    read_expect[5] = 32'd0;
    read_error[5]  = 1'b0;
    read_addr[6]   = 16'h001C;
    read_expect[6] = 32'd0;
    read_error[6]  = 1'b0;
    read_addr[7]   = 16'h2000;
    read_expect[7] = 32'd0;
    read_error[7]  = 1'b0;
    read_addr[8]   = 16'h0100;
    read_expect[8] = 32'd0;
    read_error[8]  = 1'b1;

    // Hold reset with idle inputs, every flip-flop and RAM bit unknown at the start
    $display("xreset: reset for %0d cycles from unknown state", RESET_CYCLES);
    for (cycle = 1 - RESET_CYCLES; cycle <= 0; cycle = cycle + 1) begin
      @(posedge clk);

      // Leave reset with the setup phase of the first read
      if (cycle == 0) begin
        rst_n       <= 1'b1;
        s_apb_psel  <= 1'b1;
        s_apb_paddr <= read_addr[0];
      end
      @(negedge clk);
      if (cycle < 0) begin
        note_known(0, m_axis_tvalid);
        note_known(1, s_apb_pready);
        note_known(2, s_apb_pslverr);
        note_known(3, irq);
      end

      // Check the outputs that reset holds low, in the last cycle of reset
      if (cycle == -1) begin
        $display(
            "xreset: outputs known after reset edge %0d (m_axis_tvalid), %0d (s_apb_pready), %0d (s_apb_pslverr), %0d (irq), 0 for never",
            known_edge(first_known[0]), known_edge(first_known[1]), known_edge(first_known[2]),
            known_edge(first_known[3]));
        check_outputs;
        if (m_axis_tvalid !== 1'b0 || s_apb_pready !== 1'b0 || irq !== 1'b0) begin
          $display(
              "xreset: in the last reset cycle m_axis_tvalid %b, s_apb_pready %b, irq %b, expected 0",
              m_axis_tvalid, s_apb_pready, irq);
          errors = errors + 1;
        end
      end
    end

    // Check the first cycle after reset
    cycle = 0;
    check_outputs;
    check_state;

    // Read the registers back to back
    for (read_index = 0; read_index < READS; read_index = read_index + 1) begin
      @(posedge clk);
      s_apb_penable <= 1'b1;
      cycle = cycle + 1;
      @(negedge clk);
      check_outputs;
      wait_cycles = 0;
      while (s_apb_pready !== 1'b1 && wait_cycles < READ_LIMIT) begin
        @(posedge clk);
        cycle = cycle + 1;
        wait_cycles = wait_cycles + 1;
        @(negedge clk);
        check_outputs;
      end
      if (s_apb_pready !== 1'b1) begin
        $display("xreset: read of 0x%04h not complete after %0d wait cycles",
                 read_addr[read_index], READ_LIMIT);
        errors = errors + 1;
      end else if (s_apb_pslverr !== read_error[read_index] || s_apb_prdata !== read_expect[read_index]) begin
        $display(
            "xreset: read of 0x%04h in cycle %0d returned %h with PSLVERR %b, expected %h with %b",
            read_addr[read_index], cycle, s_apb_prdata, s_apb_pslverr, read_expect[read_index],
            read_error[read_index]);
        errors = errors + 1;
      end else begin
        $display("xreset: read of 0x%04h in cycle %0d returned %h", read_addr[read_index], cycle,
                 s_apb_prdata);
      end
      @(posedge clk);
      s_apb_penable <= 1'b0;
      if (read_index + 1 < READS) begin
        s_apb_paddr <= read_addr[read_index+1];
      end else begin
        s_apb_psel <= 1'b0;
      end
      cycle = cycle + 1;
      @(negedge clk);
      check_outputs;
    end

    // Run idle and check again
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
      @(negedge clk);
      check_outputs;
    end
    check_state;

    $display("xreset: %0d output checks over %0d cycles after reset, %0d errors", output_checks,
             cycle + 1, errors);
    if (errors == 0) $display("XRESET PASS");
    else $display("XRESET FAIL");
    $finish;
  end

endmodule
