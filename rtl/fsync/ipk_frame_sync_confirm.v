// Frame sync jump confirmation

module ipk_frame_sync_confirm #(
    parameter integer NUM_CH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart_valid,
    input  wire [ 5:0] restart_ch,
    input  wire        slot15_live,
    input  wire [ 5:0] slot15_ch,
    input  wire        lock_found,
    input  wire        other_end,
    input  wire        jumped,
    input  wire [15:0] amp,
    input  wire [15:0] amp_last,
    output wire        confirmed,
    output wire        withhold
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  integer              ch_idx;

  reg     [NUM_CH-1:0] withhold_reg;
  wire    [ IDX_W-1:0] idx15;
  wire                 set_now;
  wire                 clear_now;

  assign idx15 = slot15_ch[IDX_W-1:0];

  // A jump is a cycle slip only while the quarters after it keep at least three
  // quarters of the last amplitude. A timing slip inside the word leaves those
  // quarters one symbol off, where the reset pattern keeps about half.
  assign confirmed = !jumped || ({amp, 2'b00} >= ({1'b0, amp_last, 1'b0} + {2'b00, amp_last}));

  // Withhold the payload after an unconfirmed word up to the next word end
  assign set_now = slot15_live && lock_found && !confirmed;
  assign clear_now = slot15_live && (other_end || (lock_found && confirmed));

  always @(posedge clk) begin
    if (!rst_n) begin
      withhold_reg <= {NUM_CH{1'b0}};
    end else begin
      for (ch_idx = 0; ch_idx < NUM_CH; ch_idx = ch_idx + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          withhold_reg[ch_idx] <= 1'b0;
        end else if ((set_now || clear_now) && (idx15 == ch_idx[IDX_W-1:0])) begin
          withhold_reg[ch_idx] <= set_now;
        end
      end
    end
  end

  assign withhold = withhold_reg[idx15];

endmodule
