.. ============================================================================
.. architecture.rst
.. Units, pipeline, routing, buffers and fault handling
.. ============================================================================

==================================
Hummock-RTR Architecture
==================================

.. sectnum::
   :depth: 2

Overview
========

Hummock-RTR is an input-queued, credit-flow-controlled packet router with four
virtual channels on each port. It is built in two sizes from one parameterized
source. The large build has 32 ports, a hierarchical crossbar of sixteen 8x8
subswitches and a 4,096-row route table. The small build has 8 ports, a flat
crossbar and a 256-row table, and it is the default. The define HMK_LARGE
selects the large build, and each unit takes its sizes from hmk_pkg.

Port 0 connects the management unit to the crossbar. Ports 1 to P-1 are link
ports, each with an external serializer that passes one 80-bit word per cycle
in each direction. The block runs on one 600 MHz clock (1.667 ns), with the
APB slave on the same clock. What is seen at the ports and registers is
specified in the interface specification (interface.rst), and this document
describes how the design produces it.

Units
=====

The router is built from the units below. Units connect through SystemVerilog
interfaces with modports, and the top level, hmk_router, has flat ports only.

============= ================================== =====================================================
Unit          Instances                          Function
============= ================================== =====================================================
hmk_link      one per link port                  Link words, CRC-8 and CRC-16, go-back-N retry with a
                                                 128-word replay buffer, credit return, heartbeat,
                                                 bring-up
hmk_inbuf     one per link port, a small one     4 KiB shared input buffer, per-VC linked lists,
              for port 0                         SEC-DED, cut-through bypass, four staging registers
                                                 per VC
hmk_route     one per port                       Route of the head at the front of each VC, path
                                                 stripping, port and class selection, VC0 hold
hmk_table     one per group of 8 ports           Two-epoch route table in two banks, scrubber,
                                                 clone walk, lookup arbitration
hmk_table_row one per table bank                 SEC-DED check of the row as read, row held for
                                                 write-back, write-back coding
hmk_costorder one                                Cost of each output port and the cost-order matrix
hmk_vcalloc   one per output port                Output VC allocation under the escape rule
hmk_swalloc   per port, per subswitch, per       Speculative separable switch allocation, VC0 first,
              column                             age order within a class
hmk_xbar      one                                Flat 8x8 crossbar, or sixteen 8x8 subswitches with
                                                 column stages
hmk_outq      one per port                       Credit mirror, output check and head rewrite, output
                                                 staging with a VC0 lane, congestion estimate and hint
hmk_fault     one                                Voted configuration and link state, link-death
                                                 decision, port mask, packet timers and truncation
hmk_mgmt      one                                APB slave, in-band request engine on port 0, register
                                                 decode, counters, table access
============= ================================== =====================================================

hmk_vcalloc, hmk_swalloc and hmk_xbar sit inside one wrapper, hmk_switch. The
small build uses a single allocator for the 8x8 crossbar. Shared primitives
(RAM wrappers, SEC-DED encoder and decoder, CRC, voted registers, arbiters,
FIFOs and the reset synchronizer) are placed in rtl/prim. Two of them,
hmk_fifo and hmk_ecc_reg, are instantiated by neither build. hmk_fifo shows
its oldest entry while it is not empty, and its full, empty and count outputs
follow from the entries held. hmk_ecc_reg reads RESET_VALUE after reset, takes
d at a clock edge with we high, and raises no flag without an upset.

Data path
=========

A flit passes the units in this order: hmk_link receive, hmk_inbuf, hmk_route
with hmk_table, hmk_vcalloc and hmk_swalloc, hmk_xbar, hmk_outq and hmk_link
transmit. Credits flow the other way. When a flit leaves hmk_inbuf, a credit
is queued at the hmk_link transmitter of the same port. A credit received by
hmk_link goes to hmk_outq of the same port.

Each flit is protected by SEC-DED from the moment it is written into the input
buffer until the output queue checks it. The staging registers hold the buffer
codeword. The crossbar codeword adds the tags the output needs (head rewrite,
output VC, output port and the index of the flit in its packet), and its check
bits are derived from the buffer check bits by linearity, so no decoder sits
on the common path. The Hsiao code is chosen so that the code of a shorter
word is a prefix of the code of a longer one for the same number of check
bits.

Pipeline
========

Every stage must fit 1.667 ns at the slow corner, including clock-to-output,
setup and wire, which leaves about one 32-bit add of logic (1.1 ns). A stage
therefore starts from register outputs only, and no stage holds both a choice
among requesters and the state update that depends on it. The update is made
in the next cycle from a registered grant, and until it is made the stages
read the grant in place of the state it will write. The one exception is the
switch output stage, which pops the staging register and spends the credit
in its grant cycle, because the next flit of the input and the credit flag of
the next cycle need them. SEC-DED correction is
kept off the common path. The table and the output queue use data as read and
compute the syndrome in parallel. A non-zero syndrome cancels that cycle's
result, and the step is repeated with the corrected data. The input buffer
presents a staging head as valid only when its syndrome is zero.

Small-build stages
------------------

The stage budget of a VC0 head in an idle small build is given below. Cycle 0
is the cycle in which the word is on the receive pins.

===== ========================================================================= ============================
Cycle Work                                                                      Unit
===== ========================================================================= ============================
0     Receive register                                                          hmk_link
1     CRC check, flit into the buffer and, by the bypass, into staging. Lookup  hmk_link, hmk_inbuf,
      requested from the receive register, bank arbitration, RAM address        hmk_route, hmk_table
      registered
2     Table RAM read, row registered. The lookup is confirmed by the head in    hmk_table, hmk_route
      staging or cancelled
3     Row used as read with the syndrome in parallel, port and class selection  hmk_route
      registered
4     VC allocation, grant registered. In parallel the switch input stage picks hmk_vcalloc, hmk_swalloc
      one VC per input into the pick register
5     Switch output stage, credit spent, staging popped, select and launch word hmk_swalloc, hmk_vcalloc,
      registered. Owner state, allocation record and route acknowledgement      hmk_xbar
      written from the grant of cycle 4
6     Crossbar traversal from the launch registers into the output register     hmk_xbar
7     Output check, head rewrite, word select, CRC, replay write, transmit      hmk_outq, hmk_link
      register
8     Word on the transmit pins
===== ========================================================================= ============================

The total is 8 cycles against the limit of 9. The cycle spent on the
registered grant of the output stage is won back by starting the lookup one
cycle earlier, and the spare cycle absorbs a control word of the transmitter
(section `Coming flits`_). A head that arrives behind other flits of its VC,
or whose early lookup the table does not grant, is looked up from staging as
before and takes one cycle more.

The work of each stage from the lookup on and the registers it starts from
are listed below.

===== ================================================== ========================================
Cycle Logic                                              Starts from
===== ================================================== ========================================
1     Head decode of the receive register, empty VC      Receive register, buffer VC state, route
      test, lookup request, bank arbitration, RAM        records, bank arbiter
      address
2     Confirmation of the early lookup                   Staging valid and kind, route records
3     Row check and port selection                       Row register, cost-order matrix, live
                                                         ports, route records
4     VC allocation: candidate mask, one round robin per Route result, records, grant registers,
      output VC, lower VC kept on a double win, grant    free and open VC masks, release
      register written                                   register, credit flags
4     Input stage: tier by class, 4-entry age order,     Staging valid and kind, records, grant
      pick register written                              and release registers, owner state,
                                                         credit flags, age matrix
5     Output stage: one request per input, VC0 first,    Pick and grant registers, records, owner
      32-entry age order, grant, pop, spend, select and  state, release register, credit flags,
      end marks registered                               staging
5     Launch word: check bits of the upper fields, word  Pick and grant registers, staging,
      of the picked VC into the launch register          records
5     Owner state and records from the grant and         Grant and release registers, owner
      release registers, free and open masks             state, abort
      registered
5     Credit flag for the next cycle                     Mirror counts, registered spend, spend of
                                                         this cycle (late select)
6     Crossbar: 8:1 AND-OR of the launch registers into  Launch and select registers
      the output register
===== ================================================== ========================================

Measured timing
~~~~~~~~~~~~~~~

The worst setup slack in picoseconds of each stage is given below, at the
slow corner before placement. A stage is named by the register group it ends
in, as printed on the endgroup lines of make synth. The hmk_switch column is
from make synth UNIT=hmk_switch, which times the switch core with its output
queues between ports, and the hmk_router column is from make synth
UNIT=hmk_router SYNTH_HIERARCHICAL=1, timed on the flattened netlist. A
dash marks a group that the unit does not contain.

===== ======================================== ========== ============ ============
Cycle Stage                                    Group      hmk_switch   hmk_router
===== ======================================== ========== ============ ============
0     Receive register                         rx_word    --           1145.8
1, 5  CRC check, buffer and staging write      staging    --           -955.3
1, 5  Buffer pointers and free list            inbuf      --           -1216.3
1     Lookup request and bank arbitration      table      --           -311.8
2     Table RAM read into the row register     table_row  --           1314.7
3     Row check and port selection             route      --           -753.3
4     VC allocation                            vcalloc    711.8        64.6
4     Switch input stage                       pick       183.8        -37.5
5     Switch output stage, records and grants  swalloc    257.8        -417.6
5     Select and launch registers              launch     347.8        -213.8
5     Credit flag                              outq_flag  171.8        -632.5
6     Crossbar traversal                       xbar_out   322.2        -430.8
7     Output queue                             outq       209.1        -465.0
7     Transmit register                        link_tx    --           -491.8
===== ======================================== ========== ============ ============

Both columns were measured with four staging registers per input VC and
include the reset and restart paths. The pop granted by the switch output
stage also steers the shift of staging and the insert position of a landing
or bypass flit. The launch select still reads one fixed front register per
VC.

The hmk_switch column was measured before the grant rule of section
`Allocation and switching`_. With it, the switch core meets 1.667 ns on its
own with 25.6 ps to spare (make synth UNIT=hmk_switch), with a fifth of the
period left at each port. The hmk_router column was measured with the grant
rule, the VC0 lane of 2 x IN_FLIGHT flits, and the link and the input
buffer taking the port restart and the core reset one cycle
ahead. The whole router gives -1216.3 ps, and its worst paths cross units
within one cycle. They start at the voted state of a VC allocator and run
through the switch output stage and the pop into the pointer RAM write of an
input buffer. No path from a reset leaf or a restart flop fails, and the
worst of them has +297.6 ps. The failing stages are listed in
doc/known_issues.rst.

Early lookup
~~~~~~~~~~~~

A table-addressed head in the receive register starts its lookup in cycle 1,
in parallel with its CRC check, when its VC at the input is empty and its
route record is idle. The VC is empty when the buffer holds, stages and reads
no flit of it, which the buffer decides from its registered state (front
empty on hmk_front_if), so an accepted head lands at the front. The receive
register marks such a word as unchecked on hmk_flit_if. The management input
on port 0 marks the word in its response register the same way.

In cycle 2 the lookup is confirmed when the head is valid at the front of its
VC, and it is cancelled otherwise. A word that fails its CRC, a word the
buffer drops, a head aborted by a flush and a staging register with a
non-zero syndrome all cancel it. A cancelled lookup counts no event, its
response is discarded, and a head that reaches the front later is looked up
from staging. Only one lookup per port is requested in a cycle, lowest VC
first across both kinds of request, and the table's rule of no grant in the
cycle after a grant still holds.

Switch allocation in three stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

VC allocation and the switch input stage run in parallel in cycle 4, as
before. The input stage may pick a head that requests its VC in that cycle
when the head is eligible for a free VC with a credit, or asks for a VC whose
end flit is in a pick register. It decides both from registers, with the VCs
offered as rule 5 gives, without waiting for the choice. The output stage in cycle 5 then grants the
pick only if the VC allocation succeeded. The rules below keep the state
updates out of the cycles that choose.

1. The VC allocator of an output registers its grant per output VC (the
   requester, and whether the VC was free) and writes the owner state from it
   in the next cycle. A requester that aborts in that cycle loses the grant,
   and the VC stays free or its slot stays empty. The output stage grants no
   flit of an input VC whose abort is high.
2. The switch allocator registers the same grant per input VC with the port
   and rewrite of the request that was granted. The allocation record is
   written from this grant register in the next cycle, and the route unit is
   acknowledged in that cycle, both only while the route unit still offers
   the head. Until the record is written, the stages read the grant register
   in its place, and the VC allocator takes no request from that input VC.
3. The free and open masks registered in cycle t do not show the grant of
   cycle t, so in cycle t+1 the grant registers mask them. A VC granted into
   its slot is not offered, and a VC granted as free is offered only for its
   empty slot.
4. A tail, single flit or error end mark that wins the output stage in cycle
   t releases its output VC in cycle t+1, from the release register, and its
   allocation record is freed in the same cycle. The stages treat the record
   as free from cycle t+1 on.
5. Every VC is offered as the update of the cycle leaves it. A VC released
   in cycle t+1 is already offered in cycle t+1, as a free VC when it has no
   next owner and no grant is applied to it, else with an empty next-owner
   slot. A grant into the slot of a VC released in the same cycle also leaves
   an empty slot.
6. In the cycle in which a grant or a release is applied, the requester that
   owns the VC after the update counts as its owner for the input and output
   stages. These are a grant into a free VC, a grant into the slot of a VC
   released in that cycle, and the next owner of a VC released in that
   cycle. Its flits may win the output stage in that cycle.

An abort raised while a head waits for its VC withdraws the request in that
cycle, and an abort in the cycle after the grant drops the grant (rule 1).
Once the record is written, an abort releases the VC or empties the slot as
before. An abort is not passed to the VC allocator for an input VC whose end
flit is in the release register, because it belongs to the packet behind,
which holds no VC, and it must not meet the release and a grant of the same
VC in one update. No VC of a dead port is requested, and a port whose live
bit falls is no longer requested in that cycle. A grant registered before
that is still applied, and its packet then waits like any packet committed
to a dead port (section `Dead output`_).

The route unit routes a waiting head again in the grant cycle without
seeing the grant, so it can drop the head or withdraw a VC0 offer in that
cycle. The route result of the next cycle is then not valid, the grant is
not acknowledged, and it is passed to the VC allocator as an abort, which
drops it (rule 1). The requester holds no other VC in that cycle, so the
abort releases nothing else. A head that the route unit moves to another
port in the grant cycle keeps the grant of the old port, which was live in
that cycle, and its record names that port.

The output stage starts from registers wherever it can, because its pop and
spend are used by other units in the same cycle. The VC allocator registers,
from its next state, the requesters that hold a VC and those that wait for
one (next owners and grants not yet applied), and only the release of the
cycle is decoded after the flops to form the active flags of rule 6. The pick
register also holds its VC and port one-hot. Each input folds the signals
that arrive late from other units (front valid and abort, route valid,
credit flag and dead port) into one request bit. The picks of one output are
then compared in pairs by class and by one order matrix per group of eight
ports, which every output shares, and the request bits enter only the last
gates. An upset in the order matrix can close a loop among the picks, so
that an output finds no oldest request. Such a loop is found among the
registered picks, and the matrix is then rewritten in input order for the
next cycle, so the output loses at most one cycle.

The output stage writes the select of every output and the end marks of the
granted flits into voted registers. Each input also registers the codeword of
its picked VC in a launch register, whether it wins or not, so the crossbar of
cycle 6 is an AND-OR of registers steered by a registered grant. The pop and
the spend leave the output stage in the grant cycle, as before.

Handoff of an output VC
~~~~~~~~~~~~~~~~~~~~~~~

An output VC passes from one packet to the next with no idle cycle. The
handoff between an owner A, a next owner B and a head C of a third input, all
of single flits on VC0 of one output, is shown below.

======= ================================================================================
Cycle   Event
======= ================================================================================
t-1     A's flit is picked, and B holds the next-owner slot
t       A's flit wins the output stage. A's flit is in a pick register and closes the
        VC, so B's head is picked
t+1     Release of A applied, B promoted (rule 6), B's flit wins. B's flit closes the
        VC, so C's head is picked, and C is granted the slot, which is offered
        because of the release (rule 5)
t+2     Release of B and grant of C applied together, C owns the VC (rule 6) and its
        flit wins from the grant register (rule 2)
======= ================================================================================

A free VC released in cycle t+1 can be granted to an adaptive head in the
same cycle, and that head's first flit can win in cycle t+2, two cycles after
the tail, against one cycle before. Other VCs of the output can use the idle
cycle.

Coming flits
~~~~~~~~~~~~

Every output announces a flit one cycle ahead (coming on hmk_xbar_if and
hmk_txq_if). In the small build coming is the OR of the registered select of
the output, so it is set exactly in the cycle before the flit reaches the
output queue. The transmitter does not load an ACK or heartbeat in a cycle in
which a flit is coming and none is offered, because a loaded control word
goes out before a flit and would cost the head a cycle. It holds such a word
for one cycle at most and never twice in a row. A heartbeat becomes due two
cycles before half the period runs out, so a held heartbeat still leaves
within the half period whatever coming does. NAK, REPLAY and the training words are never
held back.

Large-build stages
------------------

The large build shares cycles 0 to 3 with the small build and then passes the
hierarchical crossbar, as below. VC allocation gets a cycle of its own,
because the allocator of an output port chooses among 128 input VCs, and the
switch is not requested speculatively. The owner state is written in the next
cycle, as in the small build. The column stage registers its release, which
is applied together with the grant registers, so a slot grant and a release
of the same VC meet in one update as in the small build. After a request is
registered, its input VC may change port, and its port may ask for a claim on
the same subswitch buffer, only two cycles later, when the record and the
claim of the first grant mask the second request.

The coming hold of the transmitter is built in both builds. The rest of the
large-build plan (the early lookup, the registered VA grant, the registered
column release, the request spacing and the assignment register of the
subswitch) is not built yet, and the large build keeps the stages and the
figures of its previous release until it is.

===== ========================================================================= ============================
Cycle Work                                                                      Unit
===== ========================================================================= ============================
0-3   As in the small build
4     Route result decoded into a request per output port and registered with   hmk_switch_large
      its port, VC mask and rewrite
5     VC allocation among 128 input VCs, grant registered                       hmk_vcalloc
6     Owner state, allocation record and buffer claim written from the grant    hmk_vcalloc,
      register                                                                  hmk_switch_large
7     Input stage, subswitch credit spent, staging popped, codeword and         hmk_switch_large
      sideband into the launch register. The assigner draws the first credit
8     Row bus wire into the row-bus register of the subswitch. The credit       hmk_subswitch
      assignment into the assignment register of the subswitch
9     Subswitch output stage from the row-bus register or a buffer head,        hmk_subswitch
      downstream credit spent, buffer popped, grant registered
10    Flit read from its slot by the registered grant into the VC0 or bulk      hmk_subswitch
      output register
11    Column stage across the four rows into the column register, VC released   hmk_column
      by a tail
12    Output check, head rewrite, word select, CRC, replay write, transmit      hmk_outq, hmk_link
      register
13    Word on the transmit pins
===== ========================================================================= ============================

The total is 13 cycles against the limit of 14. The data move of cycle 10 is
kept out of the output stage, because one cycle cannot hold the credit and
room checks, the 32-requester age arbiter and a 32:1 word select. The credit
assignment enters the subswitch through a register, so the holders are
updated from local registers only, and the first credit of an idle VC reaches
its holder in cycle 9 together with the head. The spare cycle is kept for a
wire stage on the columns. A wire stage on a row bus also lengthens the
subswitch credit loop, and it needs a fifth buffer slot per VC (section
`Large build`_). The table is a plan until the large build is measured at the
top level.

The large build announces a flit on coming while any of the eight output
registers that feed the column stage of the port holds a flit for it, because
that flit can be in the column register in the next cycle. The transmitter
treats it as in the small build.

Link layer
==========

hmk_link carries flits and credits over one serializer link in each direction
and recovers from word errors with go-back-N retry. The word formats, both
CRCs and the receiver and transmitter rules are given in the interface
specification. The main points are summarized here.

Data words are numbered modulo 256. The number is not sent but enters the
CRC-8 as context, so each word is checked against the number the receiver
expects next. While up, control words are checked against the same context as
data words. A receiver that sees a failure sends one NAK and then discards all
data words unchecked until the matching REPLAY arrives, because after a
failure it no longer knows the context the sender used and a single flipped
CRC bit could alias. Control words carry a CRC-16 of their own, which is the
only check applied to them while the receiver discards, so both ends can read
each other's NAKs even when both directions failed within one round trip.

ACKs go out every 32 accepted words, or sooner with the heartbeat, which
comes every 31 cycles on a busy link. Each transmitter also times the
acknowledgement of one word at a time, and a side whose loop is too long for
that cadence acknowledges sooner, so the peer's 128-word window stays open up
to a serializer latency of 58 cycles. The NAK timer of 160 cycles covers the
replay round trip of the longest supported link.

Each data word can return one credit. Pending credits wait in per-VC counters
at the transmitter and leave on the next data word, a null word when no flit
is waiting. Credits are replayed with their words and taken only from accepted
words, so each is counted once.

A control word goes out at least once every half heartbeat period, and a
link that hears no good control word for 4 x HEARTBEAT_PERIOD cycles is
declared dead, so a drop of three periods is recovered by retry. INIT and
INIT_ACK keep the same half-period cadence in training and while answering,
which extends the bound to a drop against a peer that restarts its port or
has not yet heard this side's INIT_ACK. While answering, the INIT_ACK is
requested one cycle earlier than in training, so that it is loaded in the
cycle the heartbeat falls due and takes its place, instead of following an
ACK heartbeat by one cycle. Bring-up uses
INIT and INIT_ACK control words with context zero. An INIT carries the
receiver's expected number, whether the sender lost its state, and the per-VC
count of flits it holds plus credits it still has to send, from which the peer
restarts its credit mirror when state was lost. Credits on words in the replay
buffer are left out of that count, because they are dropped with the buffer
whenever the peer restarts its mirror. Each side also sends a 2-bit training
token, advanced at each entry into training, and an INIT_ACK echoes the token
of the INIT it answers. A training side goes up only on an INIT_ACK that
echoes its current token, so a stale answer to an earlier attempt of its own
cannot bring it up. An answer the peer sent before a restart of the peer can,
and the side then runs on old counts until the peer's next INIT retrains it. A side
that kept its state resumes from the peer's expected number, so a retrain
between two such sides loses, repeats or miscounts nothing. A link declared
dead walks its replay window at once and holds its packets as unknown, and it
retrains as a side that lost its state. At the bring-up a second walk counts
the packets whose head the peer never received, by the expected number in the
peer's INIT, and the peer closes the packets it holds open. The rule is given
once, in section Replay window after a lost state of the interface
specification. Old words are never replayed after recovery, so VC0 order
holds when the port comes back.

The path of a link death from the receive pins to the adaptive sets is the
same in both builds. Its stages are listed below, counted from the
receive-pin cycle c of the last good control word, with P = HEARTBEAT_PERIOD.

======================== ==========================================================
Cycle                    Stage
======================== ==========================================================
c + 4 x P + 1            Watchdog decision in hmk_link_rx
c + 4 x P + 2            Registered death (link_dead and the LINK_DEATH event)
c + 4 x P + 3            Link leaves UP, masked and dead registers of hmk_fault
c + 4 x P + 4            Voted live register, applied to every adaptive set
c + 4 x P + 5            Route choice register, and the allocator's live copy
======================== ==========================================================

The live bit therefore falls 12 cycles inside the mask time of the
interface specification (4 x P + 16 cycles after c).

The retry, credit and retrain protocol is model-checked in Murphi (dv/model,
run by make model, 13 configurations of at most 300 s each). The message model
covers retry, credits, bring-up, retrain and port restart with four sequence
numbers, a window of 2, one credit per VC, two words in flight per direction,
one or two VCs and a 2-bit token. Each run injects one or two kinds of fault
(word loss, corruption, garbage, CRC alias, link drop, one-sided watchdog
expiry, port restart, core reset). It checks that each flit is delivered once
and in order or counted as truncated, that credits are conserved, that held
never exceeds the limit, and that all traffic can always complete. The
pipeline model covers the transmitter and receiver cycle by cycle, with the
replay RAM latency, on a link that starts up, with one loss or corruption per
run.

The models leave out several faults of different kinds in one run, more than
two flits or two VCs, the shared-pool credit rule, heartbeat timing, and a NAK
timer shorter than the round trip, which the message model abstracts as
expiring only once both directions are quiet. The pipeline model leaves out
training and retrain. A lost word followed by a word whose CRC error matches
the aliasing pattern is a known residual failure and is not in the runs. Each
counterexample found became a directed test of hmk_link.

Buffers and credits
===================

Input buffer
------------

Each link port buffers 512 flits (4 KiB) in one RAM shared by the four VCs.
Each VC is a linked list. A free-list FIFO holds released slots, and a
fresh-slot counter hands out slots never used since reset, so no
initialization walk is needed. Each VC has 32 reserved slots and draws on a
shared pool of 384. Each stored flit carries SEC-DED over the flit and its
kind. The port 0 buffer is smaller (64 slots, 8 reserved per VC, 32 shared)
because it holds only management responses.

Each VC has four staging registers at the front of its queue, kept as a
shift register. The front register is fixed, each register has its own
syndrome check, and a pop shifts the others forward by one. A flit that
arrives at a VC with an empty queue goes straight into staging, which is the
cut-through bypass. Flits reach the crossbar only from staging, and staging
lets a VC win back-to-back grants.

The pop of the switch output stage and the route discard arrive late in the
cycle. Each VC therefore computes its next state and staging for both values
of each strobe from registers and the early inputs, and the strobes select
the result in the last mux level. The next-pointer word of an arrival is
encoded for both values of a pop of its VC, and whether a landing is taken is
found for both values of a pop of the landing VC. The selects sit in a module
whose hierarchy is kept in synthesis, so that a strobe is not moved back into
the logic ahead of it.

The events found by the staging syndromes, the checks and the services
(IN_ECC_CORRECTED, IN_HEAD_DISCARD, IN_BODY_ERROR, IN_LINK_CLOSE and
IN_TRUNCATION) leave the buffer from its voted port register, one cycle after
the cycle in which they occur. The arrival events and IN_FLUSH leave in their
own cycle.

A RAM read issued in cycle c lands in staging in cycle c+1 and is visible in
c+2. The port issues one read per cycle. A VC streams by issuing its next read
in the landing cycle of the previous one, with the address taken from the
next-pointer RAM output. The VC with the fewest flits staged or in flight is
read first, and the lowest VC wins a tie. A read that would find staging full
is dropped when it lands, and the VC then reads no more until its front moves
or the large-build switch marks its front packet as holding an output VC. A
VC whose head waits for its output VC therefore holds four flits, and the
read issued in the cycle after its first pop lands while two of them are
still staged, so the packet leaves one flit per cycle from its head on while
no other VC needs the read port.

Landings and arrivals meet by the following rules. inbuf_land_drop checks
rule 2, inbuf_land_removed checks rule 3 with a restart, a truncation and a
route discard, and inbuf_land_bypass checks rule 4.

1. A landing counts the pop of its own cycle, so it finds room when the front
   pops in that cycle.
2. A dropped landing cancels the read issued in its cycle, which is the read
   of its successor. The fetch pointer moves only when a landing is taken, so
   the next read of the VC is the dropped flit again.
3. A flush or restart blocks a landing in its cycle, and no read is issued in
   that cycle. A truncation, route discard or head discard drains staging
   from the front in list order, so a flit of the removed packet that lands
   during the drain is drained with it.
4. An arrival takes the bypass only when the VC has no flit in RAM and no
   landing in the cycle. A flit counts as in RAM until its read lands, so a
   read in flight keeps the queue non-empty and a flit that arrives in a
   landing cycle is written to RAM behind it.

The large-build mark is a level. While it is set, the VC keeps reading with
staging full. A read issued in the cycle before the first pop or in the pop
cycle then finds room, and the refill starts one or two cycles earlier than
after a stop. The stream figures are the same without the mark
(inbuf_granted_stream and inbuf_stalled_stream lose no cycle either way).
While a marked VC waits for credits with staging full, its reads keep landing
on full staging and are dropped. Such a read takes the port only when no VC
with fewer flits staged or in flight is eligible.

Because the port reads one flit per cycle for the four VCs, a read given to a
VC that fills staging for a waiting head can cost a streaming VC a cycle. inbuf_read_share streams an 8-flit packet from four staged flits while
another VC fills its staging for its next packet. When the other VC refilled
as its previous packet left, the stream loses no cycle. When the other VC's
staging is empty at the first pop, the stream is idle for 2 cycles, or 3 when
the filling VC is the lower one. The pick gives no priority to a VC whose
packet holds its output VC. Such a priority adds a class compare ahead of the
need compare, and a streaming bulk VC would then hold off the reads of a VC0
head in RAM for the rest of its packet. The loss is listed with K15 in doc/known_issues.rst.

Credits
-------

The upstream hmk_outq mirrors the downstream buffer. For each VC it counts the
flits sent and not yet credited. A flit of VC v may be sent when that count is
below 32, or when the flits of all VCs above their reservations leave room in
the shared pool of 384. Both ends apply the same rule, so the mirror is exact.
A flit that arrives beyond the rule is dropped and counted. Credits are
returned when a flit leaves the input buffer, whether forwarded or dropped.

In the large build each input port also holds four credits for each VC of each
subswitch in its row. A subswitch slot is freed when its flit wins the
subswitch output stage. The loop from spending a subswitch credit to spending
it again closes in at most four cycles, so that one VC streams at the full
rate.

Output staging
--------------

hmk_outq holds a short staging FIFO ahead of the transmitter, sized for the
cycles lost to control words and replays and no more. VC0 flits have their own
lane past it, so a bulk flit does not delay a VC0 flit there. When the output
path is idle the crossbar word bypasses the FIFO into the transmitter in the
same cycle.

The FIFO and the lane keep the crossbar codeword, and the word at the head is
sent as read while its syndrome is computed beside the send. A non-zero
syndrome cancels the send, and the corrected word goes to a voted fix
register and is sent in the next cycle, so only a word in error costs a
cycle. A double error found there turns the flit into an error end mark when
its packet is open on the link, or drops it when it is the head, and the rest
of the packet is dropped. Whether the flit ended its packet is kept in the
voted tag of its entry, because its kind is not known. Corrections count in
OUT_ECC_CORRECTED and double errors in OUT_XBAR_ERROR, as at the output
check. A word whose single error the output check already counted carries a
tag bit that keeps its second correction at the transmit side out of the
count. These counters take one event per cycle, and up to three more wait in
a voted backlog.

The credit flag also stands for room in the FIFO or the lane, which the count
shows only a few cycles after the grant. In the small build a grant reaches
the queue two cycles after the output stage, so the flag computed in cycle t
misses the grants of cycles t-2 to t+1. A flag is therefore set only while
the FIFO or lane holds at most its depth minus 4 flits (IN_FLIGHT). The large
build has an IN_FLIGHT of 3, because its column register feeds the queue.

Once the flag has dropped, a flit of an open packet is picked again in the
cycle the flag rises and granted in the next, so it reaches the queue
IN_FLIGHT cycles after the flag was computed. The lane must still hold that
many flits when the flag rises, or the link idles between two VC0 packets.
The VC0 lane is therefore 2 x IN_FLIGHT flits deep (8 in the small build, 6
in the large build), and the 8-flit FIFO meets the same rule. Control words
of the link only slow the drain, so they add nothing to the depth.

VC0 has strict priority at the output stage and at the transmit select. An
output that VC0 oversubscribes therefore sends no bulk flit until the VC0
load falls, and its bulk FIFO stays above the room mark. A bulk packet
committed to such an output, or waiting for an output VC held by one, is
cut by its packet timer and counted in IN_TRUNCATION. The error end mark of
the cut then waits at the input for the same output, and the timer of the VC
can expire again meanwhile. An expiry that finds an error end mark at the
front of the VC, or behind a flit popped in the same cycle, is ignored,
because that packet has been closed and counted already.

Routing
=======

Route table
-----------

Each table row holds two halves, one per epoch, and each half has its own
SEC-DED code. A half holds a valid bit, the VC0 port, the escape port, the
minimal port mask and the non-minimal port mask. The epoch chosen for a packet
selects the half directly. The table sizes are given below.

====== ====== ======================== ======================== ========================
Build  Rows   Bits per half            Copies                   Banks per copy
====== ====== ======================== ======================== ========================
Small  256    23 + 6 check bits        1                        2
Large  4,096  75 + 8 check bits        4, one per 8 ports       2
====== ====== ======================== ======================== ========================

Each copy is split into two banks by the low destination bit, and each bank
serves one access per cycle. Lookups are arbitrated per bank with VC0 first.
One copy serves eight ports, so line rate is kept when packets average at
least 4 flits across the group with lookups spread over both banks, and at
least 8 flits when they fall in one bank. A single copy for 32 ports would cap
the router at two packets per cycle and need long wires to all ports.

The scrubber, management accesses and the clone walk use a bank that no lookup
wants in that cycle, and they take a cycle by force only after MAINT_WAIT
cycles. They are served one at a time, so a scrub write-back cannot undo a
management write. The scrubber reads one row every SCRUB_INTERVAL cycles and
writes corrected rows back. A management write is a read-modify-write of one
half, because the RAM has no write mask, and in the large build it goes to all
four copies. A table access requested while a clone walk runs starts after the
walk.

A lookup uses the row as read and checks its syndrome in parallel. A non-zero
syndrome cancels the result, and the corrected row follows. A destination
beyond the table, an invalid half or an uncorrectable row drops the packet at
the input, and the drop is counted.

Port selection
--------------

hmk_route computes a route for the head at the front of each input VC. Path
packets leave on the named port, keep their VC and are stripped by one hop at
the output. Table packets are routed by class. VC0 goes on the VC0 port and
VC1 on the escape port. VC2 and VC3 go on the best minimal or non-minimal
port, or fall to VC1 on the escape port.

The cost of a port is its local congestion estimate from hmk_outq plus the
hint last received from that neighbor shifted left by COST_SHIFT. Costs depend
only on the output port, so hmk_costorder orders all ports once per cycle, one
cycle ahead, as a registered matrix in which entry (i, j) says that port i is
cheaper than port j. Each route unit masks the matrix with its candidate set,
and the best port is the candidate that no other candidate precedes. This
replaces a tree of comparators that would not fit one cycle for 32 ports. A
non-minimal port is chosen only when the best minimal cost exceeds the best
non-minimal cost by NONMINIMAL_BIAS, and only when the misroute bit is clear.
The cost of a port does not see the heads of this router that queue for it,
so a bulk head adds one to its best minimal cost for every four cycles it has
waited since its route was first offered, up to 255. A head held at a busy
minimal port therefore moves to a non-minimal port before it falls to VC1.
Choosing it sets the bit, so a packet takes at most one non-minimal hop. Ports
that are not live, and the port the packet arrived on, are removed from both
adaptive sets, and a port listed in both sets counts as minimal only.

The route unit may change its choice while the head waits for an output VC. A
bulk head that has waited ESCAPE_WAIT cycles without an adaptive VC asks for
VC1 on the escape port and then stays on VC1 to its destination. Escape routes
are up*/down* routes written by the flight computer, so the VC1 network has no
cycle, and a blocked bulk packet can always drain into it.

Link groups
-----------

Each link port belongs to a configured link group, the parallel links to one
neighbor. When the VC0 or escape port named by the table is not live, the
lowest-numbered live port of its group is used. The choice is deterministic,
so VC0 order holds while the group is stable. A group with no live port drops
the packet at routing.

The VC0 choice of a group changes when the live set of the group changes,
whatever the cause. Every such change closes the group, and the group opens
again only when the old path has drained or S cycles have passed without the
link, as described below. The receiving side of a link that left up holds
VC0 from the rest of the group until the VC0 flits it received on that link
have left, so that order is kept on both sides of the link.

A link that dies never replays its window after recovery, and the peer
discards its own on the INIT that follows. Their packets are counted by the
replay-window rule of the interface specification.

Dead output
~~~~~~~~~~~

Only a death decision makes an output drop. hmk_fault holds the dead bit of
each port (port_dead) from the decision, by the link watchdog or by the
settle time, until the link is next up, and hmk_router wires it to hmk_outq.
A port that is down, retraining, restarting, masked with its link up or
cleared in PORT_ENABLE is not dead. Its output queue keeps what it holds, the
link transmitter takes nothing until the link is up, and the switch grants on
the credit mirror as usual.

While a port is dead, hmk_outq drops every flit it holds or receives and
counts each dropped head for DROP_NO_PORT of the port. It offers no credit on
any VC, so the rest of a committed packet stays at its input until the link
is up again or the packet timer cuts it. The error end mark of that cut is
granted on the dead flag without a credit and spends nothing, so truncation
always releases the output VC. Every other flit that hmk_outq drops was
granted on a credit. It refunds that credit to its mirror and reports the VC0
refunds to hmk_fault, whose count of VC0 flits sent and not credited falls
with them, so a drop never leaks a credit into either count. The spend of
each grant travels through the crossbar beside the flit as its paid bit
(out_paid of hmk_xbar), and hmk_outq refunds only a flit with the bit set. An
end mark granted in the last dead cycle can arrive once the port is up again,
and the dead bit at arrival would then take it for a paid flit.

After a bring-up that lost state, an output VC whose packet had sent a word
on the link stays in its drop state until the end of that packet. The rest of
the packet is granted on credits, dropped and refunded in the same way.

Closing a group
~~~~~~~~~~~~~~~

hmk_fault keeps, for every port, the number of VC0 flits sent and not yet
credited. It follows the same grants, credit returns and mirror restarts as
the credit mirror of hmk_outq. It also keeps a settle timer per port, which is
zero while the link is up and counts the cycles since the link left up, up to
the settle time S. A group is closed in the cycle in which its live set
changes, and a LINK_GROUP write closes every group.

While a group is closed, hmk_route keeps every VC0 head bound for it at its
input with its packet timer suspended. A table-addressed head is held after
its lookup, and a path-addressed head before it is routed. A head that was
already offered to the switch keeps its port, because the allocator may hold
its request, and it is re-selected only when the group opens. If that port
stops being live, the offer is withdrawn and the head is held like the rest.
The switch requests no output VC of a port that is not live or whose dead
flag is set, and hmk_fault raises that flag (cfg.port_dead) in the cycle of
the link's own decision, so no grant reaches a dead port while the
registered live bit catches up.

A port is settled when no VC0 packet is committed to it and its count is zero
with its link up, when its settle timer has reached S, or when its link has
not been up since reset. A packet is committed while a route record is
routed with a request or acknowledged on the port, or while it owns the
port's output VC0 (vc0_owned from the switch). The group opens after two
cycles in which every port of the group is settled, which covers a head
acknowledged in the cycle the close took effect. Because every VC0 head bound
for the group waits, path-addressed ones included, the counts fall to zero
without any copy taken at the close.

A LINK_GROUP write records, for each port it moves, the group the port left.
Until both that group and the new one have opened, the port counts in both.
Waiting for every link port instead would let two routers that write their
groups at the same time hold each other's groups closed for good.

When the count of a port is zero, every VC0 flit sent on it has left the
neighbor's input buffer. An older packet of a flow then either owns the
neighbor's output VC0 or has left the neighbor, and a newer packet sent on
another link of the group waits behind it there. When the settle timer has
run out instead, the neighbor's own link left up before any moved packet can
reach it, and its receiver hold orders the old flits it received. The
neighbor leaves up on the first INIT from this side, which is sent within
half a heartbeat period, or at its own death decision, which comes
4 x HEARTBEAT_PERIOD + 1 cycles after the last control word that reached
it. A moved packet crosses the same serializer, so S needs no more than 5
heartbeat periods and the few cycles of the two decisions. S is
8 x HEARTBEAT_PERIOD + 256 cycles, which leaves room for a retrain at the
largest supported serializer latency, so that a restarted port normally
comes back before it runs out.

A port whose settle timer runs out while it is not masked is masked and
marked dead, and hmk_fault pulses settle_death to its link, which takes it as
its own death decision (death walk, lost state, retrain). LINK_DEATH counts
only the watchdog. A packet still committed to the port keeps it unsettled
until the packet timer cuts it, so the group cannot open while such a packet
could still be sent on the port later.

Receiver hold
~~~~~~~~~~~~~

When the link of a port leaves up for any reason, hmk_fault copies the VC0
count of that port's input buffer, which holds the flits in the buffer and the
few credits the buffer has not yet passed to its transmitter. The buffer
passes a credit for each flit that leaves it, forwarded or discarded, whether
or not the link is up, and each lowers the copy by one. A port restart, which
flushes the buffer, clears the copy. Until it is zero, every table-addressed
VC0 head that arrives on another port of the same group waits at its input,
with its timer suspended. The neighbor's VC0 packets received on the failed
link therefore leave before newer packets of the same flows that the
neighbor moved to another link of the group, and the hold ends while the
link stays dead.

A held head cannot be truncated, so a group stays closed only while old VC0
packets drain or the settle timer runs. Each old packet is forwarded or
truncated at its own input within the packet timeout.

Epochs and hitless update
=========================

A table-addressed packet that enters on an edge port or from port 0 is stamped
with the active epoch sampled when its lookup is issued, and that epoch
selects the table half. Downstream routers use the epoch the packet carries,
so each packet routes on exactly one table version. Path packets are not
stamped.

Each router keeps, per epoch, counters of the packets it stamped and of the
stamped packets that left the fabric there, each for VC0 and for all classes.
hmk_route counts a packet as stamped when its head leaves the input of its
ingress router. A packet's exit is counted once, where its last remaining part
ends. hmk_outq counts a tail, single flit or error end mark sent on an edge
port or delivered to management, and hmk_route counts a packet dropped at
routing, or removed at its input by a timeout or flush after its lookup and
before its head left, on any later router. A packet lost on its ingress router
before its head left counts neither way. A truncated packet therefore counts
where its error end mark leaves and not where it was cut. The counters wrap
and are compared modulo 2^32, so saturation cannot stop them balancing.

The flight computer updates the fabric in the steps below, and it sends its
requests path-addressed, or on VC1 along escape paths, so that they do not
wait behind a held VC0 packet.

#. Start the clone walk in all routers, which copies the active half into the
   other half, and wait for it to finish.
#. Write the changed entries into the inactive half.
#. Set VC0_HOLD in all routers. Edge ports and port 0 then stop admitting
   table-addressed VC0 packets, which would be stamped with the new epoch.
#. Flip ACTIVE_EPOCH in all routers.
#. Read the epoch counters until, summed over the fabric, the old epoch's VC0
   packets stamped less those that left are back at the shortfall the epoch
   had when it was last retired, and then clear VC0_HOLD.
#. Before the next update, wait until the same holds for all classes, and
   retire the epoch.

Stamping of the old epoch has stopped once all routers have flipped, and the
counters only grow, so the sums can be read router by router. The packet timer
does not run for a head held under VC0_HOLD, so a held packet is not
truncated.

A packet lost before its head was read cannot be given an epoch. This happens
to a head with a double-bit error, to packets removed from a flushed buffer
before their lookup and to packets in a replay buffer discarded after a lost
state. They appear only in fault counters, and the sums then do not meet. The
flight computer therefore bounds its waits, checks the growth of those
counters against the shortfall when it retires the epoch, and keeps the
shortfall as the reference of the next update on that epoch, because the
epoch counters are never cleared. The procedure and its check are given in
section Table update of the interface specification. This is a known
limitation of the procedure.

Allocation and switching
========================

VC allocation is done for a head before any of its flits enters the crossbar.
hmk_vcalloc of each output port grants an output VC of the requested class.
An output VC belongs to one packet from its head to its tail, so flits of two
packets never interleave within a VC. It is released when the tail wins the
last arbitration stage before the output, the output stage in the small build
and the column stage in the large build, because flits stay in order after
that point. An error end mark sent to a dead port needs no credit, so it always
releases its VC.

Each output VC has an owner and one next-owner slot. A head whose class names
exactly one VC (VC0, and VC1 after an escape) can be granted the next-owner
slot while the VC is busy. When the tail of the owner wins the output stage in
cycle t, the small build applies the release in cycle t+1, and the next owner
counts as the owner in that cycle, so its head can win the output stage in
cycle t+1 and packets from different inputs follow each other on one output
VC with no idle cycle. A next owner may be picked by its input stage in the
cycle in which the tail of the owner is in a pick register. A head that asks
for that VC in the same cycle may be picked too. It is granted the slot,
which the release offers at once, and owns the VC in the next cycle if the
end flit of the new owner wins meanwhile, which keeps the handoff after a
single-flit packet free of idle cycles. Adaptive
heads (VC2 and VC3) are granted only a free VC, so that they can still fall to
the escape VC while they wait. An abort of the owner passes the VC to the next
owner, and an abort of the next owner empties the slot. When the owner's end
flit releases the VC in the cycle its next owner is aborted, the abort wins
and the VC becomes free.

Within one output, every output VC arbitrates its candidates by round robin in
parallel, and a requester that wins two VCs keeps the lower one. A free VC is
handed out only while its credit flag is set. The grant and its VC are taken
from the lowest VC a requester wins and registered. The owner update of the
next cycle applies only the lowest win, and a VC won second stays free.

The masks of free VCs and of busy VCs with an empty next-owner slot are voted
registers, written each cycle from the owner update and the live port mask,
together with a copy of the live bit. The live mask and the vote of the owner
state are therefore off the grant path. The registered live bit lags by a
cycle, so the switch masks the requests with the live bit of the grant
cycle, the one the route unit routes on. The
allocation record of an input VC is written from the request that was
granted: the output port and rewrite of the route result of the grant cycle,
which the grant register keeps, and the VC of the grant. The route unit
re-selects a waiting bulk head every cycle, so a port taken from another
cycle could name a VC of another output, and a later abort of the head would
free a VC that another packet owns. In the large build each output
has 128 requesters. They are arbitrated in four groups of 32, one per group of
eight inputs, each with its own round robin, and a four-way round robin picks
among the group winners in the same cycle. Each round robin finds its winner
with a prefix OR of logarithmic depth, so the stage holds about two 32-input
arbiters and a 4:1 select, within one cycle. A group pointer moves only when
its group wins.

Switch allocation is separable and speculative. The input stage picks one VC
per input port in cycle 4 and writes the pick (input VC and output port) into
a voted pick register. A head may be picked in the cycle it requests its VC,
and the output stage in cycle 5 grants it only if VC allocation succeeded,
which the grant register then shows. The output stage picks one input per
output among the registered picks. A pick is granted only when its record, or
the grant register in its place, owns the output VC by the rules of section
`Switch allocation in three stages`_, the flit is still at the front of its
VC, and the credit flag of that output VC is set. VC0 requests win at each stage. Within a
class the oldest packet wins. Age is kept as order matrices, updated when a
packet reaches the front of its VC, one matrix for each group of eight ports,
so no stage compares timestamps.

The grant pops the staging register, spends the downstream credit and is
registered as the select of the crossbar. Whether the flit ends its packet,
and so releases the output VC in the next cycle, is read from the staging
register in the grant cycle and never carried in the pick, because a pick can
be made before its flit has arrived. Because the pick for cycle t+1 is made before the grant of
cycle t is known, the VC already in the pick register may be picked again only
when its current flit does not end the packet. The front in cycle t+1 is then
that flit or its successor, so every input and output can move one flit per
cycle. When the successor has not reached staging by then, the pick is lost,
and such a pick yields to other bulk flits of the input. An end flit that
loses the output stage is tried again two cycles later.

A VC that moved a flit other than its last in the previous cycle may be picked
once more while its staging is empty, because its next flit may be landing
from the buffer RAM in that cycle. The extra pick lets that flit leave in the
cycle it arrives. A pick made this way that finds no flit is lost, and no
further extra pick is made until the VC moves again. The ordinary pick of the
VC resumes as soon as a flit is in staging. The arriving flit may be a body
flit or the tail, and only a tail, single flit or error end mark that wins the
output stage releases the VC.

Credits are checked against a registered per-output-VC credit flag, computed
one cycle ahead in hmk_outq. Only the owner spends the credits of an output VC,
and an output takes at most one flit per cycle, so the flag counts the spend of
the previous cycle and the spend of the current cycle. The second one arrives
late and selects between two precomputed results, so it adds one multiplexer.
No credit can therefore be spent twice. A returned credit is usable one cycle
later than before, which costs nothing at full rate. The flag is cleared in
the cycle the mirror is reloaded from a peer's INIT counts.

Large build
-----------

The crossbar of the large build is a grid of four rows and four columns of
8x8 subswitches. Subswitch (r, c) joins the inputs of row r (ports 8r to
8r+7) to the outputs of column c (ports 8c to 8c+7). Input port i sends on
its row bus to subswitch (i/8, o/8), and output port o takes its flits from
the four subswitches of its column through a 4:1 column stage. The units are
listed below.

================= ========= ===========================================================
Unit              Instances Content
================= ========= ===========================================================
hmk_switch_large  one       VA request registers, 32 hmk_vcalloc, the input stage of
                            every port with its subswitch credit counters
hmk_xbar_hier     one       Row-bus registers, subswitches, column stages and credit
                            assigners
hmk_subswitch     16        Input buffers, output stage, output registers, downstream
                            credit holders
hmk_column        32        Column stage, column register, VC release
hmk_credit_assign 32        Draws downstream credits from hmk_outq and assigns them to
                            the subswitches of its column
================= ========= ===========================================================

Allocation and input stage
~~~~~~~~~~~~~~~~~~~~~~~~~~

The route result of each input VC is decoded into a request for one output
port and registered together with its port, VC mask and rewrite. hmk_vcalloc
of each output port grants one VC per cycle among the 128 input VCs and
registers the grant. In the next cycle the grant is written into the owner
state and into the voted allocation record of the input VC, and the buffer
claim is taken. The registered request is masked by the grant register and
then by the record, so a head is never granted twice. It is also masked by
the route result and the live bit of the grant cycle, because the route unit
may have dropped or withdrawn the head since the request was registered.
A free VC is granted only while hmk_outq shows a credit for it or the credit
assigner of the output holds a returned credit for it. As in the small
build, a VC0 or escape head can also be granted the next-owner slot of a busy
VC (see Output VC handoff below).

An abort clears the record of its input VC and, while that record is
allocated, releases the VC it owns or empties the next-owner slot it holds.
The input buffer aborts a packet only before its head has left, so once the
record has cleared at the last flit, an abort on the same input VC belongs to
the packet behind. It is not passed to the allocator then, because the packet
that left may still own or follow an output VC with flits in a subswitch.
For the same reason an input VC can hold two output VCs at once, one for the
packet whose tail has left and one for the packet behind it. The abort
therefore reaches only the allocator of the port in the record and names the
VC in the record, and a requester is never given the next-owner slot of a VC
it owns.

The input stage of each port picks one of its VCs per cycle, VC0 first and
then the oldest packet. A VC may send when its staging head is valid, it holds
an allocation and it holds a credit for its buffer at the target subswitch.
The flit is encoded into the crossbar codeword as in the small build. A voted
sideband travels with it and carries the input VC, the output port and VC,
the first-flit and last-flit marks, and the error end mark. The subswitch and
the column stage steer on the sideband only, because they do not decode the
codeword, and a single upset in the codeword fields would otherwise
misdeliver a flit.

Subswitch buffers
~~~~~~~~~~~~~~~~~

Each subswitch input holds a 4-flit FIFO for each input VC, 32 per subswitch.
The input port keeps 4 credits for each of the 16 buffers in its row, one per
column and VC. A credit is spent when the input stage launches a flit and
comes back when that flit wins the subswitch output stage. When its buffer is
empty, a flit takes part in the output stage straight from the row-bus
register. It is written into the slot after the last one in any case, and it
is counted in the buffer only if it loses. The loop of a single VC streaming
through one subswitch is shown below, for flits f0 to f4 launched in cycles t
to t+4.

======= ================================ ===================== =================== ==================
Cycle   Input stage                      Launch register       Output stage        Credits at start
======= ================================ ===================== =================== ==================
t       Launches f0                      (empty)               (idle)              4
t+1     Launches f1                      f0                    (idle)              3
t+2     Launches f2                      f1                    f0 wins, slot freed 2
t+3     Launches f3, return of f0 seen   f2                    f1 wins             1
t+4     Launches f4 on the credit of f0  f3                    f2 wins             1
======= ================================ ===================== =================== ==================

A flit in the launch register in cycle t+1 is in the row-bus register in
cycle t+2, where it takes part in the output stage. The return is registered
at the subswitch and added to the counter at the input one cycle later, so
the loop closes in four cycles and one VC streams
at one flit per cycle with exactly four slots. A wire stage on the row bus or
on the return adds a cycle to the loop and needs a fifth slot.

Buffers are numbered like the VCs. A packet on VC0 uses buffer 0, a packet
given VC1 uses buffer 1 whatever its input VC, and an adaptive packet uses the
buffer of its input VC. A head that asks for VC0 or VC1, including a bulk head
that falls to the escape VC, does so only when that buffer is empty, with all
4 credits back, and when no other packet of its input port has claimed it. The claim is taken at the VC grant and dropped when
the last flit of the packet leaves the input or the packet is aborted. Only
one claim per buffer and port is requested in a cycle, so two allocators
cannot grant the same buffer at once. The search for that request starts at
a rotating input VC, which moves past the first escape claim granted. A head
that fell to VC1 from VC2 or VC3 is thus not passed for ever by a stream of
VC1 packets of its own input. Only heads that ask for an output VC in that
cycle take part. A control or escape
packet thus never holds an output VC while it waits behind another packet in
a subswitch, and an escape packet never waits behind an adaptive one. Adaptive
packets may hold an output VC while they wait behind an earlier packet of
their input VC. An escape packet that follows a stopped adaptive packet of its
input VC therefore leaves through buffer 1 while the adaptive packet stays in
buffer 2 or 3.

Subswitch output stage
~~~~~~~~~~~~~~~~~~~~~~

Each of the eight outputs of a subswitch chooses among the heads of the 32
buffers that target it, VC0 first and then the oldest packet. One order
matrix per subswitch covers its 32 input VCs, and a head becomes the youngest
when it reaches the front of its buffer. Each buffer gives at most one flit
per cycle, and different buffers of one input can feed different outputs in
the same cycle. A head may win when its output VC holds a downstream credit at
this subswitch that is tagged with its input, or when its output port is dead
and its input owns the output VC, and when its output register has room.

The grant, the front slot of every buffer and the VC and last mark of each
granted flit are registered. The buffer is popped, the credit spent and the
slot_free pulse sent in the cycle of the grant. In the next cycle the word is
read from the registered slot by the registered grant and written into the
output register. The slot cannot be rewritten in between. A flit is written
into the slot after the last one, and that is the granted slot only when the
buffer holds 4 flits and a fifth is on the row bus, which the input credits
exclude. A flit that won straight from the row-bus register was written into
its slot at the end of the grant cycle.

Each subswitch output has a VC0 output register and a bulk output register,
each three flits deep. The column stage serves the VC0 register first, so a
bulk flit waiting at the column cannot delay a VC0 flit. A flit lands in its
register one cycle after its grant, and the output stage sees the column
grants of the previous cycle only, so the loop is three cycles long. A class
may be granted while its register, counting the flit granted in the previous
cycle, holds at most two flits, which keeps one flit per cycle flowing. A
wire stage on the column would add a cycle each way and need five slots.

Column stage
~~~~~~~~~~~~

The column stage of output port o chooses among the four VC0 registers first
and then among the four bulk registers. A flit is a candidate only when its
output VC is busy and owned by an input of the flit's row. Within a class the flit with the
oldest coarse age wins, and round robin breaks ties. The coarse age is the
time the flit entered its output register, counted in units of 8 cycles in a
3-bit field. A flit is taken only when hmk_outq signals room in its lane (VC0
lane or bulk FIFO). The winner goes into the column register, which feeds
hmk_outq. A tail, single flit or error end mark that wins releases its output
VC in the same cycle. hmk_vcalloc can give the VC out again from the next
cycle on, never in the release cycle.

Downstream credits
~~~~~~~~~~~~~~~~~~

hmk_outq keeps the credit mirror, the reserved counts and the shared pool as
in the small build. The credit assigner of each output draws at most one
credit per cycle from it through the spend port, and hmk_outq counts the
credit as spent at that moment. Each credit drawn goes to exactly one holder.
A holder is a counter for one output VC at one subswitch, with a tag that
names the input of that subswitch whose packet the credits belong to. A
subswitch grants only against the credits in its own holders, and only to a
flit from the input named by the tag.

The assigner serves one packet of each output VC at a time, up to 4 credits
in its holder, VC0 first among the VCs that need one. It serves the owner
until the owner's tail has passed the subswitch output stage, and then the
next owner, if there is one, until that packet's tail has passed too. When
the packet served changes, because its tail passed, or because it was aborted
or replaced, the assigner sends a recall to the holder of that packet, and in
the same cycle it may send the first credit of the next packet. The recall
follows every assignment on the same registered wire, so it finds all of
them. A holder that receives a recall returns every credit it held before,
and a credit that arrives with the recall stays under its new tag. Returned
credits stay with the assigner for the same output VC and are assigned before
any new credit is drawn, so no credit is spent twice. The loop of one VC
streaming to one output is shown below.

======= ================================== ====================================== ==========
Cycle   Assigner                           Holder at the subswitch                Assigned
======= ================================== ====================================== ==========
t       Draws c0 from hmk_outq             (empty)                                1
t+1     Draws c1                           c0 arrives, f0 wins on it              2
t+2     Sees the spend of f0, draws c2     c1 arrives, f1 wins on it              2
t+3     Sees the spend of f1, draws c3     c2 arrives, f2 wins on it              2
======= ================================== ====================================== ==========

The last column counts the credits assigned and not yet seen spent at the end
of each cycle. A credit can be used in the cycle it arrives, and the spend is
registered on its way back, so the loop closes in two cycles.

The table shows the loop before the assignment register. The assignment and
the recall enter the subswitch through a voted register, so that the holders
are written from local registers only. A credit drawn in cycle t then reaches
its holder in cycle t+2, and the loop closes in three cycles with up to 3
credits assigned. With up to 4 credits per holder, one VC keeps one flit per
cycle, and one credit is spare for a wire stage on the column. The subswitch
buffer loop of section `Subswitch buffers`_ is not changed by the register.

A free VC is given to a new owner while hmk_outq shows a credit for it or the
assigner holds a returned credit for it, because either can pay for the first
flit at once. Without the second case a VC whose returned credits were drawn
from the shared pool could not be given out again once the pool is empty, and
a stalled port would never fill.

Output VC handoff
~~~~~~~~~~~~~~~~~

hmk_vcalloc keeps a next-owner slot for each output VC, as in the small
build. A VC0 head, or a head asking for the escape VC, can be granted the slot
of a busy VC, and its record is allocated at that grant. The input stage then
launches its flits, which wait in its own subswitch buffer (buffer 0 or 1,
claimed as above) until its holder has credits. The following rules make the
handoff safe.

1. A holder credit serves only the input named by its tag. The assigner tags
   every credit with the input of the packet it serves, so the next owner
   cannot spend the owner's credits even when both sit in the same row.
2. The column stage takes a flit only from the row of the owner of its
   output VC. After the owner's tail wins the column stage and releases the
   VC, hmk_vcalloc makes the next owner the owner in the following cycle, and
   its flits can win from then on.
3. On a dead port a flit passes the subswitch output stage without a credit
   only when its input owns the output VC. A next owner waits until it owns
   the VC, so only the owner's tail can release it.
4. An abort reaches hmk_vcalloc only while the allocation record of its input
   VC is allocated, so it always names the packet that holds the owner or
   next-owner entry, and that packet has launched no flit.

The handoff between an owner A whose tail passes the subswitch in cycle t and
a next owner B whose head waits at its subswitch is shown below.

======= ================================================================================
Cycle   Event
======= ================================================================================
t       Tail of A wins the subswitch output stage and reports its last spend
t+1     Tail of A moves into its output register. The assigner sees the tail, sends the
        recall to the holder of A and the first credit to the holder of B
t+2     Tail of A wins the column stage and releases the VC. The credit reaches the
        holder of B and the head of B wins the subswitch output stage on it
t+3     B owns the VC. The head of B moves into its output register
t+4     The head of B wins the column stage
======= ================================================================================

The output VC therefore carries no flit in one cycle per handoff, against
five cycles when the VC is freed before it is granted again. With the
assignment register the first credit of B reaches its holder in cycle t+3,
the head of B wins the column stage in cycle t+5, and the output carries no
flit in two cycles per handoff. The large build does not meet the aim of no
idle cycle at a handoff, which the small build meets. Other VCs of the
output can use those cycles. These counts are for a next owner whose head
already waits at its subswitch. After a short packet the head of B may reach
its subswitch later. For the large build as it is built, without the
assignment register, doc/interface.rst gives the limit for the whole 32-port
router, which covers that case too: at most two idle cycles per VC0 handoff.

A VC that serves no packet gives its banked credits back to hmk_outq, one per
cycle on the give_back port, and hmk_outq retires and refunds each of them.
Without this, pool credits banked at an idle VC0 would stay out of reach of
the other VCs of the port, and a stalled port would not fill.

The cases that failed an earlier version of the handoff go through the rules
as follows.

* Next owner in the owner's row (V2). A (input 1) owns VC1 of port 13 and B
  (input 2, same row) holds the slot. The holder of row 0 has credits tagged 1,
  and B's head at the front of its buffer does not match the tag, so it waits.
  When A's tail passes, the recall and B's first credit reach the holder in
  the same cycle, and the holder returns A's credits and keeps one tagged 2.
* Next owner aborted (V3). B holds the slot and has launched its flits, and
  the packet C behind it on the same input VC is aborted. B's record cleared
  when its last flit left the input, so the abort is not passed on, and B
  keeps the slot. An abort of B itself can only come before its head left.
  The assigner then sees the next-owner entry change, recalls any credits
  it had sent to B's holder and banks them for the next packet.
* Next owner on a dead port (V4). A owns VC0 of a port that dies, and B, a
  single flit from another row, holds the slot. A's flits pass without credits
  by rule 3. B's flit waits at the subswitch until B owns the VC, so it cannot
  pass ahead of A's tail or release A's VC. Had B been in A's row, rule 2 alone
  would not be enough, because the output register is shared, and rule 3 keeps
  B behind A's tail there too.

Crossbar ports
~~~~~~~~~~~~~~

hmk_xbar_hier has the flat ports below, and its own testbench drives them.
Arrays are indexed by port number, and a column c holds ports 8c to 8c+7.

================== ===== ====================== =============================================
Signal             Dir   Width                  Function
================== ===== ====================== =============================================
launch_valid       in    [32]                   A flit is on the row bus of input port p
launch_word        in    [32] xbar_word_t       Crossbar codeword
launch_in_vc       in    [32][2]                Subswitch buffer: 0 for a packet on VC0,
                                                1 for a packet given VC1, else the input VC
launch_port        in    [32][5]                Output port
launch_out_vc      in    [32][2]                Output VC
launch_start       in    [32]                   Head or single flit
launch_end         in    [32]                   Tail, single flit or error end mark
launch_error       in    [32]                   Error end mark
slot_free          out   [32][4][4]             One slot of buffer (column, buffer) of
                                                input port p was freed
available          in    [32][4]                hmk_outq has a credit for VC v of port o
dead               in    [32]                   Output port o is dead
room               in    [32][2]                hmk_outq can take a flit in its VC0 lane [0]
                                                or bulk FIFO [1]
spend, spend_vc    out   [32], [32][2]          A credit of that VC is drawn from hmk_outq
banked             out   [32][4]                The assigner holds a returned credit of that VC
give_back          out   [32]                   A drawn credit is given back unused
give_back_vc       out   [32][2]                VC of the credit given back
vc_busy            in    [32][4]                Output VC v of port o is allocated
vc_owner           in    [32][4][5]             Input port that owns it
vc_next_valid      in    [32][4]                It has a next owner
vc_next            in    [32][4][5]             Input port of the next owner
coming             out   [32]                   An output register of the column of port o
                                                holds a flit for it
out_valid          out   [32]                   Column register holds a flit for hmk_outq
out_word           out   [32] xbar_word_t       Column register word
out_paid           out   [32]                   The flit spent a downstream credit
release_valid      out   [32]                   A tail won the column stage of port o
release_vc         out   [32][2]                Output VC it releases
================== ===== ====================== =============================================

A flit on the launch ports in cycle u is in the row-bus register in cycle
u+1 and can win the subswitch output stage then. Its slot_free pulse comes
in cycle u+2 at the earliest, and out_valid in cycle u+4. The release pulse
comes in the cycle the tail wins the column stage, one cycle before the tail
is in the column register. The sender must keep at most 4 flits outstanding
per buffer, counting a flit from its launch to its slot_free pulse. It must
launch flits for output VC (o, v) only while the sender is its owner or next
owner. After a release the next owner must appear as owner in the following
cycle, as hmk_vcalloc does, and vc_busy may stay set from one owner to the
next. A spend is counted by hmk_outq in the cycle it is asserted and only
when available was set for that VC in the same cycle.

Faults
~~~~~~

The large build follows the same rule with one difference, because a flit
that has left its input may sit in a subswitch buffer. Nothing but an error
end mark is launched from an input toward a dead port, so the rest of a
committed packet waits at its input for the link or its packet timer. A flit
already in a subswitch buffer when the port dies passes the subswitch output
stage without a credit, and hmk_outq drops it. Error end marks pass without a
credit. The paid bit is carried to the column register and is clear in those
cases.

On a reload of the mirror (a bring-up that lost state), credits still held
by the assigner or the holders stay valid. hmk_outq counts every credit drawn
and not yet retired in its pending count, and the reload sets each count to
the peer's held count plus that pending count, so the held credits are still
counted as spent.

The control state of the crossbar is voted: the VA request registers and
allocation records, the subswitch credit counters and claims at the inputs,
the launch and row-bus sideband, the buffer pointers and sideband of every
slot, the registered grants of the output stage, the holders and assigners,
and the output and column register control.
The order matrices are reset but not voted. Flits stay in
their codeword from the input stage to hmk_outq, which checks them as in the
small build. An upset in an order matrix can only change which request wins.

Output queue
------------

Each flit crosses the crossbar inside its codeword. hmk_outq corrects a
single-bit error and counts it. A double-bit error, a flit meant for another
port, or a flit whose index does not follow the previous flit of its output VC
(0 for a head) turns the flit into an error end mark and drops the rest of the
packet on that output VC. The output queue applies the head rewrite (strip,
misroute, epoch stamp), keeps the credit mirror, and computes the congestion
estimate and this router's hint.

Fault handling
==============

All memories and buffered flits are covered by SEC-DED. Control state
corrects itself. It is either triplicated and voted or SEC-DED coded, and it
is rewritten every cycle, so a flipped bit is repaired in the next cycle.
Voting is used where the value drives logic in the same cycle, such as route
results, allocator records, timers and engine state, because a vote adds one
AND-OR level to the path while a decode adds about five XOR levels and a
correction. SEC-DED with write-back is used for wide state that is read
rarely or can be used as read, namely the statistics counters and the table
row held for write-back. A counter adds to its value as read and computes the
syndrome beside the adder. A non-zero syndrome writes back the corrected
value instead and defers that cycle's event by one cycle.

Each unit owned here reports every repaired copy, and VOTE_CORRECTED counts
the cycles with a repair. A statistics counter with a double error is set to
0xFFFF_FFFF and raises the UNCORRECTABLE interrupt cause. The faults the
router survives and its responses are listed below.

========================================================= ===========================================================
Fault                                                     Response
========================================================= ===========================================================
Single-bit upset in a memory, buffer, crossbar stage or   Corrected, counted, packet unaltered
control register
Single-bit error in a route table row                     Corrected on lookup, written back by the scrubber
Double-bit error in a head flit                           Packet discarded at the input, counted
Double-bit error in a later flit, or a misdelivered or    Flit replaced by an error end mark, rest of the packet
out-of-order flit                                         dropped, counted
Double-bit error in input-buffer pointers or free list    Port flushed and restarted, packets discarded or closed
                                                          with an error end mark, counted
Link error detected by CRC                                Go-back-N replay, counted
Uncorrectable error in the replay buffer                  Link retrained with lost state, packets in the replay
                                                          buffer counted by the replay-window rule
Link death                                                Port masked by 4 x HEARTBEAT_PERIOD + 16 cycles after the
                                                          last good control word
Packet forwards no flit for PACKET_TIMEOUT                Truncated, rest dropped at the input, error end mark on
                                                          its output VC, counted
Link dies with a packet half received                     Packet closed with an error end mark, counted
========================================================= ===========================================================

An error end mark is sent to a dead port without a credit, so it always
releases the output VC. hmk_fault decides link death from the link state,
masks the port and keeps it masked until management re-enables it. It also
runs one packet timer per input VC and requests truncation from the input
buffer.

Control state groups
--------------------

Every group of control state in the small build, its protection and the
effect of a single upset in it are listed below. A group marked not
protected is a known gap, and its unit owns the fix. The hierarchical paths
used to force upsets are given in the test plan.

Each unit reports a repair of a voted copy on a one-cycle pulse, and hmk_mgmt
counts the cycles in which any pulse is high in VOTE_CORRECTED. The input
buffer is the exception, because its repairs are counted in IN_ECC_CORRECTED
of their port. "Counted" in the table below refers to these two counters.

+-------------------------------------------+---------------+-------------------+------------------------------------------+
| State group                               | Unit          | Protection        | Single upset                             |
+===========================================+===============+===================+==========================================+
| Route record per input VC: state, table   | hmk_route     | Voted             | None, counted in VOTE_CORRECTED          |
| entry, port, VC mask, rewrite, escape     |               |                   |                                          |
| timer, early lookup mark                  |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Route leave backlog and event pulses      | hmk_route     | Voted             | None, counted                            |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Table command, read result, clone walk,   | hmk_table     | Voted             | None, counted                            |
| scrubber, grant history                   |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Table lookup tags (stages 3 to 5) and     | hmk_table     | Voted             | None, counted                            |
| maintenance engine per bank               |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Table row register and RAM                | hmk_table     | SEC-DED, scrubbed | Lookup cancelled and repeated, counted   |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Table row held for write-back             | hmk_table_row | SEC-DED, decoded  | Row written back correct                 |
|                                           |               | again on write    |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Bank arbiter pointer                      | hmk_table     | None needed       | Another port wins one arbitration        |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Cost vector and order matrix              | hmk_costorder | Recomputed every  | Another legal adaptive port for one      |
|                                           |               | cycle             | cycle                                    |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Input buffer port, allocator and per-VC   | hmk_inbuf     | Voted             | None, counted in IN_ECC_CORRECTED        |
| state, staging tags, event pulses         |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Staging registers and buffer RAMs         | hmk_inbuf     | SEC-DED           | Corrected, counted                       |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Configuration, link state, live ports     | hmk_fault     | Voted             | None, counted                            |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Packet timers and prescaler               | hmk_fault     | Voted             | None, counted                            |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| VC0 outstanding counts, settle timers,    | hmk_fault     | Voted             | None, counted                            |
| group closing, receiver hold counts,      |               |                   |                                          |
| DROP_NO_PORT backlog                      |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Register engine, APB slave, table access  | hmk_mgmt      | Voted             | None, counted                            |
| and interrupt registers, in-band engine,  |               |                   |                                          |
| table sequencer, event registers          |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Statistics counters                       | hmk_mgmt      | SEC-DED,          | None, counted                            |
|                                           |               | write-back        |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Epoch counters                            | hmk_mgmt      | Voted             | None, counted                            |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Receive, transmit, replay and training    | hmk_link      | Voted             | None, counted                            |
| state, unknown count                      |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Receive results (credit, ack, NAK and     | hmk_link      | Voted             | None, counted                            |
| INIT fields, hint, death and error        |               |                   |                                          |
| pulses), control slot header, INIT        |               |                   |                                          |
| snapshot, replay write address, replay    |               |                   |                                          |
| fix register                              |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Receive word register, transmit word,     | hmk_link      | CRC-8, CRC-16     | Word fails the peer's check and is       |
| control slot payload                      |               |                   | replayed                                 |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Receive valid register, transmit valid    | hmk_link      | Not protected     | A word is lost or repeated, and the      |
| and replay write enable                   |               |                   | peer's check fails and it is replayed    |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Replay, ECC and protocol event pulses     | hmk_link      | Not protected     | One event miscounted                     |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Credit arbiter pointer                    | hmk_link      | None needed       | Another VC returns its credit first      |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Output check state, send state, credit    | hmk_outq      | Voted             | None, counted                            |
| mirror, dropping-output flags, dropped    |               |                   |                                          |
| head count                                |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Output fix register, staging FIFO and VC0 | hmk_outq      | Voted             | None, counted                            |
| lane pointers and tags, spend and refund  |               |                   |                                          |
| pulses, pool shares, error backlog        |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Staging FIFO and VC0 lane words           | hmk_outq      | SEC-DED codeword, | Corrected at the transmit side, counted  |
|                                           |               | checked when sent | in OUT_ECC_CORRECTED                     |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| VC allocator owners and registered        | hmk_switch    | Voted             | None, counted                            |
| grants, switch allocator records, grant,  |               |                   |                                          |
| pick and end registers, crossbar select,  |               |                   |                                          |
| valid and paid                            |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Free and open VC masks of each output and | hmk_vcalloc   | Voted             | None, counted                            |
| the live bit, registered a cycle ahead of |               |                   |                                          |
| the grant, holders and waiting requesters |               |                   |                                          |
| of each VC                                |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Switch allocator arrival register         | hmk_swalloc   | Not protected     | Age order changed, one output idle for a |
|                                           |               |                   | cycle                                    |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Crossbar launch and output words          | hmk_xbar      | SEC-DED codeword, | Corrected at the output, counted         |
|                                           |               | index and port    |                                          |
|                                           |               | check             |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Core and APB reset synchronizers,         | hmk_router    | Three copies,     | None, not counted                        |
| two-cycle filters                         |               | voted             |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Core reset length counters                | hmk_router    | Three copies,     | None, not counted                        |
|                                           |               | each with its own |                                          |
|                                           |               | voter             |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Core reset leaves                         | hmk_router    | Three flops, one  | None, not counted                        |
|                                           |               | per copy, voted   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+
| Restart flops of each link port, one for  | hmk_fault     | Voted             | None, counted                            |
| the link and input buffer, one for the    |               |                   |                                          |
| live mask and status                      |               |                   |                                          |
+-------------------------------------------+---------------+-------------------+------------------------------------------+

The large build replaces hmk_switch with the groups below. Its units report
their repairs in the same way, and hmk_switch_large merges them into the one
pulse of the switch core that VOTE_CORRECTED counts.

+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| State group                               | Unit              | Protection        | Single upset                             |
+===========================================+===================+===================+==========================================+
| VA request registers, allocation records, | hmk_switch_large  | Voted             | None, counted                            |
| buffer claims, subswitch credit counters  |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| VC allocator owners, next owners and      | hmk_vcalloc       | Voted             | None, counted                            |
| grantable masks                           |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Launch sideband, row-bus sideband         | hmk_switch_large, | Voted             | None, counted                            |
|                                           | hmk_subswitch     |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Buffer pointers, counts and slot tags,    | hmk_subswitch     | Voted             | None, counted                            |
| registered output-stage grants            |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Holders and their tags                    | hmk_subswitch     | Voted             | None, counted                            |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Output register control (VC, last and     | hmk_subswitch     | Voted             | None, counted                            |
| paid marks, pointers, counts)             |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Assigner state, assign, tag and recall    | hmk_credit_assign,| Voted             | None, counted                            |
| wires, assignment register of the         | hmk_subswitch     |                   |                                          |
| subswitch                                 |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Column register valid and paid bits       | hmk_column        | Voted             | None, counted                            |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| slot_free, spent, tail and returned       | hmk_subswitch     | Voted             | None, counted                            |
| report registers                          |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Order matrices, tie pointer and front     | hmk_subswitch     | Reset, not voted  | Another request wins one arbitration     |
| marks of the output stage                 |                   |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Input-stage age arbiters                  | hmk_switch_large  | Not protected     | Age order of one packet changed          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Coarse age fields and age counter,        | hmk_subswitch,    | Not protected     | Another row wins one column arbitration  |
| column pointer, draw arbiter pointer      | hmk_column,       |                   |                                          |
|                                           | hmk_credit_assign |                   |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+
| Row-bus, slot, output register and column | hmk_subswitch,    | SEC-DED codeword, | Corrected at the output, counted in      |
| register words                            | hmk_column        | index and port    | OUT_ECC_CORRECTED                        |
|                                           |                   | check             |                                          |
+-------------------------------------------+-------------------+-------------------+------------------------------------------+

Management
==========

hmk_mgmt decodes register accesses from two sources, the APB slave and in-band
request packets that reach port 0. The responses to in-band requests leave
through port 0. Requests from the two sources are served one at a time in
arrival order. Configuration lives in the voted register file of hmk_fault.
Statistics counters are 32 bits, SEC-DED coded, saturate and clear on write,
while the epoch counters are voted and wrap. Table access is indirect through row, entry and command
registers. The register map is part of the interface specification.

Memories
========

All RAMs are placed through the wrappers hmk_ram_1r1w and hmk_ram_1rw. A
wrapper holds a behavioral model for simulation, and in synthesis it maps
arrays over 4,096 bits onto tiles of the ASAP7 fakeram (one port) or
fakeregfile (one read and one write port) macros. The memories are listed
below.

============================= ===================== =========================== ======= ===================
Memory                        Instances             Words x bits                Ports   Protection
============================= ===================== =========================== ======= ===================
Input buffer data             per link port         512 x (67 + 8)              1R1W    SEC-DED
Input buffer next pointers    per link port         512 x (11 + 5)              1R1W    SEC-DED
Input buffer free list        per link port         512 x (9 + 5)               1R1W    SEC-DED
Replay buffer                 per link port         128 x (72 + 8)              1R1W    SEC-DED
Route table, small build      two banks             128 x 58 per bank           1RW     SEC-DED, scrub
Route table, large build      two banks per copy    2,048 x 166 per bank        1RW     SEC-DED, scrub
Subswitch buffers             per subswitch         32 x 4 flits, flops         flops   SEC-DED carried
============================= ===================== =========================== ======= ===================

The large build holds about 560 regfile macros, 40 table macros and 170,000
flops of subswitch buffers, so its layout is done at reduced size or unit by
unit.

Resets
======

There is one clock. The core reset and the APB reset each pass a triplicated
synchronizer (hmk_rst_sync_voted), and each unit then uses a synchronous,
active-low rst_n. Control state is reset, and nothing relies on initial
values. RAM contents are not reset. The fresh-slot counter makes the input
buffer usable without clearing its RAM, and the route table must be written
by software before it is used.

A reset synchronizer (hmk_rst_sync_voted) holds three copies, each a two-flop
synchronizer (hmk_rst_sync) followed by a filter flop. A copy asserts reset
only when its synchronizer output and its filter flop are both low, so the pin
must be seen low at two rising edges in a row. A low pin sampled at a single
edge is ignored, and one upset in any of the nine flops neither asserts nor
releases the reset. The filter adds a cycle to reset entry only. The
synchronizer flops are not reset, and their repairs are not counted. Their
processes carry the keep attribute, because Yosys otherwise merges the
copies into one, as they sample the same pin.

The APB reset is the majority of the three copies of its synchronizer. It
takes effect three cycles after the pin falls and ends two cycles after it
rises. It drives only the APB slave of hmk_mgmt, so its voted net is no larger
than a leaf net and it has no leaf. A transient on that net resets the APB
slave for one cycle, as one on the output of a leaf resets its group.

Each copy of the core synchronizer also has a hold (hmk_rst_hold) that counts
the cycles of the reset (parameter MIN_CYCLES, set to CORE_RESET_CYCLES of
hmk_pkg) and keeps the copy low until the count reaches 160. A pin pulse seen
at two edges therefore gives a 160-cycle core reset, longer than the INIT
round trip of any supported link. A hold takes the majority of the three
filtered copies and of the three counters, so one voter and one counter serve
each copy. A copy that missed a pin sample, or a counter bit that was
flipped, agrees with the other two again after one cycle, and no one voted
net feeds all three copies. The hold module keeps its hierarchy in synthesis,
because the three voters compute the same function of the same inputs and
would otherwise be merged. A counter is cleared in every cycle out of reset
and has no reset of its own. It counts in thermometer code, 160 bits per
copy, so it is full after 160 reset cycles whatever its start value, and a
netlist started from unknown state leaves reset. A binary count started from
an unknown value would stay unknown in simulation.

The core reset reaches the units through registered leaves (hmk_rst_tree),
and the copies are not voted before them. A leaf (hmk_rst_leaf) holds three
flops, flop c registers synchronizer copy c, and the leaf output is the
majority of its flops. A fault on one synchronizer copy, on its output net or
in one leaf flop therefore reaches at most one flop of each leaf and is
outvoted. A transient on the output net of a leaf resets the group that it
drives for one cycle. Every leaf registers the same copies in the same
cycle, so every unit enters and leaves the core reset in the same cycle. The
leaf adds a cycle to entry and exit, so the core reset takes effect four
cycles after its pin falls and ends three cycles after it rises.

The leaves are listed below. hmk_mgmt has a leaf for each submodule and one
for the counters of each port, because one leaf for all of hmk_mgmt drove a
net of 1,241 loads in the synthesized router.

============================ =================== ===============================================
Leaf                         Bit of hmk_router   Units reset
                             rst_n
============================ =================== ===============================================
Port p                       p                   Link, input buffer, route unit and output queue
Table copy g                 P + g               Route table copy g
Switch core                  P + G               hmk_switch or hmk_switch_large
hmk_fault                    P + G + 1           Fault handling and voted configuration
hmk_mgmt engine              P + G + 2           APB slave and access pipeline
hmk_mgmt registers           P + G + 3           Register file and interrupt
hmk_mgmt table sequencer     P + G + 4           Indirect table commands
hmk_mgmt in-band engine      P + G + 5           In-band requests on port 0
hmk_mgmt shared counters     P + G + 6           Event register, table, global and epoch
                                                 counters, repair register
hmk_mgmt port counters p     P + G + 7 + p       Statistics counters of port p
Cost order                   2P + G + 7          Cost order and router hint register
============================ =================== ===============================================

P is the number of ports and G the number of table copies, which gives 25
leaves in the small build and 76 in the large build.

The links also take the majority of the three synchronizer copies as the
next value of their leaves, and clear their outputs a cycle ahead with it.
The reset paths are timed before placement like any other path. In the
8-port router no path from the core synchronizer or from a leaf fails (make
synth UNIT=hmk_router SYNTH_HIERARCHICAL=1). The 32-port router has no
timing result yet.

The restart of a port is decoded from the next value of its voted restart
count and registered in a voted pair of flops (u_restart in hmk_fault). One
drives restart on hmk_port_ctrl_if, which only the checkers and testbench
models read, and the other the live mask and the status register. Both equal
a non-zero restart count in every cycle, so the restart sequence keeps its
timing. hmk_fault also hands the decoded next value to the port
(restart_next on hmk_port_ctrl_if, low while hmk_fault is in reset). The link
and the input buffer each register it in a voted restart of their own, and
the link takes the synchronized core reset as the next value of its leaf.
The link outputs that reach other units (received credit and flit valid,
link_up, flit_ready, the mirror load and tx_valid) and the clear of the input
buffer are cleared at their register input from these next values, so no
restart or reset term follows a register on a path that leaves the unit.
Every output is low from the first cycle of a restart or reset through its
last, and the registers keep their synchronous reset.

The core reset clears the whole router. The APB reset clears only the APB
slave, and forwarding and in-band management continue. A port restart, started
by a register write or by a pointer or free-list double error in the input
buffer, flushes that port's buffer and retrains its link as a side that lost
its state, while the other ports keep forwarding.
