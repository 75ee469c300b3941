// Output signature for the initial-state check

module tb_output_signature (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_axis_tvalid,
    input  logic [23:0] m_axis_tdata,
    input  logic [ 9:0] m_axis_tuser,
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic        s_apb_pready,
    input  logic [31:0] s_apb_prdata,
    input  logic        s_apb_pslverr,
    input  logic        irq,
    output logic [63:0] signature
);

  localparam logic [63:0] FNV_OFFSET = 64'hCBF2_9CE4_8422_2325;
  localparam logic [63:0] FNV_PRIME = 64'h0000_0100_0000_01B3;

  // Fold every output into the signature in each cycle out of reset. Payload
  // fields count only while their valid or ready qualifies them.
  wire        apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire [31:0] stream_word = {m_axis_tvalid, 7'd0, m_axis_tvalid ? m_axis_tdata : 24'd0};
  wire [31:0] status_word = {s_apb_pready, apb_done && s_apb_pslverr, irq, 19'd0,
                             m_axis_tvalid ? m_axis_tuser : 10'd0};
  wire [31:0] read_word = apb_done && !s_apb_pwrite ? s_apb_prdata : 32'd0;

  initial signature = FNV_OFFSET;

  always @(posedge clk) begin
    if (rst_n) signature <= ((((signature ^ {32'd0, stream_word}) * FNV_PRIME) ^ {status_word, read_word}) * FNV_PRIME);
  end

endmodule
