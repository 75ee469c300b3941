============
Known issues
============

Each entry is a missed target, a feature not yet built, a failing test or a
weakness, with its reason. A release has all its features and no known data
corruption or hang, so this block is not yet a release.

Features not yet built
======================

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A layout of every unit but the demapper, the output unit, the
       decimator, the timing back, the timing front, the ingress, ``rrc_fold``,
       ``rrc_rail`` and ``frame_sync_pairs``. The control, carrier front,
       carrier back and two parts of the frame sync (``frame_sync_core`` and
       ``frame_sync_eval``) have not been laid out, and the symbol gain has no
       clean layout. A run of ``rrc_filter`` before
       its split was stopped in placement, because it synthesized to 64,467
       cells.
     - A layout of 26,000 to 57,000 cells takes two to three hours on the
       shared machine, and only two fit in its memory at once. The control's
       first run, with a halo of 2 um around its 19 tiles, failed in clock
       tree synthesis, where four clock buffers found no legal site. The
       second, with the 5 um now in ``syn/config.mk``, passed clock tree
       synthesis and global routing, and was stopped by the machine's
       out-of-memory handler at 13.8 GB in the third iteration of detailed
       routing (1,951 violations left after the second), while another
       layout ran beside it. The frame sync
       parts synthesize to 32,559, 23,529 and 33,987 cells (see the README,
       Layout), and ``rrc_fold`` grew from 17,715 cells after synthesis to
       30,066 after layout, so the core and the evaluation can come out near
       the 40,000 cells that one run can take.

Missed targets
==============

.. list-table::
   :header-rows: 1

   * - Target and best figure
     - Reason
   * - A locked channel at the target 3 conditions must not slip: at most 1
       of 100 trials slips and none loses lock within 20 frames after lock.
       The RTL meets this in its three acceptance sets (0, 1 and 0 slipping
       trials, none losing lock, see the README). The reference model misses
       it in the acceptance set at -20 dBFS (2 slipping, 1 losing lock,
       ``python3 -m dv.model.acq --trials 100 --seed 448001``) and in ten of
       its 15 older sets, for example 2 slipping and 2 losing lock from seed 1
       (``python3 -m dv.model.acq --trials 100 --seed 1``). Without the
       carrier handover the model had 36 slipping trials there.
     - The slipping trials are wrong turns of the refinement (about ``1 /
       FRAME_LEN`` left, 3 of 297 refinements against 0.52% in the symbol-level
       budget), each caught after one slip and a restart, with two to seven
       frames released rotated. In the one traced loss of lock (seed 48) the
       timing loop's integrator sits at 2,000 to 8,000 ppm after its switch to
       tracking gains and the frame drifts by 8 symbols, as it also does in
       the model without the handover. Two design attempts at the handover
       have been made, and this is the best figure.
   * - A locked channel must not slip also outside the refinement limits of
       the carrier handover. In the reference model with the handover, QPSK
       at 6 dB with ``UW_LEN`` 32 and ``FRAME_LEN`` 512 slips after lock in
       32 of 100 trials (``python3 -m dv.model.acq --trials 100 --seed 1
       --frame 512``).
     - Outside the limits the handover is direct, and the error left by the
       first unique word lies beyond the pull-in range of the phase loop in
       74% of sessions at ``UW_LEN`` 32 (``python3 scripts/refine_budget.py``).
       A refinement over a shorter baseline than a frame is not designed.
   * - Target 3, 95 of 100 trials locked within 3,000 symbols, is met with a
       small margin. The RTL locks 100, 99 and 98 of 100 in its acceptance
       sets at -20, -45 and -3 dBFS, and the reference model with the carrier
       handover 97, 99 and 99, and 96 to 100 in its 15 older sets. The three
       sets of the model from seeds 5001 to 5201, one of which locked 93
       before the handover, were not run again.
     - The late trials lock between symbols 3,350 and 3,861, one or two
       frames after the deadline. Their causes were not traced.
   * - Target 2 for BPSK, with margin for one measurement of 200,000
       symbols. With the default settings on RTL 5c4bfa3, BPSK loses 0.51 and
       0.53 dB at 2.0 samples per symbol at seeds 1 and 2 (``make ber
       BUILD=large SCEN=scen/ser_bpsk20.txt``, channel 0). At 2.8 and seed 1
       it slips in timing, loses lock and misses with 1.15 dB over 146,496
       symbols, fewer than a point needs (``make ber BUILD=large
       SCEN=scen/ser_sps28.txt``), and seeds 2 and 3 give 0.46 and 0.49 dB. The runs of all 24 points
       pass, with BPSK at 0.44 to 0.48 dB (``make ber BUILD=large
       SCEN=scen/ser_wide.txt`` and ``ser_narrow.txt``), which is inside the
       target by less than two standard deviations of the error count of one
       point (about 0.05 dB).
     - Two costs of the default settings add up. The reference model loses
       the same, so neither comes from the fixed point. At the default timing
       ``BLT`` of 0.005 the rms timing error is 6.1% of a symbol for BPSK at
       4.32 dB (``ser_bpsk20.txt``), against 3.6% for QPSK at 8.22 dB
       (``ser_llr28.txt``). This jitter costs BPSK about 0.18 dB, and at 2.8
       samples per symbol it lets the timing loop slip by a symbol, which
       withholds frames or ends the lock. At ``BLT`` 0.002 the error is 3.4%,
       and the BPSK channels at that ``BLT`` in ``ser_bpsk28.txt`` do not
       slip. The second cost is the output step of 2 nats at the default
       ``LLR_SHIFT`` of 3. An LLR below 1 nat in magnitude is output as 0,
       which the count takes as bit 0, so the symbols nearest the decision
       boundary are decided at random. This costs 0.19 dB for BPSK at 2.0 and
       0.14 and 0.17 dB for QPSK and 8PSK at 2.8 (``make ber BUILD=large
       SCEN=scen/ser_llr28.txt``). Both remedies together bring BPSK to 0.14
       and 0.11 dB at 2.0 and to 0.12 and 0.07 dB at 2.8 at seeds 1 and 2
       (``ser_bpsk20.txt`` and ``ser_bpsk28.txt``, and ``python3 dv/run.py ber
       --build large --scen scen/ser_bpsk20.txt --seed 2``). Each changes a
       default: a timing ``BLT`` of 0.002 for BPSK in the loop gain rule, and
       ``LLR_SHIFT`` 0 at the points or a demapper that outputs +1 or -1
       instead of 0 for an LLR that is not zero. Neither has been made.
   * - Flip-flop budget of 20,000 for the large build. 24,884 after synthesis
       (``make synth``).
     - The coefficient sets, the matched filter's pipeline and the frame
       sync's unique-word evaluation hold most of them.
   * - Cell count of about 55,000 and 70 register-file tiles expected by the
       architecture. 368,721 cells and 112 tiles (``make synth``).
     - The multipliers are not yet shared or narrowed.
   * - A clean layout of the symbol gain. Best figure: every net routed, no
       router violation, setup met at both corners, and hold missed at the
       fast corner by 1.0 ps on one path (``make pnr UNIT=symbol_gain`` at a
       core utilization of 25% and a hold repair margin of 30 ps, the settings
       now in ``syn/config.mk``).
     - At 40% global routing overflowed (GRT-0116, total overflow 1,654). At
       25% with the margin of 20 ps hold was missed by 8.6 ps (total -73.9
       ps), and with 50 ps the repair ran out of buffers in clock tree
       synthesis (RSZ-0060). The repair works on estimated wires, and the
       extracted wires of the final report leave the path short. A raised
       buffer budget with a larger margin, or a hold fix on the routed design,
       was not tried.
   * - Timing at 333 MHz after layout. The demapper, the output unit, the
       decimator, the timing back, the timing front, the ingress,
       ``rrc_fold``, ``rrc_rail`` and ``frame_sync_pairs`` meet it at both
       corners (``make pnr UNIT=<unit>`` for each). No other unit has been
       laid out, and the new frame sync paths of the carrier handover and the
       frame-position move have been through the flow's synthesis step of the
       frame sync parts only.
     - See the features not yet built.

Failing tests
=============

Each test of ``dv/tests/tests.py`` in this table carries a known-issue mark
that lists exactly the failures given here, and is judged as the test plan
describes under Known-issue marks. The ``make ber`` and target 3 runs in the
table are not in the test list.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``mixmod64`` (not in continuous integration, ``make sim BUILD=large
       TEST=mixmod64 SEED=65``) fails the error bound on three of the four
       roll-off 0.05 8PSK channels at 18 dB: channel 14 with 5 symbol errors
       in 3,035 against a bound of 4.3, channel 26 with 10 in 4,797 against
       4.7 and channel 50 with 9 in 4,634 against 4.7. Every other check
       passes.
     - The model makes 6, 8 and 9 errors on the same frames, so it exceeds
       the bound on all three, and this is the algorithm at
       the default timing ``BLT`` of 0.002 below roll-off 0.20. On these
       channels the RTL's on-time instants differ from the model's by 0.6% to
       3.7% of a symbol rms (the same scenario with the tracking probe,
       ``python3 dv/run.py ber --build large --scen scen/mixmod64.txt --seed
       65``), against about 0.04% on the other 8PSK channels, so the two count
       errors over slightly different sampling.
   * - ``acq_8psk_reset_seed9`` (not in continuous integration, ``make sim
       BUILD=large TEST=acq_8psk_reset_seed9 SEED=9``) fails on channel 15
       (8PSK, Es/N0 13 dB, roll-off 0.35, 2.24 samples per symbol). Its frame
       at output symbol 1536 matches no transmitted frame (best 0.64), which
       gives 132 symbol errors in 2,234 against a bound of 71.9. The model
       releases the same frame (134 symbol errors over the channel), and
       every other check passes.
     - The specification's jump test at the unique word. Over the last
       quarter of the word ending at symbol 2953 the noise turns the quarter
       by 14.15 degrees, just over the 14.04 of 8PSK, and keeps 0.80 of the
       amplitude, so a jump at ``J`` = 3 is counted without a slip. ``A`` and
       ``sigma2`` then come from that quarter alone, and ``sigma2`` comes out
       4.9 times that of the whole word. The LLR scale falls about 8.6 times,
       and 70 of the frame's 288 LLRs round to 0. Neither the carrier phase
       nor the timing of the RTL parts from the model's. In the model runs
       of seeds 8 to 16 of the same scenario, about 0.25% of the unique words
       in LOCK give a noise jump, and only this one releases a frame that
       matches no transmitted frame. Taking ``A`` and ``sigma2`` from the
       whole word with the jump taken out would avoid it, and is not made.
   * - ``handover_step_frame`` (``make sim BUILD=small TEST=handover_step_frame
       SEED=30``) fails one check, its read of ``UW_MISSES`` on channel 2,
       which reads 1 where the model counts 2. Every other read passes, and
       every channel passes the comparison with the model and the delivery,
       slip, frame-bound and lock checks, with all 17,604 symbols of the model
       delivered.
     - After the step the model of channel 2 enters Wait at symbol 1289.
       Both timing loops then drift by one symbol, the model's faster: their
       sampling instants lie 0.1 of a symbol apart from symbol 1489 and up to
       0.35 apart near symbol 1700. At the unique word ending at symbol 1545
       the model samples 0.63 of a symbol late and misses it, while the RTL
       samples 0.47 late and finds it. Both miss the word ending at symbol
       1801, and both release the same frames. A run with extra reads of
       ``UW_MISSES``, outside the make targets, reads 0 after the word ending
       at symbol 1545 and 1 after the one ending at 1801. Which loop follows
       the specification after the step was not decided.
   * - ``handover_step_word`` (``make sim BUILD=small TEST=handover_step_word
       SEED=30``) fails its read of ``UW_MISSES`` on channel 1, which reads 0
       where the model counts 3, and two rules of the comparison of channel 1.
       The RTL releases frames 9 to 12, which the model withholds, so its
       first frame lies four frames ahead of the model's frame 13, and frames
       9 and 10 lie beyond the two frames that the comparison allows ahead of
       it. Every other read passes, channels 0, 2 and 3 pass every check, and
       all 15,812 symbols of the model are delivered.
     - After the step the model's sampling instant of channel 1 drifts by
       three symbols between symbols 1400 and 2200. The model misses the
       unique words ending at symbols 1549, 1804 and 2315 and moves the frame
       timing after each. The RTL's instant stays within 0.42 of a symbol of
       the transmitted symbol centres, the two lie more than 0.1 of a symbol
       apart from symbol 1439 on, and the RTL finds every unique word
       (``UW_MISSES`` reads 0 after each of them in a run with extra reads,
       outside the make targets). Its refinement ends four frames before the
       model's. The cause of the model's drift was not traced.
   * - ``status_sps2`` (not in continuous integration, ``make sim
       BUILD=small TEST=status_sps2 SEED=2``) fails four of its 253 ``NOISE``
       reads, each about twice the model's ``sigma2``: 12 against 7.1 (bound
       5 to 9) for the unique word ending at symbol 1047 and 13 against 5.5
       (4 to 7) at 1175 in the first session, and 16 against 7.2 (5 to 9) at
       8675 and 14 against 7.1 (5 to 9) at 11235 in the second. Every other
       read and check passes. At seed 1 every read passes.
     - The check, not the RTL, departs from the specification at these reads.
       During each of the four words the RTL's timing NCO crosses its wrap
       (``mu`` of its on-time outputs passes between near 1 and near 0 seven
       to nine times) at a ratio of 2.0 after decimation, and the
       specification exempts such words from the bound. The check
       (``dv/model/noise_reads.py``) still exempts only a word over which the
       instants of the RTL and the model part by more than 0.1 of a symbol,
       and over these four they part by at most 0.057, 0.046, 0.047 and 0.031.
       At roll-off 0.20 a timing error of 0.02 to 0.036 of a symbol adds
       intersymbol interference of about 4 to 13 units, as much as the noise
       at Es/N0 28 dB, which accounts for the difference. Counted from the
       run's ``track.txt`` outside the make targets, 26 of the 253 words hold
       a crossing and 22 of them read within bound, and so do all the other
       227, the nearest of which starts 38 symbols after a crossing. The check is
       to follow the specification, with the crossings taken from the
       tracking probe's ``mu``.
   * - ``make ber BUILD=large SCEN=scen/ser_sps28.txt`` (seed 1) fails its
       comparison on channel 0 (BPSK, 4.32 dB). One released frame, frame 356,
       matches no transmitted frame (2,615 errors against a frame bound of
       2,200.1), and the point misses target 2 as listed above.
     - The timing loop slips by one symbol inside the payload of that frame,
       which is released shifted from the slip on (see the weaknesses). The
       frames after the missed unique words are withheld.
   * - ``make ber BUILD=large SCEN=scen/ser_bpsk28.txt`` fails on channels 0
       and 2, the two at the default timing ``BLT``. Both release frame 356
       shifted by a symbol, channel 0 lacks 6 frames of the model and has
       3,790 errors against a bound of 3,457.7, and both miss target 2 with
       2.04 and 1.80 dB. ``make ber BUILD=large SCEN=scen/ser_bpsk20.txt``
       passes its comparison and fails on the target 2 point of channel 0
       (0.51 dB).
     - The channels of ``ser_bpsk28.txt`` run the BPSK waveform of
       ``ser_sps28.txt``, and the two at the default timing ``BLT`` slip in
       timing as it does. Channel 0 of each scenario runs the default
       settings, which miss target 2 for BPSK as listed above.
   * - The six target 3 acceptance runs on the RTL (``python3 dv/run.py ber
       --build large --scen scen/acq50_mid.txt --seed 448001`` and the five
       others of the README) and ``make ber BUILD=large SCEN=scen/acq50.txt``
       fail their comparison with the model, with and without the rule for
       acquisitions that part. On 3 to 5 channels per run the RTL and the
       model lock at different symbols (448001 channel 9 at 2,576 against
       789), on two channels the same lock gives a different first released
       frame or a frame withheld by one side only (448001 channel 14, 448201
       channel 27), the RTL locks much later than the model on two channels
       (448151 channel 19 at 3,602 against 2,066, 448201 channel 4 at 3,350
       against 2,070), and 12 channels end with a stub of about 7 symbols that
       the input's end cuts off. On 448251 channel 14 the model takes a wrong
       turn and releases 20 rotated frames, where the RTL tracks cleanly.
     - Not analysed. The acquisitions of the RTL and the model part on noise
       near the search threshold, which the parted-acquisition rule allows
       for, but its lock estimate and its frame rules do not cover every case
       above. The checker has no rule for a frame cut by the end of the
       input.

Weaknesses
==========

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - An 8PSK channel at Es/N0 13 dB, the SER 1e-2 point, with ``ACQ`` at
       its reset value and a carrier offset near 0.05 cycles per symbol can
       still settle at the frequency loop's false point and stay in SEARCH.
       ``python3 -m dv.model.acq --mod 8psk --esn0 13 --sps 3.744 --rolloff
       0.35 --sto 1.6 --frame 128 --uw 32 --cfo-max 0.04999 --trials 2 --seed
       400957 --fll-loop 0.0155 --limit 4000`` misses its first trial, which
       locks with ``--fll-start 0``. In a study of the model by a script
       outside the repository (offsets of 0.04 to 0.05 of either sign, 2 to 4
       samples per symbol, roll-off 0.20 and 0.35, 1,000 trials), 1 trial at
       13 dB never locked by symbol 4,000, against 18 without the late start
       of the 8PSK loop. At 16 and 25 dB none of 1,000 was lost, and at
       offsets of 0.045 to 0.055 one was (offset 0.0536), against 39.
     - The late start removes the walk of the loop while the timing loop
       settles, but not its random walk in noise at twice the 8PSK design
       gain. At the design gain none of 1,000 trials at 13 dB was lost. The
       reset ``FLL_GAIN`` gives 8PSK a ``K_f Kd`` of 2^-6, twice the 2^-7 of
       the design gain. Halving the 8PSK discriminator would give
       8PSK its design gain at reset, and is not made.
   * - The late start of the 8PSK frequency loop delays 8PSK acquisition.
       ``python3 -m dv.model.acq --mod 8psk --esn0 16 --frame 128 --uw 32
       --cfo-max 0.04 --trials 100 --fll-loop 0.0155 --jobs 2`` locks at a
       median symbol of 802 (90th percentile 943, latest 1,187), and at 547
       (803, 1,059) with ``--fll-start 0``.
     - No target states an 8PSK acquisition time. Trials at offsets below
       about 0.02 cycles per symbol locked as early as before in the review's
       study of the model.
   * - No test can see a stale read of the start bit of the 8PSK frequency
       loop, which the carrier back keeps in its mode context and reads
       through the forwarding.
     - The bit is set at symbol 600, where the symbol number opens the loop
       anyway, and a stale read would show only from symbol 32,768 on, long
       after every read returns the set bit.
   * - The context pipe unit test runs the pipe at a list of widths that no
       longer matches those the units instantiate. Widths 18, 23, 41, 64, 128
       and 233 with forwarding are missing from it, and it holds 2, 22, 39,
       44 and 223, which no unit uses.
     - The list was not kept up with the units' contexts. Every unit uses
       the same module with the width as a parameter.
   * - The hold of +-4 slows the 8PSK frequency loop at low Es/N0, because it
       clips much of the discriminator's mean there. ``python3 -m dv.model.acq
       --mod 8psk --esn0 13 --cfo-max 0.055 --trials 2 --seed 63415``, at the
       FLL gain of the register helper, locks its second trial at symbol
       3,107, after the trial's bound of 3,000.
     - No target states an 8PSK acquisition range or time. At Es/N0 10 dB
       the model misses pull-ins at offsets up to 0.05 with and without the
       late start, at both gains.
   * - After a loss of lock during a fade, the frequency loop starts again at
       once, while the fade lasts, and the channel can stay in SEARCH. In a
       study of the model by a script outside the repository (Es/N0 of -10 dB
       from symbol 2,500, offsets of 0.04 to 0.05), 59 of 293 8PSK trials
       never locked again after a fade of 600 symbols, 153 of 300 after 1,200
       symbols, and 32 of 60 QPSK trials after 1,200 symbols. About a third
       of them ended at the frequency loop's false point and the rest with
       the timing loop held at its step limit.
     - Hang of the channel, not caused by the late start. Not analysed
       further. The specification has no rule that takes a channel out of
       SEARCH.
   * - A step of the input level from -20 to -45 dBFS at symbol 400, right
       after the acquired mark, can leave the timing loop at its step limit
       of +1/32 for good. In the same study, 144 of 400 8PSK trials and 19 of
       60 QPSK trials never locked, 13 of 60 8PSK trials with the step at
       symbol 200, 5 of 60 at symbol 700 and none at 1,500.
     - Hang of the channel, not caused by the late start, and at odds with
       the specification's statement that the symbol gain's rules keep the
       loops within their stable range after a step of the input level. Not
       analysed further.
   * - A committed change of ``MODE.MOD`` that takes effect while the carrier
       is in frequency mode crosses the RTL's first power under the new
       ``M`` with the previous one stored under the old ``M``, where the
       model recomputes both under the new ``M``.
     - Found by reading, not simulated. It affects one discriminator output,
       which the hold limits.
   * - The checker lists only the model frames that match a transmitted
       frame, so a model frame that matches none is not reported.
     - A run that shows such a frame in the RTL needs ``meta.json``
       (``model_unaligned``) to tell whether the model released it too.
   * - The drop check of ``dv/model/check.py`` takes an overflow as certain
       when more than 17 symbols of a channel reach the stalled output, and
       ``dv/model/cuts.py`` models the output as 16-entry FIFOs with no queue.
       The specification gives each channel up to four more beats in the
       arbiter's queue.
     - The checks were written before the queue was specified, and were not
       changed with it. With the queue left out they can expect a drop that a
       correct RTL does not make.
   * - The waveform generator applies a change of ``uw``, ``rolloff`` or
       ``frame`` to the whole frame at which it takes effect, unique word
       included, where the specification (Scenario files) keeps the old unique
       word in that frame.
     - No scenario changes these fields on an ``at`` line. A modulation change
       is not affected, because the unique word is the same in every
       modulation.
   * - The comparison with the model accepts the last frame of a session that
       a restart, commit or reset ends as short or missing, however early the
       model released it.
     - A restart flushes the symbols still in the pipeline, and the
       comparison does not model the pipeline delay. ``--drop-counts`` takes
       a bound of that delay from the run.
   * - The target 4 window of ``make ber`` starts two frames after lock, which
       with the carrier handover still holds its last frame. The rms phase
       error of ``track_bpsk`` rises from 0.28 to 2.05 degrees in that window.
     - The window was not moved to the entry into phase tracking. The figures
       of three frames after lock come from a scratch measurement.
   * - ``make ber`` does not count slips and losses of lock after lock, and
       ``python3 -m dv.model.acq_rtl`` counts only slips that flag a released
       frame.
     - A slip counted while the handover withholds frames shows only in
       ``SLIPS``, which the acceptance runs read in a second run of each
       stimulus outside the make targets.
   * - The top-level check allows the RTL two frames more than the model at
       the start of a session, so an RTL that releases up to two frames that
       the carrier handover withholds passes the comparison. With the RTL
       before the handover, ``uw_slip`` passes against the model with the
       handover while releasing 12 frames where the model releases 10.
     - The slack covers two acquisitions that lock a frame apart. The rule
       for parted acquisitions now covers that case, but the slack was not
       tightened.
   * - A QPSK channel at 2.00 samples per symbol, +200 ppm, offset +0.002,
       Es/N0 12 dB, unique word 32 and frame 128 slipped at every unique word
       in the reference model (scenario of ``input_spacing``, seed 91,
       channel 21, before its offset was changed).
     - Found while a test was written and not analysed. The RTL was not run
       on it.
   * - The model released two frames of ``mix64_blt`` channel 54 in which
       most symbols are in error.
     - A timing slip of one symbol in LOCK, as in ``ser_sps28`` at seed 1. The
       frames carry the payload shifted by one symbol. The reference model of
       this release does not repeat it at seed 64: channel 54 locks at symbol
       2599, misses no unique word and every released frame aligns.
   * - The frame in whose payload a timing slip falls is released with its
       payload shifted by one symbol from the slip on, and nothing at the
       output marks it. So is the frame after a unique word that the slip
       enters late enough for the word to be found with no jump, or with a
       jump whose quarters keep three quarters of the amplitude. With a 64-symbol word this
       holds for a slip anywhere in the second half of the word, and every
       payload symbol of that frame is then wrong.
     - The slip shows only at the next unique word, when that frame has left.
       Withholding it would need a buffer of one frame per channel.
   * - A move of the frame timing is counted only as the miss that it
       follows, so firmware cannot tell a recovered timing slip from a
       miss caused by noise.
     - No counter or event was added for it. The withheld frame shows at the
       output.
   * - The shift test uses the search threshold at up to two symbols either
       side of the expected end, and only for unique words of 32 symbols or
       more. A net timing slip of more than two symbols between two unique
       words, or any slip with a shorter word, is not recovered and ends in a
       loss of lock, as before.
     - For BPSK the quadrature hard decisions are noise, which narrows the
       margin of the test at the wrong offsets. A pattern that correlates
       strongly one or two symbols off its position can move the frame timing
       at a miss that no slip caused, and the next unique word moves it back.
   * - The shift test and jump confirmation add paths from the context reads
       of the state and estimate rows to their writes that have not been
       timed.
     - ``make synth`` has not been run since the shift test was added, and
       the frame sync parts have not been laid out.
   * - Two signals between the frame sync parts leave ``frame_sync_eval``
       through logic instead of a register: the noise estimate (floor and
       limit after the squared amplitude) and the VERIFY phase (an adder). The
       frame sync ports ``noise_value`` and ``noise_valid`` to the control
       unit leave through logic as well, as they did before the split. The
       SDC times every unit port as facing a register stage, so the layout of
       each part checks its own side of these paths but not the whole path.
     - A register at these outputs would move the estimates by a cycle
       against the release stage. The core writes the noise estimate into its
       estimate row and passes it on to ``noise_value``, and takes the VERIFY
       phase into the phase step register, each with little logic of its own.
   * - Branch coverage is 94.9% of the arms of ``rtl/``. The handover stage
       machine has 65.7% of its 35 arms hit, the frame sync's CORDIC 53.8% of
       13 and the frame ROM of the refinement 89.9% of 129 (``make
       coverage``).
     - Each ROM entry counts as an arm, and the tests run few frame lengths.
       The handover's restart and Wait paths are reached by the unit test and
       by few top-level tests.
   * - ``rtl/ipk_demod.v`` holds 645 lines of logic, past the house limit of
       about 600.
     - It is the top level and holds only the unit instances and the wiring
       between them.
   * - A true cycle slip part-way through the last quarter of the unique word
       can fail the amplitude test of a jump. Its frame is then withheld and
       the slip is counted and flagged one frame late.
     - The test compares the quarters after the jump with three quarters of
       the last amplitude, and a partly turned last quarter loses magnitude (a
       BPSK slip in its middle cancels it).
   * - A move waits while a held commit waits for an apply symbol a frame
       ahead, so a slip at that unique word costs one more frame, or a loss of
       lock at ``MISS_LIMIT`` 2.
     - The apply symbol was placed from the old frame timing and was already
       posted to the timing front. The ``frame_sync`` unit test covers the
       case.
   * - No top-level test holds a move back behind a held commit whose apply
       symbol is still ahead at ``E + 2`` (``A = E + FRAME_LEN + 1``).
     - ``timing_slip_commit`` places its commit so that it applies at
       ``E + 1``, which does not hold the move back. Only the ``frame_sync``
       unit test covers the held case.
   * - The top-level tests were not all rerun with the timing slip rule and
       the carrier handover together.
     - ``uw_slip``, ``uw_slip_bp``, ``irq``, ``commit_uw``, ``commit_sps``,
       ``8psk_phases_small``, ``timing_slip``, ``timing_slip_commit``,
       ``handover_dip`` and ``iso8`` on the small build and ``qpsk_sps4``,
       ``mod_change``, ``input_step_30db`` and ``restart_bp`` on the large
       build pass at their default seeds. ``handover_step_frame`` and
       ``handover_step_word`` fail as listed above.
   * - ``timing_slip`` moves a frame start only at the end of a frame, so no
       released frame holds the shift inside its payload.
     - A timing slip inside a payload shifts the rest of that frame, which is
       released before any unique word can show the slip. No rule can
       withhold it, and a test of it would always fail.
   * - A QPSK channel at Es/N0 10 dB, carrier offset +0.031, 200 ppm,
       ``UW_LEN`` 32 and ``FRAME_LEN`` 256 slips three times within five
       frames of its lock with no event in the reference model (scenario of
       ``handover_dip`` with channel 0 at +0.031, seed 30). These are the
       input level conditions of the specification.
     - Found while the handover tests were placed, which use +0.028 on that
       channel instead. The RTL was not run on it.
   * - A 30 dB level step in the first frames after the lock can make the
       timing loop slip (``handover_step_frame`` channel 2 by one symbol in
       the RTL and the model, ``handover_step_word`` channel 1 by three
       symbols in the model only).
     - In the model of ``handover_step_frame`` channel 2 the sampling instant
       moves by about 0.0015 of a symbol per symbol from about model symbol 1,000,
       as it does in the same run without the step, where it turns back after
       0.16 of a symbol. The step, at symbol 1,144, holds the timing loop for
       about 160 symbols, and again for about 70 symbols some 250 symbols
       later, with that rate in its integrator. The instant drifts on through
       half a symbol near symbol 1,450 and settles one symbol away. The frames
       after it are those of the ``timing_slip`` issue, and the frame-position
       move keeps the lock. The cause of the first drift was not traced.
   * - The handover tests place their steps and dips from the model's lock.
     - ``dv.tests.handover_checks`` fails the generation when a change of the
       acquisition moves the lock away from the placements.
   * - The settling windows of ``--ser-skip`` are common to every channel, so
       in ``handover_step_frame`` the channel with the earliest step is
       exempt from the bounds for about 1,360 symbols instead of 1,024.
     - The steps of the four channels lie 300 symbols apart, and the checker
       takes one list of windows for all channels.
   * - The checker fails a frame that matches no transmitted frame even inside
       a settling window, where the specification holds the frames to the
       model only.
     - The alignment rule of the checker does not look at the windows. The
       present runs of ``handover_step_frame`` and ``handover_step_word`` have
       no such frame.
   * - ``--lock-by`` takes the RTL's lock from the unique word before its
       first released frame. When that frame comes later than one frame after
       the lock, as after a loss of lock and a new lock, the printed lock is
       that word and the bound can fail on it.
     - The output shows no lock of its own. The model's lock is taken from
       its events.
   * - Each handover test runs one seed and one placement per channel, and
       ``timing_slip`` runs at high Es/N0 only.
     - The placements are derived from the model's lock at that seed. A
       natural timing slip is rare even at the target 2 points (two in about
       230,000 symbols of the BPSK channel of ``ser_sps28.txt`` at seed 1 in
       the model).
   * - The generator self-test of ``shift`` decides symbols at roll-off 0.20
       only, and ``timing_slip`` runs at 4 samples per symbol only.
     - The self-test's matched filter is fixed to that roll-off, and a
       frame-timing shift does not depend on the ratio.
   * - Over the specified input range the AGC bypass changes the output very
       little, and no test catches it through the output alone.
     - The symbol gain alone brings the outputs to ``A_ref``. ``level_low``
       and ``level_high`` catch it on their ``AGC_GAIN`` reads.
   * - ``scripts/bypass.py`` finds each edit by the exact text of an RTL line,
       so a reformatted or rewritten line breaks the bypass again.
     - The script runs outside the make targets, so nothing runs it on every
       change. It reports a line it cannot find as a broken bypass and fails.
   * - A 30 dB input step in LOCK costs symbol errors in the two frames around
       the step.
     - The symbol gain and the phase loop see the step before the AGC corrects
       it. ``input_step_30db`` applies the SER bound outside the 1,024 symbols
       after each step.
   * - The AGC and the symbol gain are not coordinated after a level step, so
       the loops are held a second time about 250 symbols after the step.
     - The model kept lock at every seed tried, so the coordination was left
       out.
   * - The level hold was tried on one scenario (``input_step_30db``, seeds 1
       to 60 in the model).
     - The scenario is QPSK at 4 samples per symbol and 10 dB.
   * - The test against twice ``A_ref`` skips a few loop updates without a
       level step (6 to 19 timing and 0 to 4 carrier updates of about 4,500
       per trial at 6 dB).
     - The skips fall on noise peaks. No rule tried kept the step protection
       at a lower cost.
   * - The level hold of the RTL comes from its log2 approximation, the
       model's from the exact log2.
     - A block power within the approximation error of the 6 dB limit can be
       held in one and not in the other.
   * - Some tile columns are mostly padding (for example the timing back's
       gear row, 17 of 64 bits).
     - Each such row has its own writer, and a tile has one write port.
   * - The configuration rows of the timing front, timing back, carrier back,
       frame sync and ingress have no forwarding, and no proof covers them.
     - The control unit writes a row only during an apply or into the bank
       that no slot reads. Bound checkers assert this for the timing front,
       timing back, carrier back and ingress, not for the frame sync. ``apply_rows`` and
       ``commit_rows`` pass on the RTL before and after this session's
       changes, so they do not show that they reach the race.
   * - The lane row (``ipk_lane_row``), the status mirrors and the counter read
       copies repeat the context pipe's fresh bits and forwarding, and have no
       formal proof.
     - The context pipe has no write mask. Bound checkers and unit tests cover
       them. ``lane_row`` tests lanes of equal width only, unequal lanes only
       through ``carrier_mailbox``.
   * - The lane row's checker no longer bounds the hold time after two reads
       of one channel in consecutive cycles.
     - The ``carrier_mailbox`` testbench repeats reads. Under the input rule
       the bound holds in full.
   * - The carrier back's configuration row is undefined until the control
       unit first writes it, where its context pipe used to return the
       register reset values.
     - The ingress takes beats only of enabled channels, and every enable rise
       is an apply that writes the row in bank 0. A channel reads bank 1 only
       after a held commit has written it. No checker asserts that a slot
       never reads an unwritten row.
   * - The two forms of ``ipk_cfg_store`` differ when a read meets a write of
       its own row, and the store has no unit test of its own.
     - The flip-flop form returns the old data and the RAM form follows the
       RAM wrapper. The units that use it are tested.
   * - The restructuring of the frame sync, lane row and configuration store
       rests on tests, not on an equivalence proof.
     - Every unit test and 55 top-level output signatures stayed the same.
   * - The move of the carrier back's configuration row into
       ``ipk_cfg_store`` and of the control unit's shadow rows into
       ``ipk_shadow_store`` rests on tests, not on an equivalence proof.
     - The ``carrier_back`` and ``control`` unit tests print the same results
       and write the same files (``make unit``), and 39 output signatures of
       25 top-level tests in both builds stayed the same (``make sim``).
   * - ``ipk_shadow_store`` has no unit test of its own.
     - The ``control`` unit test writes shadow words at random and reads
       every shadow word of every channel through it.
   * - The proofs of the context pipes without forwarding take the input rule
       as an assumption on the slots that leave the ingress.
     - That a unit keeps the spacing and writes back one cycle after its read
       is checked in simulation only.
   * - An APB apply can wait up to ``NUM_CH - 1`` cycles for other channels'
       switch beats, and the switch beat now feeds the apply start, a path
       from ``s_axis_tuser`` through the ingress that has not been timed.
     - ``make synth`` has not been run since the path was added.
       ``restart_bus`` does not check that the restart landed among the
       sessions.
   * - The input rule adds a 6-bit compare to the path from ``s_axis_tuser``
       to the discard decision, not yet timed.
     - ``make synth`` has not been run since.
   * - The restart counters (512 flip-flops) and the ingress post row (640
       flip-flops) are kept in flip-flops.
     - Each is under the 1,024 bits at which the RAM wrapper maps to tiles.
   * - The ingress post checkers assume one held commit per channel.
     - The control unit asserts it. It is not proved.
   * - The frame sync's unique-word window takes each search hit from a note on
       the fourth symbol after the hit.
     - It relies on consecutive symbol numbers and a note within four
       symbols. The frame sync checker asserts both.
   * - The timing back keeps only the last output in its history row.
     - A mid output always follows an on-time output, which a checker
       asserts.
   * - The ring assertions check that an entry was written in the session, not
       which symbol wrote it.
     - The ring write ports carry no session symbol count. A ring index off by
       one is caught only by the output comparison.
   * - Held commits add about 1,610 flip-flops to the large build.
     - The budget was already exceeded (see the missed targets).
   * - While samples clip, the carrier front saturates to 12 bits and the
       model does not.
     - The specification does not state the output range of the carrier
       front.
   * - The frequency discriminator saturates its powers when the eighth power
       of an 8PSK symbol exceeds about 1.5 ``A_ref``.
     - Reaches the loop only at low Es/N0 with 8PSK.
   * - A slip inside the last quarter of the unique word can round to no slip
       and is then counted a frame late, and no test places one there.
     - Four quarter correlations cannot tell it from a smaller phase error.
   * - A QPSK slip near the middle of the unique word makes that unique word a
       miss, and the slip is counted at the next one.
     - The found test uses the whole correlation, so that no threshold
       changes.
   * - The checker turns the transmitted points of a slipped frame only by a
       whole number of points.
     - No test uses a slip of half a point.
   * - The Gardner slope at roll-off 0.20 in the gain formula, 0.5813, is 7%
       below the value that ``scripts/gardner_rolloff.py`` measures (0.623),
       and the roll-off table was measured on QPSK only.
     - Changing the constant would change every roll-off 0.20 register value.
   * - Every counter RAM has a read copy with its own fresh bits.
     - A register read must never take the read port from an event.
   * - No test reaches the wrap of a 32-bit counter, and some counter and
       interrupt rules are not raced against a clearing write.
     - It takes 2^32 events, and the cycle of most channel events cannot be
       seen at the ports.
   * - The ``SPACING`` interrupt rose 3 cycles after its beat in
       ``input_spacing``, at the limit of its check.
     - The specification's delay of one to three cycles after the cause is
       not defined for a beat.
   * - The ``FREQ`` bound (1.3 / ``UW_LEN`` cycles per symbol) would pass a
       register that held ``f_off + I`` instead of ``I``.
     - The specification leaves the split of the frequency between the two to
       the step taken in VERIFY.
   * - ``RESTART_BUSY`` is not read after a commit in SEARCH.
     - No test places such a read.
   * - The ``--stall`` and ``--drop-counts`` checks count the model's frames
       from the RTL's first frame of the run, not of each session.
     - A later session would fail, not pass. No test has shown it.
   * - The first table of ``make ber`` mixes both Es/N0 values of a stepped
       target 2 channel.
     - The target 2 table below it counts only the frames at the point.
   * - The rms errors of target 4 are taken about their mean.
     - The mean errors are printed but not limited.
   * - The tracking probe pairs each symbol with the values of the fronts by
       fixed delays.
     - A change of pipeline depth shows as a large rms difference from the
       model, which is printed but not judged.
   * - The probe measures only the first session of each channel.
     - The target 2 scenarios run one session per channel.
   * - The parted-loop rule judges frames whose on-time instants part by more
       than 0.1 of a symbol by bit agreement and the error bound, a threshold
       taken from one run (``sps_change``), and only tests that ask for it use
       it.
     - Normal agreement was within 0.02 of a symbol and the parted frames up to
       0.28.
   * - The delivery check can fail on the last symbol of a channel's input
       when the RTL's and the model's timing loops have parted at the NCO wrap.
     - The two can place that output on different decimated samples. It was
       seen once in an earlier run of ``sps_change``.
   * - Without ``--every-session`` the parted-acquisition rule holds only
       the first session to the lock bound.
     - A later session with no common frame stays under the normal rules.
   * - The cut prediction of ``uw_slip_bp`` takes the FIFO write cycle from
       the RTL's shortest port delay and assumes that the arbiter starts at
       the lowest channel, and it leaves frames near a cut unchecked.
     - The specification states neither. A wrong start shows as a failure.
   * - The ``uw_slip_bp`` check rebuilds the testbench's ``m_axis_tready``
       pattern from a copy of its generator.
     - A change of the generator fails the check, because the pattern must be
       high at every output beat.
   * - The short target 2 test (``ser_short``) cannot tell a loss of 0.5 dB
       from one somewhat above it.
     - 20,000 symbols per point are too few. The full runs take more than an
       hour each.
   * - ``DROP_SYMBOLS`` of a channel restarted while its output is stalled is
       checked within a range.
     - The old session's symbols still in the pipeline are neither output nor
       counted.
   * - The overflow checks compare frames by the sign of their LLRs, with a
       slack of 2 symbols and 1% of the frame.
     - The RTL and the model disagree on a few bits per frame.
   * - The model decides a commit from its own frame sync state and does not
       model ``COMMIT_PENDING``, and it cannot generate a commit in SEARCH
       whose apply would wait for another channel's switch beat.
     - ``commit_uw`` places its writes away from a change of state, and no
       test makes such a commit.
   * - The transmitter changes the modulation at the first frame whose unique
       word ends more than ten symbols after the event.
     - ``commit_uw`` commits ``MOD`` only in mid-frame.
   * - Single frames can differ from the model by several LLR steps on
       average while every bit agrees (up to 4.65 in ``reset_traffic``).
     - Not analysed. The specification bounds the mean over the run.
   * - Mutant M06 is caught by 3 of 631,476 samples of its unit test.
     - The rounding it plants rarely crosses a rounding edge.
   * - After a held commit that changes ``SPS``, the timing back places the
       outputs from ``A + 16`` to the switch beat with the new interval.
     - These symbols belong to the frame that the session at the switch beat
       cuts.
   * - ``make xreset`` checks a reset from X with idle inputs only.
     - The top-level testbench, which a traffic run would need, does not
       compile in Icarus Verilog.
   * - ``make xreset`` finds control state by netlist names, so a control
       flip-flop that synthesis renames outside the listed patterns is checked
       as other state.
     - Synthesis names a flip-flop after its register or after the unit port
       it drives. Every pattern must match a flip-flop.
   * - The reset length of 16 cycles is the length that every testbench
       applies. Shorter resets have not been checked.
     - In ``make xreset`` the control outputs are known after the first reset
       edge.
   * - The small build synthesized to more cells and flip-flops than the large
       build (383,863 and 30,336 against 362,289 and 23,844, both on the RTL
       before the input rule and the restart changes).
     - With 8 channels many per-channel arrays hold 1,024 bits or fewer, so the
       RAM wrapper keeps them in flip-flops (10,648 of them). The rest of the
       difference has not been broken down.
   * - ``python3 dv/run.py gate --netlist`` does not check that the netlist is
       the small build's.
     - ``make gate`` passes the small build's netlist.
   * - The netlist runs are zero-delay, and ``make gate`` runs with two-state
       values.
     - Timing rests on static timing analysis.
   * - ``make gate`` runs one test of 40,000 cycles and takes about 19
       minutes, with 5.3 GB in the Yosys flattening and 5.0 GB in Verilator.
     - Most of it is the Yosys flattening and the Verilator build. Longer
       tests and the large build's netlist have not been run.
   * - ``make gate`` models the flip-flop cell with the project's two-state
       model and takes the platform's combinational models without their
       timing blocks.
     - The platform's flip-flop model is built from primitive tables, which
       Yosys cannot flatten. ``make xreset`` still runs the platform's model.
   * - The switch checker of the ingress compares the switch beat with the
       timing front's post, not with a beat it computes.
     - A wrong post is caught only by the output comparison.
   * - The timing front's unit test drives no held commit, and the ingress's
       drives one with the same ``AGC`` and ``SPS`` in both banks.
     - The top-level commit tests run the whole path.
   * - ``switch_posts`` relies on the ingress-to-post latency (30 cycles) and
       the write cycle of the configuration words, and ``restart_table`` and
       ``switch_posts`` compare every channel with one clean start.
     - A change of either latency stops the posts from meeting their beats.
       The input-sample check of the isolation comparison catches a wrong
       clean start.
   * - The port delays of a unit layout are given against the ideal clock, so
       the hold repair pads every input by the unit's whole clock insertion
       delay (3,396 hold buffers in the output unit).
     - In the assembled block the neighbour's register sits on the same clock
       tree. Modelling its insertion delay would ease the hold constraint of
       the ports, which has not been decided, so the repair budget was raised.
   * - The raised repair budget replaces the flow's ``repair_timing_helper``
       procedure from a hook script.
     - The flow has no setting for it. A flow version that renames the
       procedure makes the hook fail.
   * - No run times the paths between units as they will be assembled.
     - Each unit layout meets a port budget of a quarter period on each side,
       and not every unit output comes straight from a register (the partial
       sums from ``ipk_rrc_rail`` to ``ipk_symbol_gain`` pass two adder
       levels).
   * - The inputs of ``ipk_rrc_rail`` come straight from registers of
       ``ipk_rrc_fold`` but feed a 13 x 16 multiply and the first adder level
       in the same cycle. A layout of ``rrc_rail`` gives that path the whole
       quarter-period input delay of the SDC, and it has not been timed after
       layout.
     - The split adds no register stage, so the product stage that filled a
       cycle inside the RRC filter now starts at a unit port. In the
       assembled block the path starts at the register with no logic before
       it, so the port budget overstates it.
   * - A wrong turn of the carrier refinement whose phase loop slips only
       every few frames, with quarter estimates within ``3 / (4 L8)``, is
       caught only at the second slip within four unique words. The frames
       released before that carry rotated symbols.
     - The two signs of a wrong turn are the slips and the quarter estimate.
       Tighter rules would restart channels with the right turn count more
       often.
   * - Three quarter estimates in a row beyond ``3 / (4 L8)`` with one sign
       restart the refinement in a channel with the right turn count at 3.0e-5
       of the unique words for BPSK at 4.32 dB (``UW_LEN`` 32, ``FRAME_LEN``
       256), and each restart withholds four frames.
     - The quarter estimate of a 32-symbol unique word spreads over most of
       the bound at the SER 1e-2 point of BPSK.
   * - The refinement limits are fixed per modulation at one Es/N0 (6 dB for
       BPSK and QPSK, 13 dB for 8PSK). BPSK at 4.3 dB takes the wrong turn in
       2.3% of refinements, and settings outside the limits keep the direct
       handover and its slips after lock.
     - The frame sync has no Es/N0 estimate at the VERIFY unique word. The
       figures are symbol-level (``python3 scripts/refine_budget.py``) with
       ideal timing.
   * - The target 3 trials with the two-frame handover have not been run on
       the RTL.
     - The committed reference model does not implement the handover yet.
       The frame sync unit test checks it, and five top-level tests passed
       against a version of the model with the handover.
   * - The refinement unit and the frequency bound of the handover have not
       been through synthesis. The refinement unit has a 30 by 17 multiply
       alone in one stage.
     - They were added after the last synthesis run.
