// Frame sync configuration row

module ipk_frame_sync_config #(
    parameter integer NUM_CH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_valid,
    input  wire [ 5:0] cfg_ch,
    input  wire [ 4:0] cfg_word,
    input  wire [31:0] cfg_data,
    input  wire        cfg_bank,
    input  wire        rd_valid,
    input  wire [ 5:0] rd_ch,
    input  wire        rd_bank,
    output wire [63:0] pattern,
    output wire [12:0] frame_len,
    output wire [ 6:0] uw_len,
    output wire [ 1:0] mod,
    output wire [ 1:0] llr_shift,
    output wire [ 3:0] miss_limit,
    output wire [ 7:0] search_th,
    output wire [ 7:0] verify_th
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Row fields
  localparam integer CFG_UW = 0;
  localparam integer CFG_FLEN = 64;
  localparam integer CFG_NLEN = 77;
  localparam integer CFG_MOD = 84;
  localparam integer CFG_LLR = 86;
  localparam integer CFG_MISS = 88;
  localparam integer CFG_STH = 92;
  localparam integer CFG_VTH = 100;
  localparam integer CFG_W = 108;

  reg              cfg_wr_valid;
  reg  [CFG_W-1:0] cfg_wr_mask;
  reg  [CFG_W-1:0] cfg_wr_data;
  wire [CFG_W-1:0] cfg_now;
  wire             unused_cfg_bits;

  // Write MODE, FRAME, UW0, UW1 and THRESH into one row per channel
  always @(*) begin
    cfg_wr_valid = cfg_valid;
    cfg_wr_mask  = {CFG_W{1'b0}};
    cfg_wr_data  = {CFG_W{1'b0}};
    case (cfg_word)
      CFGW_MODE: begin
        cfg_wr_mask[CFG_MOD+:2]  = 2'b11;
        cfg_wr_mask[CFG_LLR+:2]  = 2'b11;
        cfg_wr_mask[CFG_MISS+:4] = 4'hF;
        cfg_wr_data[CFG_MOD+:2]  = cfg_data[1:0];
        cfg_wr_data[CFG_LLR+:2]  = cfg_data[9:8];
        cfg_wr_data[CFG_MISS+:4] = cfg_data[15:12];
      end
      CFGW_FRAME: begin
        cfg_wr_mask[CFG_FLEN+:FRAME_W] = {FRAME_W{1'b1}};
        cfg_wr_mask[CFG_NLEN+:7]       = 7'h7F;
        cfg_wr_data[CFG_FLEN+:FRAME_W] = cfg_data[FRAME_W-1:0];
        cfg_wr_data[CFG_NLEN+:7]       = cfg_data[22:16];
      end
      CFGW_UW0: begin
        cfg_wr_mask[CFG_UW+:32] = 32'hFFFF_FFFF;
        cfg_wr_data[CFG_UW+:32] = cfg_data;
      end
      CFGW_UW1: begin
        cfg_wr_mask[CFG_UW+32+:32] = 32'hFFFF_FFFF;
        cfg_wr_data[CFG_UW+32+:32] = cfg_data;
      end
      CFGW_THRESH: begin
        cfg_wr_mask[CFG_STH+:8] = 8'hFF;
        cfg_wr_mask[CFG_VTH+:8] = 8'hFF;
        cfg_wr_data[CFG_STH+:8] = cfg_data[7:0];
        cfg_wr_data[CFG_VTH+:8] = cfg_data[15:8];
      end
      default: begin
        cfg_wr_valid = 1'b0;
      end
    endcase
  end

  // Read the row with the accumulation context, so it arrives in cycle 3
  ipk_cfg_store #(
      .WIDTH (CFG_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_cfg_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cfg_wr_valid),
      .wr_bank (cfg_bank),
      .wr_ch   (cfg_ch),
      .wr_mask (cfg_wr_mask),
      .wr_data (cfg_wr_data),
      .rd_valid(rd_valid),
      .rd_bank (rd_bank),
      .rd_ch   (rd_ch),
      .rd_data (cfg_now)
  );

  assign unused_cfg_bits = &{1'b0, cfg_data[31:23], cfg_data[15:13], cfg_data[11:10], cfg_data[7:2]};
  assign pattern = cfg_now[CFG_UW+:UW_MAX];
  assign frame_len = cfg_now[CFG_FLEN+:FRAME_W];
  assign uw_len = cfg_now[CFG_NLEN+:7];
  assign mod = cfg_now[CFG_MOD+:2];
  assign llr_shift = cfg_now[CFG_LLR+:2];
  assign miss_limit = cfg_now[CFG_MISS+:4];
  assign search_th = cfg_now[CFG_STH+:8];
  assign verify_th = cfg_now[CFG_VTH+:8];

endmodule
