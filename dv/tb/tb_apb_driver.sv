// APB4 transfer replay and check

module tb_apb_driver #(
    parameter integer TIMEOUT     = 1000,
    parameter integer IRQ_SETTLE  = 4,
    parameter integer IRQ_HISTORY = 256
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int          cycle,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr,
    input  logic        irq,
    input  longint      beats_out,
    input  longint      channel_beats[64],
    output logic        done,
    output int          transfers,
    output int          refused,
    output int          mismatches
);

  typedef enum {
    IDLE,
    SETUP,
    ACCESS
  } apb_state_t;

  string      path;
  string      reads_path;
  int         file;
  int         reads_file;
  int         line_number;
  apb_state_t state;
  int         access_cycles;
  int         idle_cycles;
  logic       keep_going;

  // Next transfer from apb.txt
  logic       have_next;
  int         next_cycle;
  logic       next_write;
  logic [15:0] next_addr;
  logic [31:0] next_data;
  logic       next_check_data;
  logic       next_check_beats;
  int         next_beats_channel;
  logic       next_check_range;
  logic [31:0] next_low;
  logic [31:0] next_high;
  logic       next_error;
  logic [ 3:0] next_strobe;
  logic [31:0] next_mask;
  logic       next_irq_check;
  logic       next_irq;
  int         next_line;

  // Transfers placed against a reset: an access phase held through it, or a setup
  // phase in its last cycle
  logic       next_span;
  logic       next_reset_setup;
  logic       spanned;
  logic       last_rst_n;

  // Timed irq checks against a cause cycle, and irq seen high since a cycle
  logic       next_irq_timed;
  int         next_irq_bound;
  int         next_irq_cause;
  logic       next_irq_seen;
  int         next_seen_from;
  int         last_done_cycle;
  logic       irq_history[IRQ_HISTORY];

  // Split a line into blank-separated words
  function automatic void split_words(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // Stop at the first mismatch, or with +apb_keep_going list them all and let tb_top fail at
  // the end of the run, so that the output drains and every later check still runs
  task automatic mismatch(input string text);
    if (!keep_going) $fatal(1, "%s", text);
    $display("MISMATCH %s", text);
    mismatches++;
  endtask

  // Read the next transfer line, skipping blanks and comments
  task automatic load_next();
    string line;
    string words[$];

    have_next = 1'b0;
    while (!have_next && $fgets(line, file) != 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
      next_line = line_number;
      next_span        = 1'b0;
      next_reset_setup = 1'b0;

      // Interrupt level check: cycle IRQ 0|1 [BOUND [CAUSE]]. With BOUND, irq must still
      // hold the other level in the cause cycle and the given level from BOUND cycles
      // after it. The cause is the last completed transfer unless CAUSE is given.
      next_irq_timed = 1'b0;
      next_irq_seen  = 1'b0;
      if (words.size() >= 3 && words.size() <= 5 && words[1] == "IRQ") begin
        if ($sscanf(words[0], "%d", next_cycle) != 1 || !(words[2] == "0" || words[2] == "1"))
          $fatal(1, "apb: %s line %0d is malformed: %s", path, line_number, line);
        if (words.size() >= 4 && ($sscanf(words[3], "%d", next_irq_bound) != 1 ||
                                  next_irq_bound < 0 || next_irq_bound >= IRQ_HISTORY / 2))
          $fatal(1, "apb: %s line %0d has a bad irq bound: %s", path, line_number, line);
        next_irq_cause = -1;
        if (words.size() == 5 && $sscanf(words[4], "%d", next_irq_cause) != 1)
          $fatal(1, "apb: %s line %0d has a bad irq cause: %s", path, line_number, line);
        next_irq_timed = words.size() >= 4;
        next_irq_check = 1'b1;
        next_irq       = words[2] == "1";
        next_write     = 1'b0;
        have_next      = 1'b1;
        continue;
      end

      // Interrupt pulse check: cycle IRQ_SEEN FROM, irq high in some cycle from FROM on
      if (words.size() == 3 && words[1] == "IRQ_SEEN") begin
        if ($sscanf(words[0], "%d", next_cycle) != 1 ||
            $sscanf(words[2], "%d", next_seen_from) != 1)
          $fatal(1, "apb: %s line %0d is malformed: %s", path, line_number, line);
        next_irq_seen  = 1'b1;
        next_irq_check = 1'b1;
        next_write     = 1'b0;
        have_next      = 1'b1;
        continue;
      end
      next_irq_check = 1'b0;

      // Take a trailing span or reset_setup word
      if (words.size() > 5 && words[words.size()-1] == "span") begin
        next_span = 1'b1;
        void'(words.pop_back());
      end else if (words.size() > 5 && words[words.size()-1] == "reset_setup") begin
        next_reset_setup = 1'b1;
        void'(words.pop_back());
      end

      if (words.size() < 5 || words.size() > 6 || !(words[1] == "W" || words[1] == "R") ||
          !(words[4] == "ok" || words[4] == "err") || $sscanf(words[0], "%d", next_cycle) != 1)
        $fatal(1, "apb: %s line %0d is malformed: %s", path, line_number, line);
      next_write      = words[1] == "W";
      next_error      = words[4] == "err";
      next_check_beats = !next_write && (words[3] == "beats" || words[3].substr(0, 5) == "beats:");
      next_beats_channel = -1;
      if (next_check_beats && words[3] != "beats" &&
          ($sscanf(words[3].substr(6, words[3].len() - 1), "%d", next_beats_channel) != 1 ||
           next_beats_channel < 0 || next_beats_channel > 63))
        $fatal(1, "apb: %s line %0d has a bad channel in %s", path, line_number, words[3]);
      next_check_range = 1'b0;
      for (int i = 0; i < words[3].len(); i++)
        if (words[3][i] == ":") next_check_range = !next_write && !next_check_beats;
      next_check_data  = words[3] != "-" && !next_check_beats && !next_check_range;
      if ($sscanf(words[2], "%h", next_addr) != 1)
        $fatal(1, "apb: %s line %0d has a bad address", path, line_number);
      if (next_write && !next_check_data)
        $fatal(1, "apb: %s line %0d writes no data", path, line_number);
      next_data = '0;
      next_mask = '1;

      // Read data DATA/MASK compares only the bits set in MASK
      if (next_check_data && !next_write) begin
        for (int i = 0; i < words[3].len(); i++) begin
          if (words[3][i] == "/") begin
            if ($sscanf(words[3].substr(i + 1, words[3].len() - 1), "%h", next_mask) != 1)
              $fatal(1, "apb: %s line %0d has a bad mask", path, line_number);
            words[3] = words[3].substr(0, i - 1);
            break;
          end
        end
      end
      if (next_check_data && $sscanf(words[3], "%h", next_data) != 1)
        $fatal(1, "apb: %s line %0d has bad data", path, line_number);

      // Take a read range as LOW:HIGH, signed hexadecimal
      if (next_check_range && $sscanf(words[3], "%h:%h", next_low, next_high) != 2)
        $fatal(1, "apb: %s line %0d has a bad range", path, line_number);

      // The sixth word is the strobe of a write and the compare mask of a read
      next_strobe = 4'hF;
      if (words.size() == 6 && next_write && $sscanf(words[5], "%h", next_strobe) != 1)
        $fatal(1, "apb: %s line %0d has a bad strobe", path, line_number);
      if (words.size() == 6 && !next_write && $sscanf(words[5], "%h", next_mask) != 1)
        $fatal(1, "apb: %s line %0d has a bad mask", path, line_number);
      have_next = 1'b1;
    end
  endtask

  initial begin
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    state         = IDLE;
    done          = 1'b0;
    transfers     = 0;
    refused       = 0;
    line_number   = 0;
    access_cycles = 0;
    idle_cycles   = 0;
    mismatches    = 0;
    keep_going    = $test$plusargs("apb_keep_going");
    last_done_cycle = -1;
    spanned       = 1'b0;
    last_rst_n    = 1'b0;
    next_span     = 1'b0;
    next_reset_setup = 1'b0;
    if (!$value$plusargs("dir=%s", path)) $fatal(1, "apb: +dir= not given");
    reads_path = {path, "/apb_reads.txt"};
    reads_file = $fopen(reads_path, "w");
    if (reads_file == 0) $fatal(1, "apb: cannot write %s", reads_path);
    path = {path, "/apb.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "apb: cannot open %s", path);
    load_next();
    $display("apb: replaying %s", path);
  end

  // Check the completed transfer at the edge that samples PREADY
  always @(posedge clk) begin
    if (!rst_n && state != IDLE && !(next_span && state == ACCESS) &&
        !(next_reset_setup && state == SETUP))
      $fatal(1, "apb: line %0d cycle %0d: transfer in flight at reset", next_line, cycle);
    if (!rst_n && state == ACCESS && next_span && !spanned) begin
      spanned = 1'b1;
      $display("apb: line %0d cycle %0d: access phase held through the reset", next_line, cycle);
    end

    // A held transfer completes in the first cycle after the reset, never before it
    if (rst_n && state == ACCESS && next_span) begin
      if (pready && !spanned)
        mismatch($sformatf("apb: line %0d cycle %0d: transfer completed before the reset it spans",
                           next_line, cycle));
      if (!pready && spanned && !last_rst_n)
        mismatch($sformatf("apb: line %0d cycle %0d: no PREADY in the first cycle after the reset",
                           next_line, cycle));
    end
    if (rst_n && state == ACCESS && next_reset_setup && access_cycles == 0 && last_rst_n)
      $fatal(1, "apb: line %0d cycle %0d: setup phase not in the last cycle of a reset", next_line,
             cycle);
    last_rst_n = rst_n;

    if (rst_n && state == ACCESS) begin
      if (pready) begin
        if (pslverr !== next_error)
          mismatch($sformatf("apb: line %0d cycle %0d %0s %h: PSLVERR %0b, expected %0b", next_line,
                             cycle, next_write ? "write" : "read", next_addr, pslverr, next_error));
        if (!next_write && next_check_data && (prdata & next_mask) !== (next_data & next_mask))
          mismatch($sformatf("apb: line %0d cycle %0d read %h: got %h, expected %h under mask %h",
                             next_line, cycle, next_addr, prdata, next_data, next_mask));

        // Compare with a range, for status registers that the model predicts within a tolerance
        if (!next_write && next_check_range) begin
          if ($signed(prdata) < $signed(next_low) || $signed(prdata) > $signed(next_high))
            mismatch($sformatf("apb: line %0d cycle %0d read %h: got %0d, expected %0d to %0d",
                               next_line, cycle, next_addr, $signed(prdata), $signed(next_low),
                               $signed(next_high)));
          else
            $display("apb: line %0d read %h: %0d, within %0d to %0d", next_line, next_addr,
                     $signed(prdata), $signed(next_low), $signed(next_high));
        end

        // Compare with the output beats seen so far, for OUT_SYMBOLS after the drain
        if (!next_write && next_check_beats && next_beats_channel < 0) begin
          if (prdata !== beats_out[31:0])
            mismatch($sformatf("apb: line %0d cycle %0d read %h: got %0d, monitor saw %0d output beats",
                               next_line, cycle, next_addr, prdata, beats_out));
          else
            $display("apb: line %0d read %h: %0d, equal to the output beats seen", next_line,
                     next_addr, prdata);
        end
        if (!next_write && next_check_beats && next_beats_channel >= 0) begin
          if (prdata !== channel_beats[next_beats_channel][31:0])
            mismatch($sformatf("apb: line %0d cycle %0d read %h: got %0d, monitor saw %0d beats of ch %0d",
                               next_line, cycle, next_addr, prdata,
                               channel_beats[next_beats_channel], next_beats_channel));
          else
            $display("apb: line %0d read %h: %0d, equal to the beats of ch %0d", next_line,
                     next_addr, prdata, next_beats_channel);
        end
        // Log every read for the checks that need values known only after the run
        if (!next_write)
          $fwrite(reads_file, "%0d %0d %04h %08h %0d\n", next_line, cycle, next_addr, prdata,
                  pslverr);
        transfers++;
        last_done_cycle = cycle;
        if (pslverr) refused++;
        state   = IDLE;
        spanned = 1'b0;
        load_next();
      end else begin
        access_cycles++;
        if (access_cycles > TIMEOUT)
          $fatal(1, "apb: line %0d cycle %0d: no PREADY within %0d cycles", next_line, cycle,
                 TIMEOUT);
      end
    end
  end

  // Check irq over the cycles from its cause, which must still be in the history
  // Drive the setup phase of the next transfer
  task automatic start_setup();
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = next_write;
    paddr         = next_addr;
    pwdata        = next_write ? next_data : '0;
    pstrb         = next_write ? next_strobe : 4'h0;
    pprot         = 3'b000;
    access_cycles = 0;
    state         = SETUP;
  endtask

  task automatic check_irq_timed();
    int cause;
    int wrong;
    cause = next_irq_cause >= 0 ? next_irq_cause : last_done_cycle;
    if (cause < 0 || cycle - cause >= IRQ_HISTORY)
      $fatal(1, "apb: line %0d cycle %0d: irq cause %0d out of the history", next_line, cycle,
             cause);
    if (irq_history[cause%IRQ_HISTORY] === next_irq)
      mismatch($sformatf("apb: line %0d cycle %0d: irq already %0b in cause cycle %0d", next_line,
                         cycle, next_irq, cause));
    wrong = -1;
    for (int at = cause + next_irq_bound; at <= cycle; at++)
      if (wrong < 0 && irq_history[at%IRQ_HISTORY] !== next_irq) wrong = at;
    if (wrong >= 0)
      mismatch($sformatf(
               "apb: line %0d cycle %0d: irq not %0b in cycle %0d, %0d cycles after cause %0d",
               next_line, cycle, next_irq, wrong, wrong - cause, cause));
    else
      $display("apb: line %0d cycle %0d: irq %0b from cycle %0d to %0d, cause in cycle %0d",
               next_line, cycle, next_irq, cause + next_irq_bound, cycle, cause);
  endtask

  // Check that irq was high in at least one cycle since a given one
  task automatic check_irq_seen();
    int first;
    if (next_seen_from < 0 || next_seen_from > cycle || cycle - next_seen_from >= IRQ_HISTORY)
      $fatal(1, "apb: line %0d cycle %0d: cycle %0d out of the history", next_line, cycle,
             next_seen_from);
    first = -1;
    for (int at = next_seen_from; at <= cycle; at++)
      if (first < 0 && irq_history[at%IRQ_HISTORY] === 1'b1) first = at;
    if (first < 0)
      mismatch($sformatf("apb: line %0d cycle %0d: irq never high since cycle %0d", next_line,
                         cycle, next_seen_from));
    else
      $display("apb: line %0d cycle %0d: irq first high in cycle %0d, %0d cycles after cycle %0d",
               next_line, cycle, first, first - next_seen_from, next_seen_from);
  endtask

  // Drive setup and access phases
  always @(negedge clk) begin
    // Keep irq of every cycle, sampled mid-cycle like every other irq check
    irq_history[cycle%IRQ_HISTORY] = irq;

    // Step from setup to access and start a setup in reset, as a master outside the reset does
    if (!rst_n && state == SETUP) begin
      penable = 1'b1;
      state   = ACCESS;
    end else if (!rst_n && state == IDLE && have_next && next_reset_setup && cycle >= next_cycle) begin
      start_setup();
    end
    if (rst_n) begin
      idle_cycles = state == IDLE ? idle_cycles + 1 : 0;
      if (state == SETUP) begin
        penable = 1'b1;
        state   = ACCESS;
      end else if (state == IDLE && have_next && (next_irq_timed || next_irq_seen)) begin
        psel    = 1'b0;
        penable = 1'b0;
        if (next_irq_seen && cycle >= next_cycle) begin
          check_irq_seen();
          load_next();
        end else if (next_irq_timed && cycle >= next_cycle && cycle >= next_irq_bound +
                     (next_irq_cause >= 0 ? next_irq_cause : last_done_cycle)) begin
          check_irq_timed();
          load_next();
        end
      end else if (state == IDLE && have_next && next_irq_check) begin
        // Sample irq at its cycle, and no sooner than four cycles after the last transfer
        psel    = 1'b0;
        penable = 1'b0;
        if (cycle >= next_cycle && idle_cycles >= IRQ_SETTLE) begin
          if (irq !== next_irq)
            mismatch($sformatf("apb: line %0d cycle %0d: irq %0b, expected %0b", next_line, cycle,
                               irq, next_irq));
          else $display("apb: line %0d cycle %0d: irq %0b as expected", next_line, cycle, irq);
          load_next();
        end
      end else if (state == IDLE && have_next && cycle >= next_cycle) begin
        if ((next_span || next_reset_setup) && cycle != next_cycle)
          $fatal(1, "apb: line %0d: setup phase due in cycle %0d moved to cycle %0d", next_line,
                 next_cycle, cycle);
        start_setup();
      end else if (state == IDLE) begin
        psel    = 1'b0;
        penable = 1'b0;
        if (!have_next && !done) begin
          done = 1'b1;
          $fclose(file);
          $display("apb: %0d transfers, %0d refused, %0d mismatches, done at cycle %0d", transfers,
                   refused, mismatches, cycle);
        end
      end
    end
  end

  final $fclose(reads_file);

endmodule
