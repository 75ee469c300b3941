// Per-channel carrier and gain status

module ipk_status #(
    parameter integer NUM_CH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart_valid,
    input  wire [ 5:0] restart_ch,
    input  wire        carrier_valid,
    input  wire [ 5:0] carrier_ch,
    input  wire [ 1:0] carrier_mode,
    input  wire [23:0] carrier_freq,
    input  wire        agc_valid,
    input  wire [ 5:0] agc_ch,
    input  wire [11:0] agc_gain,
    input  wire        rd_valid,
    input  wire [ 5:0] rd_ch,
    input  wire [ 4:0] dec_word,
    output reg  [31:0] rd_value
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CARRIER_W = 2 + FREQ_W;
  localparam integer GAIN_W = 12;

  wire [CARRIER_W-1:0] carrier_data;
  wire [   GAIN_W-1:0] gain_data;
  wire [          1:0] mode;
  wire [   FREQ_W-1:0] freq;

  // Carrier loop mode and integrator, written at every on-time symbol
  ipk_status_mirror #(
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W),
      .WIDTH (CARRIER_W)
  ) u_carrier_mirror (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (carrier_valid),
      .wr_ch        (carrier_ch),
      .wr_data      ({carrier_mode, carrier_freq}),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .rd_valid     (rd_valid),
      .rd_ch        (rd_ch),
      .rd_data      (carrier_data)
  );

  // AGC gain, written at every block update
  ipk_status_mirror #(
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W),
      .WIDTH (GAIN_W)
  ) u_gain_mirror (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (agc_valid),
      .wr_ch        (agc_ch),
      .wr_data      (agc_gain),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch),
      .rd_valid     (rd_valid),
      .rd_ch        (rd_ch),
      .rd_data      (gain_data)
  );

  assign mode = carrier_data[CARRIER_W-1-:2];
  assign freq = carrier_data[FREQ_W-1:0];

  // Read data for the access phase; STATUS takes only the carrier mode field
  always @(*) begin
    case (dec_word)
      CFGW_STATUS: rd_value = {22'd0, mode, 8'd0};
      CFGW_FREQ: rd_value = {{(32 - FREQ_W) {freq[FREQ_W-1]}}, freq};
      CFGW_AGC_GAIN: rd_value = {{(32 - GAIN_W) {gain_data[GAIN_W-1]}}, gain_data};
      default: rd_value = 32'd0;
    endcase
  end

endmodule
