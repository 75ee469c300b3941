# icterine-psk

icterine-psk is a time-shared multichannel PSK demodulator in Verilog-2005. Up to
64 carriers of BPSK, QPSK or 8PSK, each at 2 to 32 input samples per symbol,
share one pipeline that takes one complex sample per clock at 333 MHz and
delivers 6-bit soft decisions. Every channel's state lives in RAM rows indexed
by the channel number, so a channel's output depends only on its own samples
and its own register writes.

```
                 +-----------+   +-----------+   +--------------+   +---------------+
 s_axis -------->| ingress   |-->| decimator |-->| timing front |-->| carrier front |
 (I, Q, channel) | and AGC   |   | 3 x HB+AA |   | NCO, Farrow  |   | NCO, CORDIC   |
                 +-----------+   +-----------+   +--------------+   +---------------+
                                                        ^                   |
                                                        | ring              v
                 +-----------+   +-----------+   +-------------+    +---------------+
 m_axis <--------| output    |<--| demapper  |<--| frame sync  |<---| matched filter|
 (LLRs, channel, | FIFOs and |   | max-log   |   | UW search,  |    | RRC, symbol   |
  mod, sof)      | arbiter   |   | LLR       |   | lock, slips |    | gain          |
                 +-----------+   +-----------+   +-------------+    +---------------+
                                                   timing back and carrier back
                                                   (Gardner, FLL, DD PLL) feed the
                                                   fronts through 16-symbol rings
 s_apb <-------> control: registers, shadow and apply, epochs, counters
```

## Features

- Two builds from one source: 64 channels up to 32 samples per symbol, and 8
  channels up to 16 samples per symbol (`NUM_CH`, `MAX_SPS` on `ipk_demod`).
- AXI4-Stream input with the channel in TUSER and no backpressure; AXI4-Stream
  output with the channel, modulation, frame start and slip flag in TUSER.
- Per-channel log-domain AGC, up to three halfband stages and an anti-alias
  filter, a 32-bit timing NCO with a two-lane cubic interpolator, a two-lane
  CORDIC derotator, a 33-tap folded RRC filter with four coefficient sets and a
  per-channel symbol gain.
- Gardner timing loop, M-th power frequency loop and decision-directed phase
  loop, each with a fixed 16-symbol loop delay through per-channel rings.
- Unique-word search, verification and lock with loss-of-lock, noise estimate
  and max-log LLRs.
- Per-channel output FIFOs with drop to the next frame on overflow.
- APB4 registers with shadow copies applied by a restart of the channel.

The interface, registers and algorithms are specified in
[doc/interface.rst](doc/interface.rst). The reference model is described in
[doc/model.rst](doc/model.rst), the verification in
[doc/test_plan.rst](doc/test_plan.rst), and the design review in
[doc/design_review.rst](doc/design_review.rst).

## Using it

You need Verilator 5, Yosys with slang, slang, Python 3 with NumPy and SciPy,
and for synthesis the OpenROAD flow scripts with ASAP7 (`FLOW_HOME`).

| Command | What it does |
| --- | --- |
| `make lint test elab` | The continuous-integration checks (this is the test command) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Unit tests and top-level tests |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make unit UNIT=timing_front` | One unit testbench |
| `make sim BUILD=large TEST=qpsk_sps4 SEED=1` | One top-level test |
| `make ber BUILD=large SCEN=scen/qpsk_sps4.txt` | Per channel: SER against theory, acquisition time, rms phase and timing error |
| `make synth` | Synthesis of the large build and timing at the slow and fast corners |

Scenario files live in `dv/tests/cases/scen/`. The software register header is
`sw/ipk_regs.h`.

## Results

Results are listed only where they were measured, with the make target that
measured them.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
