# Hummock-RTR

Hummock-RTR is a radiation-tolerant, input-queued packet router with four
virtual channels per port, written in synthesizable SystemVerilog for ASAP7 at
600 MHz. It is built from one parameterized source in two sizes: an 8-port
build with a flat crossbar and a 32-port build. Port 0 is the internal
management port, and every other port exchanges one 80-bit link word per cycle
with an external serializer.

The 8-port build is integrated and tested end to end. A short cut of both
directions of a link is recovered by replay, a dead output keeps its
committed packets for the packet timer, and VC0 moves between the links of a
group under one close-and-settle rule. A per-cycle credit monitor checks the
credit invariant on every link of the top-level benches. The switch core
allocates in three registered stages and meets 600 MHz on its own before
placement, but the whole router does not, because paths cross units within
one cycle (K3). Failing tests are listed with their reasons in
dv/known_issues.txt and doc/known_issues.rst. The 32-port
build has its hierarchical crossbar of sixteen 8x8 subswitches and follows
the same dead-output rule. Three of its tests run in CI. Its uniform
throughput misses its target (K16), so it is not offered as a product yet.

## Block diagram

```
              +---------------------------- hmk_router ----------------------------+
 link rx  --> | hmk_link rx --> hmk_inbuf --> hmk_route <--> hmk_table (2 banks)   |
 (per port)   |     |  ^            |            |                                  |
              |     |  | credits    v            v                                  |
              |     |  +------- hmk_switch: hmk_vcalloc, hmk_swalloc, hmk_xbar     |
              |     v                            |                                  |
 link tx  <-- | hmk_link tx <---------------- hmk_outq (credit mirror, VC0 lane)    |
              |                                                                     |
 APB      <-> | hmk_mgmt (APB, counters, table access, in-band engine on port 0)   |
 irq      <-- | hmk_fault (voted configuration, link death, masking, timeouts)     |
              +---------------------------------------------------------------------+
```

## Features

- Link layer: CRC-8 with the sequence number folded in, CRC-16 inside control
  words, go-back-N retry from a 128-word SEC-DED replay buffer, piggybacked
  credits, heartbeat and dead-link watchdog, bring-up and retrain that keep or
  restart state as the peer requires.
- Input buffer: 4 KiB per port shared by four VCs as linked lists, 32 flits
  reserved per VC, SEC-DED on data, next pointers and free list, voted control
  state, cut-through bypass into four staging registers per VC.
- Routing: logical addressing through a two-epoch SEC-DED route table with a
  scrubber and clone walk, path addressing with hop stripping, link groups,
  adaptive minimal and non-minimal selection by a shared cost-order matrix,
  escape fallback to VC1.
- Switching: VC allocation under the escape rule beside the switch input
  stage, then the output stage and the crossbar straight from the staging
  registers, VC0 first and age order within a class, a next-owner slot that
  hands an output VC between packets with no idle cycle in the 8-port build,
  crossbar words carried inside a SEC-DED codeword with index and
  destination checks.
- Large build: row buses to sixteen 8x8 subswitches with 4-flit buffers per
  input VC, separate VC0 and bulk output registers, a 4:1 column stage per
  output, and downstream credits assigned to one subswitch before they are
  spent.
- Output: credit mirror of the downstream buffer, VC0 lane past the output
  staging FIFO, head rewrite, congestion estimate and hint export.
- Fault handling: triplicated, voted, self-refreshing configuration and
  control state, SEC-DED statistics counters, link-death masking, dead
  outputs that drop and count at once, VC0 order across a link group by a
  close that waits for the old path's credits and a hold at the receiving
  side, per-VC packet timeout with truncation by error end marks, port
  restart, voted reset synchronizers with a minimum core reset of 160 cycles.
- Management: APB slave and in-band requests on port 0, per-port error and
  traffic counters, wrapping epoch counters, indirect table access, interrupt.

The register map is in doc/interface.rst and include/hmk_regs.h.

## Measured results

Each figure below is printed by `make test` (the test name is given) on the
8-port build, except where the 32-port crossbar unit or another make target
is named. Every 8-port top-level test runs on one shared build of the
top-level bench with a random stream of its own. The 32-port rows marked
make test are the cut runs of CI on the final tree. The rows marked make
large come from one run of make large on the final tree, in which
large_uniform (K16) and large_death_return (K46) failed and the others
named below passed.

| Figure | Result | Limit | Test |
|---|---|---|---|
| Idle VC0 head latency, receive pin to transmit pin | 8 cycles | 9 | top_latency |
| VC0 8-flit tail, 100% bulk load and 10% VC0 per port | mean 15.6, p99 22, max 29 cycles | 60 | top_vc0_load |
| Same, bit error rate 1e-6 on every link | p99 24, max 35 cycles | 60 plus one replay round trip | top_bit_errors |
| Seven inputs sending VC0 to one output at 85% load | p99 42, max 54 cycles; output busy 96.5% when saturated | | top_hotspot |
| Word error rate 1e-3 on every link | nothing lost or duplicated, every CRC failure counted | | top_ber_stress |
| Bit error rate 1e-4 on every link (word error rate 0.008) | 1,050 packets, none lost or duplicated, 129 of 129 check failures counted, 82 of them on words carrying credits | | top_ber_stress_1e4 |
| Forced single and double upsets under traffic in input buffer, pointers, free list, table rows, crossbar words, voted registers, output-queue state, output staging words, reset leaves and restart flops | singles corrected and counted once (leaf repairs are not counted), doubles contained and counted | | top_upset_inbuf, top_upset_next_double, top_upset_free_double, top_upset_table, top_upset_xbar, top_upset_voted, top_upset_outq, outq_stage_upset, outq_check_held, top_upset_leaves |
| Forced single upsets under traffic in every state group of the 32-port switch core | 8,811 packets unaltered, VOTE_CORRECTED 377 for 377 cycles with a wrong copy, 12 flipped words counted in OUT_ECC_CORRECTED | | large_upset (make large), xbar_hier_upset |
| Link death declared to port masked | 260 cycles from the last good control word at the receive pin to the cleared live bit, in both builds (PORT_STATUS read 258 cycles after the cut) | the specification's 256 + 16 after the last good control word | top_link_death, large_death_hold (make large) |
| Death gap at HEARTBEAT_PERIOD (P) of 16, 135 and 255 | a silent gap of 4P cycles is survived and one of 4P + 1 is fatal, port read dead and masked 4P + 4 cycles after the last good control word | 4P + 16 | top_death_gap_p16, top_death_gap_p135, top_death_gap_p255 |
| Packet committed to a dead port, 8-port build | cut by its timer 2,073 cycles after its last flit, or goes on when the link returns first | PACKET_TIMEOUT (2,048) plus 62 | top_death_escape, top_death_escape_return |
| Link efficiency, both directions saturated, serializer latency 4, 20 and 40 | 96.8% each | | link_efficiency, link_efficiency_20, link_efficiency_40 |
| Replay round trip, serializer latency 4, 20 and 40 | 19, 51 and 91 cycles | | link_replay_rtt, link_replay_rtt_20, link_replay_rtt_40 |
| Back-to-back packets on one output VC | 1.000 flit per cycle | | switch_rate |
| Output VC handed between inputs, switch core alone | 0 idle cycles in 209 handoffs | | switch_handoff |
| VC0 packets through one output queue between link control words, 8-port and 32-port builds | 0 idle link cycles in 844 and 833 handoffs | 0 | outq_vc0_stream, outq_vc0_stream_large |
| VC0 packets handed over at one output of the 8-port router | 0 idle in 887 handoffs | 0 | top_vc0_handover_idle |
| Table lookups per bank, full load with clone walk and scrubber | 0.45 per cycle | | table_clone |
| One input VC through one subswitch, 32-port crossbar unit | 1.000 flit per cycle within packets | 1.000 | xbar_hier_stream |
| VC0 flit past blocked bulk, launch to column register, 32-port crossbar unit | 4 cycles | | xbar_hier_vc0_first |
| Output VC handed between packets, 32-port crossbar unit | at most 1 idle cycle in 94 handoffs | | xbar_hier_handoff |
| Idle VC0 head latency, 32-port build, worst of 248 port pairs | 13 cycles, mean 12.33 | 14 | large_latency (make test) |
| VC0 8-flit tail, 32-port build, 100% bulk load and 10% VC0 per port, 3,000 cycles | mean 20.8, p99 29, max 36 cycles | 60 | large_vc0_load (make test) |
| Uniform random bulk, 32-port build, 8 of 31 permutations | mean 0.708, lowest output 0.557 of link rate (fails) | 0.80 mean | large_uniform (make test) |
| One input VC through one subswitch, 32-port build | 1.000 flit per cycle within packets, 0.913 with handoffs | 0.99 | large_stream (make large) |
| Packet committed to a dead port, 32-port build | held at its input, cut 2,002 cycles after the link cut | PACKET_TIMEOUT (2,048) after its last forwarded flit, plus 62 | large_death_hold (make large) |
| Non-minimal against minimal routing, four routers with two links on every pair, and the mixed four-router fabric | 1.00 times (fails), and 1.66 times on the mixed fabric | 1.5 | fab_uc2_pairs_full, fab_uc2_mixed_full (make fabric) |
| In-band bring-up of the mixed four-router fabric, 635 requests | 4,859 cycles, against 28,050 for requests times round trip | | fab_uc2_mixed (make fabric FABRIC_MANIFEST=dv/fabric/ci_tests.txt) |
| RTL coverage, unit testbenches, exclusions in dv/coverage/exclusions.txt | 99.6% of lines, 98.6% of branches | 90% | make coverage |
| Mutant table, 54 one-line RTL faults | 50 killed, 3 proved equivalent by SymbiYosys miters (M019, M022, M054), 1 waived (M038, whose stall of speculative reads no longer delays a flit with four staging registers), none surviving | at most two waived | make mutants |

Synthesis without placement (slow corner, outside CI) gives the worst setup
slack below. No path is left out. The paths from the reset pins, the reset
synchronizers and their leaves and the port restart flops are timed like any
other path, and a row names its worst path where that is one of them. The
slack of every pipeline stage is tabled in doc/architecture.rst, and the
failing paths are listed in doc/known_issues.rst (K3). A whole router
is synthesized with SYNTH_HIERARCHICAL=1, so that each unique module is
synthesized once, and its netlist is then timed flat. read_slang lets
instances with equal parameters share one module (syn/config.mk). The
32-port run, `make synth UNIT=hmk_router LARGE=1 SYNTH_HIERARCHICAL=1`, has
not finished (K45). hmk_mgmt is also synthesized module by module
(syn/synth.mk), because ABC did not finish on its flattened counters.

| Block | Worst slack | Cells | Make target |
|---|---|---|---|
| Input buffer, one port | +221.2 ps | 22,591 | `make synth UNIT=hmk_inbuf` |
| Link, one port | +541.6 ps | 7,655 | `make synth UNIT=hmk_link` |
| Fault handling | +727.1 ps (reset input to restart_next, a fifth of the period at each port) | 12,129 | `make synth UNIT=hmk_fault` |
| Management, 8-port build | +356.2 ps | 189,197 | `make synth UNIT=hmk_mgmt` |
| Route group with its table | +1.4 ps | 55,982 | `make synth UNIT=hmk_route` |
| Switch core with the output queues, 8-port build | +25.6 ps (port to port, front_abort to front_pop) | 67,764 | `make synth UNIT=hmk_switch` |
| Whole 8-port router, timed flat | -1,216.3 ps (voted state of a VC allocator through the switch output stage to the pointer RAM of an input buffer, 42,565 failing endpoints); +297.6 ps on the worst path from a reset leaf or restart flop | 815,097 | `make synth UNIT=hmk_router SYNTH_HIERARCHICAL=1` |

## Use

CI runs `.ci/run` on a clean clone, which runs `make -j4 -O ci`. The six
targets below run side by side, except that test, mutants and formal start
when the elaboration has ended. Each one runs even when another fails, and
the run ends with one line per target and a count of the targets passed and
failed. The run is cut at 6,600 s, and a build error or a time-out fails its
target. The measured CI times are in doc/test_plan.rst.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make elab` | Yosys with read_slang on both builds, failing on latches, loops, undriven or multiply driven nets |
| `make test` | Unit tests, built with line, branch and cover-point coverage except the 32-port switch bench, one Icarus test of the core reset synchronizer started from unknown state, the 8-port top-level tests on one build of the top-level bench, and three 32-port tests at their default lengths, then a plain `N passed, N failed` line |
| `make coverage` | `make test`, then the unit-test coverage data checked against 90% of lines and branches (in CI it reads the data of the CI test run) |
| `make formal` | SymbiYosys proofs of the FIFO, arbiters, SEC-DED code, slot allocator, VC allocator and credit assigner |
| `make mutants` | Every row of the mutant table dv/mutants/mutants.tsv, each a one-line RTL fault run against its test, with a SymbiYosys miter for a row that no test can catch, then a count of the rows killed, equivalent, waived, survived and not built |

The elaboration of the 32-port build in `make elab` held 11.9 GB when the
kernel once stopped it for lack of memory, beside the other CI targets on a
host of 23 GB, so make ci keeps the builds of the other targets out of its
way (K70).

Outside CI, `make model` runs the Murphi models of the link protocol (Debian
package rumur), `make fabric` runs the four-router fabric tests,
`make large` runs every 32-port top-level test, `make gate` runs the generic
Yosys netlist of the 8-port router in Icarus from unknown state, and
`make synth UNIT=<unit>` runs synthesis and timing in the OpenROAD flow with
ASAP7. The fabric bench is
kept out of CI because it takes too long to build. The results, passing and
failing, are listed above and in doc/known_issues.rst. The tools used are Verilator 5.052, slang, Yosys with
read_slang, Icarus Verilog 13 and Verible, as installed on the build machine.

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, one folder per unit, interfaces in rtl/if, checkers in rtl/assert, file lists rtl/hmk_small.f and rtl/hmk_large.f |
| dv/ | Unit testbenches, top-level testbench, fabric testbench, Murphi models, mutant table |
| doc/ | Architecture, interface and register map, design review, known issues |
| syn/ | Synthesis configuration and constraints |
| include/ | C register header |
