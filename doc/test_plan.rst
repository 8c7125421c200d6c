.. ============================================================================
.. test_plan.rst
.. Tests of the router, run and planned
.. ============================================================================

=====================
Hummock-RTR Test Plan
=====================

.. sectnum::

Organization
============

Tests are self-checking Verilator simulations listed in the manifests
dv/unit/<unit>/tests.txt and dv/top/tests.txt, and ``make test`` runs all of
them. A row marked +simulator=icarus runs its bench in Icarus instead, on RTL
that Yosys has elaborated, and a missing tool fails it. Each test starts from random initial state with the bound checkers of
rtl/assert active, runs on a fixed seed and ends with a single verdict line.
Every 8-port top-level test runs on one build of dv/top/top_tb.f and is chosen
with +test=. It runs in an initial process of its own, reseeded from +seed, so
its stimulus does not change when tests are added to the bench.
Expected values come from models in the testbenches, written from
doc/interface.rst. The hardest units (hmk_link and hmk_inbuf) have their own
random testbenches. The top-level testbench drives the 8-port router through
serializer models, endpoint models built around the link IP, and an APB host.

Tests that run
==============

The table below maps the use cases of the requirements to the tests that
exercise them today.

+----------------------------------+-----------------------------------------------+
| Use case or subject              | Tests                                         |
+==================================+===============================================+
| 1. VC0 latency and bound         | top_latency, top_vc0_load, top_hotspot        |
+----------------------------------+-----------------------------------------------+
| 3. Link death                    | top_link_death, link_death_drop,              |
|                                  | link_death_one_way, link_death_split,         |
|                                  | link_death_quick_init, link_peer_core_reset,  |
|                                  | link_death_cut, link_death_resolve,           |
|                                  | link_death_resolve_unknown,                   |
|                                  | link_death_resolve_stale, link_death_gap,     |
|                                  | mgmt_port, fault_link, top_death_gap,         |
|                                  | top_death_gap_p16, top_death_gap_p135,        |
|                                  | top_death_gap_p255, top_link_death_p16,       |
|                                  | top_link_death_p255                           |
+----------------------------------+-----------------------------------------------+
| 4. Upsets corrected or contained | prim_secded, prim_regs, inbuf_ecc_single,     |
|                                  | inbuf_ecc_double, table_ecc, outq_check,      |
|                                  | outq_check_held, switch_flip, route_upset,    |
|                                  | fault_upset, mgmt_upset, link_upset_voted     |
|                                  | (unit level only), and in the large build     |
|                                  | xbar_hier_upset, claim_upset,                 |
|                                  | vcalloc_large_upset and large_upset           |
+----------------------------------+-----------------------------------------------+
| VC0 across a link group          | route_vc0_return, route_group_hold,           |
|                                  | fault_vc0_return, fault_group_close,          |
|                                  | fault_group_claim, fault_group_path,          |
|                                  | fault_inflow, fault_settle, fault_no_port,    |
|                                  | fault_vc0_refund, switch_dead_grant,          |
|                                  | outq_dead, outq_dead_race, outq_retrain_hold, |
|                                  | route_link_group, top_group_move,             |
|                                  | top_group_enable, top_group_oneway,           |
|                                  | top_group_far_death, top_group_path_hold,     |
|                                  | top_group_restart                             |
+----------------------------------+-----------------------------------------------+
| Epochs and the VC0 hold          | route_hold, fault_timeout, mgmt_counters,     |
|                                  | top_hold_timer, top_epoch_balance             |
+----------------------------------+-----------------------------------------------+
| Heartbeat and expected number    | top_heartbeat_gap, top_replay_expected,       |
|                                  | link_heartbeat_gap, link_heartbeat_hold,      |
|                                  | link_answer_gap,                              |
|                                  | link_drop_two_periods,                        |
|                                  | link_drop_two_periods_idle,                   |
|                                  | link_drop_three_periods,                      |
|                                  | link_drop_three_periods_idle,                 |
|                                  | link_drop_three_periods_restart,              |
|                                  | link_drop_three_periods_answer_lost           |
+----------------------------------+-----------------------------------------------+
| 6. Link errors retried           | top_bit_errors, link_random_ber6,             |
|                                  | link_crc_credit, link_alias, link_both_lose   |
+----------------------------------+-----------------------------------------------+
| Credits across bring-ups,        | Every top-level test under the credit         |
| restarts and flushes             | monitor, in particular top_port_restart,      |
|                                  | top_peer_restart, top_retrain_held,           |
|                                  | top_core_reset, top_upset_next_double and     |
|                                  | top_upset_flush_close. outq_credit (load plus |
|                                  | flits granted and not yet sent),              |
|                                  | link_restart_held, link_core_reset_unseen     |
+----------------------------------+-----------------------------------------------+
| Table and path addressing        | top_table, top_path, route_*, table_*         |
+----------------------------------+-----------------------------------------------+
| Switch core and output VC        | switch_*, vcalloc_*, outq_*; switch_handoff   |
| handoff                          | checks that no idle cycle separates a tail    |
|                                  | from the next head on one output VC, and      |
|                                  | switch_reroute that a route changed in its    |
|                                  | grant cycle and then aborted frees only its   |
|                                  | own output VC. inbuf_stalled_stream checks    |
|                                  | that an input VC whose staging filled while   |
|                                  | its head waited sends one flit per cycle from |
|                                  | its head on. switch_grant_cycle and           |
|                                  | switch_live_drop, in both builds, check that  |
|                                  | no grant outlives a route dropped, withdrawn  |
|                                  | or moved in its grant cycle.                  |
|                                  | outq_vc0_stream and outq_vc0_stream_large     |
|                                  | send VC0 packets of 1 to 8 flits without a    |
|                                  | break through the output queue of each build, |
|                                  | with the pick stage of the switch and the     |
|                                  | grant to queue delay of that build, while the |
|                                  | link takes heartbeats and runs of up to four  |
|                                  | control words. Every link cycle free of a     |
|                                  | control word must carry a flit, so a head     |
|                                  | follows the tail before it with only control  |
|                                  | words between.                                |
+----------------------------------+-----------------------------------------------+
| Input buffer staging rules       | inbuf_land_drop, inbuf_land_removed and       |
|                                  | inbuf_land_bypass force the landing rules of  |
|                                  | the four staging registers (a dropped         |
|                                  | landing, a landing of a removed packet, a     |
|                                  | landing beside a bypass arrival) and check    |
|                                  | order and content. inbuf_read_share prints    |
|                                  | the idle cycles of a streaming VC while       |
|                                  | another VC fills its staging                  |
+----------------------------------+-----------------------------------------------+
| Input counters for flits         | inbuf_drop_count and inbuf_mgmt_drop_count    |
| dropped on arrival               | drive 6-flit packets cut by a route drop, a   |
|                                  | timer cut before and after the head left, a   |
|                                  | restart and a link drop, and check that the   |
|                                  | flit and packet events equal the flits and    |
|                                  | heads driven                                  |
+----------------------------------+-----------------------------------------------+
| Timer expiry on a closed packet  | inbuf_truncate_closed cuts a 29-flit packet   |
|                                  | after five flits left, keeps its error end    |
|                                  | mark at the front and lets the timer expire   |
|                                  | again. It does the same with an error end     |
|                                  | mark sent by the upstream router. Neither     |
|                                  | expiry may count a truncation or change the   |
|                                  | mark, and the packets behind must follow      |
|                                  | intact.                                       |
+----------------------------------+-----------------------------------------------+
| Staged VC allocator and early    | vcalloc_staged, vcalloc_staged_s2,            |
| lookup, unit level               | route_early                                   |
+----------------------------------+-----------------------------------------------+
| Resets                           | top_core_reset, top_apb_reset,                |
|                                  | top_port_restart, link_core_reset,            |
|                                  | mgmt_apb_reset, mgmt_core_reset,              |
|                                  | prim_rst_sync, prim_rst_sync_core,            |
|                                  | prim_rst_sync_copies, prim_rst_sync_x,        |
|                                  | top_upset_reset_sync, top_upset_leaves,       |
|                                  | inbuf_flush_edge, top_apb_reset_leave.        |
|                                  | mgmt_apb_leave drops the APB reset pin,       |
|                                  | through the synchronizer of hmk_router, in    |
|                                  | each cycle of a write and of a read, from     |
|                                  | setup to the completing cycle, with the host  |
|                                  | leaving its access in that cycle and no       |
|                                  | in-band request sent, so the engine is idle   |
|                                  | and accepts each access in its first access   |
|                                  | cycle. A write whose first access cycle came  |
|                                  | before the fall must take effect, no checker  |
|                                  | may fire, and an access started in the first  |
|                                  | cycle after the pin rises must return its own |
|                                  | result.                                       |
+----------------------------------+-----------------------------------------------+
| Large-build crossbar, unit level | xbar_hier_random, xbar_hier_random_s2,        |
|                                  | xbar_hier_hotspot, xbar_hier_stream,          |
|                                  | xbar_hier_vc0_first, xbar_hier_pool,          |
|                                  | xbar_hier_escape, xbar_hier_handoff,          |
|                                  | xbar_hier_next_row, xbar_hier_next_abort,     |
|                                  | xbar_hier_next_dead, xbar_hier_dead_hold,     |
|                                  | xbar_uniform,                                 |
|                                  | xbar_hier_upset                               |
+----------------------------------+-----------------------------------------------+
| Large-build switch parts, unit   | claim_rotate, claim_random, claim_upset       |
| level                            | (buffer claims), vcalloc_large,               |
|                                  | vcalloc_release_abort (aborts by VC),         |
|                                  | vcalloc_large_upset, outq_reload_large        |
|                                  | (credits parked at                            |
|                                  | the assigner across a mirror reload and given |
|                                  | back), inbuf_granted_stream (no lost cycle    |
|                                  | when the front packet holds its output VC)    |
+----------------------------------+-----------------------------------------------+

The large-build crossbar tests are described in the large-build section
below.

Four unit tests check the control word spacing of the link. In
link_heartbeat_gap the transmitter runs alone and its peer acknowledges every
word at once. With nothing announced every gap is 31 cycles, with a flit
announced in every cycle and none offered every gap is 32 cycles, and a flit
announced in the cycle in which the heartbeat falls due stretches that gap to
32 cycles while a flit announced in the six cycles around it does not.
Under random announced flits no gap exceeds 32 cycles, a gap with no data
word lies between 31 and 32 cycles, and a flit announced after an empty cycle
always leaves in the cycle it is offered.

link_answer_gap keeps a linked pair idle after bring-up, so that both sides
stay answering for 2,560 cycles. Every gap between control words must be 31
cycles, every control word must be an INIT_ACK, and an INIT_ACK must follow
the one before within 32 cycles. After packets have crossed both ways and
drained, the same window must show gaps of 31 cycles with no INIT_ACK.
link_heartbeat_hold sends packets both ways before it announces a flit in
every cycle, because the periodic word of a side that is still answering is
an INIT_ACK, which is never held. Every gap must then stay within 32 cycles,
and at least one heartbeat must be held.

link_death_gap keeps a linked pair idle and, after a control word reaches
side 0, withholds every word of side 1 from the receive pins of side 0. It
then shows a copy of that control word on the pins, which is still a good
control word because the context of side 1 has not moved. For gaps of 248,
255 and 256 cycles between the two words, side 0 must neither die nor
retrain. For gaps of 257, 258 and 264 cycles it must report exactly one death,
4 x HEARTBEAT_PERIOD + 2 = 258 cycles after the first word. The bench checks
each gap at the pins, side 1 must never die, and traffic sent afterwards must
be delivered once and in order.

The top-level tests that cut both directions of a link until it dies
(top_link_death, top_death_escape, top_death_escape_return, top_group_death,
top_group_vc0_order, top_group_move, top_replay_expected and, on the 32-port
build, large_death_hold) also watch the live bit of the dead port in the
router, which is the mask that every route unit applies to its adaptive sets.
It must fall more than 4 x HEARTBEAT_PERIOD and at most
4 x HEARTBEAT_PERIOD + 16 cycles after the last control word seen at the
receive pin of the port. top_drop_exactly_once cuts both directions for
three periods, the longest drop that retry alone recovers. With the death
time of 4 x HEARTBEAT_PERIOD, the link and fault unit manifests pass, and
every test listed here reads 260 cycles from that control word to the live
bit, in both builds. The fabric group tests were not run on it.

link_drop_two_periods and link_drop_three_periods cut a linked pair so that
a receiver loses 128 and 192 cycles of words (D) under traffic, and their
idle variants do the same on an idle link. The unit serializer empties its
line at a cut, so at its default latency of 4 cycles the cut lasts D - 3
cycles. Each cut starts at one offset from 0 to 64 cycles after a control word
of the side whose words are cut, and every offset is run with both directions
cut, then with each direction cut alone, 195 cuts in all. No side may die,
retrain or reload its mirror, no receiver may go more than D + 63 cycles
without a control word, and every flit must be delivered once and in order.
The idle variants send traffic after the last cut for the delivery check.
link_drop_three_beats cuts a loaded pair four times with the same loss of
192 cycles.

link_drop_three_periods_restart and link_drop_three_periods_answer_lost cut
the words of side 1 so that side 0 loses 192 cycles of them while side 1 is
not up, and side 0 must neither die nor go more than D + 63 cycles without a
control word. In the first, the idle link is cut 28 cycles after a control
word of side 1, and side 1 restarts its port for 8 cycles at one offset from
1 to 65 cycles into the cut, 65 cuts in all. In the second, side 0 restarts, its first two
INIT_ACKs are dropped, and the cut starts at one offset from 0 to 64 cycles
after side 0 goes up, first of side 1 alone and then of both directions, 130
cuts in all. At least a quarter of the cuts of each kind must start with
side 1 still training. Every flit must then be delivered once and in order.
With INIT and INIT_ACK sent once per HEARTBEAT_PERIOD, side 0 died in both
tests (277 and 289 silent cycles).

vcalloc_staged runs the staged allocator of the small build (8 inputs, 32
requesters) against a model written from the allocation rules of
doc/architecture.rst, for 30,000 cycles with random requests, credits, live
changes, releases and aborts. The model offers each VC as the release of the
cycle leaves it, masked by the grant register, arbitrates each output VC by
round robin, keeps the lowest VC a requester wins and applies the grant in
the next cycle unless its requester aborts. Grants, granted VCs, eligible and
active flags and the owner state must match it in every cycle, and no
requester may own or follow two VCs. The run must reach a VC granted in its
release cycle, a slot grant applied in a release cycle, a double win, an
abort while a head waits and a grant dropped by an abort.

route_early drives one route unit of an edge port with the early lookup on,
against the table of its group. A head marked unchecked in the receive
register is looked up from there and confirmed at the front, and its result
comes one cycle before that of the same head looked up from staging. An
early lookup is cancelled by a CRC failure, a flush and a word at the front
that is not a head, for rows that would be dropped and counted. The cancelled
lookup gives no route result and no event, and the next head of the VC,
arriving 0, 2 or 4 cycles later, is looked up once from staging and routed on
its own row. Only the heads that leave are stamped.

switch_grant_cycle and switch_live_drop drive the switch core with a route
unit model that routes every waiting head again on the live bits of each
cycle, and whose decision shows in the next cycle, as in hmk_route. A port
that is not live keeps the packets committed to it. switch_grant_cycle
offers a head in the cycle in which the model (a) drops it because its
escape port stops being live, (b) drops it with its port live, as an escape
timer that ends on a group with no live port does, (c) withdraws a VC0 offer
whose port stops being live and offers it on another port 30 cycles later,
and (d) moves an adaptive head off a port that stops being live. In (e) the
port stops being live one cycle after the offer. switch_live_drop queues
8,000 packets of one or two flits on every VC of every input, takes each
link port out of the live set at once in one cycle of 100 on average for 1
to 40 cycles, and drops waiting adaptive heads at random. Both check that
an acknowledgement comes only while the route is still offered, that the
port of the granted route was live in the grant cycle (the cycle of the
acknowledgement in the large build, whose requests are registered), that
every packet leaves on its own route and that no dropped packet leaves.
switch_live_drop must reach at least 80 offers in a cycle in which their
port stopped being live. switch_large_grant_cycle and
switch_large_live_drop run the same tests on hmk_switch_large with 32 ports,
built from dv/unit/switch/switch_large_tb.f and listed in
dv/unit/switch/large_tests.txt. make test builds that bench without
coverage, because its coverage build had not finished after 35 minutes. The checks that hold only for
the flat crossbar (one flit per output and cycle, and the owner of output
VC0 followed at the input pops) are left out there.

The tests were run on the RTL before and after the change that masks VC
requests with the live bits of the grant cycle and acknowledges a grant only
while its route is still offered. The results are listed below.

+--------------------------+--------------------------------------+-----------------------------+
| Test                     | Before the change                    | After the change            |
+==========================+======================================+=============================+
| switch_grant_cycle       | Fail, 14 errors: acknowledgements    | Pass                        |
|                          | without a route in (a), (b) and (c), |                             |
|                          | grants of ports that were not live   |                             |
|                          | in (a), (c) and (d), and the dropped |                             |
|                          | head of (a) left on port 5           |                             |
+--------------------------+--------------------------------------+-----------------------------+
| switch_live_drop         | Fail, 157 errors of the same kinds   | Pass, 219 falls, 170 offers |
|                          |                                      | in a fall cycle             |
+--------------------------+--------------------------------------+-----------------------------+
| switch_live_drop_s2      | Fail, 126 errors of the same kinds   | Pass, 210 falls, 159 offers |
|                          |                                      | in a fall cycle             |
+--------------------------+--------------------------------------+-----------------------------+
| switch_large_grant_cycle | Fail, 5 errors: in (b) an            | Pass                        |
|                          | acknowledgement without a route, and |                             |
|                          | the head behind the dropped one left |                             |
|                          | on port 6, and in (e) a grant of a   |                             |
|                          | port that was not live               |                             |
+--------------------------+--------------------------------------+-----------------------------+
| switch_large_live_drop   | Fail, 118 errors of the same kinds   | Pass, 281 falls, 252 offers |
|                          |                                      | in a fall cycle             |
+--------------------------+--------------------------------------+-----------------------------+

With the change, the other 58 tests of the switch and route manifests pass,
and so do top_loopback, top_table, top_port_restart, top_link_death,
top_death_escape, top_group_death, top_group_vc0_order and top_group_enable.
Of the 32-port tests of make test, large_latency (13 cycles) and
large_vc0_load (longest VC0 tail 36 cycles) pass, and large_uniform fails
with the figures of known issue K16 (0.708 of link rate, lowest output
0.546). The other top-level tests were not run on the change.

Netlist started from X
======================

``make gate`` runs outside CI. Yosys (read_slang, keeping the hierarchy)
maps the 8-port router to generic cells and leaves the RAM macros as black
boxes. Icarus then runs the netlist with the macro models in the bench
hmk_gate_tb (dv/gate), and every flop starts unknown. Both reset pins are
held low for 200 cycles and released, and every link transmits to its own
receive. The outputs link_tx_valid, link_tx_word, prdata, pready, pslverr and
irq must be known within 200 cycles of the release and stay known for 5,000
cycles. ID and BUILD are read as the resets end and must return 0x484D_4B52
and 0x0100_1408, and at the end PORT_STATUS of every link port must show its
link up. Note that Yosys writes a flop with a synchronous reset as an if
statement, which Icarus runs as not in reset when the reset is unknown, so
the check is optimistic for such flops.

The run on the current RTL is summarized below.

=============================  ==============================================
Item                           Result (make gate)
=============================  ==============================================
Netlist                        947,378 generic cells, 132 modules
Synthesis                      2 minutes
Icarus compile                 2 minutes
Simulation, 5,248 cycles       7.5 minutes
Outputs known after release    6 cycles, then known for 5,043 cycles
APB reads and link state       ID and BUILD right, all 7 links up
Verdict                        Passed
=============================  ==============================================

The same run on the RTL with the binary length counter failed. From 11
cycles after the release the outputs were unknown to the end, no APB read
completed and no link came up. The flat netlist was not used, because Icarus
had not finished compiling it after 30 minutes.

Top-level fault tests
=====================

The fault tests of the small build run in the top-level testbench
(dv/top/hmk_top_fault_tests.svh) on fixed seeds. Faults are made in three
ways: the serializer models cut, drop or corrupt link words, the endpoint
models restart their own link, and the testbench flips stored bits through
hierarchical paths for upsets. An upset is applied once, by writing the
stored word or register copy, and is never held.

Expected outcomes come from doc/interface.rst and two bench models. The link
word tracker follows the sequence numbers on the pins of each link in both
directions, so at each entry into training it knows which packets had a word
in the replay window of either side and which packets were open at each
receiver. The receive check model applies the receiver rules of the interface
to every word at the router pins and counts the words that must fail the
check.

The tests are listed below.

+------------------------+----------------------------------------------------------------+
| Test                   | Stimulus and checks                                            |
+========================+================================================================+
| top_death_escape,      | Port 1 streams 32-flit VC1 packets to port 5 and the endpoint  |
| top_death_escape_return| of port 5 stops its VC1 credits, so the router runs out of     |
|                        | credit inside a VC1 packet. Both directions of port 5 are cut  |
|                        | once no VC1 flit has left for 64 cycles and a VC1 packet from  |
|                        | the endpoint is open at the router input. 150 cycles after the |
|                        | cut the port is down and not dead, and DROP_NO_PORT of port 5  |
|                        | has not moved. The live bit of port 5 falls 257 to 272 cycles  |
|                        | after the last control word at its receive pin. The            |
|                        | held packet is open on the port and at the endpoint at its     |
|                        | death, and LINK_REPLAY_UNKNOWN while dead equals the packets   |
|                        | in the replay window. In top_death_escape the link stays dead, |
|                        | and IN_TRUNCATION of the packet's input rises by exactly one   |
|                        | between 2,032 and 2,110 cycles after its last flit left (plus  |
|                        | the APB poll). In top_death_escape_return the link is up and   |
|                        | the port re-enabled before the timer, IN_TRUNCATION does not   |
|                        | move past the timer and is 0 on every port at the end. Either  |
|                        | way the endpoint receives the packet cut, the death ledger     |
|                        | below holds and the credit probe fills 416 flits.              |
+------------------------+----------------------------------------------------------------+
| top_death_escape_return| As top_death_escape, but the link is back before the packet    |
|                        | timer expires. The packet goes on, no IN_TRUNCATION rises      |
|                        | anywhere, and the endpoint closes the part it received.        |
+------------------------+----------------------------------------------------------------+
| top_group_death        | Ports 5 and 6 form one link group that carries VC0 and VC1 for |
|                        | one row. Port 5 dies and recovers under VC0, VC1 and bulk      |
|                        | traffic. VC0 for the row entering after the mask is delivered  |
|                        | on port 6 within the tail bound of top_group_move, no VC0 head |
|                        | leaves on the group sooner than S cycles after the death, VC0  |
|                        | order per source and row holds across the move and the move    |
|                        | back, and the death ledger holds.                              |
+------------------------+----------------------------------------------------------------+
| top_group_vc0_order    | As top_group_death with a VC0 backlog behind port 5 (its       |
|                        | endpoint withholds 85% of VC0 credits), so VC0 packets are in  |
|                        | the replay buffer and queued in the router when it dies.       |
+------------------------+----------------------------------------------------------------+
| top_group_move         | As top_group_vc0_order, with the checks of the group rule      |
|                        | only. VC0 for the row moves to port 6 and back to port 5, VC0  |
|                        | order per source and row holds on the transmit pins, and every |
|                        | packet lost toward port 5 outside its replay windows and open  |
|                        | packets is counted in DROP_NO_PORT or IN_TRUNCATION. No VC0    |
|                        | head of rows 100 and 101 that reaches the pins after the death |
|                        | leaves on the group sooner than S cycles after the death, and  |
|                        | every VC0 tail of row 100 that enters after the mask meets the |
|                        | bound given below the table.                                   |
+------------------------+----------------------------------------------------------------+
| top_group_enable       | Port 5 of the group is cleared in PORT_ENABLE under the same   |
|                        | traffic, stays cleared until the group has opened and for      |
|                        | 1,500 cycles more, and is set again. VC0 for the row leaves on |
|                        | port 6 while port 5 is disabled and on port 5 afterwards, in   |
|                        | order, with no packet lost, every loss counter at zero and no  |
|                        | packet of a flow leaving before an older one has left the      |
|                        | endpoint of the other link. The endpoint of port 5 must have   |
|                        | held no VC0 flit in some cycle between the write and the open. |
|                        | A table-addressed VC0 packet that leaves port 5 while it is    |
|                        | disabled must have reached the router before the write, and    |
|                        | its head must leave before the group opens. VC0 toward the     |
|                        | group is about 0.09 flit per cycle on port 5, whose endpoint   |
|                        | releases 0.15, and 0.21 on port 6 while port 5 is disabled.    |
+------------------------+----------------------------------------------------------------+
| top_group_far_death    | Only the direction from the router to port 5 is cut under the  |
|                        | traffic of top_group_move. The endpoint decides the death and  |
|                        | the router retrains on its INIT. The router masks port 5 and   |
|                        | shows it dead S cycles after its link left up, LINK_DEATH      |
|                        | stays 0, VC0 for the row moves to port 6 in order and returns  |
|                        | after the re-enable, and every loss toward port 5 is counted.  |
+------------------------+----------------------------------------------------------------+
| top_group_oneway       | Port 5 sends VC0 to port 2, whose VC0 credits are frozen, and  |
|                        | then only the direction toward the router is cut, so the       |
|                        | router decides the death. Port 6 then sends VC0 to port 2.     |
|                        | After the credits are released, no VC0 packet that reached     |
|                        | port 6 two cycles or more after port 5 left up leaves before   |
|                        | the last one the router received on port 5.                    |
+------------------------+----------------------------------------------------------------+
| top_group_path_hold    | Port 5 is cleared in PORT_ENABLE while its endpoint withholds  |
|                        | every VC0 credit, so the group stays closed for 400 cycles     |
|                        | longer than the packet timer. A table-addressed VC0 packet     |
|                        | from port 1 for row 100, the path-addressed VC0 packet behind  |
|                        | it on port 1 and a path-addressed VC0 packet from port 7 to    |
|                        | port 6 do not leave while the group is closed. A               |
|                        | path-addressed VC0 packet from port 4 to port 2 and a VC1      |
|                        | packet for row 100 are delivered, and IN_TRUNCATION stays 0.   |
|                        | Once the credits are released, the held packets leave within   |
|                        | the time that the 32 credits, the open and the idle latency    |
|                        | take, the table-addressed one on port 6 and ahead of the       |
|                        | packet behind it, and no loss counter moves.                   |
+------------------------+----------------------------------------------------------------+
| top_group_restart      | The router restarts port 5 under the VC0 and VC1 streams of    |
|                        | top_group_move, while the endpoint of port 5 sends nothing.    |
|                        | Port 5 is live again well within S, so VC0 for row 100 waits   |
|                        | and then continues on port 5, and none of it leaves on port 6. |
|                        | Port 5 is neither masked nor dead, LINK_DEATH stays 0, VC0     |
|                        | order holds, and the packets lost are no more than the         |
|                        | router's loss counters and the endpoint's replay and close     |
|                        | counts.                                                        |
+------------------------+----------------------------------------------------------------+
| top_hold_timer         | Port 1 is the only edge port and VC0_HOLD is set. Four         |
|                        | table-addressed VC0 packets from port 1 and a path-addressed   |
|                        | VC0 packet behind them do not leave for three packet timeouts, |
|                        | and IN_TRUNCATION stays 0. Path-addressed VC0 from port 2,     |
|                        | table-addressed VC1 from port 1 and table-addressed VC0 from   |
|                        | port 4, which does not stamp, are delivered during the hold.   |
|                        | After the hold is cleared the held packets are delivered in    |
|                        | order, and every counter reads the model's count.              |
+------------------------+----------------------------------------------------------------+
| top_epoch_balance      | Ports 1 to 4 stamp and ports 5 to 7 do not. Table-addressed    |
|                        | traffic with range and invalid-row drops runs on epoch 0,      |
|                        | drains, and runs again on epoch 1. STAMPED_VC0, STAMPED_ALL,   |
|                        | LEFT_VC0 and LEFT_ALL of both epochs equal the counts of the   |
|                        | reference model. A packet from a stamping port is stamped      |
|                        | unless it is dropped at routing. A packet has left when its    |
|                        | tail is sent on a stamping port, or when it came in on another |
|                        | port and is dropped at routing.                                |
+------------------------+----------------------------------------------------------------+
| top_heartbeat_gap      | Random table and path traffic with backpressure, twice, each   |
|                        | time followed by 3,000 idle cycles. On every port the router   |
|                        | sends a control word within HEARTBEAT_PERIOD / 2 (32) cycles   |
|                        | of the one before. A gap in which no other word crossed the    |
|                        | link either way lasts 31 or 32 cycles, and each port has at    |
|                        | least 93 such gaps. No link retrains and nothing is lost.      |
+------------------------+----------------------------------------------------------------+
| top_replay_expected    | Table-addressed traffic on every port with the receive check   |
|                        | model on. 120 reads of LINK_REPLAY_UNKNOWN on random ports     |
|                        | under traffic give in bits 15:8 the model's expected number of |
|                        | some cycle of the read. Both directions of port 7 are then     |
|                        | cut. While the link is dead, five reads 400 cycles apart give  |
|                        | the model's last expected number and, in bits 7:0, the packets |
|                        | of the router's replay window. The generation in bits 23:20    |
|                        | must have moved by one or two since before the cut. A resolve  |
|                        | write that quotes the generation read before the cut changes   |
|                        | nothing. A write that quotes the generation read while dead    |
|                        | and the endpoint's expected number counts in                   |
|                        | LINK_REPLAY_TRUNCATED the packets whose head lies at or after  |
|                        | that number and that do not end with an error end mark in the  |
|                        | window, and bits 7:0 then read 0. After the link returns and   |
|                        | traffic drains, every port reads no packets and the number     |
|                        | after the last data word at its receive pins, found from the   |
|                        | word's CRC-8 context.                                          |
+------------------------+----------------------------------------------------------------+
| top_upset_inbuf        | Port 2 withholds VC2 credits so packets from port 1 wait in    |
|                        | its buffer. One bit in a head and in a body is corrected       |
|                        | (IN_ECC_CORRECTED 2), two bits in a head discard the packet    |
|                        | (IN_HEAD_DISCARD 1), two bits in flit 3 cut the packet after   |
|                        | flit 2 (IN_BODY_ERROR 1). Then one bit is flipped in every     |
|                        | word of the data, next-pointer and free-list RAMs, and no      |
|                        | packet is altered.                                             |
+------------------------+----------------------------------------------------------------+
| top_upset_next_double, | Two bits flipped in every next-pointer word of port 1 while    |
| top_upset_free_double  | packets wait, or in the free-list word read after 120 stored   |
|                        | flits. For the free-list case the list is first filled by      |
|                        | holding 30 six-flit packets in port 1 behind a target whose    |
|                        | VC2 credits are used up, and draining them, and the list must  |
|                        | then hold more than 120 words. The port is flushed and         |
|                        | restarted, FLUSH is raised, held packets are discarded         |
|                        | (IN_FLUSH) or cut (IN_LINK_CLOSE), and traffic resumes. In the |
|                        | free-list case IN_FLUSH + IN_LINK_CLOSE equals the lost        |
|                        | packets whose head lies before the expected number of the      |
|                        | router's INIT, and the endpoint's LINK_REPLAY_TRUNCATED those  |
|                        | whose head lies at or after it.                                |
+------------------------+----------------------------------------------------------------+
| top_upset_table        | One bit in each half of a route table row under traffic is     |
|                        | corrected and written back by the scrubber. Two bits in each   |
|                        | half drop every packet to the row (DROP_UNCORRECTABLE equal to |
|                        | the packets sent) until the row is rewritten. VC0 of the row   |
|                        | offers port 3 about 0.48 flit per cycle, half its link rate.   |
+------------------------+----------------------------------------------------------------+
| top_vc0_oversubscribed | Row 90 names port 3 alone. For 6,000 cycles every link port    |
|                        | sends VC0 of the row, 1.2 flits per cycle in all and above the |
|                        | link rate of port 3, and VC1 and VC3 of the row, 0.36 flit per |
|                        | cycle in all. After a warm-up of 1,000 cycles port 3 must      |
|                        | carry VC0 in at least 90% of the cycles. Every VC0 packet must |
|                        | leave once, whole and in order. A bulk packet leaves once or   |
|                        | is cut, and a cut packet ends with an error end mark or never  |
|                        | appears. The cut packets must equal the rise of IN_TRUNCATION, |
|                        | those with an end mark the rise of OUT_ERROR_END, and          |
|                        | TRUNCATION in IRQ_STATUS is set only if a packet was cut. Once |
|                        | the VC0 backlog has left, bulk runs alone for 3,000 cycles     |
|                        | with no loss. Every other loss counter stays 0, and the VC0    |
|                        | credits of port 3 are back at zero (credit probe).             |
+------------------------+----------------------------------------------------------------+
| top_upset_xbar         | The crossbar output register is hit while flit 5 of a packet   |
|                        | passes: one data bit and one check bit are corrected           |
|                        | (OUT_ECC_CORRECTED 2), two bits cut the packet after flit 4    |
|                        | (OUT_XBAR_ERROR 2).                                            |
+------------------------+----------------------------------------------------------------+
| top_upset_voted        | 390 single-copy flips in the voted configuration, link state   |
|                        | and input buffer registers under traffic. No packet is altered |
|                        | or lost, VOTE_CORRECTED counts each configuration and          |
|                        | link-state flip and IN_ECC_CORRECTED each buffer flip.         |
+------------------------+----------------------------------------------------------------+
| top_upset_voted_other  | The same for the voted registers of the crossbar, output       |
|                        | queue, VC allocator and link receiver, whose repaired copies   |
|                        | are expected in VOTE_CORRECTED.                                |
+------------------------+----------------------------------------------------------------+
| top_upset_groups       | 520 single-copy flips in the route, table, timer, live-port,   |
|                        | VC0 and management groups of the upset targets below, and      |
|                        | single-bit flips in two coded statistics counters, under       |
|                        | traffic, APB register and table accesses and in-band reads.    |
|                        | One voted flip in four is kept wrong for 2 to 4 cycles. No     |
|                        | packet or response is lost or altered, every counter the model |
|                        | predicts reads right, and VOTE_CORRECTED equals the cycles     |
|                        | with a wrong copy. The flags that stop the access process are  |
|                        | static variables, because Verilator gives a process started by |
|                        | fork ... join_none its own copy of the automatic variables it  |
|                        | reads, and with automatic flags the test never ended.          |
+------------------------+----------------------------------------------------------------+
| top_upset_outq         | As top_upset_groups, with 480 flips in the voted groups of the |
|                        | output queues (fix registers, lane and FIFO pointers and tags, |
|                        | spend and refund pulses, pool shares, credit flag, events,     |
|                        | check and send state, mirror) and of the switch core (VC       |
|                        | allocator state and grantable masks, pick register,            |
|                        | allocation records, crossbar valid). It builds only where      |
|                        | these groups are voted.                                        |
+------------------------+----------------------------------------------------------------+
| top_upset_reset_sync   | Each of the nine flops of the core reset synchronizer and of   |
|                        | the APB reset synchronizer is inverted once, 40 to 80 cycles   |
|                        | apart, under traffic and APB reads. Neither internal reset     |
|                        | goes low, no packet is lost, NONMINIMAL_BIAS keeps its written |
|                        | value and every traffic counter reads the model's count.       |
|                        | prim_rst_sync checks the same flips on the synchronizer alone, |
|                        | a pin low at one edge only, and the entry and exit delays of   |
|                        | real resets applied at random phases. prim_rst_sync_core       |
|                        | checks the 160-cycle minimum of the core reset for pin pulses  |
|                        | of 1 to 197 edges, and single upsets of its length counter and |
|                        | synchronizers in and out of a reset. It also gives a two-edge  |
|                        | pulse that copy 2 misses, then sets the counter of copy 0 full |
|                        | and releases copy 0 of a leaf 50 cycles in, and the reset must |
|                        | still last exactly 160 cycles. top_core_reset holds the        |
|                        | pin low for 20 cycles and checks that PREADY and every         |
|                        | link_tx_valid stay low until the stretched reset ends.         |
|                        | prim_rst_sync_copies holds one copy, then each pair of copies, |
|                        | low between the core synchronizer and three leaves for 1 to    |
|                        | 200 cycles, and high for 1 to 17 cycles during a reset. One    |
|                        | copy must change no leaf and clear no load, and two copies     |
|                        | must move every leaf for exactly the cycles held, one cycle    |
|                        | later. Each copy is also held high in the first and the last   |
|                        | cycle of a 160-cycle reset and low in the cycle after it, and  |
|                        | the leaves must keep the reset exactly 160 cycles.             |
|                        | prim_rst_sync_x runs the core synchronizer with two            |
|                        | leaves in Icarus, as elaborated by Yosys, with every flop      |
|                        | unknown. The pin is held low for 200 cycles, and the reset     |
|                        | must be known and low from the third edge, end two edges after |
|                        | release, and then last exactly 160 cycles for a pin low at two |
|                        | edges, with every leaf one edge behind.                        |
+------------------------+----------------------------------------------------------------+
| top_upset_leaves       | Every copy of every core reset leaf and of both restart flops  |
|                        | of every link port is inverted once, in random order 20 to 40  |
|                        | cycles apart, under traffic and APB reads and again at idle.   |
|                        | No leaf output falls, no restart flop is set, no link goes     |
|                        | down and no packet is lost. VOTE_CORRECTED stays unchanged     |
|                        | over the leaf flips and counts each restart flip once.         |
|                        |                                                                |
|                        | Each link port is then restarted twice at idle, the second     |
|                        | time with one copy of both restart flops and of the port leaf  |
|                        | inverted in the first and last restart cycles, and one copy of |
|                        | both restart flops in the cycle after. Both restarts last 16   |
|                        | cycles and start in the same cycle after the write,            |
|                        | link_tx_valid of the port stays low while they last, no other  |
|                        | port restarts and no leaf falls. The flipped restart adds 3 to |
|                        | VOTE_CORRECTED. Each port is then restarted with the same      |
|                        | flips under traffic, with the same checks, and every packet    |
|                        | lost must be counted by the router or the endpoint link.       |
|                        |                                                                |
|                        | Three core resets, two at idle with the pin low at 180 and at  |
|                        | 20 edges and one under traffic at 20 edges, get one copy of    |
|                        | every leaf inverted in the cycle before the reset, in its      |
|                        | first and last cycles and in the cycle after it, and one copy  |
|                        | of every restart flop in its first and last cycles. The reset  |
|                        | must take effect in every leaf at once, 4 cycles after the pin |
|                        | falls, and last 179 or 160 cycles. The longer one ends 3       |
|                        | cycles after the pin rises. Every link_tx_valid stays low in   |
|                        | the reset and no port is in restart after it. Whether a repair |
|                        | in the last reset cycle is counted is not specified, so        |
|                        | VOTE_CORRECTED is only printed after a reset. The paths of the |
|                        | leaf and restart copies are kept in                            |
|                        | dv/top/hmk_top_reset_paths.svh.                                |
+------------------------+----------------------------------------------------------------+
| top_upset_flush_close  | Port 1 sends one 32-flit packet to port 2 while port 3 sends   |
|                        | 4-flit VC0 packets to port 2 every 8 cycles, so the packet     |
|                        | leaves at about half rate and its later flits are stored in    |
|                        | the buffer. When its head has left on the transmit pins, two   |
|                        | bits are flipped in every free-list word of port 1, and the    |
|                        | next slot read flushes the port. The flush closes the packet   |
|                        | and discards nothing, so IN_LINK_CLOSE is 1, IN_FLUSH is 0,    |
|                        | the packet arrives cut, and IRQ_STATUS shows FLUSH.            |
+------------------------+----------------------------------------------------------------+
| top_ber_stress,        | Bit error rate 1.25e-5 (word error rate 1e-3) or 1e-4 (word    |
| top_ber_stress_1e4     | error rate 8e-3) in both directions of every link. Nothing     |
|                        | lost or duplicated. LINK_CRC_ERROR of each port is at least    |
|                        | the failures of the receive check model and at most those plus |
|                        | the control words with a bad CRC-16 met while discarding. At   |
|                        | least one failure must fall on a word carrying a credit, and   |
|                        | the credit mirrors of two ports are probed afterwards.         |
+------------------------+----------------------------------------------------------------+
| top_ber_vc0_bound      | Bit error rate 1e-6 under the use case 1 load. Every VC0 tail  |
|                        | within 60 cycles plus one replay round trip, taken as the      |
|                        | 19 cycles of link_replay_rtt at serializer latency 4, adjusted |
|                        | to the latencies of the run. At least one word must be hit.    |
+------------------------+----------------------------------------------------------------+
| top_crc_credit         | Twelve words carrying a credit are corrupted in each direction |
|                        | of port 3. Each credit counts once (credit probes and endpoint |
|                        | counts at rest) and LINK_CRC_ERROR is 12.                      |
+------------------------+----------------------------------------------------------------+
| top_retrain_held       | R1. Port 3 restarts while its endpoint holds 150 VC2 flits,    |
|                        | and the router may then fill exactly 416. The endpoint then    |
|                        | restarts while the router buffer holds its flits, and no       |
|                        | credit violation is counted. The credit rule is checked at     |
|                        | every flit by the endpoints.                                   |
+------------------------+----------------------------------------------------------------+
| top_drop_exactly_once  | R2. A cut of both directions for three heartbeat periods (192  |
|                        | cycles), a lost data word in each direction and four lost      |
|                        | ACKs, under traffic. Nothing lost, repeated or counted, and no |
|                        | death. top_drop_short is the same with a 100-cycle cut.        |
+------------------------+----------------------------------------------------------------+
| top_peer_restart       | R3. The endpoint of port 6 restarts, idle and then under       |
|                        | traffic, so the router receives an INIT expecting 0 while up.  |
|                        | The first INIT_ACK of the router is lost. The link retrains    |
|                        | each time (LINK_RETRAIN), without a death, and the ledger      |
|                        | holds.                                                         |
+------------------------+----------------------------------------------------------------+
| top_in_flits_drop      | Port 1 sends one 6-flit VC2 packet to a row, one to a row      |
|                        | whose half is not valid, a path packet with hop0 8 and a path  |
|                        | packet with count 6. Each time IN_PACKETS rises by 1, IN_FLITS |
|                        | by the 6 flits that the endpoint handed to its link, the drop  |
|                        | counter of the case by 1, and every credit comes back. A       |
|                        | 32-flit packet whose endpoint stops after a few flits is then  |
|                        | cut by a packet timer of 64 cycles, and the rest that follows  |
|                        | is counted in IN_FLITS too (IN_TRUNCATION 1, one error end     |
|                        | mark at port 3). A packet stopped in the same way and cut by a |
|                        | restart of port 1 counts its received flits and IN_LINK_CLOSE  |
|                        | 1.                                                             |
+------------------------+----------------------------------------------------------------+
| top_apb_reset_leave    | Under background traffic the host starts a write or a read and |
|                        | leaves it when rst_apb_n falls, in the setup cycle or in one   |
|                        | of the five access cycles, with the pin and PSEL low in the    |
|                        | same cycle. Four configuration registers are written twice at  |
|                        | each phase and read, with ID, at each phase. The access in the |
|                        | first cycle after each APB reset reads the register with four  |
|                        | wait states. A write whose first access cycle was seen (pin    |
|                        | falling in access cycle 2 or later) reads back the new value,  |
|                        | any other the old one. No checker may fire, and nothing is     |
|                        | lost.                                                          |
+------------------------+----------------------------------------------------------------+
| top_death_gap          | Port 4 is up and idle. Its serializer drops the peer's words   |
|                        | after a good control word and puts the peer's latest control   |
|                        | word on the receive pins exactly 248, 255, 256, 257, 258 and   |
|                        | 264 cycles later. PORT_STATUS is read back to back, one read   |
|                        | accepted 272 cycles after the last good word. Gaps up to 256   |
|                        | leave the port live with no death, retrain or INIT. Gaps of    |
|                        | 257 and more (256 silent cycles, four heartbeat periods) must  |
|                        | count one LINK_DEATH and read masked in that read. The gap,    |
|                        | the first reads that show dead and masked and the first INIT   |
|                        | are printed. The link retrains and is re-enabled between       |
|                        | cases.                                                         |
+------------------------+----------------------------------------------------------------+
| top_death_gap_p16,     | HEARTBEAT_PERIOD (P) is set to 16, 135 or 255 in the router    |
| top_death_gap_p135,    | and in every endpoint link at once, after one packet each way  |
| top_death_gap_p255     | on every link. No link may die or retrain on the change. In    |
|                        | the second half of the next 8 x max(P, 64) cycles every idle   |
|                        | router port must send its control words exactly H - 1 cycles   |
|                        | apart, with H = P / 2 rounded down. Port 4 then runs the cases |
|                        | of top_death_gap with gaps of 4P - 8, 4P - 1, 4P, 4P + 1,      |
|                        | 4P + 2 and 4P + 8 cycles and the timed read at 4P + 16. Next   |
|                        | its serializer drops every word for 3P cycles in both          |
|                        | directions, toward the endpoint only and toward the router     |
|                        | only, while ports 2 and 4 stream packets to each other.        |
|                        | Neither side may die, retrain or leave up, and every packet    |
|                        | must arrive once. On an idle link, a drop of 4P cycles toward  |
|                        | the endpoint must kill the endpoint link alone and retrain the |
|                        | router once, with LINK_DEATH unchanged and the port live. A    |
|                        | drop of 4P cycles in both directions must count one LINK_DEATH |
|                        | and leave the port masked. Every loss counter must read zero   |
|                        | at the end.                                                    |
+------------------------+----------------------------------------------------------------+
| top_link_death_p16,    | As top_link_death, at HEARTBEAT_PERIOD 16 or 255 set as in     |
| top_link_death_p255    | top_death_gap_p16. Both directions of port 5 are cut under     |
|                        | background traffic, with port 6 in its link group. The mask    |
|                        | must be read 3P to 4P + 16 cycles after the cut, allowing two  |
|                        | APB reads, and the live bit must fall more than 4P and at most |
|                        | 4P + 16 cycles after the last control word at the receive pin. |
|                        | LINK_REPLAY_UNKNOWN must hold the packets of the router's      |
|                        | replay window while the port is dead. The link stays dead for  |
|                        | 2,600 cycles after the mask and is then restored and           |
|                        | re-enabled. The death ledger of top_death_escape must balance, |
|                        | so every packet is delivered once or counted where             |
|                        | doc/interface.rst places it, and nothing is delivered twice.   |
+------------------------+----------------------------------------------------------------+

The heartbeat period tests read as below on the seeds of dv/top/tests.txt.
Gaps and reads are counted from the last good control word at the receive
pins of port 4. PORT_STATUS is read every 6 cycles, so the first read that
shows the port dead and masked can lie up to 6 cycles after the decision.
Port 5 figures come from the cut under traffic, and the P = 64 row from
top_death_gap. Every drop of 3P cycles was recovered with no death, retrain or
loss, and every drop of 4P cycles killed the side whose receive direction was
cut.

====== ===== =========== ========== ========== =========== ========= ==========
P      H     Idle gap    Longest    Shortest   First read  Port 5    Port 5
                         gap kept   gap fatal  dead and    cut to    control
                                               masked      mask      to live
                                                                     fall
====== ===== =========== ========== ========== =========== ========= ==========
16     8     7           64         65         +68         74        68
64     32    not run     256        257        +260        not run   not run
135    67    66          540        541        +544        not run   not run
255    127   126         1020       1021       +1024       1018      1024
====== ===== =========== ========== ========== =========== ========= ==========

The tail bound of top_group_move follows from the link group rule of
doc/interface.rst. The test takes the death decision D from the APB poll that
first shows the mask, which comes within 16 cycles of D, widened by one poll
period either way. The death closes the group. Port 5 is settled no earlier
than S = 8 x HEARTBEAT_PERIOD + 256 = 768 cycles after its link left up, and
not while a VC0 packet is committed to it. The dead port forwards no flit
after D, so the packet timer cuts every such packet within PACKET_TIMEOUT + 62
= 2,110 cycles of D, and the group opens no later than D + 2,110 + 6. A VC0
packet of the row that enters after the mask can start at the later of its
arrival and that cycle. It then waits for the VC0 flits still in the router
ahead of it: the packets toward the group that arrived before it, the packets
ahead of it on its own input VC, and one packet of every other input for each
round-robin round that its own input needs. Port 6 spends at most one word in
32 on ACKs and one in 64 on heartbeats, so these flits take 64/61 cycles each,
and the idle latency of 9 cycles and one credit loop of 20 cycles are added.
Packets that had left before the start, or that were never delivered whole,
are not charged. Packets ahead on the same input VC toward outputs outside the
group are charged their own length only, because VC0 toward those outputs is
light in this test.

The bound holds while the flow is on port 6. The re-enable of port 5 closes
the group again, and a head routed after it returns to port 5, whose endpoint
still withholds 85% of its VC0 credits, so no figure of the specification
limits its tail. A packet that leaves on port 5 is therefore not held to the
bound when its bound reaches the APB poll that first shows port 5 live. Every
such packet must still be delivered once and in order, and at least one
packet of the row must be checked on port 6.

The death ledger applies the replay-window rule of doc/interface.rst, with
the tracker's own record of the words on the pins. A side whose peer kept its
expected number counts in LINK_REPLAY_TRUNCATED exactly the packets whose head
or single word lies at or after the expected number carried by the peer INIT,
and nothing in LINK_REPLAY_UNRESOLVED. A side whose peer lost it (kept 0)
counts every packet with its head in the window in LINK_REPLAY_UNRESOLVED and
nothing in LINK_REPLAY_TRUNCATED. A port restart of the endpoint keeps its
expected number (top_peer_restart). While the link is dead,
LINK_REPLAY_UNKNOWN bits 7:0 of the router port hold the packets whose head
or single word is in its replay window (top_death_escape, top_group_death,
top_group_vc0_order), and they read 0 after the retrain. The endpoint link is
held to the same rule, and the endpoint model counts the packets it closes
at a lost state as a payload chip's input buffer would. IN_LINK_CLOSE must
equal the packets open at the router input at the death. A packet delivered
intact must not be counted when the peer kept its state, and a lost packet
must not have its head before the expected number unless it was open at the
peer. Every other lost packet must have been routed toward the dead
port, and their number must not exceed the IN_TRUNCATION and DROP_NO_PORT
counts of the router.

link_death_resolve_stale lets side 0 die with one packet in its window, come
back up, carry ten packets and die again with two. A resolve write that
quotes the generation and the peer number read after the first death must
leave both packets unknown and count nothing. A write of the current
generation and number must count both in LINK_REPLAY_TRUNCATED. Neither may
move the expected number of side 0, the generation must have moved between
the deaths, and the peer must read kept 1 while side 0 is dead. mgmt_port
checks that LINK_REPLAY_UNKNOWN reads the kept flag in bit 16 and the
generation in bits 23:20, and that a write passes bits 23:20 to its link.

Each test runs a few tens of thousands of cycles, so rare events are reached
only once or a few times per run. Longer runs with more seeds would add cuts
at every phase of a packet and of a replay, upsets on every state group at
every pipeline phase, error rates down to 1e-6 for millions of cycles with a
measured tail distribution, and deaths of several links of one group.

Top-level route tests
=====================

The route tests of the small build run in the top-level testbench
(dv/top/hmk_top_route_tests.svh) with the bound checkers and the credit
monitor on. They are listed below.

+------------------------+----------------------------------------------------------------+
| Test                   | Stimulus and checks                                            |
+========================+================================================================+
| top_live_drop_restart, | Rows 6 and 7 name port 1 and port 6 as their VC0, escape and   |
| top_live_drop_enable   | minimal port. Every link port keeps two table-addressed        |
|                        | packets of one or two flits queued on each VC, for the two     |
|                        | rows in turn. 120 to 220 cycles after port 6 is live again it  |
|                        | stops being live, 100 times by a restart written to PORT_CTRL  |
|                        | (top_live_drop_restart) or 160 times by clearing its           |
|                        | PORT_ENABLE bit and setting it again 0 to 60 cycles later      |
|                        | (top_live_drop_enable). Every packet must leave once,          |
|                        | uninterleaved, on an output and VC of its own row, and VC0     |
|                        | keeps its order for each source and row. Only packets of row 7 |
|                        | may be lost, and after a restart also packets from port 6.     |
|                        | With PORT_ENABLE, DROP_NO_PORT of each input equals its lost   |
|                        | packets and every other loss counter stays 0. After restarts   |
|                        | the packets lost or cut must not exceed DROP_NO_PORT,          |
|                        | IN_FLUSH, IN_LINK_CLOSE and LINK_REPLAY_TRUNCATED of port 6    |
|                        | and the losses that its endpoint counts.                       |
+------------------------+----------------------------------------------------------------+
| top_vc0_handover_idle  | Row 30 names port 4. Every other link port keeps four VC0      |
|                        | packets of 1 to 8 flits queued to it, and the endpoint of port |
|                        | 4 returns each credit at once. For 4,000 cycles after a        |
|                        | warm-up of 300, every cycle between a VC0 tail and the next    |
|                        | VC0 head on the transmit pins of port 4 must carry a control   |
|                        | word. The test prints the hand-overs, those with idle cycles   |
|                        | and the share of cycles that carry a flit.                     |
+------------------------+----------------------------------------------------------------+

Credit invariant monitor
========================

Every link of the 8-port and 32-port top-level benches and of the fabric
bench carries one credit monitor (dv/common/hmk_credit_monitor.sv), and so
does the link pair of the link testbench, where every link test runs with
it. In each
cycle and for each VC of each direction it checks the credit rule of
doc/interface.rst: the sender's count[v] equals the VC v flits sent and not
yet accepted, plus the receiver's held[v], plus the VC v credits sent back
and not yet accepted. The monitor samples on the falling clock edge, checks
the state of the cycle and then adds the events of the cycle. The words on
the transmit pins were formed in the cycle before, so they are added ahead
of the other events. It stops the
test at the first cycle the sum breaks, with the port, direction, VC, cycle
and terms, and with the last 24 cycles of link words and events.

Each term comes from the place listed below. The router's count[v] and the
pending credits of its link transmitter are in no register, so the first is
rebuilt from the router's unit interfaces and the second from the credits
given to the link and those seen leaving on the pins.

+---------------------------+----------------------------------------------+----------------------------------------------+
| Term                      | Router side                                  | Endpoint side                                |
+===========================+==============================================+==============================================+
| Sender count[v]           | Rebuilt: load from mirror.count at           | The endpoint model's own count               |
|                           | mirror.load, plus txq handshakes, less       |                                              |
|                           | rx_credit                                    |                                              |
+---------------------------+----------------------------------------------+----------------------------------------------+
| Flits sent                | txq handshakes (hmk_txq_if)                  | tx_flit handshakes of the endpoint link      |
+---------------------------+----------------------------------------------+----------------------------------------------+
| Flits accepted            | rx_flit (hmk_flit_if, link to buffer)        | rx_flit of the endpoint link                 |
+---------------------------+----------------------------------------------+----------------------------------------------+
| Buffer part of held[v]    | rx_flit less return_credit (hmk_credit_if)   | rx_flit less return_credit of the endpoint   |
|                           |                                              | link                                         |
+---------------------------+----------------------------------------------+----------------------------------------------+
| Pending part of held[v]   | return_credit less the credits of new data   | The same on the endpoint link                |
|                           | words on link_tx_word                        |                                              |
+---------------------------+----------------------------------------------+----------------------------------------------+
| Credits sent back         | Credits of new data words on link_tx_word    | Credits of new data words on the endpoint    |
|                           |                                              | pins                                         |
+---------------------------+----------------------------------------------+----------------------------------------------+
| Credits accepted          | rx_credit (hmk_credit_if, link to output     | rx_credit of the endpoint link               |
|                           | queue)                                       |                                              |
+---------------------------+----------------------------------------------+----------------------------------------------+

A data word on the transmit pins is new when its sequence number, found from
its CRC-8 (the context of an unaltered word is unique), is the next number of
its stream. Any other data word is a resend and must lie within 128 numbers
behind it. A count load (mirror.load) starts a new stream and restarts the
sender's terms, and the receiver's credits in flight restart at the
receiver's own load. A core reset, a port restart, or a load by a side that
has been up since its last load starts a lost state. A direction is then not
checked until both sides have loaded, and both sides up for 300 cycles
without the second load stops the test. A further load by a side that has
not been up since its last load starts no lost state. A load that a side made
before its peer last left UP came from an older training attempt of the peer
(for example an INIT_ACK in flight across a restart), so that side must load
again. So did a load whose INIT or INIT_ACK (the last good one at the side's
receive pins three or more cycles earlier) carries a training token other
than the one the peer now sends, as when the peer forms an INIT_ACK in its
last cycle up, and that side must load again as well. The data word on the pins in the cycle of a side's own load was formed
while the side was still up, and its credit goes with the discarded replay
buffer (link_restart_draining). A port restart empties
the router's buffer term, and a credit offered to a link in restart is left
out of its pending term. The word formed in the cycle before a restart stays
in the transmit register and never reaches the pins, so a new data word found
there at the start of the restart takes its credit out of the pending term.
A death or a retrain that keeps state changes no term and is checked
through. Every load and the start of every restart are printed as notes.

The monitor also checks, in every cycle:

* every flit and credit accepted was sent, per VC,
* a side never sends a credit its buffer did not return,
* a new data word carries a credit when one has waited more than 8 cycles
  at the transmitter,
* the held counts of each INIT equal the buffer and pending terms of the
  side that sends it,
* the router never sends a flit beyond the credit rule on its rebuilt count.

The buffer's own count (port_ctrl.held) is compared with its buffer term as
well. It may already leave out the credit offered on return_credit in the
same cycle. It is not part of the rule, so a difference is reported once as
a note and counted in the summary line, and the INIT check decides.

In the fabric the routers are separate simulation blocks and only their pins
are seen. A router side then counts its flits and credits from its pins, and
takes a word as accepted when it passes the CRC-8 with the expected number of
its receiver. Its held term is only bounded (0 to 416), the check of a link
between two routers stops at a retrain, and a router's load is not seen.

Fabric tests
============

Topologies
----------

The fabric testbench (dv/fabric) joins four small-build routers link to link.
Each link passes through two serializer models of the top-level testbench,
one per direction, with a latency of 2 to 6 cycles. Ports 1 to 3 of every
router carry an endpoint model, which is enough for both topologies, and the
endpoint on port 1 of router 0 also acts as the flight computer. The two
topologies are listed below.

+----------+----------------------------------------------+---------------------+
| Name     | Links                                        | Endpoints           |
+==========+==============================================+=====================+
| Pairs    | Two links between every pair of routers      | Port 1 of each      |
|          | (ports 2 to 7)                               | router              |
+----------+----------------------------------------------+---------------------+
| Mixed    | Two links on pairs (0,1) and (2,3) on ports  | Ports 1 to 3 of     |
|          | 4 and 5, one link on the other four pairs on | each router         |
|          | ports 6 and 7                                |                     |
+----------+----------------------------------------------+---------------------+

Pairs is the fabric of use case 2 as the requirements state it. Mixed is the
fabric of the architecture. Routers 0 to 3 of the testbench are routers 1 to 4
of the interface specification. The route row of an endpoint is its slot
number (8 times the router plus the port). Escape routes are the direct link
to the router of the destination, which is an up*/down* route from root router
0 in a fully connected fabric. VC0 follows the lowest port of the link group
toward the destination.

Bring-up and checks
-------------------

Every test starts from reset with empty tables, with rst_core_n held low for
200 cycles because the core reset length counter has no reset of its own. The
flight computer brings up each router with path-addressed in-band requests
only: identification, link groups, edge ports, both epochs of every row in
use, and a read of PORT_STATUS until every link port is live. Before its first
request to another router it reads PORT_STATUS of the router 0 port toward
that router until the port is live, because a path packet to a port that is
not live is dropped. The requests to one router are issued in order, and the
four routers are brought up in parallel.

The bring-up time is compared with the bound of the in-band requests section
of the register map. For each router the testbench counts the requests N and
takes the fastest round trip R of its responses. The sum of N x R over the
routers is the time of a bring-up that waits for each response and serves the
routers one after another, and the test fails when the parallel bring-up takes
longer. The largest product of one router and the closest spacing of two
responses to requests posted back to back are printed beside it.

A monitor on the transmit pins of every router checks each flit as follows.

* A table-addressed head leaves on a port and VC that the reference model
  allows for its arrival port, VC and header, under the epoch it carries, or
  on its ingress router under an epoch that was active while it was there.
  Where the row was rewritten while the packet was in the router, the row
  before or after the write must allow the hop, each taken whole.
* Its epoch bit never changes after the ingress router, and a path head
  leaves stripped.
* Flits of two packets never interleave within a VC on any link.
* A router never sends beyond the credit rule. Flits sent less credits
  returned, counted at the pins, never go below zero and are zero on every VC
  of every link once the fabric is idle.

On a link that a test cuts, the monitor takes each flit and credit where the
peer accepts it, that is from a data word whose CRC-8 passes with the expected
number of the receiver, which the monitor counts from reset. A replayed word
is therefore taken once. When an INIT or INIT_ACK with a new training token
reaches the peer, every packet the sender had open on that link is closed in
the monitor. After such a retrain the credits of the link are no longer
summed, because neither count load can be seen at the pins, and the link is
left out of the check at rest. On every other link a NAK, REPLAY or INIT
after bring-up fails the test.

The endpoints check that each packet arrives once, intact, at the endpoint it
was addressed to, and that VC0 packets of one source and destination keep
their order. At the end of an update test the epoch counters of every router
are read in band and compared with the packets the monitor saw stamped and
leaving there. After each update every fault counter that rose is printed
with the undelivered packets that last entered its port.

Every test ends with a drain. Traffic stops, and the testbench waits for
every packet for at most the wait bound W of the update procedure (716,352
cycles with PACKET_TIMEOUT 512), printing the number outstanding every 5,000
cycles. A packet inside a router moves or is cut within one timer period
(PACKET_TIMEOUT plus 62 cycles), so the wait also ends when no flit has
crossed a router pin for two periods. A bulk packet still outstanding then is
taken as cut by its timer if it never left the router it last entered and
IN_TRUNCATION of that input port counts it. It is named, with the flits that
router sent on each output and VC while it waited, and the epoch counters are
checked with it counted as the specification counts it. The test still
fails, because no fabric test allows a loss. Any other outstanding packet
fails the test as lost.

Build
-----

The four routers share one compiled model. hmk_router is a hierarchical
block of the simulator (dv/fabric/hmk_fabric_tb.vlt), so its code is
generated and compiled once, where a flat build repeats it for every
instance. The flight computer's requests are methods of a class, because a
module task is copied into every caller, and those copies once made the
initial block of the testbench a single 7.7 MB function. The testbench
instantiates endpoints on ports 1 to 3 only. The C++ is compiled at -O0,
because the initial block of the testbench is still one large coroutine, and
GCC took over three minutes for the 7.7 MB version at -O1 against 51 seconds
at -O0. The build runs one make job. With two, the generated hierarchical
makefile verilated the router twice at once into the same folder, and the
compile then failed on an unusable precompiled header. The table below gives the generated code and the
build times, all measured on a shared host under heavy load.

+------------------------------------+----------------------+----------------------+
| Item                               | Flat build, before   | Hierarchical build   |
+====================================+======================+======================+
| Generated C++, routers             | 143 MB (four copies) | 73 MB (one copy)     |
+------------------------------------+----------------------+----------------------+
| Generated C++, testbench           | 46 MB                | 21 MB                |
+------------------------------------+----------------------+----------------------+
| Largest function (initial block)   | 7.7 MB               | 3.9 MB               |
+------------------------------------+----------------------+----------------------+
| Clean build, loaded host           | 41 minutes           | Over 20 minutes      |
+------------------------------------+----------------------+----------------------+

The clean hierarchical build at -O0 was stopped by the runner limit of 20
minutes at a load average of 25 to 33 on eight cores, with the router model
compiled and the testbench not yet. Rebuilds after a testbench change took 6
and 12 minutes on the same host. Compiling one 2 MB file of the router model
took 10.7 seconds at -O0, so the 94 MB of the clean build come to about ten
CPU minutes, or about six minutes in two jobs on an idle host. That estimate
has not been confirmed by a run, and the build does not fit the CI budget on
the shared host.

The testbench cannot reach inside the routers, because the simulator does not
allow references into a hierarchical block. Where a fabric test needs a value
inside a router, a bench module is bound into the router's units and compiled
with it, and it takes its orders from plusargs (see fab_update_wrap and
fab_update_head_double below).

Tests
-----

The fabric tests are listed below. ``make fabric`` runs them at full length
from dv/fabric/tests.txt. The cut versions, with shorter windows and one
update, are listed in dv/fabric/ci_tests.txt and run by
``make fabric FABRIC_MANIFEST=dv/fabric/ci_tests.txt``. Neither is part of
``make test``.

+--------------------+--------------------------------------------------------+
| Test               | Stimulus and expected outcome                          |
+====================+========================================================+
| fab_uc2_pairs      | Pairs topology, each endpoint sends 8- to 32-flit      |
|                    | packets on VC2 and VC3 to the endpoint of another      |
|                    | router, first with minimal rows and then with          |
|                    | non-minimal ports added. The accepted rate of both and |
|                    | their ratio are printed, and the ratio is checked      |
|                    | against 1.5.                                           |
+--------------------+--------------------------------------------------------+
| fab_uc2_mixed      | Mixed topology, the same traffic from every endpoint   |
|                    | of router r to the same port of router                 |
|                    | (2, 3, 1, 0)[r], which crosses a single-link pair.     |
|                    | The ratio must reach 1.5. The hint each router heard   |
|                    | on each link, its flits outstanding there and the      |
|                    | shares of bulk packets that took a non-minimal hop or  |
|                    | fell to VC1 are printed.                               |
+--------------------+--------------------------------------------------------+
| fab_update         | Mixed topology, uniform traffic on all four VCs with   |
|                    | PACKET_TIMEOUT 512. The flight computer runs the       |
|                    | update procedure of the interface specification, with  |
|                    | the wait bound cut to 20,000 cycles, moving VC0 and    |
|                    | the minimal ports of router 0 toward router 2 onto the |
|                    | links to router 1. Requests to routers 0 and 2 travel  |
|                    | on VC1 and those to routers 1 and 3 on VC0, all        |
|                    | path-addressed. Right after the flip a bulk row of     |
|                    | router 1 is rewritten in the half that went inactive,  |
|                    | while packets of the old epoch still use it. The       |
|                    | flight computer keeps reading the epoch counters for   |
|                    | 1,224 cycles past the balance, longer than the         |
|                    | timeout, before it clears the hold, and no held VC0    |
|                    | packet may be cut. The same row is then rewritten in   |
|                    | its active half under traffic. After the release the   |
|                    | old epoch is retired, its shortfall growth is checked  |
|                    | against the fault sums, read through the APB slave of  |
|                    | each router, and its shortfalls are kept for the next  |
|                    | update on that epoch. Bring-up time, update time, time |
|                    | to balance and the slowest response to a request sent  |
|                    | during the hold are printed.                           |
+--------------------+--------------------------------------------------------+
| fab_update_wrap    | fab_update with every epoch counter of every router    |
|                    | preset to 0xFFFF_FFC0 right after reset, so that the   |
|                    | counters pass through zero while the update runs. The  |
|                    | balance must be found modulo 2^32, each counter must   |
|                    | read its preset plus the packets the monitor counted,  |
|                    | and at least one counter must have wrapped.            |
+--------------------+--------------------------------------------------------+
| fab_update_head\   | fab_update with three updates and the wait bound cut   |
| _double            | to 8,000 cycles. In the first update, after S0 is      |
|                    | read, the flight computer sends one 4-flit VC0 packet  |
|                    | to router 1, and a double-bit upset is made in its     |
|                    | head once router 1 has stored it, after router 0       |
|                    | stamped it with the old epoch. The old epoch's VC0     |
|                    | sums must stay exactly one apart until the bound, no   |
|                    | other old-epoch VC0 packet may be inside the fabric at |
|                    | the release, and the packet must be neither delivered  |
|                    | nor cut. IN_HEAD_DISCARD of the receiving port must    |
|                    | read 1, and the shortfall and S1 - S0 must each grow   |
|                    | by exactly one. The third update retires the same      |
|                    | epoch and must balance on the kept shortfalls. Every   |
|                    | other check of fab_update applies.                     |
+--------------------+--------------------------------------------------------+
| fab_update_timer\  | fab_update on seed 206, in which a bulk packet is cut  |
| _cut               | by its timer at router 1 after the hold is cleared.    |
|                    | Every check of fab_update applies, so the cut fails    |
|                    | the test.                                              |
+--------------------+--------------------------------------------------------+
| fab_update\        | fab_update on seed 206 with PACKET_TIMEOUT left at its |
| _default\          | reset value of 2,048 cycles, and the hold kept 4,296   |
| _timeout           | cycles past the balance (twice the timeout and 200     |
|                    | cycles). It shows whether the cut in                   |
|                    | fab_update_timer_cut depends on the timeout of 512     |
|                    | cycles. Every check of fab_update applies.             |
+--------------------+--------------------------------------------------------+
| fab_group_death    | Mixed topology with PACKET_TIMEOUT 512. The six        |
|                    | endpoints of routers 0 and 1 send 1- to 8-flit VC0     |
|                    | packets to random endpoints of the other router, and   |
|                    | each holds back half of its VC0 credits, so VC0 queues |
|                    | up in both routers behind port 4, the VC0 port of      |
|                    | every row across the group. After 2,000 cycles both    |
|                    | directions of the port 4 link are cut. Both ports must |
|                    | be masked, with packets in a replay window, and VC0    |
|                    | must reach port 5 of each router within 256 + 16 +     |
|                    | max(S, PACKET_TIMEOUT + 62) + 6 cycles of the cut,     |
|                    | plus 200 cycles of slack. The cut is lifted 600 cycles |
|                    | after that bound. The link must retrain to up and      |
|                    | masked with LINK_REPLAY_UNKNOWN at 0, and after a      |
|                    | re-enable at both ends VC0 must return to port 4.      |
|                    | LINK_DEATH of port 4 must read 1 at both ends. VC0 per |
|                    | source and destination must keep its order, a packet   |
|                    | may be lost or cut only if it crossed the group and    |
|                    | was queued before the bound, and the loss counters of  |
|                    | both routers must sum to at least the packets lost or  |
|                    | cut. The VC0 packets on each group link before, during |
|                    | and after the outage, and the longest and mean VC0     |
|                    | wait from the ingress pins to the tail, also by the    |
|                    | phase in which each packet entered, are printed.       |
+--------------------+--------------------------------------------------------+
| fab_group_oneway   | fab_group_death with only the direction from router 0  |
|                    | to router 1 cut. Router 1 must decide the death        |
|                    | (LINK_DEATH 1) and router 0 must mask port 4 S cycles  |
|                    | after the INIT of router 1 reached it, with LINK_DEATH |
|                    | at 0. The bound for VC0 on port 5 is S cycles longer.  |
+--------------------+--------------------------------------------------------+
| fab_group_short    | fab_group_death with both directions cut for 152       |
|                    | cycles, below 3 x HEARTBEAT_PERIOD. Port 4 must stay   |
|                    | live at both ends, no retrain may start, a replay must |
|                    | be counted, no VC0 packet may take port 5, and nothing |
|                    | may be lost or counted as lost.                        |
+--------------------+--------------------------------------------------------+

The lengths of both versions are given below.

+--------------------+---------------------------+---------------------------+
| Test               | make fabric (tests.txt)   | Cut (ci_tests.txt)        |
+====================+===========================+===========================+
| fab_uc2_pairs      | Window 20,000 cycles      | Window 4,000 cycles       |
+--------------------+---------------------------+---------------------------+
| fab_uc2_mixed      | Window 20,000 cycles      | Window 4,000 cycles       |
+--------------------+---------------------------+---------------------------+
| fab_update         | Window 8,000 cycles,      | Window 2,000 cycles,      |
|                    | three updates             | one update                |
+--------------------+---------------------------+---------------------------+
| fab_update_wrap    | Cut version only          | Window 2,000 cycles,      |
|                    |                           | one update                |
+--------------------+---------------------------+---------------------------+
| fab_update_head\   | Cut version only          | Window 2,000 cycles,      |
| _double            |                           | three updates             |
+--------------------+---------------------------+---------------------------+
| fab_update_timer\  | Cut version only          | Window 2,000 cycles,      |
| _cut               |                           | one update                |
+--------------------+---------------------------+---------------------------+
| fab_update\        | Cut version only          | Window 2,000 cycles,      |
| _default\          |                           | one update                |
| _timeout           |                           |                           |
+--------------------+---------------------------+---------------------------+
| fab_group_death,   | Cut version only          | 2,000 cycles before the   |
| fab_group_oneway,  |                           | cut and 2,000 after the   |
| fab_group_short    |                           | link is back              |
+--------------------+---------------------------+---------------------------+

The full-length runs carry the suffix _full in their names.

Results
-------

The fabric tests ran on three builds of the bench, all on the same RTL. The
first build is the bench as it was before the bring-up fix (reset held for 10
cycles and no wait for router 0's link ports). The second adds the fix and
fab_update_head_double, and the final one only changes a printed figure.
fab_uc2_pairs, fab_uc2_pairs_full and fab_uc2_mixed_full were not rerun on
the final bench. The verdicts are listed below. Runs shared the host with other builds at a load
of 15 to 35 on eight cores and simulated 27 to 35 cycles per second each.

+-------------------------+----------------+-------------+-----------------------------+
| Test                    | Manifest       | Bench       | Verdict                     |
+=========================+================+=============+=============================+
| fab_uc2_pairs           | ci_tests.txt   | Before fix  | Fail, ratio 1.01 (listed)   |
+-------------------------+----------------+-------------+-----------------------------+
| fab_uc2_mixed           | ci_tests.txt   | Before fix  | Fail at bring-up, ratio     |
|                         |                |             | 1.65                        |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update              | ci_tests.txt   | Before fix  | Fail at bring-up, update    |
|                         |                |             | checks passed               |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update_wrap         | ci_tests.txt   | Before fix  | Pass                        |
+-------------------------+----------------+-------------+-----------------------------+
| fab_uc2_pairs_full      | tests.txt      | Before fix  | Fail at bring-up, ratio     |
|                         |                |             | 1.00 (listed)               |
+-------------------------+----------------+-------------+-----------------------------+
| fab_uc2_mixed_full      | tests.txt      | Before fix  | Pass, ratio 1.66            |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update_full         | tests.txt      | Before fix  | Fail at bring-up, update    |
|                         |                |             | checks passed               |
+-------------------------+----------------+-------------+-----------------------------+
| fab_uc2_pairs           | ci_tests.txt   | Fixed       | Fail, ratio 1.00 (listed)   |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update_head_double  | ci_tests.txt   | Fixed       | Pass                        |
+-------------------------+----------------+-------------+-----------------------------+
| fab_uc2_mixed           | ci_tests.txt   | Final       | Pass, ratio 1.68            |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update              | ci_tests.txt   | Final       | No verdict, stopped         |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update_wrap         | ci_tests.txt   | Final       | Pass                        |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update_head_double  | ci_tests.txt   | Final       | Pass                        |
+-------------------------+----------------+-------------+-----------------------------+
| fab_update_full         | tests.txt      | Final       | Pass                        |
+-------------------------+----------------+-------------+-----------------------------+

Each failure at bring-up had the same cause. The flight computer's endpoint
link came up before router 0's links to the other routers, and the first
request to two or three of the remote routers reached router 0 while its port
toward them was not live. Router 0 dropped these path packets and counted them
in DROP_NO_PORT, as doc/interface.rst states, and the testbench waited 20,000
cycles for each missing response. The rest of those tests ran, and every check
after the bring-up passed. The testbench now waits for the port to be live, as
given in section Bring-up and checks.

The figures are listed below. Rates are in flits per cycle per endpoint.

+--------------------------------------------+-----------+--------------------+
| Figure                                     | Value     | Target             |
+============================================+===========+====================+
| fab_uc2_mixed_full rate, minimal rows      | 0.320     |                    |
+--------------------------------------------+-----------+--------------------+
| Same, non-minimal ports added              | 0.531     |                    |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_mixed_full ratio                   | 1.66      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_mixed ratio (cut, before fix)      | 1.65      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| Bulk packets that fell to VC1, minimal and | 0.476 and |                    |
| non-minimal rows (fab_uc2_mixed_full)      | 0.085     |                    |
+--------------------------------------------+-----------+--------------------+
| Bulk packets with a non-minimal hop        | 0.525     |                    |
| (fab_uc2_mixed_full)                       |           |                    |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_pairs_full rate, minimal and       | 0.938 and |                    |
| non-minimal rows                           | 0.934     |                    |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_pairs_full ratio                   | 1.00      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_mixed ratio (cut, final bench)     | 1.68      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_mixed ratio (cut, current RTL)     | 1.66      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| fab_uc2_pairs ratio (cut, current RTL)     | 1.01      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| fab_update_full, update from clone to      | 5,864 to  |                    |
| release, three updates (final bench)       | 6,292     |                    |
|                                            | cycles    |                    |
+--------------------------------------------+-----------+--------------------+
| fab_update_full, hold set to VC0 balance   | 832 to    |                    |
|                                            | 996       |                    |
|                                            | cycles    |                    |
+--------------------------------------------+-----------+--------------------+
| fab_update_full, slowest response to a     | 219       |                    |
| request sent during the hold               | cycles    |                    |
+--------------------------------------------+-----------+--------------------+
| fab_update_head_double, hold set to        | 8,632     |                    |
| release with the lost packet (bound 8,000) | cycles    |                    |
+--------------------------------------------+-----------+--------------------+
| fab_update_head_double, third update, hold | 754       |                    |
| set to VC0 balance on the kept shortfall   | cycles    |                    |
+--------------------------------------------+-----------+--------------------+

In fab_update_full on the final bench every one of 40,535 packets was
delivered once over three updates, none was cut, 79,641 hops were legal
under exactly one epoch, no VC0 packet was reordered, and the epoch counters
of all four routers matched the packets the monitor saw. 1,933 VC0 packets
waited at ingress longer than PACKET_TIMEOUT under the hold without being
cut. The run on the bench before the fix passed the same update checks
(37,850 packets, 1,840 held past the timeout). fab_update_wrap found every
one of the 32 epoch counters wrapped and the old epoch balanced modulo 2^32.

The runs above were made before the route and switch changes now on the
RTL. The cut manifest was run again on the current RTL with the bench that
bounds its drain, each test from the binary built by ``make fabric``, and
fab_update also on seeds 207 and 208. Their verdicts are listed below.
fab_uc2_pairs_full, fab_uc2_mixed_full and fab_update_full were not rerun.

+-------------------------+----------------+-----------------------------------+
| Test                    | Seed           | Verdict                           |
+=========================+================+===================================+
| fab_uc2_pairs           | 201            | Fail, ratio 1.01 (0.926 and 0.935 |
|                         |                | flits per cycle, listed)          |
+-------------------------+----------------+-----------------------------------+
| fab_uc2_mixed           | 202            | Pass, ratio 1.66                  |
+-------------------------+----------------+-----------------------------------+
| fab_update              | 203            | Pass, no timer cut                |
+-------------------------+----------------+-----------------------------------+
| fab_update              | 207, 208       | Pass, no timer cut                |
+-------------------------+----------------+-----------------------------------+
| fab_update_wrap         | 204            | Pass                              |
+-------------------------+----------------+-----------------------------------+
| fab_update_head_double  | 205            | Pass                              |
+-------------------------+----------------+-----------------------------------+
| fab_update_timer_cut    | 206            | Failed on the two trees before    |
|                         |                | this release with one bulk packet |
|                         |                | cut by its timer and counted;     |
|                         |                | passes on this release with no    |
|                         |                | cut                               |
+-------------------------+----------------+-----------------------------------+

On the earlier RTL the cut fab_update (seed 203) retired the old epoch with a
shortfall of 0 while the fault sum rose from 0 to 1, and then printed nothing
for over 15 minutes. On the current RTL seed 203 passes and seed 206 shows the
same signs, which the bench now traces. Packet 8000162b, a 7-flit VC3 packet
from router 1 port 3 to router 2 port 2, took a non-minimal hop to router 0.
Router 0 sent it back to router 1 on the new rows that move its traffic for
router 2 onto the links to router 1, and it entered router 1 on port 5 at
cycle 11,625, just after the hold was cleared. Its only ports there are VC2,
VC3 and VC1 on port 6, the single link to router 2. In the 575 cycles that
followed, port 6 sent 365 VC0 flits and 99 bulk flits. The head was then discarded at the input and counted in
IN_TRUNCATION of router 1 port 5, and LEFT_ALL of epoch 1 on router 1 counted
it, as the interface specification states for a packet removed by its timer
on a router after its ingress router. The sums of the update therefore met,
and the fault sum rose by one. The old drain then waited its fixed 60,000
cycles for the packet, which at the 27 to 56 cycles per second of this bench
is 18 to 37 minutes without a message. The bench now ends the drain after two
timer periods with no flit on a router pin and names the packet. A trace of
router 1 showed the head moving to VC1 of port 6 after ESCAPE_WAIT and waiting
there behind VC1 packets from endpoint inputs, which the released VC0 traffic
slowed at their own inputs, while VC3 of port 6 stood free. The design follows
the specification here, and the test fails because use case 5 allows no loss.

Both seed 206 tests were then run from one build of the bench by ``make fabric
FABRIC_MANIFEST=dv/fabric/ci_tests.txt`` on the present RTL. Their figures are
listed below.

+----------------------------------------+--------------------+--------------------+
| Figure                                 | fab_update_timer\  | fab_update\        |
|                                        | _cut               | _default\          |
|                                        |                    | _timeout           |
+========================================+====================+====================+
| PACKET_TIMEOUT                         | 512 cycles         | 2,048 cycles       |
|                                        |                    | (reset value)      |
+----------------------------------------+--------------------+--------------------+
| Hold kept past the VC0 balance, as set | 1,224 cycles       | 4,296 cycles       |
| by the bench                           |                    |                    |
+----------------------------------------+--------------------+--------------------+
| Hold set to VC0 balance                | 810 cycles         | 840 cycles         |
+----------------------------------------+--------------------+--------------------+
| Hold set to release                    | 2,545 cycles       | 5,518 cycles       |
+----------------------------------------+--------------------+--------------------+
| Update, clone to release               | 5,717 cycles       | 8,830 cycles       |
+----------------------------------------+--------------------+--------------------+
| Slowest response to a request sent     | 121 cycles         | 184 cycles         |
| during the hold                        |                    |                    |
+----------------------------------------+--------------------+--------------------+
| Packets sent, delivered and cut        | 10,303, 10,302 and | 10,928, 10,928 and |
|                                        | 1                  | 0                  |
+----------------------------------------+--------------------+--------------------+
| VC0 packets held at ingress past       | 664                | 573                |
| PACKET_TIMEOUT + 62 cycles             |                    |                    |
+----------------------------------------+--------------------+--------------------+
| Verdict                                | Fail (listed)      | Pass               |
+----------------------------------------+--------------------+--------------------+

The packet cut in fab_update_timer_cut is no longer the VC3 head traced above.
A 3-flit VC1 packet from the endpoint of router 1 port 3 had sent its head on
port 6 toward router 2 when its timer expired at that input. The rest of the
packet was replaced by an error end mark, which reached the endpoint of router
2 port 1, and IN_TRUNCATION of router 1 port 3 read 1. The other errors of the
run follow from this cut, namely the undelivered packet, LEFT_ALL of epoch 1
on router 2 one above the count of the bench, and the IN_TRUNCATION read. With
PACKET_TIMEOUT at its reset value the same update on the same seed cut
nothing, so on this seed the cut depends on the shortened timeout. The longer
hold of the second run also changes the traffic after the release, and the
wait of the cut packet at its input was not traced.

In fab_update_head_double the marked head was stored in the RAM of router 1
port 4 and hit there. Its packet was neither delivered nor cut, IN_HEAD_DISCARD
of that port read 1, and the fault sum went from 0 to 1. The old epoch's VC0
sums stayed one apart (stamped 0x35B, left 0x35A) for the 8,000-cycle bound,
while 172 requests of the flight computer were answered during the hold. No
other old-epoch VC0 packet was inside the fabric at the release. The epoch
was retired with both kept shortfalls at 1. The second update balanced at 0,
and the third, on the same epoch, balanced at 1 after 754 cycles. The other
28,295 packets were delivered once and no VC0 packet was reordered.

fab_uc2_pairs gives the same rate with both tables, because the two minimal
links of every pair already carry the whole offered load. The requirement's
fabric therefore cannot show the 1.5 ratio, and the test is listed as a known
failure for that reason.

The update tests rewrite a bulk row of router 1 under traffic, in the half
that went inactive and then in the active half, and count the lookups that
met a write of that row. Each such hop must be legal under the old or the
new row taken whole. The counts are listed below. A lookup legal under both
rows took a hop that the rewrite keeps (an escape or VC0 hop). The tests count
these lookups but do not require any, and the counts are not split by half.

+-------------------------+----------------+----------------+-------------+
| Test (final bench)      | Old row only   | New row only   | Either row  |
+=========================+================+================+=============+
| fab_update_full         | 2              | 4              | 10          |
+-------------------------+----------------+----------------+-------------+
| fab_update_wrap         | 1              | 2              | 4           |
+-------------------------+----------------+----------------+-------------+
| fab_update_head_double  | 0              | 0              | 9           |
+-------------------------+----------------+----------------+-------------+

Link group results
------------------

fab_group_death, fab_group_oneway and fab_group_short were run from one build
of the bench by ``make fabric FABRIC_MANIFEST=dv/fabric/ci_tests.txt``,
together with fab_update_default_timeout, which passed again with the figures
given above. Each took 3 to 4 minutes of simulation after a build of 11
minutes. The three group tests pass. Their figures are listed below, with
routers 0 and 1 given in that order. The phases are split at the cut and at
the cycle in which both ends read port 4 live again.

+-----------------------------------------+-----------------+-----------------+-----------------+
| Figure                                  | fab_group_death | fab_group\      | fab_group_short |
|                                         |                 | _oneway         |                 |
+=========================================+=================+=================+=================+
| Cycles from reset to the end            | 17,028          | 18,007          | 16,585          |
+-----------------------------------------+-----------------+-----------------+-----------------+
| VC0 packets sent, delivered and cut     | 2,000, 1,995    | 2,209, 2,186    | 1,880, 1,880    |
|                                         | and 2           | and 2           | and 0           |
+-----------------------------------------+-----------------+-----------------+-----------------+
| VC0 packets inside each router that     | 94 and 84       | 100 and 87      | 92 and 92       |
| arrived on port 4, at the cut           |                 |                 |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Packets in the replay window of port 4  | 2 and 2         | 0 and 2         | No death        |
| at the death (LINK_REPLAY_UNKNOWN)      |                 |                 |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Cut to port 4 masked, read by APB       | 280 and 280     | 1,128 and 280   | Never masked    |
+-----------------------------------------+-----------------+-----------------+-----------------+
| INIT of router 1 at router 0 to port 4  |                 | 781 (S is 768)  |                 |
| masked there                            |                 |                 |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Cut to the first VC0 packet on port 5   | 1,049 and 1,049 | 1,130 and 1,053 | None            |
| (bound)                                 | (1,262)         | (2,030)         |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Cut lifted to port 4 up and masked      | 160             | 176             |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| VC0 packets on router 0 port 4 before,  | 290, 1 and 502  | 296, 1 and 521  | 301, 136 and    |
| during and after the outage             |                 |                 | 509             |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Same, router 0 port 5                   | 0, 194 and 0    | 0, 267 and 1    | 0, 0 and 0      |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Same, router 1 port 4                   | 302, 1 and 510  | 308, 1 and 501  | 300, 138 and    |
|                                         |                 |                 | 496             |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Same, router 1 port 5                   | 0, 196 and 1    | 0, 291 and 1    | 0, 0 and 0      |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Longest and mean VC0 wait, ingress pins | 3,954 and 2,507 | 3,800 and 2,594 | 3,670 and 2,541 |
| to tail (cycles)                        |                 |                 |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Longest VC0 wait of packets that        | 3,954, 3,860    | 3,800, 3,703    | 3,642, 3,667    |
| entered before, during and after the    | and 3,859       | and 3,710       | and 3,670       |
| outage (cycles)                         |                 |                 |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| Packets lost or cut, loss counters      | 5 and 6         | 23 and 25       | 0 and 0         |
| summed over both routers                |                 |                 |                 |
+-----------------------------------------+-----------------+-----------------+-----------------+
| LINK_DEATH of port 4                    | 1 and 1         | 0 and 1         | 0 and 0         |
+-----------------------------------------+-----------------+-----------------+-----------------+
| LINK_REPLAY of port 4                   | 0 and 0         | 1 and 0         | 1 and 1         |
+-----------------------------------------+-----------------+-----------------+-----------------+

The waits are set by the endpoints, which return half of their VC0 credits,
so VC0 queues up deep in both routers. fab_group_short, whose link never
leaves up, has the same mean wait as the two tests with a death, and in no
test did packets that entered during the outage wait longer than those that
entered before the cut.

In fab_group_death the loss counters read IN_TRUNCATION 1 on ports 1 and 2
of router 0 and on ports 1 and 3 of router 1, and IN_LINK_CLOSE 1 on port 4
of each router. Three packets were never delivered and two arrived cut with
an error end mark, so one packet is counted twice, as the interface
specification allows for a packet cut by its timer after its head had left.
Both replay windows resolved to packets before the expected number of the
peer, and LINK_REPLAY_TRUNCATED stayed at 0. In fab_group_oneway router 0
counted 19 packets in LINK_REPLAY_TRUNCATED, the packets it sent into the
cut after the last word router 1 accepted, and one in DROP_NO_PORT.

The packet counted on port 4 of each router during the outage in the two
death tests was accepted by the peer after the cut, because the monitor
counts a packet where its head is accepted. At most one VC0 packet per router
was counted on port 5 after the return. It left after the poll had found
port 4 live at both ends, and it kept its order.

Bring-up time
-------------

Every fabric test prints its bring-up time against the bound of the in-band
requests section of the register map, as listed below for the fixed bench.
Router 0 serves the flight computer's PORT_STATUS reads for the other routers
as well, so it has the most requests.

+-----------------------------------------------+-----------+-----------+
| Figure                                        | Pairs     | Mixed     |
+===============================================+===========+===========+
| Requests, all routers                         | 259       | 635       |
+-----------------------------------------------+-----------+-----------+
| Fastest round trip, router 0 and routers 1    | 29, 48 to | 28, 46 to |
| to 3 (cycles)                                 | 54        | 54        |
+-----------------------------------------------+-----------+-----------+
| Sum of requests times round trip (cycles)     | 11,799    | 28,050    |
+-----------------------------------------------+-----------+-----------+
| Largest product of one router (cycles)        | 3,456     | 8,532     |
+-----------------------------------------------+-----------+-----------+
| Bring-up measured (cycles)                    | 2,354     | 4,859     |
+-----------------------------------------------+-----------+-----------+
| Closest spacing of two responses (cycles)     | 6         | 6         |
+-----------------------------------------------+-----------+-----------+

The pairs column is from fab_uc2_pairs and the mixed column from
fab_uc2_mixed, both from make fabric FABRIC_MANIFEST=dv/fabric/ci_tests.txt.
The other mixed-fabric tests took 4,794 to 5,022 cycles against sums of
27,753 to 29,670. The bring-up takes a sixth to a fifth of the sum and
less than the largest product of one router, because the five requests of
a row write are posted back to back and their round trips overlap. Two
responses of one router then leave 5 or 6 cycles apart. The
measured time includes the link training after reset.

Not covered
-----------

The epoch counters cannot be brought near their wrap from the ports, because
they are never cleared and a write to them is an error, and the testbench
cannot reach inside the compiled router model. fab_update_wrap therefore
binds a bench module into the counter block of every router
(dv/fabric/hmk_fabric_preset.sv), which forces the next value of each epoch
counter to the +epoch_preset value for two cycles after reset and then
releases it. fab_update_head_double binds a bench module into every input
buffer (dv/fabric/hmk_fabric_head_upset.sv). When +head_upset names a packet,
it flips two data bits of that packet's head in the RAM word or staging
register that stored it, in the falling half of the storing cycle. Only a head
whose epoch bit reads 0 is hit, and the packet is sent with the bit set, so
the copy at the ingress edge port is passed over and the copy stamped with
epoch 0 is hit at the next router. Bit errors on fabric links, a port
restart, PORT_ENABLE and LINK_GROUP changes under fabric traffic, and link
deaths outside the group of routers 0 and 1 are not run.

Large build
===========

The large-build tests run the top-level testbench of the small build with
HMK_LARGE defined (file list dv/top/top_large_tb.f), so the endpoints,
serializer models, reference model and scoreboard are the same. The tests are
written in dv/top/hmk_top_large_tests.svh and read only the pins and the
registers, except that large_upset flips bits inside the switch core. Each one ends with the drain of the testbench, which checks that
every packet was delivered once and in order per VC0 source, that no flits of
two packets interleave within a VC, and that every endpoint credit count is
back at zero. large_death_hold is the exception. Its link stays cut to the
end, so it checks itself that every packet not bound for the dead port
arrives.

``make large`` runs every large-build test from dv/top/large_tests.txt.
``make test``, and so CI, runs three of them from dv/top/large_ci_tests.txt
on the same seeds: large_latency, large_vc0_load and large_uniform. Every
test runs a cut version by default, and the plusarg +full selects the full
lengths given in the last column (for example
``build/tests/hmk_top_tb/top_large_tb/sim +test=large_uniform +seed=203
+full`` after ``make large``). In CI, large_latency therefore checks 8 of the
31 permutations, and large_vc0_load and large_uniform run for 3,000 cycles
instead of 20,000. ``make large TESTS=<name>`` runs one test. The tests are
listed below with their default and +full lengths.

+---------------------+--------------------------------------------+------------------------------------+----------------------+
| Test                | Stimulus                                   | Seen at the ports                  | Default, +full       |
+=====================+============================================+====================================+======================+
| large_latency       | One VC0 packet at a time per subswitch     | Receive pin to transmit pin of     | 8 of the 31          |
|                     | row, each round a permutation of inputs to | each head, at most 14 cycles       | permutations (248    |
|                     | outputs, logical and path heads            |                                    | pairs), all 961      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_vc0_load      | Use case 1: every input keeps all bulk VCs | Receive pin of each 8-flit VC0     | 3,000 cycles, 20,000 |
|                     | busy, VC0 8-flit packets at about 10% per  | head to transmit pin of its tail,  |                      |
|                     | port, 20% of bulk credits withheld         | at most 60 cycles, distribution    |                      |
|                     |                                            | printed                            |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_uniform       | Use case 2: every input saturated with     | Flits per cycle on each transmit   | 3,000 cycles, 20,000 |
|                     | 8- to 32-flit bulk packets to uniformly    | pin over the window, at least 0.80 |                      |
|                     | random other ports, sinks never stall      | averaged over the 31 outputs, the  |                      |
|                     |                                            | lowest output printed beside it    |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_hotspot       | All 31 inputs send VC0 to port 20, a burst | Delivery once and in order per     | 6 packets per input, |
|                     | first, then paced packets while the sink   | input, output utilization and tail | 40                   |
|                     | withholds and stops VC0 credits            | latency printed                    |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_stream        | One input VC2 per row streams 32-flit path | Idle cycles on the transmit pin    | 1,000 cycles per     |
|                     | packets through one subswitch, four        | inside a packet while more than 24 | phase, 6,000         |
|                     | phases cover all sixteen                   | stream flits are inside the        |                      |
|                     |                                            | router, at least 0.99 flits per    |                      |
|                     |                                            | cycle within packets               |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_vc0_past_bulk | Bulk from five inputs (two in the row of   | VC0 8-flit tails at most 60 cycles | 3 phases, 12         |
|                     | the target) to port 20, whose bulk credits | after their heads arrived. A bulk  |                      |
|                     | are stopped, throttled and free in turn,   | packet may be missing 8,000 cycles |                      |
|                     | and VC0 from three inputs                  | after the traffic stops only when  |                      |
|                     |                                            | IN_TRUNCATION of its input counts  |                      |
|                     |                                            | exactly the missing ones           |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_pool_credits  | Each VC of stalled port 13 fed from a      | The endpoint fails any flit beyond | 40 releases, 400     |
|                     | different subswitch row, credits then      | the credit rule, and the stalled   |                      |
|                     | released one or two at a time              | port must hold exactly 512 flits   |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_escape_hold   | Packet A (input 3, VC2) stopped on port 13 | B leaves on port 14, VC1, within   | Same                 |
|                     | with its last 3 flits past the input, both | 264 cycles while A is still        |                      |
|                     | adaptive VCs of port 13 owned, packet B    | stopped                            |                      |
|                     | behind A escapes to port 14 in the same    |                                    |                      |
|                     | column                                     |                                    |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_death_hold    | Packet A (input 26, VC2) committed to port | Live bit of port 13 cleared 257 to | Same                 |
|                     | 13 and stopped on credits after 8 flits,   | 272 cycles after the last control  |                      |
|                     | packet B behind it for port 14, then the   | word at its receive pin. A still   |                      |
|                     | link of port 13 cut both ways and left cut | committed 400 cycles after the     |                      |
|                     |                                            | death, IN_TRUNCATION[26] 0, then   |                      |
|                     |                                            | exactly 1 by the packet timeout    |                      |
|                     |                                            | after the cut, B delivered after   |                      |
|                     |                                            | it, all other traffic delivered    |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_death_return  | As large_death_hold with PACKET_TIMEOUT    | A held while dead as above, then   | Same                 |
|                     | 4,096, and the link restored 400 cycles    | B delivered and A's input VC freed |                      |
|                     | after the death, then the port re-enabled  | once the link is up, IN_TRUNCATION |                      |
|                     |                                            | 0 past the timeout, a new packet   |                      |
|                     |                                            | to port 13 delivered, drain        |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+
| large_upset         | Use case 4: traffic as in large_vc0_load,  | Every packet delivered once and    | 300 flips, same      |
|                     | one flip every 10 to 20 cycles in each of  | unchanged, VOTE_CORRECTED rises by |                      |
|                     | 21 voted switch groups (one in four held 2 | the cycles with a wrong copy,      |                      |
|                     | to 4 cycles), the order matrices, age      | OUT_ECC_CORRECTED of ports 5, 17   |                      |
|                     | fields and a column pointer, and column    | and 26 by the words flipped there, |                      |
|                     | register words of ports 5, 17 and 26       | no other error counter moves       |                      |
+---------------------+--------------------------------------------+------------------------------------+----------------------+

Build
-----

The generated model of the 32-port bench is large because Verilator writes
the logic of every instance separately. It unrolled each procedural loop once
per port, subswitch and endpoint, which gave about 290 MB of C++. The file
list therefore passes ``--unroll-count 1``, which keeps loops rolled and cuts
the model to about 235 MB with no change to the RTL or the bench. The model
has since grown to 376 MB of C++ with loops rolled, and it is compiled at -O0
(see the top-level builds under continuous integration). Hierarchical verilation of hmk_subswitch, which would compile
one subswitch for all sixteen, was tried and rejected, because Verilator 5.052
still inlines a parameterized hierarchical block in the final model. The build
times measured on the shared host, with two make jobs and a load average
between 15 and 35, are given below.

+--------------------------------------+------------------------+--------------------+
| Bench and options                    | Verilation             | Whole build        |
+======================================+========================+====================+
| 32-port top, loops unrolled, -Os     | about 5 min            | not finished after |
|                                      |                        | 37 min of C++      |
+--------------------------------------+------------------------+--------------------+
| 32-port top, loops unrolled, -O0     | about 5 min            | about 25 min       |
+--------------------------------------+------------------------+--------------------+
| 32-port top, loops rolled, -O1       | 3.5 min                | 26 min             |
+--------------------------------------+------------------------+--------------------+
| Crossbar unit, loops unrolled, -O0   | 7.9 min (85 MB of C++) | about 15 min       |
+--------------------------------------+------------------------+--------------------+
| Crossbar unit, loops rolled, -O1     | 10 s (17 MB of C++)    | 2.7 min            |
+--------------------------------------+------------------------+--------------------+
| 32-port top, loops rolled, -O1, load | 3.5 min                | 30 to 34 min       |
| average 15 to 20                     |                        |                    |
+--------------------------------------+------------------------+--------------------+
| 32-port top, loops rolled, -O0 (376  | 12 min                 | 38 min             |
| MB of C++), load average 15 to 21    |                        |                    |
+--------------------------------------+------------------------+--------------------+
| Crossbar unit, loops rolled, -O1,    |                        | 135 s              |
| load average about 15                |                        |                    |
+--------------------------------------+------------------------+--------------------+
| Crossbar unit, as above with         |                        | 229 s              |
| hmk_subswitch, hmk_column and        |                        |                    |
| hmk_credit_assign as hierarchical    |                        |                    |
| blocks                               |                        |                    |
+--------------------------------------+------------------------+--------------------+

Hierarchical blocks also cost build time at the unit level, because each
block is verilated and compiled with its own precompiled header while the
wrapper of every instance stays in the final model. The 32-port build does
not fit the ten minutes that CI aims at. Three of its tests still run in
``make test``, so that CI builds the 32-port bench and checks the latency and
load figures of the large build. The crossbar unit bench runs in CI, and its
twelve tests with the build take about 4 minutes.

Results
-------

The results below come from ``make large`` on the branch on which the large
build follows the dead-output rule, on the seeds of dv/top/large_tests.txt at
the default lengths. Every failing test is listed in dv/known_issues.txt.

+-----------------------+---------+----------------------------------------------------------+
| Test                  | Result  | Figures                                                  |
+=======================+=========+==========================================================+
| large_latency         | Pass    | 248 pairs, worst 14 cycles (limit 14), mean 12.39        |
+-----------------------+---------+----------------------------------------------------------+
| large_vc0_load        | Pass    | 1,159 VC0 8-flit tails, mean 22.5, 99th percentile 33,   |
|                       |         | worst 42 cycles (limit 60), 5,286 packets delivered      |
+-----------------------+---------+----------------------------------------------------------+
| large_uniform         | Fail    | Output load mean 0.711 (target 0.80), lowest 0.584 (port |
|                       |         | 17), nothing lost. Idle share of an output: owned VC     |
|                       |         | with a credit and no flit 0.165, no VC owned 0.121, no   |
|                       |         | credit 0.002. Inputs idle with every head waiting for an |
|                       |         | output VC 0.227                                          |
+-----------------------+---------+----------------------------------------------------------+
| large_hotspot         | Pass    | 186 burst packets once and in order, output utilization  |
|                       |         | 0.854, VC0 tail at most 1,732 cycles in the burst and    |
|                       |         | 720 under backpressure                                   |
+-----------------------+---------+----------------------------------------------------------+
| large_stream          | Pass    | 1.000 flits per cycle within packets on each of the 16   |
|                       |         | subswitches (target 0.99), 0.913 with handoffs           |
+-----------------------+---------+----------------------------------------------------------+
| large_vc0_past_bulk   | Pass    | 53 VC0 8-flit tails, worst 26 cycles (limit 60). One     |
|                       |         | VC1 packet of input 18 waited for its output VC past     |
|                       |         | PACKET_TIMEOUT, was discarded at the input and is the    |
|                       |         | one count in IN_TRUNCATION                               |
+-----------------------+---------+----------------------------------------------------------+
| large_pool_credits    | Pass    | Stalled port holds 512 flits (256, 88, 83, 85 by VC),    |
|                       |         | never more in 40 releases                                |
+-----------------------+---------+----------------------------------------------------------+
| large_escape_hold     | Pass    | Escape packet delivered 84 cycles after its head arrived |
|                       |         | (limit 264) while A is stopped                           |
+-----------------------+---------+----------------------------------------------------------+
| large_death_hold      | Pass    | Port dead 242 cycles after the cut, live bit cleared 260 |
|                       |         | cycles after the last control word at the receive pin    |
|                       |         | (limit 272), A held at its input, cut 2,002 cycles after |
|                       |         | the cut (IN_TRUNCATION[26] 1), B out 33 cycles after     |
|                       |         | that                                                     |
+-----------------------+---------+----------------------------------------------------------+
| large_death_return    | Pass    | Port dead 258 cycles after the cut, link up again 762    |
|                       |         | cycles after it, B out 39 cycles after that,             |
|                       |         | IN_TRUNCATION[26] 0 past the timeout, A closed by the    |
|                       |         | endpoint, 16 of 17 packets delivered                     |
+-----------------------+---------+----------------------------------------------------------+
| large_upset           | Pass    | 8,811 packets delivered once and unchanged. 252 copy     |
|                       |         | flips in 21 voted groups, 59 of them held, 377 cycles    |
|                       |         | with a wrong copy and VOTE_CORRECTED 377. 12 flips each  |
|                       |         | in order matrices, age fields and a column pointer. 12   |
|                       |         | column register words, OUT_ECC_CORRECTED 4 at each of    |
|                       |         | ports 5, 17 and 26                                       |
+-----------------------+---------+----------------------------------------------------------+

large_death_hold was run again alone on the death time of
4 x HEARTBEAT_PERIOD (``make large TESTS=large_death_hold``), which gave its
row. large_upset was run later, with large_latency and large_vc0_load, on the RTL
that counts the large-build repairs (``make large TESTS='^large_(upset|latency|vc0_load)$'``).
The other two gave the figures of the ``make test`` run below, except a worst
VC0 tail of 40 cycles.

``make test`` runs large_latency, large_vc0_load and large_uniform on the
same seeds and lengths. In the CI run of this release large_latency passed
with 248 pairs, worst 13 cycles and mean 12.33. large_vc0_load passed with
1,172 VC0 tails, mean 20.8, 99th percentile 29 and worst 36 cycles.
large_uniform failed with a mean output load of 0.708, lowest 0.546 (port
23), and nothing lost. Before the four staging registers it reached 0.724,
lowest 0.567.

The dominant cause that holds large_uniform below its target is the uneven
demand of FIFO input VCs. An input offers only the heads of its three bulk
VCs, so some outputs have three owners with a full subswitch buffer behind
each while others have none. At the pins this shows as an output VC that is
owned and has a credit while its owner's flit is not at the column stage,
because the owner's input is feeding another of its packets. In the bench
model (xbar_uniform) an input launches nothing because every allocated VC
lacks a subswitch credit in about 0.20 of its cycles. The order in which an
input serves its packets changes the load by less than 0.02 there, while a
bulk VC that offers its first two packets to VC allocation reaches 0.84.
Credits are almost never the cause.

Several cases can only be seen indirectly at the pins. A bulk flit waiting in
a subswitch output register (large_vc0_past_bulk) shows only as a late VC0
tail. A pool credit spent twice (large_pool_credits) shows as an endpoint
buffer beyond the credit rule, and a lost one as a stalled port that never
fills to 512 flits. large_escape_hold sets up its case from the credit counts
of the endpoint, and it checks that A's head left and that A did not finish,
but whether A's last flits have passed the input buffer can only be inferred
from the credits that were left (5 for an 8-flit packet).

Crossbar unit
-------------

The hierarchical crossbar (hmk_xbar_hier) has its own testbench in
dv/unit/xbar_hier. It plays the input stages, the VC allocators and the output
queues against the crossbar ports given in the architecture document, and its
transaction model checks each flit that leaves against the packet that was
granted the output VC. The checks and tests are listed below. All of them
pass on the crossbar in which a packet given VC1 takes buffer 1 of its input.
Its longest tests run for about 30 s.

+----------------------+-------------------------------------------------------------------+
| Test                 | Stimulus and check                                                |
+======================+===================================================================+
| xbar_hier_random     | Random packets from all 32 inputs on all VCs, random lane stalls, |
| xbar_hier_random_s2  | slow credit return and stopped VCs. Every flit leaves once, in    |
|                      | order, unchanged and on the port in its codeword, packets never   |
|                      | interleave within an output VC, every buffer slot comes back, a   |
|                      | credit is drawn only when available, no flit leaves without a     |
|                      | drawn credit, every drawn credit is used or given back by the     |
|                      | time traffic stops, and the downstream buffer and the lanes never |
|                      | overflow.                                                         |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_hotspot    | As above, with all traffic to four outputs, one per column.       |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_stream     | One VC per row streams 32-flit packets through each subswitch in  |
|                      | turn. At least 0.99 flits per cycle within packets.               |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_vc0_first  | Bulk stopped by credits at one output and by a full bulk lane at  |
|                      | another, VC0 packets from every row to both. Every VC0 flit       |
|                      | leaves within 12 cycles of its launch.                            |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_pool       | Downstream buffers of 2 reserved and 4 shared flits per output,   |
|                      | fed from all four rows on all VCs. No overflow, credits conserved.|
+----------------------+-------------------------------------------------------------------+
| xbar_hier_escape     | Packet A stopped with its flits in a subswitch buffer, escape     |
|                      | packet B launched behind it on the same input VC under the rule   |
|                      | of the architecture document. B must leave while A is stopped.    |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_handoff    | 8-flit VC0 and VC1 packets from two inputs of every row to one    |
|                      | output each, so every handoff goes to a next owner whose head     |
|                      | waits at its subswitch. At most 1 idle cycle between one packet's |
|                      | tail and the next head, over at least 40 such handoffs.           |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_next_row   | Owner and next owner of VC0 and VC1 in the same row, the owner    |
|                      | slowed downstream. No interleaving, and no flit leaves while its  |
|                      | packet is neither owner nor the releasing tail.                   |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_next_abort | A next owner served with credits after the owner's tail passed    |
|                      | its subswitch is dropped before it launches. The packet granted   |
|                      | after it is delivered and at most 8 credits per VC stay idle.     |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_next_dead  | Owner, next owner in its row and next owner in another row, on a  |
|                      | port that dies while all wait. The owners are cut by an error end |
|                      | mark. Only the owner passes without a credit (paid bit clear),    |
|                      | releases come in packet order, a head not yet granted waits for   |
|                      | the port to return, and no flit passes to a live port without a   |
|                      | credit.                                                           |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_dead_hold  | A VC0, a VC1 and a VC2 packet committed to one port, stopped with |
|                      | flits in the subswitch and the rest at the input, then the port   |
|                      | dies. The input model launches nothing but end marks toward a     |
|                      | dead port and the allocator model grants no VC of it. Within 80   |
|                      | cycles every flit in the crossbar has left unpaid, no credit is   |
|                      | drawn and no VC is released. In three rounds the packets are cut  |
|                      | and their end marks release the VCs unpaid. In three the port     |
|                      | returns and the rest leaves on credits. A port stopped without a  |
|                      | death keeps its packets.                                          |
+----------------------+-------------------------------------------------------------------+
| xbar_uniform         | Every input keeps four bulk packets of 8 to 32 flits queued on    |
|                      | each of VC1 to VC3, to uniformly random other outputs, and        |
|                      | credits return at once. The checks of xbar_hier_random apply.     |
|                      | The mean and lowest output load over a 3,000-cycle window after   |
|                      | 1,500 cycles of warm-up are printed, with the share of input      |
|                      | cycles that launch nothing while the input holds no bulk          |
|                      | allocation or while every allocated VC lacks a subswitch credit.  |
+----------------------+-------------------------------------------------------------------+
| xbar_hier_upset      | Random traffic as in xbar_hier_random, with one forced upset      |
|                      | every few cycles in each group of the large-build state-group     |
|                      | table in turn, in a random subswitch or output. A flip in a voted |
|                      | copy gives exactly one pulse on the corrected output at the next  |
|                      | rising edge, any other flip none. A flipped word in use (row-bus, |
|                      | slot, output register or column register) leaves once with that   |
|                      | one bit wrong and nothing else changed, for the output check to   |
|                      | correct. Every other check of xbar_hier_random holds.             |
+----------------------+-------------------------------------------------------------------+

xbar_uniform measures the bench model of the input stage and the VC
allocator, not the RTL of hmk_switch_large. The model grants an output VC in
the cycle its head arrives and has no route time, so its load is an upper
bound for the RTL. By default it follows the present rule, VC0 first and then
the oldest packet, with every head asking for its output VC at once. Other
rules of the model are selected by plusargs, as listed below.

=================== =============================================================
Plusarg             Rule of the bench model
=================== =============================================================
+round_robin=1      Bulk VCs of an input are served in round robin after VC0
+bulk_limit=N       A bulk head asks only while its input holds fewer than N
                    bulk allocations
+lookahead=N        A bulk VC whose front is not granted offers its first N
                    packets, and the one granted moves to the front
+grant_delay=N      A granted packet launches no earlier than N cycles later
+route_delay=N      A packet asks no earlier than N cycles after it is offered
=================== =============================================================

The loads below were measured with the binary of ``make test
TESTS=xbar_uniform`` on seeds 21, 22 and 23. The 8-flit rows come from a
copy whose subswitch buffers and bench slot count were raised from 4 to 8
flits. The top-level large_uniform reached 0.724 on the RTL under the present
rule before the four staging registers, and 0.708 after.

=================================== ========= ============= ==================
Rule of the model                   Mean load Lowest output Input idle, every
                                                            allocated VC
                                                            without a slot
=================================== ========= ============= ==================
Present rule                        0.759     0.59 to 0.68  0.20
Present rule, grant 2, route 3      0.749     0.56 to 0.61  0.20
Round robin                         0.757     0.58 to 0.64  0.19
Two bulk allocations per input      0.773     0.64 to 0.67  0.20
One bulk allocation per input       0.625     0.45 to 0.50  0.37
8-flit subswitch buffers            0.769     0.61 to 0.66  0.15
Lookahead 2                         0.843     0.67 to 0.71  0.15
Lookahead 2, grant 2, route 3       0.837     0.68 to 0.74  0.15
Lookahead 3                         0.881     0.72 to 0.76  0.12
8-flit buffers and lookahead 2      0.855     0.71 to 0.76  0.12
=================================== ========= ============= ==================

Formal proofs
=============

``make formal`` runs SymbiYosys on every proof in dv/formal, two at a time,
through scripts/run_formal.sh, and it is part of ``make ci``. A proof is a
.sby file and a wrapper module. The wrapper places the unit at a small size,
holds reset in the first cycle, assumes the legal use of the ports and nothing
else, and asserts the properties with immediate assertions. Reference state
(queues, holders, wait counts, arrival order) is kept in registers of the
wrapper, because the proof flow reads no SVA sequences. The properties are
written from the port lists, the architecture document and the interface
specification, not from the unit bodies. The register proofs are the exception in
that they read the copies and the stored word inside the unit, because an
upset cannot be applied through the ports. The replay wrapper follows the
cycle timing of the hmk_link_tx pointers, which the interface specification
does not give.

Every task has a limit of 900 s (FORMAL_TIMEOUT). The longest task took 72 s
(hmk_link_replay_depth8) and all eighteen took 102 s in ``make formal`` on two
cores of a loaded host. hmk_link_replay_depth8 took 104 s when run beside
other proofs, and the eleven tasks before it took 134 s on a busier host, so
the limit leaves room for the other CI targets running beside it. A task that ends in an error, an undecided result or the limit
fails the target, and so does a failed assertion, unless the task is named in
dv/formal/expected_fail.txt.
That list is empty. A listed task that passes also fails the target, so that
the list is kept current.

Proofs
------

The proofs, the RTL files each one reads and the way each is decided are
listed below. "Unbounded" means that abc pdr found an inductive invariant, or
that smtbmc proved the properties by k-induction, so they hold in every
reachable state. A bounded proof holds for every input sequence of the stated
number of cycles after reset.

+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| Task                    | RTL read                         | Size and bound    | Properties                                        |
+=========================+==================================+===================+===================================================+
| hmk_fifo_depth4,        | rtl/prim/hmk_fifo.sv             | 3-bit words,      | The head equals the oldest word pushed and not    |
| hmk_fifo_depth3         |                                  | depth 4 and 3,    | popped, so nothing is lost, duplicated or         |
|                         |                                  | unbounded         | reordered. count equals the words held, empty and |
|                         |                                  |                   | full are exact. A push into a full FIFO with a    |
|                         |                                  |                   | pop is taken.                                     |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_rr_arb_n4,          | rtl/prim/hmk_rr_arb.sv           | 4 and 5           | At most one grant, only to a requester, and one   |
| hmk_rr_arb_n5           |                                  | requesters,       | whenever any request is up. A held request is     |
|                         |                                  | unbounded         | passed over by at most N-1 advancing grants.      |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_age_arb_n4,         | rtl/prim/hmk_age_arb.sv          | 4 and 6           | Grant rules as above. No requester is granted     |
| hmk_age_arb_n6          |                                  | requesters,       | while a requester that arrived in an earlier      |
|                         |                                  | unbounded         | cycle is requesting.                              |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_secded_pointer,     | rtl/hmk_pkg.sv,                  | 9 data bits (free | No flip gives a zero syndrome and no flag. Any    |
| hmk_secded_wide         | rtl/prim/hmk_secded_enc.sv,      | list) with 11     | single flip of data or check bits is flagged as   |
|                         | rtl/prim/hmk_secded_dec.sv       | bits (next        | single and corrected. Any double flip is flagged  |
|                         |                                  | pointer) for the  | as double only. The code is linear, and the       |
|                         |                                  | prefix, 32 data   | long code of a zero-extended short word equals    |
|                         |                                  | bits with 57 for  | its short code.                                   |
|                         |                                  | the prefix,       |                                                   |
|                         |                                  | combinational     |                                                   |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_tmr_reg_width1,     | rtl/prim/hmk_tmr_reg.sv          | 1 and 16 bits,    | From any state in which at most one copy differs, |
| hmk_tmr_reg_width16     |                                  | unbounded         | q equals the value last written (or reset), and   |
|                         |                                  |                   | mismatch is high exactly while a copy differs.    |
|                         |                                  |                   | One cycle later the three copies agree.           |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_ecc_reg_width4,     | rtl/hmk_pkg.sv,                  | 4 and 11 bits,    | From any state with at most one flipped bit, q    |
| hmk_ecc_reg_width11     | rtl/prim/hmk_secded_enc.sv,      | unbounded         | equals the value last written, and mismatch and   |
|                         | rtl/prim/hmk_secded_dec.sv,      |                   | corrected are high exactly while a bit is         |
|                         | rtl/prim/hmk_ecc_reg.sv          |                   | flipped. One cycle later the stored word is the   |
|                         |                                  |                   | codeword of that value. Two flipped bits raise    |
|                         |                                  |                   | uncorrectable and mismatch without corrected, and |
|                         |                                  |                   | the data as read is then kept as a clean word.    |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_link_replay_depth4, | rtl/hmk_pkg.sv (buffer and       | 4 words (3-bit    | Every word replayed and not cancelled is the word |
| hmk_link_replay_depth8  | sequence number cut),            | numbers) and 8    | written under the transmitter's replay number, so |
|                         | rtl/prim/hmk_secded_enc.sv,      | words (4-bit      | words leave in order, none is skipped or sent     |
|                         | rtl/prim/hmk_secded_dec.sv,      | numbers),         | twice in one round, and a full window of          |
|                         | rtl/prim/hmk_tmr_reg.sv,         | unbounded         | unacknowledged words is never overwritten. A      |
|                         | rtl/prim/hmk_ram_1r1w.sv,        |                   | replay that is due presents a word within 3       |
|                         | rtl/link/hmk_link_replay.sv      |                   | cycles. No word is cancelled and no correction,   |
|                         |                                  |                   | loss or double error is reported without an       |
|                         |                                  |                   | upset.                                            |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_inbuf_alloc         | rtl/hmk_pkg.sv,                  | 4 slots,          | A slot offered is never one the buffer holds.     |
|                         | rtl/prim/hmk_secded_enc.sv,      | unbounded         | ready is low while every slot is held, and high   |
|                         | rtl/prim/hmk_secded_dec.sv,      |                   | when a slot is free and four cycles have passed   |
|                         | rtl/prim/hmk_tmr_reg.sv,         |                   | since the last take, release, flush or reset.     |
|                         | rtl/prim/hmk_ram_1r1w.sv,        |                   | No correction, error or vote mismatch is          |
|                         | rtl/inbuf/hmk_inbuf_alloc.sv     |                   | reported without an upset.                        |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_vcalloc             | rtl/hmk_pkg.sv,                  | 2 inputs (8       | A grant goes to a requester, within its VC mask,  |
|                         | rtl/prim/hmk_tmr_reg.sv,         | requesters),      | one per output VC per cycle. An adaptive head is  |
|                         | rtl/switch/hmk_vcalloc.sv        | unbounded         | granted only a VC that is not busy, a busy VC     |
|                         |                                  | (k-induction,     | only into an empty next-owner slot, and a free VC |
|                         |                                  | depth 6)          | only while available is set. Each VC has at most  |
|                         |                                  |                   | an owner and a different next owner, and no       |
|                         |                                  |                   | requester holds two VCs. The owner stays until    |
|                         |                                  |                   | a release of its VC or its own abort, the next    |
|                         |                                  |                   | owner takes over in the cycle after the release,  |
|                         |                                  |                   | and no owner or next owner appears without a      |
|                         |                                  |                   | grant of that VC in the cycle before.             |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+
| hmk_credit_assign_bmc,  | rtl/hmk_pkg.sv (HMK_LARGE),      | 2 rows (input     | A credit is drawn only while available is set for |
| hmk_credit_assign_cover | rtl/prim/hmk_tmr_reg.sv,         | ports 0 to 15), 4 | its VC, and only while the assigner holds no      |
|                         | rtl/prim/hmk_rr_arb.sv,          | VCs, 4 credits    | returned credit of that VC. Credits go to one     |
|                         | rtl/switch/hmk_credit_assign.sv  | per holder,       | holder per VC per cycle, with the row and tag of  |
|                         |                                  | bounded, 15       | the packet served in the cycle before (the owner  |
|                         |                                  | cycles            | until its tail has passed the subswitch, then the |
|                         |                                  |                   | next owner). Credits drawn and returned less      |
|                         |                                  |                   | credits assigned stay between 0 and 8 per VC, and |
|                         |                                  |                   | banked is set exactly when that count is not 0,   |
|                         |                                  |                   | so every credit is in one holder, on a wire or at |
|                         |                                  |                   | the assigner. A holder never holds more than 4,   |
|                         |                                  |                   | and a holder with credits of a packet no longer   |
|                         |                                  |                   | served gets its recall in the next cycle.         |
+-------------------------+----------------------------------+-------------------+---------------------------------------------------+

The legal use assumed is the following. The FIFO is not popped when empty and
not pushed when full without a pop. The allocator is taken only while ready,
released only for slots the buffer holds, and neither is done during a flush.
A VC allocator requester asks with a non-zero VC mask and only while it holds
no VC, and only a busy VC is released.

The register proofs start from an unconstrained state, which is restricted in
the first cycle to one differing copy, or to at most two flipped bits of a
codeword. Reset and writes are free. The start set holds every clean state,
so the proofs cover an upset in any cycle.

For the replay buffer, the wrapper keeps the pointers of hmk_link_tx on a link
that stays up: next number, acknowledge point, replay cursor and rewind
register. A data word is sent only while no replay is due and fewer than
REPLAY_DEPTH words are unacknowledged, and it is written a cycle later. An ACK
or NAK is taken only inside the window, a NAK or an ACK past the cursor
rewinds it a cycle later, and a word is taken only while a replay is due and
no rewind is pending. Death walks, resolution and rebase are held off. One
sequence number is watched, and the body last written under it is kept. Only
the lowest body bit varies, the buffer starts at zero and the voted copies
are merged, so that the check trees fold away. A word read from the wrong
place still shows, because the solver can give the watched word a body that
no other word has.

For the credit assigner, the wrapper keeps the owner and next owner of each
output VC as hmk_vcalloc does. Only VC0 and VC1 take a next owner, and a
second packet of the owner's input port takes the slot only after the
owner's tail has passed the subswitch, because of the buffer claim. The
column releases the owner two cycles or more after its tail has passed the
subswitch, and the next owner is the owner in the following cycle. An abort
names a packet that has launched no flit. The wrapper models the holders as
the architecture document describes them: a credit can be used in the cycle
it arrives, a credit under recall cannot, spends and tails are reported a
cycle after the grant, and a recall returns everything held before it. A flit
passes only for the owner or next owner, on a credit tagged with its input,
or without a credit as the owner on a dead port, and each subswitch output
passes one flit per cycle. Within the same 15 cycles the cover task must
reach a release while a next owner waits and the assigner holds returned
credits, a recall and a credit of the next packet at one holder, an abort of
a next owner whose holder has credits, and the tail of a next owner passing
the subswitch. It reaches all four by cycle 6, so the 15-cycle bound follows
each of them for at least 9 more cycles. The bounded task runs abc bmc3,
which decided the 15 cycles in 55 s on two loaded cores, where smtbmc took
over 240 s.
The hmk_inbuf_alloc, hmk_vcalloc and
hmk_credit_assign proofs must be rerun after any change of the files they
read.

Checks in simulation
--------------------

Each property that needs history also runs as concurrent SVA in the bound
checkers, so every simulation that contains the unit checks it. The checkers
are listed below.

+--------------------------+-------------------------------------+--------------------------------------+
| Property                 | Checker                             | Assertions                           |
+==========================+=====================================+======================================+
| FIFO order and status    | rtl/assert/hmk_prim_chk_fifo.sv     | count_exact, data_in_order           |
+--------------------------+-------------------------------------+--------------------------------------+
| Round-robin wait bound   | rtl/assert/hmk_prim_chk_arb.sv      | g_wait.g_requester[i].wait_bound     |
+--------------------------+-------------------------------------+--------------------------------------+
| Age order                | rtl/assert/hmk_prim_chk_arb.sv      | g_age.g_requester[j].oldest_first    |
+--------------------------+-------------------------------------+--------------------------------------+
| Slot ownership           | rtl/assert/hmk_inbuf_chk.sv         | write_to_free_slot,                  |
|                          |                                     | release_owned_slot (already present) |
+--------------------------+-------------------------------------+--------------------------------------+
| Free slot offered        | rtl/assert/hmk_inbuf_chk.sv         | free_slot_offered                    |
+--------------------------+-------------------------------------+--------------------------------------+
| Output VC grants and     | rtl/assert/hmk_vcalloc_chk.sv       | grant_in_mask, adaptive_gets_free,   |
| ownership                |                                     | busy_into_open_slot,                 |
|                          |                                     | free_needs_credit, one_grant,        |
|                          |                                     | next_differs, one_vc_each,           |
|                          |                                     | owner_kept, next_takes_over,         |
|                          |                                     | owner_from_grant, next_from_grant    |
+--------------------------+-------------------------------------+--------------------------------------+
| Holder size              | rtl/assert/hmk_subswitch_chk.sv     | Holder over its size (already        |
|                          |                                     | present)                             |
+--------------------------+-------------------------------------+--------------------------------------+
| Voted register repair    | rtl/assert/hmk_prim_chk_tmr.sv      | tmr_value, tmr_mismatch,             |
|                          |                                     | tmr_repaired                         |
+--------------------------+-------------------------------------+--------------------------------------+
| Coded register repair    | rtl/assert/hmk_prim_chk_ecc.sv      | ecc_clean, ecc_single, ecc_double,   |
|                          |                                     | ecc_repaired                         |
+--------------------------+-------------------------------------+--------------------------------------+
| Replay order and window  | rtl/assert/hmk_link_replay_chk.sv   | replay_window_limit,                 |
|                          |                                     | replay_in_window, replay_in_order    |
+--------------------------+-------------------------------------+--------------------------------------+

The arbiter checks stop when prim_arb forces the pointer or the order matrix,
because their reference state no longer follows the arbiter after that. The
free slot check stops from a double error in the free list until the flush
that follows it. The register checkers are bound in the primitive bench
only (hmk_prim_bind_regs.sv in dv/unit/prim/prim_tb.f), and the replay
checker in the link bench only (dv/unit/link/link_tb.f). The other benches
do not run them. The SEC-DED properties are combinational and are checked in
simulation by prim_secded, not by concurrent SVA. The credit assignment
properties other than the holder size have no concurrent SVA yet.

Checks of the proofs
--------------------

Each proof was run against a copy of its unit with one line changed, and
against a wrong property, outside the repository. Every run below failed, as
it must.

+-------------------------+------------------------------------------------------------+----------------------+
| Task                    | Change                                                     | Failing property     |
+=========================+============================================================+======================+
| hmk_fifo_depth4         | A push into a full FIFO with a pop is dropped              | Head equals oldest   |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_fifo_depth4         | Property compares the head with the second word            | Head equals oldest   |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_fifo_depth3         | Pointers wrap one entry early                              | Head equals oldest   |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_rr_arb_n5           | Pointer stays on the winner                                | Wait bound           |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_rr_arb_n4           | Requester at the pointer excluded from the upper search    | Wait bound           |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_age_arb_n4          | An arrival makes the requester older, not younger          | Age order            |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_inbuf_alloc         | Free list written whenever no recycle happens (the line of | Slot not held        |
|                         | mutant M007)                                               |                      |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_inbuf_alloc         | Last fresh slot never handed out                           | Free slot offered    |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_vcalloc             | Open mask ignores a full next-owner slot                   | Busy VC granted only |
|                         |                                                            | into an empty slot   |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_credit_assign_bmc   | The next owner is served under the owner's port            | Tagged for the       |
|                         |                                                            | packet served        |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_credit_assign_bmc   | The bank is not lowered when a returned credit is          | Credits kept match   |
|                         | assigned                                                   | banked               |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_credit_assign_bmc   | The recall goes to the row of the new packet               | Unused credits       |
|                         |                                                            | recalled             |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_credit_assign_bmc   | Property allows no cycle before the recall                 | Unused credits       |
|                         |                                                            | recalled             |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_tmr_reg_width16     | Copies rewritten from copy 0 instead of the vote           | q equals the value   |
|                         |                                                            | written              |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_ecc_reg_width11     | Data written back as read, without correction              | q equals the value,  |
|                         |                                                            | stored word clean    |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_link_replay_depth4  | A rewind does not restart the read                         | Word sent equals     |
|                         |                                                            | word written         |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_link_replay_depth4  | Read pointer never advances                                | Word sent equals     |
|                         |                                                            | word written         |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_link_replay_depth4  | Next word fetched while the current one is held            | Word sent equals     |
|                         |                                                            | word written         |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_link_replay_depth4  | Write address loses its top bit (half the buffer)          | Word sent equals     |
|                         |                                                            | word written         |
+-------------------------+------------------------------------------------------------+----------------------+
| hmk_link_replay_depth4  | Every word taken marks the buffer broken                   | Replay gap           |
+-------------------------+------------------------------------------------------------+----------------------+

Four other changes to hmk_link_replay left the proof passing, and each is
equivalent under the transmitter's rules: the write collision guard removed,
the fetched word kept after it is taken, the read pointer advanced on a take
without a fetch, and the fix register bypassed. The first three only change
the word fetched ahead after a replay round has ended, and every round starts
with a rewind that discards it. The fix register is used only after a correction,
and the proof places no upset in the buffer.

The concurrent assertions were checked the same way in simulation, with the
unit changed in a scratch copy. Each run below stopped on the assertion
named.

+------------------------------------------------+-----------------+-----------------------------+
| Change                                         | Test            | Assertion                   |
+================================================+=================+=============================+
| FIFO head read at the write pointer            | prim_fifo       | data_in_order               |
+------------------------------------------------+-----------------+-----------------------------+
| Round-robin pointer stays on the winner        | prim_arb        | wait_bound                  |
+------------------------------------------------+-----------------+-----------------------------+
| An arrival makes the requester older           | prim_arb        | oldest_first                |
+------------------------------------------------+-----------------+-----------------------------+
| Released slots never written to the free list  | inbuf_random    | free_slot_offered           |
+------------------------------------------------+-----------------+-----------------------------+
| Open mask ignores a full next-owner slot       | vcalloc_random, | busy_into_open_slot         |
|                                                | switch_handoff  |                             |
+------------------------------------------------+-----------------+-----------------------------+
| Copies rewritten from copy 0 instead of the    | prim_regs       | tmr_value                   |
| vote                                           |                 |                             |
+------------------------------------------------+-----------------+-----------------------------+
| Coded data written back without correction     | prim_regs       | ecc_repaired                |
+------------------------------------------------+-----------------+-----------------------------+
| Replay read skips the word after each one      | link_replay_rtt | replay_in_order             |
| taken                                          |                 |                             |
+------------------------------------------------+-----------------+-----------------------------+

A lost fresh slot does not show in inbuf_fill, because the credits keep the
RAM below 512 flits while the staging registers hold flits. The proof finds it.

Not proved
----------

The SEC-DED proof at the flit width (67 data bits, 8 check bits) and its
prefix against the crossbar word were not decided by abc pdr, yices or
bitwuzla within 150 s to 400 s. The target proves the 9-bit code with its
11-bit prefix and the 32-bit code with its 57-bit prefix, which has 7 check
bits. abc pdr did not decide hmk_vcalloc within 400 s,
but its properties are 2-inductive, so smtbmc proves them by k-induction. abc
pdr did not decide hmk_credit_assign within 1,200 s, and its credit counts are
not k-inductive without invariants on the assigner state, so that proof stays
bounded.

The replay buffer proof covers a link that stays up. The death walk, the
resolution walk and rebase are not proved, and neither is the correction path
through the fix register, because the proof places no upset in the buffer.
The window limit itself is kept by hmk_link_tx, which the proof assumes and
the link bench checks (replay_window_limit). Without the constant body bits
folded away, abc pdr did not decide the 4-word proof within 300 s,
and abc bmc3 reached 14 cycles in 14 s, each further cycle taking about twice
as long.

Mutants
=======

``make mutants`` runs scripts/mutants.py on the table dv/mutants/mutants.tsv,
and it is part of ``make ci``. Each row names one RTL line, its old and new
text and the test that must fail on the change. The script copies the
repository to build/mutants/<id>/, writes the new text into the copy, builds
the bench of the test with fast code at -O0 and runs the test. A row is
killed when its test fails. A row whose test passes counts as equivalent
when dv/mutants holds a proof for it that passes, and as waived when
dv/mutants/waivers.txt names it with a reason (at most two rows). A surviving
row, a build error, a time-out and a failed or undecided proof fail the
target. Every row of the units in dv/mutants/units.txt runs, and all six
units are listed there. The run prints one line per row and then the count
of rows killed, equivalent, waived, survived, not built and not run.
``scripts/mutants.py run <id> ...`` runs chosen rows, and ``scripts/mutants.py
prove <id> ...`` runs the proofs of rows on their own.

A row leaves the table only when it does not build or the logic it changes
is gone. When its line is rewritten, the row moves to the line that does
that job now and keeps its fault. Rows are appended by ``scripts/mutants.py
draw`` from dv/mutants/seed, or by hand when a row comes back.

Proofs
------

A proof in dv/mutants/sby is a SymbiYosys miter. It reads the RTL of the
tree under test (gold) and of the mutated copy (gate), flattens each, and
joins them with the Yosys miter command. The top in miter_reset.v holds the
core reset low in the first cycle, leaves every other input free in every
cycle, and asserts from the second cycle on that every output of the two
designs is equal. abc pdr decides each proof without a bound. Registers that
have no reset start at free values, chosen apart in the two designs. The
three proofs are listed below. The time is that of ``scripts/mutants.py
prove`` on the shared host.

+------+-----------------------+---------------------------------------------+----------+
| Row  | Module compared       | Why no test can fail                        | Time     |
+======+=======================+=============================================+==========+
| M019 | hmk_mgmt_engine and   | The age bit only matters while an in-band   | 160 s    |
|      | hmk_mgmt_inband       | request waits, and none waits in the first  |          |
|      |                       | cycle after reset, so the bit is cleared    |          |
|      |                       | before it is read.                          |          |
+------+-----------------------+---------------------------------------------+----------+
| M022 | hmk_route             | The escape bit written at the issue of a    | 850 s    |
|      |                       | lookup is rewritten by the response before  |          |
|      |                       | it is read, or left in a state that never   |          |
|      |                       | reads it.                                   |          |
+------+-----------------------+---------------------------------------------+----------+
| M054 | hmk_link_train        | Every read of peer_accepted is gated by up, | 9 s      |
|      |                       | and the assignment that sets up also clears |          |
|      |                       | peer_accepted.                              |          |
+------+-----------------------+---------------------------------------------+----------+

Two proofs differ from the plain form. hmk_mgmt_engine alone is not equal
to its mutant, because its in-band request is a port. M019.sby therefore has
two tasks: the engine miter with that request held low in the cycle after
reset, and a proof that hmk_mgmt_inband, which takes the same core reset,
never raises it in that cycle. Both must pass. The whole hmk_mgmt was too
large to convert within minutes. In M022.sby the three copies of every voted
register are merged before the miter is built. The miter applies no upset
and resets every copy in the first cycle, so the copies always agree. Without
the merge, abc pdr had not decided the proof after 20 minutes.

The miter flow was checked against faults that change behaviour. A changed
reset value of ``lost`` in hmk_link_train fails in the second cycle, the
M019 engine miter without its request constraint fails in the second cycle,
and the fault of M035 in the M022 miter fails in the fifth.

Rows that came back
-------------------

Rows had left the table while the logic they change stayed in the design.
M001, M002, M009, M013, M020 and M025 left in the first run of the table with
no result. M019 and M022, which had survived and were waived, and the killed
rows of the first draw were removed as gone when their registers moved into
voted structures. M015 and M052 left when their link lines were rewritten, and
M040 left when the staged switch rewrote its line. Several of those lines
still held the same text. The rows are back at the end of the table with
their own ids and faults, on the lines below, with the results of the last
run (make mutants in the CI run of this tree).

+------+-------------------------------+-------------------+------------+
| Row  | Line today                    | Test              | Result     |
+======+===============================+===================+============+
| M001 | hmk_outq.sv line 683          | outq_pool         | killed     |
+------+-------------------------------+-------------------+------------+
| M002 | hmk_outq.sv line 544          | outq_credit       | killed     |
+------+-------------------------------+-------------------+------------+
| M003 | hmk_mgmt_engine.sv line 121   | mgmt_regs         | killed     |
+------+-------------------------------+-------------------+------------+
| M005 | hmk_mgmt_regs.sv line 166     | mgmt_regs         | killed     |
+------+-------------------------------+-------------------+------------+
| M008 | hmk_mgmt_table.sv line 205    | mgmt_table        | killed     |
+------+-------------------------------+-------------------+------------+
| M011 | hmk_fault.sv line 168         | fault_link        | killed     |
+------+-------------------------------+-------------------+------------+
| M012 | hmk_mgmt_table.sv line 132    | mgmt_table        | killed     |
+------+-------------------------------+-------------------+------------+
| M015 | hmk_link_rx.sv line 330       | link_basic        | killed     |
+------+-------------------------------+-------------------+------------+
| M016 | hmk_link_tx.sv line 318       | link_basic        | killed     |
+------+-------------------------------+-------------------+------------+
| M018 | hmk_mgmt_engine.sv line 273   | mgmt_regs         | killed     |
+------+-------------------------------+-------------------+------------+
| M019 | hmk_mgmt_engine.sv line 285   | mgmt_order        | equivalent |
+------+-------------------------------+-------------------+------------+
| M020 | hmk_outq.sv line 865          | outq_check        | killed     |
+------+-------------------------------+-------------------+------------+
| M021 | hmk_route.sv line 57          | route_link_group  | killed     |
+------+-------------------------------+-------------------+------------+
| M022 | hmk_route.sv line 452         | route_escape      | equivalent |
+------+-------------------------------+-------------------+------------+
| M023 | hmk_table.sv line 219         | table_ecc         | killed     |
+------+-------------------------------+-------------------+------------+
| M024 | hmk_swalloc.sv line 247       | switch_random     | killed     |
+------+-------------------------------+-------------------+------------+
| M025 | hmk_outq.sv line 749          | outq_pool         | killed     |
+------+-------------------------------+-------------------+------------+
| M026 | hmk_fault_timeout.sv line 51  | fault_timeout     | killed     |
+------+-------------------------------+-------------------+------------+
| M027 | hmk_mgmt_counters.sv line 157 | mgmt_counters     | killed     |
+------+-------------------------------+-------------------+------------+
| M028 | hmk_mgmt_counters.sv line 125 | mgmt_counters     | killed     |
+------+-------------------------------+-------------------+------------+
| M035 | hmk_route.sv line 472         | route_escape      | killed     |
+------+-------------------------------+-------------------+------------+
| M036 | hmk_mgmt_inband.sv line 221   | mgmt_inband       | killed     |
+------+-------------------------------+-------------------+------------+
| M040 | hmk_swalloc.sv line 263       | switch_waiting    | killed     |
+------+-------------------------------+-------------------+------------+
| M052 | hmk_link_rx.sv line 338       | link_restart_held | killed     |
+------+-------------------------------+-------------------+------------+

Other rows left for good. M017 and M029 wrote 1'b0 as '0 in the reset of a
single-bit register, and M034 wrote the route state reset as '0. Those
registers now sit in voted structures whose reset value is written '0 as a
whole, so the fault has no text left to change. Their eqy proofs left with
them. M009 is the fault that M039 holds on the same line of hmk_outq.sv,
drawn again when M009 had left. M060, drawn in place of M040, stays beside
it. The 21 rows M037 to M057 were drawn in place of the rows removed as gone,
and all of them stay. M006 and M013 were tried on their lines and stay out,
because neither builds. M006 gives VC2 the fixed route, so the generate block
g_adaptive that the route checker binds to is gone for that VC. M013 assigns
'0 to an enum, which Verilator refuses (ENUMVALUE).

Coverage
========

``make coverage`` builds the unit testbenches with Verilator line, branch and
user coverage, runs every unit test, merges the data with verilator_coverage
and checks the RTL against the targets of 90% of lines and 90% of branches
(scripts/coverage.py). A point counts as hit when any instance of its module
hit it. Files and functions left out are listed, each with its reason, in
dv/coverage/exclusions.txt: the checkers, the SRAM macro models, interfaces
and packages, functions evaluated only at elaboration, and the three tops
(hmk_router, hmk_link and hmk_switch_large) that only the top-level benches
reach. A design file with no data and no exclusion fails the target.
``make test`` builds the unit testbenches with coverage, so their verdicts and
the coverage data come from one run. ``make coverage`` runs ``make test``
before the check, and in CI the check reads the data of the CI test run.

The coverage builds of the top-level benches take longer to compile than the
CI budget allows, so the top-level tests are not measured. The cover points
bound by rtl/assert/hmk_cover_bind.sv (one per event output of the link,
input buffer, route and output queue, and four on the fault unit) are in the
top-level benches only, and are therefore not counted yet. The cover points
counted are the cover properties of the primitive checkers.

Continuous integration
======================

CI runs .ci/run on a clean clone with an empty HOME. The script installs the
Debian packages that the build uses and runs ``make -j4 -O ci`` with a limit
of 6,600 s, so that every run ends with a verdict inside 120 minutes. The six
targets (lint, elab, test, coverage, mutants and formal) run side by side,
except that test, mutants and formal start when elab has ended, because the
elaboration of the 32-port build holds about 12 GB (K70). Each one runs even when another fails, and the run ends with one line per
target and a count of the targets passed and failed. A target fails on any
failing test, proof or mutant that is not listed as known, and on a build
error or a time-out, listed or not.

Work is shared where it can be. The 8-port top-level tests run on one build
of the top-level bench, and each unit testbench is built once, with
coverage, for both the verdicts of ``make test`` and the data of the coverage
check. Unit benches compile fast model code at -O1 and cold code
(construction and the first settle) at -O0. The two top-level benches compile
all of their C++ at -O0, set with -CFLAGS in their file lists, for the reasons
given under top-level builds below. A build runs two make jobs, so
scripts/run_tests.py runs at most JOBS/2 builds at a time (one on a two-core
machine, which keeps the two top-level benches apart) and JOBS tests. Each
mutant builds its own copy of the bench that its
test needs, with fast code at -O0, because it runs one test. M037 is checked
by the unit test link_death_drop, which fails on it. M049 and M054 keep their
top-level tests (top_epoch_balance and top_core_reset), so each of them
builds the top-level bench once more. M054 passes top_core_reset and the 37
link tests, and its miter proves it equal from reset. The miter of M022 takes
about 850 s after its test.

The limits below hold every step of a run. They are set well above the times
measured on two cores of the shared host.

+--------------------------------------+----------+------------------------------------+
| Step                                 | Limit    | Set in                             |
+======================================+==========+====================================+
| Verilator build of one bench         | 5,400 s  | scripts/run_tests.py               |
+--------------------------------------+----------+------------------------------------+
| One test                             | 1,800 s  | scripts/run_tests.py               |
+--------------------------------------+----------+------------------------------------+
| One lint or elaboration tool call    | 3,600 s  | scripts/check_rtl.sh               |
+--------------------------------------+----------+------------------------------------+
| One proof task                       | 900 s    | scripts/run_formal.sh              |
+--------------------------------------+----------+------------------------------------+
| Whole run                            | 6,600 s  | .ci/run                            |
+--------------------------------------+----------+------------------------------------+

The times below were measured with ``taskset -c 0,1`` on the shared host,
whose load average stood between 8 and 19 on its eight cores, so they are
well above what an idle two-core machine takes.

+-----------------------------------------------------+-----------+--------------------------------------------+
| Measurement                                         | Time      | Measured by                                |
+=====================================================+===========+============================================+
| 8-port top bench, old dv/top/top_tb.f (one of six)  | 2,150 s   | make test at 6006803, one test             |
+-----------------------------------------------------+-----------+--------------------------------------------+
| 8-port top bench, shared build of every 8-port test | 2,620 s   | scripts/run_tests.py --manifest            |
|                                                     |           | dv/top/tests.txt                           |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Unit benches without coverage, builds and tests     | 2,281 s   | scripts/run_tests.py, unit manifests       |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Builds of 18 unit benches without coverage, summed  | 2,966 s   | scripts/run_tests.py, unit manifests       |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Builds of the same 18 unit benches with coverage,   | 4,966 s   | scripts/run_tests.py, unit manifests as    |
| summed                                              |           | --coverage-manifest                        |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Every proof task                                    | 102 s     | make formal                                |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Top-level bench build inside the CI run             | 3,107 s   | .ci/run at 8cb937c (make test)             |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Every proof task inside the CI run                  | 159 s     | .ci/run at 8cb937c (make formal)           |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Whole CI run, stopped without a verdict             | 3,726 s   | .ci/run at 8cb937c                         |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Whole CI run on eight cores of the shared host,     | 2,755 s   | .ci/run on the merged tree, JOBS=4         |
| beside a 32-port build and two 8-port builds        |           |                                            |
+-----------------------------------------------------+-----------+--------------------------------------------+
| Whole CI run on eight cores of the shared host,     | 3,016 s   | .ci/run on the merged tree with the -O0    |
| with the three 32-port tests and all 54 mutant rows |           | top-level builds, JOBS=4                   |
+-----------------------------------------------------+-----------+--------------------------------------------+

The CI run at 8cb937c was stopped after 3,726 s, before make test, make
coverage and make mutants had ended. make formal passed. make lint and make
elab failed, because the limit of 900 s per tool call in force then stopped
the lint and the elaboration of the large build, which shared the two cores
with the builds of the other targets. The limit is now 3,600 s. By the stop,
the top-level bench had been built, and 18 of the 23 unit benches and 29 of
the 30 mutants had been started. CI therefore does not reach the ten-minute
aim on two cores, and it is not shown to end within 120 minutes on this host.

A coverage build took about 1.7 times as long as a plain one (the load was
higher during the coverage builds), so one coverage build per unit bench costs
less than the plain and coverage builds that ``make test`` and ``make
coverage`` used to make. The shared top-level build replaces six builds, but
it is not shorter than the old single one, because the C++ of the flattened
router makes up most of the model. The test coroutines shrank from one of about
97,000 lines to one per test of at most about 12,000 lines.

.ci/run on the final tree took 1,817 s on the eight cores of the shared
host, with one other top-level bench build beside it. All six targets
passed. make test gave 262 passed and 0 failed, with large_uniform failing
as listed. Coverage was 99.6% of lines and 98.6% of branches, the 54 mutant
rows gave 50 killed, 3 equivalent and 1 waived, and the 18 proofs passed in
100 s. An earlier run of the same tree beside a whole-router synthesis
failed make elab, because the kernel stopped Yosys for lack of memory. The
elaboration of the 32-port build peaked at 10.5 GB in that measurement, and
held 11.9 GB when the kernel stopped it again in a later run of .ci/run with
nothing beside it (K70). The time on an idle two-core machine was not
measured.

Top-level builds
----------------

Nearly all of the C++ of a top-level bench is the flattened router, written
out once per instance. The 8-port bench gives 173 MB of C++ (130 MB of fast
code and 42 MB of cold code), which Verilator gathers into two compile units,
one per make job. The 32-port bench gives 376 MB with loops rolled, in the 32
output groups that its file list sets. Hierarchical verilation, which
compiles one block for all its instances, cannot be applied to the port tile
(link, input buffer, route and output queue) of this design, for three
reasons:

- Verilator 5.052 refuses a modport at the boundary of a hierarchical block
  ("Modport cannot be used at the hierarchical block boundary"), and
  hmk_link, hmk_inbuf, hmk_route and hmk_outq connect through interface
  modports. No module holds one port tile with flat ports.
- The upset tests of the 8-port bench flip and hold bits inside every unit
  by hierarchical reference (for example
  ``dut.g_link[2].u_link.u_rx.u_state``). With hmk_link marked as a
  hierarchical block, the verilation stopped on nine such references
  ("Cannot access scope inside hierarchical block").
- The checker bind of hmk_link reads signals of its u_tx and u_replay
  instances, so those cannot be blocks either.

A flat-port tile module, and upset tests that reach it through modules bound
into the tile (as the fabric bench does), would be needed first. Neither has
been made. In the 32-port bench the upset tests are left out, but the sixteen
subswitches are a small part of the model, and hmk_subswitch as a block was
rejected before (see the build of the large build above).

The top-level benches are therefore compiled at -O0 instead. The first row
below is the earlier measurement of the table above. The other builds and
tests ran on the RTL and benches of this release, each build pinned with
``taskset`` to two cores of the shared host, at load averages between 6 and
21 on its eight cores. Peak memory is the sum over the processes of a build,
sampled every two seconds, with the largest single process beside it.

+------------------------------------------+-------------+------------------+--------------------------------------+
| Build or run                             | Time        | Peak memory      | Measured by                          |
+==========================================+=============+==================+======================================+
| 8-port bench, fast code -O1, cold code   | 2,620 s     |                  | scripts/run_tests.py --manifest      |
| -O0 (the build before -O0)               |             |                  | dv/top/tests.txt                     |
+------------------------------------------+-------------+------------------+--------------------------------------+
| 8-port bench as above, built again       | stopped at  | 4.7 GB, largest  | verilator with the flags of          |
| beside the runs below                    | 1,151 s     | 2.1 GB (cc1plus) | scripts/run_tests.py, taskset -c 0,1 |
+------------------------------------------+-------------+------------------+--------------------------------------+
| 8-port bench, all -O0                    | 626 s       | 5.1 GB, largest  | ``taskset -c 0,1 make test JOBS=2    |
|                                          |             | 2.3 GB (cc1plus) | TESTS='^top_'``                      |
+------------------------------------------+-------------+------------------+--------------------------------------+
| 32-port bench, all -O0                   | 2,299 s     | 4.4 GB, largest  | ``taskset -c 2,3 make test JOBS=2    |
|                                          |             | 2.2 GB           | TESTS='^large_'``                    |
|                                          |             | (verilator_bin)  |                                      |
+------------------------------------------+-------------+------------------+--------------------------------------+
| The 39 passing 8-port tests at -O0, CPU  | 4,218 s     |                  | ``make test TESTS='^top_'``          |
| time summed                              |             |                  |                                      |
+------------------------------------------+-------------+------------------+--------------------------------------+
| large_latency and large_vc0_load at -O0, | 469 s       |                  | ``make test TESTS='^large_'``        |
| CPU time summed                          |             |                  |                                      |
+------------------------------------------+-------------+------------------+--------------------------------------+
| large_vc0_load, large_uniform at -O0,    | 1,537 s,    |                  | ``make test TESTS='^large_'``        |
| wall time on the loaded host             | 1,156 s     |                  |                                      |
+------------------------------------------+-------------+------------------+--------------------------------------+

The second -O1 build was stopped after 1,151 s, when it had used 468 s of CPU
time and neither of its two compile units had finished, because it could not
end before the runs below were needed. Verilation took 2 minutes of the -O0
build of the 8-port bench and 12 minutes of the 32-port one. The 32-port run
used 1,657 s of CPU time in all, including large_latency (153 s) and a first
large_vc0_load that the old limit of 900 s stopped, so its build took well
under 1,500 s of CPU time in 2,299 s on the two pinned cores.
The host gave the pinned cores to other work for most of the time, so every
wall time in the table is well above what an idle two-core machine takes.

At -O0 the 8-port build is about four times shorter, but its tests run about
three times slower. top_latency took 27.7 s of CPU time at -O0 against
9.8 s at -O1, and top_group_death 177.9 s against 51.2 s (``make test`` on
the -O1 bench). For the whole 8-port manifest the two roughly cancel on two
cores. -O0 is kept because a rebuild for one test takes minutes instead of
most of an hour, and because the build then ends far inside its 5,400 s
limit on a loaded host, where the -O1 build once took 3,107 s. The limit per
test was raised from 900 s to 1,800 s for the slower tests.

The run of .ci/run on two cores is estimated from these figures, and it has
not been measured. The top-level benches alone need over an hour of two
idle cores: the 8-port build (under 626 s on two cores), the 32-port build
(under 1,500 s of CPU time) and the tests (4,218 s and 469 s of CPU time for
those that passed, whose failing companions print no CPU time). The unit
benches (4,966 s of coverage
builds summed, measured earlier on the same host), the 30 mutant builds,
lint, elab and formal share the same two cores. A two-core run therefore
stays far from the ten-minute aim, and on the loaded host, where the
pinned cores gave the runs well under half of their time, it is expected to
reach the limit of 6,600 s before it ends. large_vc0_load took 1,537 s of
its 1,800 s limit there, on 317 s of CPU time.

Planned tests
=============

The cases below are specified but have no test yet. Each names the behaviour
it must show.

+------+-----------------------------------------------------------------------+
| Case | Stimulus and expected outcome                                         |
+======+=======================================================================+
| P9   | Retrain cases R1 to R3 and the Murphi counterexamples replayed at the |
|      | top level, through the router ports.                                  |
+------+-----------------------------------------------------------------------+

Upset targets
=============

The unit upset tests flip one copy of a voted register, or one bit of a coded
word, at a falling edge and release it at once, so the flip lasts until the
next rising edge. route_upset, fault_upset and mgmt_upset flip every group of
their units under traffic, compare every result with their models and check
that VOTE_CORRECTED, or the unit's repair output, moves exactly once per flip.

The top-level upset tests (top_upset_voted, top_upset_groups,
top_upset_leaves) force the paths below, given relative to hmk_router in the
small build. Voted registers hold their copies in the unpacked array
copy_q[0:2] of hmk_tmr_reg, and one bit of one copy is flipped. A single
upset alters no packet and adds one to the counter named. Two copies flipped
alike are outside the fault model.

+------------------------------------------------------+------------------------------------+
| Path                                                 | Counter                            |
+======================================================+====================================+
| g_group[0].g_member[m].u_route.g_vc[v].u_state       | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| g_group[0].g_member[m].u_route.u_backlog, u_events   | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| g_group[0].u_table.u_control, u_events               | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| g_group[0].u_table.g_bank[b].u_state                 | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| u_fault.u_config, u_live, u_vc0                      | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| u_fault.g_port[p].u_state (p from 1)                 | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| u_fault.u_timeout.u_shared, g_port[p].u_timer        | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| g_link[p].u_link.u_rx.u_state, u_rx.u_result,        | VOTE_CORRECTED                     |
| u_tx.u_state, u_tx.u_held, u_train.u_state,          |                                    |
| u_replay.u_state, u_fix, u_events                    |                                    |
+------------------------------------------------------+------------------------------------+
| u_mgmt.u_engine.u_apb and u_pipeline, u_regs         | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| u_mgmt.u_inband.u_state, u_table.u_sequencer         | VOTE_CORRECTED                     |
+------------------------------------------------------+------------------------------------+
| u_mgmt.u_counters.u_events, g_epoch[e].g_counter[k]. | VOTE_CORRECTED                     |
| u_counter                                            |                                    |
+------------------------------------------------------+------------------------------------+
| g_input[p].u_inbuf.u_port, u_alloc.u_state,          | IN_ECC_CORRECTED of port p         |
| g_vc[v].u_vc.u_state                                 |                                    |
+------------------------------------------------------+------------------------------------+
| u_fault.g_port[p].g_restart[l].u_restart (l is 0 or  | VOTE_CORRECTED                     |
| 1)                                                   |                                    |
+------------------------------------------------------+------------------------------------+
| u_core_rst_tree.g_leaf[k].u_leaf (k from 0 to 12)    | None                               |
+------------------------------------------------------+------------------------------------+

Coded words are flipped in one bit of the stored word. The paths and their
outcomes are listed below.

+------------------------------------------------------+------------------------------------+
| Path                                                 | Outcome of a single flip           |
+======================================================+====================================+
| u_mgmt.u_counters.g_port[p].g_word[w].g_counter.     | Counter value kept, VOTE_CORRECTED |
| u_counter.data_q or check_q (w from 2 to 29, and 31) | plus one                           |
+------------------------------------------------------+------------------------------------+
| u_mgmt.u_counters.g_global[k].u_counter.data_q or    | As above                           |
| check_q                                              |                                    |
+------------------------------------------------------+------------------------------------+
| g_group[0].u_table.g_bank[b].row_q, while a lookup   | Lookup cancelled and repeated,     |
| reads it                                             | LOOKUP_CORRECTED plus one          |
+------------------------------------------------------+------------------------------------+
| g_group[0].u_table.g_bank[b].held_raw_q[h], during a | Row written back correct           |
| write-back                                           |                                    |
+------------------------------------------------------+------------------------------------+

A double flip in a coded counter sets it to 0xFFFF_FFFF and raises the
UNCORRECTABLE interrupt cause.

The large-build switch state is reached by the paths below, relative to
hmk_router with HMK_LARGE defined, and a single flip in a voted copy adds one
to VOTE_CORRECTED. xbar_hier_upset forces every crossbar group at the unit
level, in a random subswitch or output. large_upset forces the instances named
in dv/top/hmk_top_large_upset.sv through an agent bound into
hmk_switch_large, because Verilator resolves a hierarchical name through
g_switch into the generate branch of the small build.

+------------------------------------------------------+------------------------------------+
| Path                                                 | Group                              |
+======================================================+====================================+
| g_switch.u_switch.g_request[p].u_request,            | VA requests, allocation records,   |
| g_record[p].u_record, g_claim[p].u_claim,            | claims and subswitch credit        |
| g_slots[p].u_slots                                   | counters of input port p           |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.g_vcalloc[o].u_vcalloc.u_state,    | Owners, next owners and grantable  |
| u_grantable                                          | masks of output port o             |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.u_launch                           | Launch sideband                    |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.u_xbar.g_row[r].g_column[c].       | Row-bus sideband, buffers, output  |
| u_subswitch.u_bus, g_buffer[i].u_state, u_transfer,  | stage grants, holders and tags,    |
| u_hold, u_out, u_slot_free, u_report                 | output registers, report registers |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.u_xbar.g_output[o].u_assign.       | Assigner state and its wires       |
| u_state, u_wire                                      |                                    |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.u_xbar.g_output[o].u_column.       | Column register valid and paid     |
| u_valid, u_paid                                      |                                    |
+------------------------------------------------------+------------------------------------+

The large-build state without a vote, and the words, are flipped in one bit.
Their outcomes are listed below.

+------------------------------------------------------+------------------------------------+
| Path                                                 | Outcome of a single flip           |
+======================================================+====================================+
| g_switch.u_switch.g_input[p].u_age.older_q, tie_q    | Age order of one packet changed,   |
|                                                      | nothing counted                    |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.u_xbar.g_row[r].g_column[c].       | Another request wins one           |
| u_subswitch.older_q, tie_q, front_held_q, out_age_q, | arbitration, nothing counted       |
| u_xbar.age_count_q, g_output[o].u_column.pointer_q,  |                                    |
| g_output[o].u_assign.u_draw.pointer_q                |                                    |
+------------------------------------------------------+------------------------------------+
| g_switch.u_switch.u_xbar.g_row[r].g_column[c].       | Word leaves with one bit wrong,    |
| u_subswitch.bus_word_q, slot_word_q, out_word_q,     | corrected at the output,           |
| g_output[o].u_column.out_word, while the word is in  | OUT_ECC_CORRECTED of port o plus   |
| use                                                  | one                                |
+------------------------------------------------------+------------------------------------+
