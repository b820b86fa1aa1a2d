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

- 16 ingress ports, each with a 16-byte compacting buffer that is its skid
  buffer, null-byte compaction in one network per port, and segment close at
  TLAST, at 56 bytes and on the hold timer.
- A 4 KiB segment buffer in four skewed banks with a write arbiter per bank
  and a read allocator.
- Deficit round-robin with deficits refilled by time from the programmed
  rates (wire bytes per 256 cycles) and the spare capacity shared
  round-robin, reserved credit spent before shared-pool credit, a
  per-channel pool cap, and the 80% admission check.
- Flit assembly in a three-flit buffer with the piece rule, fresh ack and
  credit fields, one pipelined CRC-32 tree shared by both beats, sequence
  numbers and ACK flits with the full credit vector.
- Go-back-N replay from the replay buffer on a NAK or the replay timer, with
  the piece debt applied to replays, the replay limit and resume after a
  retrain.
- CRC and sequence checks, one NAK per error event, duplicate discard, credit
  extraction and segment unpacking at one piece per cycle.
- A shared 128-slot receive buffer that stores each segment at its flit
  payload position, with linked lists, four egress lanes that realign a beat
  with one 8-byte funnel shift, one output register per port and cumulative
  credit counters.
- Link bring-up through the PHY training handshake, the three-step INIT
  handshake with fresh, seen, heard and active flags, retrain, peer-reset flush and
  low-power idle through the PHY handshake, with the ACK refresh kept running
  until the PHY acknowledges low power.
- The AXI4-Lite register tunnel: up to four ordered accesses with 8-bit tags,
  AW and W taken on their own handshakes with ready outputs driven from
  registers, a read that never waits on W, timeouts, withdrawal of requests
  whose access has ended, stale-response discard and a pipelined manager on
  the far die.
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

`make ci` runs `lint` (Verilator `-Wall` and slang `-Werror` on each of the
five shipped builds with that build's options, and a Yosys check that no
input port reaches an output port without a register between them),
`elab` (Yosys on the five builds: no latch, loop, undriven or multiply driven
net), `formal` (SymbiYosys, and the proof properties as concurrent SVA in
Verilator), `coverage` and `mutants`. `coverage` builds the unit testbenches
and the top-level testbench (full build and the build without options) with
Verilator coverage, runs every test of `make test` on them once with the
same pass rules, and fails below 90% of lines or branches of `rtl/`, on an
unhit cover point or on a stale waiver (`dv/tests/coverage_waivers`).
`mutants` runs the 30 planted faults of `dv/tests/cases/mutants.tsv`, which
are deliberate test bugs, each on its own copy of `rtl/`. A test listed in
`dv/tests/known_issues.txt` (or a unit seed in its testbench's list) is an
expected failure only when it ends with its listed error message and no
other error, assertion or time-out. `make test` runs
the same tests without coverage, `make model` the Murphi models, `make synth`
the synthesis, `make pnr UNIT=<unit>` the layout of one unit (`make pnr`
alone runs every unit and then `make gate`), `make gate` the gate-level
checks of the synthesized netlist and `make cells UNIT=<unit>` a quick cell
count of one unit (`MAP=asap7` maps it on the ASAP7 libraries), all outside
CI. The tools are
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Rumur and the
OpenROAD flow scripts with the ASAP7 platform.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| payload efficiency at saturation, lengths 16 to 1,024 bytes, random TKEEP on the last beat | at least 90% | 93.7% | `make top` (test `efficiency`) |
| worst ingress-to-egress latency at 70% load, 16 phase-aligned paced channels | at most 80 cycles | 77 cycles (mean 47.8), no paced source sees TREADY low | `make top` (test `latency`) |
| the same with TIME flits inside the bursts | at most 80 cycles | 77 cycles | `make top` (test `latency_time`) |
| four channels programmed at 1,433 bytes per 256 cycles | each at its rate | 1,643 to 1,688 | `make top` (test `rate_quad`) |
| five channels programmed at 1,100 bytes per 256 cycles | each at its rate | 1,253 to 1,384 | `make top` (test `rate_five`) |
| every channel backlogged, RATE 1,400 on channels 0 and 1 and 200 on the others; every window of 17 periods and 128 cycles at egress | at least 15 x RATE wire bytes (21,000 and 3,000) | at least 25,147 and 4,323 | `make top` (test `rate_weights`) |
| channels 0 to 7 backlogged, RATE 1,433 on channel 0 and 500 on the others; the same windows | at least 21,495 and 7,500 wire bytes | at least 27,552 and 12,250 | `make top` (test `rate_weights_eight`) |
| other channels' throughput with one egress port stalled | 20 bytes per cycle | 25.0 | `make top` (test `stalled_egress`) |
| 16 sources of 4-byte samples at 0.31 beats per cycle | no sustained backpressure, latency within target | passes, 78 cycles | `make top` (test `sparse_samples`) |
| one ingress port alone at a beat per cycle | TREADY always high | 8.00 bytes per cycle | `make unit-ingress` |
| one egress port with TREADY always high, alone and after a peer reset | at least 0.95 beats per cycle | 1.00 beats per cycle | `make top` (tests `one_channel_rate`, `rate_after_reset`) |
| a backlogged egress port beside 15 busy ports with random stalls | at least 7 beats in 8 cycles | 0.70 on ports 15 and 13 at the top level, 0.631 to 0.896 over every port in the unit testbench | `make top` (tests `egress_share_15`, `egress_share_13`); `make unit-rxbuf` (seeds 101 to 112, every port in turn) |
| the same, on every port, floor of the figure listed before | at least 0.63 beats per cycle on every port | 0.666 to 0.734 at the top level (seeds 89 and 90), 0.631 in the unit testbench | `make top` (test `egress_share_every_port`); `make unit-rxbuf` (seeds 101 to 112) |
| longest wait of a ready egress port with a stored segment, every port released at once | at most 128 cycles | 86 cycles | `make top` (test `egress_wait_all`) |
| line and branch coverage of `rtl/`, waivers excluded, over every unit and top-level test | at least 90% each | 99.8% of lines, 99.7% of branches, 14 of 14 cover points | `make coverage` |
| planted faults | each killed, at most two waived | 28 killed, 2 survivors waived (rows 4 and 41) | `make mutants` |
| read-allocator proof at two channels (no bank twice, every waiting entry within four cycles) | proved | proved, unbounded (abc pdr) | `make formal` |
| go-back-N replay state at a 4-entry window: each flit accepted once, in order, with its stored data; window and replay pointer bounds | proved | proved, unbounded (abc pdr) | `make formal` |
| go-back-N progress once errors stop: the oldest flit acknowledged within 20 cycles | proved | bounded, depth 36 (abc bmc3) | `make formal` |
| credit conservation at two channels and 8 RX slots: credits plus segments in flight plus occupancy constant, drops included, pool never overcommitted | proved | proved, unbounded (k-induction, 8 cycles) | `make formal` |
| the three proofs' properties as concurrent SVA in Verilator, random legal stimulus | no assertion fires | passes, seeds 1 to 4 | `make formal` (`formal-sim`) |
| link message model and transmit pipeline model | no error | no error | `make model` |
| CRC errors recovered with random bit flips, 1 beat in 50 | every byte once and in order | 210 and 214 flits with CRC errors, no loss | `make top` (test `bit_errors`) |
| recovered remote frame pulse at PHY latencies 8/8, 16/16 and 8/16 | within one cycle of the programmed offset | within one cycle, every pulse | `make top` (test `time_transfer`) |
| lost credit return just before low-power entry, either direction | delivered without a retrain | delivered 279 cycles after the request | `make top` (tests `lp_lost_credit_ab`, `lp_lost_credit_ba`) |
| standard cells, SRAM macros excluded, every feature built | below 40,000 | 88,197 (first full synthesis 139,445) | `make synth` |
| worst setup slack at the slow corner before placement, 2.5 ns clock | no negative slack | +33.3 ps (RX buffer lane binding registers), no failing endpoint | `make synth` |
| layout of each unit at 2.5 ns, WC and BC: every net routed, no router DRC violation, no negative setup or hold slack | met on every unit | `bl_sched`: all nets routed, no DRC violation, setup -271.0 ps and hold -4.5 ps at WC; `bl_link` stops at clock tree synthesis on hold; `bl_tunnel` stops there too, and with the timing repair after clock tree synthesis and global routing left out routes every net with no DRC violation, setup +223.2 ps (WC) and +371.3 ps (BC), hold -200.1 ps (WC) and -88.8 ps (BC) on 1,299 endpoints, every one of them a path from an input port; `bl_flit_tx`: all nets routed, no DRC violation, hold met (+11.8 ps), setup -188.6 ps at WC on 2 endpoints, both paths from an input to `o_rd_push`; `bl_rxbuf`: stopped in detailed routing with about 9,900 violations, and after global routing setup -329.7 ps from inputs and -119.7 ps between flops at WC, hold -61.9 ps at BC from inputs; `bl_flit_rx`, `bl_segbuf` and `bl_ingress` not run in their present form | `make pnr UNIT=<unit>`, for `bl_tunnel` with `SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1` |
| synthesized netlist, one top-level test | passes | `one_channel` passes | `make gate-top` |
| synthesized netlist started from X in Icarus: every control output known after reset | known | known from the last reset cycle on | `make gate-reset` |

Cells by unit, from the same `make synth` run (budgets from the plan; the
main blocks of each reworked unit are in `doc/synthesis.rst`):

| unit | cells | flops | budget |
| --- | --- | --- | --- |
| `bl_ingress` | 17,352 | 2,728 | 12,500 |
| `bl_segbuf` | 8,762 | 975 | 4,500 |
| `bl_sched` | 4,819 | 934 | 2,000 |
| `bl_flit_tx` | 20,020 | 2,007 | 8,000 |
| `bl_flit_rx` | 8,194 | 1,857 | 4,200 |
| `bl_rxbuf` | 19,632 | 3,329 | 5,500 |
| `bl_link` | 546 | 132 | 500 |
| `bl_tunnel` | 8,819 | 2,108 | 2,800 |
| total (with 53 cells of top-level glue) | 88,197 | 14,071 | 40,000 |

Unit counts move by several hundred cells between runs of `make synth` with
no change to the unit's RTL (`bl_flit_rx` by 408 since the run before this
one), because abc maps each unit with timing from the whole design.
`bl_flit_tx`, taken alone through the layout flow's synthesis step, gave
19,414 cells before its last change and 18,245 after it.

## Known issues

The same list, with reasons, is in `doc/known_issues.rst`.

- The design is 88,197 standard cells against the target of below 40,000
  (`make synth`), and every unit is over its budget (table above) after two
  area passes. The third area pass of the plan has not been built.
- Setup slack before placement is only +33.3 ps (`make synth`), at the RX
  buffer's lane binding registers.
- Layout and timing after routing have not been run on `bl_flit_rx`,
  `bl_segbuf` and `bl_ingress` in their present form, and every unit laid
  out fails (`make pnr UNIT=<unit>`). `bl_sched` misses setup by 271.0 ps
  and hold by 4.5 ps at WC. `bl_link` stops at clock tree synthesis on hold,
  and so does `bl_tunnel`, whose hold repair reaches the flow's buffer
  limit. Laid out without timing repair after clock tree synthesis,
  `bl_tunnel` routes clean and meets setup, but fails hold by 200.1 ps at WC
  on 1,299 paths, all from input ports: the SDC's minimum input delay of
  50 ps is measured from the ideal clock edge, while the unit's clock
  reaches its flops 90 to 270 ps later. `bl_flit_tx` routes clean and meets
  hold, but misses setup by 188.6 ps at WC on two paths from an input to
  `o_rd_push`, which the SDC gives 500 ps. `bl_rxbuf` did not finish
  detailed routing, and after global routing it misses setup by 119.7 ps at
  WC between flops (egress port word register to the allocator's lane
  selects, +33.3 ps before placement) and by 329.7 ps from `i_flush`. The whole design is laid out unit by
  unit, because its detailed routing does not fit in memory, and the
  project's SDC gives a unit's paths from input to output only 500 ps, which
  four units already miss before placement.
- With the PHY looped back, the synthesized netlist started from X sends
  unknown bytes in its first INIT flit (`make gate-reset
  GATE_RESET_ARGS=+loopback`); the cause is not found.
- Test `tunnel_offsets` fails its coverage of tunnel headers at offsets 1 to
  51, because the transmitter opens a flit for every tunnel segment.
- Planted fault row 41 (a reset value of the tunnel request credit flag in
  `bl_sched`) survives and is waived, because the planner drains in the one
  cycle it changes. Row 4 is the other waived row.
- A backlogged egress port beside 15 busy ports takes under 7 beats in 8
  cycles: tests `egress_share_15` and `egress_share_13` fail at 0.70 beats
  per cycle (`make top`), and the unit testbench measures 0.631 to 0.896
  over every port (`make unit-rxbuf`, seeds 101 to 112, listed as expected
  failures).
- The floor of 0.63 beats per cycle on every backlogged egress port holds
  with little margin: 0.631 on port 10 of unit seed 104 (`make unit-rxbuf`).
- The 128-cycle bound on the wait of a ready egress port is a tested figure
  (86 cycles in `egress_wait_all`), not one that holds by construction.
- The latency target holds with little margin (77 to 78 cycles on the test
  seeds, 80 to 81 on another seed of `sparse_samples` in trial runs, and 80
  in a trial run of the aligned burst with every channel rated).
- The rate guarantee rests on an argument and simulation, and the rate tests
  would miss a shortfall of under about 14%.
- One beat per cycle per ingress port holds only while early bank requests
  are granted; a beat that leaves two words waiting can drop TREADY for a
  cycle.
- The scheduler can take about 144 cycles to see returned credit under full
  load.
- A DATA flit that carries a tunnel request carries nothing else, so register
  traffic beside saturated streams costs up to one flit per request.
- A restarted side relies on the PHY retraining both sides, as the interface
  requires, to clear the heard flag of its peer's INITs.
- The go-back-N progress property is bounded at depth 36 (`make formal`).
- Coverage counts procedural code only, and one coverage waiver rests on
  reasoning, not on a proof.
- Several design review covers are open (latency on eight or more seeds, the
  directed aligned burst, the rewritten `tunnel_offsets`, headers at offsets
  26 and 27, a tunnel segment behind a straddling piece, and more rate
  cases), and some corners have no test (partial-strobe `RATE` writes,
  configuration writes during a handshake, an INIT flit right after a TIME
  flit, a hold close past the wrap of the shared hold count, a replayed
  header with a stale ack).
- The register tunnel's far side has no timeout of its own.
- `CNT_TIME_DROPPED` infers a lost TIME flit from a gap in frame times, and
  far frame pulses must be at least 19 cycles apart.
- A side whose peer never requests low power leaves its request at every
  send window, and the receiver's flit storage bound is checked in
  simulation only.
