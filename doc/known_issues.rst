.. ============================================================================
.. known_issues.rst
.. Failing tests, missed targets and missing features
.. ============================================================================

=========================
Hummock-RTR Known Issues
=========================

.. sectnum::

Open items
==========

Every failing test, missed target, feature not yet built and weakness found so
far is listed below, one line each with its reason. Failing tests are also
named in dv/known_issues.txt, so that ``make test`` runs and reports them
without failing.

+------+----------------------------------------------+--------------------------------------------------+
| No.  | Item                                         | Reason or state                                  |
+======+==============================================+==================================================+
| K1   | Large build not offered                      | make large ran on this branch, on which the      |
|      |                                              | large build follows the dead-output rule.        |
|      |                                              | large_latency (worst 14 cycles, limit 14),       |
|      |                                              | large_vc0_load (worst VC0 tail 42 cycles, limit  |
|      |                                              | 60), large_hotspot, large_stream (1.000 flit per |
|      |                                              | cycle within packets), large_vc0_past_bulk       |
|      |                                              | (worst VC0 tail 26 cycles), large_pool_credits   |
|      |                                              | (512 of 512 flits), large_escape_hold (84        |
|      |                                              | cycles), large_death_hold and large_death_return |
|      |                                              | pass. large_uniform misses its target (K16).     |
|      |                                              | large_vc0_past_bulk ran into its watchdog        |
|      |                                              | before, because one VC1 head that waited longer  |
|      |                                              | than PACKET_TIMEOUT for its output VC was        |
|      |                                              | discarded at its input and counted in            |
|      |                                              | IN_TRUNCATION, as specified, while the test      |
|      |                                              | waited for it. The test now takes such a packet  |
|      |                                              | as cut only when its input counts it. The        |
|      |                                              | dead-port term added to the input-stage request  |
|      |                                              | (the dead flag selected by the port of the       |
|      |                                              | allocation record) has not been through make     |
|      |                                              | synth. The README does not offer the large build |
|      |                                              | yet, because large_uniform fails.                |
+------+----------------------------------------------+--------------------------------------------------+
| K2   | Large-build subswitch output stage misses    | The grant is registered and the flit selected    |
|      | 600 MHz                                      | one cycle later (review C8). make synth          |
|      |                                              | UNIT=hmk_subswitch LARGE=1 gives -117.4 ps at    |
|      |                                              | the slow corner without placement, against -308  |
|      |                                              | ps before. The worst paths run from the credit   |
|      |                                              | assignment input into the voted credit holders.  |
|      |                                              | This was the second attempt, so the miss is      |
|      |                                              | listed with its best figure. The units changed   |
|      |                                              | since meet the clock before placement:           |
|      |                                              | hmk_credit_assign with the give-back at +317.9   |
|      |                                              | ps (make synth UNIT=hmk_credit_assign LARGE=1)   |
|      |                                              | and hmk_buffer_claim at +390.2 ps (make synth    |
|      |                                              | UNIT=hmk_buffer_claim LARGE=1). hmk_switch_large |
|      |                                              | and the whole hmk_xbar_hier were not             |
|      |                                              | synthesized.                                     |
+------+----------------------------------------------+--------------------------------------------------+
| K3   | 8-port router misses 600 MHz                 | The staged switch core meets the clock on its    |
|      |                                              | own, +71.2 ps at the slow corner before          |
|      |                                              | placement (make synth UNIT=hmk_switch, 63,407    |
|      |                                              | cells). The whole 8-port router does not. make   |
|      |                                              | synth UNIT=hmk_router SYNTH_HIERARCHICAL=1 gives |
|      |                                              | -1164.8 ps worst slack and 28,939 failing        |
|      |                                              | endpoints, with 713,690 cells and 86,529 flops   |
|      |                                              | in the flattened netlist. The worst path runs in |
|      |                                              | one cycle from a staging register of one input   |
|      |                                              | buffer through its syndrome check, the switch    |
|      |                                              | output stage and the pop into the pointer RAM    |
|      |                                              | write of another input buffer. The unit runs     |
|      |                                              | give each port a fifth of the period and do not  |
|      |                                              | see such paths. This was the second attempt at   |
|      |                                              | the switch pipeline, so the miss stands with     |
|      |                                              | these best figures. The slack of every stage is  |
|      |                                              | tabled in doc/architecture.rst. The 32-port      |
|      |                                              | router was not synthesized.                      |
+------+----------------------------------------------+--------------------------------------------------+
| K4   | hmk_inbuf at the margin                      | Slack -12 ps before placement (make synth        |
|      |                                              | UNIT=hmk_inbuf), mostly one unbuffered RAM       |
|      |                                              | address net. Not rerun since.                    |
+------+----------------------------------------------+--------------------------------------------------+
| K5   | Large-build part of the switch pipeline not  | The small build runs the staged switch of        |
|      | built                                        | doc/architecture.rst and its idle VC0 head takes |
|      |                                              | 8 cycles pin to pin (top_latency, limit 9). The  |
|      |                                              | large build keeps its previous stages. Its early |
|      |                                              | lookup, registered VA grant, registered column   |
|      |                                              | release (review W3), request spacing (W4) and    |
|      |                                              | subswitch assignment register are planned and    |
|      |                                              | not built, so the two idle cycles per VC0        |
|      |                                              | handoff that the assignment register brings (W5) |
|      |                                              | are neither stated in doc/interface.rst nor      |
|      |                                              | measured.                                        |
+------+----------------------------------------------+--------------------------------------------------+
| K6   | VC0 order behind a group link, two routers   | A router moves VC0 off a link only after the     |
|      |                                              | link's VC0 flits were credited or the link has   |
|      |                                              | been down for the settle time S, and the         |
|      |                                              | receiving router holds table-addressed VC0 from  |
|      |                                              | the other links of the group until the VC0 flits |
|      |                                              | it held on a link that left up have left         |
|      |                                              | (fault_inflow, top_group_oneway,                 |
|      |                                              | top_group_far_death). The order guarantee needs  |
|      |                                              | a peer that applies the same rules and takes its |
|      |                                              | own death decision within 5 heartbeat periods of |
|      |                                              | the last control word that reached it, which is  |
|      |                                              | argued from the link rules and not measured. No  |
|      |                                              | fabric run with a link group has checked it. A   |
|      |                                              | held head has no running timer, so VC0 toward a  |
|      |                                              | group can wait up to S cycles after a link       |
|      |                                              | leaves up, and longer while a packet committed   |
|      |                                              | to the port waits for its packet timer.          |
+------+----------------------------------------------+--------------------------------------------------+
| K7   | Epoch accounting after head loss             | A packet destroyed without a readable head is    |
|      |                                              | not attributed to an epoch, and the table-update |
|      |                                              | procedure of doc/interface.rst bounds its wait   |
|      |                                              | for that case. fab_update_head_double (make      |
|      |                                              | fabric FABRIC_MANIFEST=dv/fabric/ci_tests.txt)   |
|      |                                              | runs it with the bound cut to 8,000 cycles. A    |
|      |                                              | double-bit error in the head of an old-epoch VC0 |
|      |                                              | packet at router 1 kept the VC0 sums one apart   |
|      |                                              | until the bound, the packet was discarded and    |
|      |                                              | counted in IN_HEAD_DISCARD, and the update on    |
|      |                                              | the same epoch two updates later balanced on the |
|      |                                              | kept shortfall. The full bound W of the          |
|      |                                              | specification (716,352 cycles with three routers |
|      |                                              | and PACKET_TIMEOUT 512) was not run.             |
+------+----------------------------------------------+--------------------------------------------------+
| K8   | Replay window of a link that never returns   | The replay-window rule of doc/interface.rst is   |
|      |                                              | built. The packets of a window whose link stays  |
|      |                                              | dead for good stay in LINK_REPLAY_UNKNOWN and    |
|      |                                              | are never counted as truncated, because the      |
|      |                                              | write that applies the peer's expected number to |
|      |                                              | them is not built (review F3). The expected      |
|      |                                              | number is readable (LINK_REPLAY_UNKNOWN bits     |
|      |                                              | 15:8). A packet that the sender cut itself, with |
|      |                                              | its end mark at or after the peer's expected     |
|      |                                              | number, is counted on both sides (reviews F1b    |
|      |                                              | and X8, not fixed). top_peer_restart no longer   |
|      |                                              | fails on this item.                              |
+------+----------------------------------------------+--------------------------------------------------+
| K9   | Use cases 2 and 5 at full length             | make fabric built the bench on the current RTL,  |
|      |                                              | and the cut manifest ran from that build. The    |
|      |                                              | mixed fabric gives 1.66 times the minimal        |
|      |                                              | throughput (fab_uc2_mixed), and 1.66 at full     |
|      |                                              | length in an earlier run (fab_uc2_mixed_full,    |
|      |                                              | 0.320 and 0.531 flits per cycle per endpoint).   |
|      |                                              | The requirement fabric gives 1.01                |
|      |                                              | (fab_uc2_pairs) and gave 1.00 at full length     |
|      |                                              | (fab_uc2_pairs_full), because its two minimal    |
|      |                                              | links per pair already carry the load of its one |
|      |                                              | endpoint per router. The interface specification |
|      |                                              | therefore states the 1.5 target for the mixed    |
|      |                                              | fabric (section Figures for verification).       |
|      |                                              | fab_update passes on seeds 203, 207 and 208. A   |
|      |                                              | bulk packet can be cut by its timer during an    |
|      |                                              | update (fab_update_timer_cut, seed 206). A VC3   |
|      |                                              | head that router 0 had sent back to router 1 on  |
|      |                                              | its new rows waited at router 1 port 5 for port  |
|      |                                              | 6, the single link toward router 2, which sent   |
|      |                                              | 365 VC0, 37 VC1, 35 VC2 and 27 VC3 flits in the  |
|      |                                              | 575 cycles after the hold was cleared. After     |
|      |                                              | PACKET_TIMEOUT (512 in this test) the head was   |
|      |                                              | discarded and counted in IN_TRUNCATION and as    |
|      |                                              | having left, as the specification states. The    |
|      |                                              | testbench names the packet and fails, because    |
|      |                                              | use case 5 allows no loss. A trace of router 1   |
|      |                                              | showed the head at the front of its VC from      |
|      |                                              | cycle 11,800 of the bench clock, asking for VC2  |
|      |                                              | or VC3 of port 6, which were both owned. After   |
|      |                                              | ESCAPE_WAIT (64 cycles) it asked for VC1 only,   |
|      |                                              | as the escape rule states. VC1 of port 6 was     |
|      |                                              | owned by a VC1 packet from router 1 port 2 and   |
|      |                                              | then by one from port 1, with another in the     |
|      |                                              | next-owner slot, and the round robin gave that   |
|      |                                              | slot once to port 3 before the head. These       |
|      |                                              | owners came from endpoint ports that also sent   |
|      |                                              | the released VC0 traffic, and the first moved 24 |
|      |                                              | flits in 420 cycles, because its input picks VC0 |
|      |                                              | first. The credit flag of port 6 VC1 stayed set. |
|      |                                              | After the head had moved to VC1, VC3 of port 6   |
|      |                                              | was free with a credit for 128 cycles from cycle |
|      |                                              | 11,960 and VC2 for about 10, and the head could  |
|      |                                              | no longer take them. The design therefore        |
|      |                                              | follows its rules, and the specification bounds  |
|      |                                              | the wait of a bulk head only by its packet       |
|      |                                              | timer, under which a flit at the front of an     |
|      |                                              | input VC is forwarded within PACKET_TIMEOUT + 62 |
|      |                                              | cycles or its packet is cut. No bound is given   |
|      |                                              | for a head on VC1 whose owner is slowed by VC0   |
|      |                                              | at its own input, and this missing bound is a    |
|      |                                              | weakness. The lookups that meet a row rewrite    |
|      |                                              | are counted, and no test requires one that tells |
|      |                                              | the old row from the new.                        |
+------+----------------------------------------------+--------------------------------------------------+
| K10  | Coverage of the top level, formal gaps       | make coverage measures the unit testbenches only |
|      |                                              | (99.3% of lines and 97.7% of branches), because  |
|      |                                              | the coverage builds of the top-level benches do  |
|      |                                              | not fit the CI budget. hmk_router and hmk_link   |
|      |                                              | are therefore excluded, and the event cover      |
|      |                                              | points bound in the top-level benches are not    |
|      |                                              | counted. make formal runs in CI, but the SEC-DED |
|      |                                              | proof at the flit width was undecided within 400 |
|      |                                              | s and is proved at 9 and 11 bits only, the       |
|      |                                              | credit assigner proof is bounded at 15 cycles,   |
|      |                                              | and hmk_link_replay, hmk_tmr_reg and hmk_ecc_reg |
|      |                                              | have no proof.                                   |
+------+----------------------------------------------+--------------------------------------------------+
| K12  | Uncounted large-build repairs                | The link, output-queue and small-build switch    |
|      |                                              | state is voted and its repairs are counted in    |
|      |                                              | VOTE_CORRECTED (link_upset_voted, outq_upset,    |
|      |                                              | switch_upset, mgmt_repair,                       |
|      |                                              | top_upset_voted_other). Words in the output      |
|      |                                              | staging FIFO and VC0 lane are checked at the     |
|      |                                              | transmit side (outq_stage_upset). The large      |
|      |                                              | build does not count its switch repairs.         |
|      |                                              | The link's receive and transmit valid registers  |
|      |                                              | are not voted, and an upset in them loses or     |
|      |                                              | repeats one word, which the peer's check finds.  |
+------+----------------------------------------------+--------------------------------------------------+
| K13  | In-band engine serves one request at a time  | The register map states the bring-up time as     |
|      |                                              | requests times round trip, summed over the       |
|      |                                              | routers. Every fabric test prints it beside the  |
|      |                                              | measured time. On the mixed fabric 639 requests  |
|      |                                              | took 4,572 cycles against a sum of 25,521 and a  |
|      |                                              | largest product of one router of 7,155 (159      |
|      |                                              | requests at a 45-cycle round trip), and on the   |
|      |                                              | pairs fabric 259 requests took 2,164 cycles      |
|      |                                              | against 10,897 (fab_update_head_double and       |
|      |                                              | fab_uc2_pairs, make fabric                       |
|      |                                              | FABRIC_MANIFEST=dv/fabric/ci_tests.txt). The     |
|      |                                              | five requests of a row write are posted back to  |
|      |                                              | back, so their round trips overlap, and two      |
|      |                                              | responses of one router left 6 cycles apart. The |
|      |                                              | engine still holds one request at a time.        |
+------+----------------------------------------------+--------------------------------------------------+
| K14  | Place and route not run                      | No layout has been run. A routing run of         |
|      |                                              | hmk_link in the OpenROAD flow was started and    |
|      |                                              | stopped unfinished, because the shared host ran  |
|      |                                              | out of memory, and no make target for layout is  |
|      |                                              | committed.                                       |
+------+----------------------------------------------+--------------------------------------------------+
| K15  | Output VC handoff at the top level           | Seven inputs sending VC0 to one output keep it   |
|      |                                              | busy 90.3% of the time (top_hotspot), and the    |
|      |                                              | VC0 tail at 85% load is at most 68 cycles. One   |
|      |                                              | idle cycle per packet remains, because an input  |
|      |                                              | VC that waited with both staging registers full  |
|      |                                              | refills its third flit a cycle late. The         |
|      |                                              | input-buffer change that removes it is not       |
|      |                                              | built.                                           |
+------+----------------------------------------------+--------------------------------------------------+
| K16  | Large-build uniform throughput               | large_uniform (make large) reaches a mean of     |
|      |                                              | 0.711 of link rate over the 31 outputs, lowest   |
|      |                                              | 0.584 on port 17, against 0.80. Its idle counts  |
|      |                                              | put the loss upstream of the column stage: an    |
|      |                                              | output VC is owned and has a credit while no     |
|      |                                              | flit is there in 0.165 of the cycles of an       |
|      |                                              | output, no VC of the output is owned in 0.121,   |
|      |                                              | and a missing credit in 0.002. An input launches |
|      |                                              | nothing while all its heads wait for output VCs  |
|      |                                              | in 0.227 of its cycles. Each input VC is a FIFO, |
|      |                                              | so a head that waits for a busy output VC blocks |
|      |                                              | the packets behind it, and an input serves its   |
|      |                                              | oldest packet first while its other packets hold |
|      |                                              | their output VCs idle. A limit of two bulk       |
|      |                                              | records per input was built but could not be     |
|      |                                              | measured at the top level in time, so it was     |
|      |                                              | taken out, and no fix is in this release.        |
+------+----------------------------------------------+--------------------------------------------------+
| K17  | Build time of the top-level benches          | The 32-port top bench builds in about 26 minutes |
|      |                                              | and the fabric bench in 6 to 12, so both stay    |
|      |                                              | outside CI (make large, make fabric). Every      |
|      |                                              | 8-port top-level test now runs on one build of   |
|      |                                              | dv/top/top_tb.f instead of six, but that build   |
|      |                                              | still took 2,620 s on two cores of the loaded    |
|      |                                              | host, against 2,150 s for the old top_tb.f list  |
|      |                                              | alone, because the C++ of the flattened router   |
|      |                                              | (about 950,000 lines of model code) dominates,   |
|      |                                              | not the test coroutines. Building without module |
|      |                                              | inlining cut the C++ by only 21%. CI is far from |
|      |                                              | the ten-minute aim on two cores.                 |
+------+----------------------------------------------+--------------------------------------------------+
| K19  | Spurious credit refund in the small build    | The large build carries a paid bit on            |
|      |                                              | hmk_xbar_if, and hmk_outq refunds only flits     |
|      |                                              | that spent a credit. The small build still       |
|      |                                              | decides from the dead bit at arrival, so an      |
|      |                                              | error end mark granted free in the cycle before  |
|      |                                              | its port comes back is refunded. Its switch does |
|      |                                              | not drive the paid bit yet. No top-level test    |
|      |                                              | forces either race.                              |
+------+----------------------------------------------+--------------------------------------------------+
| K22  | Dead-port tests                              | top_death_escape and top_death_escape_return     |
|      |                                              | pass (make test): the committed VC1 packet waits |
|      |                                              | at the dead port and its packet timer cuts it    |
|      |                                              | about 2,070 cycles after its last flit, or the   |
|      |                                              | link returns first and the packet goes on. Their |
|      |                                              | set-up now waits until the held packet is open   |
|      |                                              | at the endpoint and until both sides have        |
|      |                                              | entered training, because on the streams of the  |
|      |                                              | shared build the check ran before the endpoint   |
|      |                                              | had recorded its open packets. With seed 7       |
|      |                                              | instead of the manifest seed, top_death_escape   |
|      |                                              | fails to build its case (no VC1 packet held      |
|      |                                              | behind a full allowance within 4,000 cycles), so |
|      |                                              | the set-up still depends on the stream. The unit |
|      |                                              | tests outq_dead and outq_retrain_hold pass, and  |
|      |                                              | large_death_hold and large_death_return show the |
|      |                                              | rule on the 32-port build (make large, on the    |
|      |                                              | 32-port branch before the merge).                |
+------+----------------------------------------------+--------------------------------------------------+
| K23  | Open findings of the containment review      | H4 (large-build groups not forced) and the write |
|      |                                              | of review F3 are open in doc/design_review.rst.  |
+------+----------------------------------------------+--------------------------------------------------+
| K27  | Dead-output edge cases                       | An error end mark granted without a credit in    |
|      |                                              | the last dead cycle of a port and arriving once  |
|      |                                              | the link is up is refunded by the small build,   |
|      |                                              | which decides from the dead bit at arrival       |
|      |                                              | (K19), so count[v] and the VC0 count of the      |
|      |                                              | group rule can fall one below the true value     |
|      |                                              | until the next reload. DROP_NO_PORT takes one    |
|      |                                              | event per cycle and keeps up to 15 more per      |
|      |                                              | port, beyond which counts are lost. Neither is   |
|      |                                              | tested.                                          |
+------+----------------------------------------------+--------------------------------------------------+
| K28  | Open findings of the last review             | Review X6 to X8 and X10 of doc/design_review.rst |
|      |                                              | are open. X3, X5 and X11 are fixed, and X1, X2,  |
|      |                                              | X4, X9 and X12 are settled by the link group     |
|      |                                              | rule.                                            |
+------+----------------------------------------------+--------------------------------------------------+
| K29  | Group enable and short two-way cut           | top_group_enable and top_drop_exactly_once pass  |
|      |                                              | (make test). top_group_enable keeps the port     |
|      |                                              | disabled until the group opens.                  |
|      |                                              | top_drop_exactly_once failed because the         |
|      |                                              | watchdog expired at four heartbeat periods, when |
|      |                                              | the fourth heartbeat after a 200-cycle cut was   |
|      |                                              | due. Death now needs four missed heartbeats (272 |
|      |                                              | silent cycles), and top_drop_short shows the     |
|      |                                              | 100-cycle cut that retry alone always recovers.  |
+------+----------------------------------------------+--------------------------------------------------+
| K30  | Cost of waiting for the packet timer at a    | A packet committed to a dead port blocks its     |
|      | dead port                                    | input VC for up to PACKET_TIMEOUT plus 62 cycles |
|      |                                              | after its last forwarded flit, with every packet |
|      |                                              | queued behind it. An upstream router that feeds  |
|      |                                              | that VC runs out of credits, and a packet at the |
|      |                                              | front of its own input VC, never committed to    |
|      |                                              | the dead port, can reach its timer there and be  |
|      |                                              | truncated (review Y1, for example R0 feeding R1  |
|      |                                              | input I, whose VC0 holds P committed to the dead |
|      |                                              | port A and then Q for a live port). On VC1 this  |
|      |                                              | can cut escape packets upstream. A truncated     |
|      |                                              | packet whose head had left its input is counted  |
|      |                                              | twice, in IN_TRUNCATION and by the link or       |
|      |                                              | DROP_NO_PORT. Both are stated in                 |
|      |                                              | doc/interface.rst and no test measures them.     |
+------+----------------------------------------------+--------------------------------------------------+
| K32  | Limits of the link group rule                | A port whose link stays out of up for the settle |
|      |                                              | time S is declared dead, so a retrain slower     |
|      |                                              | than S (a peer held in reset, for example) masks |
|      |                                              | the port until a re-enable. The settle run-out   |
|      |                                              | reaches the link as a death, and a death that    |
|      |                                              | meets a resolution walk already under way turns  |
|      |                                              | it into a death walk, which is not tested. The   |
|      |                                              | large build exports its owned VC0 outputs and    |
|      |                                              | stops requesting VCs of a dead port in           |
|      |                                              | hmk_switch_large, and no large-build test runs   |
|      |                                              | a link group.                                    |
+------+----------------------------------------------+--------------------------------------------------+
| K33  | Lost-state bring-ups, flushes and restarts   | The credit monitor stopped nine top-level tests, |
|      |                                              | and in each case the design was right and the    |
|      |                                              | monitor misread it: a side loads its count again |
|      |                                              | for every INIT it takes before it is up, a flush |
|      |                                              | empties the input buffer without credits, the    |
|      |                                              | link drops a credit offered during a restart,    |
|      |                                              | and a restart keeps the word formed just before  |
|      |                                              | it off the pins while its credit stays in the    |
|      |                                              | replay buffer. The monitor follows all four, and |
|      |                                              | section Credits of doc/interface.rst states      |
|      |                                              | them. The review of the rule found a design      |
|      |                                              | fault, now fixed: an INIT equal to the one the   |
|      |                                              | link came up on was ignored, so a core reset     |
|      |                                              | before the side's first word let the peer replay |
|      |                                              | old words (link_core_reset_unseen). On the final |
|      |                                              | tree (make test) top_core_reset, top_link_death, |
|      |                                              | top_retrain_held, top_group_oneway,              |
|      |                                              | top_group_far_death, top_upset_next_double and   |
|      |                                              | top_upset_flush_close pass. top_port_restart     |
|      |                                              | stops on the monitor at cycle 7983 (router port  |
|      |                                              | 3 VC3 count 0 against one credit in flight after |
|      |                                              | the restart) and top_peer_restart at cycle 7579  |
|      |                                              | (endpoint 6 VC2 count 200 against 201), both     |
|      |                                              | on the final tree, with the new test streams and |
|      |                                              | the staged switch. Neither is traced.            |
|      |                                              | top_upset_free_double passes with the tracker    |
|      |                                              | fix (K35). Open: a side can go up on an INIT_ACK |
|      |                                              | that the peer sent before a restart and start    |
|      |                                              | packets on the old counts until the peer's next  |
|      |                                              | INIT retrains it, and those packets are cut and  |
|      |                                              | counted. Holding back flits until the peer's     |
|      |                                              | first data word is accepted would avoid the cut  |
|      |                                              | and is not built, and no test forces the case.   |
+------+----------------------------------------------+--------------------------------------------------+
| K35  | Link word tracker after an answering         | The link word tracker of the top-level fault     |
|      | INIT_ACK                                     | tests took the peer's expected number as the     |
|      |                                              | next number of a stream at the first data word   |
|      |                                              | after any INIT or INIT_ACK the side sent. A side |
|      |                                              | that has gone up still sends INIT_ACK while it   |
|      |                                              | answers, with the contents it came up with, so   |
|      |                                              | the tracker fell behind by the data words sent   |
|      |                                              | in that time. The tracker now starts a new       |
|      |                                              | attempt only at an INIT, or at an INIT_ACK whose |
|      |                                              | token, kept flag, expected number, lost_state or |
|      |                                              | held counts differ from the last INIT or         |
|      |                                              | INIT_ACK of the side. top_upset_free_double      |
|      |                                              | passes with it. top_replay_expected still takes  |
|      |                                              | its reference from the CRC-8 context of the      |
|      |                                              | words on the pins and was not run again.         |
+------+----------------------------------------------+--------------------------------------------------+
| K36  | Crossbar upset count                         | top_upset_xbar passes (make test). The output    |
|      |                                              | queue counted a single-bit error in a crossbar   |
|      |                                              | word at the output check and again when the      |
|      |                                              | transmit side corrected it, whenever the word    |
|      |                                              | waited in the staging FIFO or the VC0 lane       |
|      |                                              | instead of taking the bypass. The test expects   |
|      |                                              | the right count, one per upset, and now reads    |
|      |                                              | OUT_ECC_CORRECTED 2, OUT_XBAR_ERROR 2 and        |
|      |                                              | OUT_ERROR_END 2. The entry tag marks a word the  |
|      |                                              | input check already counted. outq_check_held,    |
|      |                                              | which read 8 corrections for 4 damaged words     |
|      |                                              | before the fix, passes with the other switch and |
|      |                                              | outq unit tests.                                 |
+------+----------------------------------------------+--------------------------------------------------+
| K37  | CRC error count at a bit error rate of 1e-4  | top_ber_stress_1e4 passes (make test). The       |
|      |                                              | router was right and the receive model of the    |
|      |                                              | bench was wrong. A side that has gone up repeats |
|      |                                              | its INIT_ACK until it accepts a data word, and   |
|      |                                              | the router ignores the repeat. The model took it |
|      |                                              | as a new bring-up, and when it came while the    |
|      |                                              | router was discarding, the model resynchronized  |
|      |                                              | on a dropped word and stayed discarding. The     |
|      |                                              | model now passes over a repeat. The run found    |
|      |                                              | 129 failed checks in the model and 129 in        |
|      |                                              | LINK_CRC_ERROR over all ports, with 7 repeats    |
|      |                                              | passed over, 159 words corrupted toward the      |
|      |                                              | router and none lost or duplicated.              |
+------+----------------------------------------------+--------------------------------------------------+
| K38  | Group restart and VC0 order on the final     | top_group_restart (make test) fails: VC0 for the |
|      | tree                                         | row does not go on on the restarted port (cycle  |
|      |                                              | 10807). top_group_vc0_order fails: a VC0 tail    |
|      |                                              | took 3,705 cycles on the second link and a VC0   |
|      |                                              | packet waited 3,931 cycles after the mask, past  |
|      |                                              | the test's bounds. Both stopped earlier on the   |
|      |                                              | credit monitor, and neither is traced.           |
+------+----------------------------------------------+--------------------------------------------------+
| K39  | Heartbeat spacing against the text           | top_heartbeat_gap fails (make test): with the    |
|      |                                              | link idle, 667 gaps between control words differ |
|      |                                              | from the 64-cycle period, although none is       |
|      |                                              | longer. doc/interface.rst says a control word is |
|      |                                              | sent exactly one period after the one before it  |
|      |                                              | when nothing else is due, while the transmitter  |
|      |                                              | now loads a heartbeat two cycles before the      |
|      |                                              | period runs out so that a held heartbeat never   |
|      |                                              | stretches the gap. The text or the design must   |
|      |                                              | change. The link death time is not affected,     |
|      |                                              | because no gap exceeds the period.               |
+------+----------------------------------------------+--------------------------------------------------+
| K40  | Staged allocator and early lookup have no    | The staged VC allocator is run only inside the   |
|      | test of their own                            | switch tests (switch_*), because vcalloc_random  |
|      |                                              | and the formal VC allocator proof cover the      |
|      |                                              | unstaged allocator of the large build. The route |
|      |                                              | unit tests tie the early lookup off, so its      |
|      |                                              | confirmation and its cancellation after a CRC    |
|      |                                              | failure are reached only by the top-level tests. |
+------+----------------------------------------------+--------------------------------------------------+
