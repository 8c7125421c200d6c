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
| K1   | Large build not offered                      | The hierarchical crossbar is built               |
|      |                                              | (hmk_switch_large, hmk_xbar_hier, sixteen        |
|      |                                              | hmk_subswitch, 32 hmk_column and 32              |
|      |                                              | hmk_credit_assign) and passes its own unit tests |
|      |                                              | (xbar_hier_*). Of the large-build top-level      |
|      |                                              | tests only large_latency has run (13 cycles      |
|      |                                              | worst over 248 port pairs, limit 14, from a      |
|      |                                              | manual build). The others have not run to a      |
|      |                                              | verdict, see K17.                                |
+------+----------------------------------------------+--------------------------------------------------+
| K2   | Large-build subswitch output stage misses    | Slack -308 ps at the slow corner before          |
|      | 600 MHz                                      | placement (make synth UNIT=hmk_subswitch         |
|      |                                              | LARGE=1). The planned fix registers the grant    |
|      |                                              | and selects the data one cycle later (review     |
|      |                                              | C8). hmk_column (+507 ps) and hmk_credit_assign  |
|      |                                              | (+672 ps) meet the clock, hmk_switch_large and   |
|      |                                              | the whole hmk_xbar_hier were not synthesized.    |
+------+----------------------------------------------+--------------------------------------------------+
| K3   | hmk_switch misses 600 MHz                    | Post-synthesis slack -573.9 ps at the slow       |
|      |                                              | corner without placement (make synth             |
|      |                                              | UNIT=hmk_switch), against -1,121 ps before       |
|      |                                              | allocation was split over cycles 5 and 6. The    |
|      |                                              | worst paths run from the live-port input through |
|      |                                              | VC allocation into the route acknowledgement and |
|      |                                              | the allocation records, in cycle 5. hmk_outq     |
|      |                                              | meets 600 MHz with +245 ps (make synth           |
|      |                                              | UNIT=hmk_outq).                                  |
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
| K7   | Epoch accounting after head loss             | A packet destroyed without a readable head       |
|      |                                              | (double error in a head, packets behind the      |
|      |                                              | front in a flushed buffer, a discarded replay    |
|      |                                              | buffer) is not attributed to an epoch. The       |
|      |                                              | interface does not yet state the bound on the    |
|      |                                              | wait of the update procedure or how the fault    |
|      |                                              | counters are read when it runs out.              |
+------+----------------------------------------------+--------------------------------------------------+
| K8   | Truncation over-count after a link death     | The dead side counts every packet in its replay  |
|      |                                              | buffer as truncated, including packets the peer  |
|      |                                              | had already received. top_group_death,           |
|      |                                              | top_group_vc0_order and top_peer_restart fail on |
|      |                                              | it. A count resolved by the peer's expected      |
|      |                                              | number at the retrain is not in this release,    |
|      |                                              | and the register LINK_REPLAY_UNKNOWN reads 0.    |
+------+----------------------------------------------+--------------------------------------------------+
| K9   | Use cases 2 and 5 not passing                | The fabric testbench (dv/fabric, make fabric) is |
|      |                                              | written, but its tests have not run to a verdict |
|      |                                              | on the committed bench. Use case 4 runs at the   |
|      |                                              | top level (top_upset_*), except forced upsets in |
|      |                                              | the route, table, timer and management groups,   |
|      |                                              | which are tested at unit level only.             |
+------+----------------------------------------------+--------------------------------------------------+
| K10  | Coverage and formal targets not in CI        | Not written yet.                                 |
+------+----------------------------------------------+--------------------------------------------------+
| K12  | Unprotected output and link state            | The output fix register, the staging FIFO and    |
|      |                                              | VC0 lane pointers, the spend and refund pulses   |
|      |                                              | and the pool shares of hmk_outq are plain flops, |
|      |                                              | and so are the decoded receive results of        |
|      |                                              | hmk_link. Repaired copies in hmk_outq,           |
|      |                                              | hmk_switch and hmk_link are not counted          |
|      |                                              | (top_upset_voted_other fails).                   |
+------+----------------------------------------------+--------------------------------------------------+
| K13  | In-band engine serves one request at a time  | Port 0 stops taking flits until the response to  |
|      |                                              | the current request has left. The bring-up time  |
|      |                                              | of a fabric is not yet stated in the             |
|      |                                              | specification, because the fabric runs have not  |
|      |                                              | completed.                                       |
+------+----------------------------------------------+--------------------------------------------------+
| K14  | Place and route not run                      | make pnr is not written yet.                     |
+------+----------------------------------------------+--------------------------------------------------+
| K15  | Output VC handoff at the top level           | The next-owner slot gives back-to-back packets   |
|      |                                              | from different inputs on one output VC with no   |
|      |                                              | idle cycle at unit level (switch_handoff,        |
|      |                                              | utilization 1.000). At the top level, seven      |
|      |                                              | inputs sending VC0 to one output keep it busy    |
|      |                                              | only 82.5% of the time (top_hotspot), down from  |
|      |                                              | 0.902 before the change, and the VC0 tail at 85% |
|      |                                              | load grows over the run. The cause is not found. |
+------+----------------------------------------------+--------------------------------------------------+
| K16  | Large-build handoff and uniform throughput   | An output VC passed between packets leaves its   |
|      |                                              | output idle for four cycles in the large build   |
|      |                                              | (review C5), and uniform random bulk traffic is  |
|      |                                              | expected to stay below 80% of link rate (review  |
|      |                                              | C4). Neither is measured.                        |
+------+----------------------------------------------+--------------------------------------------------+
| K17  | Fabric and 32-port tests outside CI          | The four-router fabric bench and the 32-port     |
|      |                                              | top-level bench take longer to build than the CI |
|      |                                              | budget (41 minutes and over 40 minutes here      |
|      |                                              | under load), so they run by make fabric and make |
|      |                                              | large only, and they are not run to a verdict    |
|      |                                              | yet.                                             |
+------+----------------------------------------------+--------------------------------------------------+
| K18  | Free-list double error at the top level      | top_upset_free_double expects a flush and a port |
|      |                                              | restart after double errors in free-list words.  |
|      |                                              | It fails. The flipped words may be free-list     |
|      |                                              | entries that are not in use, in which case the   |
|      |                                              | stimulus and not the design is at fault. Not     |
|      |                                              | resolved.                                        |
+------+----------------------------------------------+--------------------------------------------------+
| K19  | Spurious credit refund in the large build    | A flit granted without a credit while its port   |
|      |                                              | is dead, and arriving after the port is live     |
|      |                                              | again, makes hmk_outq refund a credit that was   |
|      |                                              | never drawn.                                     |
+------+----------------------------------------------+--------------------------------------------------+
| K20  | hmk_mgmt over the split size                 | hmk_mgmt.sv holds about 850 lines and should be  |
|      |                                              | split.                                           |
+------+----------------------------------------------+--------------------------------------------------+
| K21  | Escape-VC death case not set up              | top_death_escape fails because on its seed no    |
|      |                                              | VC1 packet is open on the port when its link     |
|      |                                              | dies, so the case of a link dying mid-packet on  |
|      |                                              | the escape VC is not yet reached at the top      |
|      |                                              | level.                                           |
+------+----------------------------------------------+--------------------------------------------------+
| K22  | VC0 wait after a group link dies             | In top_group_vc0_order a VC0 tail took up to     |
|      |                                              | 1,906 cycles after the port was masked, although |
|      |                                              | VC0 moved to the other link of the group. The    |
|      |                                              | cause is not traced.                             |
+------+----------------------------------------------+--------------------------------------------------+
