// Timing front unit testbench


module tb_timing_front;

  `include "ipk_params.vh"

  localparam integer NUM_CH = 64;
  localparam integer SLOT_LATENCY = 5;
  localparam integer RING_LATENCY = 21;
  localparam integer ALONE_CH = 2;
  localparam integer MIXED_CH = 5;
  localparam integer PENDING = 64;

  typedef struct packed {
    logic [31:0] cycle;
    logic [1:0] count;
    logic [1:0] ontime;
    logic [15:0] symnum;
    logic signed [31:0] y0i;
    logic signed [31:0] y0q;
    logic signed [31:0] y1i;
    logic signed [31:0] y1q;
  } slot_t;

  typedef struct packed {
    logic [1:0]  count;
    logic [1:0]  ontime;
    logic [15:0] symnum;
    logic [47:0] lanes;
  } seen_t;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [NUM_CH-1:0] epoch_vec = '0;
  reg cfg_valid = 1'b0;
  reg [CH_W-1:0] cfg_ch = '0;
  reg [CFG_WORD_W-1:0] cfg_word = '0;
  reg [31:0] cfg_data = '0;
  reg restart_valid = 1'b0;
  reg [CH_W-1:0] restart_ch = '0;
  reg s_smp_valid = 1'b0;
  reg [CH_W-1:0] s_smp_ch = '0;
  reg s_smp_epoch = 1'b0;
  reg [SAMP_W-1:0] s_smp_i = '0;
  reg [SAMP_W-1:0] s_smp_q = '0;
  reg tring_wr_valid = 1'b0;
  reg [CH_W-1:0] tring_wr_ch = '0;
  reg [RING_IDX_W-1:0] tring_wr_idx = '0;
  reg [TNCO_W-1:0] tring_wr_data = '0;
  wire m_ip_valid;
  wire [CH_W-1:0] m_ip_ch;
  wire m_ip_epoch;
  wire [1:0] m_ip_count;
  wire [1:0] m_ip_ontime;
  wire [SAMP_W-1:0] m_ip_i0;
  wire [SAMP_W-1:0] m_ip_q0;
  wire [SAMP_W-1:0] m_ip_i1;
  wire [SAMP_W-1:0] m_ip_q1;
  wire [SYMNUM_W-1:0] m_ip_symnum;
  reg apost_valid = 1'b0;
  reg [CH_W-1:0] apost_ch = '0;
  reg [SYMNUM_W-1:0] apost_symnum = '0;
  reg apost_bank = 1'b0;
  wire m_ip_bank;
  wire m_ip_apply;

  // Apply point model: a post names the on-time output that must carry the
  // tag, and the bank of the channel's slots flips on that output
  localparam integer POST_AHEAD = 40;
  localparam integer POST_EVERY = 1500;
  bit apply_wait[NUM_CH];
  bit apply_bank[NUM_CH];
  bit apply_seen[NUM_CH];
  int apply_target[NUM_CH];
  int apply_last[NUM_CH];
  int tags_checked = 0;
  int posts = 0;

  ipk_timing_front #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch_vec     (epoch_vec),
      .cfg_valid     (cfg_valid),
      .cfg_ch        (cfg_ch),
      .cfg_word      (cfg_word),
      .cfg_data      (cfg_data),
      .cfg_bank      (1'b0),
      .bank_vec      ('0),
      .restart_valid (restart_valid),
      .restart_ch    (restart_ch),
      .s_smp_valid   (s_smp_valid),
      .s_smp_ch      (s_smp_ch),
      .s_smp_epoch   (s_smp_epoch),
      .s_smp_k       (2'd0),
      .s_smp_i       (s_smp_i),
      .s_smp_q       (s_smp_q),
      .tring_wr_valid(tring_wr_valid),
      .tring_wr_ch   (tring_wr_ch),
      .tring_wr_idx  (tring_wr_idx),
      .tring_wr_data (tring_wr_data),
      .apost_valid   (apost_valid),
      .apost_ch      (apost_ch),
      .apost_symnum  (apost_symnum),
      .apost_bank    (apost_bank),
      .spost_valid   (),
      .spost_ch      (),
      .spost_last    (),
      .spost_bank    (),
      .m_ip_valid    (m_ip_valid),
      .m_ip_ch       (m_ip_ch),
      .m_ip_epoch    (m_ip_epoch),
      .m_ip_count    (m_ip_count),
      .m_ip_ontime   (m_ip_ontime),
      .m_ip_i0       (m_ip_i0),
      .m_ip_q0       (m_ip_q0),
      .m_ip_i1       (m_ip_i1),
      .m_ip_q1       (m_ip_q1),
      .m_ip_symnum   (m_ip_symnum),
      .m_ip_bank     (m_ip_bank),
      .m_ip_apply    (m_ip_apply)
  );

  always #1 clk = ~clk;

  // Stimulus and expected values
  int ev_cycle[$];
  int ev_kind[$];
  longint ev_a[$];
  longint ev_b[$];
  longint ev_c[$];
  longint ev_d[$];
  slot_t expected[NUM_CH][$];
  seen_t alone[$];
  int last_cycle;

  // Ring writes that the back would make
  longint ring_base[NUM_CH];
  longint ring_amp[NUM_CH];
  longint ring_seed[NUM_CH];
  bit pend_valid[PENDING];
  int pend_ch[PENDING];
  int pend_idx[PENDING];
  longint pend_data[PENDING];
  bit pend_epoch[PENDING];

  // Results
  int errors = 0;
  int checked = 0;
  int doubles = 0;
  int empties = 0;
  int ring_writes = 0;
  int compared_alone = 0;
  int ring_extra = 0;
  int lanes = 0;
  int lanes_wrong = 0;
  int beats_fd;

  function automatic longint ring_value(int ch, int symbol);
    longint unsigned hash;
    hash = (longint'(symbol) * 64'd2654435761 + longint'(ring_seed[ch])) & 64'hFFFF_FFFF;
    return ring_base[ch] + longint'((hash >> 8) % (2 * ring_amp[ch] + 1)) - ring_amp[ch];
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("tb_timing_front: ERROR %s", what);
  endtask

  task automatic load_files(string dir);
    int fd;
    int ch;
    int code;
    int cycle;
    int kind;
    longint a;
    longint b;
    longint c;
    longint d;
    slot_t s;
    int count;
    int ontime;
    int symnum;
    int y0i;
    int y0q;
    int y1i;
    int y1q;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_timing_front: cannot open stim.txt");
    code = $fscanf(fd, "%d\n", last_cycle);
    while ($fscanf(
        fd, "%d %d %d %d %d %d\n", cycle, kind, a, b, c, d
    ) == 6) begin
      ev_cycle.push_back(cycle);
      ev_kind.push_back(kind);
      ev_a.push_back(a);
      ev_b.push_back(b);
      ev_c.push_back(c);
      ev_d.push_back(d);
    end
    $fclose(fd);
    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_timing_front: cannot open expected.txt");
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d %d %d\n", ch, cycle, count, ontime, symnum, y0i, y0q, y1i, y1q
    ) == 9) begin
      s.cycle = cycle;
      s.count = count[1:0];
      s.ontime = ontime[1:0];
      s.symnum = symnum[15:0];
      s.y0i = y0i;
      s.y0q = y0q;
      s.y1i = y1i;
      s.y1q = y1q;
      expected[ch].push_back(s);
    end
    $fclose(fd);
    $display("tb_timing_front: loaded %0d events up to cycle %0d", ev_cycle.size(), last_cycle);
  endtask

  // Compare one output sample with the integer model
  task automatic check_lane(int cycle, int ch, string name, logic [SAMP_W-1:0] got,
                            logic signed [31:0] want);
    lanes++;
    if (int'($signed(got)) != int'(want)) begin
      lanes_wrong++;
      fail($sformatf(
           "cycle %0d: channel %0d %s is %0d, expected %0d", cycle, ch, name, $signed(got), want));
    end
  endtask

  task automatic check_apply(int cycle, int ch);
    bit want_tag;
    if (m_ip_epoch != epoch_vec[ch]) return;
    want_tag = apply_wait[ch] && (m_ip_ontime != 2'b00) && (int'(m_ip_symnum) == apply_target[ch]);
    if (m_ip_apply != want_tag)
      fail($sformatf("cycle %0d: channel %0d symbol %0d apply tag %0d, expected %0d", cycle, ch,
                     m_ip_symnum, m_ip_apply, want_tag));
    if (want_tag) begin
      apply_wait[ch] = 1'b0;
      apply_bank[ch] = !apply_bank[ch];
      tags_checked++;
    end
    if (m_ip_bank != apply_bank[ch])
      fail($sformatf("cycle %0d: channel %0d bank %0d, expected %0d", cycle, ch, m_ip_bank,
                     apply_bank[ch]));
    if (m_ip_ontime != 2'b00) begin
      apply_seen[ch] = 1'b1;
      apply_last[ch] = int'(m_ip_symnum);
    end
  endtask

  task automatic check_slot(int cycle);
    slot_t want;
    seen_t seen;
    int ch;
    ch = int'(m_ip_ch);
    check_apply(cycle, ch);
    $fdisplay(beats_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, ch, m_ip_epoch,
              m_ip_count, m_ip_ontime, m_ip_symnum, m_ip_i0, m_ip_q0, m_ip_i1, m_ip_q1);
    if (expected[ch].size() == 0) begin
      fail($sformatf("cycle %0d: unexpected slot on channel %0d", cycle, ch));
      return;
    end
    want = expected[ch].pop_front();
    checked++;
    if (cycle != int'(want.cycle) + SLOT_LATENCY)
      fail($sformatf(
           "cycle %0d: channel %0d slot of input cycle %0d out late", cycle, ch, want.cycle));
    if (m_ip_count != want.count || m_ip_ontime != want.ontime || m_ip_symnum != want.symnum)
      fail($sformatf(
           "cycle %0d: channel %0d count/ontime/symnum %0d/%0d/%0d, expected %0d/%0d/%0d",
           cycle,
           ch,
           m_ip_count,
           m_ip_ontime,
           m_ip_symnum,
           want.count,
           want.ontime,
           want.symnum
           ));
    if (want.count >= 1) begin
      check_lane(cycle, ch, "lane 0 I", m_ip_i0, want.y0i);
      check_lane(cycle, ch, "lane 0 Q", m_ip_q0, want.y0q);
    end
    if (want.count == 2) begin
      check_lane(cycle, ch, "lane 1 I", m_ip_i1, want.y1i);
      check_lane(cycle, ch, "lane 1 Q", m_ip_q1, want.y1q);
    end
    doubles += (m_ip_count == 2);
    empties += (m_ip_count == 0);

    // Compare the mixed channel with the same stream run alone
    seen.count = m_ip_count;
    seen.ontime = m_ip_ontime;
    seen.symnum = m_ip_symnum;
    seen.lanes = {
      m_ip_count >= 1 ? m_ip_i0 : 12'd0,
      m_ip_count >= 1 ? m_ip_q0 : 12'd0,
      m_ip_count == 2 ? m_ip_i1 : 12'd0,
      m_ip_count == 2 ? m_ip_q1 : 12'd0
    };
    if (ch == ALONE_CH) alone.push_back(seen);
    if (ch == MIXED_CH) begin
      if (compared_alone >= alone.size() || alone[compared_alone] != seen)
        fail($sformatf("cycle %0d: channel %0d differs from the same stream run alone", cycle, ch));
      compared_alone++;
    end

    // Schedule the correction that the back would write for symbol n - 8
    if (m_ip_ontime != 2'b00) begin
      int slot = (cycle + RING_LATENCY + ring_extra) % PENDING;
      pend_valid[slot] = 1'b1;
      pend_ch[slot] = ch;
      pend_idx[slot] = (int'(m_ip_symnum) - MF_DELAY) & (RING_DEPTH - 1);
      pend_data[slot] = ring_value(ch, (int'(m_ip_symnum) - MF_DELAY) & 16'hFFFF);
      pend_epoch[slot] = m_ip_epoch;
    end
  endtask

  initial begin
    int cycle;
    int next_event;
    int slot;
    string dir;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    // A later ring write shows how much margin the loop has
    if ($value$plusargs("ring_extra=%d", ring_extra))
      $display("tb_timing_front: ring writes %0d cycles late", ring_extra);
    load_files(dir);
    // Record every output beat, so two RTL versions can be compared
    beats_fd = $fopen({dir, "/beats.txt"}, "w");
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    next_event = 0;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      s_smp_valid = 1'b0;
      restart_valid = 1'b0;
      cfg_valid = 1'b0;
      tring_wr_valid = 1'b0;
      apost_valid = 1'b0;

      // Post an apply point ahead of a running channel now and then
      if (cycle % POST_EVERY == 0) begin
        int pick;
        pick = (cycle / POST_EVERY) % NUM_CH;
        for (int k = 0; k < NUM_CH; k++) begin
          int c;
          c = (pick + k) % NUM_CH;
          if (apply_seen[c] && !apply_wait[c] && !apost_valid) begin
            apost_valid = 1'b1;
            apost_ch = c[CH_W-1:0];
            apost_symnum = 16'(apply_last[c] + POST_AHEAD);
            apost_bank = !apply_bank[c];
            apply_wait[c] = 1'b1;
            apply_target[c] = (apply_last[c] + POST_AHEAD) & 16'hFFFF;
            posts++;
          end
        end
      end

      // Apply this cycle's events
      while (next_event < ev_cycle.size() && ev_cycle[next_event] == cycle) begin
        case (ev_kind[next_event])
          0: begin
            s_smp_valid = 1'b1;
            s_smp_ch = ev_a[next_event][CH_W-1:0];
            s_smp_epoch = ev_b[next_event][0];
            s_smp_i = ev_c[next_event][SAMP_W-1:0];
            s_smp_q = ev_d[next_event][SAMP_W-1:0];
          end
          1: begin
            restart_valid = 1'b1;
            restart_ch = ev_a[next_event][CH_W-1:0];
            epoch_vec[ev_a[next_event]] = ~epoch_vec[ev_a[next_event]];
            apply_wait[ev_a[next_event]] = 1'b0;
            apply_bank[ev_a[next_event]] = 1'b0;
            apply_seen[ev_a[next_event]] = 1'b0;
          end
          2: begin
            cfg_valid = 1'b1;
            cfg_ch = ev_a[next_event][CH_W-1:0];
            cfg_word = ev_b[next_event][CFG_WORD_W-1:0];
            cfg_data = ev_c[next_event][31:0];
          end
          default: begin
            ring_base[ev_a[next_event]] = ev_b[next_event];
            ring_amp[ev_a[next_event]]  = ev_c[next_event];
            ring_seed[ev_a[next_event]] = ev_d[next_event];
          end
        endcase
        next_event++;
      end

      // Write the ring like the back, dropping writes of an older epoch
      slot = cycle % PENDING;
      if (pend_valid[slot]) begin
        pend_valid[slot] = 1'b0;
        if (epoch_vec[pend_ch[slot]] == pend_epoch[slot]) begin
          tring_wr_valid = 1'b1;
          tring_wr_ch = pend_ch[slot][CH_W-1:0];
          tring_wr_idx = pend_idx[slot][RING_IDX_W-1:0];
          tring_wr_data = pend_data[slot][TNCO_W-1:0];
          ring_writes++;
        end
      end

      if (m_ip_valid) check_slot(cycle);
      if (cycle % 50000 == 0)
        $display("tb_timing_front: cycle %0d, %0d slots checked", cycle, checked);
    end

    for (int ch = 0; ch < NUM_CH; ch++)
    if (expected[ch].size() != 0)
      fail($sformatf("channel %0d: %0d expected slots never came out", ch, expected[ch].size()));
    if (compared_alone < 1000) fail("too few slots compared with the channel run alone");
    if (doubles < 24) fail($sformatf("only %0d two-output slots", doubles));
    $display("tb_timing_front: %0d slots, %0d with two outputs, %0d with none, %0d ring writes",
             checked, doubles, empties, ring_writes);
    $display("tb_timing_front: %0d of %0d output samples differ from the integer model",
             lanes_wrong, lanes);
    $display("tb_timing_front: %0d mixed slots equal to the run alone", compared_alone);
    $display("tb_timing_front: %0d apply points posted, %0d tags checked", posts, tags_checked);
    if (tags_checked < 20) fail($sformatf("only %0d apply tags checked", tags_checked));
    if (lanes < 100000) fail($sformatf("only %0d output samples compared", lanes));

    $fclose(beats_fd);
    if (errors != 0) $fatal(1, "tb_timing_front: FAIL with %0d errors", errors);
    $display("PASS tb_timing_front");
    $finish;
  end

endmodule
