=========
Test plan
=========

Verification runs at three levels. Unit testbenches check the units whose
arithmetic is hardest to see from the ports against NumPy models written from
the specification. Top-level tests replay NumPy waveforms through a behavioural
channelizer into ``ipk_demod`` and compare the output stream with the
floating-point reference model and with theory. Bound SystemVerilog checkers
watch the ports, the context pipes, the mailboxes and the loop rings in every
simulation.

You run every test of the continuous integration list with ``make test``, and
one test with ``make sim BUILD=large TEST=qpsk_sps4 SEED=1``.

Unit tests
==========

Every unit testbench is built once with Verilator's random initial state and
run twice, from all-zero state and from random state of every flip-flop and
RAM. Both runs must pass, print the same results and write the same files.

.. list-table::
   :header-rows: 1

   * - Unit test
     - What it checks
   * - ``ctx_pipe``
     - Read returns the last write for random slot patterns at any distance,
       fresh bits after reset and restart, flop and macro mappings, 8 and 64
       channels, and every context width that the large build uses
   * - ``lane_row``
     - Lane-masked rows of the ingress against a model, with same-channel write
       bursts, held writes and reads of a held row
   * - ``carrier_mailbox``
     - The carrier back's combined mailbox row against two separate mailboxes,
       64 channels, random posts, reads, takes and restarts, with posts to the
       row being read
   * - ``ingress``
     - Discard rules, epoch stamping, AGC gain sequence against a NumPy model
   * - ``decimator``
     - Halfband and anti-alias outputs bit-exact against an integer model for
       every stage count
   * - ``timing_front``
     - NCO and interpolator bit-exact against an integer model, two-sample
       slots at r = 2.0 with +-200 ppm across the NCO wrap, ring use after 16
       symbols
   * - ``timing_back``
     - Gardner and PI against a NumPy model, ring writes for every on-time
       output, gear posts
   * - ``carrier_front``
     - Derotation against a NumPy model, phase steps at the posted symbol, ring
       entries used only after their write in the session (assertion)
   * - ``matched_filter``
     - Filter output and window offset for two-sample slots, symbol gain blocks
   * - ``carrier_back``
     - Discriminator, phase detector and loop filter against a NumPy model, mode
       and hold posts
   * - ``frame_sync``
     - SEARCH, VERIFY and LOCK on framed noisy QPSK, posted steps, released
       frames, loss of lock, every search-hit note taken on the fourth symbol
       after the hit (assertion)
   * - ``demapper``
     - LLRs against float max-log LLRs within one step
   * - ``output``
     - FIFO order under random backpressure, overflow and drop to the next
       frame, restart flush, six restarts 18 cycles apart while a symbol is
       dropped in every cycle with the drop totals checked
   * - ``control``
     - Register reset values, access types, PSLVERR cases, apply sequencing,
       restart refusal, coefficient-set refusal

Most unit tests drive several interleaved channels, one channel on every
second cycle, and a restart in mid-traffic, and check that a channel's output
is the same alone and among others.

Top-level tests
===============

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Pass criteria
   * - ``qpsk_sps4``
     - One QPSK channel at 4.0 samples per symbol, roll-off 0.20, Es/N0 10 dB,
       carrier offset 0.031, 200 ppm, every second slot
     - Comparison with the reference model and the SER bound of the
       specification
   * - ``qpsk_sps37``
     - The same at 3.7 samples per symbol (anti-alias filter in use)
     - As above
   * - ``qpsk_hb1``, ``qpsk_hb2``, ``qpsk_hb3``
     - One QPSK channel at 6, 12 and 24 samples per symbol (one, two and three
       halfband stages), also at 6 and 12 on the small build
     - As above
   * - ``bpsk_sps4``, ``8psk_sps4``
     - ``qpsk_sps4`` with BPSK at 10 dB and 8PSK at 16 dB
     - As above
   * - ``8psk_phases``
     - Eight 8PSK channels at 14 dB, carrier phases 5 + 45k degrees
     - As above for every channel
   * - ``qpsk_sps2_blt10``
     - One QPSK channel at 2.0 samples per symbol and -200 ppm on every second
       slot, both loops at BLT 0.01
     - As above, and the ring assertions stay silent
   * - ``qpsk_reenable``
     - A locked QPSK channel disabled and enabled again
     - As above, and no frame released between the enable and the new lock
   * - ``qpsk_sps4_small``
     - ``qpsk_sps4`` on the small build
     - As ``qpsk_sps4``
   * - ``nco_wrap``
     - Two channels at exactly 2.0 samples per symbol on alternate slots, at
       +200 and -200 ppm, for about 40 NCO wraps each
     - Comparison with the model, and every released symbol delivered
   * - ``iso8``, ``iso64``
     - One channel at every second slot, at 1.9996 samples per symbol, while
       the other channels start, stop and restart, then the same channel alone
     - The channel's output is bit-identical in both runs
   * - ``restart_bp``
     - A channel on every second slot restarted after lock under random
       backpressure, then the same channel started clean at the restart cycle
     - The restarted session's output is bit-identical to the clean start
   * - ``full8``, ``full64``
     - Every input slot filled by channels at 1.9996 samples per symbol
       (target 1)
     - ``IN_ACCEPTED`` and ``IN_DISCARDED`` read at the end equal the model,
       and every symbol the model releases is delivered
   * - ``mix_ratios``
     - One channel of each decimation class, with 2.0 samples per symbol at
       +200 and -200 ppm
     - Comparison with the model, input counters and full delivery
   * - ``mix8``, ``mix64``
     - 8 and 64 QPSK channels of mixed ratios and roll-offs, every slot filled
     - Comparison with the model for every channel
   * - ``stall_restart``
     - ``m_axis_tready`` low for 1,500 cycles while two channels restart
     - Per-channel order, frames after a drop start at a frame start, full
       frames away from the stall, an overflow on four channels and no loss on
       the slow ones, ``IN_ACCEPTED``, ``IN_DISCARDED`` and ``OUT_SYMBOLS``
       exact
   * - ``restart_beat``
     - A restart write whose first access cycle carries a beat of the channel
     - The beat is accepted and counted in the old session
   * - ``reset_apb``
     - Register reset values, an unmapped address, an APB access and an input
       beat in the first cycle after reset
     - Read data and PSLVERR as specified
   * - ``reset_mid``
     - A global reset in mid-traffic
     - No beat counted during reset, an APB access and an input beat in the
       first cycle after it

``make test`` runs the unit tests and the top-level tests marked for
continuous integration (``ci=True`` in ``dv/tests/tests.py``). ``mix64``,
``full64`` and ``iso64`` take several minutes each and run on request with
``make sim``. The tracking scenarios ``track_bpsk``, ``track_qpsk`` and
``track_8psk`` (Es/N0 20 dB, BLT 0.002) run with ``make ber``.

Coverage
========

``make test`` builds the unit testbenches and the small build's top-level
testbench with Verilator's line coverage, which counts every statement block
and every arm of an ``if`` or ``case`` as a point, and its user coverage, which
counts the ``cover property`` statements of the bound checkers. The large
build's top-level tests run without coverage, because its instrumented model
takes many times longer to compile. It shares every RTL line with the small
build, and the third halfband stage, which only the large build instantiates,
is covered by the ``decimator`` unit test.

``make coverage`` then merges the data of that run and fails when fewer than
90% of the statement blocks or of the branch arms of ``rtl/`` are hit, or when
a cover point of the checkers is never hit. The cover points of this plan are
those ``cover property`` statements: handshake stalls and back-to-back
transfers at every port, refused transfers, forwarding at distance one and two,
a restart meeting a write-back, the mailbox and hit-note hand-overs and the
limits of the AGC gain. Exclusions are listed with their reasons in
``dv/coverage/exclusions.txt``. Only the simulation models of the two
register-file macros are excluded, because the macros are placed as hard
blocks.

Model checks
============

``python3 -m dv.model.stability`` computes the closed-loop poles and phase
margins of both loops at the 16-symbol delay for BLT up to 0.01.
``python3 -m dv.model.acq --trials 100`` runs the acquisition trial set of
target 3, and ``python3 -m dv.model.level`` sweeps the input level of one
channel.

Checks on the checks
====================

``python3 scripts/bypass.py run`` removes one unit's function or opens one loop
in a copy of the RTL and runs ``qpsk_sps4`` and ``qpsk_sps37`` on it. Each
bypass must make at least one of them fail. ``python3 scripts/mutants.py run``
does the same for the one-line faults of ``dv/mutants/mutants.tsv`` against
the unit tests, and ``make mutants`` runs it.

Corner cases still to be written
================================

The requirements name these cases. They are planned as directed tests and are
not written yet:

* a modulation change in mid-stream (8PSK to QPSK, QPSK to BPSK, QPSK to 8PSK,
  from every ambiguity);
* an 8PSK cycle slip before, inside and after the unique word (``uw_slip``);
* a 30 dB input step up and down (``input_step_30db``);
* a channel restart in mid-traffic followed by an input beat and an APB
  access in the first cycle after the restart's hold-off ends;
* a reset while a mailbox entry of the channel is pending, and two restarts in
  a row, after which the old entry never acts.
