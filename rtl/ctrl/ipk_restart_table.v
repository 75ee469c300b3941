// Recent restart table

module ipk_restart_table #(
    parameter integer SLOTS = 16,
    parameter integer HOLD  = 256
) (
    clk,
    rst_n,
    lookup_ch,
    busy,
    alloc_valid,
    alloc_ch,
    session_valid,
    session_ch,
    full
);

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "ipk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REMAIN_W = $clog2(HOLD);
  // Lookups happen in the setup phase, one cycle ahead of the access they guard, so an entry
  // starts one count short of HOLD - 1
  localparam integer LAST_COUNT = HOLD - 2;
  localparam [REMAIN_W-1:0] REMAIN_START = LAST_COUNT[REMAIN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CH_W-1:0] lookup_ch;
  output reg busy;
  input wire alloc_valid;
  input wire [CH_W-1:0] alloc_ch;
  input wire session_valid;
  input wire [CH_W-1:0] session_ch;
  output reg full;

  reg [CH_W-1:0] ch_reg[0:SLOTS-1];
  reg [REMAIN_W-1:0] remain_reg[0:SLOTS-1];
  reg [SLOTS-1:0] live;
  reg [SLOTS-1:0] take;
  reg [SLOTS-1:0] spare;
  reg found_spare;
  wire [SLOTS-1:0] session_take;

  // Match live entries and pick the first free one
  integer slot;
  always @(*) begin
    busy = 1'b0;
    full = 1'b1;
    take = {SLOTS{1'b0}};
    spare = {SLOTS{1'b0}};
    found_spare = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      live[slot] = (remain_reg[slot] != {REMAIN_W{1'b0}});
      if (live[slot] && (ch_reg[slot] == lookup_ch)) begin
        busy = 1'b1;
      end
      if (!live[slot] && !full && !found_spare) begin
        spare[slot] = 1'b1;
        found_spare = 1'b1;
      end
      if (!live[slot] && full) begin
        take[slot] = 1'b1;
        full = 1'b0;
      end
    end
  end

  // A session in the same cycle as an APB restart takes the second free slot
  assign session_take = {SLOTS{session_valid}} & (alloc_valid ? spare : take);

  // Count every entry down; a new restart takes the free slot
  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        remain_reg[slot] <= {REMAIN_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if ((alloc_valid && take[slot]) || session_take[slot]) begin
          remain_reg[slot] <= REMAIN_START;
        end else if (live[slot]) begin
          remain_reg[slot] <= remain_reg[slot] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (alloc_valid && take[slot]) begin
        ch_reg[slot] <= alloc_ch;
      end
      if (session_take[slot]) begin
        ch_reg[slot] <= session_ch;
      end
    end
  end

endmodule
