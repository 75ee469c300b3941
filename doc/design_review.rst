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
through by hand on the RTL, and both are fixed. Row R10 comes from the target 3
trials after lock and changes the carrier handover. Rows R11 to R16 come from a
review of a first form of that change, which held the carrier for one frame,
worked through on the specification with a copy of the reference model and a
symbol-level simulation of its formulas. Their fixes are in the
specification. Rows R17 to R19 come from a review of the two-frame handover,
worked through on the specification with an implementation of it in a copy of
the reference model and a symbol-level simulation. Their fixes are in the
specification. Rows R20 and R21 come from the same review, and neither is
caused by the handover. Rows R22 to R25 come from it as well and are fixed. Row
R26 comes from 8PSK acquisition trials of the RTL and the model and changes
the frequency loop. Row R27 comes from counted 8PSK acquisitions near the edge
of the frequency range and changes it again, and row R28 from a review of that
change in the reference model.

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
       and ``ser_sps28`` for the 2.8 points) meets 0.5 dB at every point
       except BPSK at 2.8 and seed 1, which slips in timing and loses lock.
       The 3.7 points lose 0.46, 0.31 and 0.34 dB for BPSK, QPSK and 8PSK,
       and BPSK lies within 0.06 dB of the target at every ratio (see the
       known issues).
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
   * - R10
     - QPSK at Es/N0 6 dB, offset -0.0025 cycles per symbol, target 3 seed 48.
       The frequency loop stands at -0.0107 at the search hit, and the estimate
       from the quarters of the first unique word leaves 0.003 cycles per
       symbol. The phase loop in the acquisition gear pulls in about 0.0004 at
       6 dB and the tracking gear less than 0.0002, so the channel slips at
       frame after frame and loses lock after ``MISS_LIMIT`` misses. Over 300
       trials from seed 1 the first estimate leaves more than 0.002 in 10% of
       them, and 107 of the 300 slip more than twice within 24 frames after
       lock.
     - Misses target 3, symbol errors in LOCK
     - The carrier stays in hold mode for two frames after VERIFY. The two
       unique words that follow refine the frequency from the phase turned
       over the first frame, and the phase loop starts only then (see the
       specification, Carrier handover). Rows R11 to R16 shape the rule.
     - Unit test ``frame_sync``, the handover on every channel and its cases
       in a fourth instance. On the RTL before the handover the test fails at
       the first mode post of channel 0. The target 3 trials of the reference
       model with the handover are not run yet.
   * - R11
     - QPSK at 6 dB, ``UW_LEN`` 32, ``FRAME_LEN`` 256, with the turn count
       taken from half of the quarter estimate of one refinement word. The
       count is right only while it lies within ``1 / (2 L)`` of the error
       left by ``df``, 2.3 times the spread of the difference, so about 2% of
       refinements take the wrong turn. The carrier is then ``1 / L`` off, the
       unique words are still found, and the channel slips at frame after
       frame for the rest of the session.
     - Data corruption, misses target 3
     - The turn count comes from ``(df2 + df3) / 3`` over two held frames,
       which takes the wrong turn in 0.52% of refinements at these settings
       (``python3 scripts/refine_budget.py``). Two slips after the refinement
       restart it (see R18).
     - ``python3 scripts/refine_budget.py`` for the rate. Unit test
       ``frame_sync``, a refinement with a turn count of -1 after a phase jump
       in the VERIFY unique word.
   * - R12
     - ``FRAME_LEN`` 512 or more, ``UW_LEN`` 16, or BPSK at 4.3 dB. The window
       of the turn count is ``1 / L`` wide and the spread of the quarter
       estimates does not shrink with ``L``, so 25% of refinements take the
       wrong turn at ``FRAME_LEN`` 512 and 44% at ``UW_LEN`` 16 (6 dB).
     - Data corruption at legal settings
     - The refinement is used only up to a largest ``FRAME_LEN`` per
       ``UW_LEN`` and modulation, which keeps the wrong turns at or below
       0.6% at 6 dB (13 dB for 8PSK). Outside it the handover is direct, as
       before the refinement. BPSK at 4.3 dB takes 2.3% wrong turns within the
       range, which the restarts catch.
     - ``python3 scripts/refine_budget.py`` checks every limit. Unit test
       ``frame_sync``, the direct handover for QPSK at ``FRAME_LEN`` 512 and
       the refined one for 8PSK at 512.
   * - R13
     - A commit applied at ``E + 1`` of the VERIFY unique word changes
       ``UW_LEN`` (16 to 64, ``FRAME_LEN`` 128). The two word centres are then
       ``L + (N1 - N2) / 2`` apart and not ``L``, so ``dfr`` keeps a fifth of
       the error.
     - Slips after lock
     - The refinement divides by the distance ``D`` between the word centres,
       taken from the expected ends and the ``UW_LEN`` of both words. Row R17
       then keeps the fields constant during a refinement.
     - Unit test ``frame_sync``, the held commit of channel 3 (see R17).
   * - R14
     - A 30 dB input step in the frame between the two unique words sets the
       level flag although neither word is touched, so the phase loop starts
       with the whole error of ``df``. A step inside the refinement word is
       not seen by the flag, because the hold reaches only the outputs of
       block ``c + 2``, and clipped outputs turn the count.
     - Slips after lock
     - The flag comes only from the windows of the three unique words, with
       held and large outputs counted, and from held outputs in the 96
       symbols after each window. A flag set by the second refinement word
       restarts the refinement there, and one set after it restarts it at the
       next found unique word. Row R19 changes the large test to saturation.
     - Unit test ``frame_sync``, the hold in and after the second refinement
       word, saturated outputs in the VERIFY unique word and a hold between
       the words that does not count. ``input_step_30db`` steps long after the
       refinement, and no top-level test steps inside it yet.
   * - R15
     - The refinement unique word is missed and ``MISS_LIMIT`` is more than 1.
       The carrier has turned for a frame in hold, the phase loop starts at an
       arbitrary orientation, the frame after the miss is released with that
       rotation, and the next unique word counts a slip that never happened.
     - Data corruption
     - A miss in a hold stage keeps the hold and releases nothing, and the
       next found unique word restarts the refinement. The miss still counts
       toward ``MISS_LIMIT``.
     - Unit test ``frame_sync``, a first refinement word sent without its
       unique word.
   * - R16
     - A held commit whose apply symbol ``A`` follows a found refinement
       unique word. Apply at the unique word said that the frame from ``A``
       is output, but the frame sync does not release it.
     - Wrong specification
     - Apply at the unique word now names every unique word whose payload is
       not released, and the first frame with the new fields is then the next
       released frame.
     - Not covered by a test.
   * - R17
     - A commit applied at ``E + 1`` of the VERIFY unique word raises
       ``UW_LEN`` from 24 to 64 and ``FRAME_LEN`` to 720. The refinement words
       then measure the error far more precisely than the first estimate
       left it, ``(df2 + df3) / 3`` gives the first estimate too much weight,
       and 27% of refinements take the wrong turn at 6 dB (8.8% at
       ``FRAME_LEN`` 464, 52% for 8PSK from 16 to 64 at ``FRAME_LEN`` 1576).
     - Data corruption at a legal commit
     - A commit applied in Hold 1 or Hold 2 moves the channel to Wait, so the
       three words of a refinement share their fields, and the restart word
       chooses the handover again from the new fields.
     - Unit test ``frame_sync``, held instance, channel 3 commits a
       ``FRAME_LEN`` of 160 that applies right after its VERIFY unique word.
       On a copy of the RTL before the fix the test fails at that channel.
   * - R18
     - A wrong turn with the recovery at two slips in a row. The phase loop
       follows part of the ``1 / FRAME_LEN`` error and slips only every
       second to tenth unique word, so the restart came 14 to 45 frames after
       the refinement in three traced target 3 trials, with every frame in
       between released.
     - Data corruption, misses target 3
     - Two slips within four found unique words move the channel to Wait, and
       so do three quarter estimates in a row beyond ``3 / (4 L8)`` with one
       sign, which catch a wrong turn whose unique words show no slip at all.
       The text states that frames released before the restart can carry
       rotated symbols.
     - Unit test ``frame_sync``, two slips two unique words apart and a ramp
       of one cycle per frame that shows no slip. Wrong turns whose slips
       come ten frames apart and whose quarter estimates stay within the
       bound are not covered and still release slipped frames.
   * - R19
     - Noise alone reaches twice ``A_ref`` on 0.5% to 3.6% of unique words at
       6 dB and at 4.3 dB, which set the level flag in 7 of 200 target 3
       trials at a constant level. A flag from the second refinement word
       also came back from the restart word's own window, so one noise sample
       withheld six frames.
     - Withheld frames, no corruption
     - Only a saturated output (a component at -2048 or 2047) or the level
       hold sets the flag, and a flagged second refinement word moves the
       channel to Wait, so the restart takes a word a frame later.
     - Unit test ``frame_sync``, saturated outputs and the hold in the
       windows. No test checks that noise alone leaves the flag clear.
   * - R20
     - A 30 dB input step inside the VERIFY unique word, the first hold frame
       or a refinement word, QPSK at 10 dB with the Input level conditions.
       In 4 of 32 traced step cases the symbol timing moved by one symbol
       after the step, the next three unique words were missed in the hold
       stages and the channel lost lock. The reference model without the
       handover loses lock in the same four cases and releases three wrong
       frames in each.
     - Loss of lock after a level step
     - Not fixed by the handover. The cause is the one-symbol timing slip, and
       the fix is a move of the frame position at a miss that applies in the
       hold stages as in every other stage of LOCK, with the moved miss
       sending the channel to Wait.
     - Not covered. No top-level test steps the level inside the refinement.
   * - R21
     - QPSK at 6 dB outside the refinement limits (``UW_LEN`` 32 and
       ``FRAME_LEN`` 512, or ``UW_LEN`` 16). The direct handover is the
       handover that slips after lock before this change. In a copy of the
       reference model with the handover, 32 of 100 trials slip after lock at
       ``FRAME_LEN`` 512 and 15 of 20 at ``UW_LEN`` 16 with ``FRAME_LEN``
       128.
     - Misses target 3 outside the limits
     - Not fixed. A refinement on a baseline shorter than a frame, for
       example from the ``M``-th power of the payload in the first held
       frame, would be needed for long frames. The text and the known issues
       state that the direct handover slips.
     - ``python3 scripts/refine_budget.py`` gives the share of sessions that
       start outside the pull-in range. No top-level test runs the direct
       handover.
   * - R22
     - A channel locked at ``UW_LEN`` 32 and ``FRAME_LEN`` 256 takes
       ``FRAME_LEN`` 1024 by a held commit in Track, and its next restart
       refines with the new length (48% wrong turns at 6 dB).
     - Data corruption at a legal commit
     - Each restart word chooses the handover again from its own fields, so
       it takes the direct handover there. The signs of a wrong turn are not
       taken while the active fields lie outside the table, so a commit in
       Track does not bring a channel from its running phase loop to the
       direct handover.
     - Unit test ``frame_sync``, held instance, channel 4 commits a
       ``FRAME_LEN`` of 512 in Track and then slips at two unique words in a
       row, which must not restart the refinement. On a copy of the RTL
       without the range condition the test fails at that channel. No case
       restarts into the direct handover after such a commit.
   * - R23
     - The budget of the refinement started the first refinement word at the
       exact phase ``e D``, without the phase error of the first unique word
       that the VERIFY step carries. The right-turn percentiles were low by
       about 1.5 times.
     - Documentation
     - ``scripts/refine_budget.py`` carries the phase error and the table was
       made again (p90 0.000098 and p99 0.000155 at 6 dB). The wrong-turn
       rates did not change beyond their spread.
     - ``python3 scripts/refine_budget.py``.
   * - R24
     - BPSK at its SER 1e-2 point (4.32 dB), ``UW_LEN`` 32, ``FRAME_LEN`` 256,
       with the sign of a wrong turn at a bound of ``1 / (2 L8)``. The
       quarter estimate (rms 0.0015) passes the bound with one sign three
       times in a row at 1.5e-3 of the unique words, so a channel with the
       right turn count restarts about once per 150,000 symbols, and each
       restart withholds four frames. In a model run the withheld frames
       cost 1.3 dB of the SER at target 2.
     - Misses target 2 for BPSK
     - The bound is ``3 / (4 L8)``, which gives 3.0e-5 at that point and at
       most 8.9e-7 for QPSK at 6 dB (``python3 scripts/refine_budget.py``).
       The text gives the rate at every SER 1e-2 point.
     - ``python3 scripts/refine_budget.py`` prints the rates. No target 2
       run with the handover.
   * - R25
     - The level flag is set after the second refinement word and the next
       unique word is missed. The channel stayed in Pull-in and released the
       frame after the miss, although the refinement may have come from a
       clipped word.
     - Data corruption, one frame
     - A miss in Pull-in with the level flag set moves the channel to Wait
       and withholds its frame.
     - Unit test ``frame_sync``, a hold after the second refinement word
       followed by a missed unique word.
   * - R26
     - 8PSK at Es/N0 13 to 16 dB, offsets within +-0.03 cycles per symbol,
       ``ACQ`` at its reset value. The outputs right after the acquired mark
       come before the timing loop has settled, ``e_j`` often reaches its
       hold of +-32, and each such output moves the integrator by about
       0.0099 cycles per symbol. A few of them carry it past 1/16, and the
       eighth-power discriminator then pulls it to its false point near 1/8.
       No unique word is found in VERIFY after that, and the channel stays
       in SEARCH.
     - Hang of the channel
     - ``e_j`` is held to +-4 for 8PSK, and to +-32 for BPSK and QPSK as
       before.
     - Top-level test ``acq_8psk_reset`` (two of its 64 channels never lock
       before the fix), unit test ``carrier_back`` (8PSK outputs with ``e_j``
       between 4 and 32), and ``python3 -m dv.model.acq --mod 8psk --esn0 13
       --cfo-max 0.03 --sps 2.5 --frame 128 --uw 32 --trials 100 --sets 4
       --fll-loop 0.0155`` (5 of 400 trials never lock before the fix, none
       after).
   * - R27
     - 8PSK at Es/N0 16 and 25 dB, carrier offsets of 0.04 to 0.05 cycles
       per symbol, ``ACQ`` at its reset value. While the timing loop settles
       after the acquired mark, the discriminator's mean can point away from
       the carrier without any output reaching the hold. The integrator
       starts only 0.0125 to 0.0225 from the point 1/16 from the carrier,
       the early walk carries it past, and the loop settles at the false
       point near the offset less 1/8 of its sign. The channel stays in
       SEARCH.
     - Hang of the channel
     - For 8PSK, ``e_j`` is 0 for the first 256 outputs that carry the
       acquired mark. BPSK and QPSK are unchanged.
     - Top-level tests ``acq_8psk_edge1`` to ``acq_8psk_edge8`` (6 of 1,040
       acquisitions never lock before the fix), unit test ``carrier_back``
       (8PSK outputs 352 to 607 hold the integrator, also across a
       ``MODE.MOD`` change, a loss of lock and the wrap of the symbol
       number)
   * - R28
     - The same conditions with a start after 128 outputs. At roll-off 0.05
       to 0.15, whose default timing ``BLT`` of 0.002 settles more slowly,
       and at 0.05 exactly with a timing loop that starts half a symbol off,
       the mean timing error is still about 0.1 of a symbol at output 480,
       and the loop can still walk to the false point.
     - Hang of the channel
     - The start is after 256 outputs, where the mean timing error at
       roll-off 0.35 has fallen to about 0.03 of a symbol.
     - ``python3 -m dv.model.acq --mod 8psk --esn0 16 --sps 2.25 --sto
       -132.4 --frame 128 --uw 32 --cfo-max 0.05 --trials 2 --seed 510168
       --fll-loop 0.0155`` misses its second trial with ``--fll-start 128``
       and locks both with the start of the specification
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
       and the next withheld).
