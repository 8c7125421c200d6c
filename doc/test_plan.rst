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
them. Each test starts from random initial state with the bound checkers of
rtl/assert active, runs on a fixed seed and ends with a single verdict line.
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
|                                  | link_death_one_way, fault_link                |
+----------------------------------+-----------------------------------------------+
| 4. Upsets corrected or contained | prim_secded, prim_regs, inbuf_ecc_single,     |
|                                  | inbuf_ecc_double, table_ecc, outq_check,      |
|                                  | switch_flip (unit level only)                 |
+----------------------------------+-----------------------------------------------+
| 6. Link errors retried           | top_bit_errors, link_random_ber6,             |
|                                  | link_crc_credit, link_alias, link_both_lose   |
+----------------------------------+-----------------------------------------------+
| Table and path addressing        | top_table, top_path, route_*, table_*         |
+----------------------------------+-----------------------------------------------+
| Resets                           | top_core_reset, top_apb_reset,                |
|                                  | top_port_restart, link_core_reset,            |
|                                  | mgmt_apb_reset, mgmt_core_reset               |
+----------------------------------+-----------------------------------------------+

Large build
===========

The large-build tests run the top-level testbench of the small build with
HMK_LARGE defined (file list dv/top/top_large_tb.f), so the endpoints,
serializer models, reference model and scoreboard are the same. The tests are
written in dv/top/hmk_top_large_tests.svh and only read the pins and the
registers. Each one ends with the drain of the testbench, which checks that
every packet was delivered once and in order per VC0 source, that no flits of
two packets interleave within a VC, and that every endpoint credit count is
back at zero.

A large-build simulation runs much slower than a small-build one, so CI runs
short versions. The plusarg +full selects the lengths given in the last
column (for example ``build/tests/hmk_top_tb/top_large_tb/sim +test=large_uniform
+seed=203 +full`` after a ``make test TESTS=large_``).

+---------------------+--------------------------------------------+------------------------------------+----------------------+
| Test                | Stimulus                                   | Seen at the ports                  | CI length, +full     |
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
|                     | random other ports, sinks never stall      | on every output                    |                      |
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
|                     | the target) to port 20, whose bulk credits | after their heads arrived          |                      |
|                     | are stopped, throttled and free in turn,   |                                    |                      |
|                     | and VC0 from three inputs                  |                                    |                      |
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

Only large_latency has run to a verdict so far (248 port pairs, worst 13 cycles). The
testbench elaborates with the hierarchical crossbar, but the flattened model
is about 300 MB of C++, and no build finished within the runner limit of
1,200 s on a loaded host, even split into 32 output groups. It is therefore
compiled without C++ optimization (dv/top/top_large_tb.f), and the tests are
listed in dv/known_issues.txt until they have run.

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
A build of this bench at -O0 takes about 15 minutes on a loaded host, and the
longest test runs for about 150 s.

+----------------------+-------------------------------------------------------------------+
| Test                 | Stimulus and check                                                |
+======================+===================================================================+
| xbar_hier_random     | Random packets from all 32 inputs on all VCs, random lane stalls, |
| xbar_hier_random_s2  | slow credit return and stopped VCs. Every flit leaves once, in    |
|                      | order, unchanged and on the port in its codeword, packets never   |
|                      | interleave within an output VC, every buffer slot comes back, a   |
|                      | credit is drawn only when available, no flit leaves without a     |
|                      | drawn credit, at most 8 drawn credits stay idle per VC, and the   |
|                      | downstream buffer and the lanes never overflow.                   |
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

Planned tests
=============

The cases below are specified but have no test yet. Each names the behaviour
it must show.

+------+-----------------------------------------------------------------------+
| Case | Stimulus and expected outcome                                         |
+======+=======================================================================+
| P1   | Use case 2 on the large build: uniform random traffic reaches at      |
|      | least 80% of link rate.                                               |
+------+-----------------------------------------------------------------------+
| P2   | Use case 2 fabric: four small-build routers, two links on pairs (1,2) |
|      | and (3,4), one on the others, three endpoints each, adversarial       |
|      | permutation across the single-link pairs. Adaptive tables deliver at  |
|      | least 1.5 times the throughput of minimal-only tables.                |
+------+-----------------------------------------------------------------------+
| P3   | Use case 4 at the top level: forced single and double flips in buffer |
|      | data, pointers, free list, table rows, crossbar and output stages and |
|      | voted registers under traffic. Single flips alter no packet, double   |
|      | flips truncate one packet with an error end mark and a counter.       |
+------+-----------------------------------------------------------------------+
| P4   | Use case 5: the five-step table update driven in band from an edge    |
|      | port, with VC0 traffic whose route changes. Each packet routes on one |
|      | epoch, nothing is lost, VC0 stays in order, and the epoch counters    |
|      | balance modulo 2^32 across a wrap.                                    |
+------+-----------------------------------------------------------------------+
| P5   | Large build: a bulk flit waits in a subswitch output register while  |
|      | a VC0 packet of the same subswitch output arrives. The separate VC0   |
|      | output register lets the VC0 tail leave within 60 cycles.             |
+------+-----------------------------------------------------------------------+
| P6   | Large build: four subswitches feeding one output each hold a VC with |
|      | at least 32 flits outstanding while the shared pool has one free      |
|      | slot. Exactly one flit is granted against it.                         |
+------+-----------------------------------------------------------------------+
| P7   | Two parallel links carry VC0 for one destination. The link carrying   |
|      | it dies with VC0 words in its replay buffer, VC0 moves to the other   |
|      | link, and the first link later recovers and is re-enabled. No VC0     |
|      | packet of the flow arrives out of order, and every lost one is        |
|      | counted.                                                              |
+------+-----------------------------------------------------------------------+
| P8   | All 31 inputs of the large build send VC0 to one output.              |
+------+-----------------------------------------------------------------------+
| P9   | Retrain cases R1 to R3 and the Murphi counterexamples replayed at the |
|      | top level, through the router ports.                                  |
+------+-----------------------------------------------------------------------+
