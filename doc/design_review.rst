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
|      | of A below zero.                             |          | side lost its state.               | passes. link_retrain_held fails, |
|      |                                              |          |                                    | because its 400-cycle cut now    |
|      |                                              |          |                                    | ends in a death and a lost-state |
|      |                                              |          |                                    | bring-up, and the test still     |
|      |                                              |          |                                    | expects kept state.              |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R2   | A sends a single-flit packet as word 37 and  | High     | An INIT carries the expected       | Not yet tested with a drop       |
|      | the link drops. A cannot tell whether B took |          | sequence number, and a side that   | shorter than the death time.     |
|      | it, so restarting both sides at sequence 0   |          | kept its state resumes from the    | link_drop_word_lost and          |
|      | either loses the packet uncounted or         |          | number its peer expects. Replays   | link_drop_ack_lost cut the link  |
|      | delivers it twice.                           |          | are discarded and counted only     | for 400 cycles and fail against  |
|      |                                              |          | when state was lost, which         | the discard-on-death rule until  |
|      |                                              |          | includes a link death.             | they are shortened. A drop       |
|      |                                              |          |                                    | longer than the death time is    |
|      |                                              |          |                                    | not yet tested.                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R3   | B restarts while A expects sequence 0. The   | High     | A good INIT while up retrains the  | link_restart_seq0,               |
|      | INIT of B passes the check of A and is taken |          | link once the peer has been seen   | link_init_ack_lost and           |
|      | for a heartbeat, so A never retrains and the |          | up. Each side answers INITs until  | link_stale_ack pass. Murphi      |
|      | port is never masked. A lost final INIT_ACK  |          | it accepts the first data word of  | message model (make model).      |
|      | hangs bring-up the same way.                 |          | its peer. The Murphi message model |                                  |
|      |                                              |          | covers bring-up.                   |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R4   | A flipped bit in a VC head pointer reads a   | High     | Buffer and crossbar control state  | prim_regs, inbuf_ecc_single,     |
|      | slot of another VC that holds a valid        |          | corrects itself, voted or SEC-DED  | inbuf_ecc_double and outq_check  |
|      | codeword. The packet leaves with a foreign   |          | coded and written back. The        | pass at unit level. Forced       |
|      | flit and a slot is later owned twice, and    |          | crossbar codeword carries the flit | upsets in control registers      |
|      | nothing is detected. The fresh-slot counter, |          | index, which the output checks.    | under router traffic are not yet |
|      | free-list pointers, subswitch pointers,      |          |                                    | tested. hmk_tmr_reg keeps its    |
|      | crossbar valid bits and credit mirrors fail  |          |                                    | three copies through synthesis   |
|      | alike.                                       |          |                                    | (checked with make synth).       |
|      |                                              |          |                                    |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R5   | Link 3 dies while it is the VC0 port for     | High     | Link groups. A VC0 or escape port  | route_link_group passes at unit  |
|      | destination D, and link 4 to the same        |          | that is not live is replaced by    | level. top_link_death is written |
|      | neighbor is alive. Every VC0 packet for D    |          | the lowest live port of its group, | but does not yet run to a        |
|      | waits 2,048 cycles and blocks the VC0 queue  |          | and a group with no live port      | verdict.                         |
|      | of its input.                                |          | drops the packet at routing.       |                                  |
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
| R7   | With the subswitch credit freed only at the  | High     | A one-flit output register per     | Not yet tested, because the      |
|      | column grant and returned over a registered  |          | subswitch output. The slot is      | large build is not built yet.    |
|      | wire, the credit loop takes 5 to 7 cycles.   |          | freed when its flit wins the       | Planned: single-VC stream        |
|      | With 4 credits one VC streams at 57 to 80%   |          | subswitch output stage, and the    | through each subswitch, rate     |
|      | of line rate.                                |          | subswitch arbitrates from the row  | printed.                         |
|      |                                              |          | bus register when its buffer is    |                                  |
|      |                                              |          | empty.                             |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R8   | Packet A on input 3, VC2, waits in a         | High     | A packet given VC1 from input VC2  | Not yet tested, because the      |
|      | subswitch buffer for a downstream credit.    |          | or VC3 does not enter a subswitch  | large build is not built yet.    |
|      | Packet B behind it on the same input VC is   |          | buffer that still holds flits of   | Planned: two-router fabric with  |
|      | given the escape VC and enters the same      |          | the previous packet of its input   | saturated bulk and forced        |
|      | buffer. The escape VC now waits on an        |          | VC.                                | escape, and a check of the rule. |
|      | adaptive channel, and a two-router cycle     |          |                                    |                                  |
|      | deadlocks until the timeout fires.           |          |                                    |                                  |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R9   | The flight computer sends VC0 requests       | High     | Path packets are exempt from the   | route_hold passes at unit level  |
|      | through an edge port. After the flip its own |          | VC0 ingress hold, and the flight   | (path heads pass the hold). The  |
|      | requests carry the new epoch and are held,   |          | computer uses them during updates. | in-band update run is not yet    |
|      | so it can never clear the hold.              |          |                                    | tested.                          |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R10  | Resident counts read router by router miss a | High     | Per-epoch counters that only grow, | Not yet tested. Needs a fabric   |
|      | VC0 packet that moves from router 2 to       |          | of packets stamped and packets     | run of a table update under VC0  |
|      | router 1 between the reads. The hold is      |          | that left the fabric. The hold is  | traffic.                         |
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
| R12  | Table read plus SEC-DED correction takes     | High     | Correction kept off the common     | top_latency measured 8 cycles    |
|      | about 1.9 ns, and correction plus head       |          | path. Data is used as read, the    | or 9 idle on the small build.    |
|      | rewrite plus CRC at the transmitter about    |          | syndrome is computed in parallel,  | hmk_outq meets 600 MHz before    |
|      | 2.4 ns. Splitting them uses up the 9 cycles  |          | and a non-zero syndrome cancels    | placement (make synth). The      |
|      | of the small build.                          |          | and repeats the step.              | switch allocation stage does not |
|      |                                              |          |                                    | yet (known issues). The large    |
|      |                                              |          |                                    | build is not built yet.          |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R13  | With 8-flit packets eight ports need one     | Medium   | Two banks per copy, split by the   | table_clone passes (clone walk   |
|      | lookup every cycle, which leaves no cycle    |          | low destination bit. Maintenance   | of 256 rows in 767 cycles under  |
|      | for the scrubber, management writes or the   |          | uses an idle bank and forces a     | lookup load, lookup rates        |
|      | 8,192-cycle clone walk.                      |          | cycle only after a wait.           | printed).                        |
+------+----------------------------------------------+----------+------------------------------------+----------------------------------+
| R14  | The fabric first stated for use case 2, four | High     | The fabric test keeps four fully   | Not yet tested. Needs the        |
|      | routers with two links per pair, leaves one  |          | connected small-build routers and  | four-router fabric run.          |
|      | endpoint per router, so no permutation can   |          | the 1.5x target, with two links on |                                  |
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
| S2   | In a large-build subswitch a bulk flit   | High     | A separate VC0 output register   | Not built yet  | Not yet tested.            |
|      | waits in the output register for a       |          | per subswitch output, which the  |                |                            |
|      | downstream credit, and a VC0 flit of the |          | column stage serves first.       |                |                            |
|      | same subswitch output waits behind it    |          |                                  |                |                            |
|      | past the 60-cycle bound.                 |          |                                  |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
| S3   | Four subswitches that feed one output    | High     | hmk_outq owns the shared pool    | Not built yet  | Not yet tested.            |
|      | each see room in the shared pool and     |          | and assigns each pool credit to  |                |                            |
|      | spend the same last pool credit, which   |          | one subswitch before it can be   |                |                            |
|      | overfills the downstream buffer.         |          | spent.                           |                |                            |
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
| S6   | A group link that carries VC0 dies and   | High     | A dead link discards its replay  | Death discard  | link_death_drop and        |
|      | VC0 moves to another link of the group.  |          | buffer and never replays after   | built, move    | link_death_one_way pass    |
|      | When the first link recovers, VC0 moves  |          | recovery. VC0 moves back to a    | back not built | (death discards the replay |
|      | back while earlier packets still wait on |          | re-enabled link only once the    |                | buffer). The move back is  |
|      | the second link, or the recovered link   |          | link carrying it has no VC0 flit |                | not yet tested.            |
|      | replays old words, and VC0 arrives out   |          | outstanding. Older VC0 packets   |                |                            |
|      | of order.                                |          | still queued in the neighbor     |                |                            |
|      |                                          |          | behind the dead link remain an   |                |                            |
|      |                                          |          | open case.                       |                |                            |
+------+------------------------------------------+----------+----------------------------------+----------------+----------------------------+
