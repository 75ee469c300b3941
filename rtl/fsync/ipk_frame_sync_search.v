// Hard-decision unique word search

module ipk_frame_sync_search (
    input  wire        clk,
    input  wire [63:0] hist_i,
    input  wire [63:0] hist_q,
    input  wire [ 6:0] seen,
    input  wire [63:0] pattern,
    input  wire [ 6:0] uw_len,
    input  wire [ 7:0] search_th,
    output reg         hit
);

  localparam integer QUARTERS = 4;
  localparam integer QUARTER_MAX = 16;

  integer                      m;
  integer                      r;

  reg        [            4:0] quarter_len_reg[         0:3];
  reg                          ready_reg      [         0:3];
  reg        [           14:0] th_prod_reg;
  reg        [           16:0] th_reg         [         2:4];

  reg        [QUARTER_MAX-1:0] hq_i_reg       [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] hq_q_reg       [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] pat_reg        [0:QUARTERS-1];
  reg        [            4:0] count_i_reg    [0:QUARTERS-1];
  reg        [            4:0] count_q_reg    [0:QUARTERS-1];
  reg        [            6:0] approx_reg     [0:QUARTERS-1];
  reg        [            8:0] metric_reg;

  reg        [            6:0] offset_hist    [0:QUARTERS-1];
  reg        [            6:0] offset_pat     [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] pat_rev        [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] u_bits         [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] mask           [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] term_i         [0:QUARTERS-1];
  reg        [QUARTER_MAX-1:0] term_q         [0:QUARTERS-1];
  reg        [            4:0] count_i        [0:QUARTERS-1];
  reg        [            4:0] count_q        [0:QUARTERS-1];
  reg signed [            6:0] corr_i         [0:QUARTERS-1];
  reg signed [            6:0] corr_q         [0:QUARTERS-1];
  reg        [            5:0] mag_i          [0:QUARTERS-1];
  reg        [            5:0] mag_q          [0:QUARTERS-1];
  reg        [            6:0] approx_sum     [0:QUARTERS-1];

  wire       [            4:0] quarter_len;

  assign quarter_len = uw_len[6:2];

  // Cut each quarter out of the history and the pattern. History bit 0 is the
  // newest symbol, so quarter m starts (3 - m) quarters back.
  always @(*) begin
    for (m = 0; m < QUARTERS; m = m + 1) begin
      offset_hist[m] = (7'd3 - m[6:0]) * {2'b00, quarter_len};
      offset_pat[m]  = m[6:0] * {2'b00, quarter_len};
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < QUARTERS; m = m + 1) begin
      hq_i_reg[m] <= hist_i[offset_hist[m][5:0]+:QUARTER_MAX];
      hq_q_reg[m] <= hist_q[offset_hist[m][5:0]+:QUARTER_MAX];
      pat_reg[m]  <= pattern[offset_pat[m][5:0]+:QUARTER_MAX];
    end
    quarter_len_reg[0] <= quarter_len;
    ready_reg[0]       <= (seen >= uw_len);
    th_prod_reg        <= uw_len * search_th;
  end

  // Correlate: quarter bit r of the history pairs with pattern bit Q - 1 - r
  always @(*) begin
    for (m = 0; m < QUARTERS; m = m + 1) begin
      for (r = 0; r < QUARTER_MAX; r = r + 1) begin
        pat_rev[m][r] = pat_reg[m][QUARTER_MAX-1-r];
        mask[m][r]    = (r < quarter_len_reg[0]);
      end
      u_bits[m]  = pat_rev[m] >> (5'd16 - quarter_len_reg[0]);
      term_i[m]  = (hq_i_reg[m] ^ u_bits[m]) & mask[m];
      term_q[m]  = (hq_q_reg[m] ^ u_bits[m]) & mask[m];
      count_i[m] = 5'd0;
      count_q[m] = 5'd0;
      for (r = 0; r < QUARTER_MAX; r = r + 1) begin
        count_i[m] = count_i[m] + {4'd0, term_i[m][r]};
        count_q[m] = count_q[m] + {4'd0, term_q[m][r]};
      end
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < QUARTERS; m = m + 1) begin
      count_i_reg[m] <= count_i[m];
      count_q_reg[m] <= count_q[m];
    end
    quarter_len_reg[1] <= quarter_len_reg[0];
    ready_reg[1]       <= ready_reg[0];
    th_reg[2]          <= {1'b0, th_prod_reg, 1'b0} + {2'b00, th_prod_reg};
  end

  // Approximate 2 |p_m| as 2 max + min of the component magnitudes
  always @(*) begin
    for (m = 0; m < QUARTERS; m = m + 1) begin
      corr_i[m] = $signed({2'b00, quarter_len_reg[1]}) - $signed({1'b0, count_i_reg[m], 1'b0});
      corr_q[m] = $signed({2'b00, quarter_len_reg[1]}) - $signed({1'b0, count_q_reg[m], 1'b0});
      mag_i[m]  = corr_i[m][6] ? -corr_i[m][5:0] : corr_i[m][5:0];
      mag_q[m]  = corr_q[m][6] ? -corr_q[m][5:0] : corr_q[m][5:0];
      if (mag_i[m] >= mag_q[m]) begin
        approx_sum[m] = {mag_i[m], 1'b0} + {1'b0, mag_q[m]};
      end else begin
        approx_sum[m] = {mag_q[m], 1'b0} + {1'b0, mag_i[m]};
      end
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < QUARTERS; m = m + 1) begin
      approx_reg[m] <= approx_sum[m];
    end
    ready_reg[2] <= ready_reg[1];
    th_reg[3]    <= th_reg[2];
  end

  always @(posedge clk) begin
    th_reg[4] <= th_reg[3];
    metric_reg    <= ({2'b00, approx_reg[0]} + {2'b00, approx_reg[1]}) +
                     ({2'b00, approx_reg[2]} + {2'b00, approx_reg[3]});
    ready_reg[3] <= ready_reg[2];
  end

  // Compare 2 Lambda * 256 with 3 N SEARCH_TH, once N symbols are in
  always @(posedge clk) begin
    hit <= ready_reg[3] && ({metric_reg, 8'd0} >= th_reg[4]);
  end

endmodule
