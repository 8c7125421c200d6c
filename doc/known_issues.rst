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
|      |                                              | own, +25.6 ps at the slow corner before          |
|      |                                              | placement (make synth UNIT=hmk_switch, 67,764    |
|      |                                              | cells). The whole 8-port router does not. make   |
|      |                                              | synth UNIT=hmk_router SYNTH_HIERARCHICAL=1 gives |
|      |                                              | -1216.3 ps worst slack and 42,565 failing        |
|      |                                              | endpoints, with 815,097 cells and 95,827 flops   |
|      |                                              | in the flattened netlist, with no path left out. |
|      |                                              | The worst paths run in one cycle from the voted  |
|      |                                              | state of a VC allocator through the switch       |
|      |                                              | output stage and the pop to the pointer RAM      |
|      |                                              | write of an input buffer (-1216.3 ps), to the    |
|      |                                              | staging state of an input buffer (-955.3 ps), to |
|      |                                              | the management counters (-894.6 ps) and to the   |
|      |                                              | VC0 state of hmk_fault (-882.6 ps). In that      |
|      |                                              | netlist the switch output stage alone brings the |
|      |                                              | pop to the input buffers 1.96 ns after the       |
|      |                                              | clock. No path from a reset pin, a reset         |
|      |                                              | synchronizer or leaf, or a restart flop fails,   |
|      |                                              | and the worst of them has +297.6 ps. The link    |
|      |                                              | and the input buffer take the restart and the    |
|      |                                              | core reset one cycle ahead and clear their       |
|      |                                              | outputs at the register input. The unit runs     |
|      |                                              | give each port a fifth of the period and do not  |
|      |                                              | see such paths. This was the second attempt at   |
|      |                                              | the switch pipeline, so the miss stands with     |
|      |                                              | these best figures. The slack of every stage is  |
|      |                                              | tabled in doc/architecture.rst. The 32-port      |
|      |                                              | router is listed in K45.                         |
+------+----------------------------------------------+--------------------------------------------------+
| K4   | hmk_inbuf misses 600 MHz on its own          | Fixed. The buffer registers the restart and its  |
|      |                                              | clear from the next restart that                 |
|      |                                              | hmk_port_ctrl_if carries, so the restart         |
|      |                                              | input reaches no output. make synth              |
|      |                                              | UNIT=hmk_inbuf gives a worst setup slack of      |
|      |                                              | +221.2 ps (22,591 cells, 2,754 flops) from a     |
|      |                                              | staging register to the events outputs, with a   |
|      |                                              | fifth of the period at each port.                |
+------+----------------------------------------------+--------------------------------------------------+
| K5   | Large-build part of the switch pipeline not  | The small build runs the staged switch of        |
|      | built                                        | doc/architecture.rst and its idle VC0 head takes |
|      |                                              | 8 cycles pin to pin (top_latency, limit 9). The  |
|      |                                              | large build keeps its previous stages. Its early |
|      |                                              | lookup, registered VA grant, registered column   |
|      |                                              | release (review W3), request spacing (W4) and    |
|      |                                              | subswitch assignment register are planned and    |
|      |                                              | not built. The two idle cycles per VC0 handoff   |
|      |                                              | that the assignment register brings (W5) are not |
|      |                                              | measured. doc/interface.rst allows at most two   |
|      |                                              | idle cycles per VC0 handoff in the large build   |
|      |                                              | as it is built, and no test of the 32-port       |
|      |                                              | router counts its handoffs: xbar_hier_handoff    |
|      |                                              | counts them in the crossbar unit alone (at most  |
|      |                                              | 1 in 94), where every next owner's head already  |
|      |                                              | waits at its subswitch.                          |
+------+----------------------------------------------+--------------------------------------------------+
| K6   | VC0 order behind a group link, two routers   | A router moves VC0 off a link only after the     |
|      |                                              | link's VC0 flits were credited or the link has   |
|      |                                              | been down for the settle time S, and the         |
|      |                                              | receiving router holds table-addressed VC0 from  |
|      |                                              | the other links of the group until the VC0 flits |
|      |                                              | it held on a link that left up have left         |
|      |                                              | (fault_inflow, top_group_oneway,                 |
|      |                                              | top_group_far_death). The order guarantee needs  |
|      |                                              | a peer that applies the same rules.              |
|      |                                              | fab_group_death, fab_group_oneway and            |
|      |                                              | fab_group_short (make fabric                     |
|      |                                              | FABRIC_MANIFEST=dv/fabric/ci_tests.txt) pass     |
|      |                                              | with routers 0 and 1 of the mixed fabric as that |
|      |                                              | pair, VC0 running from their six endpoints       |
|      |                                              | across their group of two links in both          |
|      |                                              | directions. A cut of both directions and a cut   |
|      |                                              | of one direction, each followed by a retrain and |
|      |                                              | a re-enable at both ends, and a 152-cycle cut    |
|      |                                              | recovered by retry kept VC0 in order per source  |
|      |                                              | and destination, and the loss counters of the    |
|      |                                              | two routers covered every packet lost or cut.    |
|      |                                              | Each test runs one seed with one cut, and each   |
|      |                                              | watchdog death was masked 280 cycles after the   |
|      |                                              | cut, so a peer that decides later is still       |
|      |                                              | argued from the link rules and not measured. A   |
|      |                                              | held head has no running timer, so VC0 toward a  |
|      |                                              | group can wait up to S cycles after a link       |
|      |                                              | leaves up, and longer while a packet committed   |
|      |                                              | to the port waits for its packet timer. In these |
|      |                                              | runs VC0 reached the second link 1,049 to 1,130  |
|      |                                              | cycles after the cut.                            |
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
|      |                                              | built, with the write of LINK_REPLAY_UNKNOWN     |
|      |                                              | that resolves the window of a link that stays    |
|      |                                              | down against the peer's expected number (review  |
|      |                                              | F3). link_death_resolve,                         |
|      |                                              | link_death_resolve_unknown and mgmt_port pass,   |
|      |                                              | and top_replay_expected (make test) writes the   |
|      |                                              | endpoint's number into the dead router port and  |
|      |                                              | counts 7 of the 7 packets of its window as       |
|      |                                              | truncated. A walk no longer counts a packet that |
|      |                                              | the sender cut itself (review X8,                |
|      |                                              | link_death_cut). The bench reads the peer's      |
|      |                                              | number directly, where the flight computer must  |
|      |                                              | read it over another path, and a number read     |
|      |                                              | after a core reset of the peer must not be       |
|      |                                              | written as known. A cut packet whose head lies   |
|      |                                              | before e is still closed at the peer in          |
|      |                                              | IN_LINK_CLOSE, which is not a loss counter.      |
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
|      |                                              | states the 1.5 target for the requirement fabric |
|      |                                              | and the mixed fabric as a further measurement    |
|      |                                              | (section Figures for verification).              |
|      |                                              | fab_update passes on seeds 203, 207 and 208. A   |
|      |                                              | bulk packet can be cut by its timer during an    |
|      |                                              | update (fab_update_timer_cut, seed 206). In an   |
|      |                                              | earlier run a VC3 head that router 0 had sent    |
|      |                                              | back to router 1 on its new rows waited at       |
|      |                                              | router 1 port 5 for port 6, the single link      |
|      |                                              | toward router 2, which sent 365 VC0, 37 VC1, 35  |
|      |                                              | VC2 and 27 VC3 flits in the 575 cycles after the |
|      |                                              | hold was cleared. After PACKET_TIMEOUT (512 in   |
|      |                                              | this test) the head was discarded and counted in |
|      |                                              | IN_TRUNCATION and as having left, as the         |
|      |                                              | specification states. The testbench names the    |
|      |                                              | packet and fails, because use case 5 allows no   |
|      |                                              | loss. A trace of router 1 showed the head at the |
|      |                                              | front of its VC from cycle 11,800 of the bench   |
|      |                                              | clock, asking for VC2 or VC3 of port 6, which    |
|      |                                              | were both owned. After ESCAPE_WAIT (64 cycles)   |
|      |                                              | it asked for VC1 only, as the escape rule        |
|      |                                              | states. VC1 of port 6 was owned by a VC1 packet  |
|      |                                              | from router 1 port 2 and then by one from port   |
|      |                                              | 1, with another in the next-owner slot, and the  |
|      |                                              | round robin gave that slot once to port 3 before |
|      |                                              | the head. These owners came from endpoint ports  |
|      |                                              | that also sent the released VC0 traffic, and the |
|      |                                              | first moved 24 flits in 420 cycles, because its  |
|      |                                              | input picks VC0 first. The credit flag of port 6 |
|      |                                              | VC1 stayed set. After the head had moved to VC1, |
|      |                                              | VC3 of port 6 was free with a credit for 128     |
|      |                                              | cycles from cycle 11,960 and VC2 for about 10,   |
|      |                                              | and the head could no longer take them. The      |
|      |                                              | design therefore follows its rules, and the      |
|      |                                              | specification bounds the wait of a bulk head     |
|      |                                              | only by its packet timer, under which a flit at  |
|      |                                              | the front of an input VC is forwarded within     |
|      |                                              | PACKET_TIMEOUT + 62 cycles or its packet is cut. |
|      |                                              | No bound is given for a head on VC1 whose owner  |
|      |                                              | is slowed by VC0 at its own input, and this      |
|      |                                              | missing bound is a weakness. A change of the     |
|      |                                              | escape rule, under which such a head would also  |
|      |                                              | ask for VC2 and VC3 of its escape port where     |
|      |                                              | that port is one of its adaptive ports, was      |
|      |                                              | reviewed before any RTL and not taken (Design    |
|      |                                              | Review, section Review of the escape rule        |
|      |                                              | change). Without new double-win and next-owner-  |
|      |                                              | slot rules in the allocators of both builds the  |
|      |                                              | head would still have been committed to VC1 in   |
|      |                                              | this case (E1 and E2). On the present RTL the    |
|      |                                              | same seed cuts a 3-flit VC1 packet from the      |
|      |                                              | endpoint of router 1 port 3 instead, whose head  |
|      |                                              | had already left on port 6, and the same update  |
|      |                                              | with PACKET_TIMEOUT at its reset value of 2,048  |
|      |                                              | cycles delivers all 10,928 packets with no cut   |
|      |                                              | (fab_update_default_timeout, make fabric with    |
|      |                                              | the cut manifest). On this seed the cut          |
|      |                                              | therefore depends on the shortened timeout. The  |
|      |                                              | lookups that meet a row rewrite are counted, and |
|      |                                              | no test requires one that tells the old row from |
|      |                                              | the new. On the tree of this release             |
|      |                                              | fab_update_timer_cut passed with no timer cut    |
|      |                                              | (make fabric                                     |
|      |                                              | FABRIC_MANIFEST=dv/fabric/ci_tests.txt, nine of  |
|      |                                              | ten tests passed, fab_uc2_pairs known), after it |
|      |                                              | had failed on the two trees before, so the cut   |
|      |                                              | depends on the timing of the traffic, and it has |
|      |                                              | left dv/known_issues.txt. The missing bound      |
|      |                                              | stays a weakness.                                |
+------+----------------------------------------------+--------------------------------------------------+
| K10  | Coverage of the top level, formal gaps       | make coverage measures the unit testbenches only |
|      |                                              | (99.5% of lines and 98.4% of branches), because  |
|      |                                              | the coverage builds of the top-level benches do  |
|      |                                              | not fit the CI budget. hmk_router, hmk_link and  |
|      |                                              | hmk_switch_large are therefore excluded, and the |
|      |                                              | event cover points bound in the top-level        |
|      |                                              | benches are not counted. Measured once outside   |
|      |                                              | CI, large_latency and large_vc0_load cover 132   |
|      |                                              | of 132 lines and 19 of 19 branches of            |
|      |                                              | hmk_switch_large (scripts/run_tests.py           |
|      |                                              | --coverage --manifest dv/top/large_ci_tests.txt, |
|      |                                              | then scripts/coverage.py --exclusions /dev/null  |
|      |                                              | --scope rtl/switch/hmk_switch_large.sv).         |
|      |                                              | large_uniform leaves no data, because it stops   |
|      |                                              | at its missed target (K16). make formal runs in  |
|      |                                              | CI, but the SEC-DED proof at the flit width was  |
|      |                                              | undecided within 400 s and is proved at 9 and 32 |
|      |                                              | data bits only, and the credit assigner proof is |
|      |                                              | bounded at 15 cycles. The hmk_link_replay proof  |
|      |                                              | holds for a link that stays up, with no upset in |
|      |                                              | the buffer, so the death and resolution walks    |
|      |                                              | and the fix register are not proved.             |
+------+----------------------------------------------+--------------------------------------------------+
| K12  | Link valid registers not voted               | The link, output-queue and switch state of both  |
|      |                                              | builds is voted and its repairs are counted in   |
|      |                                              | VOTE_CORRECTED (link_upset_voted, outq_upset,    |
|      |                                              | switch_upset, mgmt_repair,                       |
|      |                                              | top_upset_voted_other, xbar_hier_upset,          |
|      |                                              | claim_upset, vcalloc_large_upset, large_upset).  |
|      |                                              | Words in the output staging FIFO and VC0 lane    |
|      |                                              | are checked at the transmit side                 |
|      |                                              | (outq_stage_upset). The link's receive and       |
|      |                                              | transmit valid registers are not voted, and an   |
|      |                                              | upset in them loses or repeats one word, which   |
|      |                                              | the peer's check finds.                          |
+------+----------------------------------------------+--------------------------------------------------+
| K13  | In-band engine serves one request at a time  | The register map states the bring-up time as     |
|      |                                              | requests times round trip, summed over the       |
|      |                                              | routers. Every fabric test prints it beside the  |
|      |                                              | measured time. On the mixed fabric 639 requests  |
|      |                                              | took 4,794 cycles against a sum of 27,753 and a  |
|      |                                              | largest product of one router of 7,791 (159      |
|      |                                              | requests at a 49-cycle round trip), and on the   |
|      |                                              | pairs fabric 259 requests took 2,354 cycles      |
|      |                                              | against 11,799 (fab_update_head_double and       |
|      |                                              | fab_uc2_pairs, make fabric                       |
|      |                                              | FABRIC_MANIFEST=dv/fabric/ci_tests.txt). The     |
|      |                                              | five requests of a row write are posted back to  |
|      |                                              | back, so their round trips overlap, and two      |
|      |                                              | responses of one router left 5 or 6 cycles       |
|      |                                              | apart. The engine still holds one request at a   |
|      |                                              | time.                                            |
+------+----------------------------------------------+--------------------------------------------------+
| K14  | Place and route not run                      | No layout has been run. A routing run of         |
|      |                                              | hmk_link in the OpenROAD flow was started and    |
|      |                                              | stopped unfinished, because the shared host ran  |
|      |                                              | out of memory, and no make target for layout is  |
|      |                                              | committed.                                       |
+------+----------------------------------------------+--------------------------------------------------+
| K15  | Output VC handoff at the top level           | Seven inputs sending VC0 to one output keep it   |
|      |                                              | busy 96.5% of the time (top_hotspot in make      |
|      |                                              | test), against 92.6% with the 5-flit VC0 lane    |
|      |                                              | and 90.7% with two staging registers per input   |
|      |                                              | VC, and the VC0 tail at 85% load is at most 54   |
|      |                                              | cycles. An input VC that waited with its staging |
|      |                                              | full now sends its packet one flit per cycle     |
|      |                                              | from the head (inbuf_stalled_stream), so the     |
|      |                                              | idle cycle per packet from a late third flit is  |
|      |                                              | gone. No VC0 hand-over leaves the link idle      |
|      |                                              | (top_vc0_handover_idle). Most of the idle 3.5%   |
|      |                                              | is expected to be the heartbeat words of the     |
|      |                                              | link (one cycle in 31), and the rest is not      |
|      |                                              | traced.                                          |
|      |                                              | The read port is shared by the four VCs of an    |
|      |                                              | input. A VC that streams a packet from four      |
|      |                                              | staged flits while another VC fills its empty    |
|      |                                              | staging is idle for 2 cycles in an 8-flit        |
|      |                                              | packet, or 3 when the filling VC is the lower    |
|      |                                              | one (inbuf_read_share in make test). The read    |
|      |                                              | pick gives no priority to the streaming VC,      |
|      |                                              | because a streaming bulk VC would then hold off  |
|      |                                              | the reads of a VC0 head in RAM.                  |
+------+----------------------------------------------+--------------------------------------------------+
| K16  | Large-build uniform throughput               | large_uniform (make test) reaches a mean of      |
|      |                                              | 0.708 of link rate over the 31 outputs, lowest   |
|      |                                              | 0.557 (port 23), against 0.80. It gave 0.728     |
|      |                                              | with the 4-flit VC0 lane, 0.708 before the grant |
|      |                                              | rule of the switch and 0.724                     |
|      |                                              | (lowest 0.567) before the four staging           |
|      |                                              | registers per input VC. This is the third        |
|      |                                              | attempt at the figure, and the miss stays        |
|      |                                              | listed. The cause                                |
|      |                                              | is the uneven demand of FIFO input VCs. An input |
|      |                                              | offers only the heads of its three bulk VCs, so  |
|      |                                              | at any time some outputs have three owners with  |
|      |                                              | a full subswitch buffer behind each while others |
|      |                                              | have none. The bench model of the crossbar unit  |
|      |                                              | (xbar_uniform, make test TESTS=xbar_uniform)     |
|      |                                              | shows an input whose allocated VCs all lack a    |
|      |                                              | subswitch credit in about 0.20 of its cycles,    |
|      |                                              | and one with no bulk allocation in about 0.04.   |
|      |                                              | That model grants in one cycle and has no route  |
|      |                                              | time, and it reaches 0.76 under the present      |
|      |                                              | input rule. Round-robin input order, a limit of  |
|      |                                              | two bulk records per input and 8-flit subswitch  |
|      |                                              | buffers each change it by less than 0.02. A bulk |
|      |                                              | VC that offers its first two packets to VC       |
|      |                                              | allocation instead of its head alone reaches     |
|      |                                              | 0.84, also with a grant delay of 2 cycles and a  |
|      |                                              | route delay of 3 added. That needs two route     |
|      |                                              | lookups per VC and an input buffer that can send |
|      |                                              | a packet other than its oldest, and it is not    |
|      |                                              | built. The test plan lists the model figures.    |
+------+----------------------------------------------+--------------------------------------------------+
| K17  | | Build time of the top-level benches | | |  | Both top-level benches are compiled at -O0. On   |
|      | | | | | | | | | | | | | | | | |              | two pinned cores of the loaded host the 8-port   |
|      |                                              | bench built in 626 s (5.1 GB peak) against 2,620 |
|      |                                              | s at -O1, and the 32-port bench in 2,299 s (4.4  |
|      |                                              | GB peak), both measured by make test JOBS=2      |
|      |                                              | under taskset. The tests run about three times   |
|      |                                              | slower at -O0, and the 39 passing 8-port tests   |
|      |                                              | took 4,218 s of CPU time. make test now also     |
|      |                                              | builds the 32-port bench and runs large_latency, |
|      |                                              | large_vc0_load and large_uniform at their        |
|      |                                              | default lengths. The top-level benches alone     |
|      |                                              | need over an hour of two idle cores, so CI is    |
|      |                                              | far from the ten-minute aim, and a two-core run  |
|      |                                              | on the loaded host is expected to reach its      |
|      |                                              | 6,600 s limit. Hierarchical verilation of the    |
|      |                                              | port tile is blocked by the modports at the unit |
|      |                                              | boundaries and by the references of the upset    |
|      |                                              | tests into the units. The fabric bench builds in |
|      |                                              | 6 to 12 minutes and stays outside CI (make       |
|      |                                              | fabric). Every build of a run now compiles       |
|      |                                              | through one ccache folder in the build           |
|      |                                              | directory, so the Verilator runtime and          |
|      |                                              | unchanged model files are compiled once per run  |
|      |                                              | (a repeated unit bench build took 1 s against 14 |
|      |                                              | s). The whole .ci/run took 2,752 s on the eight  |
|      |                                              | cores of this host, against 3,016 s before, and  |
|      |                                              | has not been run on two cores.                   |
+------+----------------------------------------------+--------------------------------------------------+
| K19  | Spurious credit refund in the small build    | Fixed. The small-build crossbar carries the      |
|      |                                              | spend of each grant to hmk_outq as the paid bit, |
|      |                                              | as the large build does, and hmk_outq of both    |
|      |                                              | builds refunds only paid flits. outq_dead_race   |
|      |                                              | grants an error end mark in the last dead cycle  |
|      |                                              | and lands it after the port is up again. It      |
|      |                                              | passes, and with the previous refund decision it |
|      |                                              | fails with the mirror one below the flits held   |
|      |                                              | downstream (6 against 7). No top-level test      |
|      |                                              | forces the race.                                 |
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
| K23  | Open findings of the containment review      | No finding of the containment review is open.    |
|      |                                              | H4 is built, and every large-build group is      |
|      |                                              | forced under traffic (xbar_hier_upset and        |
|      |                                              | large_upset). The write of review F3 is built    |
|      |                                              | (K8).                                            |
+------+----------------------------------------------+--------------------------------------------------+
| K27  | Dead-output edge cases                       | DROP_NO_PORT takes one event per cycle and keeps |
|      |                                              | up to 15 more per port, beyond which counts are  |
|      |                                              | lost. This is not tested. The refund of an error |
|      |                                              | end mark that arrives after its port is up again |
|      |                                              | is fixed (K19).                                  |
+------+----------------------------------------------+--------------------------------------------------+
| K28  | Findings of the last review                  | No finding of that review is open. X8 is fixed   |
|      |                                              | by the walk rule of the replay window            |
|      |                                              | (link_death_cut). X6 and X7 are built, X3, X5,   |
|      |                                              | X10 and X11 are fixed, and X1, X2, X4, X9 and    |
|      |                                              | X12 are settled by the link group rule.          |
+------+----------------------------------------------+--------------------------------------------------+
| K29  | Group enable and short two-way cut           | top_group_enable and top_drop_exactly_once pass  |
|      |                                              | (make test). top_group_enable keeps the port     |
|      |                                              | disabled until the group opens.                  |
|      |                                              | top_drop_exactly_once failed because the         |
|      |                                              | watchdog expired at four heartbeat periods, when |
|      |                                              | the fourth heartbeat after a 200-cycle cut was   |
|      |                                              | due. Its cut is now three heartbeat periods (192 |
|      |                                              | cycles), the longest drop that retry alone       |
|      |                                              | always recovers, and top_drop_short shows a      |
|      |                                              | 100-cycle cut.                                   |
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
| K33  | Lost-state bring-ups, flushes and restarts   | The credit monitor stopped eleven top-level      |
|      |                                              | tests, and in each case the design was right and |
|      |                                              | the bench misread it. A side loads its count     |
|      |                                              | again for every INIT it takes before it is up, a |
|      |                                              | flush empties the input buffer without credits,  |
|      |                                              | the link drops a credit offered during a         |
|      |                                              | restart, and a restart keeps the word formed     |
|      |                                              | just before it off the pins while its credit     |
|      |                                              | stays in the replay buffer. The data word that a |
|      |                                              | side forms in its last cycle up leaves the pins  |
|      |                                              | in the cycle of its count load, and its credit   |
|      |                                              | goes with the discarded replay buffer. This      |
|      |                                              | stopped top_port_restart at cycle 7983, and      |
|      |                                              | link_restart_draining now shows it. A load made  |
|      |                                              | from an INIT_ACK of the peer's older attempt is  |
|      |                                              | not the load of the current one, which           |
|      |                                              | link_core_reset_restart showed once the link     |
|      |                                              | testbench carried the monitor. The monitor       |
|      |                                              | follows all six, and section Credits of          |
|      |                                              | doc/interface.rst states them. top_peer_restart  |
|      |                                              | stopped at cycle 7579 on a race of the bench.    |
|      |                                              | The test raised the endpoint restart in the time |
|      |                                              | step of a rising edge, so the monitor saw a flit |
|      |                                              | handshake that the endpoint link never took. The |
|      |                                              | endpoint model now takes the request at a clock  |
|      |                                              | edge. On the final tree top_port_restart passes  |
|      |                                              | on seeds 109 (manifest), 7 and 2024,             |
|      |                                              | top_peer_restart on seeds 135 (manifest), 7, 3   |
|      |                                              | and 11, and all 40 link tests pass (make test).  |
|      |                                              | On the same bench top_core_reset,                |
|      |                                              | top_link_death, top_retrain_held,                |
|      |                                              | top_death_escape, top_group_death,               |
|      |                                              | top_crc_credit, top_drop_exactly_once,           |
|      |                                              | top_drop_short and the eleven top_upset tests    |
|      |                                              | pass on their manifest seeds. On seed 2024       |
|      |                                              | top_peer_restart stops on its death ledger. The  |
|      |                                              | endpoint link took the VC0 head of packet        |
|      |                                              | 80000275 in the cycle before its restart, the    |
|      |                                              | restart kept the word off the pins, and the      |
|      |                                              | endpoint counted the packet in                   |
|      |                                              | LINK_REPLAY_TRUNCATED as the replay-window rule  |
|      |                                              | asks. The link word tracker reads only the pins, |
|      |                                              | so it expected no count. This is the case of     |
|      |                                              | review Q7, and the tracker does not follow it    |
|      |                                              | yet. The review of the rule found a design       |
|      |                                              | fault, now fixed: an INIT equal to the one the   |
|      |                                              | link came up on was ignored, so a core reset     |
|      |                                              | before the side's first word let the peer replay |
|      |                                              | old words (link_core_reset_unseen). Open: a side |
|      |                                              | can go up on an INIT_ACK that the peer sent      |
|      |                                              | before a restart and start packets on the old    |
|      |                                              | counts until the peer's next INIT retrains it,   |
|      |                                              | and those packets are cut and counted. Holding   |
|      |                                              | back flits until the peer's first data word is   |
|      |                                              | accepted would avoid the cut and is not built,   |
|      |                                              | and no test forces the case.                     |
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
| K38  | Group restart and VC0 order on the final     | top_group_restart and top_group_vc0_order pass   |
|      | tree                                         | (make test, seeds 150 and 123, and seeds 151,    |
|      |                                              | 152, 124 and 125 run alone). top_group_restart   |
|      |                                              | sent no packet, because it never turned its      |
|      |                                              | streams on, and now runs the VC0 and VC1 streams |
|      |                                              | of the group. top_group_vc0_order held its tails |
|      |                                              | to fixed figures of its own. It and              |
|      |                                              | top_group_death now use the bound of             |
|      |                                              | top_group_move, which follows from the group     |
|      |                                              | rule, on port 6 only. A head routed after the    |
|      |                                              | re-enable of port 5 waits for the group to open  |
|      |                                              | again and then leaves on port 5, whose endpoint  |
|      |                                              | withholds 85% of its VC0 credits. On seed 123    |
|      |                                              | that close lasted 1,378 cycles, until the        |
|      |                                              | endpoint had returned the 375 VC0 credits it     |
|      |                                              | held at the bring-up, and the two longest tails  |
|      |                                              | (3,931 and 3,705 cycles) ended after it on port  |
|      |                                              | 5. No design change was made.                    |
+------+----------------------------------------------+--------------------------------------------------+
| K39  | Drops of three heartbeat periods             | link_drop_three_periods and                      |
|      |                                              | link_drop_three_periods_idle pass (make test).   |
|      |                                              | They cut a linked pair for 189 cycles at every   |
|      |                                              | offset from 0 to 64 cycles after a control word, |
|      |                                              | in both directions and in each direction alone,  |
|      |                                              | and the unit serializer empties its line at the  |
|      |                                              | cut, so a receiver loses 192 cycles of words.    |
|      |                                              | The transmitter used to send a control word at   |
|      |                                              | least once per HEARTBEAT_PERIOD, so a drop of D  |
|      |                                              | cycles could leave a receiver D + 127 silent     |
|      |                                              | cycles, 322 at a 195-cycle loss against the      |
|      |                                              | death time of 272 of that time.                  |
|      |                                              | Traces of the idle sweep showed that the control |
|      |                                              | words keep their spacing across the cut and that |
|      |                                              | nothing after it delays the first one. The worst |
|      |                                              | case is four heartbeats inside the lost words.   |
|      |                                              | Before the fix the idle test read 320 silent     |
|      |                                              | cycles and a death at both sides, and the loaded |
|      |                                              | test 269 silent cycles against its bound of 258. |
|      |                                              | The heartbeat is now sent every HEARTBEAT_PERIOD |
|      |                                              | / 2 cycles, so the bound is D + 63 cycles and a  |
|      |                                              | drop of three periods ends one cycle inside the  |
|      |                                              | death time. The three-period sweeps now read at  |
|      |                                              | most 223 silent cycles idle and 248 loaded, the  |
|      |                                              | two-period sweeps 159 and 186, with no death,    |
|      |                                              | retrain or mirror reload and every flit          |
|      |                                              | delivered once. link_heartbeat_gap reads quiet   |
|      |                                              | gaps of 31 cycles and held ones of 32. The extra |
|      |                                              | control words cost link_efficiency 0.2 points    |
|      |                                              | (96.8%) and, through K42,                        |
|      |                                              | link_efficiency_one_way_40 2.1 points (94.9%).   |
|      |                                              | On the 8-port bench top_drop_short,              |
|      |                                              | top_drop_exactly_once (a 192-cycle cut),         |
|      |                                              | top_latency (8 cycles), top_link_death (cut to   |
|      |                                              | mask 258 cycles) and top_heartbeat_gap (1,546    |
|      |                                              | quiet gaps, none outside 31 to 32 cycles,        |
|      |                                              | longest gap 32) pass.                            |
+------+----------------------------------------------+--------------------------------------------------+
| K40  | Staged allocator and early lookup tests      | vcalloc_staged, vcalloc_staged_s2 and            |
|      |                                              | route_early pass (make test). vcalloc_staged     |
|      |                                              | runs the staged allocator of the small build     |
|      |                                              | against a model of the allocation rules for      |
|      |                                              | 30,000 cycles. With seed 11 it made 15,084       |
|      |                                              | grants, 12,140 of them of a VC in its release    |
|      |                                              | cycle, applied 877 slot grants in a release      |
|      |                                              | cycle, resolved 74 double wins to the lower VC   |
|      |                                              | and dropped 1,090 grants whose requester         |
|      |                                              | aborted. route_early confirmed 32 early lookups, |
|      |                                              | each routed 3 cycles after arrival against 4     |
|      |                                              | from staging, and cancelled 72 by a CRC failure, |
|      |                                              | a flush or a word that is not a head, on a       |
|      |                                              | stamping and a non-stamping port, with no route  |
|      |                                              | result and no event. Each test fails with a      |
|      |                                              | one-line fault in a copy of the RTL: the staged  |
|      |                                              | allocator offering a VC granted in the cycle     |
|      |                                              | before as free, keeping a grant whose requester  |
|      |                                              | aborts, keeping both VCs of a double win,        |
|      |                                              | freezing a round robin pointer, or not offering  |
|      |                                              | a VC released in the cycle, and the route unit   |
|      |                                              | confirming every early lookup, not cancelling on |
|      |                                              | a flush, or marking an early lookup as a table   |
|      |                                              | lookup before it is confirmed.                   |
+------+----------------------------------------------+--------------------------------------------------+
| K41  | Two lines have no mutant row                 | M006 (the fixed route given to VC0 and VC1 in    |
|      |                                              | hmk_route) and M013 (the return of the table     |
|      |                                              | sequencer to idle) came back on their lines but  |
|      |                                              | do not build, so they stay out of the table.     |
|      |                                              | M006 removes the generate block that the route   |
|      |                                              | checker binds to, and M013 assigns '0 to an      |
|      |                                              | enum, which Verilator refuses. Every other row   |
|      |                                              | of the table is killed or proved equivalent      |
|      |                                              | (make mutants, one run of all 54 rows).          |
+------+----------------------------------------------+--------------------------------------------------+
| K42  | Loop probe samples one phase of the ACK      | The loop probe of the transmitter times one word |
|      | cadence                                      | at a time and starts the next probe at the first |
|      |                                              | write after the acknowledgement that ended the   |
|      |                                              | last one. It therefore samples one phase of the  |
|      |                                              | peer's ACK cadence and can keep a loop time      |
|      |                                              | longer than the shortest, which shortens the ACK |
|      |                                              | cadence and spends link cycles on ACKs. In       |
|      |                                              | link_efficiency_one_way_40 the data side keeps   |
|      |                                              | 105 cycles where the shortest loop is 88, ACKs   |
|      |                                              | every 19 words and carries a flit in 94.9% of    |
|      |                                              | cycles, against 97.0% before the heartbeat was   |
|      |                                              | halved. Before that change the credit side       |
|      |                                              | already kept 95 cycles at serializer latencies   |
|      |                                              | of 32 to 40 (efficiency_sweep). Not fixed.       |
+------+----------------------------------------------+--------------------------------------------------+
| K43  | Window generation counts modulo 16           | The window generation in LINK_REPLAY_UNKNOWN     |
|      |                                              | bits 23:20 steps each time the link leaves up    |
|      |                                              | and at each death decision, and both may fall in |
|      |                                              | one cycle. A resolve write delayed until the     |
|      |                                              | generation has stepped 16 times (as few as 8     |
|      |                                              | deaths of the same link) quotes the current      |
|      |                                              | generation again. It is then taken and marks     |
|      |                                              | packets of the newer window as received. On the  |
|      |                                              | 8-port bench                                     |
|      |                                              | top_replay_expected read generation 0 before the |
|      |                                              | death of port 7 and 1 while it was dead. A write |
|      |                                              | quoting 0 changed nothing, and the write quoting |
|      |                                              | 1 counted 9 of the 11 packets of the window in   |
|      |                                              | LINK_REPLAY_TRUNCATED (make test). With INIT and |
|      |                                              | INIT_ACK sent every H, top_link_death,           |
|      |                                              | top_peer_restart, top_port_restart,              |
|      |                                              | top_core_reset, top_retrain_held,                |
|      |                                              | top_heartbeat_gap, top_drop_exactly_once,        |
|      |                                              | top_drop_short, top_latency, top_group_death and |
|      |                                              | top_crc_credit pass (make test), and the cut     |
|      |                                              | fabric runs bring the fabric up in the times     |
|      |                                              | given in K13.                                    |
+------+----------------------------------------------+--------------------------------------------------+
| K45  | 32-port router not timed                     | make synth UNIT=hmk_router LARGE=1               |
|      |                                              | SYNTH_HIERARCHICAL=1 has not finished, so the    |
|      |                                              | 32-port build has no slack, cell or flop         |
|      |                                              | figures. By default read_slang gives every       |
|      |                                              | instance a module of its own, 8,169 modules and  |
|      |                                              | 1.37 million word-level cells after elaboration, |
|      |                                              | and that run was stopped after 3.5 hours in the  |
|      |                                              | Yosys passes that follow technology mapping.     |
|      |                                              | syn/config.mk now lets instances with equal      |
|      |                                              | parameters share one module, which leaves 218    |
|      |                                              | modules and 0.65 million cells and cuts          |
|      |                                              | read_slang from 178 s to 64 s. The 32 VC         |
|      |                                              | allocators of hmk_switch_large used their port   |
|      |                                              | number only in an elaboration check, so they now |
|      |                                              | keep the default and form one module, and 186    |
|      |                                              | modules remain. The 32 copies each of hmk_route  |
|      |                                              | and hmk_outq remain, because their logic depends |
|      |                                              | on the port number. The run with both changes    |
|      |                                              | reached ABC after 43 minutes and took about 64 s |
|      |                                              | there for each copy of hmk_route. It was stopped |
|      |                                              | after 97 minutes, with 95 modules mapped and     |
|      |                                              | hmk_subswitch, hmk_switch_large, hmk_vcalloc and |
|      |                                              | hmk_xbar_hier still to go. The whole run is      |
|      |                                              | estimated at 2.5 hours with one Yosys process.   |
+------+----------------------------------------------+--------------------------------------------------+
| K46  | Link return in the 32-port build             | large_death_return fails on the tree of this     |
|      |                                              | release (make large). The test cuts the link of  |
|      |                                              | port 13 until its death and then restores it. 7  |
|      |                                              | cycles after the router port loaded its count    |
|      |                                              | again (cycle 1,493), its status read 0000000e    |
|      |                                              | where the test expects the link up and masked,   |
|      |                                              | and the endpoint loaded its count again, before  |
|      |                                              | it was up, in cycle 1,610. A 32-flit VC2 packet  |
|      |                                              | that was at risk was then lost or cut. The test  |
|      |                                              | passed on the 32-port branch before its merge,   |
|      |                                              | and make large had not run in full since. The    |
|      |                                              | tree now also sends INIT and INIT_ACK every half |
|      |                                              | heartbeat period and holds four staging          |
|      |                                              | registers per input VC. Whether the bench checks |
|      |                                              | too early or the bring- up takes a second        |
|      |                                              | attempt is not traced.                           |
+------+----------------------------------------------+--------------------------------------------------+
| K63  | Transients on voted reset nets               | The vote of the three core synchronizer copies   |
|      |                                              | drives the next-cycle reset of every link on one |
|      |                                              | net, so a transient on it clears the credit,     |
|      |                                              | link_up, mirror load and transmit registers of   |
|      |                                              | every link for one cycle, and a credit received  |
|      |                                              | in that cycle is lost (review R2). A transient   |
|      |                                              | on the output net of a reset leaf, or on the     |
|      |                                              | voted APB reset, resets the group it drives for  |
|      |                                              | one cycle, and nothing counts it (review R4). No |
|      |                                              | test forces a transient on these nets.           |
+------+----------------------------------------------+--------------------------------------------------+
| K64  | Weaknesses found in the bench and the checks | The reference model of the top-level bench does  |
|      |                                              | not remove the arrival port from the VC2 and VC3 |
|      |                                              | outputs of a row; top_live_drop_restart and      |
|      |                                              | top_live_drop_enable apply that rule themselves, |
|      |                                              | and the fabric bench shares the model. A path    |
|      |                                              | packet with count 0 is delivered to port 0 while |
|      |                                              | bit 0 of PORT_ENABLE is clear, which the         |
|      |                                              | specification does not state. outq_stage_upset   |
|      |                                              | fails when its bench crossbar delay is set to    |
|      |                                              | the 2 cycles of the 8-port build, with no        |
|      |                                              | altered data delivered; the bench runs with a    |
|      |                                              | delay of 1 and the cause is not traced. The link |
|      |                                              | bench takes an early count reload of a side that |
|      |                                              | is dead as allowed and fails only if the retrain |
|      |                                              | never ends with both mirrors reloaded. make gate |
|      |                                              | is optimistic for flops with a synchronous       |
|      |                                              | reset, because Icarus runs the if statement that |
|      |                                              | Yosys writes for them as not in reset while the  |
|      |                                              | reset is unknown. prim_rst_sync_x runs the       |
|      |                                              | synchronizer as elaborated by Yosys, because     |
|      |                                              | Icarus cannot read the voted register. The death |
|      |                                              | rule is run at HEARTBEAT_PERIOD 16, 64, 135 and  |
|      |                                              | 255 with equal periods at both ends of the link. |
|      |                                              | Neighbours at different periods (review L3 and   |
|      |                                              | L4) are stated but not run. The specification    |
|      |                                              | does not say which period governs a silent count |
|      |                                              | or heartbeat gap already running when            |
|      |                                              | HEARTBEAT_PERIOD is written, nor what a written  |
|      |                                              | value below 16 does, so neither is tested.       |
+------+----------------------------------------------+--------------------------------------------------+
| K68  | INIT_ACK spacing at bring-up                 | In top_peer_restart (make test, seed 135) the    |
|      |                                              | router sent two INIT_ACKs 3 cycles apart when    |
|      |                                              | port 6 came up again, the first on the training  |
|      |                                              | cadence and the second as the answer of going    |
|      |                                              | up. The interface specification gives the        |
|      |                                              | spacing of INIT_ACKs while answering but not of  |
|      |                                              | this pair. Seen in a trace of the run and not    |
|      |                                              | traced further.                                  |
+------+----------------------------------------------+--------------------------------------------------+
| K69  | Loss with the bench endpoints released a     | With the endpoint links of the top-level bench   |
|      | cycle late                                   | released from reset one cycle later than the     |
|      |                                              | ports of the router, top_group_enable, with the  |
|      |                                              | VC0 load it had before its load was lowered      |
|      |                                              | below the link rate, lost VC1 packet 8000068f of |
|      |                                              | port 1 and its traffic never drained, on the RTL |
|      |                                              | both before and after the restart and reset were |
|      |                                              | seen one cycle ahead. The bench releases the     |
|      |                                              | endpoints in the same cycle as before, and the   |
|      |                                              | loss is not traced.                              |
+------+----------------------------------------------+--------------------------------------------------+
| K70  | Elaboration of the 32-port build stopped for | Fixed. In one of two runs of .ci/run, alone on   |
|      | lack of memory in CI                         | an eight-core host with 23 GB of memory (make    |
|      |                                              | ci, JOBS=4), the kernel stopped Yosys in the     |
|      |                                              | elaboration of the 32-port router at 11.9 GB     |
|      |                                              | resident, while four C++ compiles and four       |
|      |                                              | Verilator runs of the test and mutant targets,   |
|      |                                              | up to 2.3 GB each, ran beside it. make ci now    |
|      |                                              | starts test, mutants and formal when elab has    |
|      |                                              | ended, whatever its verdict, and only lint runs  |
|      |                                              | beside it.                                       |
+------+----------------------------------------------+--------------------------------------------------+
