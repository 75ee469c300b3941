// Interrupt status and enables

module ipk_irq #(
    parameter integer NUM_CH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fs_event_valid,
    input  wire [ 5:0] fs_event_ch,
    input  wire        fs_event_lock,
    input  wire        fs_event_loss,
    input  wire        fs_event_slip,
    input  wire        drop_frame_valid,
    input  wire [ 5:0] drop_frame_ch,
    input  wire        spacing_valid,
    input  wire [ 5:0] spacing_ch,
    input  wire        discard_event,
    input  wire        refused_event,
    input  wire        global_clear_valid,
    input  wire        ch_clear_valid,
    input  wire        ch_enable_valid,
    input  wire [ 5:0] write_ch,
    input  wire [31:0] write_data,
    input  wire [ 5:0] dec_ch,
    input  wire [ 4:0] dec_word,
    output reg  [31:0] rd_value,
    output wire [63:0] channels,
    output reg  [31:0] events
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer EV_W = 5;

  // Channel event bits
  localparam integer EV_LOCK = 0;
  localparam integer EV_LOSS = 1;
  localparam integer EV_SLIP = 2;
  localparam integer EV_DROP = 3;
  localparam integer EV_SPACING = 4;

  // Global event bits
  localparam integer IRQ_CHANNEL = 0;
  localparam integer IRQ_DISCARD = 1;
  localparam integer IRQ_REFUSED = 2;

  reg     [NUM_CH*EV_W-1:0] status_reg;
  reg     [NUM_CH*EV_W-1:0] enable_reg;
  reg     [NUM_CH*EV_W-1:0] status_next;
  reg     [     NUM_CH-1:0] pending;
  reg                       discard_reg;
  reg                       refused_reg;
  wire    [      IDX_W-1:0] dec_index;

  // The write data above the event fields is reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           31:0] unused_write_data = write_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clear on a write of 1 and set on an event; an event in the same cycle wins
  integer                   ch;
  always @(*) begin
    status_next = status_reg;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (ch_clear_valid && (write_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
        status_next[ch*EV_W+:EV_W] = status_reg[ch*EV_W+:EV_W] & ~write_data[EV_W-1:0];
      end
      if (fs_event_valid && (fs_event_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
        status_next[ch*EV_W+EV_LOCK] = status_next[ch*EV_W+EV_LOCK] | fs_event_lock;
        status_next[ch*EV_W+EV_LOSS] = status_next[ch*EV_W+EV_LOSS] | fs_event_loss;
        status_next[ch*EV_W+EV_SLIP] = status_next[ch*EV_W+EV_SLIP] | fs_event_slip;
      end
      if (drop_frame_valid && (drop_frame_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
        status_next[ch*EV_W+EV_DROP] = 1'b1;
      end
      if (spacing_valid && (spacing_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
        status_next[ch*EV_W+EV_SPACING] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg  <= {(NUM_CH * EV_W) {1'b0}};
      enable_reg  <= {(NUM_CH * EV_W) {1'b0}};
      discard_reg <= 1'b0;
      refused_reg <= 1'b0;
    end else begin
      status_reg <= status_next;
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (ch_enable_valid && (write_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          enable_reg[ch*EV_W+:EV_W] <= write_data[EV_W-1:0];
        end
      end
      discard_reg <= discard_event ||
          (discard_reg && !(global_clear_valid && write_data[IRQ_DISCARD]));
      refused_reg <= refused_event ||
          (refused_reg && !(global_clear_valid && write_data[IRQ_REFUSED]));
    end
  end

  // Summarize the enabled events of every channel
  always @(*) begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      pending[ch] = |(status_reg[ch*EV_W+:EV_W] & enable_reg[ch*EV_W+:EV_W]);
    end
  end

  generate
    if (NUM_CH < 64) begin : g_pad
      assign channels = {{(64 - NUM_CH) {1'b0}}, pending};
    end else begin : g_full
      assign channels = pending;
    end
  endgenerate

  always @(*) begin
    events              = 32'd0;
    events[IRQ_CHANNEL] = |pending;
    events[IRQ_DISCARD] = discard_reg;
    events[IRQ_REFUSED] = refused_reg;
  end

  // Read data for the access phase
  assign dec_index = dec_ch[IDX_W-1:0];

  always @(*) begin
    case (dec_word)
      CFGW_CH_IRQ_STATUS: rd_value = {27'd0, status_reg[dec_index*EV_W+:EV_W]};
      CFGW_CH_IRQ_ENABLE: rd_value = {27'd0, enable_reg[dec_index*EV_W+:EV_W]};
      default: rd_value = 32'd0;
    endcase
  end

endmodule
