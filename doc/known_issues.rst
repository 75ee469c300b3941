============
Known issues
============

Each entry is a missed target, a feature not yet built, a failing test or a
weakness found by review, with its reason. A release has all its features and
no known data corruption or hang, so this block is not yet a release.

Features not yet built
======================

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A ``COMMIT`` in VERIFY or LOCK is applied at once by a restart of the
       channel, not held pending until the next unique word. ``COMMIT_PENDING``
       always reads 0 and no shadow write is refused for a pending commit.
     - The apply tag on the symbol bus and the deterministic upstream switch
       point are not built yet.
   * - The gate-level run from X and layout.
     - Not built yet. ``make formal`` runs outside continuous integration.

Missed targets
==============

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason
   * - Target 3, unique-word lock of QPSK at 6 dB and 5% carrier offset within
       3,000 symbols in 95 of 100 trials.
     - Met in the reference model only: 96 to 100 of 100 trials with the
       register reset values at -45, -35, -20, -10 and -3 dBFS from seeds 1,
       101 and 201 (``python3 -m dv.model.acq --trials 100 --seed 1
       --level=-45`` and the other seeds and levels). On the RTL of the
       acquisition steps, 98 of 100 channels of ``acq50.txt`` with seeds 1
       and 2 lock by symbol 3,000 and release frames to the end without a
       gap (``python3 dv/run.py ber --build large --scen scen/acq50.txt
       --seed 1`` and ``--seed 2``).
     - Seed 2 channels 5 and 6 (offsets -0.0398 and -0.0378) lose lock in
       the RTL, where the model keeps it. Seed 1 channel 34 loses lock in the
       model and not in the RTL. Many locked channels slip (see the
       weaknesses), so ``check`` fails both runs on 34 and 31 channels with
       frames that match no transmitted frame.
   * - Target 4, tracking at Es/N0 20 dB and BLT 0.002.
     - Met in the reference model only: rms phase error 0.27, 0.30 and 0.39
       degrees and rms timing error 1.12%, 1.11% and 1.14% of a symbol for
       BPSK, QPSK and 8PSK (``make ber BUILD=large SCEN=scen/track_qpsk.txt``
       and the same for ``track_bpsk`` and ``track_8psk``).
     - The RTL's phase and timing errors cannot be seen at the ports. The RTL
       runs of the same scenarios pass the comparison with the model.
   * - Target 2, SER within 0.5 dB of theory over the ratios of the
       requirements.
     - Not measured. The CI tests hold SER to the specification's bound of
       theory at 4.0, 3.7, 6, 12 and 24 samples per symbol on short runs.
     - The 200,000-symbol points per ratio and modulation are not run yet.
   * - Flip-flop budget of 20,000 for the large build.
     - 21,241 flip-flops after synthesis with the units kept as modules
       (``make synth``), down from 70,381 before per-channel state moved into
       register-file tiles, after two passes over every unit.
     - The four coefficient sets, the pipelines of the matched filter and the
       frame sync's unique-word evaluation hold most of the rest.
   * - Cell count. The architecture expects about 55,000 cells and 70
       register-file tiles for the large build.
     - 336,948 cells and 96 register-file tiles, 66.1% of the tile bits used
       (``make synth``, units kept as modules).
     - The multipliers are not yet shared or narrowed.
   * - Timing at 333 MHz after layout.
     - Worst setup slack +824.5 ps at the slow corner after synthesis, with
       ideal clock and wires; worst hold slack -102.3 ps at tile write pins at
       the fast corner before clock tree and hold repair (``make synth``).
     - No placement or routing has been run.

Failing tests
=============

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``counters64`` (seed 64, not in continuous integration). Every counter
       read passes, but three QPSK channels at roll-off 0.05 exceed the
       specification's symbol error bound: channel 30 has 30 errors in 3,729
       symbols (bound 23.3), channel 42 has 39 in 5,824 (bound 31.7) and
       channel 62 has 19 in 3,459 (bound 3.3)
       (``make sim BUILD=large TEST=counters64 SEED=64``).
     - The RTL agrees with the model in 99.97%, 99.98% and 99.91% of the bits
       of these channels, and the model has 32, 39 and 25 errors over the same
       symbols, so the error rate is the algorithm's at roll-off 0.05 (see the
       Gardner weakness). Channel 43 now releases its first frame with the
       model. ``mix64``, which runs the same scenario and seed, was not run
       again.
   * - ``make coverage`` (outside continuous integration). The coverage data
       of ``make test`` is incomplete, because ``commit_pending``,
       ``commit_uw`` and ``commit_sps`` stop in the testbench and write none.
       Run by hand on the other 51 of the 55 listed files (``drop_irq`` was
       also missing, from a run before its stall option was fixed), the
       coverage script gives 100.0% of 363 lines and 96.9% of 621 branches,
       and the cover point ``c_gain_min`` of the ingress checker is never hit.
     - Verilator writes coverage data only when a run ends normally, and the
       three tests fail until a commit in LOCK is applied at the unique word.
       Why ``c_gain_min`` (the AGC gain at its limit of -8) is never reached
       has not been analysed.
   * - ``commit_pending``.
     - A commit in LOCK is applied at once by a restart (see the features not
       yet built), so ``COMMIT_PENDING`` reads 0, the shadow writes are taken
       and the output leaves the model's.
   * - ``mix64`` (not in continuous integration). Channel 43 releases its
       first frame four frames after the reference model.
     - The model's VERIFY at symbol 2,098 passes by 3% of the threshold. With
       that unique word counted as a miss, the model releases exactly the
       RTL's frames, so the RTL's fixed-point result falls on the other side
       of the threshold. Every other channel passes.

   * - ``input_step_30db``. After the step from -35 to -5 dBFS at cycle 40,000
       the RTL releases three frames that match no transmitted frame, from
       cycle 41,647 on, and then stops releasing, so the watchdog ends the run
       at cycle 67,552 after 4,480 output beats. The model stays in LOCK and
       misses no unique word. The ``AGC_GAIN`` read before the step passes
       (148, within 140 to 157).
     - Not analysed yet.

   * - ``uw_slip_bp``, the same scenario under random ``m_axis_tready``. The
       output FIFOs of all four channels overflow three times, and each
       channel then drops the rest of its frame, for example frame 3 after 210
       of 448 symbols (``make sim BUILD=small TEST=uw_slip_bp SEED=11``).
     - Not analysed. The random pattern never holds ``m_axis_tready`` low for
       more than 64 cycles, the output moves a beat in consecutive cycles, and
       the four channels need 0.25 beats per cycle, so a 16-entry FIFO should
       not fill. The same happens without the slips, and with three channels
       at seeds 11 and 12 but not 13. With ``m_axis_tready`` always high every
       symbol is delivered.
   * - ``mod_change``. Every channel restarts at its commit in cycle
       180,000 and none releases a frame before the watchdog ends the run at
       cycle 281,278, 100,304 cycles after the last output beat.
     - A ``COMMIT`` in LOCK restarts the channel instead of being applied at
       the next unique word, and a new acquisition takes longer than the
       watchdog's limit.
   * - ``sps_change`` (seed 52). Channel 0 lacks two of the model's frames
       from frame 7 on and receives frame 6 cut after 180 of 448 symbols.
       Channel 2 releases one frame of 127 symbols, the last of the run, whose
       bits all agree with the model's but whose mean LLR difference is 4.35
       steps against the specification's 3.
     - The RTL applies the commit of channel 0 by a restart at once. The
       channel 2 difference is not analysed (see the weakness on single
       frames).
   * - ``mixmod64`` (not in continuous integration). Channel 2 (8PSK at 3.7
       samples per symbol, 16 dB, offset 0.040) releases its first frame three
       frames after the model, and channel 54 (QPSK, roll-off 0.05, 10 dB) has
       33 symbol errors in 5,868 symbols against the bound of 31.8
       (``make sim BUILD=large TEST=mixmod64 SEED=65``).
     - Not analysed yet. Channel 54 agrees with the model in 99.98% of its
       bits, so its error rate is the algorithm's at roll-off 0.05 (see the
       Gardner weakness below). The other 62 channels pass.

   * - ``commit_uw`` (in continuous integration, reported as XFAIL). The
       shadow write after the commit write is accepted.
     - A commit in LOCK is applied at once by a restart (see the features not
       yet built).

   * - ``commit_sps`` (in continuous integration, reported as XFAIL).
       ``IN_ACCEPTED`` is 4 below the model's, the channel's beats of the 16
       cycles after the commit write.
     - A commit that changes ``SPS`` is applied at once by a restart, not by a
       new session at the switch beat.

Weaknesses
==========

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - The margin of target 3 is small. The worst of the 15 trial sets locks 96
       of 100, and 16 of the 30 misses reach LOCK in time and lose it again
       within ``MISS_LIMIT`` frames, 11 of them after a lock at symbol 802 or
       803 (``python3 -m dv.model.acq``).
     - Analysed for seed 48 at -20 dBFS (offset -0.0025) only. The frequency
       loop had wandered to -0.0107 at the SEARCH hit, VERIFY corrected it to
       -0.0055, and the phase loop did not pull in the remaining 0.003 cycles
       per symbol, so a slip and three misses followed. The frequency step of
       VERIFY comes from quarters of 8 symbols at 6 dB, which makes it noisy.
   * - At 6 dB a locked QPSK channel often turns its phase by a quarter cycle
       in frame after frame. 42 of 98 and 31 of 98 locked trials from seeds 1
       and 201 at -20 dBFS slip more than twice after lock
       (``python3 -m dv.model.acq --trials 100 --seed 1``).
     - The frequency step of VERIFY, from quarters of 8 symbols, can leave
       0.001 to 0.003 cycles per symbol, which the phase loop at its
       tracking bandwidth does not pull in. A frequency step at every unique
       word found in LOCK cut the count to 9 to 15 but lost lock after the
       step up of ``input_step_30db``, so it was not kept.
   * - Over the specified input range the AGC bypass changes the output very
       little. With the AGC held at 0 the model's bits agree with the normal
       model in 99.94 % at -45 dBFS and 99.98 % at -3 dBFS, and the lock
       symbol does not move.
     - The symbol gain alone brings the outputs to ``A_ref``. Only the
       ``AGC_GAIN`` reads of ``level_low``, ``level_high`` and
       ``input_step_30db`` depend on the AGC. On the RTL of the acquisition
       steps, with ``level_low`` and ``level_high`` added to the bypass runs
       and their reads left out in a scratch copy, the AGC bypass passes all
       four tests (``python3 scripts/bypass.py run --only
       baseline,ingress_agc``). ``AGC_GAIN`` is now built and both tests pass
       with their reads, but they have not been added to the bypass runs, so
       no run has yet shown that a test catches the AGC bypass.
   * - A 30 dB input step in LOCK costs symbol errors in the two frames around
       the step (206 errors in 11,722 symbols of ``input_step_30db`` against
       about 18 from theory, ``python3 -m dv.model.gen``).
     - The symbol gain and the phase loop see the step before the AGC has
       corrected it, 576 symbols later. The test applies the SER bound only
       outside the 1,024 symbols after each step.
   * - Some tile columns are mostly padding: the timing back's gear row (17
       of 64 bits), the ingress gain row (22 of 64) and gain-update row (24 of
       64), the carrier ring (24-bit entries), the carrier front context's
       second column (26 of 64), the decimator's stage A last column (17 of
       64) and the symbol gain's contexts (29 and 29 of 64).
     - Each of these rows has its own writer or is read and written at other
       stages than its neighbours, and a register-file tile has one write
       port, so they cannot share a row without a write queue.
   * - The configuration rows of the timing front, timing back, frame sync and
       ingress have no forwarding. The carrier back writes its configuration
       row whole with the ``ACQ`` word.
     - The control unit writes a channel's configuration only during its
       apply, when every slot of the channel still in the pipeline is of the
       old epoch. Bound checkers assert that no live read meets a write and
       that the apply sends the carrier words in order.
   * - The ingress lane rows and the carrier back's mailbox row are built on
       the RAM wrapper with their own held write and forwarding, not on
       ``ipk_ctx_pipe``, and the two modules solve the same problem twice.
     - The context pipe has no write mask. Both are checked by bound checkers
       and unit tests of their own (``lane_row``, ``carrier_mailbox``) but
       have no formal proof.
   * - The matched filter's delay line, gain and power contexts and the frame
       sync's window, state and estimate contexts are built without
       forwarding.
     - Their write follows their read by one stage, so a read can only meet a
       write of its channel if the channel has beats in two consecutive
       cycles, which the input rule forbids. The context pipe checker asserts
       this in every simulation and the ``ctx_pipe`` unit test runs these
       widths under the rule, but the forwarding proof covers only pipes with
       forwarding.
   * - The delivery check can fail on the last symbol that the model takes
       from a channel's last input beat, when that symbol's on-time output
       falls close to the next decimated sample.
     - Seen in ``sps_change`` at seed 52. Channel 2 delivers 126 of the
       model's 127 symbols. The model's last on-time output comes from the
       beat in cycle 89,992, 8 cycles before the input ends, at ``mu`` 0.92,
       and two more beats of the channel (one more decimated sample) give the
       RTL's 127th symbol too. The RTL's fixed-point timing loop puts that
       output on the next sample, which is the likely cause, but this was not
       shown. A disable cuts the input in the same way.
   * - A slip inside the last quarter of a unique word is not tested.
     - The specification lets the frame sync find it there or at the next
       unique word, so the test has no single expected frame for its flag.
   * - The checker turns the transmitted points of a frame that carries a slip
       only when the slip is a whole number of points of the modulation.
     - A slip of 45 degrees on QPSK leaves the receiver's decisions between
       two points, and no test uses one.
   * - The frame sync's unique-word window takes each search hit from a note
       on the fourth symbol after the hit, identified by the two low bits of
       its symbol number.
     - This relies on consecutive symbol numbers within a session and on the
       note arriving within four symbols. The frame sync checker asserts both.
   * - The timing back keeps only the last output sample in its history row,
       and a gear post stays in its row and is applied again at later on-time
       outputs.
     - A mid output always follows an on-time output, which a bound checker
       asserts. A repeated gear post rewrites the value it already set.
   * - The ring assertions check that an entry is written in the session
       before it is used, not which symbol wrote it, and cannot tell a late
       write to timing-ring entries 8 to 15 in the first 16 symbols of a
       session from the early writes of symbols -8 to -1.
     - The ring write ports carry no session symbol count. A ring index off
       by one is caught only by the output comparison.
   * - The frequency discriminator saturates its 16-bit powers when the eighth
       power of an 8PSK symbol exceeds about 1.5 ``A_ref``.
     - Reaches the loop only at low Es/N0 with 8PSK.
   * - A cycle slip inside the last quarter of the unique word is located
       only as a jump into that quarter, which holds part of the turn. Its
       rotation can then round to no slip, the frame after that unique word is
       released with the slip, and the slip is counted at the next unique word
       (QPSK slip 5 symbols before the end of a 64-symbol unique word in the
       ``frame_sync`` unit test). For 8PSK the step posted there carries only
       part of the turn.
     - The four quarter correlations cannot tell a slip inside the last
       quarter from a smaller phase error over it.
   * - A QPSK slip near the middle of the unique word takes ``|C|^2`` to about
       half of its value, below the found threshold at the default
       ``VERIFY_TH``. That unique word counts as a miss, its frame is released
       with the slip, and the slip is counted at the next unique word
       (``frame_sync`` unit test).
     - The found test uses the whole correlation, as before, so that no
       threshold of VERIFY or LOCK changes.
   * - At roll-off 0.05 the Gardner detector often drives its rate into the
       +-1/32 limit.
     - Seen in a probe of an earlier ``mix64`` schedule, where a 14 dB channel
       had 7 model and 9 RTL symbol errors in 1,736 symbols.
   * - Every per-channel counter RAM has a second copy that only register reads
       use, and the copies keep fresh bits of their own beside those of the
       context pipes (256 flip-flops in the large build). The counters add 10
       register-file tiles and the status mirrors 2, one of them padded from
       12 to 17 bits so that it is placed in a tile.
     - A register read must never take the read port from an event, and the
       context pipe does not export its fresh bits.
   * - No test reaches the wrap of a 32-bit counter.
     - It takes 2^32 events of one channel.
   * - The register tests leave some rules of the specification unchecked:
       counter wrap, a read whose 32 bits come from one cycle, an event in the cycle of a write of 1 to its
       bit, ``irq`` within one to three cycles of its cause (it is sampled
       three and a half cycles after a write), ``RESTART_BUSY``, and the status
       registers ``FREQ``, ``NOISE`` and ``AGC_GAIN`` of a running channel.
     - The counter reads of ``counters8`` and ``irq`` run with the output never
       backing up. Nonzero drop counters are checked only by ``fifo_overflow``
       and ``stall_restart_drops``, on a restarted channel within a range (see
       below).
   * - ``DROP_SYMBOLS`` of a channel restarted while its output is stalled is
       checked within a range, not exactly (up to 10 symbols wide in
       ``stall_restart_drops``).
     - The symbols of the old session still in the pipeline at the restart are
       neither output nor counted, and their number cannot be seen at the ports.
       The range is taken from the longest delay from the model's release cycle
       to the port seen in the same run.
   * - The overflow checks compare delivered frames with the model's by the
       sign of their LLRs, with a slack of 2 symbols and 1% of the frame. A
       symbol missing within the last few symbols of a frame, or two symbols
       swapped, passes as a frame cut at that point.
     - The RTL's fixed point and the model's floating point disagree on a few
       bits per frame, so an exact comparison is not possible.
   * - The model decides a commit from its own frame sync state, not from the
       RTL's state in the write's setup cycle, and it does not model
       ``COMMIT_PENDING``. The APB program counts a pending commit for the
       256-cycle rule and cannot know which later writes a pending commit
       refuses.
     - A commit written within a few symbols of a change of the frame sync
       state, or a later write that depends on the pending state, is modelled
       wrongly. ``commit_uw`` places its writes away from both.
   * - The transmitter changes the modulation or frame format at the first
       frame whose unique word ends more than ten symbols after the event
       cycle, not at the frame that the commit rule chooses.
     - A scenario that commits ``MOD`` with the transmitter less than 24
       symbols ahead of a unique-word end differs from the model by one frame.
       ``commit_uw`` commits ``MOD`` only in mid-frame, where both choose the
       same frame.
   * - Single frames can differ from the model by several LLR steps on
       average while every bit agrees. The largest seen is 4.65 steps over the
       448 symbols of frame 8 of channel 0 in ``reset_traffic``, against 0.6
       for the channel's other frames.
     - Not analysed. The bound of the specification is a mean over the run,
       which that run meets (1.32 steps). ``commit_uw`` holds single frames to
       6 steps.
   * - The rounding mutant M06 of the timing front is caught by 3 of 631,476
       samples of its unit test.
     - The x/6 prescale moves by 1/256 of a sample step and rarely crosses a
       rounding edge.
