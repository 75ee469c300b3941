// Recent restart table

module ipk_restart_table #(
    parameter integer NUM_CH = 64,
    parameter integer HOLD   = 256
) (
    clk,
    rst_n,
    lookup_ch,
    busy,
    entry_valid,
    entry_ch
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer REMAIN_W = $clog2(HOLD);
  // Lookups happen in the setup phase, one cycle ahead of the access they guard, so an entry
  // starts one count short of HOLD - 1
  localparam integer LAST_COUNT = HOLD - 2;
  localparam [REMAIN_W-1:0] REMAIN_START = LAST_COUNT[REMAIN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CH_W-1:0] lookup_ch;
  output wire busy;
  input wire entry_valid;
  input wire [CH_W-1:0] entry_ch;

  reg [REMAIN_W-1:0] remain_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] live;

  // Flag every channel with a restart or session in the last HOLD cycles
  integer ch;
  always @(*) begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      live[ch] = (remain_reg[ch] != {REMAIN_W{1'b0}});
    end
  end

  assign busy = live[lookup_ch[IDX_W-1:0]];

  // Count every live channel down; a restart or session reloads its own channel
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        remain_reg[ch] <= {REMAIN_W{1'b0}};
      end
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (entry_valid && (entry_ch[IDX_W-1:0] == ch[IDX_W-1:0])) begin
          remain_reg[ch] <= REMAIN_START;
        end else if (live[ch]) begin
          remain_reg[ch] <= remain_reg[ch] - 1'b1;
        end
      end
    end
  end

endmodule
