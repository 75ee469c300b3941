// Output unit under proof with its restart driver

module ipk_output_env_fv #(
    parameter integer NUM_CH      = 4,
    parameter integer RESTART_GAP = 17
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              apply_valid,
    input  wire [       5:0] apply_ch,
    input  wire              s_dm_valid,
    input  wire [       5:0] s_dm_ch,
    input  wire              s_dm_epoch,
    input  wire [      17:0] s_dm_llr,
    input  wire [       1:0] s_dm_mod,
    input  wire              s_dm_sof,
    input  wire              s_dm_slip,
    input  wire              m_axis_tready,
    output reg               started,
    output reg  [NUM_CH-1:0] epoch_vec,
    output reg               restart_valid,
    output reg  [       5:0] restart_ch,
    output reg  [       4:0] apply_gap,
    output reg  [       5:0] watch_ch,
    output wire              m_axis_tvalid,
    output wire [      23:0] m_axis_tdata,
    output wire [       9:0] m_axis_tuser,
    output wire              out_symbol,
    output wire              drop_symbol_valid,
    output wire [       5:0] drop_symbol_ch,
    output wire              drop_frame_valid,
    output wire [       5:0] drop_frame_ch,
    output wire              drop_flush_valid,
    output wire [       5:0] drop_flush_ch,
    output wire [       4:0] drop_flush_count
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  ipk_output #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .epoch_vec        (epoch_vec),
      .restart_valid    (restart_valid),
      .restart_ch       (restart_ch),
      .s_dm_valid       (s_dm_valid),
      .s_dm_ch          (s_dm_ch),
      .s_dm_epoch       (s_dm_epoch),
      .s_dm_llr         (s_dm_llr),
      .s_dm_mod         (s_dm_mod),
      .s_dm_sof         (s_dm_sof),
      .s_dm_slip        (s_dm_slip),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .out_symbol       (out_symbol),
      .drop_symbol_valid(drop_symbol_valid),
      .drop_symbol_ch   (drop_symbol_ch),
      .drop_frame_valid (drop_frame_valid),
      .drop_frame_ch    (drop_frame_ch),
      .drop_flush_valid (drop_flush_valid),
      .drop_flush_ch    (drop_flush_ch),
      .drop_flush_count (drop_flush_count)
  );

  // Start in reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Advance the epoch and restart the channel a cycle later, as the control does
  integer ch;

  always @(*) begin
    if (apply_valid) assume (apply_ch < NUM_CH);
    if (apply_valid) assume (apply_gap == 5'd0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_vec     <= {NUM_CH{1'b0}};
      restart_valid <= 1'b0;
      restart_ch    <= 6'd0;
      apply_gap     <= 5'd0;
    end else begin
      restart_valid <= apply_valid;
      if (apply_valid) begin
        restart_ch <= apply_ch;
        apply_gap  <= RESTART_GAP[4:0] - 5'd1;
      end else if (apply_gap != 5'd0) begin
        apply_gap <= apply_gap - 5'd1;
      end
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (apply_valid && (apply_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          epoch_vec[ch] <= ~epoch_vec[ch];
        end
      end
    end
  end

  // Stamp symbols with an epoch older than any restart in flight
  always @(*) begin
    if (s_dm_valid) assume (s_dm_ch < NUM_CH);
    if (s_dm_valid && apply_valid && (apply_ch == s_dm_ch)) begin
      assume (s_dm_epoch == epoch_vec[s_dm_ch[IDX_W-1:0]]);
    end
  end

  // Pick one arbitrary channel to watch
  always @(posedge clk) begin
    watch_ch <= watch_ch;
  end

  always @(*) begin
    assume (watch_ch < NUM_CH);
  end

endmodule
