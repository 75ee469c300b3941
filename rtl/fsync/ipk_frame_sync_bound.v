// Three quarters of a turn per frame as a frequency bound

module ipk_frame_sync_bound (
    input  wire        clk,
    input  wire [12:0] frame_len,
    output reg  [16:0] bound
);

  localparam integer LEAD_W = 4;

  reg  [       6:0] lead_index;
  reg  [LEAD_W-1:0] lead_pos;
  reg  [       6:0] lead_index_reg;
  reg  [LEAD_W-1:0] lead_pos_reg   [1:2];
  wire [      15:0] recip;
  reg  [      15:0] recip_reg;
  wire [      16:0] triple;

  // Normalize the frame length to its eight leading bits; it is never below 128
  always @(*) begin
    if (frame_len[12]) begin
      lead_pos   = 4'd12;
      lead_index = frame_len[11:5];
    end else if (frame_len[11]) begin
      lead_pos   = 4'd11;
      lead_index = frame_len[10:4];
    end else if (frame_len[10]) begin
      lead_pos   = 4'd10;
      lead_index = frame_len[9:3];
    end else if (frame_len[9]) begin
      lead_pos   = 4'd9;
      lead_index = frame_len[8:2];
    end else if (frame_len[8]) begin
      lead_pos   = 4'd8;
      lead_index = frame_len[7:1];
    end else begin
      lead_pos   = 4'd7;
      lead_index = frame_len[6:0];
    end
  end

  always @(posedge clk) begin
    lead_index_reg  <= lead_index;
    lead_pos_reg[1] <= lead_pos;
  end

  ipk_frame_sync_frame_rom u_frame_rom (
      .index(lead_index_reg),
      .value(recip)
  );

  assign triple = {recip_reg, 1'b0} + {1'b0, recip_reg};

  always @(posedge clk) begin
    recip_reg       <= recip;
    lead_pos_reg[2] <= lead_pos_reg[1];
  end

  // 3 2^22 / L8 in 2^-24 cycles per symbol is three times the reciprocal
  // shifted right by p - 7
  always @(posedge clk) begin
    bound <= triple >> (lead_pos_reg[2] - 4'd7);
  end

endmodule
