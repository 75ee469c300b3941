// Channelizer replay model

module tb_channelizer (
    input  logic        clk,
    input  logic        active,
    input  int          cycle,
    output logic        s_axis_tvalid,
    output logic [31:0] s_axis_tdata,
    output logic [ 5:0] s_axis_tuser,
    output logic        done,
    output longint      beats
);

  string path;
  int    file;
  int    lines;

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    done          = 1'b0;
    beats         = 0;
    lines         = 0;
    if (!$value$plusargs("dir=%s", path)) $fatal(1, "channelizer: +dir= not given");
    path = {path, "/slots.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "channelizer: cannot open %s", path);
    $display("channelizer: replaying %s", path);
  end

  // Replay line k of slots.txt in cycle k, through any later reset
  always @(negedge clk) begin
    if (active && !done) begin
      int valid;
      int ch;
      int sample_i;
      int sample_q;
      int fields;
      string line;

      if (cycle != lines) $fatal(1, "channelizer: cycle %0d but line %0d", cycle, lines);
      if ($fgets(line, file) == 0) begin
        done          = 1'b1;
        s_axis_tvalid = 1'b0;
        $fclose(file);
        $display("channelizer: %0d lines, %0d beats, done at cycle %0d", lines, beats, cycle);
      end else begin
        fields = $sscanf(line, "%d %d %d %d", valid, ch, sample_i, sample_q);
        if (fields != 4 || valid < 0 || valid > 1 || ch < 0 || ch > 63 || sample_i < -32768 ||
            sample_i > 32767 || sample_q < -32768 || sample_q > 32767)
          $fatal(1, "channelizer: %s line %0d is malformed", path, lines + 1);
        lines++;
        s_axis_tvalid = valid[0];
        s_axis_tuser  = ch[5:0];
        s_axis_tdata  = {sample_q[15:0], sample_i[15:0]};
        if (valid != 0) beats++;
      end
    end
  end

endmodule
