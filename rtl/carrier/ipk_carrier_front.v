// Carrier NCO and two-lane derotator

module ipk_carrier_front #(
    parameter integer NUM_CH = 64
) (
    clk,
    rst_n,
    epoch_vec,
    restart_valid,
    restart_ch,
    s_ip_valid,
    s_ip_ch,
    s_ip_epoch,
    s_ip_count,
    s_ip_ontime,
    s_ip_i0,
    s_ip_q0,
    s_ip_i1,
    s_ip_q1,
    s_ip_symnum,
    s_ip_bank,
    s_ip_apply,
    cring_wr_valid,
    cring_wr_ch,
    cring_wr_idx,
    cring_wr_data,
    cstep_valid,
    cstep_ch,
    cstep_symnum,
    cstep_phase,
    cstep_freq,
    cstep_clear,
    m_ip_valid,
    m_ip_ch,
    m_ip_epoch,
    m_ip_count,
    m_ip_ontime,
    m_ip_i0,
    m_ip_q0,
    m_ip_i1,
    m_ip_q1,
    m_ip_symnum,
    m_ip_bank,
    m_ip_apply
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] epoch_vec;
  input wire restart_valid;
  input wire [CH_W-1:0] restart_ch;
  input wire s_ip_valid;
  input wire [CH_W-1:0] s_ip_ch;
  input wire s_ip_epoch;
  input wire [1:0] s_ip_count;
  input wire [1:0] s_ip_ontime;
  input wire [SAMP_W-1:0] s_ip_i0;
  input wire [SAMP_W-1:0] s_ip_q0;
  input wire [SAMP_W-1:0] s_ip_i1;
  input wire [SAMP_W-1:0] s_ip_q1;
  input wire [SYMNUM_W-1:0] s_ip_symnum;
  input wire s_ip_bank;
  input wire s_ip_apply;
  input wire cring_wr_valid;
  input wire [CH_W-1:0] cring_wr_ch;
  input wire [RING_IDX_W-1:0] cring_wr_idx;
  input wire [FREQ_W-1:0] cring_wr_data;
  input wire cstep_valid;
  input wire [CH_W-1:0] cstep_ch;
  input wire [SYMNUM_W-1:0] cstep_symnum;
  input wire [PHASE_W-1:0] cstep_phase;
  input wire [FREQ_W-1:0] cstep_freq;
  input wire cstep_clear;
  output wire m_ip_valid;
  output wire [CH_W-1:0] m_ip_ch;
  output wire m_ip_epoch;
  output wire [1:0] m_ip_count;
  output wire [1:0] m_ip_ontime;
  output wire [SAMP_W-1:0] m_ip_i0;
  output wire [SAMP_W-1:0] m_ip_q0;
  output wire [SAMP_W-1:0] m_ip_i1;
  output wire [SAMP_W-1:0] m_ip_q1;
  output wire [SYMNUM_W-1:0] m_ip_symnum;
  output wire m_ip_bank;
  output wire m_ip_apply;

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Phase in 2^-25 cycles, so that f / 2 is exact for f in 2^-24 cycles per symbol
  localparam integer THETA_W = FREQ_W + 1;
  localparam integer STEP_SHIFT = THETA_W - PHASE_W;

  // Context fields, low to high
  localparam integer CTX_THETA = 0;
  localparam integer CTX_FOFF = CTX_THETA + THETA_W;
  localparam integer CTX_FLOOP = CTX_FOFF + FREQ_W;
  localparam integer CTX_LAST = CTX_FLOOP + FREQ_W;
  localparam integer CTX_LIVE = CTX_LAST + SYMNUM_W;
  localparam integer CTX_W = CTX_LIVE + 1;
  localparam [CTX_W-1:0] CTX_RESET = {1'b0, {SYMNUM_W{1'b1}}, {(CTX_LAST) {1'b0}}};

  // Mailbox fields, low to high
  localparam integer STEP_SYM = 0;
  localparam integer STEP_PHASE = STEP_SYM + SYMNUM_W;
  localparam integer STEP_FREQ = STEP_PHASE + PHASE_W;
  localparam integer STEP_CLEAR = STEP_FREQ + FREQ_W;
  localparam integer STEP_W = STEP_CLEAR + 1;

  // Slot control carried from stage 2 to the output
  localparam integer CTL_W = 1 + CH_W + 1 + 2 + 2 + SYMNUM_W + 2;
  localparam integer CTL_DEPTH = 6;

  // Carrier ring written by the carrier back
  localparam integer LOOP_LIVE_SYMBOL = LOOP_DELAY - 1;

  // Stage 0: issue context and mailbox reads
  wire [CTX_W-1:0] ctx_rd_data;
  // A fresh context already reads as its reset value
  /* verilator lint_off UNUSEDSIGNAL */
  wire ctx_rd_fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ctx_wr_valid;
  wire [CTX_W-1:0] ctx_wr_data;

  wire step_full;
  wire [STEP_W-1:0] step_data;
  wire step_take;

  reg s1_valid_reg;
  reg [CH_W-1:0] s1_ch_reg;
  reg s1_epoch_reg;
  reg s1_bank_reg;
  reg s1_apply_reg;
  reg [1:0] s1_count_reg;
  reg [1:0] s1_ontime_reg;
  reg [SAMP_W-1:0] s1_i0_reg;
  reg [SAMP_W-1:0] s1_q0_reg;
  reg [SAMP_W-1:0] s1_i1_reg;
  reg [SAMP_W-1:0] s1_q1_reg;
  reg [SYMNUM_W-1:0] s1_symnum_reg;

  reg s2_valid_reg;
  reg [CH_W-1:0] s2_ch_reg;
  reg s2_epoch_reg;
  reg s2_bank_reg;
  reg s2_apply_reg;
  reg [1:0] s2_count_reg;
  reg [1:0] s2_ontime_reg;
  reg [SYMNUM_W-1:0] s2_symnum_reg;
  reg s2_mid_first_reg;
  reg s2_on_mid_reg;
  reg s2_use_ring_reg;
  reg [THETA_W-1:0] s2_theta_reg;
  reg [THETA_W-1:0] s2_theta_ontime_reg;
  reg [FREQ_W-1:0] s2_f_off_reg;
  reg [FREQ_W-1:0] s2_f_loop_reg;
  reg [SYMNUM_W-1:0] s2_last_reg;
  reg s2_live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_ip_valid;
    end
  end

  always @(posedge clk) begin
    s1_ch_reg     <= s_ip_ch;
    s1_epoch_reg  <= s_ip_epoch;
    s1_bank_reg   <= s_ip_bank;
    s1_apply_reg  <= s_ip_apply;
    s1_count_reg  <= s_ip_count;
    s1_ontime_reg <= s_ip_ontime;
    s1_i0_reg     <= s_ip_i0;
    s1_q0_reg     <= s_ip_q0;
    s1_i1_reg     <= s_ip_i1;
    s1_q1_reg     <= s_ip_q1;
    s1_symnum_reg <= s_ip_symnum;
  end

  ipk_ctx_pipe #(
      .WIDTH      (CTX_W),
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .RESET_VALUE(CTX_RESET)
  ) u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (s_ip_valid),
      .rd_ch        (s_ip_ch),
      .rd_data      (ctx_rd_data),
      .rd_fresh     (ctx_rd_fresh),
      .wr_valid     (ctx_wr_valid),
      .wr_ch        (s2_ch_reg),
      .wr_data      (ctx_wr_data),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  ipk_mailbox #(
      .WIDTH (STEP_W),
      .NUM_CH(NUM_CH),
      .CH_W  (CH_W)
  ) u_step_box (
      .clk          (clk),
      .rst_n        (rst_n),
      .post_valid   (cstep_valid),
      .post_ch      (cstep_ch),
      .post_data    ({cstep_clear, cstep_freq, cstep_phase, cstep_symnum}),
      .look_valid   (s_ip_valid),
      .look_ch      (s_ip_ch),
      .look_full    (step_full),
      .look_data    (step_data),
      .take_valid   (step_take),
      .take_ch      (s1_ch_reg),
      .restart_valid(restart_valid),
      .restart_ch   (restart_ch)
  );

  // Stage 1: decode the slot
  wire s1_current = s1_valid_reg && (s1_epoch_reg == epoch_vec[s1_ch_reg[IDX_W-1:0]]);
  wire s1_two = (s1_count_reg == 2'd2);
  wire s1_any = (s1_count_reg != 2'd0);
  wire s1_has_ontime = (s1_any && s1_ontime_reg[0]) || (s1_two && s1_ontime_reg[1]);
  wire s1_mid_first = s1_two && !s1_ontime_reg[0];
  wire s1_on_mid = s1_two && s1_ontime_reg[0];

  wire [THETA_W-1:0] theta = ctx_rd_data[CTX_THETA+:THETA_W];
  wire [FREQ_W-1:0] f_off = ctx_rd_data[CTX_FOFF+:FREQ_W];
  wire [FREQ_W-1:0] f_loop = ctx_rd_data[CTX_FLOOP+:FREQ_W];
  wire [SYMNUM_W-1:0] last_ontime = ctx_rd_data[CTX_LAST+:SYMNUM_W];
  wire loop_live = ctx_rd_data[CTX_LIVE];

  wire [SYMNUM_W-1:0] step_symnum = step_data[STEP_SYM+:SYMNUM_W];
  wire [PHASE_W-1:0] step_phase = step_data[STEP_PHASE+:PHASE_W];
  wire [FREQ_W-1:0] step_freq = step_data[STEP_FREQ+:FREQ_W];
  wire step_clear = step_data[STEP_CLEAR];

  // Number the on-time sample and test the posted step against it
  wire [SYMNUM_W-1:0] ontime_num = last_ontime + 1'b1;
  wire [SYMNUM_W-1:0] step_distance = ontime_num - step_symnum;
  wire step_apply = s1_has_ontime && step_full && !step_distance[SYMNUM_W-1];

  // Take the step here, in the cycle after the look, so that a post landing
  // between look and take is never consumed unseen
  assign step_take = s1_current && step_apply;

  // Advance to the on-time sample: a leading mid sample moves theta by f / 2
  // with the old frequency, then the step phase is added. Both sums are
  // written as single multi-operand adds so that they map to one carry chain.
  wire [THETA_W-1:0] lead_off = s1_mid_first ? {f_off[FREQ_W-1], f_off} : {THETA_W{1'b0}};
  wire [THETA_W-1:0] lead_loop = s1_mid_first ? {f_loop[FREQ_W-1], f_loop} : {THETA_W{1'b0}};
  wire [THETA_W-1:0] theta_lead = theta + lead_off + lead_loop;
  wire [THETA_W-1:0] theta_stepped = theta + lead_off + lead_loop + {step_phase, {STEP_SHIFT{1'b0}}};
  wire [THETA_W-1:0] theta_ontime = step_apply ? theta_stepped : theta_lead;

  wire [FREQ_W-1:0] f_off_next = !step_apply ? f_off : (step_clear ? {FREQ_W{1'b0}} : f_off + step_freq);

  wire use_ring = s1_has_ontime && loop_live;
  wire [SYMNUM_W-1:0] last_next = s1_has_ontime ? ontime_num : last_ontime;
  wire live_next = loop_live || (s1_has_ontime && (ontime_num == LOOP_LIVE_SYMBOL[SYMNUM_W-1:0]));

  // Read the loop frequency for this on-time number, (n - 16) mod 16 = n mod 16
  wire ring_rd_valid = s1_valid_reg && use_ring;
  wire [RING_IDX_W-1:0] ring_rd_idx = ontime_num[RING_IDX_W-1:0];
  wire [FREQ_W-1:0] ring_rd_data;

  ipk_loop_ring #(
      .WIDTH     (FREQ_W),
      .NUM_CH    (NUM_CH),
      .CH_W      (CH_W),
      .RING_IDX_W(RING_IDX_W)
  ) u_ring (
      .clk     (clk),
      .wr_valid(cring_wr_valid),
      .wr_ch   (cring_wr_ch),
      .wr_idx  (cring_wr_idx),
      .wr_data (cring_wr_data),
      .rd_valid(ring_rd_valid),
      .rd_ch   (s1_ch_reg),
      .rd_idx  (ring_rd_idx),
      .rd_data (ring_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_ch_reg           <= s1_ch_reg;
    s2_epoch_reg        <= s1_epoch_reg;
    s2_bank_reg         <= s1_bank_reg;
    s2_apply_reg        <= s1_apply_reg;
    s2_count_reg        <= s1_count_reg;
    s2_ontime_reg       <= s1_ontime_reg;
    s2_symnum_reg       <= s1_symnum_reg;
    s2_mid_first_reg    <= s1_mid_first;
    s2_on_mid_reg       <= s1_on_mid;
    s2_use_ring_reg     <= use_ring;
    s2_theta_reg        <= theta;
    s2_theta_ontime_reg <= theta_ontime;
    s2_f_off_reg        <= f_off_next;
    s2_f_loop_reg       <= f_loop;
    s2_last_reg         <= last_next;
    s2_live_reg         <= live_next;
  end

  // Stage 2: load the loop frequency and close the phase recurrence
  wire s2_current = s2_valid_reg && (s2_epoch_reg == epoch_vec[s2_ch_reg[IDX_W-1:0]]);
  wire [FREQ_W-1:0] f_loop_next = s2_use_ring_reg ? ring_rd_data : s2_f_loop_reg;
  wire [THETA_W-1:0] new_off = {s2_f_off_reg[FREQ_W-1], s2_f_off_reg};
  wire [THETA_W-1:0] new_loop = {f_loop_next[FREQ_W-1], f_loop_next};
  wire [THETA_W-1:0] theta_half = s2_theta_ontime_reg + new_off + new_loop;
  wire [THETA_W-1:0] theta_full = s2_theta_ontime_reg + {new_off[THETA_W-2:0], 1'b0} + {new_loop[THETA_W-2:0], 1'b0};
  wire [THETA_W-1:0] theta_next = s2_on_mid_reg ? theta_full : theta_half;

  assign ctx_wr_valid = s2_current && (s2_count_reg != 2'd0);
  assign ctx_wr_data  = {s2_live_reg, s2_last_reg, f_loop_next, s2_f_off_reg, theta_next};

  // Lane angles: lane 0 is the on-time phase unless a mid sample leads
  reg [THETA_W-1:0] angle0_reg;
  reg [THETA_W-1:0] angle1_reg;

  always @(posedge clk) begin
    angle0_reg <= s2_mid_first_reg ? s2_theta_reg : s2_theta_ontime_reg;
    angle1_reg <= s2_mid_first_reg ? s2_theta_ontime_reg : theta_half;
  end

  // Carry the slot control to the output
  reg [CTL_W-1:0] ctl_reg[0:CTL_DEPTH-1];
  wire [CTL_W-1:0] ctl_in = {
    s2_current,
    s2_ch_reg,
    s2_epoch_reg,
    s2_count_reg,
    s2_ontime_reg,
    s2_symnum_reg,
    s2_bank_reg,
    s2_apply_reg
  };

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < CTL_DEPTH; stage = stage + 1) begin
        ctl_reg[stage] <= {CTL_W{1'b0}};
      end
    end else begin
      ctl_reg[0] <= ctl_in;
      for (stage = 1; stage < CTL_DEPTH; stage = stage + 1) begin
        ctl_reg[stage] <= ctl_reg[stage-1];
      end
    end
  end

  assign {m_ip_valid, m_ip_ch, m_ip_epoch, m_ip_count, m_ip_ontime, m_ip_symnum, m_ip_bank, m_ip_apply} =
      ctl_reg[CTL_DEPTH-1];

  // Derotate both lanes; samples enter at stage 1, angles at stage 3
  ipk_cordic #(
      .SAMP_W (SAMP_W),
      .ANGLE_W(THETA_W)
  ) u_cordic0 (
      .clk    (clk),
      .s_i    (s1_i0_reg),
      .s_q    (s1_q0_reg),
      .s_angle(angle0_reg),
      .m_i    (m_ip_i0),
      .m_q    (m_ip_q0)
  );

  ipk_cordic #(
      .SAMP_W (SAMP_W),
      .ANGLE_W(THETA_W)
  ) u_cordic1 (
      .clk    (clk),
      .s_i    (s1_i1_reg),
      .s_q    (s1_q1_reg),
      .s_angle(angle1_reg),
      .m_i    (m_ip_i1),
      .m_q    (m_ip_q1)
  );

endmodule
