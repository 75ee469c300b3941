// Carrier back checker

module ipk_carrier_back_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_sy_valid,
    input logic        s_sy_ontime,
    input logic [ 5:0] s_sy_ch,
    input logic [15:0] s_sy_symnum,
    input logic        cring_wr_valid,
    input logic [ 5:0] cring_wr_ch,
    input logic [ 3:0] cring_wr_idx,
    input logic [23:0] cring_wr_data
);

  localparam int RING_LATENCY = 10;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A ring write follows its on-time slot by exactly ten cycles
  a_ring_timing :
  assert property (cring_wr_valid |-> $past(
      s_sy_valid && s_sy_ontime, RING_LATENCY
  ) && cring_wr_ch == $past(
      s_sy_ch, RING_LATENCY
  ) && cring_wr_idx == $past(
      s_sy_symnum[3:0], RING_LATENCY
  ));

  a_ring_known :
  assert property (cring_wr_valid |-> !$isunknown({cring_wr_ch, cring_wr_idx, cring_wr_data}));

  a_ring_valid_known :
  assert property (!$isunknown(cring_wr_valid));

endmodule

bind ipk_carrier_back ipk_carrier_back_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_sy_valid    (s_sy_valid),
    .s_sy_ontime   (s_sy_ontime),
    .s_sy_ch       (s_sy_ch),
    .s_sy_symnum   (s_sy_symnum),
    .cring_wr_valid(cring_wr_valid),
    .cring_wr_ch   (cring_wr_ch),
    .cring_wr_idx  (cring_wr_idx),
    .cring_wr_data (cring_wr_data)
);
