=====================
Reference model guide
=====================

The reference model is a floating-point transaction model of the receiver,
written from the interface specification without reference to the RTL. It
lives in ``dv/model`` as a Python package that needs only NumPy and SciPy. One
scenario file drives it: the model turns the file into the input stream and the
APB program that the testbench replays, runs every channel through the
receiver model, and keeps the transmitted truth, so that the checker can hold
the RTL output against both.

Structure
=========

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``scenario``
     - Parser for scenario files, with the line number in every error
   * - ``schedule``
     - Input slot of every cycle
   * - ``wavegen``
     - Framed, shaped and impaired waveform of each channel, and its truth
   * - ``registers``
     - Register map, field encoding, coefficient sets and the APB program
   * - ``receiver``
     - Receiver model, one session of one channel at a time
   * - ``loops``
     - Detector slopes, gain design and loop stability
   * - ``theory``
     - PSK symbol error rate on AWGN
   * - ``frames``
     - Alignment of released frames to transmitted frames
   * - ``gen``, ``check``, ``ber``, ``acq``, ``level``, ``stability``
     - Command-line entry points

Running it
==========

Generate a run directory, let the testbench replay it and write ``out.txt``
into the same directory, then check::

   python3 -m dv.model.gen --scen dv/tests/cases/scen/qpsk_sps4.txt --build large --out build/run
   python3 -m dv.model.check --dir build/run
   python3 -m dv.model.ber --dir build/run

``--seed`` replaces the seed of the scenario and ``--cycles`` its length. Each
channel draws its payload, noise and timing phase from its own streams, seeded
by the scenario seed and the channel number, so a shorter run is an exact
prefix of a longer one.

``gen`` writes the following files.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``slots.txt``
     - One line per cycle from the first cycle after reset: ``valid ch i q``
   * - ``apb.txt``
     - One line per transfer: ``cycle W addr data ok|err [strobe]`` or ``cycle R addr data|- ok|err [mask]``,
       or one line per interrupt check: ``cycle IRQ 0|1``
   * - ``model.npz``
     - Every symbol the model released, with its LLRs, flags, cycle and the transmitted frame it matches
   * - ``truth.npz``
     - Transmitted symbols, frame table, symbol centres and Es/N0 of each channel
   * - ``traces.npz``
     - On-time outputs, carrier phase and sampling instants of the model, for ``ber``
   * - ``meta.json``
     - Settings, lock symbol, events and model error count of each channel

The cycle of an APB line is the setup phase. Ordinary transfers are spaced
four cycles apart. A write that starts a session (enable, restart or commit)
is placed at least 32 cycles after the previous transfer, so the bus is free
and its first access-phase cycle ``t`` is the listed cycle plus 1. The next
transfer follows 24 cycles later. A beat of the channel in cycle ``t`` still
goes to the old session, beats in ``t + 1`` to ``t + 16`` are discarded, and
the new session starts with the first beat in cycle ``t + 17`` or later. The
model ends a session at a disable write by the same rule.
An apply whose access phase meets switch beats of other channels' sessions
starts in the first cycle without one. The model finds those beats in a first
run over every channel and runs the delayed channels again. A commit in SEARCH
that would wait in this way is not modelled, and ``gen`` fails on it. The model
takes only the beats that the input rule accepts.

The testbench compares a read under its mask (all ones when it is left out).
Read data ``beats`` expects the output beats that the testbench has seen, and
``beats:c`` those of channel ``c``. An interrupt check samples ``irq`` at its
cycle, but no sooner than four cycles after the last transfer has ended.

``gen --checks MODULE`` adds the lines that the module's ``checks(run)``
returns, where ``run`` holds the scenario, the APB program, the model's
sessions of every channel with their events and the beat cycles. ``gen`` fails
when an added line would move a write that starts a session. ``meta.json``
gives the model's locks, slips, unique words missed in LOCK and losses of lock
for every session.

``check`` exits with 1 when any criterion of the specification fails, when a
file is missing, or when a line of ``out.txt`` does not parse. It also fails
when a frame that the model released is missing from the RTL output between
the first and last RTL frame. Pass ``--allow-drops`` for tests that overflow
an output FIFO on purpose.

``--slips`` requires the slip flag, in the RTL output and in the model, on
exactly the frames that follow the first unique word ending after each
transmitted slip, and on no other symbol. It fails when such a frame comes
before the first frame that both released, since that slip is then not checked.
``--frame-bound`` holds every released frame to the error bound of the
specification computed over that frame alone, and ``--first-frame`` holds the
first released frame to it. ``gen --slip-count`` adds a read of every channel's
``SLIPS`` 2,000 cycles after the input ends, which must return the model's
count.

For a test that holds ``m_axis_tready`` low, pass the stalled cycles with
``--stall FIRST-END`` and the channels that must overflow with ``--overflow``.
Every delivered frame must then match the start of the model's frame symbol
by symbol, every frame more than 2,000 cycles away from the stall must arrive
in full, and only the listed channels may lose frames near it (a restart may
also cut its session's last frame). Each listed channel must lose at least
one frame, so the check fails when the FIFOs do not overflow. ``gen
--out-count`` adds a read of ``OUT_SYMBOLS`` after the output has drained,
which the testbench compares with the number of beats it saw. ``gen
--agc-read`` adds a read of ``AGC_GAIN`` of every channel just before each
change of the waveform alone (``at T ch N level=...`` and the other transmitter
fields) and after the end of the input. The read expects a range, the model's
gains that the specification allows at that cycle widened by 8 steps of 1/64
either way, and the testbench prints the value and fails outside the range.

``check --lock-by N`` fails a channel when the unique word that moved the model
into LOCK ends after symbol ``N`` of the session, or when the unique word before
the RTL's first released frame does. The RTL's lock symbol is estimated from
the transmitted symbol centres and the nominal samples per symbol, which is
exact to a few symbols. ``check --ser-skip FIRST-END`` leaves the frames whose
output overlaps the cycle window out of the symbol error bound, and still holds
them to the model.

``gen --lock-read N`` reads ``FREQ`` and ``STATUS`` of every channel when its
first session reaches symbol ``N``, in the cycle of the sample from which the
model forms on-time output ``N + 8``. ``check --lock-read`` fails every channel
whose ``STATUS`` does not read LOCK there, and names its ``STATUS``, its
``FREQ`` and the model's integrator at the same symbol. Pass ``--lock-by N``
with it, so that the model must also lock by symbol ``N``. With
``--every-session`` on both, the reads are placed in every session of a
channel, each of which must reach symbol ``N``, and the checker holds every
session to both bounds and names the scenario line and settings of a session
that is not locked.

What is modelled
================

The model follows the processing chain of the specification stage by stage,
with the same delays in samples and symbols.

* The ingress scales the 16-bit input by ``2^floor(G)`` and the 16-bit
  mantissa of the fraction of ``G``, divides by 16, rounds and saturates to
  12 bits, and updates ``G`` per block of 256 samples with a delay of two
  blocks. ``G`` is kept at a resolution of 1/64, and the logarithm is exact
  (taken as 0 for a block of zero power). The update from block 0 takes the
  whole correction and the update from block 1 is skipped.
* The halfband and anti-alias filters use the specified coefficients, output
  on every second sample from the second on, and round and saturate to 12
  bits.
* The timing front, carrier front, matched filter, symbol gain, both loop
  backs and the frame sync are one loop over the decimated samples of the
  channel. One decimated sample is one slot, so the model knows the slot
  grouping without the schedule. The matched filter uses the same Q1.15
  coefficients as the RTL. Both rings delay corrections by 16 symbols.
* ``T`` and ``f_loop`` read from the rings with on-time output ``n`` are used
  for the step that follows that output. A mid sample ahead of it in the same
  slot still advances with the previous frequency. A posted step adds its phase
  before ``S`` is rotated and its frequency from the step after ``S``.
* The symbol gain output is rounded half up to 12 bits and saturated, and
  ``Gs`` is held between -8 and +8. ``Gs`` stays at 0 through block 8, takes
  the whole correction from block 9, skips the update from block 10, and
  on-time outputs from 352 on are marked as acquired. Before the mark the
  timing back has no update, the frequency-mode integrator holds, and the
  frame sync takes no SEARCH hit. For 8PSK the frequency-mode integrator
  holds up to on-time output 607 as well.
* The timing back holds ``v_j`` to +-1/32 and its integrator to +-1/16, also
  when there is no update. At roll-off 0.05 the Gardner detector often drives
  ``v_j`` into this limit, and without it the model's timing differs from the
  RTL's enough to move the LLRs by several steps and the lock by frames.
* The carrier back has four modes: frequency, hold, phase acquisition and
  phase tracking. A SEARCH hit at symbol ``j`` switches it to hold at
  ``j + 24``, and a VERIFY miss switches it back to frequency mode at ``S``.
* In LOCK the frame sync looks for a phase jump between the quarters of the
  unique word and takes the amplitude and the residual phase from the quarters
  after the last jump, as the specification states under Frame sync.
* The carrier handover is in ``handover.py`` (limits, turn count) and the
  frame sync loop (stages). The choice between the refined and the direct
  handover is taken from the fields in force at the VERIFY unique word and at
  every restart word. The signs of a wrong turn in Track look back over the
  ``k`` and the quarter estimates of the words found in Pull-in or Track since
  the VERIFY or restart word, and misses do not enter them. They are taken
  only while the fields in force at the word lie inside the limits. The slip flag of the word that moves the channel to
  Wait is dropped with its frame. The level flag watches the windows of the
  VERIFY word, of every restart word and of both found refinement words for a
  level hold or a saturated component, and the 96 on-time outputs after each
  for a level hold. A commit applied in Hold 1 or Hold 2 moves the channel to
  Wait at the apply symbol, and so does a word missed in Pull-in while the
  level flag is set.
* At a unique word of 32 symbols or more missed in LOCK that keeps the
  channel in LOCK, the frame sync takes the hard-decision metric of SEARCH at
  ``E - 2`` to ``E`` when it meets ``E``, at ``E + 1`` and ``E + 2`` when it
  meets those symbols, each with the fields then in force, and moves the next
  expected end at ``E + 2`` as the specification states under Frame sync. A
  frame that the handover withholds stays withheld when the hard metric
  confirms the miss. A word with a jump that does not count is passed over by
  the signs of a wrong turn.
* Released symbols are demapped with the max-log formula and quantized as
  the specification states, rounding halves away from zero.

The receiver sees only the accepted samples of its own channel. Session
starts, ``off`` events and commits are taken from the APB program at their
access cycles. A commit whose frame sync state is SEARCH when the write's
access phase starts restarts the channel. A commit in VERIFY or LOCK is held
pending and applied at the symbol ``A`` that the specification's rule chooses
(Configuration, "Apply at the unique word"). The model takes symbol ``j`` to
reach the frame sync 48 cycles (large build) or 43 cycles (small build) after
the input beat that makes the timing front emit it, decides ``A`` from the state
and the expected unique-word end at the first such symbol 17 cycles or more
after the access, and switches the matched-filter set at the output of symbol
``A`` and every other field at symbol ``A``. A changed ``SPS`` ends the session
at switch beat ``s_A`` and starts a new one there, and changed AGC fields rerun
the session with the ingress switching at ``s_A``. The model does not track
``COMMIT_PENDING``, so the APB program cannot tell which later writes a pending
commit refuses, and it counts a pending commit for the 256-cycle rule. The
input counts of a run with commits count the beats of the 16 cycles after a
commit in SEARCH as discarded, and no beat for a pending commit.

The transmitter shapes each symbol with the continuous root-raised-cosine
pulse (span of 16 symbols each side) evaluated at the exact sample instants,
so the symbol clock offset needs no resampler. Es/N0 counts the noise over the
whole input band, and ``level`` sets the total input rms, noise included, with
0 dBFS at an rms of 32768. A change of modulation, symbol rate, roll-off or
frame format takes effect at a frame start, as the specification states under
Scenario files. Every symbol of a frame is spaced by the frame's own samples per
symbol, with the symbol clock offset in force at that symbol.

A ``slip`` event adds its angle to the carrier phase from the event on, and the
truth records the first symbol after the jump. The receiver can correct a slip
only at the next unique word, so the checker compares the rest of the payload
that carries the jump with the transmitted points turned by the slip, and
compares every other frame with the transmitted points as they are.

Matched-filter sets
-------------------

Each distinct roll-off of the scenario gets one coefficient set, in order of
appearance. Set ``h[0]`` to ``h[16]`` is the root-raised-cosine pulse at two
samples per symbol, sampled at ``t = (i - 16) / 2`` symbols, scaled to unit
energy over the 33 taps and rounded to Q1.15. A scenario with more than four
roll-offs is refused.

Loop gains
==========

The loop gains follow the formula of the specification with damping 0.707.
The detector slopes below were measured by ``python3 -m dv.model.loops`` on
noise-free symbols at ``A_ref`` through the quantized matched filter for
roll-off 0.20. The command re-measures them and fails if a constant in
``loops.py`` is off by more than 1 %.

.. list-table::
   :header-rows: 1

   * - Detector
     - Slope ``Kd``
     - Unit
   * - Gardner, timing
     - 0.5813
     - per symbol of timing error
   * - Decision-directed, carrier
     - 6.283 (2 pi)
     - per cycle of phase error
   * - FLL, ``M`` = 2
     - 12.57
     - per cycle per symbol
   * - FLL, ``M`` = 4
     - 25.13
     - per cycle per symbol
   * - FLL, ``M`` = 8
     - 50.18
     - per cycle per symbol

The timing gains of a channel use the Gardner slope at its roll-off, 0.5813
times the ratio that the specification lists under Loop gains
(``loops.gardner_slope``). A channel line without ``blt_t`` gets 0.002 below
roll-off 0.20 and 0.005 otherwise (``scenario.timing_blt``).

A gain is encoded with the largest exponent that keeps the mantissa below
256, so its relative error is at most 0.4 %. ``FLL_GAIN`` is ``2^-7 / Kd``
of the channel's modulation, a loop gain of about 1/128 per symbol. The
acquisition boosts are the largest values that keep the boosted bandwidth at
or below 0.01: ``T_BOOST`` up to 1 and ``C_BOOST`` up to 2.

The channel key ``acq`` replaces this word. With ``acq=reset`` the program
does not write ``ACQ``, so the channel runs with the reset value 0x00210A51,
whose ``FLL_GAIN`` is the QPSK one. For 8PSK that is about twice the design
gain. Any other value is written as the whole register (``acq=0x00210B52``).
The model runs with the same word as the RTL in both cases.

.. list-table:: Defaults for ``blt_t = 0.005``, ``blt_c = 0.002``, roll-off 0.20 and QPSK
   :header-rows: 1

   * - Register
     - Value
     - Fields
   * - ``TLOOP``
     - 0x0B50045D
     - KP 2.2705e-2, KI 1.5259e-4
   * - ``CLOOP``
     - 0x114C096F
     - KP 8.4686e-4, KI 2.2650e-6
   * - ``ACQ``
     - 0x00210A51
     - FLL_GAIN 3.0899e-4, T_BOOST 1, C_BOOST 2

Stability at the ring delay
===========================

A correction computed from symbol ``j`` is loaded with on-time output
``j + 16`` and used for the step that follows it. Both second-order loops
therefore have the characteristic polynomial::

   z^16 (z - 1)^2 + Kd (Kp (z - 1) + Ki) = 0

and the FLL, whose discriminator spans two symbols, has
``z^18 - z^17 + Kf Kd = 0``. Because the gains are designed with the measured
``Kd``, both second-order loops have the same normalized open loop for a given
``BLT``. With the register-quantized gains of the carrier loop:

.. list-table::
   :header-rows: 1

   * - ``BLT``
     - Largest pole radius
     - Phase margin (deg)
     - Gain margin (dB)
     - Noise bandwidth with delay
   * - 0.001
     - 0.9986
     - 62.7
     - 31.0
     - 0.0011
   * - 0.002
     - 0.9972
     - 59.9
     - 24.9
     - 0.0022
   * - 0.005
     - 0.9925
     - 51.5
     - 16.7
     - 0.0065
   * - 0.010
     - 0.9820
     - 37.9
     - 10.2
     - 0.0182
   * - 0.020
     - 0.9918
     - 10.8
     - 2.6
     - 0.128

The timing loop differs by at most 0.2 degrees in this form. Both loops are
stable up to ``BLT`` 0.024. The Gardner detector sees the mid sample, half a
symbol before the on-time sample, and with that factor the timing loop is
stable up to 0.023 and keeps 37 degrees of phase margin at 0.01.
``python3 -m dv.model.stability`` computes the timing loop in that form, and
checks the delay by a carrier phase step through the model against the linear
loop. At 0.01 the delay leaves 38 degrees of phase margin and the noise
bandwidth grows to 0.018, which is why the boosts stop there. The FLL at its
default gain has a largest pole radius of 0.9909. ``python3 -m dv.model.loops``
prints these tables.

Results of the model
====================

These are the model's own results against the transmitted truth. The
acceptance scenarios are QPSK with roll-off 0.20, cfo +0.031, 200 ppm and
every second slot. Lock is the symbol, counted from the session start, of
the unique word that moves the channel to LOCK.

.. list-table::
   :header-rows: 1

   * - Run
     - Es/N0 (dB)
     - Symbols
     - SER
     - Theory
     - Loss (dB)
     - Lock
     - rms phase (deg)
     - rms timing (%)
   * - ``qpsk_sps4.txt``, seed 11
     - 10.0
     - 20,504
     - 1.95e-3
     - 1.56e-3
     - 0.18
     - 1070
     - 0.96
     - 2.94
   * - ``qpsk_sps37.txt``, seed 12
     - 10.0, then 14.0
     - 20,504
     - see note
     - see note
     - see note
     - 1069
     - 0.94
     - 2.60

``qpsk_sps37.txt`` raises Es/N0 to 14 dB after lock, so that a fixed LLR scale
cannot pass it, and ``ber`` compares a channel with theory at its first Es/N0
only. Its SER is therefore not listed here. The rows were measured with
``python3 -m dv.model.gen`` and ``python3 -m dv.model.ber`` on the scenario
seeds.

The loss is the distance in Es/N0 between the theoretical curve and the
measured SER. The rms phase error compares the carrier phase of the front with
the transmitted carrier phase, and the rms timing error compares the sampling
instants with the transmitted symbol centres, both from two frames after lock
on and with their mean removed.

The model's tracking scenarios at Es/N0 20 dB and ``BLT`` 0.002 give rms
phase errors of 0.25, 0.26 and 0.36 degrees and rms timing errors of 1.15 %,
1.08 % and 1.09 % of a symbol for BPSK, QPSK and 8PSK (``python3 -m
dv.model.gen`` and ``python3 -m dv.model.ber`` on ``track_bpsk.txt``,
``track_qpsk.txt`` and ``track_8psk.txt``).

Acquisition
===========

``acq`` runs the acquisition trial set: QPSK at Es/N0 6 dB, roll-off 0.20,
4.0 samples per symbol, 200 ppm, and carrier offsets spread evenly from -5 %
to +5 % of the symbol rate over the trials. Trial ``i`` uses seed ``S + i``,
which draws the payload, noise, timing phase and carrier phase. A trial counts
when the channel reaches LOCK by symbol 3,000 and is still in LOCK at the end
of the run, ``MISS_LIMIT + 1`` frames later. The command prints every miss
with its seed and offset and exits with 1 when fewer than 95 % of the trials
count. The frame format defaults to the reset value of ``FRAME``, 256 symbols
with a unique word of 32, and the other fields to their reset values::

   python3 -m dv.model.acq --trials 100 --seed 1 --jobs 2 --level=-45

``--level`` is the input level in dBFS (default -20), ``--rolloff`` the
roll-off (default 0.20), ``--fll-loop`` the FLL loop gain per symbol
(``FLL_GAIN`` times the slope of the modulation), and
``--frame``, ``--uw``, ``--t-boost``, ``--c-boost``, ``--search-th`` and
``--verify-th`` override the other fields. ``--mod`` runs BPSK or 8PSK instead
of QPSK, with its reset loop gains. With ``--fll-start N`` the frequency loop
waits for ``N`` acquired outputs instead of the 256 (8PSK) or 0 (BPSK and
QPSK) of the specification, so you can compare other start points.
``--sets K`` runs ``K`` sets of ``--trials`` trials from seeds ``S``,
``S + T``, and so on, each spanning the offsets, and judges every set on its
own. A run of 100 trials takes about a minute with two processes.

Every trial line also gives the number of restart words of the carrier
handover and the released frames that match no transmitted frame (fewer than
75% of the symbols agree with every candidate, as in the top-level check).
The summary adds the moves of the frame timing and the found unique words
whose jump does not count.

After the sets, ``acq`` prints the magnitude of the carrier frequency error,
as median, 90th and 99th percentile and largest over all trials, at four
points of the acquisition that gave the first lock of each trial: the last
search hit before it, the phase step of its VERIFY unique word (``S = E +
24``), the phase step of the first refinement and the first symbol in phase
tracking mode, both before any loss of that lock. The error is
``f_off`` at the carrier front plus the integrator ``I`` of the carrier back,
both at that symbol, less the offset of the trial, in cycles per symbol. A
trial that does not reach a point is left out of its row, and every row
gives its count of trials.

Each cell of the table gives, for 100 trials with the reset values, the
trials locked by symbol 3,000 that hold lock, the trials that slip after lock
and the trials that lose lock after a lock in time, each from ``python3 -m
dv.model.acq --trials 100 --seed S --jobs 2 --level=L`` with the carrier
handover and the shift test of the specification.

.. list-table:: Locked, slipping and losing trials of 100, by first seed and input level
   :header-rows: 1

   * - First seed
     - -45 dBFS
     - -35 dBFS
     - -20 dBFS
     - -10 dBFS
     - -3 dBFS
   * - 1
     - 97, 2, 2
     - 99, 1, 1
     - 96, 2, 2
     - 99, 1, 1
     - 98, 2, 1
   * - 101
     - 98, 0, 0
     - 99, 0, 0
     - 100, 0, 0
     - 100, 0, 0
     - 99, 0, 0
   * - 201
     - 96, 0, 2
     - 98, 0, 1
     - 98, 0, 2
     - 98, 0, 1
     - 98, 2, 0

Every set meets the lock target of 95, and only the sets from seed 101 meet
the bound of one slipping trial and none losing lock. The slipping trials are
wrong turns of the refinement (seeds 7, 11, 36, 54 and 231), each moved to
Wait after one or two slips and refined again, and one slip of a channel with
the right turn (seed 227 at -3 dBFS). In these sets such a trial releases up
to two frames that match no transmitted frame. Seeds 48, 61, 70, 203, 226 and
297 lose lock. Seed 48, the only one traced, loses it through the timing
loop: its rate term stays at 2,000 to 8,000 ppm for about 1,500 symbols after
the switch to the tracking gains, the frame position drifts by eight symbols,
and the shift test follows it twice before the third miss ends the lock.
Seeds 48 and 70 also lose lock at -20 dBFS in the model without the handover.

Three further sets, from seeds 448001 at -20 dBFS, 448101 at -45 dBFS and
448201 at -3 dBFS, lock 97, 99 and 99 trials. The first has 2 slipping trials
and 1 that loses lock, the other two none. Two trials of the set at -45 dBFS
release 5 and 2 frames that match no transmitted frame with no slip counted,
because their wrong turns are caught by the quarter estimates alone.

Over the three sets at -20 dBFS (``--trials 100 --sets 3 --seed 1``) the
magnitude of the frequency error is:

.. list-table::
   :header-rows: 1

   * - Point
     - Trials
     - Median
     - 90th percentile
     - 99th percentile
     - Largest
   * - Search hit
     - 300
     - 0.00889
     - 0.01758
     - 0.02442
     - 0.03409
   * - After the VERIFY step
     - 300
     - 0.00076
     - 0.00211
     - 0.00347
     - 0.00396
   * - After the refinement
     - 297
     - 0.00004
     - 0.00012
     - 0.00039
     - 0.00400
   * - Phase tracking
     - 296
     - 0.00006
     - 0.00014
     - 0.00046
     - 0.00430

The largest errors after the refinement are its three wrong turns (seeds 11,
54 and 143), which leave about ``1 / FRAME_LEN``. With BPSK at 4.3 dB
(``--mod bpsk --esn0 4.3``) 6 of 99 refinements take the wrong turn, and 98
trials lock, 3 slip and 2 lose lock. One of them (seed 34) releases 7 frames
that match no transmitted frame before its wrong turn is caught. ``FRAME_LEN`` 512 and ``UW_LEN`` 16 lie
outside the refinement limits, so their trials use the direct handover: 84 lock
and 32 slip at ``--frame 512``, and only 1 locks at ``--uw 16``, as before the
handover was specified.

Target 3 on the RTL is run as two scenarios of 50 channels each, offsets
spread evenly over +-5 %, which ``ber`` prints with the RTL's lock symbol::

   python3 dv/run.py ber --build large --scen scen/acq50.txt --seed 1

The RTL's lock symbol is the model's lock symbol moved by the distance
between the first frame starts of RTL and model, so it does not depend on the
frame content.

Before the acquisition steps and the acquired mark were specified, the reset
values of that time (``FRAME`` 0x00400200, ``ACQ`` 0x00210D51, ``THRESH``
0x000080A0) locked 20 of 100 at -20 dBFS, and the present values locked 100
of 100 at -20 dBFS but 38 at -3 dBFS, because the frequency loop ran away
while the gains settled from 0.

Input level
===========

``level`` runs one QPSK channel at a list of input levels and prints, for each,
the final AGC gain, when the AGC gain has come within 1.5 dB of it, the worst
symbol power against ``A_ref`` per block of 32 symbols, the frequency error of
the carrier front at symbols 250 to 2,000, the number of SEARCH hits and the
lock symbol::

   python3 -m dv.model.level --seed 11 --esn0 10

With seed 11 at 10 dB and an offset of 0.031 cycles per symbol, the AGC is
within 1.5 dB of its final gain by symbol 128 at every level from -45 to
-3 dBFS, the frequency error is -0.022 at symbol 500 and below 0.0003 at
symbol 2,000, the channel has one SEARCH hit, and it locks at symbol 1,070 at
every level. The worst symbol power is that of the first 352 symbols, before
the symbol gain has acquired, and no loop uses those outputs. Note that at
-3 dBFS, 8.7 % of the input samples of the trial waveform already clip at the
16-bit port, which no gain can undo.

Input steps
-----------

In ``input_step_30db.txt`` (seed 30) the level steps from -35 to -5 dBFS at
cycle 40,000 and back at cycle 80,000. The AGC gain comes within 0.25 of its
new value 9 blocks (576 symbols) after each step, and the channel stays in
LOCK with no unique word missed (``python3 -m dv.model.level --steps
dv/tests/cases/scen/input_step_30db.txt``). Over the whole run the model makes
206 symbol errors in 11,722 released symbols against about 18 expected from
theory (``python3 -m dv.model.gen``), nearly all in the two frames around each
step, while the symbol gain and the phase loop see the level change before the
AGC has corrected it. The test therefore leaves the frames within 1,024
symbols after a step out of the symbol error bound, and with the whole run the
check fails with a bound of 53.5.

Known limits
============

The AGC bypass of ``scripts/bypass.py`` changes the model's output very little
over the specified input range. With the AGC held at 0, the symbol gain alone
brings the outputs to ``A_ref``, and at 10 dB the released bits agree with the
normal model in 99.94 % at -45 dBFS and 99.98 % at -3 dBFS with a mean LLR
difference of 0.45 and 0.19 steps, and the lock symbol does not move. Only the
read of ``AGC_GAIN`` in the level tests depends on the AGC.
