// Unique word quarter products

module ipk_frame_sync_pairs (
    input  wire               clk,
    // The low bit of each quarter sum enters only the correlation
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire signed [16:0] p0_re,
    input  wire signed [16:0] p0_im,
    input  wire signed [16:0] p1_re,
    input  wire signed [16:0] p1_im,
    input  wire signed [16:0] p2_re,
    input  wire signed [16:0] p2_im,
    input  wire signed [16:0] p3_re,
    input  wire signed [16:0] p3_im,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        [98:0] pair_re,
    output wire        [98:0] pair_im
);

  localparam integer PROD_W = 32;
  localparam integer PAIR_W = PROD_W + 1;

  integer                  stage;

  // Shortened quarter sums for the frequency products
  wire signed [      15:0] q0_re;
  wire signed [      15:0] q0_im;
  wire signed [      15:0] q1_re;
  wire signed [      15:0] q1_im;
  wire signed [      15:0] q2_re;
  wire signed [      15:0] q2_im;
  wire signed [      15:0] q3_re;
  wire signed [      15:0] q3_im;

  reg signed  [PROD_W-1:0] prod       [0:11];
  reg signed  [PAIR_W-1:0] pair_re_reg[ 0:2];
  reg signed  [PAIR_W-1:0] pair_im_reg[ 0:2];

  assign q0_re = p0_re[16:1];
  assign q0_im = p0_im[16:1];
  assign q1_re = p1_re[16:1];
  assign q1_im = p1_im[16:1];
  assign q2_re = p2_re[16:1];
  assign q2_im = p2_im[16:1];
  assign q3_re = p3_re[16:1];
  assign q3_im = p3_im[16:1];

  // Form the quarter-to-quarter products
  always @(*) begin
    prod[0]  = q1_re * q0_re;
    prod[1]  = q1_im * q0_im;
    prod[2]  = q1_im * q0_re;
    prod[3]  = q1_re * q0_im;
    prod[4]  = q2_re * q1_re;
    prod[5]  = q2_im * q1_im;
    prod[6]  = q2_im * q1_re;
    prod[7]  = q2_re * q1_im;
    prod[8]  = q3_re * q2_re;
    prod[9]  = q3_im * q2_im;
    prod[10] = q3_im * q2_re;
    prod[11] = q3_re * q2_im;
  end

  // Combine each product pair
  always @(posedge clk) begin
    for (stage = 0; stage < 3; stage = stage + 1) begin
      pair_re_reg[stage] <= {prod[4*stage][PROD_W-1], prod[4*stage]} +
          {prod[4*stage+1][PROD_W-1], prod[4*stage+1]};
      pair_im_reg[stage] <= {prod[4*stage+2][PROD_W-1], prod[4*stage+2]} -
          {prod[4*stage+3][PROD_W-1], prod[4*stage+3]};
    end
  end

  assign pair_re = {pair_re_reg[2], pair_re_reg[1], pair_re_reg[0]};
  assign pair_im = {pair_im_reg[2], pair_im_reg[1], pair_im_reg[0]};

endmodule
