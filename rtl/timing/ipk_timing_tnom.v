// Nominal output interval from SPS

module ipk_timing_tnom #(
    parameter integer NUM_HB = 3
) (
    sps,
    tnom
);

  `include "ipk_params.vh"

  input wire [31:0] sps;
  output reg [TNCO_W-1:0] tnom;

  // SPS is Q6.26 and T is Q2.30, so r / 2 is SPS shifted by 3 - k
  localparam [31:0] SPS_4 = 32'h1000_0000;
  localparam [31:0] SPS_8 = 32'h2000_0000;
  localparam [31:0] SPS_16 = 32'h4000_0000;

  // Pick the halfband count and scale; the small build stops at two stages
  always @(*) begin
    if ((NUM_HB > 2) && (sps >= SPS_16)) begin
      tnom = sps;
    end else if (sps >= SPS_8) begin
      tnom = {sps[30:0], 1'b0};
    end else if (sps >= SPS_4) begin
      tnom = {sps[29:0], 2'b0};
    end else begin
      tnom = {sps[28:0], 3'b0};
    end
  end

endmodule
