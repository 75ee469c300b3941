# Formal proofs

The proofs run SymbiYosys on the shared-context and output units at 4
channels. Every harness watches one channel that the solver chooses freely
(a register that holds its initial value) and keeps a shadow of that channel
only, so a proof covers every channel and every mix of traffic on the others.
Internal state is reached by hierarchical references from the harness, which
read_slang supports after flattening.

Run all of them, and the matching concurrent SVA in the unit testbenches,
with:

```
bash scripts/formal.sh
```

The script prints one line for each proof with `proved`, the depth of a
bounded check, or the failure, and exits nonzero on any failure, error,
timeout or missing tool. Work directories and logs are placed in
`build/formal/`. Each proof is limited to 300 seconds.

## Properties

| Harness | Task | Unit | Property | Engine | Result |
| --- | --- | --- | --- | --- | --- |
| `ipk_forward_fv` | `flops` | `ipk_ctx_pipe`, 8 bits | A read returns the last write, or the reset value when fresh | smtbmc yices | proved, k-induction depth 3 |
| `ipk_forward_fv` | `macros` | `ipk_ctx_pipe`, 1025 bits | Same, on 17 `fakeregfile_64x64` tiles | smtbmc yices | proved, k-induction depth 3 |
| `ipk_forward_fv` | `rule_flops` | `ipk_ctx_pipe` without forwarding, 8 bits | Same, with the input rule assumed at the ingress output | smtbmc yices | proved, k-induction depth 5 |
| `ipk_forward_fv` | `rule_macros` | `ipk_ctx_pipe` without forwarding, 1025 bits | Same, on 17 tiles | smtbmc yices | proved, k-induction depth 5 |
| `ipk_isolation_fv` | `flops`, `macros` | `ipk_ctx_pipe`, `ipk_mailbox` | Traffic on other channels never changes the watched channel's fresh flag, full flag or stored word | smtbmc yices | proved, k-induction depth 2 |
| `ipk_isolation_fv` | `nofwd_flops`, `nofwd_macros` | `ipk_ctx_pipe` without forwarding, `ipk_mailbox` | Same, with any traffic | smtbmc yices | proved, k-induction depth 2 |
| `ipk_order_fv` | `order` | `ipk_output` | Beats of the watched channel leave in write order, each once, and flushed symbols never leave | smtbmc bitwuzla | proved, k-induction depth 2 |
| `ipk_order_fv` | `count` | `ipk_output` | Accepted symbols equal delivered beats plus drop pulses plus flush counts plus symbols still held | smtbmc yices | proved, k-induction depth 4 |
| `ipk_progress_fv` | none | `ipk_output` | With `m_axis_tready` high, a symbol written to its FIFO is taken on `m_axis` within 66 cycles | smtbmc bitwuzla | proved, k-induction depth 2 |

The forwarding proof allows any pattern of reads, writes and restarts, which
contains the write-back 1 or 2 cycles after the read that the units use. Its
`cover_flops` task reaches a same-cycle forward and write-backs at distance 1
and 2.

The context pipes built without forwarding (`FORWARD = 0`) are correct only
because of the input rule of the specification: the ingress discards a beat
whose channel equals that of the beat it accepted in the previous cycle. The
`rule_` tasks take that rule as an assumption on the slots that leave the
ingress. The harness feeds those slots to the read port through a fixed
latency of 3 cycles and allows a write-back only for the channel read in the
cycle before, as the units that use such pipes do. The proof does not cover
the ingress, which enforces the rule, nor that each unit keeps the slot
spacing and writes back one cycle after its read. The `cover_rule` task reaches
a read that returns the word written back two cycles before, at depth 12.
With the assumption removed, the `rule_flops` proof fails in its base case at
step 6, which was run once by hand on a copy of the harness. The isolation
proof needs no input rule, so its `nofwd_` tasks take any traffic. The ordering proof tags two symbols of the watched channel in the LLR
bits and follows them through the FIFO, the read in flight and the staging
queue. At 4 channels the FIFO array holds 1,408 bits and is mapped to one
`fakeregfile_64x64` tile, so the harness reads the tags from the tile model. The progress bound is `16 * NUM_CH + 2` cycles from the write to the
handshake, because every channel with waiting symbols is granted within
`NUM_CH` cycles and a symbol has at most 15 symbols ahead of it.

## Modelling choices

The harnesses start in reset and allow a reset in any later cycle. Channel
numbers are kept below `NUM_CH`, as the ingress does. The flop array is read
with `SYNTHESIS` undefined and every `x` is replaced by a free value, so a
read that meets a write of the same address returns an arbitrary word for
both mappings.

The ordering and progress harnesses share `ipk_output_env_fv`, which holds
`ipk_output`, its restart driver, the input assumptions and the watched
channel. It advances a channel's epoch one cycle before its restart, as
`ipk_control` does, and restarts are at least 17 cycles apart.
A symbol presented in the cycle of its channel's epoch change carries the old
epoch. Nothing is assumed about the drop events. A restart reports its whole
flush as one event with a count, next to the symbol drop pulses, so a flush
never waits for a cycle without a symbol drop.

## Concurrent SVA

`dv/sva/ipk_formal_props_sva.sv` holds the same properties as bound checkers
for Verilator. Forwarding is checked by `ipk_ctx_pipe_sva`.

| Checker | Bound to | Property |
| --- | --- | --- |
| `ipk_ctx_isolation_sva` | `ipk_ctx_pipe` | Fresh flags move only for their own channel |
| `ipk_mailbox_isolation_sva` | `ipk_mailbox` | Full flags move only for their own channel |
| `ipk_ram_isolation_sva` | `ipk_ram_1r1w` | A read returns the last write to its address, for flops and macros |
| `ipk_output_order_sva` | `ipk_output` | Write order per channel, drop accounting, and the progress bound |

The script compiles the `ctx_pipe` and `output` unit testbenches with this
file added. The mailbox checker only runs where a testbench instantiates
`ipk_mailbox`.
