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
| K1   | Large build not offered                      | make large ran on this branch with the give-back |
|      |                                              | of banked credits, the rotating buffer claims    |
|      |                                              | and the VC allocation aborts by port and VC.     |
|      |                                              | large_latency (worst 14 cycles, limit 14),       |
|      |                                              | large_vc0_load (worst VC0 tail 47 cycles, limit  |
|      |                                              | 60), large_hotspot, large_pool_credits (512 of   |
|      |                                              | 512 flits) and large_escape_hold (86 cycles)     |
|      |                                              | pass. large_uniform and large_stream miss their  |
|      |                                              | targets (K16), and large_vc0_past_bulk gave no   |
|      |                                              | verdict within its 1,800 s limit on the loaded   |
|      |                                              | host. On main the three tests under bulk load    |
|      |                                              | stopped on the VC allocator checker, which did   |
|      |                                              | not let an input VC hold two output VCs. The     |
|      |                                              | large build allows that, one VC per packet, but  |
|      |                                              | an abort then released every VC the input VC     |
|      |                                              | held, and an input VC could follow itself as     |
|      |                                              | next owner. Both are fixed, and the checkers now |
|      |                                              | tie each owner to its packet. main, run past the |
|      |                                              | checker, lost one packet of large_vc0_load, and  |
|      |                                              | this branch lost none. The input-buffer change   |
|      |                                              | of K16 was tested at unit level only. The README |
|      |                                              | therefore does not offer the large build yet.    |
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
| K3   | hmk_switch misses 600 MHz                    | Best measured slack -573.9 ps at the slow corner |
|      |                                              | without placement (make synth UNIT=hmk_switch),  |
|      |                                              | in cycle 5 from the live-port input through VC   |
|      |                                              | allocation into the route acknowledgement and    |
|      |                                              | the allocation records. A second attempt         |
|      |                                              | registers the free and open VC masks a cycle     |
|      |                                              | ahead and takes the grant from the lowest VC     |
|      |                                              | won. Its slack gives -351.2 ps (make synth       |
|      |                                              | UNIT=hmk_switch), with the worst paths now       |
|      |                                              | running from the output queues' mirror load and  |
|      |                                              | the front words into the VC allocator state.     |
|      |                                              | This was the second attempt, so the miss is      |
|      |                                              | listed with its best figure. Review finding W1   |
|      |                                              | against it is open. A third design, allocation   |
|      |                                              | in three stages with a registered crossbar       |
|      |                                              | launch and the lookup started from the receive   |
|      |                                              | register, was planned and reviewed (W2 to W7 of  |
|      |                                              | doc/design_review.rst). Neither the plan nor its |
|      |                                              | RTL is in this release, because the RTL had not  |
|      |                                              | passed the top-level suite. The whole router was |
|      |                                              | not timed: make synth UNIT=hmk_router did not    |
|      |                                              | finish on the shared host, so no per-stage slack |
|      |                                              | of the router is known.                          |
+------+----------------------------------------------+--------------------------------------------------+
| K4   | hmk_inbuf at the margin                      | Slack -12 ps before placement (make synth        |
|      |                                              | UNIT=hmk_inbuf), mostly one unbuffered RAM       |
|      |                                              | address net. Not rerun since.                    |
+------+----------------------------------------------+--------------------------------------------------+
| K5   | Idle VC0 latency 9 cycles on some seeds      | top_latency measures 9 against 8 in the stage    |
|      |                                              | plan (limit 9). The ninth cycle is a             |
|      |                                              | timer-driven control word that hmk_link_tx loads |
|      |                                              | the cycle before a head. hmk_outq now announces  |
|      |                                              | a flit one cycle ahead on hmk_txq_if (coming),   |
|      |                                              | and the transmitter does not use it yet. The     |
|      |                                              | large build drives coming from the output        |
|      |                                              | registers of the column.                         |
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
| K9   | Use cases 2 and 5 at full length             | make fabric ran both manifests on the current    |
|      |                                              | RTL. The mixed fabric gives 1.66 times the       |
|      |                                              | minimal throughput at full length                |
|      |                                              | (fab_uc2_mixed_full, 0.320 and 0.531 flits per   |
|      |                                              | cycle per endpoint) and 1.68 in the cut run.     |
|      |                                              | fab_update_full, fab_update_wrap and             |
|      |                                              | fab_update_head_double pass on the final bench.  |
|      |                                              | The requirement fabric gives 1.00                |
|      |                                              | (fab_uc2_pairs, fab_uc2_pairs_full, expected,    |
|      |                                              | two minimal links carry the whole load). The cut |
|      |                                              | fab_update (seed 203) has no verdict on the      |
|      |                                              | final bench. It retired the old epoch with a     |
|      |                                              | shortfall of 0 while the fault sum rose from 0   |
|      |                                              | to 1, then printed nothing more for over 15      |
|      |                                              | minutes and was stopped. A packet dropped at     |
|      |                                              | routing after its ingress router would give      |
|      |                                              | both, and the drain would then wait its 60,000   |
|      |                                              | cycles, but the cause is not traced. On the      |
|      |                                              | bench before the bring-up fix the same seed      |
|      |                                              | passed every update check (fault sum 2 to 2, the |
|      |                                              | two dropped bring-up requests). The lookups that |
|      |                                              | meet a row rewrite are counted, and no test      |
|      |                                              | requires one that tells the old row from the     |
|      |                                              | new.                                             |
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
| K16  | Large-build uniform throughput and streaming | large_uniform (make large) reaches a mean of     |
|      |                                              | 0.719 of link rate over the 31 outputs, lowest   |
|      |                                              | 0.603 on port 12, against 0.80. Its idle counts  |
|      |                                              | put the loss upstream of the column stage: an    |
|      |                                              | output VC is owned and has a credit while no     |
|      |                                              | flit is there in 0.173 of the cycles of an       |
|      |                                              | output, no VC of the output is owned in 0.105,   |
|      |                                              | and a missing credit in 0.002. An input launches |
|      |                                              | nothing while all its heads wait for output VCs  |
|      |                                              | in 0.234 of its cycles. Each input VC is a FIFO, |
|      |                                              | so a head that waits for a busy output VC blocks |
|      |                                              | the packets behind it, and an input serves its   |
|      |                                              | oldest packet first while its other packets hold |
|      |                                              | their output VCs idle. A limit of two bulk       |
|      |                                              | records per input was built but could not be     |
|      |                                              | measured at the top level in time, so it was     |
|      |                                              | taken out, and no fix is in this release.        |
|      |                                              | large_stream (make large) gives 0.969 flit per   |
|      |                                              | cycle within 32-flit packets against 0.99, one   |
|      |                                              | idle cycle per packet, 0.886 with handoffs. The  |
|      |                                              | cycle is lost when a VC whose head waited for    |
|      |                                              | its output VC refills its third flit a cycle     |
|      |                                              | late. The input buffer now keeps reading for a   |
|      |                                              | VC whose front packet holds its output VC, which |
|      |                                              | removes the cycle at unit level                  |
|      |                                              | (inbuf_granted_stream), but make large has not   |
|      |                                              | run on it.                                       |
+------+----------------------------------------------+--------------------------------------------------+
| K17  | Build time of the top-level benches          | The 32-port top bench builds in about 26 minutes |
|      |                                              | and the fabric bench in 6 to 12, so both stay    |
|      |                                              | outside CI (make large, make fabric). The 8-port |
|      |                                              | top bench is still built once for each of its    |
|      |                                              | six file lists, and one build took 1,292 s with  |
|      |                                              | six builds side by side, past the old limit of   |
|      |                                              | 1,200 s, because Verilator puts every test body  |
|      |                                              | into one coroutine file that gcc compiles on one |
|      |                                              | core. The build limit of scripts/run_tests.py is |
|      |                                              | now 3,600 s. A single shared build was tried and |
|      |                                              | taken back, because with one process per test    |
|      |                                              | some tests hung and their random streams         |
|      |                                              | changed. CI is far from the ten-minute aim on    |
|      |                                              | two cores.                                       |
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
| K22  | Dead-port tests                              | top_death_escape_return passes (make test): the  |
|      |                                              | link returns before the packet timer and the     |
|      |                                              | committed packet goes on, with the port masked   |
|      |                                              | 272 cycles after the cut. top_death_escape stops |
|      |                                              | on the credit monitor (K33) before its           |
|      |                                              | truncation checks, so the timer path of the      |
|      |                                              | dead-output rule has no passing top-level test   |
|      |                                              | yet. The unit tests outq_dead and                |
|      |                                              | outq_retrain_hold pass.                          |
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
| K31  | Large-build dead output                      | The large build does not follow the dead-output  |
|      |                                              | rule. Its subswitch passes every flit of the     |
|      |                                              | owner of an output VC on a dead port without a   |
|      |                                              | credit, so a committed packet drains at the      |
|      |                                              | death and is counted only in DROP_NO_PORT, with  |
|      |                                              | no wait for the packet timer. The rule for it    |
|      |                                              | (no launch from an input to a dead port, flits   |
|      |                                              | already in a subswitch buffer pass free and are  |
|      |                                              | dropped, end marks pass free) is in              |
|      |                                              | doc/architecture.rst and is not built.           |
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
| K33  | Credit monitor after a lost-state bring-up   | The credit monitor of the top-level bench stops  |
|      | or a flush                                   | top_death_escape, top_peer_restart,              |
|      |                                              | top_retrain_held, top_group_oneway,              |
|      |                                              | top_group_vc0_order and top_group_far_death      |
|      |                                              | (make test). In each, both sides of a port are   |
|      |                                              | up 300 cycles after a bring-up that lost state,  |
|      |                                              | and the monitor has seen no reload of the        |
|      |                                              | sender's count on one side (the router or the    |
|      |                                              | endpoint link). The link loads its mirror when   |
|      |                                              | its own or its peer's state was lost, so either  |
|      |                                              | the design misses a reload in these cases or the |
|      |                                              | monitor misreads which side lost state. It also  |
|      |                                              | stops top_upset_next_double,                     |
|      |                                              | top_upset_free_double and top_upset_flush_close  |
|      |                                              | at the flush, where the held count in the        |
|      |                                              | router's INIT falls below the buffer and         |
|      |                                              | pending-credit terms it keeps. None of this is   |
|      |                                              | settled yet, and the other checks of these tests |
|      |                                              | do not run while they stop there.                |
|      |                                              | top_retrain_held, top_group_oneway and the three |
|      |                                              | upset tests passed before the monitor was added. |
|      |                                              | top_link_death, top_port_restart and             |
|      |                                              | top_core_reset have the same kind of bring-up    |
|      |                                              | and were not run on the final tree before        |
|      |                                              | landing, so they are listed in                   |
|      |                                              | dv/known_issues.txt until they have run.         |
+------+----------------------------------------------+--------------------------------------------------+
| K34  | Group move bound against the group rule      | top_group_move fails (make test): a VC0 tail     |
|      |                                              | after the mask took 2,226 cycles, and the test   |
|      |                                              | allows less than one packet timeout. The group   |
|      |                                              | rule keeps a group closed while a VC0 packet is  |
|      |                                              | committed to its dead port, until that packet    |
|      |                                              | goes on or its packet timer cuts it, and         |
|      |                                              | doc/interface.rst states this wait. The bound of |
|      |                                              | the test predates the rule and has not been      |
|      |                                              | rewritten from it.                               |
+------+----------------------------------------------+--------------------------------------------------+
