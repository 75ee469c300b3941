// Per-channel counters and noise estimate

module ipk_counters #(
    parameter integer NUM_CH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart_valid,
    input  wire [ 5:0] restart_ch,
    input  wire        fs_event_valid,
    input  wire [ 5:0] fs_event_ch,
    input  wire        fs_event_slip,
    input  wire        fs_event_miss,
    input  wire        fs_event_loss,
    input  wire        fs_noise_valid,
    input  wire [15:0] fs_noise,
    input  wire        drop_symbol_valid,
    input  wire [ 5:0] drop_symbol_ch,
    input  wire        drop_frame_valid,
    input  wire        drop_flush_valid,
    input  wire [ 5:0] drop_flush_ch,
    input  wire [ 4:0] drop_flush_count,
    input  wire        beat_valid,
    input  wire        beat_ready,
    input  wire [ 5:0] beat_ch,
    input  wire        rd_valid,
    input  wire [ 5:0] rd_ch,
    input  wire [ 4:0] rd_word,
    input  wire [ 5:0] dec_ch,
    input  wire [ 4:0] dec_word,
    output reg  [31:0] rd_value
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer FLUSH_W = 5;

  // Frame sync row fields
  localparam [1:0] FS_SLIPS = 2'd0;
  localparam [1:0] FS_MISSES = 2'd1;
  localparam [1:0] FS_LOSSES = 2'd2;
  localparam [1:0] FS_NOISE = 2'd3;

  // Drop row fields
  localparam DROP_FRAMES = 1'b0;
  localparam DROP_SYMBOLS = 1'b1;

  reg  [       1:0] fs_field;
  reg               drop_field;
  wire [      31:0] fs_value;
  wire [      31:0] drop_value;
  wire [      31:0] flush_value;
  wire [      31:0] beat_value;
  wire              fs_wr_valid;
  wire [  CH_W-1:0] fs_wr_ch;
  reg               noise_load_reg;
  reg  [NUM_CH-1:0] noise_valid_reg;
  wire [     127:0] unused_fs_row;
  wire              unused_drop_wr_valid;
  wire [  CH_W-1:0] unused_drop_wr_ch;
  wire [      63:0] unused_drop_row;
  wire              unused_flush_wr_valid;
  wire [  CH_W-1:0] unused_flush_wr_ch;
  wire [      31:0] unused_flush_row;
  wire              unused_beat_wr_valid;
  wire [  CH_W-1:0] unused_beat_wr_ch;
  wire [      31:0] unused_beat_row;

  // Pick the field of each row from the setup-phase address
  always @(*) begin
    case (rd_word)
      CFGW_CNT_UW_MISSES:    fs_field = FS_MISSES;
      CFGW_CNT_LOSS_OF_LOCK: fs_field = FS_LOSSES;
      CFGW_NOISE:            fs_field = FS_NOISE;
      default:               fs_field = FS_SLIPS;
    endcase
    drop_field = (rd_word == CFGW_CNT_DROP_SYMBOLS) ? DROP_SYMBOLS : DROP_FRAMES;
  end

  // Frame sync events: slips, misses, losses and the noise of a found unique word
  ipk_count_bank #(
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FIELDS (4),
      .INC_W  (1),
      .FIELD_W(2)
  ) u_fs_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(fs_event_valid),
      .ev_ch   (fs_event_ch),
      .ev_inc  ({1'b0, fs_event_loss, fs_event_miss, fs_event_slip}),
      .ev_load ({fs_noise_valid, 3'b000}),
      .ev_value({16'd0, fs_noise}),
      .rd_valid(rd_valid),
      .rd_ch   (rd_ch),
      .rd_field(fs_field),
      .rd_value(fs_value),
      .wr_valid(fs_wr_valid),
      .wr_ch   (fs_wr_ch),
      .wr_row  (unused_fs_row)
  );

  // Overflow drops; a frame drop always comes with the symbol that starts it
  ipk_count_bank #(
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FIELDS (2),
      .INC_W  (1),
      .FIELD_W(1)
  ) u_drop_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(drop_symbol_valid),
      .ev_ch   (drop_symbol_ch),
      .ev_inc  ({1'b1, drop_frame_valid}),
      .ev_load (2'b00),
      .ev_value(32'd0),
      .rd_valid(rd_valid),
      .rd_ch   (rd_ch),
      .rd_field(drop_field),
      .rd_value(drop_value),
      .wr_valid(unused_drop_wr_valid),
      .wr_ch   (unused_drop_wr_ch),
      .wr_row  (unused_drop_row)
  );

  // Restart flushes meet overflow drops of other channels, so they count apart
  // and DROP_SYMBOLS reads the sum
  ipk_count_bank #(
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FIELDS (1),
      .INC_W  (FLUSH_W),
      .FIELD_W(1)
  ) u_flush_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(drop_flush_valid),
      .ev_ch   (drop_flush_ch),
      .ev_inc  (drop_flush_count),
      .ev_load (1'b0),
      .ev_value(32'd0),
      .rd_valid(rd_valid),
      .rd_ch   (rd_ch),
      .rd_field(1'b0),
      .rd_value(flush_value),
      .wr_valid(unused_flush_wr_valid),
      .wr_ch   (unused_flush_wr_ch),
      .wr_row  (unused_flush_row)
  );

  // Read the count of every beat on offer and add TREADY, so that a beat
  // taken in the cycle before a setup phase is counted by the read
  ipk_count_bank #(
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FIELDS (1),
      .INC_W  (1),
      .FIELD_W(1)
  ) u_beat_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(beat_valid),
      .ev_ch   (beat_ch),
      .ev_inc  (beat_ready),
      .ev_load (1'b0),
      .ev_value(32'd0),
      .rd_valid(rd_valid),
      .rd_ch   (rd_ch),
      .rd_field(1'b0),
      .rd_value(beat_value),
      .wr_valid(unused_beat_wr_valid),
      .wr_ch   (unused_beat_wr_ch),
      .wr_row  (unused_beat_row)
  );

  // Mark the noise valid when its write lands; a restart clears it and wins
  always @(posedge clk) begin
    if (!rst_n) begin
      noise_load_reg <= 1'b0;
    end else begin
      noise_load_reg <= fs_event_valid && fs_noise_valid;
    end
  end

  integer ch;
  always @(posedge clk) begin
    if (!rst_n) begin
      noise_valid_reg <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          noise_valid_reg[ch] <= 1'b0;
        end else if (fs_wr_valid && noise_load_reg && (fs_wr_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          noise_valid_reg[ch] <= 1'b1;
        end
      end
    end
  end

  // Read data for the access phase
  always @(*) begin
    case (dec_word)
      CFGW_NOISE: rd_value = noise_valid_reg[dec_ch[IDX_W-1:0]] ? fs_value : 32'd0;
      CFGW_CNT_DROP_FRAMES: rd_value = drop_value;
      CFGW_CNT_DROP_SYMBOLS: rd_value = drop_value + flush_value;
      CFGW_CNT_SLIPS: rd_value = fs_value;
      CFGW_CNT_UW_MISSES: rd_value = fs_value;
      CFGW_CNT_LOSS_OF_LOCK: rd_value = fs_value;
      CFGW_CNT_SYMBOLS_OUT: rd_value = beat_value;
      default: rd_value = 32'd0;
    endcase
  end

endmodule
