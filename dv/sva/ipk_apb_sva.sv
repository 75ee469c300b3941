// APB port and interrupt checker

module ipk_apb_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [15:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [ 2:0] s_apb_pprot,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,
    input wire        irq
);

  wire        setup = s_apb_psel && !s_apb_penable;
  wire        access = s_apb_psel && s_apb_penable;
  wire [55:0] request = {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot};

  // Requester side
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("apb: setup phase not followed by an access phase");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("apb: PENABLE without PSEL");

  a_request_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(request))
  else $error("apb: request changed between setup and access");

  a_request_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready |=> access && $stable(
      request
  ))
  else $error("apb: request changed or dropped during a wait state");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access && s_apb_pready |=> !s_apb_penable)
  else $error("apb: PENABLE still high after the transfer ended");

  // Completer side
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) access && s_apb_pslverr |-> s_apb_pready)
  else $error("apb: PSLVERR without PREADY");

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("apb: PREADY high during reset");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("apb: irq high during reset");

  // Transfer cases reached
  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) access && !s_apb_pready);

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access && s_apb_pready && s_apb_pslverr);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) access && s_apb_pready ##1 setup);

endmodule

bind ipk_demod ipk_apb_sva u_apb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pprot  (s_apb_pprot),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq)
);
