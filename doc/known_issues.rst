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
| K1   | Large build not offered                      | The hierarchical crossbar is built and passes    |
|      |                                              | its unit tests (xbar_hier_*). Of the 32-port     |
|      |                                              | top-level tests, run by make large before the    |
|      |                                              | subswitch output stage was split, large_latency  |
|      |                                              | (13 cycles, limit 14), large_vc0_load (worst VC0 |
|      |                                              | tail 58 cycles, limit 60) and large_hotspot      |
|      |                                              | pass. large_uniform, large_stream,               |
|      |                                              | large_pool_credits and large_escape_hold fail    |
|      |                                              | (K16, K24) and large_vc0_past_bulk has no        |
|      |                                              | verdict. None was rerun after the split.         |
+------+----------------------------------------------+--------------------------------------------------+
| K2   | Large-build subswitch output stage misses    | The grant is now registered and the flit         |
|      | 600 MHz                                      | selected one cycle later (review C8). make synth |
|      |                                              | UNIT=hmk_subswitch LARGE=1 gives -117.4 ps at    |
|      |                                              | the slow corner without placement, against -308  |
|      |                                              | ps before. The worst paths run from the credit   |
|      |                                              | assignment input into the voted credit holders.  |
|      |                                              | This was the second attempt, so the miss is      |
|      |                                              | listed with its best figure. hmk_switch_large    |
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
|      |                                              | large build ties coming low.                     |
+------+----------------------------------------------+--------------------------------------------------+
| K6   | VC0 overtaking behind a dead group link      | VC0 moves back to a re-enabled group link only   |
|      |                                              | after the group's VC0 credits have returned      |
|      |                                              | (fault_vc0_return). A VC0 packet that the peer   |
|      |                                              | received whole on the dead link and still holds  |
|      |                                              | can be overtaken through the substitute link,    |
|      |                                              | when the link failed toward this router only or  |
|      |                                              | the peer's VC0 output stays blocked past the     |
|      |                                              | death decision.                                  |
+------+----------------------------------------------+--------------------------------------------------+
| K7   | Epoch accounting after head loss             | A packet destroyed without a readable head is    |
|      |                                              | not attributed to an epoch. The table-update     |
|      |                                              | procedure in doc/interface.rst now bounds its    |
|      |                                              | wait and names the fault counters it reads when  |
|      |                                              | the wait runs out. No fabric run has tested the  |
|      |                                              | rule, and a double-bit head error during an      |
|      |                                              | update cannot be forced in the fabric bench,     |
|      |                                              | whose routers are one compiled model.            |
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
| K9   | Use cases 2 and 5 not passing                | The fabric bench now runs as one compiled router |
|      |                                              | model. In its cut runs (make fabric              |
|      |                                              | FABRIC_MANIFEST=dv/fabric/ci_tests.txt) the      |
|      |                                              | requirement fabric gives 1.00 (fab_uc2_pairs,    |
|      |                                              | expected, two minimal links carry the whole      |
|      |                                              | load), the mixed fabric 1.46 times the minimal   |
|      |                                              | throughput against 1.5 (fab_uc2_mixed), and      |
|      |                                              | fab_update delivered all 5,098 packets with      |
|      |                                              | matching epoch counters but failed on a bench    |
|      |                                              | fault since fixed, and has not been rerun. No    |
|      |                                              | full-length fabric run has a verdict.            |
+------+----------------------------------------------+--------------------------------------------------+
| K10  | Coverage and formal targets not in CI        | Not written yet.                                 |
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
| K14  | Place and route not run                      | make pnr is not written yet.                     |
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
| K16  | Large-build handoff and uniform throughput   | A handoff of an output VC leaves the output idle |
|      |                                              | five cycles after the output stage split (review |
|      |                                              | C5, the first next-owner proposal failed review  |
|      |                                              | V2 to V4). large_uniform reaches a mean of 0.722 |
|      |                                              | and a lowest output of 0.595 of link rate        |
|      |                                              | against 0.80 (review C4), and large_stream 0.969 |
|      |                                              | flit per cycle within 32-flit packets (make      |
|      |                                              | large).                                          |
+------+----------------------------------------------+--------------------------------------------------+
| K17  | Fabric and 32-port tests outside CI          | The 32-port top bench builds in 26 minutes with  |
|      |                                              | loops kept rolled at -O1, and the fabric bench   |
|      |                                              | in about 6 to 12 minutes for a rebuild, both     |
|      |                                              | measured on a loaded host. Both stay outside CI  |
|      |                                              | (make large, make fabric).                       |
+------+----------------------------------------------+--------------------------------------------------+
| K18  | Free-list double error at the top level      | The design flushes and restarts a port on a      |
|      |                                              | double error in a live free-list word            |
|      |                                              | (inbuf_free_double). top_upset_free_double now   |
|      |                                              | fills the free list first and flips a live word. |
|      |                                              | It fails on its own set-up, because the bench    |
|      |                                              | fills the free list to 94 live words and needs   |
|      |                                              | 121.                                             |
+------+----------------------------------------------+--------------------------------------------------+
| K19  | Spurious credit refund in the large build    | A flit granted without a credit while its port   |
|      |                                              | is dead, and arriving after the port is live     |
|      |                                              | again, makes hmk_outq refund a credit that was   |
|      |                                              | never drawn. The fix needs a paid bit on         |
|      |                                              | hmk_xbar_if, and it is not built. The small      |
|      |                                              | build has the same race for one cycle.           |
+------+----------------------------------------------+--------------------------------------------------+
| K20  | hmk_table over the split size                | hmk_mgmt is split into four units. hmk_table     |
|      |                                              | holds 635 lines of logic and is not split.       |
+------+----------------------------------------------+--------------------------------------------------+
| K22  | VC0 wait and loss at a dead group port       | In the group death tests a VC0 tail took up to   |
|      |                                              | 1,906 cycles after the mask, and up to seven     |
|      |                                              | packets routed toward the dead group port were   |
|      |                                              | lost with no counter (top_group_death). Review   |
|      |                                              | F4 gives the likely cause (the 16 cycles between |
|      |                                              | the death decision and the mask) and its fix,    |
|      |                                              | which is not built.                              |
+------+----------------------------------------------+--------------------------------------------------+
| K23  | Open findings of the containment review      | G1 to G4, H1, H2, H4, V2 to V4, W1 and W3 of     |
|      |                                              | doc/design_review.rst are open, and the write of |
|      |                                              | review F3 is not built (K8). H1 (an upset in a   |
|      |                                              | reset synchronizer resets the router) and G1 to  |
|      |                                              | G4 (VC0 order across a link group when a port    |
|      |                                              | leaves up without its own death) are the         |
|      |                                              | largest.                                         |
+------+----------------------------------------------+--------------------------------------------------+
| K24  | Large-build pool credits and escape hold     | large_pool_credits fills a stalled port to 509   |
|      |                                              | of 512 flits, because 3 pool credits stay with   |
|      |                                              | the VC0 assigner. large_escape_hold does not     |
|      |                                              | send the escape packet while the packet ahead in |
|      |                                              | its input VC is stopped (make large, both before |
|      |                                              | the output stage split).                         |
+------+----------------------------------------------+--------------------------------------------------+
| K25  | IRQ FLUSH after a cut-through flush          | A flush that only closes packets whose heads had |
|      |                                              | already left sets no FLUSH cause, because FLUSH  |
|      |                                              | is raised only for packets counted in IN_FLUSH.  |
+------+----------------------------------------------+--------------------------------------------------+
