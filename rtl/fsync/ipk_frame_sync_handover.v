// Frame sync carrier handover

module ipk_frame_sync_handover #(
    parameter integer NUM_CH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     restart_valid,
    input  wire        [       5:0] restart_ch,
    input  wire                     slot14_valid,
    input  wire        [       5:0] slot14_ch,
    input  wire                     slot15_live,
    input  wire        [       5:0] slot15_ch,
    input  wire        [      15:0] slot15_symnum,
    input  wire        [       1:0] mod,
    input  wire        [       6:0] uw_len,
    input  wire        [      12:0] frame_len,
    input  wire                     hit,
    input  wire                     verify_found,
    input  wire                     lock_found,
    input  wire                     lock_miss,
    input  wire                     loss,
    input  wire                     apply,
    input  wire                     slip,
    input  wire                     lock_post,
    input  wire                     mark_window,
    input  wire                     mark_late,
    input  wire signed [      23:0] quarter_freq,
    input  wire        [      16:0] bound,
    input  wire signed [      15:0] corr_phase,
    output reg                      post_verify,
    output reg                      post_refine,
    output reg                      post_lock,
    output reg                      mode_valid,
    output reg         [       1:0] mode,
    output reg                      slip_counted,
    output wire signed [      15:0] refine_phase,
    output wire signed [      23:0] refine_freq,
    output reg         [NUM_CH-1:0] whole_vec,
    output reg         [NUM_CH-1:0] withhold_vec
);

  // The shared header declares constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer STAGE_W = 3;
  localparam integer SLIP_W = 3;
  localparam integer DRIFT_W = 4;
  localparam integer ROW_W = STAGE_W + 4 + DRIFT_W + SLIP_W + SYMNUM_W + 24 + 16;

  // Handover stages
  localparam [STAGE_W-1:0] ST_TRACK = 3'd0;
  localparam [STAGE_W-1:0] ST_HOLD1 = 3'd1;
  localparam [STAGE_W-1:0] ST_HOLD2 = 3'd2;
  localparam [STAGE_W-1:0] ST_WAIT = 3'd3;
  localparam [STAGE_W-1:0] ST_PULLIN = 3'd4;

  // Row fields
  localparam integer F_PHASE = 0;
  localparam integer F_FREQ = 16;
  localparam integer F_SPAN = 40;
  localparam integer F_SLIP = 56;
  localparam integer F_DRIFT = 59;
  localparam integer F_ARMED = 63;
  localparam integer F_WINDOW = 64;
  localparam integer F_FLAG = 65;
  localparam integer F_REFINED = 66;
  localparam integer F_STAGE = 67;

  integer                    ch_idx;

  wire        [   ROW_W-1:0] row_old;
  wire                       unused_row_fresh;
  reg         [   ROW_W-1:0] row_new;
  wire        [ STAGE_W-1:0] stage_old;
  wire                       refined_old;
  wire                       flag_old;
  wire                       window_old;
  wire                       armed_old;
  wire        [  SLIP_W-1:0] slip_old;
  wire        [ DRIFT_W-1:0] drift_old;
  wire        [SYMNUM_W-1:0] span_old;
  wire signed [        23:0] freq_old;
  wire signed [        15:0] phase_old;
  reg         [ STAGE_W-1:0] stage_new;
  reg                        refined_new;
  reg                        flag_new;
  reg                        window_new;
  reg                        armed_new;
  reg         [  SLIP_W-1:0] slip_new;
  reg         [ DRIFT_W-1:0] drift_new;
  reg         [SYMNUM_W-1:0] span_new;
  reg signed  [        23:0] freq_new;
  reg signed  [        15:0] phase_new;
  wire                       word_end;
  wire                       word_level;
  wire                       flag_now;
  wire        [SYMNUM_W-1:0] centre;
  reg                        in_range;
  reg         [         7:0] limit;
  reg                        restart;
  reg                        slip_twice;
  wire        [        23:0] freq_mag;
  wire                       beyond;
  wire                       drift_thrice;
  reg                        withhold;
  reg                        whole;

  // Keep stage, level flag and first refinement word per channel
  ipk_ctx_pipe #(
      .WIDTH  (ROW_W),
      .NUM_CH (NUM_CH),
      .CH_W   (CH_W),
      .FORWARD(0)
  ) u_handover_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (slot14_valid),
      .rd_ch        (slot14_ch),
      .rd_data      (row_old),
      .rd_fresh     (unused_row_fresh),
      .wr_valid     (slot15_live),
      .wr_ch        (slot15_ch),
      .wr_data      (row_new),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  assign stage_old   = row_old[F_STAGE+:STAGE_W];
  assign refined_old = row_old[F_REFINED];
  assign flag_old    = row_old[F_FLAG];
  assign window_old  = row_old[F_WINDOW];
  assign armed_old   = row_old[F_ARMED];
  assign slip_old    = row_old[F_SLIP+:SLIP_W];
  assign drift_old   = row_old[F_DRIFT+:DRIFT_W];
  assign span_old    = row_old[F_SPAN+:SYMNUM_W];
  assign freq_old    = row_old[F_FREQ+:24];
  assign phase_old   = row_old[F_PHASE+:16];

  // Largest FRAME_LEN with the refinement, in steps of 8 symbols
  always @(*) begin
    if (mod == MOD_8PSK) begin
      case (uw_len[6:2])
        5'd4:    limit = 8'd25;
        5'd5:    limit = 8'd34;
        5'd6:    limit = 8'd45;
        5'd7:    limit = 8'd57;
        5'd8:    limit = 8'd70;
        5'd9:    limit = 8'd83;
        5'd10:   limit = 8'd97;
        5'd11:   limit = 8'd113;
        5'd12:   limit = 8'd128;
        5'd13:   limit = 8'd145;
        5'd14:   limit = 8'd162;
        5'd15:   limit = 8'd179;
        5'd16:   limit = 8'd197;
        default: limit = 8'd0;
      endcase
    end else begin
      case (uw_len[6:2])
        5'd6:    limit = 8'd20;
        5'd7:    limit = 8'd26;
        5'd8:    limit = 8'd32;
        5'd9:    limit = 8'd38;
        5'd10:   limit = 8'd44;
        5'd11:   limit = 8'd51;
        5'd12:   limit = 8'd58;
        5'd13:   limit = 8'd65;
        5'd14:   limit = 8'd73;
        5'd15:   limit = 8'd81;
        5'd16:   limit = 8'd90;
        default: limit = 8'd0;
      endcase
    end
    in_range = (limit != 8'd0) && (frame_len <= {2'd0, limit, 3'd0});
  end

  // Gather the level marks of the windows and of the symbols after them
  assign word_end = verify_found || lock_found || lock_miss || loss;
  assign word_level = window_old || mark_window;
  assign flag_now = flag_old || word_level;
  assign centre = slot15_symnum - {10'd0, uw_len[6:1]};

  // Compare the quarter estimate with three quarters of a turn per frame. The history keeps
  // the bound test and the sign of the last two found words.
  assign freq_mag = quarter_freq[23] ? -quarter_freq : quarter_freq;
  assign beyond = (freq_mag > {7'd0, bound});
  assign drift_thrice = beyond && drift_old[1] && drift_old[3] &&
      (drift_old[0] == quarter_freq[23]) && (drift_old[2] == quarter_freq[23]);

  // Step through the handover stages at each unique word end
  always @(*) begin
    stage_new    = stage_old;
    refined_new  = refined_old;
    flag_new     = flag_old || (armed_old && mark_late);
    window_new   = window_old || mark_window;
    armed_new    = armed_old;
    slip_new     = slip_old;
    drift_new    = drift_old;
    span_new     = span_old;
    freq_new     = freq_old;
    phase_new    = phase_old;
    post_verify  = 1'b0;
    post_refine  = 1'b0;
    post_lock    = 1'b0;
    mode_valid   = 1'b0;
    mode         = CMODE_HOLD;
    slip_counted = 1'b0;
    restart      = 1'b0;
    slip_twice   = 1'b0;
    withhold     = 1'b0;

    if (hit) begin
      window_new = 1'b0;
    end

    if (word_end) begin
      window_new = 1'b0;
      armed_new  = 1'b0;
    end

    // A commit applied in the hold stages starts the refinement again
    if (apply && ((stage_old == ST_HOLD1) || (stage_old == ST_HOLD2))) begin
      stage_new = ST_WAIT;
    end

    if (lock_found) begin
      case (stage_old)
        ST_HOLD1: begin
          stage_new = ST_HOLD2;
          flag_new  = flag_now;
          armed_new = 1'b1;
          span_new  = centre - span_old;
          freq_new  = quarter_freq;
          phase_new = corr_phase;
          withhold  = 1'b1;
        end
        ST_HOLD2: begin
          withhold = 1'b1;
          if (flag_now) begin
            stage_new = ST_WAIT;
          end else begin
            stage_new   = ST_PULLIN;
            armed_new   = 1'b1;
            post_refine = 1'b1;
            mode_valid  = 1'b1;
            mode        = CMODE_PHASE_ACQ;
          end
        end
        ST_WAIT: begin
          restart = 1'b1;
        end
        ST_PULLIN: begin
          if (refined_old && flag_old) begin
            restart = 1'b1;
          end else begin
            stage_new    = ST_TRACK;
            post_lock    = lock_post;
            slip_counted = slip;
            slip_new     = {slip_old[SLIP_W-2:0], slip};
            drift_new    = {drift_old[1:0], beyond, quarter_freq[23]};
            mode_valid   = 1'b1;
            mode         = CMODE_PHASE_TRACK;
          end
        end
        default: begin
          post_lock    = lock_post;
          slip_counted = slip;
          slip_new     = {slip_old[SLIP_W-2:0], slip};
          drift_new    = {drift_old[1:0], beyond, quarter_freq[23]};
          slip_twice   = slip && (slip_old != {SLIP_W{1'b0}});
          if (refined_old && in_range && (slip_twice || drift_thrice)) begin
            stage_new  = ST_WAIT;
            mode_valid = 1'b1;
            withhold   = 1'b1;
          end
        end
      endcase
    end

    // The VERIFY unique word and a restart word choose the handover
    if (verify_found || restart) begin
      refined_new = in_range;
      post_verify = 1'b1;
      slip_new    = {SLIP_W{1'b0}};
      drift_new   = {DRIFT_W{1'b0}};
      withhold    = restart;
      if (in_range) begin
        stage_new  = ST_HOLD1;
        flag_new   = word_level;
        armed_new  = 1'b1;
        span_new   = centre;
        mode_valid = (stage_old == ST_PULLIN) && restart;
        mode       = CMODE_HOLD;
      end else begin
        stage_new  = ST_PULLIN;
        mode_valid = 1'b1;
        mode       = CMODE_PHASE_ACQ;
      end
    end

    if (lock_miss && (stage_old != ST_PULLIN) && (stage_old != ST_TRACK)) begin
      stage_new = ST_WAIT;
      withhold  = 1'b1;
    end

    // A flagged pull-in holds the carrier at a miss as well
    if (lock_miss && (stage_old == ST_PULLIN) && refined_old && flag_old) begin
      stage_new  = ST_WAIT;
      mode_valid = 1'b1;
      mode       = CMODE_HOLD;
      withhold   = 1'b1;
    end

    row_new = {
      stage_new,
      refined_new,
      flag_new,
      window_new,
      armed_new,
      drift_new,
      slip_new,
      span_new,
      freq_new,
      phase_new
    };
  end

  // Take all four quarters in the hold stages and in a flagged pull-in
  always @(*) begin
    case (stage_new)
      ST_HOLD1, ST_HOLD2, ST_WAIT: whole = 1'b1;
      ST_PULLIN:                   whole = refined_new && flag_new;
      default:                     whole = 1'b0;
    endcase
  end

  // Publish the quarter choice and the withheld frames of every channel
  always @(posedge clk) begin
    if (!rst_n) begin
      whole_vec    <= {NUM_CH{1'b0}};
      withhold_vec <= {NUM_CH{1'b0}};
    end else begin
      for (ch_idx = 0; ch_idx < NUM_CH; ch_idx = ch_idx + 1) begin
        if (restart_valid && (restart_ch[IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          whole_vec[ch_idx]    <= 1'b0;
          withhold_vec[ch_idx] <= 1'b0;
        end else if (slot15_live && (slot15_ch[IDX_W-1:0] == ch_idx[IDX_W-1:0])) begin
          whole_vec[ch_idx] <= whole;
          if (word_end) begin
            withhold_vec[ch_idx] <= withhold;
          end
        end
      end
    end
  end

  // Refine the frequency at the second refinement word
  ipk_frame_sync_refine u_refine (
      .clk         (clk),
      .first_phase (phase_old),
      .first_freq  (freq_old),
      .second_phase(corr_phase),
      .second_freq (quarter_freq),
      .span        (span_old[13:0]),
      .uw_len      (uw_len),
      .step_phase  (refine_phase),
      .step_freq   (refine_freq)
  );

endmodule
