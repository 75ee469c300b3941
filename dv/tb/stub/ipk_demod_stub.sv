// Testbench stand-in for the demodulator ports

module ipk_demod #(
    parameter integer NUM_CH  = 64,
    parameter integer MAX_SPS = 32
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_axis_tvalid,
    input  wire [31:0] s_axis_tdata,
    input  wire [ 5:0] s_axis_tuser,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [23:0] m_axis_tdata,
    output wire [ 9:0] m_axis_tuser,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    output wire        irq
);

  localparam integer STAGES = (MAX_SPS > 16) ? 3 : 2;
  localparam integer FIFO_DEPTH = 32;
  localparam integer APPLY_CYCLES = 16;

  // Channel register reset values
  localparam logic [31:0] MODE_RESET = 32'h0000_3301;
  localparam logic [31:0] SPS_RESET = 32'h1000_0000;
  localparam logic [31:0] FRAME_RESET = 32'h0040_0200;
  localparam logic [31:0] UW0_RESET = 32'hD4F2_08B8;
  localparam logic [31:0] UW1_RESET = 32'h7A68_7E0E;
  localparam logic [31:0] AGC_RESET = 32'h0000_0270;
  localparam logic [31:0] THRESH_RESET = 32'h0000_80A0;

  logic [31:0] in_accepted_reg;
  logic [31:0] in_discarded_reg;
  logic [31:0] out_symbols_reg;
  logic [31:0] irq_enable_reg;
  logic [15:0] coef_reg        [4][17];
  logic        enable_reg      [NUM_CH];
  logic [31:0] shadow_reg      [NUM_CH][11];
  logic [ 4:0] wait_reg;
  logic [ 1:0] wait_seed_reg;

  // Address decode
  wire         access = s_apb_psel && s_apb_penable;
  wire         is_global = s_apb_paddr < 16'h001C;
  wire         is_coef = s_apb_paddr[15:12] == 4'h1 && s_apb_paddr[6:2] <= 5'd16 && s_apb_paddr[11:9] == 3'd0;
  wire [ 1:0]  coef_set = s_apb_paddr[8:7];
  wire [ 4:0]  coef_tap = s_apb_paddr[6:2];
  wire [ 8:0]  ch_index = 9'((s_apb_paddr - 16'h2000) >> 7);
  wire [ 6:0]  ch_offset = s_apb_paddr[6:0] & 7'h7C;
  wire         is_channel = s_apb_paddr >= 16'h2000 && ch_index < NUM_CH;
  wire         is_ctrl = is_channel && ch_offset == 7'h00;
  wire         is_shadow = is_channel && ch_offset >= 7'h04 && ch_offset <= 7'h28;
  wire         is_status = is_channel && ch_offset == 7'h40;
  wire [ 3:0]  shadow_index = 4'((ch_offset >> 2) - 1);
  wire         mapped = is_global || is_coef || is_ctrl || is_shadow || is_status;
  wire         read_only = is_status || (is_global && s_apb_paddr[4:2] != 3'd2 && s_apb_paddr[4:2] != 3'd3);
  wire         refuse = !mapped || (s_apb_pwrite && (read_only || s_apb_pstrb != 4'hF));
  wire         enable_rise = is_ctrl && s_apb_pwrite && s_apb_pwdata[0] && !enable_reg[ch_index[5:0]];

  // Read mux
  logic [31:0] read_data;
  always_comb begin
    read_data = '0;
    if (is_global) begin
      case (s_apb_paddr[4:2])
        3'd0: read_data = 32'h4950_4B31;
        3'd1: read_data = {12'd0, 4'(STAGES), 8'(MAX_SPS), 8'(NUM_CH)};
        3'd3: read_data = irq_enable_reg;
        3'd4: read_data = in_accepted_reg;
        3'd5: read_data = in_discarded_reg;
        3'd6: read_data = out_symbols_reg;
        default: read_data = '0;
      endcase
    end else if (is_coef) read_data = {16'd0, coef_reg[coef_set][coef_tap]};
    else if (is_ctrl) read_data = {31'd0, enable_reg[ch_index[5:0]]};
    else if (is_shadow) read_data = shadow_reg[ch_index[5:0]][shadow_index];
  end

  // APB completion after a pseudo-random wait, or the apply time
  assign s_apb_pready = rst_n && access && wait_reg == 0;
  assign s_apb_pslverr = s_apb_pready && refuse;
  assign s_apb_prdata = s_apb_pready && !refuse && !s_apb_pwrite ? read_data : '0;
  assign irq = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_reg       <= '0;
      wait_seed_reg  <= '0;
      irq_enable_reg <= '0;
      for (int s = 0; s < 4; s++) for (int t = 0; t < 17; t++) coef_reg[s][t] <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        enable_reg[ch]     <= 1'b0;
        shadow_reg[ch][0]  <= MODE_RESET;
        shadow_reg[ch][1]  <= SPS_RESET;
        shadow_reg[ch][2]  <= FRAME_RESET;
        shadow_reg[ch][3]  <= UW0_RESET;
        shadow_reg[ch][4]  <= UW1_RESET;
        shadow_reg[ch][5]  <= '0;
        shadow_reg[ch][6]  <= '0;
        shadow_reg[ch][7]  <= '0;
        shadow_reg[ch][8]  <= AGC_RESET;
        shadow_reg[ch][9]  <= THRESH_RESET;
        shadow_reg[ch][10] <= '0;
      end
    end else if (s_apb_psel && !s_apb_penable) begin
      wait_seed_reg <= wait_seed_reg + 2'd1;
      wait_reg      <= (!refuse && enable_rise) ? 5'(APPLY_CYCLES) : {3'd0, wait_seed_reg};
    end else if (access && wait_reg != 0) begin
      wait_reg <= wait_reg - 5'd1;
    end else if (s_apb_pready && s_apb_pwrite && !refuse) begin
      if (is_global && s_apb_paddr[4:2] == 3'd3) irq_enable_reg <= s_apb_pwdata;
      if (is_coef) coef_reg[coef_set][coef_tap] <= s_apb_pwdata[15:0];
      if (is_ctrl) enable_reg[ch_index[5:0]] <= s_apb_pwdata[0];
      if (is_shadow) shadow_reg[ch_index[5:0]][shadow_index] <= s_apb_pwdata;
    end
  end

  // One output beat per accepted input beat
  logic [15:0] fifo_reg[FIFO_DEPTH];
  logic [ 5:0] fifo_count_reg;
  logic [ 4:0] fifo_read_reg;
  logic [ 4:0] fifo_write_reg;

  wire         beat_accepted = s_axis_tvalid && s_axis_tuser < NUM_CH && enable_reg[s_axis_tuser];
  wire         beat_out = m_axis_tvalid && m_axis_tready;
  wire         push = beat_accepted && fifo_count_reg < FIFO_DEPTH;
  wire [ 1:0]  in_mod = shadow_reg[s_axis_tuser][0][1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_accepted_reg  <= '0;
      in_discarded_reg <= '0;
      out_symbols_reg  <= '0;
      fifo_count_reg   <= '0;
      fifo_read_reg    <= '0;
      fifo_write_reg   <= '0;
    end else begin
      if (s_axis_tvalid && beat_accepted) in_accepted_reg <= in_accepted_reg + 1;
      if (s_axis_tvalid && !beat_accepted) in_discarded_reg <= in_discarded_reg + 1;
      if (beat_out) out_symbols_reg <= out_symbols_reg + 1;
      if (push) begin
        fifo_reg[fifo_write_reg] <= {s_axis_tdata[31], s_axis_tdata[15], in_mod, 6'd0, s_axis_tuser};
        fifo_write_reg <= fifo_write_reg + 1;
      end
      if (beat_out) fifo_read_reg <= fifo_read_reg + 1;
      fifo_count_reg <= fifo_count_reg + 6'(push) - 6'(beat_out);
    end
  end

  // Output beat from the FIFO head
  wire [15:0] head = fifo_reg[fifo_read_reg];
  wire [ 5:0] llr_i = head[14] ? -6'sd8 : 6'sd8;
  wire [ 5:0] llr_q = head[15] ? -6'sd8 : 6'sd8;

  assign m_axis_tvalid = rst_n && fifo_count_reg != 0;
  assign m_axis_tdata = {6'd0, 6'd0, head[13:12] == 2'd0 ? 6'd0 : llr_q, llr_i};
  assign m_axis_tuser = {1'b0, 1'b0, head[13:12], head[5:0]};

  wire unused = &{1'b0, s_apb_pprot, s_axis_tdata[30:16], s_axis_tdata[14:0], head[11:6]};

endmodule
