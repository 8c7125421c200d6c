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
the plan was written. The faults, their fixes and the tests that cover them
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
|      | it, so restarting both sides at sequence 0   |          | kept its state resumes from the    | ACKs lost, exactly once) is in   |
|      | either loses the packet uncounted or         |          | number its peer expects. Replays   | the suite. Drops longer than the |
|      | delivers it twice.                           |          | are discarded and counted only     | death time are covered by the    |
|      |                                              |          | when state was lost, which         | death tests, which fail on the   |
|      |                                              |          | includes a link death.             | over-count of known issue K8.    |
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
|      | free-list pointers, subswitch pointers,      |          |                                    | top_upset_table, top_upset_xbar  |
|      | crossbar valid bits and credit mirrors fail  |          |                                    | and top_upset_voted are in the   |
|      | alike.                                       |          |                                    | suite, and top_upset_free_double |
|      |                                              |          |                                    | and top_upset_voted_other fail   |
|      |                                              |          |                                    | (known issues K12 and K18).      |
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
|      | With 4 credits one VC streams at 57 to 80%   |          | subswitch output stage, and the    | sixteen subswitches).            |
|      | of line rate.                                |          | subswitch arbitrates from the row  | large_stream is written and not  |
|      |                                              |          | bus register when its buffer is    | yet run (make large).            |
|      |                                              |          | empty.                             |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R8   | Packet A on input 3, VC2, waits in a         | High     | A packet given VC1 from input VC2  | xbar_hier_escape passes at unit  |
|      | subswitch buffer for a downstream credit.    |          | or VC3 does not enter a subswitch  | level. The rule was replaced by  |
|      | Packet B behind it on the same input VC is   |          | buffer that still holds flits of   | buffer claims (C1).              |
|      | given the escape VC and enters the same      |          | the previous packet of its input   | large_escape_hold is written and |
|      | buffer. The escape VC now waits on an        |          | VC.                                | not yet run.                     |
|      | adaptive channel, and a two-router cycle     |          |                                    |                                  |
|      | deadlocks until the timeout fires.           |          |                                    |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R9   | The flight computer sends VC0 requests       | High     | Path packets are exempt from the   | route_hold passes at unit level. |
|      | through an edge port. After the flip its own |          | VC0 ingress hold, and the flight   | The in-band update run of the    |
|      | requests carry the new epoch and are held,   |          | computer uses them during updates. | fabric (fab_update, make fabric) |
|      | so it can never clear the hold.              |          |                                    | is written and has not yet run   |
|      |                                              |          |                                    | to a verdict.                    |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R10  | Resident counts read router by router miss a | High     | Per-epoch counters that only grow, | fab_update (make fabric) is      |
|      | VC0 packet that moves from router 2 to       |          | of packets stamped and packets     | written and has not yet run to a |
|      | router 1 between the reads. The hold is      |          | that left the fabric. The hold is  | verdict.                         |
|      | cleared early and a packet of the new epoch  |          | cleared when the fabric sums       |                                  |
|      | overtakes it.                                |          | match.                             |                                  |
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
| R14  | The fabric first stated for use case 2, four | High     | The fabric test keeps four fully   | fab_uc2_mixed and fab_uc2_pairs  |
|      | routers with two links per pair, leaves one  |          | connected small-build routers and  | (make fabric) are written and    |
|      | endpoint per router, so no permutation can   |          | the 1.5x target, with two links on | have not yet run to a verdict.   |
|      | gain over minimal routing.                   |          | two pairs, one on the other four   |                                  |
|      |                                              |          | and three endpoints per router.    |                                  |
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
|      | packet counted where it was cut and      |          | exit is counted once, where its  |                | are never cleared). The    |
|      | again where its error end mark leaves is |          | last remaining part ends. Losses |                | balance over a fabric is   |
|      | counted twice. The hold is then never    |          | with no readable head stay       |                | not yet tested.            |
|      | cleared, or cleared early.               |          | unattributed, a known            |                |                            |
|      |                                          |          | limitation.                      |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S5   | A VC0 packet held at ingress during an   | High     | The packet timer does not run    | Fixed in the   | fault_timeout (no          |
|      | update reaches the packet timeout and is |          | under the hold, and update       | specification  | truncation under the hold) |
|      | truncated. A held request of the flight  |          | requests may travel on VC1 along |                | and route_hold pass at     |
|      | computer also blocks its own later       |          | escape paths.                    |                | unit level. The            |
|      | requests queued behind it.               |          |                                  |                | router-level update is not |
|      |                                          |          |                                  |                | yet tested.                |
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
|      | shares subswitch buffer 1 with other VC1 |          | falling bulk heads included,     |                | large_escape_hold is       |
|      | traffic of its input. A falling bulk     |          | uses the buffer of its own input |                | written and not yet run    |
|      | head waits behind a VC1 arrival in the   |          | VC and is requested only when    |                | (make large).              |
|      | same buffer, so three routers in a ring  |          | that buffer is empty, holds all  |                |                            |
|      | each wait on the next and the escape     |          | 4 credits and is not claimed.    |                |                            |
|      | network deadlocks. Two heads of one      |          | One claim per buffer and port is |                |                            |
|      | input can also both see buffer 1 empty   |          | granted per cycle, and           |                |                            |
|      | in one cycle, be granted by two          |          | same-cycle grants are counted.   |                |                            |
|      | allocators and interleave in one FIFO.   |          |                                  |                |                            |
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
| C4   | Uniform random bulk traffic on the large | High     | None yet. Order within a bulk VC | Open           | large_uniform is written   |
|      | build saturates at about 69% of link     |          | is a FIFO, so the proposed       |                | and not yet run (make      |
|      | rate in a packet-level model, because    |          | look-past allocation does not    |                | large). Listed as a known  |
|      | heads wait for output VCs and block the  |          | fit the input buffer.            |                | issue.                     |
|      | packets behind them.                     |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C5   | In the large build an output VC passed   | Medium   | Planned: the next-owner slot of  | Open           | large_hotspot is written   |
|      | from one packet to the next leaves its   |          | the small build, with credits    |                | and not yet run. Listed as |
|      | output idle for four cycles. The 31-to-1 |          | assigned to the next owner's     |                | a known issue.             |
|      | VC0 hot spot then runs at 67% with       |          | holder before the tail leaves.   |                |                            |
|      | 8-flit packets.                          |          |                                  |                |                            |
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
| C8   | The large-build subswitch output stage   | Medium   | Planned: register the grant and  | Open           | make synth                 |
|      | chains the credit and room checks, the   |          | select the data in the next      |                | UNIT=hmk_subswitch LARGE=1 |
|      | VC0 tier, a 32-requester age arbiter,    |          | cycle, which takes the idle VC0  |                | gives -308 ps. Listed as a |
|      | the grant fan-out and a 32:1 select,     |          | head to 13 of 14 cycles.         |                | known issue.               |
|      | about twice the clock period.            |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| C9   | The registered credit flag ignores a     | Low      | The flag counts every spend of   | Built          | outq_pool passes. The      |
|      | spend on another VC against the shared   |          | the cycle against the pool.      |                | voted counters are not yet |
|      | pool. Input-side subswitch credit        |          | Counters and claims are voted.   |                | tested by forced upsets.   |
|      | counters and buffer claims were left out |          | The plan states that a column    |                |                            |
|      | of the voted list. A column wire stage   |          | wire stage needs four output     |                |                            |
|      | would lengthen the column grant loop.    |          | register slots.                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
