// Two-state model of the ASAP7 flip-flop cell

// The platform's model builds this cell from table primitives for four-state
// timing checks. A plain register gives the same values in Verilator and
// compiles far faster, so the gate-level run uses it.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
