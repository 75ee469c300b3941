// Reciprocal constants of the unique word length

module ipk_frame_sync_recip (
    input  wire        clk,
    input  wire [ 4:0] quarter_len,
    output reg  [15:0] amp_scale,
    output reg  [15:0] amp3_scale,
    output reg  [15:0] power_scale,
    output reg  [15:0] freq_scale,
    output reg  [15:0] phase_scale
);

  // Columns for N = 4 * quarter_len:
  // amp_scale   round(2^12 * 256 / (K N)), K the CORDIC gain 1.6467602
  // amp3_scale  round(2^12 * 256 / (K 3 N / 4)), for the last three quarters
  // power_scale round(2^10 * 64 / N)
  // freq_scale  round(2^8 * 1024 / N)
  // phase_scale round(2^12 * (2 N + 94) / N)
  always @(posedge clk) begin
    case (quarter_len)
      5'd4: begin
        amp_scale   <= 16'd39797;
        amp3_scale  <= 16'd53063;
        power_scale <= 16'd4096;
        freq_scale  <= 16'd16384;
        phase_scale <= 16'd32256;
      end
      5'd5: begin
        amp_scale   <= 16'd31838;
        amp3_scale  <= 16'd42450;
        power_scale <= 16'd3277;
        freq_scale  <= 16'd13107;
        phase_scale <= 16'd27443;
      end
      5'd6: begin
        amp_scale   <= 16'd26531;
        amp3_scale  <= 16'd35375;
        power_scale <= 16'd2731;
        freq_scale  <= 16'd10923;
        phase_scale <= 16'd24235;
      end
      5'd7: begin
        amp_scale   <= 16'd22741;
        amp3_scale  <= 16'd30321;
        power_scale <= 16'd2341;
        freq_scale  <= 16'd9362;
        phase_scale <= 16'd21943;
      end
      5'd8: begin
        amp_scale   <= 16'd19898;
        amp3_scale  <= 16'd26531;
        power_scale <= 16'd2048;
        freq_scale  <= 16'd8192;
        phase_scale <= 16'd20224;
      end
      5'd9: begin
        amp_scale   <= 16'd17688;
        amp3_scale  <= 16'd23583;
        power_scale <= 16'd1820;
        freq_scale  <= 16'd7282;
        phase_scale <= 16'd18887;
      end
      5'd10: begin
        amp_scale   <= 16'd15919;
        amp3_scale  <= 16'd21225;
        power_scale <= 16'd1638;
        freq_scale  <= 16'd6554;
        phase_scale <= 16'd17818;
      end
      5'd11: begin
        amp_scale   <= 16'd14472;
        amp3_scale  <= 16'd19295;
        power_scale <= 16'd1489;
        freq_scale  <= 16'd5958;
        phase_scale <= 16'd16943;
      end
      5'd12: begin
        amp_scale   <= 16'd13266;
        amp3_scale  <= 16'd17688;
        power_scale <= 16'd1365;
        freq_scale  <= 16'd5461;
        phase_scale <= 16'd16213;
      end
      5'd13: begin
        amp_scale   <= 16'd12245;
        amp3_scale  <= 16'd16327;
        power_scale <= 16'd1260;
        freq_scale  <= 16'd5041;
        phase_scale <= 16'd15596;
      end
      5'd14: begin
        amp_scale   <= 16'd11371;
        amp3_scale  <= 16'd15161;
        power_scale <= 16'd1170;
        freq_scale  <= 16'd4681;
        phase_scale <= 16'd15067;
      end
      5'd15: begin
        amp_scale   <= 16'd10613;
        amp3_scale  <= 16'd14150;
        power_scale <= 16'd1092;
        freq_scale  <= 16'd4369;
        phase_scale <= 16'd14609;
      end
      default: begin
        amp_scale   <= 16'd9949;
        amp3_scale  <= 16'd13266;
        power_scale <= 16'd1024;
        freq_scale  <= 16'd4096;
        phase_scale <= 16'd14208;
      end
    endcase
  end

endmodule
