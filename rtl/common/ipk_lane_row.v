// Per-channel row with lane writes

module ipk_lane_row #(
    parameter integer                LANE_W      = 12,
    parameter integer                LANES       = 2,
    parameter integer                WIDTH       = LANE_W * LANES,
    parameter         [32*LANES-1:0] LANE_WIDTHS = {LANES{LANE_W}},
    parameter integer                NUM_CH      = 64,
    parameter integer                CH_W        = 6,
    parameter integer                HAS_RESET   = 1,
    parameter         [   WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rd_valid,
    input  wire [ CH_W-1:0] rd_ch,
    output wire [WIDTH-1:0] rd_data,
    input  wire             wr_valid,
    input  wire [ CH_W-1:0] wr_ch,
    input  wire [LANES-1:0] wr_lanes,
    input  wire [WIDTH-1:0] wr_data
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Write held back from a read of its own row
  reg               held_valid_reg;
  reg  [  CH_W-1:0] held_ch_reg;
  reg  [ LANES-1:0] held_lanes_reg;
  reg  [ WIDTH-1:0] held_data_reg;

  // Pending lanes for the row being read
  reg  [ LANES-1:0] fwd_lanes_reg;
  reg  [ WIDTH-1:0] fwd_data_reg;
  reg               fwd_fresh_reg;

  wire [NUM_CH-1:0] fresh_vec;
  wire [ WIDTH-1:0] ram_data;

  wire              same_ch;
  wire [ LANES-1:0] merged_lanes;
  wire [ WIDTH-1:0] merged_data;
  wire              held_hit;
  wire              new_hit;
  reg               commit_valid;
  reg  [  CH_W-1:0] commit_ch;
  reg  [ LANES-1:0] commit_lanes;
  reg  [ WIDTH-1:0] commit_data;
  reg               keep_valid;
  reg  [  CH_W-1:0] keep_ch;
  reg  [ LANES-1:0] keep_lanes;
  reg  [ WIDTH-1:0] keep_data;
  wire              commit_fresh;
  wire [ WIDTH-1:0] ram_mask;
  wire [ WIDTH-1:0] ram_wr_data;
  wire [ WIDTH-1:0] held_bits;
  wire [ WIDTH-1:0] new_bits;
  wire [ WIDTH-1:0] fwd_bits;
  wire [ WIDTH-1:0] base_data;

  // Expand a lane mask to bits. Lane 0 takes the low bits, and lanes may
  // differ in width.
  function [WIDTH-1:0] lane_bits;
    input [LANES-1:0] lanes;
    integer lane;
    integer bit_idx;
    integer base;
    begin
      lane_bits = {WIDTH{1'b0}};
      base = 0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (bit_idx = 0; bit_idx < WIDTH; bit_idx = bit_idx + 1) begin
          if ((bit_idx >= base) && (bit_idx < base + LANE_WIDTHS[32*lane+:32])) begin
            lane_bits[bit_idx] = lanes[lane];
          end
        end
        base = base + LANE_WIDTHS[32*lane+:32];
      end
    end
  endfunction

  // Fold a new write into a held one of the same channel
  assign same_ch = held_valid_reg && wr_valid && (held_ch_reg == wr_ch);
  assign merged_lanes = held_lanes_reg | wr_lanes;
  assign merged_data = (held_data_reg & ~lane_bits(wr_lanes)) | (wr_data & lane_bits(wr_lanes));

  assign held_hit = held_valid_reg && rd_valid && (held_ch_reg == rd_ch);
  assign new_hit = wr_valid && rd_valid && (wr_ch == rd_ch);

  // Commit one write whose row is not being read and hold the other. Two
  // writes of different channels cannot both meet the read, so at most one
  // is ever held, and the read channel changes on the next slot.
  always @(*) begin
    commit_valid = 1'b0;
    commit_ch    = wr_ch;
    commit_lanes = wr_lanes;
    commit_data  = wr_data;
    keep_valid   = 1'b0;
    keep_ch      = wr_ch;
    keep_lanes   = wr_lanes;
    keep_data    = wr_data;
    if (same_ch) begin
      commit_valid = !new_hit;
      keep_valid   = new_hit;
      commit_lanes = merged_lanes;
      commit_data  = merged_data;
      keep_lanes   = merged_lanes;
      keep_data    = merged_data;
    end else if (held_valid_reg && wr_valid) begin
      commit_valid = 1'b1;
      keep_valid   = 1'b1;
      if (!held_hit) begin
        commit_ch    = held_ch_reg;
        commit_lanes = held_lanes_reg;
        commit_data  = held_data_reg;
      end else begin
        keep_ch    = held_ch_reg;
        keep_lanes = held_lanes_reg;
        keep_data  = held_data_reg;
      end
    end else if (held_valid_reg) begin
      commit_valid = !held_hit;
      keep_valid   = held_hit;
      commit_ch    = held_ch_reg;
      commit_lanes = held_lanes_reg;
      commit_data  = held_data_reg;
      keep_ch      = held_ch_reg;
      keep_lanes   = held_lanes_reg;
      keep_data    = held_data_reg;
    end else if (wr_valid) begin
      commit_valid = !new_hit;
      keep_valid   = new_hit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else begin
      held_valid_reg <= keep_valid;
    end
  end

  always @(posedge clk) begin
    held_ch_reg    <= keep_ch;
    held_lanes_reg <= keep_lanes;
    held_data_reg  <= keep_data;
  end

  // The first write to a fresh row fills its other lanes with the reset value
  assign commit_fresh = fresh_vec[commit_ch[IDX_W-1:0]];
  assign ram_mask = commit_fresh ? {WIDTH{1'b1}} : lane_bits(commit_lanes);
  assign ram_wr_data = commit_fresh ? ((RESET_VALUE & ~lane_bits(
      commit_lanes
  )) | (commit_data & lane_bits(
      commit_lanes
  ))) : commit_data;

  ipk_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_ch[IDX_W-1:0]),
      .rd_data(ram_data),
      .wr_en  (commit_valid),
      .wr_addr(commit_ch[IDX_W-1:0]),
      .wr_mask(ram_mask),
      .wr_data(ram_wr_data)
  );

  // Clear fresh bits as rows are committed
  generate
    if (HAS_RESET != 0) begin : g_fresh
      reg     [NUM_CH-1:0] fresh_reg;
      integer              ch;
      always @(posedge clk) begin
        if (!rst_n) begin
          fresh_reg <= {NUM_CH{1'b1}};
        end else begin
          for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
            if (commit_valid && (commit_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
              fresh_reg[ch] <= 1'b0;
            end
          end
        end
      end
      assign fresh_vec = fresh_reg;
    end else begin : g_no_fresh
      assign fresh_vec = {NUM_CH{1'b0}};
    end
  endgenerate

  // Capture the uncommitted lanes of the row being read, newest on top
  assign held_bits = held_hit ? lane_bits(held_lanes_reg) : {WIDTH{1'b0}};
  assign new_bits  = new_hit ? lane_bits(wr_lanes) : {WIDTH{1'b0}};
  assign fwd_bits  = lane_bits(fwd_lanes_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_lanes_reg <= {LANES{1'b0}};
      fwd_fresh_reg <= 1'b0;
    end else begin
      fwd_lanes_reg <= (held_hit ? held_lanes_reg : {LANES{1'b0}})
          | (new_hit ? wr_lanes : {LANES{1'b0}});
      fwd_fresh_reg <= fresh_vec[rd_ch[IDX_W-1:0]];
    end
  end

  always @(posedge clk) begin
    fwd_data_reg <= (held_data_reg & held_bits & ~new_bits) | (wr_data & new_bits);
  end

  assign base_data = fwd_fresh_reg ? RESET_VALUE : ram_data;
  assign rd_data   = (base_data & ~fwd_bits) | (fwd_data_reg & fwd_bits);

endmodule
