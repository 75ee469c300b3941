// Frame sync lock state window

module ipk_frame_sync_lock #(
    parameter integer NUM_CH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart_valid,
    input  wire [ 5:0] restart_ch,
    input  wire        slot8_valid,
    input  wire [ 5:0] slot8_ch,
    input  wire        slot9_live,
    input  wire [ 5:0] slot9_ch,
    input  wire [15:0] slot9_symnum,
    input  wire        slot9_acq,
    input  wire        slot9_apply,
    input  wire [12:0] frame_len,
    input  wire [ 6:0] uw_len,
    input  wire [ 3:0] miss_limit,
    input  wire        hit,
    input  wire        found,
    input  wire        miss_release,
    input  wire        move_valid,
    input  wire [ 2:0] move_shift,
    output wire [ 1:0] state_old,
    output wire [15:0] uw_end_old,
    output reg  [ 1:0] state_new,
    output reg  [15:0] uw_end_new,
    output reg         ev_verify_found,
    output reg         ev_lock_found,
    output reg         ev_lock_miss,
    output reg         ev_loss,
    output reg         ev_track,
    output reg         ev_verify_miss,
    output reg         ev_hit,
    output wire [15:0] frame_offset,
    output wire        payload
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TRACK_W = 2 + SYMNUM_W + 4 + 1 + SYMNUM_W + 1;

  wire [ TRACK_W-1:0] track_rd_data;
  wire                unused_track_fresh;
  wire [         3:0] miss_old;
  wire                tracked_old;
  wire [SYMNUM_W-1:0] desc_end_old;
  wire                uw_end_now;
  wire                release_old;
  wire [         3:0] miss_inc;
  reg  [         3:0] miss_new;
  reg                 tracked_new;
  wire                desc_update;
  wire [SYMNUM_W-1:0] payload_len;
  wire [ TRACK_W-1:0] track_wr_data;

  // Keep lock state, next unique word end and the released frame per channel
  ipk_ctx_pipe #(
      .WIDTH  (TRACK_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_track_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (slot8_valid),
      .rd_ch        (slot8_ch),
      .rd_data      (track_rd_data),
      .rd_fresh     (unused_track_fresh),
      .wr_valid     (slot9_live),
      .wr_ch        (slot9_ch),
      .wr_data      (track_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign state_old    = track_rd_data[TRACK_W-1-:2];
  assign uw_end_old   = track_rd_data[TRACK_W-3-:SYMNUM_W];
  assign miss_old     = track_rd_data[SYMNUM_W+5-:4];
  assign tracked_old  = track_rd_data[SYMNUM_W+1];
  assign desc_end_old = track_rd_data[SYMNUM_W:1];
  assign release_old  = track_rd_data[0];
  assign miss_inc     = miss_old + 4'd1;
  assign uw_end_now   = (slot9_symnum == uw_end_old);

  always @(*) begin
    state_new       = state_old;
    uw_end_new      = uw_end_old;
    miss_new        = miss_old;
    tracked_new     = tracked_old;
    ev_verify_found = 1'b0;
    ev_lock_found   = 1'b0;
    ev_lock_miss    = 1'b0;
    ev_loss         = 1'b0;
    ev_track        = 1'b0;
    ev_verify_miss  = 1'b0;
    ev_hit          = 1'b0;
    case (state_old)
      FS_VERIFY: begin
        if (uw_end_now) begin
          if (found) begin
            state_new       = FS_LOCK;
            uw_end_new      = uw_end_old + {3'd0, frame_len};
            miss_new        = 4'd0;
            tracked_new     = 1'b0;
            ev_verify_found = 1'b1;
          end else begin
            state_new      = FS_SEARCH;
            ev_verify_miss = 1'b1;
          end
        end
      end
      FS_LOCK: begin
        if (uw_end_now) begin
          uw_end_new = uw_end_old + {3'd0, frame_len};
          if (found) begin
            miss_new      = 4'd0;
            tracked_new   = 1'b1;
            ev_lock_found = 1'b1;
            ev_track      = !tracked_old;
          end else if ((miss_inc >= miss_limit) || (miss_inc == 4'd0)) begin
            state_new = FS_SEARCH;
            miss_new  = 4'd0;
            ev_loss   = 1'b1;
          end else begin
            miss_new     = miss_inc;
            ev_lock_miss = 1'b1;
          end
        end
      end
      default: begin
        if (hit && slot9_acq) begin
          state_new  = FS_VERIFY;
          uw_end_new = slot9_symnum + {3'd0, frame_len};
          ev_hit     = 1'b1;
        end
      end
    endcase

    // Move the next end by the offset that the shift test found
    if (move_valid) begin
      uw_end_new = uw_end_old + {{13{move_shift[2]}}, move_shift};
    end

    // The frame after an apply point has the new length
    if (slot9_apply && (state_old == FS_LOCK)) begin
      uw_end_new = slot9_symnum - 16'd1 + {3'd0, frame_len};
    end
  end

  // Release the payload that follows a unique word in LOCK, after a miss only
  // when the hard decisions still hit at the expected end
  assign desc_update = ev_verify_found || ev_lock_found || ev_lock_miss || ev_loss;
  assign frame_offset = slot9_symnum - desc_end_old;
  assign payload_len = {3'd0, frame_len} - {9'd0, uw_len};
  assign payload = release_old && (frame_offset != 16'd0) && (frame_offset <= payload_len);

  assign track_wr_data = {
    state_new,
    uw_end_new,
    miss_new,
    tracked_new,
    desc_update ? slot9_symnum : desc_end_old,
    desc_update ? (ev_lock_found || (ev_lock_miss && miss_release)) : release_old
  };

endmodule
