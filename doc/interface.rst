=====================================
icterine-psk interface specification
=====================================

icterine-psk demodulates up to 64 PSK carriers that share one input stream. Every
clock, at most one complex sample of one channel enters at ``s_axis``. The sample
passes through a pipeline that every channel shares and that never stalls. Each
stage keeps the state of every channel in a RAM row indexed by the channel
number, so a channel's output depends only on its own input samples and its own
register writes. Soft decisions leave at ``m_axis``, six bits per coded bit,
with the channel, the modulation and a frame start flag in TUSER.

This document is what you verify against. Where a number is given here, the
reference model and the tests use that number.

Builds
======

Both builds come from one RTL source. The top module is ``ipk_demod``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - ``NUM_CH`` (channels)
     - 64
     - 8
   * - ``MAX_SPS`` (samples per symbol)
     - 32
     - 16
   * - Halfband stages
     - 3
     - 2
   * - TUSER channel field, both ports
     - 6 bits
     - 6 bits

One clock, ``clk``, runs the sample stream, the datapath and the APB port at
333 MHz. The reset ``rst_n`` is synchronous and active low.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - Input beat present
   * - ``s_axis_tdata``
     - in
     - 32
     - ``[15:0]`` I, ``[31:16]`` Q, two's complement
   * - ``s_axis_tuser``
     - in
     - 6
     - Channel number
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat present
   * - ``m_axis_tready``
     - in
     - 1
     - Output beat accepted
   * - ``m_axis_tdata``
     - out
     - 24
     - Three 6-bit LLRs, ``LLR0`` in ``[5:0]``, ``LLR1`` in ``[11:6]``, ``LLR2`` in ``[17:12]``, ``[23:18]`` zero
   * - ``m_axis_tuser``
     - out
     - 10
     - ``[5:0]`` channel, ``[7:6]`` modulation code, ``[8]`` frame start, ``[9]`` slip
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 select
   * - ``s_apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB4 write
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address, bits ``[1:0]`` ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Byte strobes; a write with any strobe low is refused
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_pready``
     - out
     - 1
     - Transfer complete
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data
   * - ``s_apb_pslverr``
     - out
     - 1
     - Transfer refused, no state changed
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled event is pending

Input stream
------------

``s_axis`` has no TREADY. A beat is taken in every cycle in which
``s_axis_tvalid`` is high. The channelizer ahead of the block must keep one rule:
a channel never has beats in two consecutive cycles. A single channel may
therefore use every second cycle, and any mix of channels may fill every cycle.

A beat is discarded, and counted in ``IN_DISCARDED``, when any of these holds:

* its channel is not below ``NUM_CH``,
* the channel is disabled,
* the channel is being applied (see Configuration),
* its channel is the channel of the beat accepted in the previous cycle.

Every other beat is accepted and counted in ``IN_ACCEPTED``. Nothing accepted
is ever lost before the output FIFOs.

The last case enforces the input rule, so no unit behind the ingress ever sees
one channel in two consecutive cycles. The rule looks at the beat accepted in
the previous cycle, not at the beat sent. In a run of beats of one channel in
consecutive cycles, a beat is discarded by the rule exactly when the beat before
it was accepted. While the channel stays enabled and is not being applied, beats
1, 3, 5 and every later odd beat of the run are accepted and the even beats are
discarded. A beat discarded by the rule also sets the ``SPACING``
event of its channel (see Counters and interrupts), even when the channel is
disabled or being applied in that cycle. The event is raised in the cycle after
the beat, the same cycle in which ``IN_DISCARDED`` counts it.

Output stream
-------------

``m_axis`` follows the AXI4-Stream rules. Once ``m_axis_tvalid`` is high, the
beat stays unchanged until ``m_axis_tready`` is high. One beat is one payload
symbol. Unique-word symbols are not output. ``m_axis_tuser[8]`` marks the first
payload symbol of a frame, and ``m_axis_tuser[9]`` marks the first payload
symbol of the first frame after a cycle slip was corrected. Within a channel,
symbols leave in the order in which they were received. Across channels the
order is free. The arbiter serves the channels with waiting symbols in
round-robin order, one symbol per turn. It fills a queue of four beats, the
first of which is on ``m_axis``. Beats in the queue keep the order in which
they were chosen and do not count toward their channel's 16 FIFO entries.

Modulations and bit mapping
===========================

Constellation points have unit magnitude and lie at the angles below. The
point index ``g`` carries the bits ``b0 b1 b2`` given by the binary reflected
Gray code of ``g``, ``b0`` being the most significant bit. ``LLR0`` belongs to
``b0``.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Code
     - Angle of point ``g``
     - Bits of point ``g``
   * - BPSK
     - 0
     - ``g * 180`` degrees
     - ``b0 = g``
   * - QPSK
     - 1
     - ``g * 90`` degrees
     - ``g = 0, 1, 2, 3`` carry ``00, 01, 11, 10``
   * - 8PSK
     - 2
     - ``g * 45`` degrees
     - ``g = 0 .. 7`` carry ``000, 001, 011, 010, 110, 111, 101, 100``

Code 3 is reserved. It behaves as QPSK and shows as 3 in
``m_axis_tuser[7:6]``. Unused LLR fields are zero.

Frames
======

A frame is ``FRAME_LEN`` symbols: the unique word of ``UW_LEN`` symbols followed
by ``FRAME_LEN - UW_LEN`` payload symbols. UW symbol ``i`` is ``+1`` when bit
``i`` of the UW pattern is 0 and ``-1`` when it is 1. Both points exist in every
modulation, so the unique word looks the same whatever the modulation.
``UW_LEN`` is a multiple of 4 from 16 to 64, and ``FRAME_LEN`` is 128 to 8191.
Other values of ``UW_LEN`` and ``FRAME_LEN`` are not allowed.

Soft decisions
==============

For a received symbol ``y``, amplitude ``A`` and complex noise variance
``sigma2`` (both estimated on the unique word), the demapper computes the
max-log LLR of bit ``b``::

   L_b = (2 A / sigma2) * ( max over s with b = 0 of Re(y conj(s))
                          - max over s with b = 1 of Re(y conj(s)) )

A positive LLR favours bit value 0. The output field is
``sat(round(L_b / 2^(LLR_SHIFT - 2)), -31, +31)`` in two's complement, with
halves rounded away from zero, so the default ``LLR_SHIFT = 3`` gives a step of
2 nats. The value -32 is never output.

Processing chain
================

The stages are listed in pipeline order. Each paragraph states what the stage
computes for one channel. The RTL uses fixed point. The reference model uses
floating point with the same structure and the same delays in symbols.

Ingress and AGC
---------------

The ingress scales each accepted sample to 12 bits with the channel's gain,
``x_out = sat(round(x_in * 2^G / 16))``, so ``G = 0`` keeps the top 12 of the 16
input bits. The gain is applied as a shift by ``floor(G)`` and a 16-bit mantissa
``round(2^(15 + f))`` for the fraction ``f`` of ``G``, and the result is rounded
half up. ``G`` is in log2 units, with a resolution
of 1/64 and a range of -8 to +16, and starts at 0 when the session starts. The
channel's accepted samples are grouped in blocks of 256. Over block ``b`` the
ingress measures the mean power ``P_b`` of its 12-bit output and its log2
``L_b`` (approximation error at most 0.05). The gain for block ``b + 2`` is::

   G(b+2) = clamp( G(b+1) + (T - L_b) / 2 * 2^-AGC_SHIFT , -8, +16 )

where ``T = log2(2048^2) - AGC_TARGET / 16`` is the target power. The step is
rounded half up to the 1/64 resolution, and the log2 of a zero power is taken
as 0. With the
default ``AGC_TARGET = 0x70`` the output sits 21 dB below full scale. The AGC
holds the total power of the channel's input band, noise included.

The first two updates of a session form an acquisition step. The update from
block 0 applies the whole correction without ``AGC_SHIFT``, and the update from
block 1 leaves the gain unchanged, because block 1 was still measured with the
start gain::

   G(2) = clamp( G(1) + (T - L_0) / 2 , -8, +16 )        G(3) = G(2)

From block 2 on, the rule above applies. The gain therefore reaches the target
to within the clipping and log2 errors from input sample 512 of the session,
whatever the input level between -45 and -3 dBFS, and later steps of the level
are followed at the rate set by ``AGC_SHIFT``.

Decimator
---------

Three halfband stages A, B and C (two in the small build, B and C) each halve the
sample rate. A channel uses ``k`` stages, the last ``k`` of the chain, with
``k`` chosen from its samples per symbol ``SPS``:

.. list-table::
   :header-rows: 1

   * - ``SPS``
     - ``k``
     - Stages used
   * - 2.0 to below 4.0
     - 0
     - none
   * - 4.0 to below 8.0
     - 1
     - C
   * - 8.0 to below 16.0
     - 2
     - B, C
   * - 16.0 to 32.0
     - 3
     - A, B, C

After decimation the ratio is ``r = SPS / 2^k``, from 2.0 to 4.0. A 19-tap
non-decimating anti-alias filter follows when ``SPS`` is 187,904,819 * 2^k or
more. This code is 2.8 in Q6.26 rounded to nearest, so a ratio that software
writes as 2.80 (187,904,819, just below 2.8) takes the filter. A decimating
stage outputs the filtered sample for every second input sample of the channel,
the first output coming with the second input sample of the session. Delay
lines start at zero. The coefficients, in Q1.15 and symmetric (``h[n-1-i] =
h[i]``), are listed from ``h[0]`` to the centre tap:

.. list-table::
   :header-rows: 1

   * - Filter
     - Taps
     - ``h[0]`` to centre
   * - A
     - 7
     - -1068, 0, 9260, 16384
   * - B
     - 11
     - 254, 0, -1766, 0, 9704, 16384
   * - C
     - 19
     - 72, 0, -334, 0, 1020, 0, -2711, 0, 10145, 16384
   * - Anti-alias
     - 19
     - 447, 0, -785, 0, 1527, 0, -3117, 0, 10306, 16012

Each filter output is rounded half up to 12 bits and then saturated. In the
small build, ``SPS`` of exactly 16.0 uses stages B and C and the anti-alias
filter.

Timing front
------------

The timing front resamples the channel to two samples per symbol with a cubic
Lagrange interpolator. Let ``x[n]`` be the channel's decimated samples, ``x[n] =
0`` for ``n < 0``. When ``x[n]`` arrives, the front interpolates between
``x[n-2]`` and ``x[n-1]`` at the fraction ``mu`` from ``x[n-2]``::

   y = c0 x[n-3] + c1 x[n-2] + c2 x[n-1] + c3 x[n]
   c0 = -mu (mu - 1) (mu - 2) / 6
   c1 =  (mu + 1) (mu - 1) (mu - 2) / 2
   c2 = -(mu + 1) mu (mu - 2) / 2
   c3 =  (mu + 1) mu (mu - 1) / 6

The timing NCO holds ``tau``, the time of the next output in input samples
measured from ``x[n-2]``, 2 integer and 30 fraction bits, zero at the session
start. For each input sample the front emits an output with ``mu = tau`` while
``tau < 1`` and adds the current output interval ``T`` to ``tau`` after each
output; it then subtracts 1. Because ``T`` is at least 0.9998, an input sample
yields zero, one or two outputs. Outputs alternate between on-time and mid,
starting with an on-time output numbered symbol 0. The symbol number counts
on-time outputs modulo 2^16. A mid output carries the number of the on-time
output before it.

``T`` is ``T_nom = r / 2`` until the front has emitted on-time output 16 of the
session. From then on, when the front emits on-time output ``n``, it loads
``T = T_{n-16}``, the value that the timing back computed from the matched
filter output of symbol ``n - 16``, and uses it for the interval that follows
output ``n``, also within the same input sample.

The interpolator works in integers, and the reference model of the unit test
reproduces it bit for bit. ``mu`` is truncated to ``m = floor(mu 2^16)``, the
top 16 fraction bits of ``tau``. With ``floor`` rounding toward minus infinity
and ``x`` the 12-bit input samples, each of I and Q is computed as::

   s(x) = floor((43691 x + 512) / 2^10)
   w1   = floor((256 x[n-1] - 128 x[n-2] - 2 s(x[n-3]) - s(x[n]) + 16) / 32)
   w2   = 4 (x[n-3] + x[n-1] - 2 x[n-2])
   w3   = floor((128 x[n-2] - 128 x[n-1] - s(x[n-3]) + s(x[n]) + 16) / 32)
   m2   = floor(m^2 / 2^16)
   u    = floor(w3 m / 2^14)
   y    = floor((2^19 x[n-2] + 2^18 + w1 m + w2 m2 + floor(u m2 / 4)) / 2^19)

``s(x)`` is ``x / 6`` in units of 1/256, and ``w1``, ``w2`` and ``w3`` are the
linear, square and cubic coefficients of the polynomial in ``mu``, in units of
1/8. No intermediate value overflows. ``y`` is then saturated to -2048 to 2047.
Over the unit test vectors (``make unit UNIT=timing_front``) the result stays
within 0.55 LSB of the Lagrange formula above.

Carrier front
-------------

The carrier front multiplies every interpolated sample by ``exp(-j 2 pi
theta)``, where ``theta`` is the carrier phase in cycles. ``theta`` starts at 0
and advances by ``f / 2`` after every interpolated sample, ``f`` being the
frequency in cycles per symbol::

   f = f_off + f_loop

``f_loop`` is 0 until on-time output 16 of the session. At on-time output
``n`` (``n >= 16``) it becomes ``F_{n-16}``, the value that the carrier back
computed for symbol ``n - 16``, and the new ``f`` is used for the advance that
follows that on-time sample. A mid sample ahead of it in the same slot still
advances with the previous ``f``. ``f_off`` starts at 0. A phase step posted by the frame sync for
symbol ``S`` is applied just before the on-time sample of symbol ``S`` is
rotated: ``theta`` increases by the step's phase, and ``f_off`` is either
increased by the step's frequency or, for a loop restart, set to 0, with the new
``f_off`` used from the advance that follows that sample.

Matched filter and symbol gain
------------------------------

The matched filter is a 33-tap root-raised-cosine filter at two samples per
symbol. Its coefficients are one of four sets loaded over APB, chosen per
channel by ``RRC_SET``. A set holds ``h[0]`` to ``h[16]`` in Q1.15, ``h[16]``
being the centre tap and ``h[32-i] = h[i]``. On each visit the filter shifts the
slot's zero, one or two samples into the channel's delay line (zeros at the
session start) and computes one output: for the on-time sample when the slot
carries one, otherwise for the slot's single mid sample. A mid sample that
shares a slot with an on-time sample therefore has no output. The output for
sample ``m`` is centred on sample ``m - 16``, so it belongs to symbol
``n - 8``, where ``n`` is the symbol number of sample ``m``.

Every output is multiplied by the channel's symbol gain ``2^Gs``, with ``Gs`` in
log2 units, resolution 1/64, starting at 0 and held between -8 and +8, and is
rounded to 12 bits with saturation. The symbol gain works in blocks of
32 on-time outputs, numbered from 0 at the session start. On-time output ``n``
is the output computed when on-time sample ``n`` arrives, and it belongs to
symbol ``n - 8`` (``y_{n-8}`` where outputs are named by symbol). A mid output
takes the gain of the block of the on-time output before it, so the mid output
just before the first on-time output of a block still takes the old block's
gain. From the mean power ``Ps`` of block ``c`` after the gain, the gain for
block ``c + 2`` is::

   Gs(c+2) = Gs(c+1) + (log2(A_ref^2) - log2(Ps)) / 4

with ``A_ref = 512`` on the 12-bit output scale. Detector gains are stated for
outputs at this reference. Each update is rounded half up to the 1/64
resolution before the limit is applied.

The symbol gain waits for the AGC acquisition step, which reaches the matched
filter by on-time output 288 at every ``SPS`` from 2.0 up. The updates from
blocks 0 to 8 leave ``Gs`` at 0. The update from block 9 applies the whole
correction, ``Gs(11) = Gs(10) + (log2(A_ref^2) - log2(Ps)) / 2``, and the
update from block 10 leaves ``Gs`` unchanged. The rule above applies from
block 11 on.

Every on-time output from on-time output 352 of the session on, that is from
block 11 and symbol 344, is marked as acquired. The mark travels with the
output to the timing back, the carrier back and the frame sync, which ignore
outputs without it as stated in their sections. Mid outputs carry no mark.
Before the mark, the level of the outputs can be off by the whole input range,
and the frequency discriminator, whose gain grows with the eighth power of the
amplitude for QPSK, would throw the carrier loop far beyond its range.

Every on-time output also carries a level hold, which the timing back and the
carrier back obey. The frame sync uses it, with saturated outputs, only to
judge a frequency refinement (see Carrier handover). The hold is set for
the on-time
outputs of block ``c + 2`` when the update computed from block ``c``, from
block 11 on, exceeds 1/2 in magnitude after rounding, that is when the mean
power of block ``c`` lies more than about 6 dB from ``A_ref^2``. Blocks 0 to
12 are never held. An output is called large when its I or Q component lies
outside -1024 to 1023, twice ``A_ref``.

Both rules keep the loops within their stable range after a step of the input
level. The detector gains scale with the level, the Gardner detector's with its
square, and with the 16-symbol loop delay the timing loop at ``BLT`` 0.005 is
stable up to a level 8.2 dB above ``A_ref`` (5.0 dB at ``BLT`` 0.01, the
carrier loop 24.9 dB at 0.002 and 10.2 dB at 0.01, from ``python3 -m
dv.model.stability``). After a 30 dB step up the outputs clip at four times
``A_ref`` until the symbol gain has caught up, about three blocks later, and
the first outputs after the step come before any block power that shows it,
so only the large test can stop their updates.

Timing back
-----------

The Gardner detector works on on-time outputs ``y_j`` and the mid output
``y_{j-1/2}`` between ``y_{j-1}`` and ``y_j``::

   e_j = Re( conj(y_{j-1/2}) (y_{j-1} - y_j) ) / A_ref^2

``e_j`` is negative when the on-time samples are late. When the mid output is
missing, when ``y_{j-1}`` is not from this session, when ``y_j`` is not
marked as acquired by the symbol gain, when ``y_j`` carries the level hold, or
when ``y_j`` or ``y_{j-1/2}`` is large, there is no update: ``e_j`` is treated
as absent. The PI filter gives::

   v_j = Kp_t e_j + I_j          I_{j+1} = I_j + Ki_t e_j

and the back writes ``T_j = T_nom (1 + v_j)`` into the timing ring for symbol
``j``. ``v_j`` is limited to +-1/32 and the integrator to +-1/16, which keeps
``T`` close enough to ``T_nom`` that an input sample never yields more than two
outputs. Without an update, ``v_j = I_j``. The gains are ``TLOOP.KP`` and
``TLOOP.KI`` in tracking, each multiplied by ``2^T_BOOST`` and ``2^(2 T_BOOST)``
in acquisition. A gear change posted by the frame sync for symbol ``S`` takes
effect at the first on-time output ``j`` with ``(j - S) mod 2^16 < 2^15``.

Carrier back
------------

The carrier back works on on-time outputs. In frequency mode it uses the
delay-and-multiply discriminator with the modulation removed by the ``M``-th
power, ``M`` being 2, 4 or 8::

   e_j = Im( (y_j conj(y_{j-1}))^M ) / A_ref^(2M)
   I_{j+1} = I_j + K_f e_j          F_j = I_j

The discriminator is formed as ``r = u_j conj(u_{j-1})`` and ``e_j = 2 Re(r)
Im(r)``, where ``u_j = (y_j / A_ref)^(M/2)`` comes from successive complex
squarings. Each square and ``r`` are held to +-32 in each component, and
``e_j`` is held to +-32 for BPSK and QPSK and to +-4 for 8PSK, so one large
sample cannot throw the integrator far, and for 8PSK not towards the false
point below. For an output ``y_j`` that is not marked as acquired, ``e_j`` is
0, so the integrator holds its start value of 0 until the symbol gain has
acquired.

For 8PSK, ``e_j`` is also 0 for the first 256 outputs that carry the acquired
mark, on-time outputs 352 to 607 of the session (symbols 344 to 599). The
eighth-power discriminator pulls towards a false point at 1/8 of the symbol
rate once the integrator lies more than 1/16 from the carrier. While the
timing loop settles after the mark, the amplitudes and timing errors of the
outputs are far from their final values, and the discriminator's mean over
them can point away from the carrier. At the reset ``FLL_GAIN``, whose ``K_f
Kd`` is 2^-6 for 8PSK, that walk can carry the integrator past 1/16 from a
carrier offset of 0.04 to 0.05 cycles per symbol, so the 8PSK loop starts
only once the timing loop has settled.

For an output ``y_j`` that carries the level hold or is large (see the symbol
gain), ``e_j`` is 0 in every mode, so the integrator holds and ``F_j = I_j``.

In the two phase modes it uses the decision-directed detector, with ``d_j`` the
nearest constellation point of unit magnitude::

   e_j = Im( y_j conj(d_j) ) / A_ref
   F_j = I_j + Kp_c e_j              I_{j+1} = I_j + Ki_c e_j

``K_f`` is ``ACQ.FLL_GAIN``. ``Kp_c`` and ``Ki_c`` are ``CLOOP.KP`` and
``CLOOP.KI`` in phase tracking mode, and multiplied by ``2^C_BOOST`` and
``2^(2 C_BOOST)`` in phase acquisition mode. The integrator ``I`` is in cycles
per symbol and carries over from frequency to phase mode. The back writes
``F_j`` into the carrier ring for symbol ``j``. In hold mode the integrator
stays as it is and ``F_j = I_j``. Frequency mode is the mode at the session
start. Mode changes come from the frame sync at a posted symbol.

Acquisition hands the carrier over from the frequency loop to the phase loop
in steps that the frame sync posts (see Carrier handover). The frequency loop
runs until the search hit, and the loop is in hold mode from there on. The
first unique word found in VERIFY gives a frequency estimate from its
quarters. In the refined handover the two unique words after it refine that
estimate from the phase that the held carrier turned in between, and the
phase loop starts only then, in phase acquisition mode for one frame and then
in phase tracking mode. In the direct handover the phase loop starts after
the first unique word.

A decision-directed loop pulls in a frequency error without a slip only
within its lock-in range, which shrinks with the modulation order because the
detector repeats every ``1 / M`` cycle. The table gives the frequency error
left at each step for QPSK under the target 3 conditions (Es/N0 6 dB, carrier
offsets spread evenly from -5% to +5% of the symbol rate, 200 ppm, 4 samples
per symbol, -20 dBFS, 300 trials from seed 1, ``FRAME_LEN`` 256 and
``UW_LEN`` 32). The figures come from a run of the reference model before
the refinement was added to it.

.. list-table::
   :header-rows: 1

   * - Frequency error in cycles per symbol
     - Median of the magnitude
     - 90th percentile
     - 99th percentile
     - Largest
   * - Frequency loop at the search hit
     - 0.0082
     - 0.0148
     - 0.0178
     - 0.0186
   * - After the estimate of the first unique word
     - 0.00084
     - 0.0021
     - 0.0033
     - 0.0039

The lock-in range below is the largest frequency error, of 0.0002, 0.0004,
0.0006, 0.0008, 0.001, 0.0015, 0.002, 0.003, 0.004 and 0.006 cycles per
symbol, that at least 90% of 200 loops pull in without a slip. Each loop starts
with ``I`` at 0 and a random phase inside the decision region of one point,
runs on symbols alone with the 16-symbol loop delay and the reset value of
``CLOOP`` rounded to the register fields, and is judged after 1,024 symbols
(2,048 in phase tracking mode). A dash means that 0.0002 is already out of
range. The noisy columns use the Es/N0 at which each modulation reaches an SER
of about 1e-2, and 6 dB for QPSK.

.. list-table::
   :header-rows: 1

   * - Gear
     - BPSK, no noise
     - BPSK, 4.3 dB
     - QPSK, no noise
     - QPSK, 6 dB
     - 8PSK, no noise
     - 8PSK, 13 dB
   * - Phase tracking
     - 0.0010
     - 0.0006
     - 0.0008
     - ``-``
     - 0.0004
     - ``-``
   * - ``C_BOOST`` 1
     - 0.0020
     - 0.0010
     - 0.0015
     - 0.0002
     - 0.0008
     - 0.0002
   * - ``C_BOOST`` 2 (reset value)
     - 0.0040
     - 0.0015
     - 0.0020
     - 0.0004
     - 0.0010
     - 0.0002

The error after the first unique word lies outside the range of every gear at
6 dB in most trials, so a phase loop started there slips from frame to frame.
In the same run, 107 of the 300 trials turned their phase by a quarter cycle
more than twice in the 24 frames after lock. The refinement leaves an error
within the range of the acquisition gear unless it takes the wrong whole turn,
which leaves about ``1 / FRAME_LEN`` that no gear pulls in. At 6 dB the
tracking gear pulls in 0.0002 in only 86% of the loops, so the refinement and
one frame of the acquisition gear must both come before it.

The table gives the error left by the refinement at ideal timing, with the
offset at the search hit spread evenly over +-0.015 cycles per symbol and
50,000 trials per row, from ``python3 scripts/refine_budget.py``. The phase
error of the first unique word is carried into the refinement words, as the
step at its ``S`` carries it. A trial counts when all three unique words pass
the found test at the reset ``VERIFY_TH``. The right-turn columns give the magnitude of the error over
the trials with the right turn count.

.. list-table::
   :header-rows: 1

   * - ``UW_LEN``, ``FRAME_LEN``, Es/N0
     - Error after the first unique word, rms
     - Wrong turns
     - Right turns, 90th percentile
     - Right turns, 99th percentile
   * - 32, 256, 6 dB
     - 0.00121
     - 0.52%
     - 0.000098
     - 0.000155
   * - 32, 256, 4.3 dB
     - 0.00149
     - 2.34%
     - 0.000119
     - 0.000192
   * - 16, 128, 6 dB (direct handover)
     - 0.00352
     - 5.54%
     - 0.000263
     - 0.000411
   * - 32, 512, 6 dB (direct handover)
     - 0.00122
     - 16.20%
     - 0.000049
     - 0.000078

The last two rows show why the refinement is limited to the range given under
Carrier handover. A wrong turn is caught by the recovery described there, at
the cost of the frames released with slips before it and four frames that
are not released.

Loop delay
----------

In both loops, the correction computed from the matched-filter output of symbol
``j`` takes effect at the front with on-time output ``j + 16``. The loop delay,
matched filter included, is therefore 16 symbols for every channel and every
slot pattern. The rings hold 16 entries per channel. The RTL must write ring
entry ``j`` before the front reads it, for any slot pattern, and an assertion
checks this.

Loop gains
----------

A gain field is 16 bits: ``[7:0]`` mantissa ``M`` and ``[12:8]`` exponent
``E``, with the value ``M * 2^-(E + 8)``. ``[15:13]`` are reserved and read as
written. Gains for a noise bandwidth ``BLT`` follow the standard second-order
design with damping 0.707 and a detector slope ``Kd`` at ``A_ref``::

   theta = BLT / (zeta + 1 / (4 zeta))
   Kp = 4 zeta theta / ((1 + 2 zeta theta + theta^2) Kd)
   Ki = 4 theta^2 / ((1 + 2 zeta theta + theta^2) Kd)

The slopes, measured on the reference model at ``A_ref`` with roll-off 0.20,
are 0.5813 per symbol for the Gardner detector, ``2 pi`` per cycle for the
decision-directed detector, and 12.57, 25.13 and 50.18 per cycle per symbol for
the frequency discriminator at ``M`` = 2, 4 and 8. The reset values of
``TLOOP``, ``CLOOP`` and ``ACQ`` give ``BLT`` = 0.005 for timing at roll-off
0.20 and 0.002 for the carrier with QPSK, acquisition boosts of 1 and 2, and a
frequency-loop gain ``K_f Kd`` of 2^-7 per symbol with QPSK (2^-8 with BPSK
and 2^-6 with 8PSK).

The Gardner detector takes its timing information from the band edge, so its
slope grows almost in proportion to the roll-off. You must compute ``TLOOP``
with the slope at the channel's roll-off, 0.5813 times the ratio in the table
below, taken linearly between the listed roll-offs and in proportion to the
roll-off below 0.05. Only then does the loop have the ``BLT`` and the damping
it was designed for. With the slope of roll-off 0.20, a channel at roll-off
0.05 would get 0.22 of its design gain, a damping of about 0.33 and 32 degrees
of phase margin. The ratios are measured on 4 x 40,000 noise-free QPSK symbols
by ``python3 scripts/gardner_rolloff.py``, which fails when one of them drifts
by more than 3% from the table.

.. list-table::
   :header-rows: 1

   * - Roll-off
     - 0.05
     - 0.10
     - 0.15
     - 0.20
     - 0.25
     - 0.30
     - 0.35
     - 0.50
     - 0.75
     - 1.00
   * - Gardner slope over the slope at 0.20
     - 0.220
     - 0.482
     - 0.745
     - 1.000
     - 1.248
     - 1.490
     - 1.728
     - 2.413
     - 3.438
     - 4.265

Below roll-off 0.20 the default timing ``BLT`` is 0.002 instead of 0.005.
The detector's self-noise near DC does not fall with the roll-off as its slope
does, so at the same ``BLT`` the timing jitter at roll-off 0.05 is 2.2 times
that at 0.20 (7.4% against 3.3% of a symbol at ``BLT`` 0.005 and Es/N0 8.22
dB, ``python3 scripts/gardner_rolloff.py``). At ``BLT`` 0.002 it is 4.3%.

Both loops must be stable with the 16-symbol loop delay for ``BLT`` up to 0.01,
with the gains above rounded to the register fields. The gains in acquisition,
with ``T_BOOST`` and ``C_BOOST`` applied, must also stay within those of a
``BLT`` of 0.01. Larger settings are not allowed. In the symbol index, the
carrier loop has the characteristic equation::

   z^16 (z - 1)^2 + Kd (Kp (z - 1) + Ki) = 0

The Gardner detector responds to the mid sample, half a symbol before the
on-time sample, so the timing loop's open-loop gain carries an extra factor
``(z + 1) / 2z``. The table gives the largest closed-loop pole radius, the phase
margin and the noise bandwidth that the loop really has with the delay.

.. list-table::
   :header-rows: 1

   * - ``BLT``
     - Pole radius, carrier
     - Pole radius, timing
     - Phase margin, carrier (deg)
     - Phase margin, timing (deg)
     - Noise bandwidth, carrier and timing
   * - 0.001
     - 0.9986
     - 0.9986
     - 62.7
     - 62.7
     - 0.0011, 0.0010
   * - 0.002
     - 0.9972
     - 0.9972
     - 59.9
     - 59.8
     - 0.0022, 0.0022
   * - 0.005
     - 0.9925
     - 0.9925
     - 51.5
     - 50.9
     - 0.0065, 0.0066
   * - 0.010
     - 0.9820
     - 0.9819
     - 37.9
     - 37.0
     - 0.018, 0.019

Both loops are stable at every ``BLT`` up to 0.01. The carrier loop stays
stable up to 0.024 and the timing loop up to 0.023. At 0.01 the delay leaves 37
degrees of phase margin and nearly doubles the noise bandwidth, which is why
the acquisition boosts stop there. The frequency loop, whose discriminator
spans two symbols, has ``z^18 - z^17 + Kf Kd = 0`` and a largest pole radius
of 0.9909 at the default gain. A 10-degree carrier phase step through the
reference model at ``BLT`` 0.01 follows the linear loop with the 16-symbol
delay within 0.15 degrees rms and undershoots by 4.5 degrees against 4.2
predicted. A symbol-rate step of 5,000 ppm at ``BLT`` 0.01 peaks at 19.5 % of a
symbol against 18.1 % predicted and settles, although the self-noise of the
Gardner detector is too large to confirm the delay from it.
``python3 -m dv.model.stability`` computes these figures and fails when a loop
is unstable at or below 0.01.

Frame sync
----------

The frame sync works on on-time outputs, numbered by symbol, in one of three
states per channel: SEARCH, VERIFY and LOCK. ``N`` is ``UW_LEN``, and the
unique word is split into four quarters of ``N / 4`` symbols.

In SEARCH it keeps the hard decisions ``h_j = sgn(Re y_j) + i sgn(Im y_j)``
(``sgn(0) = +1``) of the last ``N`` symbols. For each symbol ``j`` it forms the
quarter correlations ``p_m = sum u_i h_{j-N+1+i}`` over the quarter ``m`` and
the metric ``Lambda = sum |p_m|``, with ``|a + ib|`` approximated as
``max(|a|, |b|) + min(|a|, |b|) / 2``. A hit, when ``Lambda >= SEARCH_TH * 1.5 N /
256``, at least ``N`` symbols of the session have been seen and ``y_j`` is
marked as acquired by the symbol gain, moves to VERIFY
with the next unique word expected to end at ``E = j + FRAME_LEN``. The frame
sync also switches the carrier back to hold mode at ``j + 24``. The frequency
is then constant over the unique word that VERIFY measures, so the frequency
error found there is the whole correction, and no part of it is counted twice.

In VERIFY and LOCK it accumulates, over the expected unique word
``E - N + 1 .. E``, the soft quarter correlations ``P_m = sum u_i y_i`` and the
power ``W = sum |y_i|^2``. At ``E`` it forms ``C = P_0 + P_1 + P_2 + P_3``. The
unique word is found when ``|C|^2 >= VERIFY_TH * W * N / 256``.

In LOCK the quarters also locate a phase jump inside the unique word. For each
quarter boundary ``m`` = 1, 2, 3 the frame sync forms ``D_m = P_m
conj(P_{m-1})`` and finds a jump at ``m`` when ``2^s |Im D_m| > Re D_m``, with
``s`` = 0, 1 and 2 for BPSK, QPSK and 8PSK. This is a turn of more than
``atan(2^-s)`` (45, 26.6 and 14.0 degrees) from one quarter to the next, a
little more than a quarter of the smallest slip of the modulation. ``J`` is
the last boundary with a jump, and 0 when there is none. ``J`` is always 0 in
VERIFY, in the hold stages of the carrier handover and in its Pull-in stage
while the level flag is set (see Carrier handover). The quarters from ``J`` on
give::

   C_J = P_J + ... + P_3          N_J = (4 - J) N / 4

so that ``C_J = C`` and ``N_J = N`` when there is no jump. The found test above
always uses the whole ``C``. When the unique word is found:

* ``A = |C_J| / N_J`` and ``sigma2 = W / N - A^2``, both kept for the demapper.
  ``sigma2`` is never taken below ``A^2 / 1024``.
* In VERIFY: the frequency error is ``df = arg(sum_{m=1..3} P_m conj(P_{m-1})) /
  (2 pi N / 4)`` cycles per symbol and the phase at ``E`` is ``ph = arg(C) / (2
  pi) + df (N - 1) / 2``. The frame sync posts a phase step for ``S = E + 24``
  with phase ``ph + df * 24`` and frequency ``df`` and moves to LOCK. Because
  the unique word is known data, ``arg(C)`` has no M-fold ambiguity. The mode
  of the carrier back from ``S`` on is set by the handover (see Carrier
  handover).
* In LOCK: the residual phase ``ph = arg(C_J) / (2 pi)`` is rounded to the
  nearest multiple ``k / M``. A nonzero ``k`` is a cycle slip. For BPSK and
  QPSK the frame sync posts a phase step of ``k / M`` when ``k`` is nonzero,
  and for 8PSK a step of ``ph`` at every found unique word, both for ``S = E +
  24``. It rotates the payload symbols ``E + 1 .. S - 1`` by the same amount
  itself, since they passed the carrier front before the step. The unique
  words of the refinement and a restart word are handled as stated under
  Carrier handover instead.

At the first unique word found in LOCK, whatever its part in the handover, the
timing back switches to tracking gains at ``S``.

A cycle slip is counted once, at the found unique word in LOCK whose ``k`` is
nonzero. That unique word advances ``SLIPS`` by one, raises one SLIP event and
sets the slip flag on the first payload symbol of the frame that follows it.
The step at ``S`` and the rotation of ``E + 1 .. S - 1`` remove the jump, so
later unique words do not see it again. A slip before the unique word turns
every quarter alike and gives ``J = 0``. A slip after ``E`` is found at the
next unique word, before which it then lies. A slip part-way through a quarter
turns that quarter part of the way and shows as a jump at one or both of its
boundaries. ``J`` is then the later boundary and ``C_J`` carries the whole
turn, except in the last quarter, where ``k`` can come out 0 and the rest of
the slip is found at the next unique word. A slip inside the unique word that
takes ``|C|^2`` below the found threshold makes the unique word a miss, with no
step and no slip counted, and is found at the next unique word.

When the unique word is not found, VERIFY returns to SEARCH and switches the
carrier back to frequency mode at ``S``. In LOCK the miss is
counted, and after ``MISS_LIMIT`` consecutive misses the channel returns to
SEARCH. ``MISS_LIMIT`` 0 acts as 1. The carrier loop then restarts at ``S``:
frequency mode, integrator 0, ``f_off`` 0, acquisition gains for the timing
loop.

In LOCK the payload after each expected unique word is released to the
demapper, with the frame start flag on its first symbol. The exceptions are
the payload after the unique word that moved the channel into LOCK, after each
unique word of the refinement, after a restart word and after a unique word
missed in a hold stage (see Carrier handover). A frame whose unique word was
missed in the pull-in or track stage is released while the channel stays in
LOCK.

The timing loop can slip by a whole symbol in LOCK, mostly at low Es/N0.
Every later unique word then ends a symbol or two before or after its expected
end, where the soft correlation misses it, and the payload that follows is
shifted. The hard-decision correlator of SEARCH runs in every state, so the
frame sync tests a missed unique word with it. ``H_j`` is true when the metric
``Lambda`` of the ``N`` symbols that end at ``j`` reaches the search
threshold, with the fields in force at symbol ``j``. A unique word of 32
symbols or more, missed at ``E`` in a way that leaves the channel in LOCK, is
handled as follows:

* When ``H_E`` is true, the alignment is confirmed and the payload that follows
  is released, as above.
* When ``H_E`` is false, the payload that follows is not released. If exactly
  one of ``H_(E-2)``, ``H_(E-1)``, ``H_(E+1)`` and ``H_(E+2)`` is true, the
  frame sync moves the frame timing by that offset ``d`` at ``E + 2``. The
  next unique word is then expected to end ``d`` symbols away from the end
  expected before the move, and the soft correlation window moves with it. If
  none or more than one is true, the frame timing stays.

The frame timing is not moved while a held commit of the channel waits for an
apply symbol ``A`` later than ``E + 2`` that was decided at ``E + 2`` or
earlier, which is the case ``A = E + FRAME_LEN + 1``. That apply symbol was
placed from the old timing, so the move waits for the next miss, at ``A - 1``,
and the slip costs one more frame, or the lock when ``MISS_LIMIT`` is 2. A
commit applied at ``E + 1`` does not hold the move back. Its apply sets the
next expected end from ``E`` with the new ``FRAME_LEN`` (see Apply at the unique
word), and the move at ``E + 2`` is added to that end. Nothing is moved in
VERIFY, at a found unique word or at a miss that returns the channel to
SEARCH, so a move needs ``MISS_LIMIT`` of 2 or more. A net timing slip of more
than two symbols between two unique words is not moved and ends the lock. A
move leaves the carrier and timing loops, the amplitude, the noise estimate
and the rotation as they were. It counts only as the miss that it follows, in
``UW_MISSES``, and raises no event of its own. At the output it shows as one
frame that is not delivered.

The rule withholds a frame only where the soft and the hard correlation both
miss an expected unique word, which at the SER 1e-2 points of the symbol error
rate target happens almost only after a slip. In the reference model run of
``ser_sps28.txt`` at seed 1 (``python3 -m dv.model.gen``), the QPSK and 8PSK
channels at 8.22 and 13.55 dB miss none of the more than 500 unique words that
each meets in LOCK, and the BPSK channel at 4.32 dB misses only the unique
words after its two timing slips. A slip then costs one frame when the first
missed unique word is found beside its expected end, and one more frame for
each further miss.

A timing slip inside a unique word can leave the word found with its last
quarters one symbol off. Those quarters no longer correlate and look like a
phase jump, and ``C_J`` would give a false cycle slip. A jump in LOCK (``J >
0``) therefore counts only when ``A_J = |C_J| / N_J`` is at least three
quarters of the amplitude ``A`` of the last found unique word. The quarters of
the reset pattern keep about half of ``A`` one symbol off, and a true slip
keeps all of it in the quarters after the jump. A found unique word whose jump
does not count clears the miss count, sets the next expected end to ``E +
FRAME_LEN`` and counts for the carrier handover as a found unique word with no
slip. The frame sync posts no step for it, counts no slip, keeps ``A``,
``sigma2`` and the rotation of the last found unique word, and withholds the
payload that follows. The next unique word is then missed and tested as above. A true slip
part-way through the last quarter can fail the test as well, and it is then
counted at the next unique word, a frame late.

Every frame released after a found unique word carries the rotation that the
word shows. A timing slip in the payload, or in a unique word that is still
found and whose jump counts or that shows no jump, is seen only at the next
unique word, when the frame that follows the slip has been released. That
frame's payload is shifted by one symbol from the slip on, and the rule cannot
withhold it.

The hard decisions are trusted only on a unique word of 32 symbols or more.
For a shorter word the payload after every missed unique word is withheld and
the frame timing never moves, so a slip there ends in a loss of lock as before.
At ``UW_LEN`` 16 the reset pattern passes the search threshold for several
percent of the windows one symbol after its own position and for a large share
of windows that hold data only, so ``H_E`` would release shifted frames and a
wiped unique word would move the timing. From 32 symbols on, the test still
relies on a pattern whose hard metric one or two symbols away from its own
position stays well below the search threshold, whatever the data next to it.
With a pattern that correlates strongly at those offsets, a miss that no slip
caused can move the frame timing, and the next unique word then moves it back
at the cost of one more miss and one more frame.

Carrier handover
----------------

The frame sync hands the carrier of a channel in LOCK over from the frequency
loop to the phase loop in one of two ways, chosen at the VERIFY unique word
and again at each restart word (below), from the ``MOD``, ``UW_LEN`` and
``FRAME_LEN`` that are active for that word. The refined handover is used
when ``FRAME_LEN`` is at most the limit in the table, and the direct handover
otherwise.

.. list-table::
   :header-rows: 1

   * - ``UW_LEN``
     - Largest ``FRAME_LEN``, BPSK and QPSK
     - Largest ``FRAME_LEN``, 8PSK
   * - 16
     - none
     - 200
   * - 20
     - none
     - 272
   * - 24
     - 160
     - 360
   * - 28
     - 208
     - 456
   * - 32
     - 256
     - 560
   * - 36
     - 304
     - 664
   * - 40
     - 352
     - 776
   * - 44
     - 408
     - 904
   * - 48
     - 464
     - 1024
   * - 52
     - 520
     - 1160
   * - 56
     - 584
     - 1296
   * - 60
     - 648
     - 1432
   * - 64
     - 720
     - 1576

The limits keep the rate of wrong turns of the refinement at or below 0.6%
at Es/N0 6 dB for BPSK and QPSK and at 13 dB for 8PSK, with the frequency
error at the search hit within +-0.015 cycles per symbol.
``python3 scripts/refine_budget.py`` checks every limit and fails when one
exceeds 0.6%. At a lower Es/N0 the rate rises (2.34% for BPSK at 4.3 dB,
``UW_LEN`` 32 and ``FRAME_LEN`` 256), and the recovery below catches the
wrong turns. The figures hold for three unique words with the same fields,
which the rule for held commits below ensures.

Direct handover
~~~~~~~~~~~~~~~

The carrier back switches to phase acquisition mode at ``S`` of the VERIFY
unique word or restart word, and the channel enters the pull-in stage below. The refinement,
the level flag and the restarts are not used. The phase loop must then pull in
the whole error left by the first unique word. At 6 dB that error exceeds the
0.0004 cycles per symbol of the acquisition gear in 91% of sessions at
``UW_LEN`` 16, 74% at 32 and 35% at 64 (``python3 scripts/refine_budget.py``),
and such a session can slip at frame after frame until its phase loop has
pulled the error in or ``MISS_LIMIT`` misses end the lock.

Refined handover
~~~~~~~~~~~~~~~~

Each channel in LOCK is in one of the stages below. The stage is set at the
VERIFY unique word and changes only at an expected unique word, with the new
carrier mode taking effect at ``S`` of that word, or at the apply symbol of a
held commit (below).

.. list-table::
   :header-rows: 1

   * - Stage
     - Carrier back
     - Entered at
   * - Hold 1
     - Hold mode
     - The VERIFY unique word or a restart word
   * - Hold 2
     - Hold mode
     - The first refinement word
   * - Wait
     - Hold mode
     - A unique word missed in Hold 1, Hold 2 or Wait, or in Pull-in with the
       level flag set, a flagged second refinement word, an apply symbol in
       Hold 1 or Hold 2, or a sign of a wrong turn in Track
   * - Pull-in
     - Phase acquisition mode
     - The second refinement word, or the VERIFY unique word or a restart
       word in the direct handover
   * - Track
     - Phase tracking mode
     - The first unique word found in Pull-in that is not a restart word

At each expected unique word in LOCK the frame sync acts by stage:

.. list-table::
   :header-rows: 1

   * - Stage
     - Unique word found
     - Unique word missed
     - Payload after it
   * - Hold 1
     - First refinement word. The frame sync keeps ``df2``, ``ph2`` and
       ``D`` (below), posts no step and moves to Hold 2.
     - Moves to Wait
     - Not released
   * - Hold 2
     - Second refinement word. With the level flag set the frame sync posts
       no step and moves to Wait. Otherwise it refines the frequency, posts
       the step below, switches the carrier back to phase acquisition mode
       and moves to Pull-in.
     - Moves to Wait
     - Not released
   * - Wait
     - Restart word
     - Stays in Wait
     - Not released
   * - Pull-in
     - With the level flag set in the refined handover, a restart word.
       Otherwise handled as any unique word found in LOCK, and the carrier
       back switches to phase tracking mode. Moves to Track.
     - Stays in Pull-in. With the level flag set in the refined handover,
       switches the carrier back to hold mode and moves to Wait.
     - Released, except after a restart word or a miss that moves to Wait
   * - Track
     - Handled as any unique word found in LOCK. In the refined handover, the
       word then switches the carrier back to hold mode and moves to Wait when
       it is the second slip within four found unique words, or the third
       quarter estimate in a row beyond the bound (both below).
     - Stays in Track
     - Released, except after a word that moves to Wait

A held commit whose apply symbol ``A`` follows a unique word that left the
channel in Hold 1 or Hold 2 moves the channel to Wait at ``A``, with no step
and no mode change. The three unique words of a refinement therefore always
share their ``UW_LEN``, ``FRAME_LEN`` and ``MOD``, and the restart word after
the commit chooses the handover again from the new fields. The wrong-turn
rates above hold only for words with the same fields. With a longer second
word, for example, ``fc`` would give the first estimate too much weight.

Every miss counts toward ``MISS_LIMIT`` as in any LOCK state, and
``MISS_LIMIT`` consecutive misses return the channel to SEARCH from any stage.
A miss in a hold stage keeps the carrier in hold mode and posts no step. The
carrier has turned by an unknown phase since the last step, so a frame after
a miss would carry symbols of any orientation and is not released.

The first refinement word ends at ``E2`` and has ``UW_LEN`` ``N2``. The frame
sync keeps its quarter estimate ``df2``, formed like ``df`` in VERIFY, its
phase ``ph2 = arg(C) / (2 pi)`` and the distance between the centres of the
two words::

   D = E2 - E1 + (N1 - N2) / 2

where ``E1`` and ``N1`` are the end and the ``UW_LEN`` of the VERIFY unique
word or the restart word. At the second refinement word, which ends at
``E3`` and has ``UW_LEN`` ``N3``, quarter estimate ``df3`` and phase ``ph3 =
arg(C) / (2 pi)``::

   fc  = (df2 + df3) / 3
   n   = floor(D fc - ph2 + 1/2)
   dfr = (ph2 + n) / D8

``D8`` is ``D`` with every bit below its eight leading bits cleared, so ``D8
= D`` up to 255. The frame sync posts a phase step for ``S = E3 + 24`` with
phase ``ph3 + dfr ((N3 - 1) / 2 + 24)`` and frequency ``dfr``. No slip is
counted at a refinement word.

The VERIFY step leaves the residual phase at 0 at the centre of the VERIFY
unique word. While the carrier is held, an error ``e`` left by ``df`` turns it
by ``e D`` up to the centre of the first refinement word, and ``ph2``
measures that turn modulo one cycle, so the whole turns ``n`` must come from a
coarse estimate of ``e``. The error left by ``df`` has about the spread of one
quarter estimate, and ``df2`` and ``df3`` measure ``e`` with that spread
again. Of the estimates from these three, ``fc`` has the least spread,
``1 / sqrt(3)`` of one quarter estimate. When ``D fc`` lies more than half a
turn from ``D e``, ``n`` is wrong by one and ``dfr`` is off by about ``1 /
D``. Because the fields cannot change during a refinement, ``D`` equals
``FRAME_LEN``. The general form is given so that the computation does not
depend on that rule.

A restart word is handled like the VERIFY unique word: the frame sync forms
``df`` and ``ph`` from its whole correlation and its quarters, posts a phase
step for ``S = E + 24`` with phase ``ph + df * 24`` and frequency ``df`` and
chooses the handover from the fields of the word. In the refined handover it
switches the carrier back to hold mode at ``S``, when the carrier is not
already there, and moves to Hold 1. In the direct handover it switches the
carrier back to phase acquisition mode at ``S`` and moves to Pull-in. The
VERIFY unique word posts no mode in the refined handover, because the carrier
back has been in hold mode since the search hit. A restart word posts no step of ``k / M`` or of ``ph`` for 8PSK, rotates no
payload symbols and counts no slip. A restart repeats the whole refinement
from a new first estimate, because a phase step cannot remove a frequency
error.

Either of two signs of a wrong turn moves a channel in Track to Wait, and the
next unique word found there restarts the refinement. Only unique words found
in Pull-in or Track since the last VERIFY or restart word count, and misses
are skipped. The signs are not taken while the ``MOD``, ``UW_LEN`` and
``FRAME_LEN`` active for the word lie outside the table, because the restart
would then choose the direct handover, which pulls in less than the phase
loop that is already running.

* A slip, when one of the three unique words found before it also had a
  nonzero ``k``.
* A quarter estimate, formed like ``df`` in VERIFY, that exceeds ``3 / (4
  L8)`` in magnitude, when the quarter estimates of the two unique words found
  before it also exceeded it with the same sign. ``L8`` is ``FRAME_LEN`` with
  every bit below its eight leading bits cleared.

The word that moves the channel to Wait is counted and stepped like any other,
and its frame is not released, so its slip flag is not seen. The restart waits
for the next unique word, because the slip is known only from ``C_J`` and the
restart takes ``J`` = 0.

After a wrong turn the phase loop follows part of the error, so its slips come
every few frames rather than at every unique word, and a rule of two slips in
a row would wait for tens of frames. A wrong turn that the phase loop does not
pull in at all turns the carrier by about one cycle per frame, so the unique
words can show ``k`` = 0 while every payload symbol between them is rotated.
The quarter estimate then lies near ``+-1 / FRAME_LEN`` at every unique word,
which the second rule catches. Every frame released before the restart can
carry rotated symbols, and the restart itself withholds four frames.

Two slips, rather than one, are needed because a slip of the phase loop can
also come from noise in a channel with the right turn count. Likewise a single
quarter estimate beyond the bound is no sign of a wrong turn, and the bound
lies at three quarters of the error of a wrong turn rather than at half of it,
because at the SER 1e-2 point of BPSK (4.32 dB) the quarter estimate of a
32-symbol unique word spreads over most of ``1 / (2 L8)``. The table gives,
for a channel with the right turn count, the share of unique words whose
quarter estimate exceeds ``3 / (4 L8)`` with a given sign and the share at
which three in a row do so, from ``python3 scripts/refine_budget.py``. Each
such case restarts the refinement with no need and withholds four frames.

.. list-table::
   :header-rows: 1

   * - Es/N0, ``UW_LEN``, ``FRAME_LEN``
     - One estimate beyond the bound
     - Three in a row
   * - 4.32 dB, 24, 160
     - 2.2%
     - 2.2e-5
   * - 4.32 dB, 32, 256
     - 2.5%
     - 3.0e-5
   * - 4.32 dB, 64, 720
     - 2.1%
     - 1.9e-5
   * - 6 dB, 32, 256
     - 0.76%
     - 8.9e-7
   * - 8.22 dB, 32, 256
     - 0.075%
     - 8.4e-10
   * - 13.55 dB, 32, 560
     - 0.34%
     - 7.6e-8
   * - 13.55 dB, 16, 200
     - 0.41%
     - 1.4e-7

The level flag marks a refinement that may come from outputs clipped or
scaled by a step of the input level. The frame sync clears it at the end of
the VERIFY unique word and of each restart word, and then sets it when:

* an on-time output inside the window ``E - N + 1 .. E`` of the VERIFY
  unique word, a restart word or a refinement word carries the level hold or
  has a component at the limit of the 12-bit output (-2048 or 2047), or
* an on-time output ``E + 1 .. E + 96`` after the end of such a window
  carries the level hold.

The outputs of the window of the VERIFY or restart word itself count after
the clear. A hold that follows a step inside a window reaches the outputs of
block ``c + 2`` or ``c + 3``, up to 96 on-time outputs after the step, which
the second rule covers. Outputs outside these windows do not set the flag,
because the carrier is held there and the refinement measures phase on the
unique words only. A flag set by the end of the second refinement word moves
the channel to Wait, so that the restart takes a unique word whose own window
lies a frame after the step. A flag set after it, by an output ``E3 + 1 ..
E3 + 96``, makes the next unique word found in Pull-in a restart word, and a
unique word missed in Pull-in moves the channel to Wait. The frame after the
second refinement word is not released, so no frame that the refinement may
have turned leaves before the restart.

A saturated output, rather than the large test of the symbol gain, sets the
flag, because noise alone reaches twice ``A_ref`` on a few percent of the
unique words at the Es/N0 of the budget, while only a level step drives an
output to the limit of the 12-bit output.

Demapper and output FIFOs
-------------------------

The demapper rotates a marked symbol by the frame sync's correction, computes
the LLRs above with the noise estimate of the last found unique word, and
writes the symbol into the channel's output FIFO of 16 entries. When the FIFO is
full, the symbol is dropped and the channel drops every later symbol up to its
next frame start. Dropped symbols and frames are counted.

Configuration
=============

Each channel has shadow registers and an active copy. Firmware writes the shadow
registers and then sets ``CTRL.COMMIT``. The shadow becomes active either by a
restart of the channel or, while the channel is locked or verifying a unique
word, at the channel's next unique word without a restart.

Apply by restart
----------------

A rising edge of ``CTRL.ENABLE``, a ``CTRL.RESTART``, and a ``CTRL.COMMIT`` to
a channel that is disabled, that is being disabled by the same write or whose
frame sync is in SEARCH all apply the shadow by a restart of the channel:

1. The channel's epoch advances. Samples of the channel that are still in the
   pipeline no longer update anything and produce no output.
2. Every context of the channel is reset, its mailboxes are emptied and its
   output FIFO is flushed. The flushed symbols are counted as dropped.
3. The shadow registers are copied to the active copy.
4. Let cycle ``t`` be the cycle in which the apply starts (defined below).
   Beats of the channel in cycles ``t + 1`` to ``t + 16`` are discarded and
   counted, and the new session starts with the channel's first beat in cycle
   ``t + 17`` or later. A beat in cycle ``t`` itself still belongs to the old
   session.

The apply starts in the first cycle of the write's access phase (``PSEL`` and
``PENABLE`` high) in which the ingress does not take the switch beat ``s_A``
of another channel whose pending commit changes ``SPS`` (see Apply at the
unique word). Such a beat starts a session, and a restart and a session never
start in the same cycle. In the usual case ``t`` is the first cycle of the
access phase. While the apply waits, no other write can reach the block, so
only commits that are already pending can delay it, and ``t`` is at most
``NUM_CH - 1`` cycles after the first cycle of the access phase. The write holds
``s_apb_pready`` low from its first access cycle to ``t + 15`` and completes in
cycle ``t + 16``, so it waits 16 cycles when the apply starts at once.

The reset of step 2 reaches every unit in cycle ``t + 1`` for a restart and in
the cycle after beat ``s_A`` for a session, whatever the order of other
restarts and sessions, so the first beat of every new session finds its
contexts reset.

Clearing ``CTRL.ENABLE`` stops the channel's input at the ingress. A beat in
the access cycle of the write (cycle ``t`` when the write also applies the
shadow by a restart) still belongs to the session, and the channel's beats from
the next cycle on are discarded. Symbols already in the pipeline and in the
output FIFO still leave.

A restart, commit in SEARCH or enable rise of a channel is refused when its
access phase starts less than 256 cycles after cycle ``t`` of the previous
restart of the same channel, or 1 to 255 cycles after beat ``s_A`` of a
session of the channel, because samples of the old epoch may still be in the
pipeline. The rule holds for any number of restarts and sessions of any
channels, because the control unit keeps the age of the last restart or
session of every channel.

Apply at the unique word
------------------------

A write of ``CTRL`` with ``COMMIT`` 1, ``RESTART`` 0 and ``ENABLE`` 1 to an
enabled channel whose frame sync is in VERIFY or LOCK is a pending commit. The
state is taken in the cycle of the write's setup phase. The channel
keeps running: its epoch does not change, no beat is discarded and nothing is
flushed. The write holds ``s_apb_pready`` low for 16 cycles, like a restart
write, while the shadow is copied into the channel's inactive copy. A pending
commit is not a restart and does not count for the 256-cycle rule.

The commit reaches the frame sync in cycle ``t + 17``, ``t`` being the first
cycle of the write's access phase. The frame sync decides the apply point at
``j``, the first on-time symbol of the channel that arrives at its input in
cycle ``t + 17`` or later. Symbol ``j`` arrives at the frame sync exactly
``D`` cycles after the input beat that makes the timing front emit the on-time
output of symbol ``j + 8``. ``D`` is 48 cycles in the large build and 43 in
the small build, whose decimator has one halfband stage fewer. With ``E`` the
end of the unique word that the frame sync expects at ``j`` (the first expected
end at or after ``j``), the apply symbol is:

.. list-table::
   :header-rows: 1

   * - Frame sync state at ``j``
     - Apply symbol ``A``
   * - VERIFY or LOCK, ``E - j >= 24``
     - ``E + 1``
   * - VERIFY or LOCK, ``E - j < 24``
     - ``E + FRAME_LEN + 1``, with the old ``FRAME_LEN``
   * - SEARCH (the channel lost lock or failed VERIFY after the write)
     - ``j + 24``

The margin of 24 symbols covers the symbols of the channel between the timing
front and the frame sync. Symbol ``A`` is the first symbol that every stage from
the timing front on processes with the new fields, whether the unique word that
ends at ``A - 1`` is found or missed and whatever state the frame sync moves to
there. The fields switch as follows:

.. list-table::
   :header-rows: 1

   * - Fields
     - Unit
     - First use of the new value
   * - ``MODE.RRC_SET``
     - Matched filter
     - The output of symbol ``A``, computed when on-time sample ``A + 8``
       arrives
   * - ``TLOOP``, ``ACQ.T_BOOST``
     - Timing back
     - The update from on-time output ``y_A``
   * - ``MODE.MOD``, ``CLOOP``, ``ACQ.FLL_GAIN``, ``ACQ.C_BOOST``
     - Carrier back
     - The update from on-time output ``y_A`` (``M`` follows ``MOD``)
   * - ``MODE.MOD``, ``MODE.LLR_SHIFT``, ``MODE.MISS_LIMIT``, ``FRAME``,
       ``UW0``, ``UW1``, ``THRESH``
     - Frame sync and demapper
     - Symbol ``A``
   * - ``AGC``
     - Ingress
     - Input beat ``s_A`` (see below)
   * - ``SPS``
     - Every unit
     - Input beat ``s_A``, by a new session (see below)

The frame that starts at symbol ``A`` follows the new fields. When symbol ``A -
1`` is the expected end of a unique word in VERIFY or LOCK, the next unique word
is expected to end at ``A - 1 + FRAME_LEN`` with the new ``FRAME_LEN``,
``UW_LEN`` and pattern, and its payload ``A`` to ``A - 1 + FRAME_LEN - UW_LEN``
is demapped with the new ``MOD`` and ``LLR_SHIFT``. In LOCK, the first output
frame that uses the new fields is therefore the frame whose frame start flag is
on symbol ``A``. When the payload after the unique word that ends at ``A - 1``
is not released, it is the next released frame instead. That is the case when
the word moves the channel into LOCK, is a found or missed refinement word, is
a restart word or is missed in the Wait stage (see Carrier handover). The miss
count carries over, and the noise estimate of the unique word that ends at ``A
- 1`` is used for that frame as usual. A commit applied while the channel is
in Hold 1 or Hold 2 of the carrier handover moves the channel to Wait, so the
refinement starts again with the new fields.

Symbol ``A - 1`` is an expected end in every case but two: the decision was
taken in SEARCH, or ``A`` is ``E + FRAME_LEN + 1`` and the frame sync returned
to SEARCH at ``E`` by a VERIFY miss or a loss of lock. In these two cases the
apply at ``A`` moves no expected end. The next unique word is expected where
a search hit places it, as without a commit.

The ingress fields switch at a fixed input beat of the channel, never at the
next visit of a slot, so the switch does not depend on other channels. The
timing front emits the on-time output of symbol ``A + 8`` when the channel's
decimated sample ``x[n]`` arrives. That sample was completed by the channel's
input beat ``s = (n + 1) 2^k - 1`` of the session, beats counted from 0 and
``k`` taken from the old ``SPS``. The switch beat is ``s_A = s + 64``. The
margin of 64 beats covers the latency from the ingress to the timing front.
The timing front posts ``s_A`` to the ingress, which stores each post in a row
of its own channel in the cycle it arrives. Posts of any number of channels in
consecutive cycles therefore all take effect, whatever configuration words or
beats meet them.
``AGC_TARGET`` and ``AGC_SHIFT`` are new for every gain computed from a block
whose last beat is ``s_A`` or later.

A commit whose ``SPS`` differs from the active value in any bit also starts a
new session of the channel at beat ``s_A``. In the cycle of beat ``s_A`` the
channel's epoch advances and its contexts, mailboxes and output FIFO are reset
as in steps 1 and 2 of the restart, and beat ``s_A`` is the first beat of the
new session, which runs with all the committed fields. No beat is discarded.
The cycle of beat ``s_A`` counts as a restart for the 256-cycle rule.

``STATUS.COMMIT_PENDING`` reads 1 from the commit write on and returns to 0 in
the cycle after beat ``s_A``, for every held commit. Beat ``s_A`` comes after
symbol ``A`` has reached the frame sync, so symbols of the new frame can leave
on ``m_axis`` while the flag still reads 1. The ingress holds two copies of its
fields and reads the old one up to beat ``s_A``, so a further commit must wait
until then. While the flag reads 1, a write to the channel's shadow registers
and a further ``COMMIT`` of the channel without a restart or an enable rise are
refused, and the matched-filter sets of both the active and the committed
``RRC_SET`` count as used, even after ``CTRL.ENABLE`` is cleared.

A restart or enable rise of the channel cancels a pending commit and applies
the shadow by the restart, so the committed values take effect at once.
``COMMIT_PENDING`` reads 0 from the restart's first access cycle, and a post or
apply point of the cancelled commit that is still in the pipeline belongs to
the old epoch and changes nothing. Clearing ``CTRL.ENABLE`` does not cancel a
pending commit. If the beats accepted before the disable carry the channel to
symbol ``A`` and beat ``s_A``, the commit is applied there. Otherwise it stays
pending until the channel's next restart or enable rise, and the fields that it
already switched stay switched.

The four matched-filter coefficient sets are shared. A write to a set is
refused when an enabled channel uses it, or when a channel with a pending commit
uses it as its active set or selects it by the commit, whether that channel is
enabled or not.

Register map
============

All registers are 32 bits. Addresses are byte addresses. Unmapped addresses,
writes to read-only registers and writes with a partial ``PSTRB`` are refused
with ``PSLVERR`` and change nothing. A refused or unmapped read returns 0. A
write that applies the shadow by a restart, or that is held as a commit for
the unique word, keeps ``s_apb_pready`` low as stated under Configuration.
Every other transfer, a refused one included, completes in its first access
cycle.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x49504B31
     - Block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - ``[7:0]`` NUM_CH, ``[15:8]`` MAX_SPS, ``[19:16]`` halfband stages
   * - 0x0008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` CHANNEL (read only, see below), ``[1]`` DISCARD, ``[2]`` REFUSED
   * - 0x000C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - ``[0]`` CHANNEL, ``[1]`` DISCARD, ``[2]`` REFUSED
   * - 0x0010
     - ``IN_ACCEPTED``
     - RO
     - 0
     - Input beats accepted, wraps
   * - 0x0014
     - ``IN_DISCARDED``
     - RO
     - 0
     - Input beats discarded, wraps
   * - 0x0018
     - ``OUT_SYMBOLS``
     - RO
     - 0
     - Output beats transferred, wraps
   * - 0x001C
     - ``IRQ_CHANNELS0``
     - RO
     - 0
     - Bit ``c`` is 1 when channel ``c`` (0 to 31) has an enabled event pending
   * - 0x0020
     - ``IRQ_CHANNELS1``
     - RO
     - 0
     - The same for channels 32 to 63
   * - 0x1000 + 0x80 s + 4 t
     - ``COEF[s][t]``
     - RW
     - 0
     - Matched-filter set ``s`` (0 to 3), tap ``t`` (0 to 16), ``[15:0]`` Q1.15

``DISCARD`` is set by every input beat that the ingress discards, and
``REFUSED`` by every transfer that ends with ``PSLVERR``. ``CHANNEL`` reads 1
while any channel has an event that is pending in its ``IRQ_STATUS`` and
enabled in its ``IRQ_ENABLE``. Writing 1 to ``CHANNEL`` has no effect.

Channel registers
-----------------

Channel ``c`` occupies 0x2000 + 0x80 c to 0x207C + 0x80 c. Channels at or beyond
``NUM_CH`` are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` ENABLE, ``[1]`` RESTART (write 1, reads 0), ``[2]`` COMMIT (write 1, reads 0)
   * - 0x04
     - ``MODE``
     - shadow
     - 0x00003301
     - ``[1:0]`` MOD, ``[5:4]`` RRC_SET, ``[9:8]`` LLR_SHIFT, ``[15:12]`` MISS_LIMIT
   * - 0x08
     - ``SPS``
     - shadow
     - 0x10000000
     - Samples per symbol, unsigned Q6.26, 2.0 to MAX_SPS. Other values are not allowed
   * - 0x0C
     - ``FRAME``
     - shadow
     - 0x00200100
     - ``[12:0]`` FRAME_LEN, ``[22:16]`` UW_LEN
   * - 0x10
     - ``UW0``
     - shadow
     - 0xD4F208B8
     - UW pattern bits 31 to 0
   * - 0x14
     - ``UW1``
     - shadow
     - 0x7A687E0E
     - UW pattern bits 63 to 32
   * - 0x18
     - ``TLOOP``
     - shadow
     - 0x0B50045D
     - ``[15:0]`` KP, ``[31:16]`` KI, timing tracking gains
   * - 0x1C
     - ``CLOOP``
     - shadow
     - 0x114C096F
     - ``[15:0]`` KP, ``[31:16]`` KI, carrier tracking gains
   * - 0x20
     - ``ACQ``
     - shadow
     - 0x00210A51
     - ``[15:0]`` FLL_GAIN, ``[18:16]`` T_BOOST, ``[22:20]`` C_BOOST
   * - 0x24
     - ``AGC``
     - shadow
     - 0x00000270
     - ``[7:0]`` AGC_TARGET, ``[11:8]`` AGC_SHIFT
   * - 0x28
     - ``THRESH``
     - shadow
     - 0x000040A0
     - ``[7:0]`` SEARCH_TH, ``[15:8]`` VERIFY_TH
   * - 0x40
     - ``STATUS``
     - RO
     - 0
     - ``[1:0]`` frame sync state (0 SEARCH, 1 VERIFY, 2 LOCK), ``[3]`` COMMIT_PENDING, ``[4]`` RESTART_BUSY,
       ``[9:8]`` carrier mode (0 frequency, 1 phase acquisition, 2 phase tracking, 3 hold)
   * - 0x44
     - ``FREQ``
     - RO
     - 0
     - Carrier loop integrator ``I``, cycles per symbol, signed, ``[23:0]`` in units of 2^-24 (rounded down), sign-extended
   * - 0x48
     - ``NOISE``
     - RO
     - 0
     - Noise variance ``sigma2`` of the last unique word found, unsigned, ``[15:0]`` in units of ``A_ref^2`` / 2^12 (rounded to the nearest unit), held at 0xFFFF above its range
   * - 0x4C
     - ``AGC_GAIN``
     - RO
     - 0
     - AGC gain ``G``, signed, ``[11:0]`` in units of 1/64, sign-extended
   * - 0x50
     - ``DROP_FRAMES``
     - RO
     - 0
     - Frames cut by an output FIFO overflow, wraps
   * - 0x54
     - ``DROP_SYMBOLS``
     - RO
     - 0
     - Symbols dropped by overflow or flushed by a restart, wraps
   * - 0x58
     - ``SLIPS``
     - RO
     - 0
     - Cycle slips found at a unique word, wraps
   * - 0x5C
     - ``UW_MISSES``
     - RO
     - 0
     - Unique words missed in LOCK, wraps
   * - 0x60
     - ``LOSSES``
     - RO
     - 0
     - Returns from LOCK to SEARCH, wraps
   * - 0x64
     - ``SYMBOLS_OUT``
     - RO
     - 0
     - Symbols of the channel transferred on ``m_axis``, wraps
   * - 0x68
     - ``CH_IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` LOCK, ``[1]`` LOSS, ``[2]`` SLIP, ``[3]`` DROP, ``[4]`` SPACING
   * - 0x6C
     - ``CH_IRQ_ENABLE``
     - RW
     - 0
     - ``[0]`` LOCK, ``[1]`` LOSS, ``[2]`` SLIP, ``[3]`` DROP, ``[4]`` SPACING

Shadow registers read back what was written. Reserved bits of the shadow
registers and of ``IRQ_ENABLE`` read as written, and those of every other
register read as 0.

The status registers ``STATUS``, ``FREQ``, ``NOISE`` and ``AGC_GAIN`` follow the
channel's state with a delay of a few cycles, and a restart returns every field
of them to 0 except ``RESTART_BUSY``. The carrier mode and ``FREQ`` change at
every on-time symbol (the mode that symbol was processed in and the integrator
after its update), ``NOISE`` at every unique word found, and ``AGC_GAIN`` at
every block update of the AGC. Until the first such update of a session they
read 0.

``RESTART_BUSY`` reads 1 exactly while a restart, a commit in SEARCH or an
enable rise of the channel would be refused by the 256-cycle rule (see Apply by
restart). A read whose access phase starts less than 256 cycles after cycle
``t`` of the channel's last apply by restart (a restart, a commit in SEARCH or
an enable rise), or 1 to 255 cycles after beat ``s_A`` of a commit that
changed ``SPS``, returns 1. A read whose access phase starts 256 cycles or more
after it returns 0, and so does every read before the channel's first apply
after reset.

Counters and interrupts
-----------------------

Every counter is 32 bits wide, counts up, wraps to 0 and is cleared by reset
only. A restart does not clear the channel's counters. Counters are read only,
so no write can meet a hardware update. A read returns the count at some cycle
between the start of the setup phase and the end of the transfer, and the
32 bits of a read always come from the same cycle.

The channel's events set these bits of ``CH_IRQ_STATUS``:

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Counter
   * - LOCK
     - The frame sync enters LOCK
     - none
   * - LOSS
     - ``MISS_LIMIT`` consecutive misses return the frame sync to SEARCH
     - ``LOSSES``
   * - SLIP
     - A cycle slip is found at a unique word in LOCK
     - ``SLIPS``
   * - DROP
     - The output FIFO is full and a symbol is dropped, which starts a cut frame
     - ``DROP_FRAMES``
   * - SPACING
     - An input beat of the channel is discarded by the input rule (see Input stream)
     - ``IN_DISCARDED``, shared by every channel

``UW_MISSES`` counts every unique word missed in LOCK, ``DROP_SYMBOLS`` every
symbol dropped while a frame is cut and every symbol flushed by a restart, and
``SYMBOLS_OUT`` every transferred beat of the channel. A restart flush counts
in ``DROP_SYMBOLS`` only and raises no event.

An event bit stays set until software writes 1 to it. An event in the cycle of
a write of 1 to its bit leaves the bit set. ``irq`` is high while ``IRQ_STATUS
& IRQ_ENABLE`` is nonzero, one to three cycles after the cause, and low during
reset.

Requests that meet
==================

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Input beat of a channel in cycles ``t + 1`` to ``t + 16`` of its restart (see Apply by
       restart)
     - Discarded and counted
   * - Input beats of one channel in consecutive cycles
     - A beat that follows an accepted beat of its channel is discarded, counted and raises
       ``SPACING`` (see Input stream)
   * - Switch posts of several channels in consecutive cycles, meeting configuration words of
       bank 1 or beats of their own channels
     - Each post is stored in the cycle it arrives and none is lost
   * - Two restarts of one channel within 256 cycles
     - The second is refused with ``PSLVERR``
   * - Restart while symbols of the channel wait in its output FIFO and ``m_axis_tready`` is low
     - The beat on ``m_axis`` stays until taken; the other waiting symbols are flushed and counted
   * - Coefficient write to a set that an enabled channel selects
     - Refused with ``PSLVERR``
   * - Shadow write, or ``COMMIT`` without ``RESTART`` and without an enable rise, to a
       channel with a commit pending
     - Refused with ``PSLVERR``
   * - Shadow write or ``COMMIT`` whose setup cycle is the cycle in which a pending commit clears
     - Decided by the pending state in the setup cycle: refused exactly when a ``STATUS``
       read with the same setup cycle would read ``COMMIT_PENDING`` as 1
   * - Restart or enable rise of a channel with a commit pending, whatever ``COMMIT`` holds
     - The commit is cancelled and the shadow, which holds the committed values, is applied by
       the restart; a post or apply point of the commit still in the pipeline changes nothing
   * - Clearing ``ENABLE`` of a channel with a commit pending
     - The commit stays pending and is applied at symbol ``A`` if the beats accepted before the
       disable reach it, otherwise at the next restart or enable rise
   * - Loss of lock or a VERIFY miss with a commit pending
     - The apply symbol stays as chosen and the fields switch there, in SEARCH if need be;
       a loss before the frame sync takes the decision gives ``A = j + 24``
   * - A commit pending and a restart of the channel in the cycle in which the frame sync
       takes ``j`` or symbol ``A``
     - The restart wins, the commit is cancelled
   * - A restart of the channel whose access phase starts in the cycle of beat ``s_A``, or
       whose apply waits for other channels' sessions up to that cycle
     - The restart wins and starts in that cycle, the commit is cancelled and the beat belongs
       to the old session. For a commit that changes ``SPS``, a restart whose access phase
       starts 1 to 255 cycles after that beat is refused
   * - A restart of one channel whose access phase meets beat ``s_A`` of other channels'
       commits that change ``SPS``, in one or more consecutive cycles
     - The apply starts in the first access cycle without such a beat, at most ``NUM_CH - 1``
       cycles late, and each session starts at its beat
   * - Restarts and sessions of 17 or more channels within 256 cycles
     - Each one counts for the 256-cycle rule of its own channel
   * - Coefficient write to the set that a pending commit selects
     - Refused with ``PSLVERR``
   * - A frame sync post and a restart of one channel in the same cycle
     - The restart wins, the post is lost
   * - Ring read and ring write of one entry in the same cycle
     - Cannot happen: the write leads the read by at least one cycle for any slot pattern
   * - Events of one channel in consecutive cycles (for example transferred beats)
     - Each is counted
   * - Events of several units in the same cycle, for the same or different channels
     - Each is counted. Every unit has its own counter storage, so no event waits
   * - An overflow drop of one channel and a restart flush of another in the same cycle
     - Both are counted in the ``DROP_SYMBOLS`` of their channels
   * - A counter or status read in the cycle in which the value changes
     - The read returns the value before or after the change, and the change is neither lost
       nor delayed
   * - A write of 1 to a bit of ``CH_IRQ_STATUS`` or ``IRQ_STATUS`` and an event of that bit in
       the same cycle
     - The bit stays set
   * - A status update and a restart of the same channel in the same cycle
     - The restart wins and the register reads 0 (``RESTART_BUSY`` reads 1, as its rule
       states). A unit never reports a status update of the old session after the restart
   * - A write to ``CH_IRQ_ENABLE`` and an event of the channel in the same cycle
     - The event sets its bit, the enable takes the written value, and ``irq`` follows both

Reset
=====

While ``rst_n`` is low, ``m_axis_tvalid`` is low, no input beat is accepted,
``s_apb_pready`` is low and ``irq`` is low. Reset clears every register to its
reset value, disables every channel and marks every context fresh. RAM contents
are never relied on. The first cycle after reset accepts an input beat (which is
discarded, since no channel is enabled) and the setup phase of an APB
transfer. A transfer whose setup phase lies in a reset, or whose access phase
spans one, completes in the first cycle after the reset with
``s_apb_pslverr`` high and changes nothing.

You must hold ``rst_n`` low for at least 16 cycles. Whatever the flip-flops and
RAMs hold at power-up, ``m_axis_tvalid``, ``s_apb_pready``, ``s_apb_pslverr``
and ``irq`` are known from the first cycle after reset, and so is every
flip-flop of control state. Control state is every valid bit, the per-channel
fresh, enable, epoch, armed, pending, lock state and interrupt bits, the sticky
event bits, and the pointers, full flags, discard flags and fill levels of the
FIFOs, queues, mailboxes and restart table. Every other flip-flop and every RAM
bit may stay unknown after reset until a valid slot or a register write sets it,
and no control output or control state may depend on it before then.

Comparison with the reference model
===================================

The model takes the same input samples and register values. A test passes when,
for each channel:

* the frames released by both agree in at least 99.5% of their payload bits
  (sign of the LLR, 0 for bit 0), at Es/N0 of 10 dB or more;
* the mean absolute LLR difference over those frames is at most 3 steps;
* in every session of the channel, the first released frame of the RTL is
  within two frames of the model's first released frame of that session, a
  frame belonging to the session in which its first symbol arrives;
* the symbol error count ``e`` of the RTL over ``n`` released symbols is at most
  ``lambda + 3 sqrt(lambda) + 3``, with ``lambda = n * SER(Es/N0 - 0.5 dB)`` from
  the theoretical curve.

Two cases are judged against the transmitted symbols instead of the model,
because there the RTL and the model can part without a fault.

At a timing NCO that stays near its wrap, the floating-point model and the
fixed-point RTL can decide differently whether a mid output shares a slot with
the next on-time output, and so whether the timing loop updates. Their loops
can then part by a fraction of a symbol while both follow this specification.
A test that runs the tracking probe measures, for every symbol, the distance
between the RTL's and the model's on-time instants. A frame in which that
distance exceeds 0.1 of a symbol at any symbol is left out of the mean LLR
difference. Its bits must still agree with the model's in 99.5% at Es/N0 of 10
dB or more, and the symbol errors of all such frames of the channel, counted
against the transmitted symbols, must meet the bound above.

When the two acquisitions part, one side can release frames that the other
does not. A test that states a lock bound may judge a frame that only one side
releases, ahead of the first frame that both release in the same session,
against the transmitted frames. The frame must match the transmitted frame at
its position at the right rotation and must meet the bound above over its own
symbols. The unique word that moves the channel into LOCK must end within the
lock bound in the RTL and in the model. Such a frame is exempt from the rules
on missing and extra frames, on the first frame of a session and on delivery.

A test may also read ``NOISE`` and ``FREQ`` of a channel in LOCK with phase
tracking, three unique words or more after the lock. Such reads must meet these
bounds:

* ``NOISE`` lies from ``2^(-6/64) s - 2`` to ``2^(6/64) s + 2``, where ``s`` is
  the model's ``sigma2`` of the same unique word in units of ``A_ref^2 /
  2^12``. The bound does not apply to a unique word during which the
  channel's timing NCO crosses its wrap while the ratio ``r`` after decimation
  lies within 1% of 2.0, that is, during which ``mu`` of the on-time outputs
  passes from near 1 to near 0 or back;
* ``FREQ`` lies within ``1.3 / UW_LEN`` cycles per symbol of the model's
  integrator ``I`` after one of the 32 symbols whose on-time outputs the timing
  front emitted up to the read.

The ``NOISE`` bound allows for the symbol gain. ``sigma2`` scales with the
square of the symbol gain, and the RTL and the model each round ``Gs`` to 1/64
on their own. A rounding that differs by one step at an update passes through
the gain loop, whose response to it sums to 10/3 steps, so the two gains can
differ by up to 3 steps, which is a factor of ``2^(6/64)`` (6.7%) in power.
The 2 units cover the rounding of ``NOISE`` and the fixed-point arithmetic of
the RTL against the floating point of the model.

The ``FREQ`` bound allows for the split of the frequency between ``f_off`` and
``I``. In LOCK the phase loop holds ``f_off + I`` at the carrier frequency in
both, so their integrators differ by the difference of the frequency steps
``df`` taken in VERIFY, which the RTL and the model may take at different
unique words. At the reset value of ``VERIFY_TH`` a unique word is found only
while the residual frequency over it is below about ``0.6 / UW_LEN`` cycles
per symbol, where ``|C|^2`` falls to a quarter of ``W N``. Each ``df`` is
therefore below ``0.65 / UW_LEN`` with a margin for noise, and the two differ
by at most twice that, 0.0203 cycles per symbol for ``UW_LEN`` 64. The
truncation of ``FREQ`` and the change of ``I`` over 32 symbols in phase
tracking are far smaller.

Input level
-----------

Each channel's total input level, noise included, may lie anywhere from -45 to
-3 dBFS and may step by up to 30 dB in either direction while the channel is
in LOCK. Over this range a QPSK channel at Es/N0 10 dB, with a carrier offset
of 0.031 and a symbol clock offset of 200 ppm, must meet the comparison above
and also the following bounds:

* the unique word that moves the channel into LOCK ends within 3,000 symbols
  of the session start, in the RTL and in the model;
* ``AGC_GAIN`` reads within 8 steps of 1/64 of the model's ``G``, taken as the
  gain of the block in progress, the gain already computed for the next block
  or, near a block boundary, the gain of the block before;
* after a step of the level in LOCK the channel stays in LOCK and releases every
  frame that the model releases. The symbol error bound is not applied to the
  frames within 1,024 symbols after the step, which are held to the model only.

A read of ``AGC_GAIN`` is placed just before each step of the level and after
the end of the input.
Symbol error rate against theory
================================

The uncoded symbol error rate is measured at the point where the theoretical
curve of coherent M-PSK on AWGN gives SER 1e-2. The curve is computed with
SciPy (``python3 -m dv.model.theory``), in closed form for BPSK and QPSK and by
Craig's integral for 8PSK. The points, rounded to 0.01 dB, are listed below.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Es/N0 at SER 1e-2
   * - BPSK
     - 4.32 dB
   * - QPSK
     - 8.22 dB
   * - 8PSK
     - 13.55 dB

A point is measured at roll-off 0.20 and a symbol clock offset of 200 ppm, at
2.0, 2.8, 3.0, 3.7, 4.0, 7.98, 15.9 and 31.9 samples per symbol for each
modulation. The channel may lock at a higher Es/N0 and be stepped to the point
afterwards. The count starts with the third frame transmitted after the last
Es/N0 change and covers the payload symbols of every frame the channel
releases from there on, at least 200,000 symbols. A released frame that matches
no transmitted frame counts every payload symbol as an error, and so does every
transmitted frame that is missing up to the last released one. Missing frames
are counted from the first frame of the count when the channel released a
frame before it, and otherwise from its first released frame.

The loss of a point is the Es/N0 of the point less the Es/N0 at which the
theoretical curve gives the measured SER. A point passes when its loss is at
most 0.5 dB. A point whose error count is so low that a receiver on the
theoretical curve would give it with a probability below 0.1% (binomial
distribution) fails too, because the noise or the count is then wrong.

Scenario files
==============

One scenario file drives the model and the testbench. A line is a channel, an
event or a global setting. ``#`` starts a comment.

.. code-block:: text

   seed 11
   cycles 400000
   ch 5 mod=qpsk sps=3.70 rolloff=0.20 cfo=+0.031 sto=200ppm esn0=8 blt_c=0.002 blt_t=0.005 uw=64
   ch 6 mod=8psk sps=2.00 rolloff=0.05 esn0=14 slots=1/2
   at 40000 ch 5 mod=8psk
   at 52000 ch 6 off

.. list-table::
   :header-rows: 1

   * - Key
     - Default
     - Meaning
   * - ``mod``
     - qpsk
     - bpsk, qpsk or 8psk
   * - ``sps``
     - 4.0
     - Nominal samples per symbol
   * - ``rolloff``
     - 0.20
     - RRC roll-off of transmitter and receiver
   * - ``cfo``
     - 0
     - Carrier offset, fraction of the symbol rate
   * - ``sto``
     - 0
     - Symbol clock offset in ppm; positive means more samples per symbol
   * - ``esn0``
     - 30
     - Es/N0 in dB, noise over the whole input band
   * - ``blt_c``, ``blt_t``
     - 0.002, 0.005
     - Carrier and timing loop bandwidths (tracking). ``blt_t`` is 0.002 by
       default below roll-off 0.20 (see Loop gains)
   * - ``uw``, ``frame``
     - 64, 512
     - Unique word and frame length in symbols
   * - ``level``
     - -20
     - Total input rms, noise included, in dB relative to 32768
   * - ``phase``
     - seeded
     - Initial carrier phase in degrees
   * - ``slots``
     - shared
     - ``a/b``: a of every b slots; the others share the remaining slots
   * - ``llr_shift``, ``miss``
     - 3, 3
     - ``LLR_SHIFT`` and ``MISS_LIMIT``
   * - ``acq``
     - from the loop gains
     - ``reset`` leaves ``ACQ`` at its reset value, and a number is written to
       ``ACQ`` whole
   * - ``slip``
     - none
     - Jump of the transmitted carrier phase in degrees, ``at`` lines only
   * - ``wave``
     - own
     - Channel whose payload, noise and timing streams the channel draws, so
       that two channels with the same settings send the same samples
   * - ``burst``
     - none
     - ``n`` beats of the channel in consecutive cycles, ``at`` lines only
   * - ``shift``
     - none
     - ``+1`` or ``-1``: the next frame start moves one symbol later or
       earlier, ``at`` lines only

``at T`` lines take effect at cycle ``T``. ``off`` clears ENABLE, ``on`` sets it,
``restart`` writes RESTART, and field changes write the shadow registers and
COMMIT. Transmitter fields (``cfo``, ``sto``, ``esn0``, ``level``, ``phase``,
``slip``, ``shift``) change the waveform at the first sample of the channel at or after
``T``. ``phase`` sets the carrier phase, while ``slip`` adds to it, so
``at 48900 ch 0 slip=45`` is an 8PSK cycle slip of one point. A change of
``mod``, ``rolloff``, ``uw`` or ``frame`` takes effect in the transmitter at a
frame start, with the first frame whose unique word ends more than ten symbols
after ``T``. That frame still begins with the old unique word. Its payload and
everything after it follow the new fields. Place such an event well inside a
payload, so that this frame is also the one at which the committed fields take
effect in the receiver. A new
``sps`` takes effect one frame later, because the receiver first releases the
start of that frame at the old rate and then starts a new session.

A ``shift`` acts at the end of the frame in which the channel's sample at
``T`` falls. With ``+1`` the transmitter sends one extra random symbol of that
frame's modulation after it, and with ``-1`` it leaves out the frame's last
payload symbol. Every later unique word then ends one symbol after or before
the position that the receiver expects, as after a timing slip of one symbol.
The frame with the missing symbol keeps its length in the comparison, so its
last payload symbol is the first symbol of the next unique word.

``start N`` holds every channel's input back until cycle ``N``. A burst
starts with the channel's first beat at or after ``T`` and fills the next
``n - 1`` cycles with beats of the channel, which moves every later slot back
by ``n - 1`` cycles. The input rule keeps the odd beats of the burst, which
carry the channel's next samples, and the cycles that those samples would have
used stay empty. The even beats carry full-scale noise.
