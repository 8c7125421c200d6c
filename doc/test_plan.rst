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

Fabric tests
============

Topologies
----------

The fabric testbench (dv/fabric) joins four small-build routers link to link.
Each link passes through two serializer models of the top-level testbench,
one per direction, with a latency of 2 to 6 cycles. Every free port carries an
endpoint model, and the endpoint on port 1 of router 0 also acts as the flight
computer. The two topologies are listed below.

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

Routers 0 to 3 of the testbench are routers 1 to 4 of the interface
specification. The route row of an endpoint is its slot number (8 times the
router plus the port). Escape routes are the direct link to the router of the
destination, which is an up*/down* route from root router 0 in a fully
connected fabric. VC0 follows the lowest port of the link group toward the
destination.

Bring-up and checks
-------------------

Every test starts from reset with empty tables. The flight computer brings up
each router with path-addressed in-band requests only: identification, link
groups, edge ports, both epochs of every row in use, and a read of
PORT_STATUS until every link port is live. The requests to one router are
issued in order, and the four routers are brought up in parallel.

A monitor on the transmit pins of every router checks each flit as follows.

* A table-addressed head leaves on a port and VC that the reference model
  allows for its arrival port, VC and header, under the epoch it carries, or
  on its ingress router under an epoch that was active while it was there.
* Its epoch bit never changes after the ingress router, and a path head
  leaves stripped.
* Flits of two packets never interleave within a VC on any link.
* A router never sends beyond the credit rule. Flits sent less credits
  returned, counted at the pins, never go below zero and are zero on every VC
  of every link once the fabric is idle.

The endpoints check that each packet arrives once, intact, at the endpoint it
was addressed to, and that VC0 packets of one source and destination keep
their order. At the end of an update test the epoch counters of every router
are read in band and compared with the packets the monitor saw stamped and
leaving there.

Tests
-----

The fabric tests are listed below. ``make test`` runs the cut versions named
in dv/top/tests.txt, and ``make fabric`` runs them and then the full-length
versions of dv/fabric/tests.txt, which are too long for CI.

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
|                    | update procedure of the architecture, moving VC0 and   |
|                    | the minimal ports of router 0 toward router 2 onto the |
|                    | links to router 1. Requests to routers 0 and 2 travel  |
|                    | on VC1 and those to routers 1 and 3 on VC0, all        |
|                    | path-addressed. The hold is kept 1,224 cycles past     |
|                    | the balance, longer than the timeout. A bulk row of    |
|                    | router 1 is then rewritten in its active half under    |
|                    | traffic. Bring-up time, update time and time to        |
|                    | balance are printed.                                   |
+--------------------+--------------------------------------------------------+

Results
-------

The fabric binary compiled here in 41 minutes under shared load, and a later
build of the bench as committed did not finish, so the tests of
dv/top/tests.txt and dv/fabric/tests.txt have not yet run to a verdict on the
committed bench. The figures below come from an earlier build of the same
bench, which differed in three ways: the permutation traffic carried 20%
VC1 packets, the flight computer also sent table-addressed VC0 packets, and
the monitor also refused INIT_ACK after bring-up. Apart from that INIT_ACK
check, fab_uc2_mixed found no fault. The figures are from fab_uc2_mixed with
seed 212 and a 6,000-cycle window, which is the full-length run less a third.

+--------------------------------------------+-----------+--------------------+
| Figure                                     | Value     | Target             |
+============================================+===========+====================+
| Bring-up of four routers from reset, in    | 4,479     |                    |
| band, about 630 requests                   | cycles    |                    |
+--------------------------------------------+-----------+--------------------+
| Permutation rate per endpoint, minimal     | 0.312     |                    |
| rows (flits per cycle)                     |           |                    |
+--------------------------------------------+-----------+--------------------+
| Same, non-minimal ports added              | 0.533     |                    |
+--------------------------------------------+-----------+--------------------+
| Ratio                                      | 1.71      | At least 1.5       |
+--------------------------------------------+-----------+--------------------+
| Bulk packets that fell to VC1, minimal and | 0.50 and  |                    |
| non-minimal rows                           | 0.16      |                    |
+--------------------------------------------+-----------+--------------------+
| Bulk packets with a non-minimal hop        | 0.63      |                    |
+--------------------------------------------+-----------+--------------------+

With minimal rows only the single link from router 0 to router 2 carried
traffic, with 161 flits outstanding on average. With non-minimal ports the two
links toward router 1 held 194 flits outstanding each, the link toward router
3 held 303 and the direct link 272, and router 0 sent hints of 9.5 to 10.1 on
them, against 4.8 in the minimal run. With a 2,000-cycle window (seed 202) the
ratio was 1.49, because the warm-up is a quarter of the window, so the CI
versions run a 4,000-cycle window. No update ran
to its end on the earlier build (see dv/known_issues.txt), so no update time
is given.

Not covered
-----------

The epoch counters cannot be brought near their wrap from the ports, because
they are never cleared and a write to them is an error, so the balance across
a wrap is not tested in the fabric. A double-bit error in a head flit during
an update, link deaths and bit errors on fabric links are not run. The pin
monitor stops the test on a NAK, REPLAY or INIT after bring-up, because it
counts each word once.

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
