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
   * - The gate-level run from X.
     - Not built yet.
   * - Layout of every unit but the demapper and the output unit. The
       timing back and the decimator were still in layout when these figures
       were written. The first decimator layout stopped after clock tree
       synthesis (DPL-0036, two clock buffers with no legal site between its
       21 tiles), and the second runs with a 5 um halo around each tile
       instead of 2 um, which the output unit did not have yet. The timing front, the matched filter's two parts, the
       ingress, control, carrier front, carrier back and frame sync have not
       been started, and the frame sync (65,360 cells) has no split into
       sub-modules yet.
     - One layout of 24,000 cells took about 100 minutes on the shared
       machine, and the units that were changing were left to the end.

Missed targets
==============

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason
   * - Target 3, unique-word lock of QPSK at 6 dB and 5% carrier offset within
       3,000 symbols in 95 of 100 trials.
     - Missed in two trial sets. With the level hold of the loops, the
       reference model locks 94 to 99 of 100 trials in the nine sets run
       again: 97, 98 and 96 at -20 dBFS from seeds 1, 101 and 201, 94 and 98 at
       -45 dBFS from seeds 1 and 101, 99 at -35 and at -10 dBFS from seed 101,
       and 96 and 95 at -3 dBFS from seeds 1 and 201 (``python3 -m
       dv.model.acq --trials 100 --seed 1 --level=-45`` and the other seeds and
       levels). The other six sets were not run again. On the RTL, 98 of the
       100 channels of ``acq50.txt`` with seeds 1 and 2 lock by symbol 3,000
       (``make ber BUILD=large SCEN=scen/acq50.txt`` and ``python3 dv/run.py
       ber --build large --scen scen/acq50.txt --seed 2``), where the model
       locks 97. Nine further sets at the same levels (seeds 5001, 5101 and
       5201 at -20 dBFS, 5301 and 5401 at -45, 5501 at -35, 5601 at -10, and
       5701 and 5801 at -3) lock 93 to 99, 880 of 900, and the set at -20
       dBFS from seed 5101 misses with 93 (``python3 -m dv.model.acq --trials
       100 --seed 5101``).
     - The margin is small, and any small change of the loops moves trials
       near the limit to either side. In the nine sets the model locks 872
       of 900 trials with the test against twice ``A_ref`` and 888 without
       it. Timing updates skipped at random at the same rate (0.28%) instead
       lock 878 and 886 with two seeds of the random draw, and every one of
       these changes turns more trials from lock to miss than the other way
       (22 and 6 for the test, 15 and 5 and 10 and 8 for the random skips),
       so the nine sets favour the model without the test. In the nine
       further sets the model without the test locks 875, five fewer than
       with it, and misses the target at -20 dBFS from seed 5101 with 94.
       The further sets and the random skips were run in a copy of the model
       with the rule selectable, which gives the committed model's 94 at -45
       dBFS from seed 1. Before the hold the 15 sets locked 96 to 100.
       ``make ber`` fails the seed 1 run of ``acq50.txt`` because the model
       never locks channel 9, which it locked at symbol 789 before the hold.
       Many channels that lock at 6 dB slip later or lose lock again (see the
       weaknesses), so the comparison with the model fails both ``acq50``
       runs, on 32 and 30 channels.
   * - Target 2, SER within 0.5 dB of theory at SER 1e-2 over the ratios of
       the requirements.
     - At 2.8 samples per symbol BPSK loses 0.46 and 0.49 dB with seeds 2 and
       3, QPSK 0.31 and 0.32 dB and 8PSK 0.33 and 0.30 dB (``python3 dv/run.py
       ber --build large --scen scen/ser_sps28.txt --seed 2`` and ``--seed
       3``). With seed 1 (``make ber BUILD=large SCEN=scen/ser_sps28.txt``)
       BPSK loses lock twice at 4.32 dB and loses 2.72 dB, and the model loses
       lock there too. Before the level hold of the loops the same run lost
       0.51 dB without a loss of lock. The other 21 points pass in
       ``ser_wide`` and ``ser_narrow``, which ran before the held commits, the
       switch beat and the level hold were added and were not run again.
     - The reference model loses the same over the same frames within 0.01 dB,
       so the loss comes from the algorithm and not from the RTL's arithmetic.
       BPSK loses 0.39 to 0.46 dB at the other ratios, so it has little margin
       at every ratio, and a count of 220,864 symbols spreads by a few
       hundredths of a dB. The model gives 0.50, 0.45 and 0.45 dB for BPSK at
       2.8 with seeds 1, 2 and 3. In reference-model probes outside the make
       targets, a timing loop BLT of 0.002 instead of the default 0.005 lowered
       the BPSK loss at 2.8 to 0.29 and 0.28 dB (seeds 1 and 2). That is a
       register setting and not a change of the design. A Gardner detector
       that uses only the in-phase part for BPSK in phase tracking gave 0.44
       and 0.45 dB, which is not a clear gain, so it was not taken further.
   * - Flip-flop budget of 20,000 for the large build.
     - 23,844 flip-flops after synthesis with the units kept as modules
       (``make synth``), up from 21,241 before the counters, status
       registers, interrupt and held commits were added.
     - The four coefficient sets, the pipelines of the matched filter and the
       frame sync's unique-word evaluation hold most of them. The control
       unit now holds 2,733, mostly the per-channel interrupt bits, fresh and
       valid bits of the counter and status RAMs and the pending-commit
       state.
   * - Cell count. The architecture expects about 55,000 cells and 70
       register-file tiles for the large build.
     - 362,289 cells and 112 register-file tiles, 67.2% of the tile bits used
       (``make synth``, units kept as modules).
     - The multipliers are not yet shared or narrowed.
   * - Timing at 333 MHz after layout.
     - The demapper and the output unit route with no router violation and
       no unrouted net and meet setup at both corners, but miss hold at the
       fast corner by 7.2 ps (-316.0 ps total) and 18.0 ps (-243.6 ps
       total). The figures are in the README (``make pnr UNIT=output``, and
       the flow of ``make pnr UNIT=demapper``). No other unit has been
       routed yet.
     - The hold repair works on estimated wires and the final report on
       extracted ones. The repair now aims 20 ps above the constraint, and
       neither unit has been laid out again with it.

Failing tests
=============

Tests in the continuous-integration list that fail for a listed reason report
XFAIL and do not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``sps_change``. Channel 2, which commits nothing, delivers its only
       frame 4.43 LLR steps from the model on average, with every bit equal
       (``make sim BUILD=small TEST=sps_change SEED=52``). Channel 0, whose
       committed ``SPS`` starts a new session at the switch beat, passes.
     - The RTL and the model both follow the specification here, and their
       timing loops part at the wrap of the timing NCO. Channel 2's output does
       not depend on the slot pattern. It stays bit-identical when the other
       channels' beats are removed from the run's slot file, and when its own
       beats from the session start on are moved to every second cycle or to
       random gaps of 1 to 10 cycles (run by hand with the testbench of
       ``make sim``). The earlier runs of channel 2 alone gave it other input
       beats, so they were other stimuli and no test of isolation.

       Channel 2 has 2.0 decimated samples per symbol at +200 ppm, so ``tau``
       stays within a few hundredths of its wrap for hundreds of symbols.
       Whether an on-time output shares the slot of the mid output before it
       then turns on differences in ``tau`` of a few thousandths of a sample,
       and when it does, the matched filter drops the mid and the timing back
       makes no update. The model's floating-point loops and the RTL's
       fixed-point loops differ by about that much. The model's on-time output
       1,375 falls 0.005 samples before a decimated sample and the RTL's 0.001
       samples after it, so only the model's shares the slot of the mid. The
       model skips the update of symbol 1,367, the RTL makes it, and their
       timing-ring values differ by 0.016. The loop is still in its acquisition
       gear and often reaches its limit of 1/32, and further opposite decisions
       from symbol 1,378 to 1,400 take the on-time instants 0.45 decimated
       samples (0.9 input beats) apart by symbol 1,450. Against the transmitted
       symbol centres both loops wander by about 0.2 symbols over the session,
       and the RTL's offset after symbol 1,450 lies within that range. Opposite
       decisions at symbols 363 and 366 parted the loops before, and they met
       again by symbol 500. The model parts from itself in the same way. With
       its timing-ring values perturbed by a random amount of up to 3e-4, about
       the size of the RTL's differences, 3 of 6 model runs move channel 2's
       on-time instants by 0.8 to 1.1 input beats after symbol 1,400 (run by
       hand). Rounding the model's ``T`` to 30 fraction bits and truncating its
       ``mu`` to 16 bits, as the RTL does, leaves channel 2 at 4.41 steps.

       A probe of the timing front, the symbol bus and the timing-ring writes,
       run by hand, shows that the RTL follows the specification given its own
       values. The NCO of the specification, fed with the RTL's ring writes,
       gives the RTL's ``tau``, symbol number and slot grouping at all 3,199
       decimated samples of the session, with 11 slots of two outputs. The PI
       filter of the specification, fed with the RTL's matched-filter outputs,
       gives the RTL's ring values within 1e-6 from symbol 1,348 to 1,487. The
       test can only pass with a model that reproduces the RTL's loops bit for
       bit, or with a comparison that allows loops parted at the wrap.
   * - ``uw_slip_bp``, ``uw_slip`` under random ``m_axis_tready``. The
       output FIFOs of all four channels overflow three times, and each
       channel then drops the rest of its frame, for example frame 3 after 210
       of 448 symbols (``make sim BUILD=small TEST=uw_slip_bp SEED=11``).
     - The overflows are legitimate, so the test expects a delivery that its
       own ``m_axis_tready`` pattern does not allow. The random pattern picks
       the level of every run afresh, so runs of the same level follow each
       other. In this run ``m_axis_tready`` is low for more than 64 cycles 216
       times, for up to 182 cycles. From cycle 28,728 to cycle 29,209 it is
       high in 53 of 482 cycles while 122 symbols arrive. The RTL moves a beat
       in each of the 53 cycles, and the other 69 symbols exceed the 64 FIFO
       entries and 4 staging entries whatever the order of service. A model
       of 16-entry FIFOs with round-robin service, fed with the pattern and
       the symbols of this run, cuts the same 12 frames.
   * - ``mix64``, ``counters64`` and ``mixmod64`` (not in continuous
       integration). Every channel agrees with the model, and every channel
       at roll-off 0.20 passes, but the roll-off 0.05 channels exceed the
       symbol error bound of the comparison: in ``mix64`` channels 30, 42 and
       62 have 30, 39 and 19 errors against bounds of 23.3, 31.7 and 3.3, and
       in ``mixmod64`` channels 6, 26, 46 and 54 have 29, 11, 5 and 33 against
       27.2, 5.0, 3.3 and 31.8 (``make sim BUILD=large TEST=mix64 SEED=64``
       and ``make sim BUILD=large TEST=mixmod64 SEED=65``). ``counters64``,
       run once on the RTL before the held commits were merged, read every
       counter as expected and failed on the same channels as ``mix64``.
       ``make ber BUILD=large SCEN=scen/mix64.txt``, at seed 1, fails on
       channel 46 (roll-off 0.05, 31 errors against a bound of 16).
     - The reference model makes 32, 39 and 25 errors on the ``mix64``
       channels and 33, 17, 7 and 33 on the ``mixmod64`` channels, so the loss
       at roll-off 0.05 is the algorithm's at the register values of the
       scenario. The bound carries the 0.5 dB margin of target 2, which is
       stated at roll-off 0.20. The loss comes from the timing loop at its
       default ``BLT`` of 0.005 (see the weakness on roll-off 0.05). With the
       timing loop of the roll-off 0.05 channels at ``BLT`` 0.002, every
       channel but channel 54 passes (``mix64_blt``, see the next row).
       ``mix64`` itself keeps the default loop setting and stays in the list.
   * - ``mix64_blt`` (not in continuous integration). Channel 54 (QPSK at 2.55
       samples per symbol, roll-off 0.05, Es/N0 10 dB) releases frames 14 to
       16, which the model does not release. The model locks at symbol 4,641
       and releases two frames in which every symbol is in error, which was
       not looked into (``make sim BUILD=large TEST=mix64_blt SEED=64``).
     - The two acquisitions part in the frequency loop, from rounding
       differences of the outputs, and not from a fault. Up to symbol 390 the
       on-time outputs of the RTL and the model differ by at most 2.2 LSB,
       and the frequency gap of the two carrier fronts equals ``ACQ.FLL_GAIN``
       times the summed difference of the two discriminators, each taken from
       its own outputs. By symbol 700 the phases lie tens of degrees apart.
       Neither side holds a block for its level before lock. The first large
       output on which the two differ comes at symbol 1,291, and before lock
       the RTL skips 10 timing and 6 carrier updates for large outputs, the
       model 7 and 4. These figures come from a probe of the symbol bus and
       the tracking probe in a run of ``python3 dv/run.py ber --build large
       --scen scen/mix64_blt.txt --seed 64`` and are not made by a make
       target.
   * - ``make ber BUILD=large SCEN=scen/ser_sps28.txt``. Channel 0 (BPSK at
       2.8 samples per symbol, 4.32 dB) releases five frames that match no
       transmitted frame, around output symbols 77,000 and 157,000, misses
       five of the model's frames and loses 2.72 dB. The runs with seeds 2 and
       3 pass.
     - The model loses lock at the same points, so this is the algorithm at
       this seed. In reference-model runs of the same scenario with seeds 4
       to 12, with and without the level hold, BPSK never loses lock, and the
       hold raises its error count by 1.4% in total (27,691 against 27,314
       errors over 4.7 million symbols, ``python3 -m dv.model.gen --scen
       dv/tests/cases/scen/ser_sps28.txt --seed 4`` and the other seeds).
   * - ``make ber BUILD=large SCEN=scen/ser_narrow.txt``. Channel 8 (8PSK at
       7.98 samples per symbol, 16 dB, offset 0.010) releases its first frame
       three frames after the model, and channel 18 (BPSK at 2.8 samples per
       symbol) has 4,663 symbol errors in 306,263 symbols against the
       specification's bound of 4,353.6.
     - The run was made before the acquisition changes and before the
       anti-alias filter was switched in from the code of 2.80, so its 2.8
       channels ran without the filter. It was not run again, and the 2.8
       points are now measured by ``ser_sps28``. Channel 8 is an 8PSK channel
       that locked later than the model in this run.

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
     - The symbol gain alone brings the outputs to ``A_ref``. The AGC bypass
       (gain held at its reset value, applied to a copy of the RTL) makes
       ``level_low`` and ``level_high`` fail on their ``AGC_GAIN`` reads, for
       example 64 read where 246 to 263 is expected, and ``qpsk_sps4``
       passes. No test catches the bypass through the output alone, and
       ``scripts/bypass.py`` still runs only ``qpsk_sps4`` and
       ``qpsk_sps37``.
   * - A 30 dB input step in LOCK costs symbol errors in the two frames around
       the step (102 errors in 11,722 symbols of ``input_step_30db`` against
       about 18 from theory, ``python3 -m dv.model.gen``).
     - The symbol gain and the phase loop see the step before the AGC has
       corrected it, 576 symbols later. The test applies the SER bound only
       outside the 1,024 symbols after each step.
   * - The AGC and the symbol gain are not coordinated after a level step. The
       symbol gain corrects a 30 dB step within about three blocks, and the
       AGC's correction over the next 576 symbols then takes the symbol level
       more than 6 dB below ``A_ref``, so the loops are held a second time, for
       64 to 96 symbols, about 250 symbols after the step (reference model,
       ``input_step_30db`` scenario at seeds 1, 7 and 30).
     - The model kept lock at every seed tried (see the next row), so the
       coordination was left out.
   * - The level hold of the loops was tried on one scenario only. With the
       hold, the reference model keeps LOCK and releases every transmitted
       frame after both steps of the ``input_step_30db`` scenario at seeds 1
       to 60 (a probe script outside the make targets, which runs the
       scenario with the seed replaced). At seed 37 it locks at symbol 3,118,
       before the steps. Without the hold, 9 of the seeds 1 to 12 lost lock
       after the step up and 2 more after the step down, and without the test
       against twice ``A_ref`` every one of the seeds 1 to 12 misses unique
       words after the steps.
     - The scenario is QPSK at 4 samples per symbol and Es/N0 10 dB with the
       default loop gains. The level test at 6 dB lies above the timing
       loop's stable range at ``BLT`` 0.01 (5.0 dB, ``python3 -m
       dv.model.stability``). In the same probe a level test at 4.5 dB released
       one frame that matched no transmitted frame at 1 of the seeds 1 to 40,
       and without the test against twice ``A_ref`` every one of the seeds 1
       to 40 missed unique words after the step up. A timing test that counts
       a large mid output only after a large on-time output lost unique words
       after the steps at 3 of the seeds 1 to 60, so a single large output
       must hold the loops.
   * - The test against twice ``A_ref`` also skips a few loop updates without
       any level step. At 6 dB the timing loop skips 6 to 19 and the carrier
       loop 0 to 4 of about 4,500 on-time outputs per trial (14 target 3
       trials checked in the reference model), and target 3 is missed in one
       set (see the missed targets).
     - The skips fall on noise peaks and not on an unsettled gain. Over the
       nine sets the test meets a median of 12 large outputs per trial (4 to
       21 from the 5th to the 95th percentile), 87% of them mid outputs alone
       and 84% in LOCK. The symbol gain at these outputs lies 0.26 dB above
       its settled value on average and more than 1.5 dB above it at 0.2% of
       them. Of the 22
       trials that lock without the test and miss with it, 17 first differ at
       a skip before lock (3 in symbol-gain blocks 11 and 12, 7 in SEARCH, 7
       in VERIFY) and 5 in LOCK, and 18 lock in time and lose lock later.
       No rule tried keeps the step protection and locks as many trials of
       the nine sets as the model without the test. With the test in the
       tracking gear only, the nine sets lock 884 (97 to 100 per set), but
       the nine further sets lock 875 against 880 with the present rule, and
       a level step before the first unique word in LOCK would meet the level
       hold alone, so that rule was not taken. A test that counts a large mid
       output only after a large on-time output locks 876 and loses the step
       protection (see the row above). At the target 2 point of BPSK (4.32 dB) a
       component passes twice ``A_ref`` on about 1% of the on-time outputs by
       a Gaussian estimate, which was not measured.
       ``ser_short`` passes with the hold, and the full target 2 runs were not
       made again. In a probe that applied the test to the mid output only in
       the tracking gear, -45 dBFS from seed 1 locked 95.
   * - The level hold of the RTL comes from its log2 approximation of the
       block power, the model's from the exact log2.
     - A block power within the approximation error of the 6 dB limit can be
       held in one and not in the other. ``input_step_30db`` passes the
       comparison with the model.
   * - The model used to apply the gain of a new block to the mid output
       ahead of the block's first on-time output, where the RTL keeps the gain
       of the block before, as the mid output's symbol number places it. Since
       the model keeps the old gain there too (``python3
       dv/tests/model_mid_gain.py``), the model figures above that come from
       target 3 trials, the ``input_step_30db`` probes and the counts of
       skipped updates were measured before the change and were not made
       again.
     - At the acquisition step of the symbol gain the Gardner error of the
       first acquired output differed by the whole step, about 7 dB in
       ``mix64_blt`` channel 54, and the timing fronts parted by 0.02
       samples at once. With the change, ``mix64_blt`` channels 38 and 46
       release as many frames in the model as in the RTL (8 and 14, against 10
       and 16 before).
   * - Some tile columns are mostly padding: the timing back's gear row (17
       of 64 bits), the ingress gain row (22 of 64) and gain-update row (24 of
       64), the carrier ring (24-bit entries), the carrier front context's
       second column (26 of 64), the decimator's stage A last column (17 of
       64), the symbol gain's contexts (31 and 29 of 64) and the frame sync's
       hit note (18 of 64).
     - Each of these rows has its own writer or is read and written at other
       stages than its neighbours, and a register-file tile has one write
       port, so they cannot share a row without a write queue.
   * - The configuration rows of the timing front, timing back, frame sync and
       ingress have no forwarding. The carrier back writes its configuration
       row whole with the ``ACQ`` word.
     - The control unit writes a channel's configuration during its apply,
       when every slot of the channel still in the pipeline is of the old
       epoch, or during a held commit into the bank that no slot of the channel
       reads. Bound checkers assert that no live read of the timing back meets
       a write of its bank and that the apply sends the carrier words in
       order. The other units have no such checker for the bank.
   * - The ingress lane rows and the carrier back's mailbox row are built on
       the RAM wrapper with their own held write and forwarding, not on
       ``ipk_ctx_pipe``, and the two modules solve the same problem twice. The
       status mirrors (``ipk_status_mirror``) and the read copies of the
       counter RAMs (``ipk_count_bank``) repeat the context pipe's fresh bits
       and its bypass of a write in the read cycle once more.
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
   * - The comparison with the model can fail on a channel whose timing NCO
       stays near its wrap, as at exactly 2.0 decimated samples per symbol with
       a small rate offset.
     - There, whether a mid output shares a slot with the next on-time output,
       and so whether the timing back updates, turns on a few thousandths of a
       sample, and the floating-point model and the fixed-point RTL can decide
       differently. With the acquisition gains, which stay in use for one frame
       after the lock, the loops can then part by half a decimated sample (see
       ``sps_change`` under Failing tests). ``nco_wrap``, whose channels cross
       the wrap about 40 times each over 86,000 symbols, mostly with the
       tracking gains, stays within a mean LLR difference of 0.22 steps at
       seeds 41, 1 and 2 (``make sim BUILD=large TEST=nco_wrap SEED=1``). No
       other seeds were run.
   * - The delivery check can fail on the last symbol that the model takes
       from a channel's last input beat, when that symbol's on-time output
       falls close to the next decimated sample.
     - Seen in an earlier run of ``sps_change`` at seed 52, where channel 2
       delivered 126 of the model's 127 symbols. The model's last on-time
       output came from the beat in cycle 89,992, 8 cycles before the input
       ends, at ``mu`` 0.92. By then the RTL's and the model's timing loops
       have parted at the NCO wrap (see ``sps_change`` under Failing tests),
       so the two can place that output on different decimated samples. In
       the current run the RTL's last on-time outputs come 0.7 input beats
       earlier than the model's, and channel 2 delivers all 127 symbols. A
       disable cuts the input in the same way.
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
   * - Held commits add about 990 flip-flops to the large build, counted from
       the RTL: pending, bank and ``SPS`` change flags, the session and restart
       bus registers and the pending coefficient set in the control unit
       (about 350), the armed and switch flags and the held switch post of the
       ingress (about 150), the sample count and stage count of the timing
       front's slot (13), notice and
       armed flags and the post in the frame sync (about 190), the second bank
       of ``RRC_SET`` in the matched filter (128), the apply flags of the timing
       front (64), fresh flags of the carrier back's second bank (64) and the
       tag and bank bits of the slot pipelines. The timing front's apply row
       (17 bits per channel) takes one more register-file tile, and the
       control's copy of the applied ``SPS`` and the ingress's bank 1 row take
       two more (``make elab`` counts 111 in the large build).
     - The budget of 20,000 was already exceeded. ``make synth`` counts the
       whole block (see the missed targets).
   * - While the samples clip, as after a level step up, the RTL and the model
       compute different samples. The carrier front saturates its output to
       12 bits, where the model keeps the full magnitude of the rotated sample,
       and the model does not saturate the interpolator output.
     - The specification states the saturation of the interpolator but not
       the output range of the carrier front.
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
   * - At roll-off 0.05 the timing loop at its default ``BLT`` of 0.005
       costs 0.36 to 0.51 dB of Es/N0 on QPSK at 3.62 and 2.00 samples per
       symbol and 8.2 to 10 dB, against 0.09 to 0.11 dB at roll-off 0.20.
       The 33-tap matched filter's own floor at roll-off 0.05 is 0.05 to 0.16
       dB at the SER 1e-2 points (``python3 scripts/isi_floor.py``).
     - The Gardner detector's slope at roll-off 0.05 is 0.136 against 0.622 at
       0.20 (``python3 scripts/gardner_rolloff.py``), and ``TLOOP`` is computed
       from one slope for every roll-off, so the loop runs with 32 degrees of
       phase margin and much self-noise. The rate limit is not the cause. In
       reference-model probes outside the make targets, 200,000 symbols per
       point, a timing ``BLT`` of 0.002 brings the loss to 0.25 to 0.39 dB.
       Software should set a narrower timing loop for roll-off 0.05.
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
       counter wrap, reads across a carry of any counter other than
       ``IN_DISCARDED``, an event of ``CH_IRQ_STATUS`` in the cycle of a write
       of 1 to its bit, and ``irq`` within three cycles of a channel event.
     - The counter reads of ``counters8`` and ``irq`` run with the output never
       backing up. ``DROP_SYMBOLS`` is not checked on a restarted channel,
       because the number of symbols that a restart flushes depends on the
       RTL's timing. The cycle of a channel event cannot be seen at the ports,
       so only ``DISCARD`` and ``REFUSED``, whose cause is a port cycle, are
       timed and raced against a clearing write.
   * - The ``FREQ`` bound of the comparison with the model, 1.3 / ``UW_LEN``
       cycles per symbol (0.0203 with a 64-symbol unique word), is about eight
       times the largest difference seen. It catches a wrong sign or scale or
       a value stuck at 0, but a register that held ``f_off + I`` instead of
       ``I`` would pass, because ``f_off`` stays below the bound.
     - The specification leaves the split of the frequency between ``f_off``
       and ``I`` to the step taken in VERIFY, so no tighter bound holds. In
       ``make sim BUILD=small TEST=status_run SEED=6``, ``make sim
       BUILD=small TEST=status_run_seed5 SEED=5`` and ``make sim BUILD=small
       TEST=status_run SEED=7`` the difference from the model is constant
       within each session, from 0.00004 to 0.00244 cycles per symbol, and
       moves by less than 0.000002 between the reads of a session (compared
       by a probe outside the make targets). A check of that change would be
       much tighter, but it needs the first read of the RTL as its reference,
       which the testbench's read expectations cannot take.
   * - ``RESTART_BUSY`` is read after an enable rise and a restart only.
     - No test reads it after a commit in SEARCH or after the beat ``s_A`` of
       a commit that changes ``SPS``, which is not built yet.
   * - The ``--stall`` and ``--drop-counts`` checks of ``dv.model.check``
       still count the model's frames from the RTL's first frame of the run,
       not of each session.
     - A later session whose first frame comes after the model's would be
       counted as a drop there and fail the test, so no loss is hidden. No
       listed test has shown it.
   * - The first table of ``make ber`` prints each channel's Es/N0 of its
       ``ch`` line and the model's SER and loss over every released symbol.
       For the stepped target 2 channels these figures mix both Es/N0 values.
     - The target 2 table below it counts only the frames at the point.
   * - The rms phase and timing errors of target 4 are deviations about their
       circular mean, so a constant bias of the sampling instant or of the
       carrier phase does not count against the target.
     - The target 4 table of ``make ber`` prints the RTL's mean errors beside
       the rms figures (0.04% to 0.13% of a symbol and below 0.04 degrees in
       the three tracking runs), but no limit is set on them.
   * - The tracking probe takes ``mu`` from the interpolator's inputs and the
       carrier phase from the derotators' angle inputs, and lines them up with
       the slot outputs of the two fronts by fixed delays of 3 and 5 cycles.
     - A change of either pipeline depth pairs each symbol with the values of
       another slot. The probe checks only the symbol numbers and epochs on the
       slot buses. Such a change shows as a large rms difference from the model
       in the target 4 table, which is printed but not judged.
   * - The probe measures only the first session of each channel, as the
       model's figures do, and writes one line per on-time symbol of every
       channel for every ``make ber`` run.
     - The target 2 scenarios have not been run with the probe, so the size
       of their traces and the time taken to read them are not known.
   * - The short target 2 test (``ser_short``) cannot tell a loss of 0.5 dB
       from one somewhat above it (see the test plan, Error rate against
       theory).
     - 20,000 symbols per point are too few. The full runs take more than an
       hour each and run outside continuous integration.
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
   * - After a held commit that changes ``SPS``, the timing back computes the
       intervals of symbols ``A`` to the switch beat from the committed
       ``SPS``, while the old session still runs with the old one. Its
       on-time outputs from ``A + 16`` on are placed with that interval.
     - The timing back takes its nominal interval from the bank that the slot
       carries, and the slots switch banks at symbol ``A``. These symbols
       belong to the frame that starts at ``A``, which the session at the
       switch beat cuts, and ``sps_change`` (5.0 against 3.0 samples per
       symbol) still passes on channel 0. A change of ``SPS`` from the
       nominal interval of the slot's session, not its bank, is not built.
   * - The ingress holds a switch post for one cycle when a configuration word
       or a read of the post's channel meets it on the bank 1 row, and has
       room for one post only.
     - Posts of different channels in eight consecutive cycles, one of them
       meeting a configuration word, would lose one. Each post needs a held
       commit, so this is not expected. The ingress switch checker asserts
       that no post is lost.
   * - A session at a switch beat is not entered in the table of recent
       restarts when the table is full, and the 256-cycle rule then does not
       guard it (design review row R9).
     - The table holds 16 entries and APB restarts come at least 17 cycles
       apart, so it is full only when 16 restarts fall within 256 cycles.
       Nothing asserts it.
   * - Sessions at switch beats take the restart bus ahead of an APB restart,
       so sessions in consecutive cycles delay the restart pulse of another
       channel by one cycle each (design review row R8).
     - With 16 or more such sessions in a row the pulse would reach the units
       after the first beat of the restarted channel's new session. The
       control checker fails any simulation where the pulse comes later than
       two cycles after the apply. No test drives sessions in consecutive
       cycles.
   * - The switch checker of the ingress compares the switch beat with the
       beat that the timing front posted, not with a beat it computes itself.
     - A wrong post is caught only by the output comparison. A switch beat
       two beats early, planted by hand and removed again, failed the
       isolation check of ``commit_sps``.
   * - The unit tests of the ingress and the timing front drive no held
       commit, so the switch post, the bank 1 row and the session at the
       switch beat are tested in the top-level tests only.
     - The control unit test drives the switch and session reports by hand.
       ``commit_sps``, ``commit_uw``, ``commit_pending`` and ``commit_lock``
       run the whole path.
   * - The port delays of a unit layout are given against the ideal clock,
       so the hold repair pads every input path by the unit's whole clock
       insertion delay. The output unit needed 3,396 hold buffers at clock
       tree synthesis, a quarter of its 13,703 instances, and stopped with
       RSZ-0060 under the flow's default buffer budget.
     - In the assembled block the neighbour's register sits on the same
       clock tree, so these buffers are not needed there. Modelling the
       neighbour's insertion delay would ease the hold constraint of the
       ports, which has not been decided, so the repair budget was raised
       instead.
   * - The raised repair budget replaces the flow's ``repair_timing_helper``
       procedure from a hook script.
     - The flow has no setting for ``-max_buffer_percent``. A new flow
       version that renames the procedure makes the hook fail.
   * - Each unit layout meets its port budget of a quarter period on each
       side, but no run times the paths between units as they will be
       assembled.
     - A port path that spends more than its quarter on both sides passes
       both unit layouts. Not every unit output comes straight from a
       register. The partial sums from ``ipk_rrc_filter`` to
       ``ipk_symbol_gain``, for example, pass two adder levels.
