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
   * - Per-channel counters (dropped frames and symbols, slips, unique-word
       misses, losses of lock, symbols out) and the interrupt events.
     - The registers are reserved in the map. The frame sync counts its events
       internally and the output unit reports its drops and flushes, but the
       control unit has no counters for them yet. ``irq`` stays low.
   * - A cycle slip inside the unique word is not located by the partial
       correlations. Slips are found from the whole correlation only.
     - Part of the 8PSK work that is not built yet.
   * - Coverage, the gate-level run from X and layout.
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
     - 20 of 100 trials in the reference model with the register defaults
       (``python3 -m dv.model.acq --trials 100``). Not run on the RTL.
     - With ``FRAME`` 0x00200100, ``ACQ`` 0x00210A51 and ``THRESH``
       0x000040A0 the model locks 100, 98 and 95 of the trials from seeds 1,
       101 and 201 at -20 dBFS, but only 38 of 100 at -3 dBFS and 94 at -10
       and -29 dBFS. The register defaults are not changed yet, because the
       lock also depends on the input level (see the weaknesses).
   * - Target 4, tracking at Es/N0 20 dB and BLT 0.002.
     - Met in the reference model only: rms phase error 0.27, 0.30 and 0.39
       degrees and rms timing error 1.12%, 1.11% and 1.14% of a symbol for
       BPSK, QPSK and 8PSK (``make ber BUILD=large SCEN=scen/track_qpsk.txt``
       and the same for ``track_bpsk`` and ``track_8psk``).
     - The RTL's phase and timing errors cannot be seen at the ports. The RTL
       runs of the same scenarios pass the comparison with the model.
   * - Target 2, SER within 0.5 dB of theory at SER 1e-2 over the ratios of
       the requirements.
     - 22 of 24 points pass. At 2.8 samples per symbol BPSK loses 0.68 dB and
       8PSK 0.52 dB, and QPSK passes with 0.50 dB
       (``make ber BUILD=large SCEN=scen/ser_narrow.txt``).
     - The reference model loses the same over the same frames, so the loss
       comes from the algorithm and not from the RTL's arithmetic. A ratio of
       2.80 is written to ``SPS`` as 187,904,819 / 2^26, which is below 2.8,
       so the channel runs without the anti-alias filter. Most BPSK points lose
       0.43 to 0.46 dB, close to the limit. In a reference-model probe outside
       the make targets, both forcing the filter on at 2.80 and narrowing the
       timing loop below its default BLT of 0.005 lowered the loss.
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
   * - ``mix64`` (not in continuous integration). Channel 43 releases its
       first frame four frames after the reference model.
     - The model's VERIFY at symbol 2,098 passes by 3% of the threshold. With
       that unique word counted as a miss, the model releases exactly the
       RTL's frames, so the RTL's fixed-point result falls on the other side
       of the threshold. Every other channel passes.

   * - ``mixmod64`` (not in continuous integration). Channel 2 (8PSK at 3.7
       samples per symbol, 16 dB, offset 0.040) releases its first frame three
       frames after the model, and channel 54 (QPSK, roll-off 0.05, 10 dB) has
       33 symbol errors in 5,868 symbols against the bound of 31.8
       (``make sim BUILD=large TEST=mixmod64 SEED=65``).
     - The reference model makes the same 33 errors in the same 5,868 symbols
       of channel 54, so the loss at roll-off 0.05 is the algorithm's (see the
       Gardner weakness below), and the bound, whose 0.5 dB margin is that of
       target 2 at roll-off 0.20, does not hold for it. On channel 2 the
       model's VERIFY margins climb as the frequency loop converges (0.03,
       0.02, 0.47 and 1.25 of the threshold at four unique words) and it locks
       at symbol 4,624. The RTL locks three unique words later, and two frames
       later again in the session after the restart. The model's decisions
       around its lock are not near the threshold, so this is no rounding
       difference but points to a slower frequency acquisition of 8PSK in
       the RTL. The ports do not show which. The other 62 channels pass.

   * - ``make ber BUILD=large SCEN=scen/ser_narrow.txt``. Channel 8 (8PSK at
       7.98 samples per symbol, 16 dB, offset 0.010) releases its first frame
       (frame 6) three frames after the model (frame 3), and channel 18 (BPSK
       at 2.8 samples per symbol) has 4,663 symbol errors in 306,263 symbols
       against the specification's bound of 4,353.6.
     - Channel 18 is the loss of the target 2 point above, which the model
       shares. For channel 8 the model's VERIFY at symbol 1,083 passes by 4.8%
       of the threshold. With that unique word counted as a miss, the model
       releases from frame 5, still one frame before the RTL, so a second
       decision differs as well. The ports do not show which one. Like channel
       2 of ``mixmod64``, this is an 8PSK channel that locks later than the
       model.

Weaknesses
==========

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - Acquisition depends on the input level and on the noise seed. In the
       reference model the QPSK acceptance channel locks at symbol 2,094 at
       -35 dBFS and 5,166 at -20 dBFS, and not within the run at -45 dBFS
       (``python3 -m dv.model.level``). With the RTL, six noise seeds at
       -20 dBFS gave first frames between symbols 4,608 and 6,656 and one
       run with no lock.
     - The M-th power frequency discriminator grows with the eighth power of
       the symbol amplitude for QPSK, so its loop gain moves by orders of
       magnitude while the AGC and the symbol gain settle from 0. Changes to
       the AGC alone did not remove the dependence.
   * - The ingress AGC can be bypassed without failing a test
       (``python3 scripts/bypass.py run``).
     - At -20 dBFS the fixed gain lands within 1 dB of the AGC target, and no
       level test is in the list while acquisition depends on the level.
   * - Some tile columns are mostly padding: the timing back's gear row (17
       of 64 bits), the ingress gain row (21 of 64) and gain-update row (24 of
       64), the carrier ring (24-bit entries), the carrier front context's
       second column (26 of 64), the decimator's stage A last column (17 of
       64) and the symbol gain's contexts (26 and 29 of 64).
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
   * - At roll-off 0.05 the Gardner detector often drives its rate into the
       +-1/32 limit.
     - Seen in a probe of an earlier ``mix64`` schedule, where a 14 dB channel
       had 7 model and 9 RTL symbol errors in 1,736 symbols.
   * - The first table of ``make ber`` prints each channel's Es/N0 of its
       ``ch`` line and the model's SER and loss over every released symbol.
       For the stepped target 2 channels these figures mix both Es/N0 values.
     - The target 2 table below it counts only the frames at the point.
   * - The short target 2 test (``ser_short``) cannot tell a loss of 0.5 dB
       from one somewhat above it (see the test plan, Error rate against
       theory).
     - 20,000 symbols per point are too few. The full runs take more than an
       hour each and run outside continuous integration.
   * - The restart-under-stall test cannot read per-channel drop counts, so it
       cannot show that a restarted channel overflowed before its restart.
     - The per-channel counters are not built yet.
   * - The rounding mutant M06 of the timing front is caught by 3 of 631,476
       samples of its unit test.
     - The x/6 prescale moves by 1/256 of a sample step and rarely crosses a
       rounding edge.
