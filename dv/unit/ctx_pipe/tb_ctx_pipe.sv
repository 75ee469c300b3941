// Context pipe unit testbench

module tb_ctx_pipe;

  timeunit 1ns; timeprecision 1ps;

  localparam integer NUM_CONFIGS = 8;

  // Context widths of the large build, with their forwarding
  localparam integer NUM_DESIGN = 21;
  localparam integer DESIGN_WIDTH[NUM_DESIGN] = '{
      2,
      10,
      17,
      22,
      29,
      29,
      32,
      35,
      39,
      40,
      40,
      43,
      44,
      52,
      57,
      90,
      145,
      223,
      241,
      317,
      433
  };
  localparam integer DESIGN_FORWARD[NUM_DESIGN] = '{
      1,
      1,
      1,
      1,
      0,
      0,
      1,
      1,
      1,
      1,
      0,
      0,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      0,
      1
  };

  logic                   clk = 1'b0;
  logic [NUM_CONFIGS-1:0] done;
  logic [ NUM_DESIGN-1:0] design_done;
  logic                   line_done;

  always #1 clk = ~clk;

  // Flip-flop storage, 64 channels
  ctx_pipe_harness #(
      .NAME       ("w32_ch64"),
      .WIDTH      (32),
      .NUM_CH     (64),
      .CH_W       (6),
      .RESET_VALUE(32'h8000_0001),
      .SEED       (11)
  ) u_w32_ch64 (
      .clk (clk),
      .done(done[0])
  );

  // Largest flip-flop array
  ctx_pipe_harness #(
      .NAME       ("w64_ch64"),
      .WIDTH      (64),
      .NUM_CH     (64),
      .CH_W       (6),
      .RESET_VALUE(64'h0123_4567_89AB_CDEF),
      .SEED       (12)
  ) u_w64_ch64 (
      .clk (clk),
      .done(done[1])
  );

  // Smallest macro array, second tile one bit wide
  ctx_pipe_harness #(
      .NAME       ("w65_ch64"),
      .WIDTH      (65),
      .NUM_CH     (64),
      .CH_W       (6),
      .RESET_VALUE({1'b1, 64'h0}),
      .SEED       (13)
  ) u_w65_ch64 (
      .clk (clk),
      .done(done[2])
  );

  // Macro tiles, 64 channels
  ctx_pipe_harness #(
      .NAME       ("w100_ch64"),
      .WIDTH      (100),
      .NUM_CH     (64),
      .CH_W       (6),
      .RESET_VALUE(100'h5_A5A5_0000_FFFF_1234_5678_9ABC),
      .SEED       (14)
  ) u_w100_ch64 (
      .clk (clk),
      .done(done[3])
  );

  // Flip-flop storage, 8 channels
  ctx_pipe_harness #(
      .NAME       ("w12_ch8"),
      .WIDTH      (12),
      .NUM_CH     (8),
      .CH_W       (3),
      .RESET_VALUE(12'h800),
      .SEED       (15)
  ) u_w12_ch8 (
      .clk (clk),
      .done(done[4])
  );

  // Small build indexing, 8 channels on a 6-bit channel field
  ctx_pipe_harness #(
      .NAME       ("w40_ch8_w6"),
      .WIDTH      (40),
      .NUM_CH     (8),
      .CH_W       (6),
      .RESET_VALUE(40'hFF_0000_0001),
      .SEED       (16)
  ) u_w40_ch8_w6 (
      .clk (clk),
      .done(done[5])
  );

  // Macro tiles, 8 channels
  ctx_pipe_harness #(
      .NAME       ("w600_ch8"),
      .WIDTH      (600),
      .NUM_CH     (8),
      .CH_W       (3),
      .RESET_VALUE({20{30'h2AAA_5555}}),
      .SEED       (17)
  ) u_w600_ch8 (
      .clk (clk),
      .done(done[6])
  );

  // Single-bit context
  ctx_pipe_harness #(
      .NAME       ("w1_ch64"),
      .WIDTH      (1),
      .NUM_CH     (64),
      .CH_W       (6),
      .RESET_VALUE(1'b1),
      .SEED       (18)
  ) u_w1_ch64 (
      .clk (clk),
      .done(done[7])
  );

  // Every context width of the large build on its own tiles, 64 channels
  for (genvar index = 0; index < NUM_DESIGN; index++) begin : g_design
    localparam integer WIDTH = DESIGN_WIDTH[index];

    ctx_pipe_harness #(
        .NAME       ($sformatf("design_w%0d_f%0d", WIDTH, DESIGN_FORWARD[index])),
        .WIDTH      (WIDTH),
        .NUM_CH     (64),
        .CH_W       (6),
        .RESET_VALUE({WIDTH{1'b1}} >> (index % 3)),
        .SEED       (100 + index),
        .FORWARD    (DESIGN_FORWARD[index])
    ) u_harness (
        .clk (clk),
        .done(design_done[index])
    );
  end

  // Matched-filter delay line, widest context, without forwarding
  ctx_pipe_harness #(
      .NAME       ("design_w768_f0"),
      .WIDTH      (768),
      .NUM_CH     (64),
      .CH_W       (6),
      .RESET_VALUE('0),
      .SEED       (130),
      .FORWARD    (0)
  ) u_line (
      .clk (clk),
      .done(line_done)
  );

  // Finish when every configuration has passed
  initial begin
    wait (&done && &design_done && line_done);
    @(posedge clk);
    $display("PASS tb_ctx_pipe: %0d configurations and %0d context widths of the large build",
             NUM_CONFIGS, NUM_DESIGN + 1);
    $finish;
  end

  // Bound the run time
  initial begin
    #(3.0 * 200000);
    $fatal(1, "tb_ctx_pipe: time-out");
  end

endmodule
