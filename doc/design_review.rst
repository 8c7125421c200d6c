.. ============================================================================
.. design_review.rst
.. Faults found in review and their fixes
.. ============================================================================

=========================
Hummock-RTR Design Review
=========================

.. sectnum::

Plan review
===========

The architecture was reviewed before any design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it, with
requests meeting on the same state, full queues, errors and resets in
mid-operation, and recomputed its budgets. Each fault below was shown with a
failing case, and the architecture was changed to fix it. R14 was found while
the plan was written, and it has no fix. The faults, their fixes and the tests that cover them
are listed below. A test named as passing passed on the small build.

+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| No.  | Failing case                                 | Severity | Fix                                | Test or run                      |
+======+==============================================+==========+====================================+==================================+
| R1   | Port A retrains while the input buffer of B  | High     | An INIT carries, per VC, the flits | link_restart_held and            |
|      | still holds 150 of its flits. A restarts its |          | held and the credits still to be   | link_restart_full pass (hmk_link |
|      | credit mirror at zero and overfills B, and   |          | sent. A side restarts its mirror   | pair, credit conservation        |
|      | the late credits from B then drive the count |          | from those counts whenever either  | checked), and top_port_restart   |
|      | of A below zero.                             |          | side lost its state.               | and top_retrain_held (top level, |
|      |                                              |          |                                    | endpoint holds 150 flits across  |
|      |                                              |          |                                    | a router restart) pass.          |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R2   | A sends a single-flit packet as word 37 and  | High     | An INIT carries the expected       | top_drop_exactly_once (200-cycle |
|      | the link drops. A cannot tell whether B took |          | sequence number, and a side that   | cut, a word lost each way and    |
|      | it, so restarting both sides at sequence 0   |          | kept its state resumes from the    | ACKs lost, exactly once) and     |
|      | either loses the packet uncounted or         |          | number its peer expects. Replays   | top_drop_short (100-cycle cut)   |
|      | delivers it twice.                           |          | are discarded and counted only     | pass. Drops longer than the      |
|      |                                              |          | when state was lost, which         | death time are covered by the    |
|      |                                              |          | includes a link death.             | death tests and K8.              |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R3   | B restarts while A expects sequence 0. The   | High     | A good INIT while up retrains the  | link_restart_seq0,               |
|      | INIT of B passes the check of A and is taken |          | link once the peer has been seen   | link_init_ack_lost and           |
|      | for a heartbeat, so A never retrains and the |          | up. Each side answers INITs until  | link_stale_ack pass. Murphi      |
|      | port is never masked. A lost final INIT_ACK  |          | it accepts the first data word of  | message model (make model).      |
|      | hangs bring-up the same way.                 |          | its peer. The Murphi message model | top_peer_restart (peer restart   |
|      |                                              |          | covers bring-up.                   | at sequence 0 with a lost        |
|      |                                              |          |                                    | INIT_ACK) fails on the           |
|      |                                              |          |                                    | over-count of K8 only.           |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R4   | A flipped bit in a VC head pointer reads a   | High     | Buffer and crossbar control state  | route_upset, fault_upset,        |
|      | slot of another VC that holds a valid        |          | corrects itself, voted or SEC-DED  | mgmt_upset and switch_flip pass  |
|      | codeword. The packet leaves with a foreign   |          | coded and written back. The        | at unit level. At the top level  |
|      | flit and a slot is later owned twice, and    |          | crossbar codeword carries the flit | top_upset_inbuf,                 |
|      | nothing is detected. The fresh-slot counter, |          | index, which the output checks.    | top_upset_next_double,           |
|      | free-list pointers, subswitch pointers,      |          |                                    | top_upset_free_double,           |
|      | crossbar valid bits and credit mirrors fail  |          |                                    | top_upset_table, top_upset_xbar, |
|      | alike.                                       |          |                                    | top_upset_voted and              |
|      |                                              |          |                                    | top_upset_voted_other pass.      |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R5   | Link 3 dies while it is the VC0 port for     | High     | Link groups. A VC0 or escape port  | route_link_group passes at unit  |
|      | destination D, and link 4 to the same        |          | that is not live is replaced by    | level. top_group_death moves VC0 |
|      | neighbor is alive. Every VC0 packet for D    |          | the lowest live port of its group, | to the second link in order, and |
|      | waits 2,048 cycles and blocks the VC0 queue  |          | and a group with no live port      | fails only on the over-count of  |
|      | of its input.                                |          | drops the packet at routing.       | K8.                              |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R6   | Four VC0 packets meet at one output under    | High     | The output VC is released when the | switch_rate (1.0 flit per cycle  |
|      | bulk load. Holding the output VC until the   |          | tail wins the last arbitration     | back to back on one output VC),  |
|      | tail leaves the port idles it for a whole    |          | stage. VC0 has its own lane past   | outq_lane and top_vc0_load       |
|      | pipeline at each handoff, and a staging FIFO |          | the output staging FIFO.           | (longest VC0 tail 33 cycles,     |
|      | full of bulk flits adds more, so the fourth  |          |                                    | small build) pass.               |
|      | tail leaves at cycle 76. Back-to-back        |          |                                    |                                  |
|      | packets on one output VC reach only 62% of   |          |                                    |                                  |
|      | the link.                                    |          |                                    |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R7   | With the subswitch credit freed only at the  | High     | A one-flit output register per     | xbar_hier_stream passes at unit  |
|      | column grant and returned over a registered  |          | subswitch output. The slot is      | level (one flit per cycle within |
|      | wire, the credit loop takes 5 to 7 cycles.   |          | freed when its flit wins the       | packets through each of the      |
|      | With 4 credits one VC streams at 57 to 80%   |          | subswitch output stage, and the    | sixteen subswitches). At the top |
|      | of line rate.                                |          | subswitch arbitrates from the row  | level large_stream fails at      |
|      |                                              |          | bus register when its buffer is    | 0.969 flit per cycle within      |
|      |                                              |          | empty.                             | 32-flit packets (make large),    |
|      |                                              |          |                                    | about one idle cycle per packet. |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R8   | Packet A on input 3, VC2, waits in a         | High     | A packet given VC1 from input VC2  | xbar_hier_escape passes at unit  |
|      | subswitch buffer for a downstream credit.    |          | or VC3 does not enter a subswitch  | level. The rule was replaced by  |
|      | Packet B behind it on the same input VC is   |          | buffer that still holds flits of   | buffer claims (C1), and VC1      |
|      | given the escape VC and enters the same      |          | the previous packet of its input   | packets from input VC2 or VC3    |
|      | buffer. The escape VC now waits on an        |          | VC.                                | now use buffer 1. make large     |
|      | adaptive channel, and a two-router cycle     |          |                                    | last ran before that change,     |
|      | deadlocks until the timeout fires.           |          |                                    | when large_escape_hold failed.   |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R9   | The flight computer sends VC0 requests       | High     | Path packets are exempt from the   | route_hold passes at unit level. |
|      | through an edge port. After the flip its own |          | VC0 ingress hold, and the flight   | In the cut fabric run fab_update |
|      | requests carry the new epoch and are held,   |          | computer uses them during updates. | (make fabric with the cut        |
|      | so it can never clear the hold.              |          |                                    | manifest dv/fabric/ci_tests.txt) |
|      |                                              |          |                                    | 36 path-addressed requests on    |
|      |                                              |          |                                    | VC0 and VC1 were answered during |
|      |                                              |          |                                    | the hold, the slowest in 113     |
|      |                                              |          |                                    | cycles. That run failed on a     |
|      |                                              |          |                                    | bench fault since fixed, and it  |
|      |                                              |          |                                    | has not been rerun.              |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R10  | Resident counts read router by router miss a | High     | Per-epoch counters that only grow, | In the same fab_update run the   |
|      | VC0 packet that moves from router 2 to       |          | of packets stamped and packets     | VC0 sums balanced 824 cycles     |
|      | router 1 between the reads. The hold is      |          | that left the fabric. The hold is  | after the hold was set and       |
|      | cleared early and a packet of the new epoch  |          | cleared when the fabric sums       | matched the bench monitor. Rerun |
|      | overtakes it.                                |          | match.                             | pending as for R9.               |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R11  | Choosing the cheapest of 32 ports or the     | High     | A shared cost-order matrix         | costorder_random and             |
|      | oldest of 32 flits by comparing 8- to 12-bit |          | computed one cycle ahead and       | route_adaptive pass. Unit        |
|      | values in trees takes 4 to 6 ns, more than   |          | masked by each route unit. Age     | synthesis of the route group     |
|      | three clock periods.                         |          | kept as order matrices per group   | (hmk_costorder, hmk_table, eight |
|      |                                              |          | of eight ports, and a coarse age   | hmk_route) meets 1.667 ns with   |
|      |                                              |          | field at the column stage.         | 151 ps to spare before           |
|      |                                              |          |                                    | placement, small build. The      |
|      |                                              |          |                                    | large build is not built yet.    |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R12  | Table read plus SEC-DED correction takes     | High     | Correction kept off the common     | top_latency measures 9 cycles    |
|      | about 1.9 ns, and correction plus head       |          | path. Data is used as read, the    | idle on the small build (known   |
|      | rewrite plus CRC at the transmitter about    |          | syndrome is computed in parallel,  | issue K5). hmk_outq meets 600    |
|      | 2.4 ns. Splitting them uses up the 9 cycles  |          | and a non-zero syndrome cancels    | MHz before placement (make synth |
|      | of the small build.                          |          | and repeats the step.              | UNIT=hmk_outq). The switch core  |
|      |                                              |          |                                    | misses by 573.9 ps in cycle 5    |
|      |                                              |          |                                    | (make synth UNIT=hmk_switch,     |
|      |                                              |          |                                    | K3).                             |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R13  | With 8-flit packets eight ports need one     | Medium   | Two banks per copy, split by the   | table_clone passes (clone walk   |
|      | lookup every cycle, which leaves no cycle    |          | low destination bit. Maintenance   | of 256 rows in 767 cycles under  |
|      | for the scrubber, management writes or the   |          | uses an idle bank and forces a     | lookup load, lookup rates        |
|      | 8,192-cycle clone walk.                      |          | cycle only after a wait.           | printed).                        |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R14  | The fabric first stated for use case 2, four | High     | None, because a target is not      | fab_uc2_pairs fails with 1.01    |
|      | routers with two links per pair, leaves one  |          | moved. The 1.5x target stays on    | and fab_uc2_pairs_full with 1.00 |
|      | endpoint per router, so no permutation can   |          | this fabric and its miss is a      | (listed). fab_uc2_mixed_full     |
|      | gain over minimal routing.                   |          | known issue. A fabric with two     | gives 1.66 (make fabric).        |
|      |                                              |          | links on two pairs, one on the     |                                  |
|      |                                              |          | other four and three endpoints per |                                  |
|      |                                              |          | router is measured as well.        |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+

Specification review
====================

A second review worked cases through the specification, and each case below
was shown to fail against it. The cases, their fixes and their state are
listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| S1   | After a failed word the receiver checks  | High     | After a failure the receiver     | Fixed in the   | link_alias and             |
|      | later words against a context the sender |          | discards every data word         | specification  | link_both_lose pass, and   |
|      | may not have used. With 63 expected,     |          | unchecked until the matching     |                | top_bit_errors passes at a |
|      | word 64 with CRC bit 3 flipped passes.   |          | REPLAY. Control words carry a    |                | bit error rate of 1e-6 on  |
|      | When both directions fail within one     |          | CRC-16, which is their only      |                | all links. Murphi message  |
|      | round trip, each NAK fails the sequence  |          | check while the receiver         |                | model (msg_alias).         |
|      | check at the other end and neither side  |          | discards. A lost word followed   |                |                            |
|      | recovers.                                |          | by the aliasing error pattern    |                |                            |
|      |                                          |          | stays a residual limit.          |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S2   | In a large-build subswitch a bulk flit   | High     | A separate VC0 output register   | Built (large   | xbar_hier_vc0_first passes |
|      | waits in the output register for a       |          | per subswitch output, which the  | build)         | at unit level.             |
|      | downstream credit, and a VC0 flit of the |          | column stage serves first.       |                | large_vc0_past_bulk is     |
|      | same subswitch output waits behind it    |          |                                  |                | written and not yet run.   |
|      | past the 60-cycle bound.                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S3   | Four subswitches that feed one output    | High     | hmk_outq owns the shared pool    | Built (large   | xbar_hier_pool passes at   |
|      | each see room in the shared pool and     |          | and assigns each pool credit to  | build)         | unit level (no downstream  |
|      | spend the same last pool credit, which   |          | one subswitch before it can be   |                | overflow).                 |
|      | overfills the downstream buffer.         |          | spent.                           |                | large_pool_credits is      |
|      |                                          |          |                                  |                | written and not yet run.   |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S4   | Saturating epoch counters stop balancing | High     | Epoch counters wrap and are      | Fixed in the   | mgmt_counters passes       |
|      | after 2^32 packets, and a truncated      |          | compared modulo 2^32. A packet   | specification  | (epoch counters wrap and   |
|      | packet counted where it was cut and      |          | exit is counted once, where its  |                | are never cleared).        |
|      | again where its error end mark leaves is |          | last remaining part ends. Losses |                | top_epoch_balance passes   |
|      | counted twice. The hold is then never    |          | with no readable head stay       |                | on one router with         |
|      | cleared, or cleared early.               |          | unattributed, a known            |                | stamping and other ports,  |
|      |                                          |          | limitation.                      |                | drops included. The        |
|      |                                          |          |                                  |                | balance over a fabric is   |
|      |                                          |          |                                  |                | not yet tested.            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S5   | A VC0 packet held at ingress during an   | High     | The packet timer does not run    | Fixed in the   | fault_timeout (no          |
|      | update reaches the packet timeout and is |          | under the hold, and update       | specification  | truncation under the hold) |
|      | truncated. A held request of the flight  |          | requests may travel on VC1 along |                | and route_hold pass at     |
|      | computer also blocks its own later       |          | escape paths.                    |                | unit level. top_hold_timer |
|      | requests queued behind it.               |          |                                  |                | passes (VC0 held at an     |
|      |                                          |          |                                  |                | edge port for three packet |
|      |                                          |          |                                  |                | timeouts, nothing cut).    |
|      |                                          |          |                                  |                | The router-level update is |
|      |                                          |          |                                  |                | not yet tested.            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S6   | A group link that carries VC0 dies and   | High     | A dead link discards its replay  | Move back      | fault_vc0_return and       |
|      | VC0 moves to another link of the group.  |          | buffer and never replays after   | built          | route_vc0_return pass at   |
|      | When the first link recovers, VC0 moves  |          | recovery. VC0 moves back to a    |                | unit level.                |
|      | back while earlier packets still wait on |          | re-enabled link only once the    |                | top_group_vc0_order keeps  |
|      | the second link, or the recovered link   |          | link carrying it has no VC0 flit |                | VC0 in order and fails     |
|      | replays old words, and VC0 arrives out   |          | outstanding. Older VC0 packets   |                | only on the over-count of  |
|      | of order.                                |          | still queued in the neighbor     |                | K8. Packets the peer still |
|      |                                          |          | behind the dead link remain an   |                | holds behind a dead link   |
|      |                                          |          | open case.                       |                | remain open (K6).          |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Switch-core review
==================

The two-stage allocation of the small build and the hierarchical crossbar of
the large build were reviewed before their RTL by a reviewer who had only the
requirements and the documents. The cases below were shown to fail against
the plan. The cases worked that did not fail were the idle latency totals of
both builds, both credit loops against their buffer depths, the two-deep
subswitch output registers, a recall that chases an assignment, VC0 behind
bulk, an escape packet behind an adaptive one in its own buffer, a VC released
and given out again, and the large-build VC allocation depth.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| C1   | A large-build escape or control packet   | High     | A head asking for VC0 or VC1,    | Built          | xbar_hier_escape (unit).   |
|      | shares subswitch buffer 1 with other VC1 |          | falling bulk heads included,     |                | large_escape_hold (make    |
|      | traffic of its input. A falling bulk     |          | uses buffer 0 or 1 (changed from |                | large).                    |
|      | head waits behind a VC1 arrival in the   |          | its own VC's buffer for R8) and  |                |                            |
|      | same buffer, so three routers in a ring  |          | is requested only when that      |                |                            |
|      | each wait on the next and the escape     |          | buffer is empty, holds all 4     |                |                            |
|      | network deadlocks. Two heads of one      |          | credits and is not claimed. One  |                |                            |
|      | input can also both see buffer 1 empty   |          | claim per buffer and port is     |                |                            |
|      | in one cycle, be granted by two          |          | granted per cycle, and           |                |                            |
|      | allocators and interleave in one FIFO.   |          | same-cycle grants are counted.   |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C2   | A port dies while its VC2 mirror is full | High     | Once a port is dead, every flit  | Built          | Not yet tested. No         |
|      | and a subswitch holds flits of a packet  |          | for it passes the subswitch      |                | large-build death test has |
|      | for it. No credit comes back, the error  |          | output stage without a credit,   |                | run.                       |
|      | end mark of the timed-out packet never   |          | and hmk_outq drops it and        |                |                            |
|      | launches, and the output VC is never     |          | refunds the credit. The mirror   |                |                            |
|      | released.                                |          | is reloaded from the INIT counts |                |                            |
|      |                                          |          | at the next bring-up.            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C3   | A port retrains with lost state while    | High     | No change. hmk_outq keeps every  | No fault found | Not yet tested.            |
|      | returned credits of an idle VC are       |          | credit drawn by the assigner     |                |                            |
|      | parked at its credit assigner, and the   |          | counted as pending until it is   |                |                            |
|      | next packet spends them without a new    |          | retired, and the reload sets the |                |                            |
|      | draw, so the mirror is low by up to 8    |          | count to the peer's held count   |                |                            |
|      | per VC.                                  |          | plus the pending credits, so     |                |                            |
|      |                                          |          | parked credits stay counted as   |                |                            |
|      |                                          |          | spent.                           |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C4   | Uniform random bulk traffic on the large | High     | None yet. Order within a bulk VC | Open           | large_uniform fails (make  |
|      | build saturates at about 69% of link     |          | is a FIFO, so the proposed       |                | large, before the handoff  |
|      | rate in a packet-level model, because    |          | look-past allocation does not    |                | change): mean 0.708 and    |
|      | heads wait for output VCs and block the  |          | fit the input buffer.            |                | lowest output 0.587 of     |
|      | packets behind them.                     |          |                                  |                | link rate, target 0.80 on  |
|      |                                          |          |                                  |                | every output.              |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C5   | In the large build an output VC passed   | Medium   | The next-owner slot of the small | Built          | xbar_hier_handoff: worst   |
|      | from one packet to the next leaves its   |          | build, with holder credits       |                | one idle cycle over 94     |
|      | output idle for four cycles. The 31-to-1 |          | tagged with the owner's input    |                | handoffs (unit level).     |
|      | VC0 hot spot then runs at 67% with       |          | (V2 to V4 below).                |                | make large has not run on  |
|      | 8-flit packets.                          |          |                                  |                | it.                        |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C6   | In the small build the re-pick rule      | Medium   | A VC in the pick register is     | Built          | switch_stream, switch_rate |
|      | needs the second staging register one    |          | picked again whenever its flit   |                | and switch_handoff pass.   |
|      | cycle before the grant, so a single VC   |          | does not end the packet, and     |                |                            |
|      | streams two flits in three cycles.       |          | such a pick yields to other bulk |                |                            |
|      |                                          |          | flits when staging holds no      |                |                            |
|      |                                          |          | second flit.                     |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C7   | (a) A tail wins the output stage in the  | Medium   | A next-owner grant in the        | Built          | vcalloc_random,            |
|      | cycle a head is granted the empty        |          | release cycle makes the head the |                | vcalloc_random_s2,         |
|      | next-owner slot, so the VC is freed with |          | owner at once. A requester whose |                | vcalloc_large and          |
|      | a next owner that is never promoted. (b) |          | abort is high is not granted,    |                | switch_abort pass.         |
|      | An abort in the cycle of its grant       |          | and a later abort of the owner   |                |                            |
|      | leaves the VC busy for ever.             |          | or next owner releases or        |                |                            |
|      |                                          |          | empties the slot.                |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C8   | The large-build subswitch output stage   | Medium   | The grant is registered with the | Built          | The xbar_hier suite        |
|      | chains the credit and room checks, the   |          | front slot of each buffer, and   |                | passes. make synth         |
|      | VC0 tier, a 32-requester age arbiter,    |          | the flit is read from the        |                | UNIT=hmk_subswitch LARGE=1 |
|      | the grant fan-out and a 32:1 select,     |          | registered slot one cycle later. |                | gives -117.4 ps (was -308  |
|      | about twice the clock period.            |          | The output registers are three   |                | ps), listed in K2.         |
|      |                                          |          | deep, so one VC still moves a    |                | large_latency was not      |
|      |                                          |          | flit every cycle. The idle VC0   |                | rerun after the split.     |
|      |                                          |          | head goes to 13 of 14 cycles.    |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C9   | The registered credit flag ignores a     | Low      | The flag counts every spend of   | Built          | outq_pool passes. The      |
|      | spend on another VC against the shared   |          | the cycle against the pool.      |                | voted counters are not yet |
|      | pool. Input-side subswitch credit        |          | Counters and claims are voted.   |                | tested by forced upsets.   |
|      | counters and buffer claims were left out |          | The plan states that a column    |                |                            |
|      | of the voted list. A column wire stage   |          | wire stage needs four output     |                |                            |
|      | would lengthen the column grant loop.    |          | register slots.                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Containment review
==================

A counting rule for packets in the replay buffer at a link death, the VC0
rule across a link group, the table of control state groups, the retimed VC
allocation of the small build and the output-stage split and next-owner
proposal of the large build were reviewed from the requirements and the
documents only, before their RTL was landed. The cases below were shown to
fail against the documents. The cases
worked that did not fail were link drops shorter than the death time,
one-way deaths whichever side learns first, the wrap of the expected number
with a 128-word window, late ACKs during training, cuts in both directions, a
re-enable while the same flow has a packet open, the group hold against
deadlock, slot reuse and the three-deep room loop of the subswitch output
stage, single flits from three rows under the next-owner proposal, and a
release and grant in one cycle, a live bit falling at a grant and reset exit
in the retimed VC allocation.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| F1   | Packet P is sent as words 100 to 103 and | High     | The sender counts only packets   | Built          | link_death_split.          |
|      | both directions are cut after word 101   |          | whose head or single word lies   |                | top_death_escape fails on  |
|      | reaches the peer, so the peer's expected |          | at or after e. A packet whose    |                | its set-up (K22)           |
|      | number e is 102. The peer closes P in    |          | head is before e is open at the  |                |                            |
|      | IN_LINK_CLOSE and the sender counts P    |          | peer and is counted by its       |                |                            |
|      | again, because P has words at or after   |          | close. LINK_REPLAY_UNKNOWN       |                |                            |
|      | e.                                       |          | counts heads and single words    |                |                            |
|      |                                          |          | only.                            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F1b  | A packet that the sender truncated       | Low      | Stated. The peer's close counts  | Stated         | Text                       |
|      | itself, with its end mark at or after e, |          | in IN_LINK_CLOSE, which is not a |                |                            |
|      | is also closed by the peer.              |          | loss counter, so the packet is   |                |                            |
|      |                                          |          | counted once among the losses    |                |                            |
|      |                                          |          | (see X8).                        |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F2   | A port restart at the peer sends INIT    | High     | A port restart keeps the         | Built          | link_peer_core_reset.      |
|      | with kept 0, so the sender counts        |          | receiver's expected number and   |                | top_peer_restart fails     |
|      | packets that the peer had already        |          | sends kept 1. After a core reset |                | (K33)                      |
|      | delivered or flushed.                    |          | of the peer, the unresolved      |                |                            |
|      |                                          |          | packets go to a separate         |                |                            |
|      |                                          |          | counter, never to                |                |                            |
|      |                                          |          | LINK_REPLAY_TRUNCATED. The       |                |                            |
|      |                                          |          | separate counter is              |                |                            |
|      |                                          |          | LINK_REPLAY_UNRESOLVED (0x7C).   |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F3   | Both directions of a link are cut for    | High     | The dead side keeps its expected | Built          | link_death_resolve, link_d |
|      | good with unacknowledged packets in the  |          | number readable in bits 15:8 of  |                | eath_resolve_unknown,      |
|      | replay buffer. The packets stay in       |          | LINK_REPLAY_UNKNOWN. Management  |                | mgmt_port,                 |
|      | LINK_REPLAY_UNKNOWN as a level and are   |          | writes the peer's number into    |                | top_replay_expected        |
|      | never counted, although use case 3       |          | that field of the dead side,     |                | (expected number read      |
|      | requires every committed packet to be    |          | with bit 16 set when it is       |                | under traffic, at rest and |
|      | truncated and counted.                   |          | known, and the side runs the     |                | while the link is dead,    |
|      |                                          |          | resolution walk against it.      |                | and 7 of 7 dead-window     |
|      |                                          |          | Without a known number the       |                | packets resolved by the    |
|      |                                          |          | window counts as unresolved.     |                | write)                     |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F4   | A packet routed to a port in the 16      | High     | One rule: after the death        | Built          | outq_dead_drop,            |
|      | cycles between its death decision and    |          | decision the dead output drops   |                | fault_no_port,             |
|      | its mask is dropped at the output        |          | every flit at once without a     |                | top_group_death            |
|      | uncounted, while the link-group section  |          | credit and counts each packet    |                |                            |
|      | says it is truncated by its packet       |          | whose head it drops. The count   |                |                            |
|      | timer, which stalls the input's VC0      |          | is DROP_NO_PORT of the dropping  |                |                            |
|      | queue for up to 2,110 cycles and counts  |          | port.                            |                |                            |
|      | it twice.                                |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F5   | Logical addressing, Link groups and      | Low      | Point the three sections at the  | Fixed          | Text                       |
|      | Epochs and the VC0 hold still say the    |          | one rule.                        |                |                            |
|      | replay buffer is discarded and counted   |          |                                  |                |                            |
|      | at once at a death.                      |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F6   | A peer INIT arrives while the death walk | Medium   | A peer INIT that arrives during  | Built          | link_death_quick_init      |
|      | is still counting the replay buffer, and |          | the death walk is applied when   |                |                            |
|      | new words from e would overwrite slots   |          | the walk ends, and the side goes |                |                            |
|      | that the walk has not yet read.          |          | up only after the resolution     |                |                            |
|      |                                          |          | walk.                            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F6b  | The same order is not stated for a       | Medium   | Go up only after the walk in     | Built          | link_peer_core_reset and   |
|      | retrain that loses state without a       |          | every bring-up that loses state. |                | the link_restart tests     |
|      | death.                                   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| F7   | With the timer compare one cycle early,  | Low      | State the legal range of         | Stated         | Text                       |
|      | HEARTBEAT_PERIOD of 0 or 1 leaves no     |          | HEARTBEAT_PERIOD. The legal      |                |                            |
|      | cycle for data.                          |          | range is 16 to 255.              |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| G1   | A port leaves UP without its own death   | High     | Close the group on every change  | Built          | fault_group_close,         |
|      | (peer restart, one-way failure seen only |          | of its live set, a death         |                | top_group_enable           |
|      | by the peer, PORT_ENABLE change) and is  |          | included, and open it only when  |                |                            |
|      | never masked, so VC0 returns to it       |          | every port is settled.           |                |                            |
|      | without the close and overtakes older    |          |                                  |                |                            |
|      | packets still queued at the neighbour.   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| G2   | The two opening rules of the documents   | High     | One rule that also waits until   | Built          | fault_group_claim,         |
|      | differ. With credits alone, a group      |          | no route record, owner or next   |                | fault_vc0_return           |
|      | opens while a next owner waits behind a  |          | owner holds a VC0 output of the  |                |                            |
|      | trickling owner on the substitute, and   |          | group.                           |                |                            |
|      | the flow's second packet overtakes its   |          |                                  |                |                            |
|      | first.                                   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| G3   | Path-addressed VC0 requests through a    | High     | Path-addressed VC0 heads bound   | Built          | route_group_hold,          |
|      | group port keep it from ever showing 8   |          | for a closed group wait like     |                | fault_group_path,          |
|      | quiet cycles, so the group stays closed  |          | table-addressed ones, so the     |                | top_group_path_hold        |
|      | and its held heads are never timed out   |          | counts drain without a snapshot. |                |                            |
|      | or counted.                              |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| G4   | After a one-way death toward the router, | High     | The receiving router holds the   | Built          | fault_inflow,              |
|      | the first packet on the substitute       |          | group's VC0 on its other ports   |                | top_group_oneway           |
|      | trails the last one on the dead link by  |          | until the packets received on    |                |                            |
|      | about 25 cycles, so ordinary contention  |          | the failed port have left.       |                |                            |
|      | at the neighbour reorders VC0 (K6 is     |          |                                  |                |                            |
|      | common, not rare).                       |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| H1   | One upset in a reset synchronizer flop   | High     | Triplicated synchronizers with a | Built          | prim_rst_sync,             |
|      | resets the whole router, drops every     |          | voted output and a two-cycle     |                | top_upset_reset_sync       |
|      | buffer and clears the counters, so the   |          | filter. Reset now takes effect   |                |                            |
|      | losses are counted nowhere.              |          | three cycles after the pin       |                |                            |
|      |                                          |          | falls, four for the core reset   |                |                            |
|      |                                          |          | behind its voted leaves.         |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| H2   | A flit bit flipped in the hmk_outq       | High     | Vote the output-queue control    | Built          | link_upset_voted,          |
|      | staging FIFO leaves with a good CRC, and |          | and the link's receive results.  |                | outq_upset,                |
|      | a flipped decoded ACK stalls a link      |          | The staging FIFO and the VC0     |                | outq_stage_upset,          |
|      | without a death.                         |          | lane keep the crossbar codeword, |                | top_upset_outq,            |
|      |                                          |          | checked beside the send. A       |                | top_latency (9 cycles)     |
|      |                                          |          | single error is corrected        |                |                            |
|      |                                          |          | through the fix register. A      |                |                            |
|      |                                          |          | double error becomes an error    |                |                            |
|      |                                          |          | end mark, or drops the packet    |                |                            |
|      |                                          |          | when its head is hit. Both are   |                |                            |
|      |                                          |          | counted, and no cycle is added.  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| H3   | The sections and the register map        | Medium   | One protection per group, and    | Built          | link_upset_voted,          |
|      | disagreed on which state is voted and    |          | every repair counted in          |                | top_upset_voted_other      |
|      | which repairs VOTE_CORRECTED counts.     |          | VOTE_CORRECTED. Link repairs are |                |                            |
|      |                                          |          | counted.                         |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| H4   | The large-build groups (allocation       | Medium   | Rows and force paths added. The  | Built          | xbar_hier_upset,           |
|      | records, subswitch credits and pointers, |          | subswitch report registers were  |                | claim_upset,               |
|      | holders, column control, age fields) are |          | plain flops and are now voted.   |                | vcalloc_large_upset,       |
|      | missing from the state-group table.      |          | Every large-build unit reports   |                | large_upset (make large)   |
|      |                                          |          | its repairs, and VOTE_CORRECTED  |                |                            |
|      |                                          |          | counts them as in the small      |                |                            |
|      |                                          |          | build. Every group is forced     |                |                            |
|      |                                          |          | under traffic.                   |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| H5   | One flip in the cost order matrix can    | Low      | Reduce the best vector by a      | Built          | Route checker              |
|      | make two ports best, and an encoder that |          | fixed-priority pick before       |                | (best_onehot,              |
|      | assumes one-hot gives a port outside the |          | encoding, and assert one-hot in  |                | best_in_set), route tests  |
|      | candidate set.                           |          | the checker.                     |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| V1   | After the large-build output-stage       | Medium   | Drive coming from the column     | Partly built   | large_vc0_load (make       |
|      | split, the fourth of four colliding      |          | stage so the link transmitter    |                | large) not rerun           |
|      | 8-flit VC0 tails leaves at 59 cycles     |          | adds no cycle, and land the      |                |                            |
|      | (limit 60).                              |          | next-owner handoff.              |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| V2   | In the proposed large-build next-owner   | High     | Holder credits carry the input   | Built          | xbar_hier_next_row,        |
|      | handoff, a next owner in the owner's row |          | of the packet served, and only   |                | xbar_hier_handoff          |
|      | spends the owner's credits, interleaving |          | that input spends them.          |                |                            |
|      | the two packets.                         |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| V3   | A next owner aborted after it launched   | High     | An abort reaches the allocator   | Built          | xbar_hier_next_abort       |
|      | flits leaves them stranded in its        |          | only while its input VC's record |                |                            |
|      | subswitch buffer.                        |          | is allocated, which is before    |                |                            |
|      |                                          |          | the head leaves, so an abort of  |                |                            |
|      |                                          |          | the packet behind leaves the     |                |                            |
|      |                                          |          | owner and next owner alone. The  |                |                            |
|      |                                          |          | abort masking in                 |                |                            |
|      |                                          |          | hmk_switch_large has no test of  |                |                            |
|      |                                          |          | its own.                         |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| V4   | On a dead port, a next owner's single    | High     | The free pass applies to the     | Built          | xbar_hier_next_dead        |
|      | flit passes without a credit and         |          | owner only, and the column stage |                |                            |
|      | releases the owner's VC.                 |          | takes a flit only from the       |                |                            |
|      |                                          |          | owner's row.                     |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W1   | In the retimed VC allocation, a route    | High     | Write the record from the        | Text fixed     | switch_reroute             |
|      | change in the grant cycle leaves the     |          | granted request. The RTL already |                |                            |
|      | allocation record with a VC of the wrong |          | wrote the record from the        |                |                            |
|      | port, and a later abort frees another    |          | granted request, so the fault    |                |                            |
|      | packet's VC.                             |          | was in the text.                 |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W2   | The registered free and open VC masks of | Low      | Add the row.                     | Row added      | Text                       |
|      | the small build are missing from the     |          |                                  |                |                            |
|      | state-group table.                       |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W3   | An extra pick made while staging is      | Medium   | Take the end mark from the       | Built          | switch_stream,             |
|      | empty does not know whether the arriving |          | staging register at the output   |                | switch_reroute, switch     |
|      | flit ends the packet, so a body flit     |          | stage, and assert that a release |                | checker                    |
|      | taken as the end would release the VC    |          | comes only with an end flit.     |                |                            |
|      | mid-packet.                              |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W4   | The text says no further pick is made    | Low      | Say no further extra pick.       | Text fixed     | Text                       |
|      | until the VC moves, which would leave    |          |                                  |                |                            |
|      | the VC with no pick that can move it.    |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the group, replay-window, reset, selection and handoff changes
=========================================================================

The link-group close and open rule with its dropping output and receiver hold,
the replay-window counting rule, the voted reset synchronizers, the
waiting-head term of adaptive selection and the next-owner handoff of the
large build were reviewed after their RTL, from the requirements and the
documents only. The faults below were shown against the documents. The link
group rule that replaced the close and open rules settles X1, X2, X4, X9 and
X12, X5 and X11 are fixed, and the others stay open (doc/known_issues.rst
K28). The cases worked that
did not fail were a re-enable and a death in one cycle, copies taken again
at a second close, a port live again while the peer still holds old packets,
drop counts from many ports, a receiver hold across a port restart, a peer
INIT during the death walk, both sides recovering together, an expected
number far outside the window, reset pulses of one and three edges and
single upsets in the synchronizers, each domain reset alone, a head that
flips between ports, a route change in the grant cycle, a next owner in the
owner's row, a handoff while the output dies, and two escape packets of one
port wanting buffer 1.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| X1   | Both directions of a group port are cut  | High     | None needed in the RTL, which    | Text fixed     | fault_inflow,              |
|      | for good while its input buffer holds    |          | already lowered the copy as the  |                | top_group_oneway           |
|      | VC0 flits. The receiver-hold copy counts |          | buffer releases each flit, link  |                |                            |
|      | flits held plus credits owed and falls   |          | up or not. The text now says so. |                |                            |
|      | only when credits are sent back on the   |          |                                  |                |                            |
|      | port, which never happens on a dead      |          |                                  |                |                            |
|      | link, so table-addressed VC0 heads       |          |                                  |                |                            |
|      | arriving on the other group ports wait   |          |                                  |                |                            |
|      | for ever.                                |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X2   | A port restart at the sender leaves its  | High     | A group closed by a link that    | Built          | fault_group_close          |
|      | copy at zero, so the group opens about   |          | left up stays closed until that  |                |                            |
|      | three cycles later, while the peer       |          | link is up again and drained, or |                |                            |
|      | starts its receiver hold only when the   |          | S cycles have passed.            |                |                            |
|      | first INIT arrives, about 17 cycles plus |          |                                  |                |                            |
|      | the serializer latency after the         |          |                                  |                |                            |
|      | restart. An older VC0 packet at the peer |          |                                  |                |                            |
|      | can be overtaken.                        |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X3   | A retrain that keeps state makes the     | High     | Only a death decision makes an   | Fixed          | outq_retrain_hold (fails   |
|      | port a dropping output, so flits of a    |          | output drop. A port that is down |                | on the old drop            |
|      | packet in progress are dropped uncounted |          | or retraining keeps its packets  |                | condition), outq_dead,     |
|      | and the peer delivers the packet with a  |          | on credits, and after a bring-up |                | top_retrain_held           |
|      | gap and a good tail.                     |          | that lost state an output VC     |                |                            |
|      |                                          |          | that started a packet drops it   |                |                            |
|      |                                          |          | to its end.                      |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X4   | After a cut of both directions the two   | Medium   | A death closes the group like    | Built          | fault_vc0_return,          |
|      | sides decide up to one heartbeat period  |          | any other change, and a port     |                | top_group_death            |
|      | apart, so the peer can route a moved VC0 |          | down for less than the settle    |                |                            |
|      | packet before its own hold starts.       |          | time S (8 x HEARTBEAT_PERIOD +   |                |                            |
|      |                                          |          | 256) keeps it closed, which      |                |                            |
|      |                                          |          | covers the later decision of the |                |                            |
|      |                                          |          | peer.                            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X5   | The fault-sum check of the table update  | Medium   | Take the unknown count only at   | Text fixed     | fab_update,                |
|      | takes LINK_REPLAY_UNKNOWN at the start   |          | the end and compare against the  |                | fab_update_wrap            |
|      | and sums never-cleared counters, so a    |          | shortfall left when that epoch   |                |                            |
|      | link that returns during the wait gives  |          | was last retired.                |                |                            |
|      | a negative difference, and an old        |          |                                  |                |                            |
|      | counted loss makes every later update    |          |                                  |                |                            |
|      | time out.                                |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X6   | The owner tail releases an output VC in  | Medium   | The abort wins, and every        | Built          | vcalloc_release_abort      |
|      | the cycle its next owner is aborted. If  |          | promoted owner must hold an      |                | (1,819 such cycles, fails  |
|      | the promotion wins, the next owner owns  |          | allocated record (assertion).    |                | on a copy in which the     |
|      | the VC with a cleared record and no tail |          | The RTL already let the abort    |                | promotion wins), VC        |
|      | ever comes.                              |          | win. The text now says so, and   |                | allocator and large switch |
|      |                                          |          | the checkers assert it. The      |                | checkers                   |
|      |                                          |          | large build also passes an abort |                |                            |
|      |                                          |          | only to the allocator of the     |                |                            |
|      |                                          |          | record's port and only for the   |                |                            |
|      |                                          |          | record's VC, and never gives a   |                |                            |
|      |                                          |          | requester the next-owner slot of |                |                            |
|      |                                          |          | a VC it owns.                    |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X7   | An escape head that fell from VC2 or VC3 | Medium   | Rotate the claim priority among  | Built          | claim_rotate (fails on the |
|      | asks for subswitch buffer 1 behind a     |          | the input VCs. Built in          |                | lowest-VC-first order),    |
|      | stream of VC1 arrivals of its own input, |          | hmk_buffer_claim, and only heads |                | claim_random               |
|      | which win the lowest-VC-first claim      |          | that ask for an output VC take   |                |                            |
|      | every time, so it waits until its packet |          | part.                            |                |                            |
|      | timeout.                                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X8   | A packet that the sender cut itself,     | Low      | A walk holds each head it would  | Fixed          | link_death_cut (fails      |
|      | with its end mark at or after e, is      |          | count until it reads the end of  |                | before the fix: 2 unknown  |
|      | counted by the sender and again by the   |          | the packet, and a packet that    |                | and 2 truncated for one    |
|      | resolution walk, so the stated single    |          | ends with an error end mark in   |                | packet cut and one whole)  |
|      | double count is not the only one.        |          | the window is left to the unit   |                |                            |
|      |                                          |          | that cut it. A cut packet whose  |                |                            |
|      |                                          |          | head lies before e is closed by  |                |                            |
|      |                                          |          | the peer in IN_LINK_CLOSE, which |                |                            |
|      |                                          |          | is not a loss counter, so among  |                |                            |
|      |                                          |          | the losses every packet is       |                |                            |
|      |                                          |          | counted once. The window section |                |                            |
|      |                                          |          | states both.                     |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X9   | A LINK_GROUP write while a group is      | Low      | A port moved by a LINK_GROUP     | Built          | fault_group_close          |
|      | closed opens the new group on the copies |          | write counts in its old and its  |                |                            |
|      | of its new members only, so VC0 can move |          | new group until both have        |                |                            |
|      | before the old link drains.              |          | opened.                          |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X10  | The crossbar port table names the        | Low      | Name the fields by buffer.       | Text fixed     | Text                       |
|      | subswitch buffer by input VC, while an   |          |                                  |                |                            |
|      | escapee from VC2 or VC3 uses buffer 1.   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X11  | A reset pin pulse seen at exactly two    | Low      | Stretch the internal reset with  | Built          | prim_rst_sync_core,        |
|      | clock edges gives a one-cycle core       |          | a voted counter. The core reset  |                | top_core_reset,            |
|      | reset, shorter than the link round trip  |          | lasts at least 160 cycles.       |                | top_upset_reset_sync       |
|      | that the INIT token rule needs.          |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| X12  | Path-addressed VC0 packets queued behind | Low      | Stated in the group section,     | Text fixed     | route_group_hold,          |
|      | a held head on the same input VC0 are    |          | with the advice to send requests |                | top_group_path_hold        |
|      | delayed by a group close, against the    |          | on VC1 during link changes.      |                |                            |
|      | text.                                    |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the dead-output and link-group rules
==============================================

The rule for dead and retraining outputs and the simpler link-group rule (one
close for every change of the live set, and a settle time S) were reviewed
before their RTL, from the requirements and the documents only. The cases
worked that did not fail were the settle time against a cut in one or both
directions, a sender restart at a serializer latency of 74, the open bound of
the group test, a port back within S with a committed packet, a peer restart,
PORT_ENABLE cleared and set under traffic, management writes during a close,
the end of the receiver hold on a link down for good, a tail in the replay
buffer at a death, an error end mark to a dead port against the credit
invariant, and the use case 3 timing.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| Y1   | A packet committed to a dead port blocks | High     | None in the design. The packet   | Stated as a    | top_death_escape           |
|      | its input VC until its packet timer      |          | timer stays the rule for a dead  | cost (K30)     |                            |
|      | expires, so a packet upstream that was   |          | output, so that an interrupt of  |                |                            |
|      | never committed to the dead port can     |          | the serializer longer than the   |                |                            |
|      | reach its own timeout behind it.         |          | death time is ridden through.    |                |                            |
|      |                                          |          | The cost is stated in the        |                |                            |
|      |                                          |          | interface.                       |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Y2   | A VC0 packet committed to a dead port is | High     | A port is never settled while a  | Built          | fault_vc0_return           |
|      | sent on it after the group reopened at   |          | VC0 packet is committed to it,   |                |                            |
|      | the settle time, behind a newer packet   |          | whatever its settle timer.       |                |                            |
|      | of its flow sent on the other link.      |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Y3   | After a bring-up that lost state, the    | High     | Flits dropped at the output are  | Built          | fault_vc0_refund,          |
|      | rest of an open packet is granted on     |          | refunded, and leave both count   |                | outq_dead                  |
|      | credits and dropped, so count[v] and the |          | and the VC0 outstanding count.   |                |                            |
|      | VC0 count stay high for good and the     |          |                                  |                |                            |
|      | group never opens.                       |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Y4   | A cut of one direction leaves the far    | High     | The settle-time run-out is a     | Built          | fault_settle,              |
|      | side training for good with no death     |          | death decision in every respect  |                | top_group_far_death        |
|      | decision, so nothing is truncated or     |          | except LINK_DEATH.               |                |                            |
|      | counted.                                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Y5   | The architecture and the large build     | High     | Text of both builds rewritten,   | Built          | outq_dead,                 |
|      | still drained a dead output at once.     |          | and both builds follow it.       |                | outq_retrain_hold,         |
|      |                                          |          |                                  |                | xbar_hier_dead_hold,       |
|      |                                          |          |                                  |                | large_death_hold           |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Y6   | A packet that owns its VC and has sent   | Low      | Both stated.                     | Text fixed     | Text                       |
|      | nothing, and the release of the VC when  |          |                                  |                |                            |
|      | a committed packet is discarded, were    |          |                                  |                |                            |
|      | not stated.                              |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Z1   | After a LINK_GROUP write in two routers, | High     | Each group opens once its own    | Built          | fault_group_close          |
|      | each holds a VC0 packet the other waits  |          | old and new member ports are     |                |                            |
|      | for, and the router-wide open never      |          | settled.                         |                |                            |
|      | comes.                                   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Z2   | A head offered before the close keeps    | High     | No output VC of a dead port is   | Built          | switch_dead_grant,         |
|      | its port and is granted a VC of a port   |          | granted. The request is          |                | route_group_hold           |
|      | that has just died.                      |          | withdrawn and the head waits     |                |                            |
|      |                                          |          | held until the group opens.      |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Z3   | The open condition read literally waits  | Low      | Worded as route records.         | Text fixed     | Text                       |
|      | for the heads the close holds.           |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Z4   | A port restart was said to lose nothing, | Low      | Port restart excluded.           | Text fixed     | Text                       |
|      | although it flushes the buffer.          |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the three-stage allocation plan
=========================================

A plan that splits allocation into a VC allocation stage, a switch input
stage and an output stage with a registered crossbar launch, and starts the
route lookup from the receive register, was reviewed from the requirements
and the documents only. Its idle VC0 budgets came to 8 of 9 cycles on the
small build and 13 of 14 on the large. The small-build part of the plan is
built in this release. The large-build part (W3 to W5) is not built and is
listed in doc/known_issues.rst (K5).

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| W2   | A packet timer expires in the cycle a    | High     | The output stage masks an input  | Fixed; case    | switch_abort_apply (case   |
|      | registered grant is applied, and the     |          | VC whose registered abort is     | (b) guarded    | a)                         |
|      | head is launched on a VC it does not     |          | high, and no abort reaches the   | only           |                            |
|      | own. A restart abort after a release     |          | allocator for an input VC whose  |                |                            |
|      | frees the VC of the next owner.          |          | end flit is in the release       |                |                            |
|      |                                          |          | register.                        |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W3   | Large build: a slot grant lands on a VC  | High     | Register the column release and  | Open, large    | None                       |
|      | released by the column stage a cycle     |          | apply it with the grant          | build not      |                            |
|      | earlier, and nothing promotes the next   |          | registers.                       | built          |                            |
|      | owner.                                   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W4   | Large build: for one cycle a grant is    | High     | A re-route, or a second claim on | Open, large    | None                       |
|      | seen only by the allocator that made it, |          | the same buffer, only two cycles | build not      |                            |
|      | so a re-routed head holds two VCs and    |          | after a registered request.      | built          |                            |
|      | two escape packets share one subswitch   |          |                                  |                |                            |
|      | buffer.                                  |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W5   | Large build: a VC0 handoff leaves two    | Medium   | State the idle cycles for the    | Open, register | None                       |
|      | idle cycles, against the interface.      |          | large build and measure them.    | not built.     |                            |
|      |                                          |          |                                  | Limit of two   |                            |
|      |                                          |          |                                  | stated, not    |                            |
|      |                                          |          |                                  | measured       |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W6   | A heartbeat held for a coming flit       | Medium   | Load a timer-due control word    | Fixed          | link_heartbeat_hold,       |
|      | leaves a 65-cycle gap.                   |          | two cycles before the period     |                | link_heartbeat_gap,        |
|      |                                          |          | runs out.                        |                | top_heartbeat_gap          |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| W7   | Eligibility, rule 3 and the pipeline     | Low      | Text.                            | Text fixed     | Text                       |
|      | principle contradicted the tables.       |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the credit rule
=========================

The credit rule of doc/interface.rst was restated per VC and direction, with
the repeated count loads of one bring-up and the credits that a flush or port
restart drops. The change was reviewed from the requirements and the
documents only. Thirteen further cases, among them a restart with credits
pending and flits in flight, a flush during the replay of credit words, a
peer restart during a retrain that keeps state and a link death with credits
in flight both ways, held under the rule. The findings are listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| Q1   | A port restarts while four VC0 flits are | High     | None needed. hmk_outq already    | Stated, design | outq_credit, credit        |
|      | granted and not yet sent. The count is   |          | loads the held count plus the    | unchanged      | monitor in every top-level |
|      | loaded from the peer's held count and    |          | flits granted and not yet sent   |                | test                       |
|      | forgets them, so it ends four low.       |          | or refunded. The rule now says   |                |                            |
|      |                                          |          | so.                              |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q2   | The sum cannot hold in every cycle       | Medium   | State the cycles that the sum    | Text fixed     | Credit monitor             |
|      | between a flush, restart or core reset   |          | leaves out.                      |                |                            |
|      | and the next load, as the text claimed.  |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q3   | An INIT sampled while a credit is        | Medium   | Define held to include credits   | Text fixed     | Credit monitor             |
|      | between the input buffer and the         |          | on their way to the transmitter. |                |                            |
|      | transmitter reports one too few.         |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q4   | A core reset of one side in a one-cycle  | High     | A good INIT received while up    | Fixed          | link_core_reset_unseen     |
|      | window sends an INIT equal to the one    |          | always retrains the link.        |                | (fails on the old logic)   |
|      | the link came up on. The peer ignores    |          |                                  |                |                            |
|      | it, replays old words, and VC0 flits are |          |                                  |                |                            |
|      | delivered twice.                         |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q5   | A side goes up on an INIT_ACK that its   | Medium   | Send no flit until the peer's    | Text fixed,    | None, no test forces the   |
|      | peer sent before a restart of the peer   |          | first data word is accepted.     | fix not built  | case                       |
|      | and sends flits on the old counts until  |          |                                  | (K33)          |                            |
|      | the next INIT retrains it.               |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q6   | No rule says whether an error end mark   | Medium   | End marks made at an input are   | Stated         | Credit monitor in the      |
|      | made at an input returns a credit.       |          | flags on stored flits and return |                | truncation tests           |
|      |                                          |          | no credit.                       |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q7   | A head word kept off the pins by a       | Medium   | A packet has started once the    | Stated         | top_peer_restart on seed   |
|      | restart belongs to no packet state.      |          | link takes one of its words,     |                | 2024 forces the case, and  |
|      |                                          |          | which is when the output queue   |                | its tracker misses it      |
|      |                                          |          | opens it.                        |                | (K33)                      |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| Q8   | The credit rule named only a port        | Low      | Name every case in which a       | Text fixed     | Text                       |
|      | restart as a way to lose a credit.       |          | credit is dropped.               |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the heartbeat spacing
===============================

The transmitter was changed to send a heartbeat every half period, so that a
cut of three periods between two sides that are up is recovered by retry. The
change was reviewed from the requirements and the documents only, after its
RTL. Cuts of 192 cycles one cycle after and one cycle before a heartbeat, a
held heartbeat beside the cut, one direction cut under a burst, the smallest
and largest periods with odd values, the core reset against the peer's death
time, the settle time S and the VC0 latency bounds held under the rule. The
findings are listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| B1   | A 3 x HEARTBEAT_PERIOD cut meets a peer  | Medium   | Send INIT and INIT_ACK every H   | Fixed          | The restart and            |
|      | that is not up. The peer's port restarts |          | as well, counted from the last   |                | answer_lost variants of    |
|      | during the cut, or its INIT_ACK was lost |          | INIT or INIT_ACK requested. The  |                | link_drop_three_periods.   |
|      | before it, so it sends INIT or INIT_ACK  |          | cadence is not restarted by an   |                | At the top level           |
|      | once per period and the up side can be   |          | ACK, because an answering side   |                | top_link_death,            |
|      | silent for 287 cycles and die.           |          | sends heartbeats as well and     |                | top_peer_restart,          |
|      |                                          |          | would then never repeat its      |                | top_port_restart,          |
|      |                                          |          | INIT_ACK.                        |                | top_drop_short and the cut |
|      |                                          |          |                                  |                | fabric runs                |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B2   | The requirement's four missed heartbeats | Medium   | Read the requirement as four     | Text fixed     | top_link_death             |
|      | (256 cycles) no longer matches the text, |          | periods of HEARTBEAT_PERIOD      |                |                            |
|      | since heartbeats come every H and death  |          | without a good control word,     |                |                            |
|      | needs 4 x HEARTBEAT_PERIOD + 16 silent   |          | with 16 cycles of slack for      |                |                            |
|      | cycles.                                  |          | serializer jitter, and the mask  |                |                            |
|      |                                          |          | within 4 x HEARTBEAT_PERIOD +    |                |                            |
|      |                                          |          | 32.                              |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B3   | The timeout table gives the heartbeat as | Medium   | Write 4 x HEARTBEAT_PERIOD + 16  | Text fixed     | Text                       |
|      | 32 cycles and the death as four          |          | and name the 32-cycle row the    |                |                            |
|      | heartbeat periods and 16 cycles, which   |          | heartbeat gap H.                 |                |                            |
|      | reads as 144. Two architecture sentences |          |                                  |                |                            |
|      | say four periods.                        |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B4   | With both directions saturated the       | Low      | State the control share as one   | Text fixed     | link_efficiency,           |
|      | heartbeat comes before the 32-word ACK,  |          | word in min(K + 1, H) and give   |                | link_efficiency_20,        |
|      | so the link carries 30 flits in 31       |          | the measured figure.             |                | link_efficiency_40 (0.968) |
|      | cycles, not the 0.970 of the table.      |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B5   | A long drop during which the receiving   | Low      | Say a death at a side that stays | Text fixed     | Text                       |
|      | side is not up, restarts or retrains     |          | up through the drop.             |                |                            |
|      | ends in no watchdog death, while the     |          |                                  |                |                            |
|      | text said it always does.                |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B6   | The drop length was named D, the symbol  | Low      | Name it T.                       | Text fixed     | Text                       |
|      | of the acknowledgement loop.             |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B7   | The idle gap was given as H - 1, or H    | Low      | Drop the held case from the idle | Text fixed     | Text                       |
|      | for a held heartbeat, although a held    |          | sentence and state the idle      |                |                            |
|      | heartbeat needs a coming flit. Short     |          | share, 6 words in 7 for data at  |                |                            |
|      | periods had no figure.                   |          | the smallest period.             |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| B8   | A delayed LINK_REPLAY_UNKNOWN write      | Medium   | Bits 23:20 read a window         | Fixed          | link_death_resolve_stale,  |
|      | carries an expected number read before   |          | generation that moves each time  |                | mgmt_port,                 |
|      | the link healed and died again, so       |          | the link leaves up and at each   |                | top_replay_expected        |
|      | packets of the new window are taken as   |          | death, and a write that quotes   |                |                            |
|      | received and counted nowhere.            |          | another one is ignored. Bit 16   |                |                            |
|      |                                          |          | reads the receiver's kept flag.  |                |                            |
|      |                                          |          | The write leaves the local       |                |                            |
|      |                                          |          | expected number unchanged.       |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the escape rule change
================================

A change of the escape rule was proposed for the timer cut of
fab_update_timer_cut. A bulk head past ESCAPE_WAIT would ask for VC1 of its
escape port and, where that port is also a live port of its minimal set (or of
its non-minimal set while misroute is clear), for VC2 and VC3 of the same port
in the same request, and keep whichever VC it was granted first. The change
was reviewed from the requirements and the documents only, before any RTL, and
it was not taken. E1 and E2 show that it does not fix its own case unless the
allocators of both builds change their double-win and next-owner-slot rules,
which would need a review of their own. The cases worked that did not fail
were VC0, VC1 and path-addressed arrivals, the legal outputs of the reference
model, deadlock freedom of the VC1 network given a fix of E2, a VC released
and given out again in the same cycle, a dead escape port after a grant, an
epoch hold and a table update while the head waits, and the packet timer with
the wait bound W. The findings are listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| E1   | A head past ESCAPE_WAIT asks for VC1,    | High     | A free VC2 or VC3 wins over VC1, | Not built,     | None                       |
|      | VC2 and VC3 of its escape port and in    |          | free or slot, in both builds.    | proposal       |                            |
|      | one cycle wins the empty VC1 next-owner  |          | The priority select lies in the  | withdrawn      |                            |
|      | slot and a free VC3. The lower VC is     |          | small-build VC allocation stage, |                |                            |
|      | kept on a double win, so the head is     |          | which has 41.3 ps of slack in    |                |                            |
|      | committed to VC1 behind a slow owner and |          | hmk_router, so make synth must   |                |                            |
|      | is cut as in fab_update_timer_cut. VC1   |          | be rerun.                        |                |                            |
|      | and VC3 free in the same cycle end the   |          |                                  |                |                            |
|      | same way.                                |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E2   | Whether the combined request may take    | High     | Keep the head eligible for the   | Not built,     | None                       |
|      | the VC1 next-owner slot is not given,    |          | slot, and let a free VC2 or VC3  | proposal       |                            |
|      | and both readings fail. If it may, the   |          | with a credit replace the slot   | withdrawn      |                            |
|      | head takes the slot as it empties in the |          | until the head launches a flit,  |                |                            |
|      | seed 206 sequence and cannot take VC3    |          | with promotion winning in the    |                |                            |
|      | when VC3 frees at cycle 11,960. If it    |          | same update. In the large build  |                |                            |
|      | may not, a stream of VC1 heads keeps the |          | a next owner launches into       |                |                            |
|      | slot filled with no idle handoff, VC1 is |          | buffer 1 before it owns the VC,  |                |                            |
|      | never free, and the head loses the share |          | so a slot grant stays final      |                |                            |
|      | of VC1 on which deadlock freedom relies. |          | there.                           |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E3   | Large build: head B, behind packet A in  | Medium   | Ask the VC1 bit under the buffer | Not built,     | None                       |
|      | input VC3, is granted output VC3 of its  |          | 1 claim rule, and VC2 or VC3     | proposal       |                            |
|      | escape port in the column where A is     |          | only while the input-VC buffer   | withdrawn      |                            |
|      | stopped. B enters subswitch buffer 3     |          | at the target subswitch is empty |                |                            |
|      | behind A and waits on its timer, where   |          | with its 4 credits. The claim    |                |                            |
|      | today it leaves through buffer 1. No     |          | and its rotating pointer move on |                |                            |
|      | claim rule is given for the combined     |          | a VC1 grant only.                |                |                            |
|      | request, and a claim taken on a VC3      |          |                                  |                |                            |
|      | grant holds buffer 1 for a packet that   |          |                                  |                |                            |
|      | never uses it.                           |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E4   | The route result carries one rewrite for | Medium   | Set misroute at the record write | Not built,     | None                       |
|      | three VCs. With the escape port in the   |          | when the port was taken as       | proposal       |                            |
|      | non-minimal set, a VC3 grant with        |          | non-minimal and the VC granted   | withdrawn      |                            |
|      | misroute clear lets the packet take a    |          | is not VC1, or limit the rule to |                |                            |
|      | second non-minimal hop, and a VC1 grant  |          | the minimal set (E6).            |                |                            |
|      | with misroute set changes the header on  |          |                                  |                |                            |
|      | an escape hop, which the reference model |          |                                  |                |                            |
|      | rejects.                                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E5   | A head whose escape port is in neither   | Medium   | Keep the missing bound in the    | Not built,     | None                       |
|      | adaptive set, or one already committed   |          | known issues, add a directed     | proposal       |                            |
|      | to VC1, still waits behind VC1 owners    |          | test with the escape port        | withdrawn      |                            |
|      | slowed by VC0 at their inputs, bounded   |          | outside both sets, and rerun     |                |                            |
|      | only by PACKET_TIMEOUT. The change       |          | fab_update_timer_cut on seed 206 |                |                            |
|      | narrows the use case 5 loss but gives no |          | once E1 and E2 are fixed.        |                |                            |
|      | bound.                                   |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E6   | After ESCAPE_WAIT a non-minimal escape   | Low      | Allow VC2 and VC3 only where the | Not built,     | None                       |
|      | port is taken on VC2 or VC3 without      |          | escape port is in the minimal    | proposal       |                            |
|      | NONMINIMAL_BIAS. With a minimal cost of  |          | set, or state the exception and  | withdrawn      |                            |
|      | 26 after the wait, a non-minimal cost of |          | its reason.                      |                |                            |
|      | 20 and a bias of 32, the cost rule never |          |                                  |                |                            |
|      | picks the escape port, but the head      |          |                                  |                |                            |
|      | takes VC3 there and sets misroute.       |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E7   | The sets are not tied to the adaptive    | Low      | Test the escape port after       | Not built,     | None                       |
|      | sets as defined. An escape port that is  |          | link-group substitution against  | proposal       |                            |
|      | the arrival port and listed as minimal   |          | the adaptive sets with non-live  | withdrawn      |                            |
|      | would send the packet back on VC2 or     |          | ports and the arrival port       |                |                            |
|      | VC3, and for a dead escape port it is    |          | removed, a port in both sets     |                |                            |
|      | not said whether it or its link-group    |          | counting as minimal.             |                |                            |
|      | substitute is tested.                    |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| E8   | The interface (logical addressing, the   | Low      | Rewrite these passages with the  | Not built,     | None                       |
|      | ESCAPE_WAIT figure), the architecture    |          | rule.                            | proposal       |                            |
|      | (port selection, allocation and          |          |                                  | withdrawn      |                            |
|      | switching, the cycle 4 stage table, the  |          |                                  |                |                            |
|      | large-build slot, subswitch buffer and   |          |                                  |                |                            |
|      | handoff text, the upset table), C1, X7,  |          |                                  |                |                            |
|      | claim_rotate and large_escape_hold all   |          |                                  |                |                            |
|      | assume VC1 alone after ESCAPE_WAIT.      |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the four staging registers
====================================

The change from two to four staging registers per input VC was reviewed from
the requirements and the documents only. The review was made after the RTL
was written and before it landed. The cases worked that did not fail were a
VC granted every cycle from four staged flits, a short packet followed by the
next packet on the same VC, the bypass with staging partly full, the credit
balance with staged flits, a flush, restart, timeout, truncation or error end
mark with flits staged, and single and double upsets in a staged flit behind
the front. The findings are listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| T1   | The whole-router timing figures and the  | Medium   | Staging is a shift register with | Text fixed,    | None                       |
|      | failing path through the staging         |          | a fixed front register and a     | timing not     |                            |
|      | syndrome, the output stage and the       |          | syndrome per register. The       | rerun          |                            |
|      | pointer RAM write were measured with two |          | hmk_router figures are marked as |                |                            |
|      | staging registers, and the text did not  |          | measured with two registers, to  |                |                            |
|      | say how the front of four is formed.     |          | be rerun with make synth.        |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| T2   | A VC that streams from four staged flits | Medium   | The read pick (fewest flits      | Measured, not  | inbuf_read_share: 2 idle   |
|      | shares the read port with a VC whose     |          | staged or in flight first) is    | changed        | cycles in 8 flits, 3 with  |
|      | staging is empty for its next packet,    |          | stated. No priority for the      |                | the filling VC lower, 0    |
|      | and the stream is idle for some cycles.  |          | streaming VC, because it would   |                | when it refilled in time   |
|      |                                          |          | hold off a VC0 head in RAM and   |                |                            |
|      |                                          |          | lengthen the pick path. The loss |                |                            |
|      |                                          |          | is listed with K15.              |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| T3   | The large-build mark was thought to      | Low      | A landing counts the pop of its  | Text fixed     | inbuf_granted_stream,      |
|      | waste a read, since the read issued on   |          | own cycle, so the read finds     |                | inbuf_stalled_stream       |
|      | the mark would land on full staging.     |          | room when it lands in the pop    |                |                            |
|      |                                          |          | cycle. The mark is a level and   |                |                            |
|      |                                          |          | is kept, and the text says what  |                |                            |
|      |                                          |          | it does and what it costs.       |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| T4   | A read issued in the cycle of a dropped  | Low      | The RTL already cancels the read | Text fixed,    | inbuf_land_drop,           |
|      | landing, a read in flight when its       |          | issued with a dropped landing,   | RTL unchanged  | inbuf_land_removed,        |
|      | packet is removed, and a bypass flit in  |          | blocks a landing in a flush or   |                | inbuf_land_bypass          |
|      | a landing cycle were not ruled on in the |          | restart cycle, drains a landing  |                |                            |
|      | text.                                    |          | of a truncated or discarded      |                |                            |
|      |                                          |          | packet, and keeps a VC with a    |                |                            |
|      |                                          |          | read in flight off the bypass.   |                |                            |
|      |                                          |          | The rules are stated.            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| T5   | The input buffer text still said that    | Low      | Reworded for staging as a whole. | Text fixed     | None                       |
|      | the second register lets a VC win        |          |                                  |                |                            |
|      | back-to-back grants.                     |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the death time, VC0 lane and grant rule
=================================================

Three changes were reviewed from the requirements and the documents alone,
with no RTL read: link death after four silent heartbeat periods with the
mask 16 cycles later, a deeper VC0 lane in the output queue, and the rule
that a VC grant never outlives the route it was made for. Cases were
worked at HEARTBEAT_PERIOD 16, 64 and 255, with serializer latencies
up to the largest supported, at the stated bit error rates, with peer
restarts and replays, and with routes that drop, move or are withdrawn in
the grant cycle in both builds. The findings are listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| L1   | The death decision for a last good       | Medium   | The mask time is given once,     | Fixed          | link_death_gap,            |
|      | control word in pin cycle c is           |          | from c on the receive pins, with |                | top_death_gap,             |
|      | registered at c + 4P + 2 at the          |          | the stages counted in both       |                | top_link_death,            |
|      | earliest, and five places still allowed  |          | builds. The tests take c from    |                | large_death_hold           |
|      | 16 cycles from the decision to the mask, |          | the pins.                        |                |                            |
|      | so a mask at c + 4P + 18 met them. The   |          |                                  |                |                            |
|      | tests measured from the cut, which can   |          |                                  |                |                            |
|      | come up to H after c.                    |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L2   | The unit serializer empties its line at  | Medium   | The retry guarantee is stated in | Fixed          | link_drop_three_periods    |
|      | a cut, so a 192-cycle cut at L = 4 loses |          | lost words (at most 4P - 2H).    |                | and its variants           |
|      | 195 words. With a held heartbeat lost at |          | The drop tests cut 189 cycles,   |                |                            |
|      | the start of the cut the silence reaches |          | so that exactly 192 words are    |                |                            |
|      | 256 cycles and the link dies.            |          | lost.                            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L3   | With HEARTBEAT_PERIOD 30 or less, a peer | Low      | The bound is stated with the     | Text fixed     | None, only P = 64 is run   |
|      | port restart at the end of a drop        |          | restart, T + max(2H, H + 17) -   |                |                            |
|      | silences the peer for longer than H. At  |          | 1.                               |                |                            |
|      | P = 16 a drop of 48 words and a restart  |          |                                  |                |                            |
|      | give 71 silent cycles, past the death    |          |                                  |                |                            |
|      | time of 64.                              |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L4   | Each side judges death by its own period | Low      | The rule for the periods of two  | Text fixed     | None                       |
|      | but hears the peer's heartbeat. A side   |          | neighbours and for lowering the  |                |                            |
|      | at P = 16 dies when its peer runs at 130 |          | period across a fabric is        |                |                            |
|      | to 161.                                  |          | stated.                          |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L5   | A deeper lane sized to a run of control- | Medium   | The lane is 2 x IN_FLIGHT flits  | Built          | outq_vc0_stream,           |
|      | word stalls still idles the link,        |          | (8 and 6), sized to the flag     |                | outq_vc0_stream_large,     |
|      | because the idle cycles come from the    |          | loop.                            |                | top_vc0_handover_idle      |
|      | loop of the credit flag (3 cycles in the |          |                                  |                |                            |
|      | small build, 2 in the large), not from   |          |                                  |                |                            |
|      | the length of the stall.                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L6   | A grant refused at its acknowledgement   | High     | The refused grant is passed to   | Does not apply | switch_grant_cycle case    |
|      | could still send its head through the    |          | the VC allocator as an abort,    | to the built   | (b)                        |
|      | output stage and leak the output VC.     |          | and the output stage sends only  | rule           |                            |
|      |                                          |          | with an acknowledged grant.      |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L7   | Refusing a grant whose route moved would | Medium   | Only a route that is no longer   | Does not apply | switch_reroute,            |
|      | refuse grants that are still legal after |          | offered refuses the grant. A     | to the built   | switch_grant_cycle case    |
|      | adaptive re-selection or escape          |          | moved head keeps the grant of a  | rule           | (d)                        |
|      | fallback.                                |          | port that was live in the grant  |                |                            |
|      |                                          |          | cycle.                           |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L8   | Masking the requests with the live bits  | Medium   | The path was timed.              | Measured       | make synth                 |
|      | of the grant cycle puts the voted live   |          |                                  |                | UNIT=hmk_switch, vcalloc   |
|      | bits of hmk_fault on the allocation      |          |                                  |                | group                      |
|      | path.                                    |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| L9   | A head granted in cycle g whose port     | Low      | The acknowledgement takes        | Does not apply | switch_grant_cycle case    |
|      | stops being live in g + 1 could be       |          | priority over routing again, so  | to the built   | (e)                        |
|      | dropped or withdrawn by the route unit   |          | a head whose grant is            | rule           |                            |
|      | after the record is written.             |          | acknowledged is never moved,     |                |                            |
|      |                                          |          | withdrawn or dropped.            |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the reset leaves
==========================

The registered, voted leaves that carry the core reset to the units and the
registered restart of each port were reviewed from the requirements and the
documents alone, after the RTL was written. Pulses shorter than the minimum,
a pin that falls again just after it rose, upsets in a leaf copy in the first
or last cycle of a reset or restart, the APB and core resets alone with an
access in flight, and a restart written in the cycle of a core reset or a
link death were worked cycle by cycle and held. The findings are listed
below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| D1   | The restart flop or core reset leaf of a | High     | Carry the next-cycle restart on  | Fixed          | make synth UNIT=hmk_router |
|      | port starts a path through the credit    |          | hmk_port_ctrl_if and the next-   |                | SYNTH_HIERARCHICAL=1,      |
|      | return of its link, the credit flag and  |          | cycle reset beside it, so that   |                | top_port_restart,          |
|      | the switch output stage into the pointer |          | the link clears its credit       |                | top_core_reset             |
|      | RAM of another input buffer, 2.91 ns     |          | register at its input and the    |                |                            |
|      | against 1.667 ns.                        |          | output queue reads a plain flop. |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| D2   | The hmk_mgmt leaf drives every submodule | High     | Give each submodule of hmk_mgmt, | Fixed          | make synth UNIT=hmk_router |
|      | of hmk_mgmt on one net of about 1,000    |          | and the counters of each port, a |                | SYNTH_HIERARCHICAL=1       |
|      | loads, -1213.3 ps into the counters.     |          | leaf of its own.                 |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| D3   | A transient on the output of the voter   | Low      | Feed leaf copy i from            | Fixed          | prim_rst_sync_copies       |
|      | of the core synchronizer is captured by  |          | synchronizer copy i and vote     |                |                            |
|      | every leaf and resets the whole router   |          | only at the leaf outputs.        |                |                            |
|      | for one cycle, below the 160-cycle       |          |                                  |                |                            |
|      | minimum.                                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| D4   | The voted restart flops and the leaves   | Low      | Rows added to the state-group    | Built          | top_upset_leaves,          |
|      | have no row in the state-group table,    |          | table. Every leaf and restart    |                | fault_upset (restart flops |
|      | and no test flips a leaf or restart      |          | copy is flipped in normal        |                | at unit level)             |
|      | copy.                                    |          | operation and in the first and   |                |                            |
|      |                                          |          | last cycles of core resets and   |                |                            |
|      |                                          |          | port restarts.                   |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| D5   | The leaf count of 13 holds for the small | Low      | The count is given per build,    | Text fixed     | None                       |
|      | build only.                              |          | now 25 and 76, and the timing    |                |                            |
|      |                                          |          | claim is withdrawn for the       |                |                            |
|      |                                          |          | 32-port build.                   |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+

Review of the reset and restart distribution
============================================

Four changes were reviewed from the requirements and the documents alone,
before their RTL was merged: the port restart and the core reset seen one
cycle ahead at the link and the input buffer, a core reset leaf for each
submodule of hmk_mgmt, leaf copies fed from the synchronizer copies with the
vote at the leaf outputs, and upset tests of the leaves and restart flops.
Restarts and resets that meet a core reset, a link death, a flush or an APB
reset, restarts of one cycle and of full length, upsets and transients in
the first and last reset cycles, pins that fall again just after rising,
power-up from unknown state and accesses in the first cycle after each reset
were worked cycle by cycle. The cases that failed are listed below.

+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| No.  | Failing case                             | Severity | Fix                              | Status         | Test or run                |
+======+==========================================+==========+==================================+================+============================+
| R1   | Seeing restart and reset a cycle ahead   | High     | Clear every output of the link   | Reset and      | make synth UNIT=hmk_router |
|      | removes them from the failing credit     |          | and the buffer at the register   | restart part   | SYNTH_HIERARCHICAL=1       |
|      | path, but the link state and the rest of |          | input, and time the whole router | fixed, path    |                            |
|      | the path stay, so the cross-unit path    |          | again.                           | open from the  |                            |
|      | from the credit return through the       |          |                                  | VC allocator   |                            |
|      | credit flag and the switch output stage  |          |                                  | (K3)           |                            |
|      | into another buffer's pointer RAM can    |          |                                  |                |                            |
|      | still fail from another start. The       |          |                                  |                |                            |
|      | buffer still gates timeout_busy and      |          |                                  |                |                            |
|      | front_next_valid with the registered     |          |                                  |                |                            |
|      | restart.                                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| R2   | A transient on the next-cycle restart or | Medium   | The link registers its own voted | Restart part   | link unit tests,           |
|      | reset wire clears the credit, link_up    |          | restart from the next-cycle      | fixed, reset   | top_port_restart           |
|      | and transmit registers of a link for one |          | restart and uses only that. The  | part open      |                            |
|      | cycle while the link, buffer and         |          | next-cycle reset takes the vote  | (K63)          |                            |
|      | hmk_fault run on, so a received credit   |          | of the three synchronizer copies |                |                            |
|      | is lost and the count of that VC stays   |          | at each port.                    |                |                            |
|      | low.                                     |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| R3   | With a separate minimum-length hold per  | Medium   | Each hold votes the three        | Fixed          | prim_rst_sync_core,        |
|      | synchronizer copy, one copy that misses  |          | filtered copies and the three    |                | prim_rst_sync_copies       |
|      | a pin sample, or one counter upset, lets |          | counters, so the copies agree    |                |                            |
|      | the copies disagree for up to 160        |          | again one cycle after a single   |                |                            |
|      | cycles, and a second upset then releases |          | fault.                           |                |                            |
|      | a group early.                           |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| R4   | A transient on the output net of a leaf, | Low      | Reset each copy of voted state   | Open (K63)     | None                       |
|      | or on the voted APB reset, resets its    |          | from its own leaf copy.          |                |                            |
|      | group for one cycle, and nothing counts  |          |                                  |                |                            |
|      | it.                                      |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| R5   | If the registers are cleared from the    | Low      | The registers keep their         | Fixed          | hmk_link_chk,              |
|      | next-cycle values only, the transmitter  |          | synchronous reset, and checker   |                | top_port_restart,          |
|      | can send in the cycle after a restart or |          | assertions compare link_up and   |                | top_core_reset             |
|      | reset ends.                              |          | the mirror load with the terms   |                |                            |
|      |                                          |          | they replace.                    |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| R6   | The tests flip stored copies only. No    | Low      | Force one copy of the            | Partly built,  | prim_rst_sync_copies,      |
|      | test forces a transient on one           |          | synchronizer for 1 to 200 cycles | next-cycle     | top_upset_leaves           |
|      | synchronizer copy or on a next-cycle     |          | and at the first and last reset  | wires not      |                            |
|      | wire, and the step of VOTE_CORRECTED for |          | cycle. Give the VOTE_CORRECTED   | forced         |                            |
|      | a leaf or restart flip is not given.     |          | step of each flipped register in |                |                            |
|      |                                          |          | the test.                        |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| R7   | The documents gave 13 and 40 leaves and  | Low      | Counts of 25 and 76 leaves and   | Text fixed     | None                       |
|      | an old figure for the hmk_mgmt leaf      |          | the current figures.             |                |                            |
|      | path.                                    |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
