// Phase step margin checker

module ipk_step_margin_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        step_take,
    input logic [15:0] step_distance
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The carrier front takes a step that arrives after its symbol at the next
  // on-time sample. In the demodulator every step of the frame sync must
  // arrive in time and be taken on its own symbol.
  a_step_on_symbol :
  assert property (step_take |-> step_distance == 16'd0);

  c_step_taken :
  cover property (step_take);

endmodule

bind ipk_demod ipk_step_margin_sva u_step_margin_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .step_take    (u_carrier_front.step_take),
    .step_distance(u_carrier_front.step_distance)
);
