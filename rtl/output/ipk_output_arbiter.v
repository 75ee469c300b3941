// Two-level round-robin pick

module ipk_output_arbiter #(
    parameter integer NUM_CH = 64
) (
    request,
    last,
    grant,
    found
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer LANE_W = 3;
  localparam integer LANES = 1 << LANE_W;
  localparam integer GROUPS = (NUM_CH + LANES - 1) / LANES;
  localparam integer GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer GROUP_PAD = 1 << GROUP_W;
  localparam integer WIDE_W = GROUP_W + LANE_W;

  input wire [NUM_CH-1:0] request;
  input wire [IDX_W-1:0] last;
  output wire [IDX_W-1:0] grant;
  output wire found;

  // Lowest set bit of a group
  function automatic [LANE_W:0] first_lane;
    input [LANES-1:0] bits;
    integer bit_lane;
    begin
      first_lane = {1'b0, {LANE_W{1'b0}}};
      for (bit_lane = LANES - 1; bit_lane >= 0; bit_lane = bit_lane - 1) begin
        if (bits[bit_lane]) begin
          first_lane = {1'b1, bit_lane[LANE_W-1:0]};
        end
      end
    end
  endfunction

  function automatic [GROUP_W:0] first_group;
    input [GROUP_PAD-1:0] bits;
    integer bit_group;
    begin
      first_group = {1'b0, {GROUP_W{1'b0}}};
      for (bit_group = GROUP_PAD - 1; bit_group >= 0; bit_group = bit_group - 1) begin
        if (bits[bit_group]) begin
          first_group = {1'b1, bit_group[GROUP_W-1:0]};
        end
      end
    end
  endfunction

  wire [GROUP_PAD*LANES-1:0] padded;
  wire [WIDE_W-1:0] last_wide;
  wire [GROUP_W-1:0] last_group;
  wire [LANE_W-1:0] last_lane;
  reg [GROUP_PAD-1:0] group_any;
  reg [GROUP_PAD-1:0] group_later;
  reg [LANE_W-1:0] group_low[0:GROUP_PAD-1];
  reg [LANE_W:0] low_pick;
  reg [LANES-1:0] lane_later;
  reg [LANE_W:0] same_pick;
  reg [GROUP_W:0] later_pick;
  reg [GROUP_W:0] wrap_pick;
  // The group field is padded to a full bit in the small build, which leaves its top bit unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDE_W-1:0] grant_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign padded = {{(GROUP_PAD * LANES - NUM_CH) {1'b0}}, request};
  assign last_wide = {{(WIDE_W - IDX_W) {1'b0}}, last};
  assign last_group = last_wide[WIDE_W-1:LANE_W];
  assign last_lane = last_wide[LANE_W-1:0];

  // Summarize every group
  integer group;
  integer lane;
  always @(*) begin
    for (group = 0; group < GROUP_PAD; group = group + 1) begin
      low_pick = first_lane(padded[group*LANES+:LANES]);
      group_any[group] = low_pick[LANE_W];
      group_low[group] = low_pick[LANE_W-1:0];
      group_later[group] = group_any[group] && (group[GROUP_W-1:0] > last_group);
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_later[lane] = padded[last_group*LANES+lane] && (lane[LANE_W-1:0] > last_lane);
    end
  end

  // Prefer the last group above the last lane, then a later group, then wrap around
  always @(*) begin
    same_pick  = first_lane(lane_later);
    later_pick = first_group(group_later);
    wrap_pick  = first_group(group_any);
    if (same_pick[LANE_W]) begin
      grant_wide = {last_group, same_pick[LANE_W-1:0]};
    end else if (later_pick[GROUP_W]) begin
      grant_wide = {later_pick[GROUP_W-1:0], group_low[later_pick[GROUP_W-1:0]]};
    end else begin
      grant_wide = {wrap_pick[GROUP_W-1:0], group_low[wrap_pick[GROUP_W-1:0]]};
    end
  end

  assign grant = grant_wide[IDX_W-1:0];
  assign found = wrap_pick[GROUP_W];

endmodule
