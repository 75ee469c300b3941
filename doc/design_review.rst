=============
Design review
=============

The architecture was reviewed against the requirements before design work
began. Each finding below was shown on a concrete case and fixed in the
architecture before the RTL was written. The last column names the test or run
that covers the fix, or says plainly that none does yet. Later changes to the
architecture get the same review and add rows here. Rows R5 to R7 come from a
review of the RTL of the held commit, and the fixes of all three are made. Rows
R8 and R9 come from a reading of the switch beat and its sessions, worked
through by hand on the RTL, and both are fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A channel at 2.00 samples per symbol with a 200 ppm fast symbol clock
       on every second slot makes 1.0002 interpolated samples per input. A
       shared queue for the extra sample never drains and loses a sample every
       2,500 symbols.
     - Data loss
     - No queue. A slot after the timing front carries zero, one or two
       interpolated samples of its channel. The Farrow interpolator and the
       CORDIC have two lanes, and the matched filter shifts in both samples and
       computes the on-time output.
     - Unit test ``timing_front`` (r = 2.0 at +-200 ppm across the NCO wrap)
       and top-level tests ``full8`` and ``full64`` (every slot filled by
       channels at 1.9996 samples per symbol, every beat accepted and every
       released symbol delivered, counted at the ports).
   * - DR2
     - QPSK at Es/N0 6 dB with a carrier offset of 5% of the symbol rate. A
       first-order discriminator on 2-sample-per-symbol data leaves about 1.1%
       residual after 3,000 symbols, too much for the unique-word search and
       the PLL pull-in.
     - Misses target 3
     - M-th power delay-and-multiply discriminator on on-time symbols, search
       on the sum of four partial-correlation magnitudes, and a frequency and
       phase load from the first soft unique word.
     - Target 3 trial sets in the reference model (``python3 -m dv.model.acq
       --trials 100``), which run 20 frames past the deadline: 96 of 100 lock
       in time and hold lock from seed 1 at -20 dBFS, and 93 to 99 in the 18
       sets run before at five levels from -45 to -3 dBFS. On the RTL, 98 of
       100 trials of ``scen/acq50.txt`` (two runs of 50 channels, ``make ber``)
       lock within 3,000 symbols. Slips and losses of lock after lock at 6 dB
       are a listed missed target.
   * - DR3
     - A channel at 3.7 samples per symbol reaches the interpolator with noise
       between 1.4 and 1.85 times the symbol rate, which folds into the matched
       filter's band at 2 samples per symbol and costs about 1.1 dB.
     - Misses target 2
     - A non-decimating anti-alias filter after the halfbands, switched in when
       the ratio is 2.8 or more, decided on the register value so that a
       ratio written as 2.80 gets the filter.
     - ``qpsk_sps37`` top-level test (anti-alias filter in use, SER bound at
       3.7 samples per symbol). The SER sweep over the listed ratios
       (``make ber BUILD=large SCEN=scen/ser_narrow.txt`` and ``ser_wide``,
       and ``ser_sps28`` for the 2.8 points) meets 0.5 dB at 23 of 24 points.
       BPSK at 2.8 loses 0.51 dB at seed 1 (see the known issues).
   * - DR4
     - 8PSK locked at a 45-degree ambiguity that is corrected only in the
       demapper. A change to QPSK leaves the phase detector on decision
       boundaries and the loop walks to a wrong lock point.
     - Data corruption
     - Every ambiguity and slip correction is a phase step at the carrier front
       at a posted symbol. The frame sync rotates only the symbols already past
       the front.
     - Top-level test ``mod_change``: 16 channels change 8PSK to QPSK, QPSK to
       BPSK and QPSK to 8PSK in LOCK from every ambiguity, each frame held to
       the specification's error bound for one frame.
   * - DR5
     - After a restart the timing front reads ring entries that nothing wrote in
       the new session: X in simulation, stale values in silicon.
     - Data corruption
     - The fronts use the reset value until on-time output 16 of the session.
     - Unit tests ``timing_front`` and ``carrier_front`` with a restart in
       mid-traffic, and every unit test run from all-zero and from random
       initial state with the same results. ``qpsk_sps4`` runs from random,
       all-zero and all-one initial state, RAMs included, with the same
       output, and ``qpsk_reenable`` and ``restart_bp`` restart a locked
       channel. ``make xreset`` starts the small build's netlist from X
       through a reset with idle inputs. No restart has been run on the
       netlist from X.
   * - DR6
     - A restart in LOCK with symbols waiting in the output FIFO and 40 slots of
       the channel in flight. Old slots seed the new contexts, FIFO pointers
       reset unevenly and stale apply tags act on a later write.
     - Data corruption
     - A per-channel epoch is stamped at the ingress. Old-epoch slots are
       bubbles, only current-epoch slots clear fresh bits, the FIFO is flushed
       and counted, and a second restart within 256 cycles is refused.
     - Unit tests ``output`` (restart flush) and ``control`` (refusal),
       top-level tests ``iso8`` and ``iso64`` (restarts of other channels leave
       the watched channel bit-identical), ``restart_beat``, ``restart_bp`` (a
       restart on every second slot under random backpressure gives output
       bit-identical to a clean start of the same channel) and
       ``stall_restart``, and the order proof of ``make formal``.
   * - DR7
     - A commit that changes SPS in LOCK switches the timing front at the apply
       symbol but the ingress and decimator some samples later, depending on
       other channels' slots.
     - Loss of lock
     - Upstream fields switch at a deterministic input sample, and an SPS
       change restarts acquisition.
     - ``commit_sps``, whose channel 0 after the switch beat is
       bit-identical to a clean start of the same channel at that beat among
       other traffic, and the ingress switch checker, which counts every
       channel's beats on its own. ``sps_change`` passes on its committing
       channel 0, and on channel 2, whose timing loop parts from the model's
       at the NCO wrap, under the rule for parted timing loops of the
       comparison with the reference model.
   * - DR8
     - An 8PSK slip in the middle of a 64-symbol unique word averages to half a
       slip in the soft correlation.
     - Data corruption
     - The soft correlation is kept as four partials, which locate a slip
       inside the unique word.
     - Unit test ``frame_sync``: this 8PSK case and others before, inside and
       after the unique word, each flagged on exactly one frame. Top-level test
       ``uw_slip``: 8PSK slips of 45 degrees before, inside and after a unique
       word and QPSK slips of 90 degrees, each flagged on exactly the expected
       frame and counted once in ``SLIPS``.
   * - DR9
     - 8PSK at 14 dB with 5 degrees of phase error. The hard-decision correlator
       rounds to the wrong 45-degree ambiguity and reports a false slip.
     - False slips
     - The ambiguity comes from the first soft unique word in VERIFY, and
       payload is released only after it.
     - Top-level tests ``8psk_phases`` and ``8psk_phases_small``: eight 8PSK
       channels at 14 dB with carrier phases 5 + 45k degrees each release the
       model's first payload frames within the error bound of one frame, with
       no slip flag set and ``SLIPS`` reading 0.
   * - DR10
     - A two-sample slot places two on-time samples of one channel 2 cycles
       apart, so a ring delay sized for one symbol every 4 cycles is short by
       one.
     - Minor
     - The ring delay allows for the 2-cycle spacing, the Farrow interpolator
       uses the direct form, and the loop delay is 16 symbols.
     - Bound assertions in every simulation that no timing-ring or
       carrier-ring entry is used before it is written in the session. Loop
       stability at the 16-symbol delay is shown on the model with
       register-rounded gains (``python3 -m dv.model.stability``): at BLT 0.01
       the pole radius is 0.982 for both loops and the phase margins are 37.9
       and 37.0 degrees, and the loops stay stable up to BLT 0.024 (carrier)
       and 0.023 (timing). Top-level test ``qpsk_sps2_blt10`` runs both loops
       at BLT 0.01 at 2.0 samples per symbol and -200 ppm on every second
       slot.
   * - R1
     - The AGC at the ingress holds the power of the whole input band. At 32
       samples per symbol and 6 dB the signal is 11% of it, so after the
       filters the detector gains fall by up to 1,300 times and no fixed loop
       gain fits every ratio and Es/N0.
     - Misses target 3
     - A per-channel symbol gain after the matched filter, driven by the block
       power of the on-time outputs with a fixed delay in symbols, sets every
       detector input to a reference level.
     - Unit test ``matched_filter`` (symbol gain). The acquisition run at 32
       samples per symbol is not written yet.
   * - R2
     - A channel in LOCK is disabled, reprogrammed for a new terminal and
       enabled again. Without a restart it resumes the old session and
       releases wrongly demodulated payload.
     - Data corruption
     - A rising ENABLE applies the shadow by a restart: new epoch, fresh
       contexts, empty mailboxes, and the same refusal within 256 cycles.
     - Unit test ``control`` (enable rise starts an apply) and top-level test
       ``qpsk_reenable`` (a locked channel disabled and enabled again
       reacquires and releases exactly the frames of the reference model).
   * - R3
     - With a one-bit epoch, a mailbox entry posted before a reset or before two
       restarts matches the new session's epoch and acts on it.
     - Data corruption
     - Every mailbox has a valid flag per channel, set only by a post from the
       current epoch and cleared on use, on restart and on reset.
     - The unit tests of the carrier front, timing back and carrier back
       restart channels in mid-traffic while posts arrive, and the timing back
       test posts a gear change in the same cycle as a restart. A directed
       top-level test with an entry pending across a reset is not written yet.
   * - R4
     - Restarts of several channels 18 cycles apart while every output FIFO
       overflows. Each restart's flush count waited in a four-entry queue for
       a cycle without a symbol drop, and a drop in every cycle overflowed the
       queue and lost a count.
     - Lost count of dropped symbols
     - The output unit reports each restart's flush as one event with its
       count, beside the symbol and frame drop pulses, so no queue is needed.
     - Order proof ``count`` of ``make formal``, now unbounded without a queue
       assumption, and the output unit test's restart pile-up case (six
       restarts 18 cycles apart while a symbol is dropped in every cycle).
   * - R5
     - A held commit is decided in VERIFY fewer than 24 symbols before the
       expected end ``E``, so ``A = E + FRAME_LEN + 1`` and the frame sync
       arms the channel. The unique word at ``E`` is missed and the frame
       sync returns to SEARCH, from VERIFY or by a loss of lock. A hit at a later unique word ``h``, more than
       four symbols before ``A``, moves it to VERIFY with the end expected at
       ``h + FRAME_LEN``, and the hit's note sets the window's end there. At
       ``A`` the armed apply moves the window's end to ``A - 1 +
       FRAME_LEN`` although the state window is in VERIFY and keeps its own
       end. The window then does not accumulate the unique word that VERIFY
       evaluates, and a unique word that is present is missed. With
       ``FRAME_LEN`` 256 and ``UW_LEN`` 32: hit at 100, commit taken at
       ``j`` = 346 (``E`` = 356, ``A`` = 613), miss at 356, hit at 396, and
       VERIFY misses the unique word at 652. Both banks hold the same fields
       in this run, and the same symbols without the commit lock at 652. In
       LOCK with ``MISS_LIMIT`` 1, a commit taken at 602 (``E`` = 612, ``A`` =
       869), a loss at 612 and a hit at 652 make VERIFY miss the unique word
       at 908, where the run without the commit locks again. The
       specification's statement that ``A - 1`` is an expected end whenever
       the decision was not taken in SEARCH does not hold in this case.
     - Missed lock
     - Clear the armed flag when the state window leaves VERIFY or LOCK for
       SEARCH, so that the apply at ``A`` then moves neither window, as for a
       decision taken in SEARCH. The sentence of the specification needs the
       same exception.
     - Unit test ``frame_sync``, channel 7. A false hit at 151 expects the end
       at 279, the commit is decided 11 symbols before it (``A`` = 408), VERIFY
       misses, the moved unique word is hit at 319 and VERIFY finds it at 447.
       The case fails without the fix. The loss of lock is covered by the LOCK
       example above on channel 2 of the same test's held-commit instance,
       which must lock again at 908. That case fails on a copy of the RTL whose
       armed flag is cleared only by a VERIFY miss.
   * - R6
     - A commit that changes ``FRAME_LEN`` and a search hit in the last four
       symbols before ``A``. The state window expects the next unique word at
       ``h + FRAME_LEN`` with the old length, because ``h`` is before ``A``.
       The window takes the hit's note on symbol ``h + 4``, which is at or
       after ``A`` and reads the new bank, so it sets its end with the new
       length. VERIFY evaluates sums that belong to no unique word. Example
       with a decision in SEARCH: ``j`` = 78, ``A`` = 102, hit at 100, old
       ``FRAME_LEN`` 256 and new 300. The state window expects 356, the
       window ends at 400, and the unique word at 356 is missed. With 256 in
       both banks the same symbols lock at 356. An armed apply ends the same
       way: a commit taken at 346 in VERIFY (``A`` = 613), a miss at 356 and
       a hit at 611 make VERIFY miss the unique word at 867 with the new
       length 300, and find it with 256 in both banks.
     - Missed lock
     - The note carries the end that the state window sets at the hit, and
       the window takes its end from the note rather than from the bank of
       the symbol that takes the note. The note is 18 bits per channel, so in
       the large build it is placed in a register-file tile (110 tiles, one
       more than before, by ``make elab``).
     - Unit test ``frame_sync``, held-commit instance. Channels 0 and 1 run
       the two examples above with ``FRAME_LEN`` 256 in the active bank and
       300 in the committed one, and must lock at 356 and 867. Both cases fail
       without the fix.
   * - R7
     - Channel 0 is enabled and in LOCK. ``MODE`` is written with
       ``RRC_SET`` 2 and ``COMMIT`` is held (``STATUS`` reads 0x0A). A write
       to ``COEF[2][0]`` is refused. ``CTRL`` is then written with 0, and
       ``STATUS`` still reads ``COMMIT_PENDING`` 1. A second write to
       ``COEF[2][0]`` completes without ``PSLVERR``, although the
       specification refuses a coefficient write to the set that a pending
       commit selects. The control unit marks the active and pending sets as
       used for enabled channels only. When the beats accepted before the
       disable carry the channel to ``A``, the matched filter computes its
       outputs from ``A`` on with a set that is being rewritten.
     - Wrong register value
     - Mark the pending set as used while the commit is pending, whatever
       ``ENABLE`` is. The configuration section refuses only writes to a set
       that an enabled channel uses, so the two rules of the specification
       must first be brought into line. The specification now refuses writes
       to both the active and the committed set of a channel with a pending
       commit, enabled or not, and the control unit marks both.
     - Unit test ``control``, case of a held commit's sets after the channel
       is disabled. Writes to the committed and the active set are refused
       until the apply and accepted after it. The case fails without the fix.
   * - R8
     - Channels 1 and 2 reach their switch beats, each with a committed
       ``SPS``, in cycles ``c`` and ``c + 1``, and an APB restart of channel 3
       starts its apply in cycle ``c``. Both sessions take the restart bus
       first, so the restart pulse of channel 3 goes out in cycle ``c + 3``
       instead of ``c + 1``. With sessions in 16 consecutive cycles the pulse
       would come after the first beat of channel 3's new session has passed
       the ingress, and that beat would read the old session's context.
     - Data corruption, only with 16 or more sessions in consecutive cycles
     - An APB restart and a session never start in the same cycle. The apply
       waits in the write's access phase while the ingress takes the switch
       beat of another channel's session, and ``t`` of the specification is
       the cycle in which it starts. Each pulse then goes out in the cycle
       after its restart or session starts. No write can reach the block while
       the apply waits, so only commits already pending can delay it, at most
       ``NUM_CH - 1`` cycles.
     - Unit test ``control``, case of a restart among sessions in consecutive
       cycles (17 in the large build, 7 in the small build): the pulses, the
       hold-off and the stall of the write. On the RTL before the fix the
       case fails in the small build, where the control checker finds the
       pulse late. The control checker asserts the pulse in the cycle after
       every apply and a wait of at most ``NUM_CH - 1`` cycles.
   * - R9
     - The table of recent restarts holds 16 entries. After 16 restarts or
       sessions within 256 cycles, channel 5 reaches its switch beat with a
       committed ``SPS``, and the session is not entered. An APB restart of
       channel 5 one hundred cycles later is accepted, its epoch bit flips back
       to the value it had before the switch beat, and samples from before the
       switch beat that are still in the pipeline count as current.
     - Data corruption, only with 17 restarts or sessions within 256 cycles
     - The table keeps one down-counter per channel, reloaded by a restart or
       session of that channel, so it has no full state.
     - Unit test ``control``, 18 restarts and sessions within 18 cycles in the
       large build, then restarts of the session channels refused within 256
       cycles and accepted at 256, with ``RESTART_BUSY`` read. On the RTL
       before the fix, a copy of the case with the sessions one cycle later,
       so that the fault of R8 does not stop it first, fails because channel
       16 reads ``RESTART_BUSY`` as 0 after its session. The control checker
       asserts 255 cycles between two pulses of one channel.
   * - S1
     - ``UW_LEN`` 16 with the reset pattern and ``SEARCH_TH``, after a
       one-symbol timing slip in LOCK. The hard metric passes the search
       threshold in about 6% of the windows that end one symbol after the
       word (BPSK at 4.32 dB) and in about a quarter of the windows that hold
       data only. ``H_E`` then confirms a shifted frame and releases it, and a
       wiped unique word moves the frame timing in up to a third of its
       misses.
     - Data corruption and lost frames
     - The hard decisions are used only for a unique word of 32 symbols or
       more. For a shorter word the payload after every missed unique word is
       withheld and the frame timing never moves.
     - Unit test ``frame_sync``, framing shift channel 5 (``UW_LEN`` 16, a
       word missed by a half-cycle carrier jump in its middle while its hard
       decisions hit, then the word one symbol early: five misses, every frame
       after them withheld, no move), and the assertion ``a_miss_release`` of
       the shift test checker.
   * - S2
     - QPSK at 10 dB, ``UW_LEN`` 32, ``FRAME_LEN`` 256, a timing slip 20
       symbols into a unique word in LOCK. The word is still found, its last
       quarters look like a phase jump, and ``C_J`` rounds to ``k = 2``: a
       false SLIP event, a 180-degree step, and the payload released shifted
       with the slip flag. The next word is missed and the timing moves, and
       the word after it counts a second false slip.
     - Data corruption and a wrong ``SLIPS`` count
     - A jump in LOCK counts only when ``|C_J| / N_J`` is at least half the
       amplitude of the last found unique word (three quarters since S6).
       Otherwise the word posts no
       step and counts no slip, the estimates stay, and the payload that
       follows is withheld. The next unique word is then missed and tested
       for a shift. A slip whose shifted quarters still keep half the
       amplitude is not caught, nor is a slip in the second half of a 64-symbol
       word, which is found with no jump at all. The frame after such a word is
       released shifted (see the known issues).
     - Unit test ``frame_sync``, framing shift channel 6 (a symbol dropped
       inside the word that ends at 1892: found with a jump that does not
       count, no step and no slip, that frame and the next withheld, the
       timing moved at 2150, the later frames released), and the assertions
       ``a_unconfirmed_no_slip`` and ``a_unconfirmed_withheld``.
   * - S3
     - BPSK at 4.32 dB, 2.80 samples per symbol, ``UW_LEN`` 64 and
       ``FRAME_LEN`` 512 in LOCK. The timing moves by two symbols within one
       frame, the shift test at one symbol either side finds nothing, and the
       lock is lost after three misses, which also costs the symbol error rate
       point.
     - Loss of lock, missed target
     - The shift test covers the offsets -2 to +2 and decides at ``E + 2``. It
       moves by the one offset whose hard metric passes the search threshold,
       and moves nothing when none or several do. A net slip of more than two
       symbols still ends the lock.
     - Unit test ``frame_sync``, framing shift channel 7 (the word two symbols
       early, moved by -2 at 1894), and the assertions ``a_move_one_offset``
       and ``a_move_taken``.
   * - S4
     - A slip just before a unique word while a held commit waits for its
       apply symbol. Any decided commit held the move back, so with ``A = E +
       1`` the slip cost one more frame, and with ``A = E + FRAME_LEN + 1`` the
       move was held back at both misses before ``A`` and the third miss lost
       the lock.
     - Loss of lock
     - The move is decided at ``E + 2`` and held back only by an apply symbol
       still ahead, so a commit applied at ``E + 1`` no longer delays it, and
       with ``A = E + FRAME_LEN + 1`` the move comes at the second miss. The
       remaining cost, one more frame or the lock at ``MISS_LIMIT`` 2, is
       listed in the known issues.
     - Unit test ``frame_sync``, framing shift channel 7 (commit applied at
       1893, move at 1894) and channel 3 (apply symbol 2149, move held back at
       1894 and made at 2150).
   * - S5
     - A move raises no event and counts only in ``UW_MISSES``, so firmware
       cannot tell a timing slip, after which a frame is missing at the
       output, from a miss caused by noise, after which the frame may be
       delivered.
     - Minor
     - Not fixed. A counter of moves or withheld frames needs a new register
       in the control unit, the register header and the register tests, which
       this change left alone. It is listed in the known issues.
     - None
   * - S6
     - QPSK at 10 dB, ``UW_LEN`` 32, ``FRAME_LEN`` 256, a timing slip 20
       symbols into a unique word in LOCK. The shifted last quarter of the
       reset pattern keeps about half the amplitude one symbol off, so the
       jump passed the half-amplitude test of S2: a false slip and step, the
       frame released shifted, and a second false slip at the next found
       word, which with the carrier handover also restarts the refinement.
     - Data corruption and a wrong ``SLIPS`` count
     - The quarters after a jump must keep three quarters of the last
       amplitude. A true slip part-way through the last quarter can fail the
       test and is then counted a frame late.
     - Unit test ``frame_sync``, framing shift channel 6 (a symbol dropped 20
       symbols into the word that ends at 1892, no slip counted, that frame
       and the next withheld), and the QPSK slip four symbols into the last
       quarter of channel 4, now counted at the next unique word.
