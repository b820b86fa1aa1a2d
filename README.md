# Blansko-D2D

Blansko-D2D is a die-to-die adapter in SystemVerilog. It carries 16
AXI-Stream channels in each direction, packed into 64-byte flits over a
256-bit PHY at 400 MHz, with go-back-N flit replay, credit flow control over
a shared receive buffer, an AXI4-Lite register tunnel, frame-time transfer,
low-power idle and an APB4 register file. One instance,
`bl_d2d`, sits on each die between the AXI-Stream fabric and the PHY.

```
 16 x AXI-S in --> bl_ingress --> bl_segbuf --> bl_flit_tx --> PHY tx (256 b)
                                    ^   ^          ^   ^
                       bl_sched ----+   |          |   +-- acks, NAK, credits
                       (grants)         |          +------ INIT, tunnel, TIME
 APB4, AXI4-Lite -> bl_tunnel           |
                                        +--- bl_flit_rx <-- PHY rx (256 b)
                                                 |
 16 x AXI-S out <------------- bl_rxbuf <--------+
                  bl_link: training, INIT handshake, retrain, peer reset, low power
```

## Features that run today

- 16 ingress ports with 2-entry skid buffers, four shared write lanes,
  null-byte compaction, and segment close at TLAST, at 56 bytes and on the
  hold timer.
- A 4 KiB segment buffer in four skewed banks with a write allocator and a
  read allocator.
- Deficit round-robin by programmed rate, reserved and shared-pool credits
  with a per-channel cap, and the 80% admission check.
- Flit assembly with the piece rule, fresh ack and credit fields, a pipelined
  CRC-32, sequence numbers and ACK flits with the full credit vector.
- Go-back-N replay from the replay buffer on a NAK or the replay timer, with
  the piece debt applied to replays, the replay limit and resume after a
  retrain.
- CRC and sequence checks, one NAK per error event, duplicate discard, credit
  extraction and segment unpacking at one piece per cycle.
- A shared 128-slot receive buffer with linked lists, four egress lanes and
  cumulative credit counters.
- Link bring-up through the PHY training handshake, the three-step INIT
  handshake with fresh, seen and active flags, retrain, peer-reset flush and
  low-power idle through the PHY handshake.
- The AXI4-Lite register tunnel: up to four ordered accesses with 8-bit tags,
  timeouts, stale-response discard and a pipelined manager on the far die.
- Frame-time transfer: TIME flits after each local frame pulse, the two-way
  offset with the programmed asymmetry correction, and the remote frame pulse
  extrapolated with the programmed period.
- Build options that remove the tunnel, time transfer and low-power idle,
  each alone or all three, with the port list unchanged.
- The APB4 register file with counters, status, admission refusal and the
  interrupt, and a C register header in `sw/bl_d2d_regs.h`.

The specification is `doc/interface.rst`. The other pages under `doc/`
describe the units, the protocol models, the review and the verification.

## Build and test

Test command: `make ci`

`make ci` runs `lint` (Verilator `-Wall` and slang on the five shipped builds),
`test` (unit testbenches and the top-level tests), `elab` (Yosys on the five
builds: no latch, loop, undriven or multiply driven net), `formal`
(SymbiYosys) and `mutants` (planted faults, listed as deliberate test bugs in
`dv/tests/cases/mutants.tsv`). `make model` runs the Murphi models and
`make synth` the synthesis, both outside CI. The tools are Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, Rumur and the OpenROAD flow scripts
with the ASAP7 platform.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| payload efficiency at saturation, lengths 16 to 1,024 bytes, random TKEEP on the last beat | at least 90% | 92.1% | `make top` (test `efficiency`) |
| worst ingress-to-egress latency at 70% load, 16 phase-aligned paced channels | at most 80 cycles | 74 cycles (mean 45.6) | `make top` (test `latency`) |
| four channels programmed at 1,433 bytes per 256 cycles | each at its rate | 1,556 to 1,564 | `make top` (test `rate_quad`) |
| five channels programmed at 1,100 bytes per 256 cycles | each at its rate | 1,316 to 1,382 | `make top` (test `rate_five`) |
| other channels' throughput with one egress port stalled | 20 bytes per cycle | 25.3 | `make top` (test `stalled_egress`) |
| 16 sources of 4-byte samples at 0.31 beats per cycle | no sustained backpressure | passes | `make top` (test `sparse_samples`) |
| read-allocator proof at two channels (no bank twice, every waiting entry within four cycles) | proved | proved, unbounded (abc pdr) | `make formal` |
| go-back-N replay state at a 4-entry window: each flit accepted once, in order, with its stored data; window and replay pointer bounds | proved | proved, unbounded (abc pdr) | `make formal` |
| go-back-N progress once errors stop: the oldest flit acknowledged within 20 cycles | proved | bounded, depth 36 (abc bmc3) | `make formal` |
| link message model and transmit pipeline model | no error | no error | `make model` |
| CRC errors recovered with random bit flips, 1 beat in 50 | every byte once and in order | 196 and 200 per direction, no loss | `make top` (test `bit_errors`) |
| recovered remote frame pulse at PHY latencies 8/8, 16/16 and 8/16 | within one cycle of the programmed offset | within one cycle, every pulse | `make top` (test `time_transfer`) |
| ack delay of a die with low power enabled towards a peer without it | at once, no replay | 13 cycles | `make top` (test `lp_one_sided`) |
| standard cells, SRAM macros excluded, every feature built | below 40,000 | 131,252 (before time transfer) | `make synth` |
| worst setup slack at the slow corner before placement, 2.5 ns clock | no negative slack | -55.6 ps, 9 endpoints (before time transfer) | `make synth` |

The synthesis figures come from a `make synth` run on the RTL with replay,
the register tunnel and low-power idle, before time transfer was added. The
failing endpoints all run from the write allocator's priority pointer into
the ingress request registers (see `doc/synthesis.rst`).

## Known issues

The same list, with reasons, is in `doc/known_issues.rst`.

- The design is 131,252 standard cells against the target of below 40,000
  (`make synth`). No area reduction has been made yet. The largest units are
  `bl_ingress`, `bl_flit_tx`, `bl_rxbuf` and `bl_flit_rx`.
- Nine setup endpoints fail at the slow corner before placement, by up to
  55.6 ps, from the write allocator's priority pointer into the ingress
  request registers. No layout has been run (`make pnr` does not exist yet).
- Test `latency` fails its check that no paced source ever sees TREADY low.
  When all 16 paced sources present in the same cycle, every port asks for its
  two-beat write at once and half of them wait one or two cycles. The worst
  beat latency (74 cycles) is within the target.
- Only the planted faults of `bl_segbuf` and `bl_rxbuf` (5 of 30) run in CI.
  The other 25 need a top-level build each and run with `make mutants-all`,
  which has not been run in full. A partial run on an earlier revision found
  row 4 (a tunnel path of `bl_sched`) surviving its listed test.
- No formal proof of credit conservation, the go-back-N progress property
  is bounded at depth 36 (`make formal`), and coverage is not measured.
- `CNT_TIME_DROPPED` infers a lost TIME flit from a gap in frame times, so
  several lost flits in a row count as one.
- Low-power idle can hang the link if the last ACK carrying a credit return
  is corrupted just before entry, because the ACK refresh does not run in
  low power (found by reasoning, no test yet). `LP_CTRL.DELAY` must be at
  least the PHY's one-way latency, which nothing enforces.
- The register tunnel's far side has no timeout of its own: a far subordinate
  that never answers blocks its slot, and later accesses then time out at
  the near side. A read accepted behind a write address waits for that
  write's data, so a manager that holds back W until a read completes
  deadlocks.
- Design review rows marked open in `doc/design_review.rst` have no test yet.
