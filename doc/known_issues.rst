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
|      |                                              | against it is open.                              |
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
| K6   | VC0 order behind a group link, two routers   | The receiving router now holds table-addressed   |
|      |                                              | VC0 from the other links of the group until the  |
|      |                                              | VC0 flits it held on a link that left up have    |
|      |                                              | left (fault_inflow, top_group_oneway). The order |
|      |                                              | guarantee needs the peer to apply the same rules |
|      |                                              | and the peer INIT to arrive before its first     |
|      |                                              | moved packet is routed, which is argued from the |
|      |                                              | stage counts and not measured. No fabric run     |
|      |                                              | with a link group has checked it. A held head    |
|      |                                              | has no running timer, so the hold can last as    |
|      |                                              | long as the old VC0 packets of the failed link   |
|      |                                              | take to leave, each within its own packet        |
|      |                                              | timeout.                                         |
+------+----------------------------------------------+--------------------------------------------------+
| K7   | Epoch accounting after head loss             | A packet destroyed without a readable head is    |
|      |                                              | not attributed to an epoch. The table-update     |
|      |                                              | procedure in doc/interface.rst now bounds its    |
|      |                                              | wait and names the fault counters it reads when  |
|      |                                              | the wait runs out. No fabric run has tested the  |
|      |                                              | rule. A double-bit head error during an update   |
|      |                                              | needs a force inside the compiled router model,  |
|      |                                              | which a bound bench module can reach (as the     |
|      |                                              | epoch preset of fab_update_wrap does), but no    |
|      |                                              | such test is written.                            |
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
|      |                                              | number, is counted on both sides (review F1b).   |
+------+----------------------------------------------+--------------------------------------------------+
| K9   | Use cases 2 and 5 at full length             | The fabric bench runs as one compiled router     |
|      |                                              | model. In its cut runs (make fabric              |
|      |                                              | FABRIC_MANIFEST=dv/fabric/ci_tests.txt) the      |
|      |                                              | mixed fabric gives 1.67 times the minimal        |
|      |                                              | throughput (fab_uc2_mixed), and fab_update and   |
|      |                                              | fab_update_wrap pass. The requirement fabric     |
|      |                                              | gives 1.00 (fab_uc2_pairs, expected, two minimal |
|      |                                              | links carry the whole load). No full-length run  |
|      |                                              | (dv/fabric/tests.txt) has a verdict yet.         |
+------+----------------------------------------------+--------------------------------------------------+
| K10  | Coverage of the top level, formal gaps       | make coverage measures the unit testbenches only |
|      |                                              | (99.3% of lines and 97.7% of branches), because  |
|      |                                              | the coverage builds of the top-level benches do  |
|      |                                              | not fit the CI budget. hmk_router and hmk_link   |
|      |                                              | are therefore excluded, and the event cover      |
|      |                                              | points bound in the top-level benches are not    |
|      |                                              | counted. make formal runs in CI, but the SEC-DED |
|      |                                              | proof at the flit width was undecided within 400 |
|      |                                              | s and is proved at 9 and 11 bits only, the VC    |
|      |                                              | allocator proof is bounded at 12 cycles and the  |
|      |                                              | credit assigner proof at 15, and                 |
|      |                                              | hmk_link_replay, hmk_tmr_reg and hmk_ecc_reg     |
|      |                                              | have no proof.                                   |
+------+----------------------------------------------+--------------------------------------------------+
| K12  | Uncoded staging data and uncounted           | The link, output-queue and small-build switch    |
|      | large-build repairs                          | state is voted and its repairs are counted in    |
|      |                                              | VOTE_CORRECTED (link_upset_voted, outq_upset,    |
|      |                                              | switch_upset, mgmt_repair,                       |
|      |                                              | top_upset_voted_other). The flit data in the     |
|      |                                              | output staging FIFO stays uncoded between the    |
|      |                                              | output check and the link CRC (review H2). The   |
|      |                                              | large build does not count its switch repairs.   |
|      |                                              | The link's receive and transmit valid registers  |
|      |                                              | are not voted, and an upset in them loses or     |
|      |                                              | repeats one word, which the peer's check finds.  |
+------+----------------------------------------------+--------------------------------------------------+
| K13  | In-band engine serves one request at a time  | The bring-up time this gives is stated in        |
|      |                                              | doc/interface.rst as a sum over the routers of   |
|      |                                              | requests times round trip. The cut mixed-fabric  |
|      |                                              | run brought up four routers with 632 requests in |
|      |                                              | 4,618 cycles (fab_uc2_mixed). The engine         |
|      |                                              | interval alone is not measured.                  |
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
| K17  | Fabric and 32-port tests outside CI          | The 32-port top bench builds in 26 minutes with  |
|      |                                              | loops kept rolled at -O1, measured on a loaded   |
|      |                                              | host. The fabric bench now builds with one make  |
|      |                                              | job, because two jobs raced on the router model, |
|      |                                              | and its clean build time with one job is not     |
|      |                                              | measured. Both stay outside CI (make large, make |
|      |                                              | fabric).                                         |
+------+----------------------------------------------+--------------------------------------------------+
| K18  | Free-list double error at the top level      | The design flushes and restarts a port on a      |
|      |                                              | double error in a live free-list word            |
|      |                                              | (inbuf_free_double). top_upset_free_double holds |
|      |                                              | 30 packets in port 1 behind a stopped target to  |
|      |                                              | fill the free list, which then holds 178 words   |
|      |                                              | (121 needed). The flip flushes the port and      |
|      |                                              | FLUSH is raised, but IN_FLUSH plus IN_LINK_CLOSE |
|      |                                              | reads 21 while the bench counts 22 to 25 heads   |
|      |                                              | held at the flush. Whether the missing packet is |
|      |                                              | a count the design owes or a head the bench      |
|      |                                              | places too early is not yet known.               |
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
| K22  | Timer truncation expected at a dead output   | A packet committed to a dropping output now      |
|      |                                              | drains at once and its rest is dropped there     |
|      |                                              | (review F4), so the held VC1 packet of           |
|      |                                              | top_death_escape is closed by the peer within    |
|      |                                              | cycles of the death, and IN_TRUNCATION of its    |
|      |                                              | input stays 0. The test and its test plan row    |
|      |                                              | still expect the input timer to cut it after     |
|      |                                              | 2,048 cycles, and use case 3 words the bound the |
|      |                                              | same way. The losses that this item listed       |
|      |                                              | before are counted now: in top_group_death 7     |
|      |                                              | packets toward the dead port are lost and 7      |
|      |                                              | counted in DROP_NO_PORT, and the worst VC0 tail  |
|      |                                              | after the mask is 71 cycles (291 in              |
|      |                                              | top_group_vc0_order, against 1,906 and 2,030     |
|      |                                              | before).                                         |
+------+----------------------------------------------+--------------------------------------------------+
| K23  | Open findings of the containment review      | H2 (flit data uncoded in the output staging      |
|      |                                              | FIFO), H4 (large-build groups not forced) and    |
|      |                                              | the write of review F3 are open in               |
|      |                                              | doc/design_review.rst.                           |
+------+----------------------------------------------+--------------------------------------------------+
| K27  | Dropping-output edge cases                   | A flit granted without a credit in the last      |
|      |                                              | cycle a port drops, and arriving once it is live |
|      |                                              | again, is sent without a mirror check if it      |
|      |                                              | starts a packet, which the paid bit of K19 would |
|      |                                              | close. A port cleared in PORT_ENABLE while its   |
|      |                                              | link is down is not a dropping output, so        |
|      |                                              | packets committed to it wait for the link.       |
|      |                                              | DROP_NO_PORT takes one event per cycle and keeps |
|      |                                              | up to 15 more per port, beyond which counts are  |
|      |                                              | lost. None of these is tested.                   |
+------+----------------------------------------------+--------------------------------------------------+
| K28  | Open findings of the last review             | Review X1 to X12 of doc/design_review.rst are    |
|      |                                              | open. The largest are X1 (the receiver hold of a |
|      |                                              | group never ends when the failed link stays      |
|      |                                              | dead, so VC0 through the rest of the group       |
|      |                                              | stops), X2 (a port restart at the sender can     |
|      |                                              | reorder VC0 at the peer) and X3 (a retrain that  |
|      |                                              | keeps state drops flits of a packet in progress  |
|      |                                              | uncounted).                                      |
+------+----------------------------------------------+--------------------------------------------------+
| K29  | Short two-way cut and group enable fail at   | top_drop_exactly_once cuts both directions of a  |
|      | the top level                                | link for 200 cycles, less than the death time,   |
|      |                                              | and the link must recover by replay. It now ends |
|      |                                              | in a retrain that loses state, and 229 packets   |
|      |                                              | are cut at the endpoint. The test passed before  |
|      |                                              | the replay-window counting rule, the voted link  |
|      |                                              | receive state and the dropping output were       |
|      |                                              | merged, and the change that causes it is not     |
|      |                                              | traced. Review X3 (a retrain makes the port a    |
|      |                                              | dropping output) is one candidate.               |
|      |                                              | top_group_enable fails: after a PORT_ENABLE      |
|      |                                              | change VC0 of its row never moves to the second  |
|      |                                              | link, and 13 VC0 packets leave before older      |
|      |                                              | packets of their flow have left the neighbour,   |
|      |                                              | so the rule of review G1 is not met. Both are    |
|      |                                              | listed in dv/known_issues.txt.                   |
+------+----------------------------------------------+--------------------------------------------------+
