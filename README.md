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
- An input rule enforced at the ingress: a beat of the channel accepted in the
  previous cycle is discarded, counted and raised as a channel event, so no
  context behind the ingress sees one channel in consecutive cycles.
- Every per-channel array of more than 1,024 bits in ASAP7 `fakeregfile_64x64`
  and `fakeregfile_128x64` register-file tiles behind one RAM wrapper with a bit
  write mask, and every context read and written through one context pipe with
  exact forwarding.
- APB4 registers with shadow copies, applied by a restart of the channel, or
  in VERIFY and LOCK at the channel's next unique word from two banks of every
  configuration row. The ingress switches `AGC` and `SPS` at a fixed input beat
  of the channel, where a new `SPS` starts a new session without a discard.
- Per-channel event counters, carrier, noise and gain status registers, and a
  level interrupt with per-channel sticky events.
- Acquisition that does not depend on the input level from -45 to -3 dBFS: a
  one-step AGC and symbol-gain acquisition before the loops and the search
  start, and cycle slips located inside the unique word from its four partial
  correlations.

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
| `make lint test elab coverage formal mutants` | The continuous-integration checks (this is the test command, run by `.ci/run`) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Unit tests and top-level tests, four at a time (`JOBS=`), with coverage data of the unit tests and the small build |
| `make coverage` | Statement-block, branch-arm and cover-point coverage of the last `make test`, held to 90% |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make unit UNIT=timing_front` | One unit testbench |
| `make sim BUILD=large TEST=qpsk_sps4 SEED=1` | One top-level test |
| `make ber BUILD=large SCEN=scen/qpsk_sps4.txt` | Per channel: SER against theory, acquisition time, rms phase and timing error |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs applied to a copy) against the unit tests |
| `make formal` | SymbiYosys proofs at 4 channels |
| `make synth` | Synthesis of the large build with its units kept as modules, timing at the slow and fast corners, and cells, flip-flops and tile use per unit (`build/orfs_large/units.rpt`) |
| `make pnr UNIT=output` | Layout of one unit or sub-module of the large build through the OpenROAD flow (`build/pnr/<unit>`), then its cells, area, slack per corner, router violations and unrouted nets; without `UNIT`, every unit in turn |
| `make xreset` | The small build's synthesized netlist started from X in Icarus Verilog, failing on an unknown control output or control-state flip-flop after reset (outside the continuous integration, synthesizes the small build first when the RTL is newer) |
| `make gate` | One top-level test of the small build (`restart_post`, seed 19, or `GATE_TEST=` and `GATE_SEED=`) on its synthesized netlist, with the cells flattened into gates by Yosys, in Verilator (outside the continuous integration) |

Scenario files live in `dv/tests/cases/scen/`. The software register header is
`sw/ipk_regs.h`.

## Results

Results are listed only where they were measured, with the command that
measured them. Every row measured by `make sim` alone was run again on the
present RTL, and each of its tests passes. Target 2 is missed for BPSK, whose
points lie at 0.44 to 0.53 dB with the default settings and whose 2.8 point
loses lock at one seed. The RTL meets target 3 in its three acceptance sets,
while the reference model misses the condition after lock in one of them and
in ten of its 15 older sets (see the known issues).

| Result | Figure | Measured by |
| --- | --- | --- |
| Lint, both builds | Verilator `-Wall` and slang clean | `make lint` |
| Elaboration, both builds | No latch, combinational loop, undriven or multiply driven net; large build 114 register-file tiles, small build 52 | `make elab` |
| Continuous-integration list | 14 unit tests pass from all-zero and from random initial state; 77 of 79 top-level tests pass, and `handover_step_frame` and `handover_step_word` fail with exactly their listed failures while every other check of theirs passes (XFAIL) | `make test` |
| Coverage of the unit tests and the small build's top-level tests | 100% of 412 statement blocks and 94.9% of 806 branch arms of `rtl/`; 44 of 44 cover points hit. The two tests listed as failing are left out | `make coverage` after `make test` |
| One QPSK channel, 4.0 samples per symbol, Es/N0 10 dB, cfo 0.031, 200 ppm, random backpressure | SER 2.04e-3 against 1.56e-3 theory, lock at symbol 2,094, 99.99% bit agreement and 0.10 steps mean LLR difference against the reference model | `make sim BUILD=large TEST=qpsk_sps4 SEED=4` |
| The same at 3.7 samples per symbol (anti-alias filter in use), Es/N0 raised to 14 dB after lock, no backpressure | All 44 model frames delivered, lock at symbol 1,068, 100% bit agreement and 0.13 steps mean LLR difference | `make sim BUILD=large TEST=qpsk_sps37 SEED=37` |
| BPSK at 10 dB and 8PSK at 16 dB, otherwise as the first row | All 25 and 24 model frames, lock at symbol 1,070 and 1,582, 100% bit agreement, 0.26 and 0.09 steps mean LLR difference | `make sim BUILD=large TEST=bpsk_sps4 SEED=13`, `make sim BUILD=large TEST=8psk_sps4 SEED=14` |
| One QPSK channel at -45 and at -3 dBFS | Lock at about symbol 1,067 and 2,091 (model 1,070 and 2,094, bound 3,000), `AGC_GAIN` within 8 steps of 1/64 of the model's gain | `make sim BUILD=large TEST=level_low SEED=45`, `make sim BUILD=large TEST=level_high SEED=3` |
| The same channel stepped from -35 to -5 dBFS in LOCK and back, with the loops held while the symbol level is off | Stays in LOCK, all 25 model frames delivered, 99.94% bit agreement and 0.13 steps mean LLR difference | `make sim BUILD=large TEST=input_step_30db SEED=30` |
| Two channels at exactly 2.0 samples per symbol on alternate slots, +200 and -200 ppm, about 40 timing NCO wraps each | 170,414 of 170,414 released symbols delivered, 100% bit agreement | `make sim BUILD=large TEST=nco_wrap SEED=41` |
| A locked channel disabled and enabled again | Reacquires and releases exactly the reference model's 48 frames | `make sim BUILD=large TEST=qpsk_reenable SEED=21` |
| Commits held in LOCK and applied at the next unique word | Two commits of `LLR_SHIFT` and `MISS_LIMIT` on one channel: all 44 model frames, 100% bit agreement. Four commits written in mid-frame, at a unique-word end and one cycle after it: the new fields start at exactly the model's symbols, with `COMMIT_PENDING` and 8 refused writes as specified | `make sim BUILD=large TEST=commit_lock SEED=21`, `make sim BUILD=small TEST=commit_uw SEED=23` |
| A commit of `SPS` (2.00 to 2.0004) in LOCK, with a new session at the switch beat | All model frames of both channels delivered, 100% bit agreement, and the channel's 928 output beats from switch beat 5,331 on bit-identical to a clean start of the channel at that beat | `make sim BUILD=small TEST=commit_sps SEED=33` |
| Modulation change in LOCK, 8PSK to QPSK, QPSK to BPSK and QPSK to 8PSK, from every ambiguity (16 channels) | 35,840 of 35,840 symbols delivered, every frame within the error bound of one frame | `make sim BUILD=large TEST=mod_change SEED=51` |
| 8PSK with `ACQ` at its reset value at carrier offsets of 0.04 to 0.05 of either sign, 16 and 25 dB, 2.0 to 4.0 samples per symbol, 1,040 acquisitions in eight runs of the small build | Every acquisition reads LOCK at its symbol 3,000 and passes the comparison with the model, whose locks lie at a median symbol of 1,010 and at most 1,642 | `make sim BUILD=small TEST=acq_8psk_edge1 SEED=1` to `TEST=acq_8psk_edge8 SEED=8` |
| Cycle slips of 45 degrees (8PSK) and 90 degrees (QPSK) before, inside and after a unique word | Every slip flagged on exactly the expected frame and counted once in `SLIPS`, 17,155 of 17,155 symbols delivered | `make sim BUILD=small TEST=uw_slip SEED=11` |
| Bursts of one channel in consecutive cycles among 25 channels at full rate | Every second beat of a burst discarded, counted in `IN_DISCARDED` and raised as a `SPACING` event; every channel's output bit-identical to the same run without the extra beats | `make sim BUILD=large TEST=input_spacing SEED=91` |
| Seven sessions at switch beats in consecutive cycles with an APB restart of another channel among them, and 17 or more restarts and sessions within 256 cycles | The restart waits for the switch beats and its new session is bit-identical to a clean start; `RESTART_BUSY` and the 256-cycle rule hold for every channel | `make sim BUILD=small TEST=restart_bus SEED=71`, `make sim BUILD=large TEST=restart_table SEED=73` |
| Switch posts of eight channels in consecutive cycles, meeting configuration words | No post lost, every channel's output from its switch beat bit-identical to a clean start | `make sim BUILD=large TEST=switch_posts SEED=75` |
| Six channels that start, stop and restart, one of them committing `SPS` 3.0 to 5.0, and one whose timing NCO stays near its wrap | Every channel passes the comparison with the model, the last under the rule for timing loops that part at the wrap | `make sim BUILD=small TEST=sps_change SEED=52` |
| `uw_slip` under random `m_axis_tready` | Exactly the frames that 16-entry FIFOs with round-robin service cut under the test's own `tready` pattern are cut and counted | `make sim BUILD=small TEST=uw_slip_bp SEED=11` |
| A channel on every second slot restarted after lock under random backpressure | The new session's 6,572 output beats are bit-identical to a clean start of the same channel | `make sim BUILD=large TEST=restart_bp SEED=43` |
| Output FIFO overflow of one channel under a stalled output | 4 frames cut, each up to its next frame start; `DROP_FRAMES` 4 and `DROP_SYMBOLS` 1,130, equal to what the output lacks against the model; the other channels unaffected | `make sim BUILD=small TEST=fifo_overflow SEED=91` |
| Target 1, every input slot filled by 64 QPSK channels at 1.9996 samples per symbol | 1,000,000 beats in 1,000,000 cycles, `IN_ACCEPTED` and `IN_DISCARDED` equal to the reference model (the discards are beats before each channel's enable), 291,713 of 291,713 released symbols delivered | `make sim BUILD=large TEST=full64 SEED=3` |
| 64 QPSK channels of mixed ratios, the 15 roll-off 0.05 channels at their default timing BLT of 0.002 with the Gardner slope of their roll-off | All 64 channels pass the comparison with the model, SER bound included, and 368,486 of 368,486 expected symbols are delivered. Channel 46 (roll-off 0.05, Es/N0 11 dB) has 5 symbol errors in 6,251 symbols, as has the model | `make sim BUILD=large TEST=mix64 SEED=64` |
| Isolation, one channel at every second slot among channels that start, stop and restart | Output bit-identical to the same channel run alone, both builds (62,910 beats in the small build and 83,435 in the large build) | `make sim BUILD=small TEST=iso8 SEED=31`, `make sim BUILD=large TEST=iso64 SEED=5` |
| Bypass study, one unit removed or one loop opened at a time | The unmodified copy passes both tests, and 10 of 11 bypasses make `qpsk_sps4` or `qpsk_sps37` fail. The ingress AGC bypass does not, and on the present RTL it makes `level_low` and `level_high` fail on their `AGC_GAIN` reads only | `python3 scripts/bypass.py run`, and the AGC bypass applied to a copy with `make sim` |
| Mutants (deliberate test bugs applied to a copy) | 30 of 32 killed by their unit tests, M16 and M22 proved equivalent with eqy, with reasons in `dv/mutants/waivers.tsv` | `make mutants`, and M19 and M20 again after the last change of the control unit (`python3 scripts/mutants.py run --only M19,M20`) |
| Proofs at 4 channels | Forwarding (flop and tile storage), forwarding of the pipes without a forward path under the input rule taken as an assumption, isolation, output order, drop count and output progress proved unbounded | `make formal` |
| Loop stability at the 16-symbol loop delay | Both loops stable up to BLT 0.023 (timing) and 0.024 (carrier); at BLT 0.01 pole radius 0.982 and phase margins 37.0 and 37.9 degrees | `python3 -m dv.model.stability` |
| Target 2, uncoded SER at the SER 1e-2 point of theory, roll-off 0.20, 200 ppm, 206,080 to 294,616 payload symbols per point | Missed for BPSK. On RTL 5c4bfa3 the two runs of the 24 points pass, with BPSK at 0.44 to 0.48 dB, QPSK at 0.28 to 0.32 dB and 8PSK at 0.28 to 0.40 dB (table below). The BPSK margin is below the spread of one measurement: at 2.8 samples per symbol and seed 1 the BPSK channel slips in timing, loses lock and misses with 1.15 dB over 146,496 symbols, while QPSK and 8PSK lose 0.29 and 0.32 dB over 220,864 symbols, and seeds 2 and 3 give 0.46 and 0.49 dB for BPSK | `make ber BUILD=large SCEN=scen/ser_wide.txt`, `make ber BUILD=large SCEN=scen/ser_narrow.txt`, `make ber BUILD=large SCEN=scen/ser_sps28.txt`, `python3 dv/run.py ber --build large --scen scen/ser_sps28.txt --seed 2` (and `--seed 3`) |
| BPSK at its SER 1e-2 point, one waveform through four receiver settings: the defaults, a timing BLT of 0.002, `LLR_SHIFT` 0, and both, on RTL 5c4bfa3 | At 2.0 samples per symbol 0.51, 0.33, 0.32 and 0.14 dB over 331,072 symbols each, and 0.53, 0.33, 0.34 and 0.11 dB at seed 2. At 2.8 the two channels at the default timing BLT slip in timing, miss 9 and 8 frames and lose 2.04 and 1.80 dB, and the two at BLT 0.002 lose 0.31 and 0.12 dB over 236,493 symbols. At 2.8 and seed 2 no channel slips, and the four lose 0.48, 0.28, 0.29 and 0.07 dB. The reference model loses the same within 0.01 dB on every channel that does not slip | `make ber BUILD=large SCEN=scen/ser_bpsk20.txt`, `make ber BUILD=large SCEN=scen/ser_bpsk28.txt`, `python3 dv/run.py ber --build large --scen scen/ser_bpsk20.txt --seed 2` (and `ser_bpsk28.txt`) |
| QPSK and 8PSK at their SER 1e-2 points and 2.8 samples per symbol, one waveform each at the default `LLR_SHIFT` and at 0, on RTL 5c4bfa3 | QPSK 0.29 and 0.15 dB, 8PSK 0.32 and 0.15 dB over 236,493 symbols each. The reference model differs by at most 0.01 dB | `make ber BUILD=large SCEN=scen/ser_llr28.txt` |
| Target 2 on about 22,000 symbols per point at 2.0, 3.7 and 7.98 samples per symbol and 8PSK at 15.9 | Every point within the statistical bound of the short test, with losses of 0.22 to 0.44 dB over 21,952 to 23,807 symbols | `make sim BUILD=large TEST=ser_short SEED=1` |
| Target 3 on the RTL with the carrier handover, QPSK at 6 dB, offsets over plus and minus 5%, random timing, three acceptance sets of 100 trials at seeds drawn after the design was frozen, each run on to 20 frames after a lock at symbol 3,000 | -20 dBFS: 100 of 100 lock within 3,000 symbols, none slips or loses lock after lock. -45 dBFS: 99 lock (one at symbol 3,602), one slips once after lock on a wrong turn of the refinement and releases two rotated frames, none loses lock. -3 dBFS: 98 lock (two at symbol 3,350), none slips or loses lock. A second run of each stimulus with reads of `SLIPS` and `LOSSES` gave the same output and the same counts. Every run fails its comparison with the model (see the known issues) | `python3 dv/run.py ber --build large --scen scen/acq50_mid.txt --seed 448001` (and 448051), `acq50_low.txt` at 448101 and 448151, `acq50_high.txt` at 448201 and 448251, counted by `python3 -m dv.model.acq_rtl --dir <run folder>` |
| Target 3 in the reference model with the carrier handover, the same conditions, 20 frames after lock | Acceptance sets: 97, 99 and 99 of 100 lock at -20, -45 and -3 dBFS. At -20 dBFS 2 trials slip and 1 loses lock after lock, so that set misses the condition after lock. The 15 older sets lock 96 to 100 of 100, and the five from seed 101 meet the condition after lock | `python3 -m dv.model.acq --trials 100 --seed 448001` (and `--seed 448101 --level -45`, `--seed 448201 --level -3`), `python3 -m dv.model.acq --trials 100 --sets 3 --seed 1` at each level |
| Target 4 on the RTL with the carrier handover | rms phase error 2.05, 0.62 and 0.41 degrees and rms timing error 1.10%, 1.10% and 1.15% for BPSK, QPSK and 8PSK (model 2.08, 0.68 and 0.41 degrees), all within target 4. The window of the report starts two frames after lock and now holds the last frame of the handover. Measured from three frames after lock, outside the make target, the same runs give 0.28, 0.29 and 0.40 degrees | `make ber BUILD=large SCEN=scen/track_bpsk.txt` (and `track_qpsk`, `track_8psk`) |
| Target 4, Es/N0 20 dB, BLT 0.002, on the RTL before the input rule and the restart changes | rms phase error 0.28, 0.29 and 0.38 degrees and rms timing error 1.10%, 1.10% and 1.15% of a symbol for BPSK, QPSK and 8PSK. The reference model gives 0.27, 0.28 and 0.38 degrees and 1.09%, 1.10% and 1.16% on the same runs, and the RTL's sampling instant and carrier phase differ from the model's by at most 0.137% of a symbol and 0.019 degrees rms | `make ber BUILD=large SCEN=scen/track_bpsk.txt` (and `track_qpsk`, `track_8psk`) |
| Synthesis of the large build at 333 MHz, units kept as modules, on the RTL before the carrier handover, the frame-position move and the splits of the frame sync, the RRC filter, the carrier back's configuration row and the control unit's shadow rows | 368,721 cells (24,884 flip-flops), 112 register-file tiles with 67.0% of their bits used, area 73,178 um2, worst setup slack +764.4 ps at the slow corner with ideal clock and wires, worst hold slack -102.3 ps at the fast corner before clock tree and hold repair | `make synth` |
| Synthesis of the small build at 333 MHz, units kept as modules | 383,052 cells (30,169 flip-flops), 52 register-file tiles with 18.1% of their bits used, area 60,762 um2, worst setup slack +678.4 ps at the slow corner with ideal clock and wires, worst hold slack -102.3 ps at the fast corner before clock tree and hold repair, in 28 minutes with 1.5 GB | `bash scripts/synth.sh small` (run by `make xreset` and `make gate`) |
| `restart_post` seed 19 on the small build's netlist (the synthesis of the row above) | Passes as on the RTL: all 8,000 symbols of both channels delivered with 100% bit agreement, the same two output signatures as `make sim BUILD=small TEST=restart_post SEED=19`, and channel 0 after its second restart bit-identical to its run alone. The Yosys flattening takes 3 minutes (5.3 GB), Verilator 7 minutes (5.0 GB), the C++ build 4 minutes (4.1 GB) and the two test runs 3 and 2 minutes | `make gate` |
| Reset from X, small build's netlist (the synthesis of the row above), 16 reset cycles with idle inputs | `m_axis_tvalid`, `s_apb_pready`, `s_apb_pslverr` and `irq` known from the first reset edge and in all 83 cycles after reset, all 778 control-state flip-flops known, 9 register reads from the first cycle after reset as specified. 21,069 of the other 29,391 flip-flops are still X in the first cycle after reset. 1.5 minutes with 4.2 GB | `make xreset` |

`make synth` keeps the eleven units as modules so that it can count them, which
costs about 7% in cells against a flat synthesis of the same RTL.

The per-unit figures of the same run (`make synth`, `build/orfs_large/units.rpt`):

| Unit | Cells | Flip-flops | Tiles | Tile bits | Bits used | Used |
| --- | ---: | ---: | ---: | ---: | ---: | ---: |
| ingress | 17,653 | 2,221 | 5 | 20,480 | 10,688 | 52.2% |
| decimator | 34,839 | 3,780 | 21 | 86,016 | 80,128 | 93.2% |
| timing_front | 36,452 | 1,439 | 14 | 90,112 | 52,864 | 58.7% |
| carrier_front | 26,135 | 1,432 | 11 | 77,824 | 33,984 | 43.7% |
| matched_filter | 79,009 | 4,334 | 14 | 57,344 | 52,992 | 92.4% |
| timing_back | 26,033 | 1,039 | 4 | 20,480 | 14,848 | 72.5% |
| carrier_back | 28,449 | 2,046 | 4 | 20,480 | 12,608 | 61.6% |
| frame_sync | 65,432 | 3,636 | 12 | 57,344 | 46,464 | 81.0% |
| demapper | 20,765 | 989 | 0 | 0 | 0 | - |
| output | 8,719 | 833 | 8 | 65,536 | 22,528 | 34.4% |
| control | 25,228 | 3,135 | 19 | 81,920 | 60,096 | 73.4% |
| top level | 7 | 0 | 0 | 0 | 0 | - |
| block | 368,721 | 24,884 | 112 | 577,536 | 387,200 | 67.0% |

The loss against theory of every target 2 point, in dB, on RTL 5c4bfa3. Where
neither slips in timing, the reference model's loss over the same frames
differs from the RTL's by at most 0.01 dB. The BPSK points have no margin with
the default settings. A timing BLT of 0.002 with `LLR_SHIFT` 0 brings BPSK to
0.11 to 0.14 dB at 2.0 and 0.07 to 0.12 dB at 2.8, and `LLR_SHIFT` 0 brings
QPSK and 8PSK at 2.8 to 0.15 dB (see the known issues).

| Samples per symbol | BPSK | QPSK | 8PSK | Measured by |
| ---: | ---: | ---: | ---: | --- |
| 2.0 | 0.46 | 0.30 | 0.37 | `make ber BUILD=large SCEN=scen/ser_narrow.txt` |
| 2.8 | 0.44 | 0.29 | 0.33 | `make ber BUILD=large SCEN=scen/ser_narrow.txt` |
| 2.8 | 1.15 | 0.29 | 0.32 | `make ber BUILD=large SCEN=scen/ser_sps28.txt` |
| 2.8 | 0.46 | 0.31 | 0.33 | `python3 dv/run.py ber --build large --scen scen/ser_sps28.txt --seed 2` |
| 2.8 | 0.49 | 0.33 | 0.30 | `python3 dv/run.py ber --build large --scen scen/ser_sps28.txt --seed 3` |
| 3.0 | 0.48 | 0.32 | 0.30 | `make ber BUILD=large SCEN=scen/ser_narrow.txt` |
| 3.7 | 0.46 | 0.31 | 0.34 | `make ber BUILD=large SCEN=scen/ser_narrow.txt` |
| 4.0 | 0.47 | 0.31 | 0.40 | `make ber BUILD=large SCEN=scen/ser_narrow.txt` |
| 7.98 | 0.46 | 0.28 | 0.31 | `make ber BUILD=large SCEN=scen/ser_narrow.txt` |
| 15.9 | 0.47 | 0.31 | 0.33 | `make ber BUILD=large SCEN=scen/ser_wide.txt` (8PSK `ser_narrow.txt`) |
| 31.9 | 0.44 | 0.28 | 0.28 | `make ber BUILD=large SCEN=scen/ser_wide.txt` |

### Layout

The large build synthesizes to about 362,000 cells, far above the 40,000 cells
that one run of the OpenROAD flow can lay out on ASAP7 here, so the block is
laid out unit by unit. `make pnr UNIT=<unit>` lays out one unit of the large
build (64 channels) from `syn/config.mk` and `syn/constraint.sdc` and then
prints its figures with `scripts/pnr_report.py`, which fails on a negative
slack, a router violation, an unrouted net or a report that it cannot read.
A unit above about 50,000 cells is laid out by its sub-modules, so the matched
filter runs as `rrc_fold`, `rrc_rail` and `symbol_gain`. The RRC filter alone
is above that size in the flow's synthesis, so it is cut at its existing
register stage of folded tap pairs and chosen coefficients, and
`ipk_rrc_filter` only connects the parts. `rrc_fold` contains the delay line,
the tap folding, the coefficient sets and the slot fields that travel with
the sums. `rrc_rail` contains the 17 products and the first adder levels of
one rail. The I and Q rails are two instances of that module, so one layout
of `rrc_rail` stands for both. Each part holds every register of its own.

The frame sync is split in the same way, and `ipk_frame_sync` only connects
`frame_sync_core`, `frame_sync_pairs` and `frame_sync_eval`. The core
contains the slot pipeline, the configuration row, the accumulation window,
the search, the lock and realignment state, the apply points and the release
stage with the carrier handover. `frame_sync_pairs` contains the twelve
quarter-to-quarter products of the unique word evaluation, cut at their
existing register of pair sums, and `frame_sync_eval` contains the rest of the
evaluation with both CORDICs. Every signal between the parts leaves a
register or the late ring's register file, except the noise estimate and the
VERIFY phase, which leave the evaluation through logic (see the known
issues).

The table gives the cells after the flow's synthesis step
(`make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk IPK_ROOT=$PWD IPK_UNIT=<part> WORK_HOME=<folder> synth`).

| Part | RTL commit | Cells after synthesis | Register-file tiles |
| --- | --- | ---: | ---: |
| rrc_fold | 3f799e9 | 17,715 | 12 |
| rrc_rail | 3f799e9 | 24,255 | 0 |
| frame_sync_core | 18966b8 | 32,559 | 14 |
| frame_sync_pairs | 18966b8 | 23,529 | 0 |
| frame_sync_eval | 18966b8 | 33,987 | 0 |

The cell counts include the tiles. Both parts of the RRC filter and
`frame_sync_pairs` have been laid out (table below), and the two other parts
of the frame sync have not.

Every unit port is timed as facing a register stage of the
neighbouring unit, as the SDC states. Slack is in ps, WC is the slow corner
and BC the fast corner, and a positive worst slack is shown as it is.

| Unit | RTL commit | Cells | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC (TNS) | Router violations | Unrouted nets | Run time | Peak memory | Result | Measured by |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| demapper | 7242a94 | 24,750 | 2,895 | 46.0% | +968.0 | +125.3 | +1630.2 | +10.8 (0) | 0 | 0 | 35 min | 6.6 GB | Passes | `make pnr UNIT=demapper` |
| output | 7242a94 | 14,014 | 3,740 | 45.0% | +825.1 | +148.2 | +1224.3 | +11.2 (0) | 0 | 0 | 30 min | 5.0 GB | Passes | `make pnr UNIT=output` |
| decimator | 2eda0f7 | 57,477 | 11,497 | 48.0% | +134.7 | +102.7 | +1266.2 | +8.6 (0) | 0 | 0 | 172 min | 14.9 GB | Passes | `make pnr UNIT=decimator` |
| timing_back | 7de6c0b | 32,797 | 4,662 | 46.0% | +41.8 | +90.8 | +1212.6 | +13.5 (0) | 0 | 0 | 114 min | 9.1 GB | Passes | `make pnr UNIT=timing_back` |
| rrc_fold | 66a58fc | 30,066 | 6,079 | 48.0% | +870.6 | +113.8 | +1575.1 | +14.3 (0) | 0 | 0 | 57 min | 8.9 GB | Passes | `make pnr UNIT=rrc_fold` |
| rrc_rail | 881a67d | 26,015 | 3,080 | 43.0% | +251.1 | +160.9 | +1252.4 | +36.7 (0) | 0 | 0 | 21 min | 7.1 GB | Passes | `make pnr UNIT=rrc_rail` |
| ingress | a564544 | 33,815 | 4,755 | 55.0% | +5.1 | +119.2 | +781.1 | +11.6 (0) | 0 | 0 | 30 min | 8.1 GB | Passes | `make pnr UNIT=ingress` |
| timing_front | 3318b5e | 48,009 | 9,073 | 45.0% | +29.6 | +129.3 | +787.5 | +10.7 (0) | 0 | 0 | 111 min | 13.2 GB | Passes | `make pnr UNIT=timing_front` |
| frame_sync_pairs | 18966b8 | 23,701 | 2,844 | 41.0% | +205.6 | +185.5 | +1260.3 | +49.7 (0) | 0 | 0 | 42 min | 6.7 GB | Passes | `make pnr UNIT=frame_sync_pairs` |
| symbol_gain | 12d6fb1 | 28,753 | 3,490 | 36.0% | +883.0 | +103.8 | +1564.6 | -1.0 (-1.0) | 0 | 0 | 43 min | 7.9 GB | Fails hold at the fast corner | `make pnr UNIT=symbol_gain` |

The cells are standard cells without fill, tap and the register-file tiles
(8 in the output unit, 21 in the decimator, 4 in the timing back, 14 in
the timing front, 12 in `rrc_fold`, 5 in the ingress, 2 in the symbol gain), and the area includes
the tiles. The RTL of
the decimator, the timing back, the timing front, both parts of the RRC
filter, the ingress and `frame_sync_pairs` is the same at the commit of this README. The symbol gain runs at a core
utilization of 25% and a hold repair margin of 30 ps (`syn/config.mk`) and
misses hold at the fast corner by 1.0 ps on one path (see the known issues).
The nine other units and parts meet every condition of the layout: every net routed, no router violation, and positive
setup and hold slack at both corners. Earlier runs without the hold repair
margin of 20 ps in `syn/config.mk` missed hold at the fast corner by 7.2 ps
(demapper) and 18.0 ps (output unit), because the repair works on estimated
wires and the final report on extracted ones. The decimator runs with a halo
of 5 um around its 21 tiles, because with 2 um two clock buffers found no legal
site after clock tree synthesis. Its run shared the machine with a second
layout and peaked at 14.9 GB in detailed routing. The other units have not
been laid out yet (see the known issues).

## Release status

This block is not yet release 1.0. Every feature of the requirements is built
and runs at the top level, but these items stand between it and a release:

- A wrong turn of the carrier refinement is caught only after a slip, and the
  frames released before the restart carry rotated symbols. The reference
  model misses the condition of target 3 after lock in one of its three
  acceptance sets.
- A timing slip inside a payload, or late in a unique word, still releases one
  frame shifted by a symbol.
- A noise burst in the last quarter of an 8PSK unique word in LOCK can pass
  the jump test, and the noise estimate taken from that quarter alone can
  scale the next frame's LLRs down so far that it matches no transmitted
  frame (one frame in the model runs of `acq_8psk_reset` at seeds 8 to 16).
- A channel can stay in SEARCH for good in three cases that model studies
  found: an 8PSK channel at its SER 1e-2 point with `ACQ` at its reset value
  and an offset near 0.05 cycles per symbol (1 of 1,000 trials), a loss of
  lock during a deep fade, and a step of the input level down by 25 dB just
  after the acquired mark. No rule of the specification takes a channel out
  of SEARCH.
- Only the demapper, the output unit, the decimator, the timing back, the
  timing front, the ingress, the two parts of the RRC filter and
  `frame_sync_pairs` have a clean layout. The symbol gain misses hold at the
  fast corner by 1.0 ps, and the control, carrier front, carrier back,
  `frame_sync_core` and `frame_sync_eval` have not been laid out.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
