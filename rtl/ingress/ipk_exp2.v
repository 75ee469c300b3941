// Log-domain gain to shift and mantissa

module ipk_exp2 #(
    parameter integer GAIN_W  = 12,
    parameter integer SHIFT_W = GAIN_W - 6
) (
    input  wire               clk,
    input  wire [ GAIN_W-1:0] in_gain,
    output wire [SHIFT_W-1:0] out_shift,
    output wire [       15:0] out_mant
);

  localparam integer FRAC_W = 6;

  reg [SHIFT_W-1:0] shift_reg;
  reg [       15:0] mant_reg;
  reg [       15:0] mant_next;

  // Look up 2^(f/64) in unsigned Q1.15, rounded to nearest
  always @(*) begin
    case (in_gain[FRAC_W-1:0])
      6'd0:    mant_next = 16'd32768;
      6'd1:    mant_next = 16'd33125;
      6'd2:    mant_next = 16'd33486;
      6'd3:    mant_next = 16'd33850;
      6'd4:    mant_next = 16'd34219;
      6'd5:    mant_next = 16'd34591;
      6'd6:    mant_next = 16'd34968;
      6'd7:    mant_next = 16'd35349;
      6'd8:    mant_next = 16'd35734;
      6'd9:    mant_next = 16'd36123;
      6'd10:   mant_next = 16'd36516;
      6'd11:   mant_next = 16'd36914;
      6'd12:   mant_next = 16'd37316;
      6'd13:   mant_next = 16'd37722;
      6'd14:   mant_next = 16'd38133;
      6'd15:   mant_next = 16'd38548;
      6'd16:   mant_next = 16'd38968;
      6'd17:   mant_next = 16'd39392;
      6'd18:   mant_next = 16'd39821;
      6'd19:   mant_next = 16'd40255;
      6'd20:   mant_next = 16'd40693;
      6'd21:   mant_next = 16'd41136;
      6'd22:   mant_next = 16'd41584;
      6'd23:   mant_next = 16'd42037;
      6'd24:   mant_next = 16'd42495;
      6'd25:   mant_next = 16'd42958;
      6'd26:   mant_next = 16'd43425;
      6'd27:   mant_next = 16'd43898;
      6'd28:   mant_next = 16'd44376;
      6'd29:   mant_next = 16'd44859;
      6'd30:   mant_next = 16'd45348;
      6'd31:   mant_next = 16'd45842;
      6'd32:   mant_next = 16'd46341;
      6'd33:   mant_next = 16'd46846;
      6'd34:   mant_next = 16'd47356;
      6'd35:   mant_next = 16'd47871;
      6'd36:   mant_next = 16'd48393;
      6'd37:   mant_next = 16'd48920;
      6'd38:   mant_next = 16'd49452;
      6'd39:   mant_next = 16'd49991;
      6'd40:   mant_next = 16'd50535;
      6'd41:   mant_next = 16'd51085;
      6'd42:   mant_next = 16'd51642;
      6'd43:   mant_next = 16'd52204;
      6'd44:   mant_next = 16'd52773;
      6'd45:   mant_next = 16'd53347;
      6'd46:   mant_next = 16'd53928;
      6'd47:   mant_next = 16'd54515;
      6'd48:   mant_next = 16'd55109;
      6'd49:   mant_next = 16'd55709;
      6'd50:   mant_next = 16'd56316;
      6'd51:   mant_next = 16'd56929;
      6'd52:   mant_next = 16'd57549;
      6'd53:   mant_next = 16'd58176;
      6'd54:   mant_next = 16'd58809;
      6'd55:   mant_next = 16'd59449;
      6'd56:   mant_next = 16'd60097;
      6'd57:   mant_next = 16'd60751;
      6'd58:   mant_next = 16'd61413;
      6'd59:   mant_next = 16'd62081;
      6'd60:   mant_next = 16'd62757;
      6'd61:   mant_next = 16'd63441;
      6'd62:   mant_next = 16'd64132;
      default: mant_next = 16'd64830;
    endcase
  end

  // Split off the integer part, floor(G / 64)
  always @(posedge clk) begin
    shift_reg <= in_gain[GAIN_W-1:FRAC_W];
    mant_reg  <= mant_next;
  end

  assign out_shift = shift_reg;
  assign out_mant  = mant_reg;

endmodule
