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
| K1   | Large build not offered                      | The hierarchical crossbar of sixteen 8x8         |
|      |                                              | subswitches is not built. The 32-port build      |
|      |                                              | elaborates with a flat 32x32 switch core, which  |
|      |                                              | is not the architecture and is not tested.       |
+------+----------------------------------------------+--------------------------------------------------+
| K2   | Separate VC0 output register per subswitch   | Specified, not built (large build).              |
|      | and shared-pool credits owned by hmk_outq    |                                                  |
+------+----------------------------------------------+--------------------------------------------------+
| K3   | hmk_switch misses 600 MHz                    | Post-synthesis slack -1,121 ps at the slow       |
|      |                                              | corner without placement (``make synth           |
|      |                                              | UNIT=hmk_switch``). Cycle c5 chains output       |
|      |                                              | credit, VC allocation, switch allocation and the |
|      |                                              | crossbar launch. Not yet split.                  |
+------+----------------------------------------------+--------------------------------------------------+
| K4   | hmk_inbuf at the margin                      | Slack -12 ps before placement (``make synth      |
|      |                                              | UNIT=hmk_inbuf``), mostly one unbuffered RAM     |
|      |                                              | address net.                                     |
+------+----------------------------------------------+--------------------------------------------------+
| K5   | Idle VC0 latency uses the spare cycle        | top_latency measures 9 cycles on some seeds      |
|      |                                              | against the 8 of the stage plan (the limit is    |
|      |                                              | 9), so no cycle is left for splitting c5 (K3).   |
+------+----------------------------------------------+--------------------------------------------------+
| K6   | VC0 moving back to a re-enabled group link   | Specified (wait until the link carrying VC0 has  |
|      |                                              | no VC0 flit outstanding), not built. Older VC0   |
|      |                                              | packets still queued in the neighbor behind a    |
|      |                                              | dead link can be overtaken through the           |
|      |                                              | substitute link: open.                           |
+------+----------------------------------------------+--------------------------------------------------+
| K7   | Epoch accounting after head loss             | A packet destroyed without a readable head       |
|      |                                              | (double error in a head, packets behind the      |
|      |                                              | front in a flushed buffer, a discarded replay    |
|      |                                              | buffer) is not attributed to an epoch. The       |
|      |                                              | update procedure must bound its wait and read    |
|      |                                              | the fault counters.                              |
+------+----------------------------------------------+--------------------------------------------------+
| K8   | Truncation over-count after a link death     | The dead side counts every packet in its replay  |
|      |                                              | buffer, including packets the peer had already   |
|      |                                              | received.                                        |
+------+----------------------------------------------+--------------------------------------------------+
| K9   | Use cases 2, 4 (top level) and 5 not tested  | Planned as P1 to P4 in the test plan.            |
+------+----------------------------------------------+--------------------------------------------------+
| K10  | Coverage and formal targets not in CI        | Not written yet. Every unit now runs at the top  |
|      |                                              | level, so both are due.                          |
+------+----------------------------------------------+--------------------------------------------------+
| K11  | Link throughput at long serializer latency   | With ACKs every 32 words or cycles and a fixed   |
|      |                                              | 128-cycle NAK timer, throughput fell to about    |
|      |                                              | 69% at a serializer latency of 40 cycles.        |
+------+----------------------------------------------+--------------------------------------------------+
| K12  | Unprotected statistics and timers            | Traffic and error counters and the packet timers |
|      |                                              | are plain flops. An upset there changes a count  |
|      |                                              | or truncates a packet early (counted).           |
+------+----------------------------------------------+--------------------------------------------------+
| K13  | In-band engine serves one request at a time  | Port 0 stops taking flits until the response to  |
|      |                                              | the current request has left.                    |
+------+----------------------------------------------+--------------------------------------------------+
| K14  | Place and route not run                      | ``make pnr`` is not written yet.                 |
+------+----------------------------------------------+--------------------------------------------------+
| K15  | Handoff of one output VC between inputs      | With seven inputs sending VC0 to one output, the |
|      |                                              | output is busy 90% of the time (top_hotspot). A  |
|      |                                              | new owner takes the VC only after the tail of    |
|      |                                              | the previous packet won the output stage.        |
+------+----------------------------------------------+--------------------------------------------------+
