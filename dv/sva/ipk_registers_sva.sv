// Counter, status mirror and interrupt checks

module ipk_count_bank_sva #(
    parameter integer NUM_CH  = 64,
    parameter integer CH_W    = 6,
    parameter integer FIELDS  = 1,
    parameter integer INC_W   = 1,
    parameter integer FIELD_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic ev_valid,
    input logic [CH_W-1:0] ev_ch,
    input logic [FIELDS*INC_W-1:0] ev_inc,
    input logic [FIELDS-1:0] ev_load,
    input logic [31:0] ev_value,
    input logic rd_valid,
    input logic [CH_W-1:0] rd_ch,
    input logic [FIELD_W-1:0] rd_field,
    input logic [31:0] rd_value
);

  // Count every event in the cycle it arrives
  logic [31:0] count[NUM_CH][FIELDS];
  logic [31:0] expect_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) for (int f = 0; f < FIELDS; f++) count[ch][f] <= '0;
    end else if (ev_valid) begin
      for (int f = 0; f < FIELDS; f++) begin
        if (ev_load[f]) count[ev_ch][f] <= ev_value;
        else count[ev_ch][f] <= count[ev_ch][f] + 32'(ev_inc[f*INC_W+:INC_W]);
      end
    end
  end

  // A read returns the count before the events of its own cycle
  always_comb begin
    expect_now = '0;
    if (rd_ch < NUM_CH && rd_field < FIELDS) expect_now = count[rd_ch][rd_field];
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Channel indices stay in range
  a_ev_ch_range :
  assert property (ev_valid |-> ev_ch < NUM_CH);

  a_rd_exact :
  assert property (rd_valid && rd_ch < NUM_CH |=> rd_value == $past(expect_now))
  else
    $error(
        "count bank: channel %0d field %0d read %h, expected %h",
        $past(
            rd_ch
        ),
        $past(
            rd_field
        ),
        rd_value,
        $past(
            expect_now
        )
    );

  // Events of one channel in consecutive cycles, and a read that meets a write
  c_back_to_back :
  cover property (ev_valid ##1 ev_valid && ev_ch == $past(ev_ch));

  c_read_meets_write :
  cover property (rd_valid && $past(ev_valid) && rd_ch == $past(ev_ch));

endmodule

module ipk_status_mirror_sva #(
    parameter integer NUM_CH = 64,
    parameter integer CH_W   = 6,
    parameter integer WIDTH  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic [CH_W-1:0] wr_ch,
    input logic [WIDTH-1:0] wr_data,
    input logic restart_valid,
    input logic [CH_W-1:0] restart_ch,
    input logic rd_valid,
    input logic [CH_W-1:0] rd_ch,
    input logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] value[NUM_CH];
  logic valid[NUM_CH];

  // Last value of the session; a restart clears it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) valid[ch] <= 1'b0;
    end else begin
      if (wr_valid) begin
        value[wr_ch] <= wr_data;
        valid[wr_ch] <= 1'b1;
      end
      if (restart_valid) valid[restart_ch] <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Channel indices stay in range
  a_wr_ch_range :
  assert property (wr_valid |-> wr_ch < NUM_CH);

  // A read sees the writes and restarts up to its own cycle
  a_rd_exact :
  assert property (rd_valid && rd_ch < NUM_CH |=> rd_data == (valid[$past(
      rd_ch
  )] ? value[$past(
      rd_ch
  )] : '0))
  else $error("status mirror: channel %0d read %h", $past(rd_ch), rd_data);

  c_read_meets_write :
  cover property (rd_valid && wr_valid && rd_ch == wr_ch);

endmodule

module ipk_irq_sva #(
    parameter integer NUM_CH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic fs_event_valid,
    input logic [5:0] fs_event_ch,
    input logic fs_event_lock,
    input logic fs_event_loss,
    input logic fs_event_slip,
    input logic drop_frame_valid,
    input logic [5:0] drop_frame_ch,
    input logic spacing_valid,
    input logic [5:0] spacing_ch,
    input logic discard_event,
    input logic refused_event,
    input logic global_clear_valid,
    input logic ch_clear_valid,
    input logic ch_enable_valid,
    input logic [5:0] write_ch,
    input logic [31:0] write_data,
    input logic [NUM_CH*5-1:0] status_reg,
    input logic [NUM_CH*5-1:0] enable_reg,
    input logic [31:0] events
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // One register write per transfer
  a_no_double_write :
  assert property (!(ch_clear_valid && ch_enable_valid));

  a_channel_summary :
  assert property (events[0] == |(status_reg & enable_reg));

  a_global_sticky_discard :
  assert property (discard_event |=> events[1]);

  a_global_sticky_refused :
  assert property (refused_event |=> events[2]);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    wire fs_hit = fs_event_valid && fs_event_ch[IDX_W-1:0] == ch;
    wire drop_hit = drop_frame_valid && drop_frame_ch[IDX_W-1:0] == ch;
    wire spacing_hit = spacing_valid && spacing_ch[IDX_W-1:0] == ch;
    wire clear_hit = ch_clear_valid && write_ch[IDX_W-1:0] == ch;
    wire [4:0] set_now = {
      spacing_hit,
      drop_hit,
      fs_hit && fs_event_slip,
      fs_hit && fs_event_loss,
      fs_hit && fs_event_lock
    };
    wire [4:0] clear_now = clear_hit ? write_data[4:0] : 5'd0;

    // Keep the last cycle's bits and requests; $past of a generate-local net is
    // not sampled reliably by the simulator
    logic [4:0] status_prev;
    logic [4:0] set_prev;
    logic [4:0] clear_prev;
    logic live_prev;

    always_ff @(posedge clk) begin
      status_prev <= status_reg[5*ch+:5];
      set_prev    <= set_now;
      clear_prev  <= clear_now;
      live_prev   <= rst_n;
    end

    // An event sets its bit even against a write of 1 in the same cycle
    a_event_sets :
    assert property (live_prev |-> (status_reg[5*ch+:5] & set_prev) == set_prev)
    else $error("irq: ch %0d status %b after events %b", ch, status_reg[5*ch+:5], set_prev);

    // A bit falls only by a write of 1 to it, and rises only by an event
    a_clear_only_by_write :
    assert property (live_prev |-> (status_prev & ~status_reg[5*ch+:5] & ~clear_prev) == '0)
    else
      $error(
          "irq: ch %0d status %b from %b, clear %b",
          ch,
          status_reg[5*ch+:5],
          status_prev,
          clear_prev
      );

    a_set_only_by_event :
    assert property (live_prev |-> (status_reg[5*ch+:5] & ~status_prev & ~set_prev) == '0)
    else
      $error(
          "irq: ch %0d status %b from %b, events %b", ch, status_reg[5*ch+:5], status_prev, set_prev
      );

    c_clear_meets_event :
    cover property (|(set_now & clear_now));
  end

endmodule

module ipk_counters_sva (
    input logic clk,
    input logic rst_n,
    input logic drop_symbol_valid,
    input logic drop_frame_valid
);

  // The drop row counts a cut frame only with the symbol that starts it
  a_frame_with_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) drop_frame_valid |-> drop_symbol_valid);

endmodule

bind ipk_counters ipk_counters_sva u_counters_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .drop_symbol_valid(drop_symbol_valid),
    .drop_frame_valid (drop_frame_valid)
);

bind ipk_count_bank ipk_count_bank_sva #(
    .NUM_CH (NUM_CH),
    .CH_W   (CH_W),
    .FIELDS (FIELDS),
    .INC_W  (INC_W),
    .FIELD_W(FIELD_W)
) u_count_bank_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .ev_valid(ev_valid),
    .ev_ch   (ev_ch),
    .ev_inc  (ev_inc),
    .ev_load (ev_load),
    .ev_value(ev_value),
    .rd_valid(rd_valid),
    .rd_ch   (rd_ch),
    .rd_field(rd_field),
    .rd_value(rd_value)
);

bind ipk_status_mirror ipk_status_mirror_sva #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .WIDTH (WIDTH)
) u_status_mirror_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_valid     (wr_valid),
    .wr_ch        (wr_ch),
    .wr_data      (wr_data),
    .restart_valid(restart_valid),
    .restart_ch   (restart_ch),
    .rd_valid     (rd_valid),
    .rd_ch        (rd_ch),
    .rd_data      (rd_data)
);

bind ipk_irq ipk_irq_sva #(
    .NUM_CH(NUM_CH)
) u_irq_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .fs_event_valid    (fs_event_valid),
    .fs_event_ch       (fs_event_ch),
    .fs_event_lock     (fs_event_lock),
    .fs_event_loss     (fs_event_loss),
    .fs_event_slip     (fs_event_slip),
    .drop_frame_valid  (drop_frame_valid),
    .drop_frame_ch     (drop_frame_ch),
    .spacing_valid     (spacing_valid),
    .spacing_ch        (spacing_ch),
    .discard_event     (discard_event),
    .refused_event     (refused_event),
    .global_clear_valid(global_clear_valid),
    .ch_clear_valid    (ch_clear_valid),
    .ch_enable_valid   (ch_enable_valid),
    .write_ch          (write_ch),
    .write_data        (write_data),
    .status_reg        (status_reg),
    .enable_reg        (enable_reg),
    .events            (events)
);
