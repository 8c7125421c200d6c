.. ============================================================================
.. interface.rst
.. Ports, link protocol, packets, registers and resets
.. ============================================================================

===================================
Hummock-RTR Interface Specification
===================================

.. sectnum::
   :depth: 3

Overview
========

Hummock-RTR (hmk_router) is a wormhole, cut-through packet router with P ports
and four virtual channels (VC0 to VC3) on each port. Port 0 is internal and
belongs to the management unit. Ports 1 to P-1 are link ports. Each link port
exchanges one 80-bit link word per cycle in each direction with an external
serializer. A local controller reaches the registers through an APB slave, and
any node of the fabric can reach them in band through port 0.

VC0 is the control class. It is routed deterministically and delivered in
order. VC1 is the bulk escape channel and follows up*/down* routes written by
the flight computer. VC2 and VC3 are adaptive bulk channels, and a packet on
them can fall to VC1 at any hop. Bulk packets can arrive out of order.

Two builds are made from one source and differ only in the sizes below.

=================== ================= ==========================
Parameter           Small build       Large build
=================== ================= ==========================
P (NUM_PORTS)       8                 32
Link ports          1 to 7            1 to 31
Route table rows    256               4,096
Crossbar            flat 8x8          sixteen 8x8 subswitches
Build define        none              HMK_LARGE
=================== ================= ==========================

Top-level ports
===============

Port list
---------

The top level has flat ports only. The link arrays are indexed [P-1:1], so
element p belongs to link port p ([7:1] in the small build, [31:1] in the
large build).

=============== ===== ================= ==============================================
Signal          Dir   Width             Function
=============== ===== ================= ==============================================
clk             in    1                 Core clock, 600 MHz, rising edge
rst_core_n      in    1                 Core reset, active low
rst_apb_n       in    1                 APB reset, active low
link_rx_valid   in    [P-1:1]           A receive word is present on link port p
link_rx_word    in    [P-1:1][79:0]     Receive link word
link_tx_valid   out   [P-1:1]           A transmit word is present on link port p
link_tx_word    out   [P-1:1][79:0]     Transmit link word
psel            in    1                 APB select
penable         in    1                 APB enable
pwrite          in    1                 APB write
paddr           in    [15:0]            APB byte address
pwdata          in    [31:0]            APB write data
prdata          out   [31:0]            APB read data
pready          out   1                 APB ready
pslverr         out   1                 APB error response
irq             out   1                 Interrupt, active high, level
=============== ===== ================= ==============================================

Signal timing
-------------

All inputs are sampled at the rising edge of clk, and the APB slave runs on
the same clock. A link word is transferred in each cycle in which its valid
bit is high. There is no ready signal, so the receiver takes each word, and
flow control is done with credits inside the words. The word bits are ignored
while valid is low. Either side may leave valid low in any cycle in which it
has no word to send. link_tx_valid and link_tx_word are driven from flops,
and link_tx_valid is low from the first cycle of a core reset or port
restart.

The APB slave follows the AMBA APB protocol with wait states (pready) and an
error response (pslverr). Accesses are 32 bits wide.

The two reset inputs are asynchronous to clk and pass through a voted
synchronizer, so each takes effect a few cycles after its pin changes, and
the core reset also has a minimum length. After that the resets are
synchronous. Section `Resets and port restart`_ gives the cycle counts and
what each reset does.

Link layer
==========

Link word
---------

Each word on link_rx_word and link_tx_word has the fields below.

======== ============== ===================================================
Bits     Field          Meaning
======== ============== ===================================================
79:72    crc            CRC-8 of the word
71:69    kind           Word kind
68:67    vc             VC of the flit
66       credit_valid   The word returns one credit
65:64    credit_vc      VC of the returned credit
63:0     payload        Flit data, or a control message
======== ============== ===================================================

The kinds are listed below. Kinds 0 to 5 are data words and are sequenced.

====== ============== ========= ================================================
Kind   Name           Sequenced Use
====== ============== ========= ================================================
0      null           yes       No flit, sent to return a pending credit
1      body           yes       Flit inside a packet
2      head           yes       First flit of a packet of two or more flits
3      tail           yes       Last flit of a packet of two or more flits
4      single         yes       Packet of one flit, with a head header
5      error end mark yes       Ends a packet that was cut
6      control        no        ACK, NAK, REPLAY, INIT or INIT_ACK message
7      reserved       no        Never sent, always fails the receive check
====== ============== ========= ================================================

In a null word the vc and payload fields are ignored by the receiver. In an
ACK, NAK or REPLAY word the vc, credit_valid and credit_vc fields are sent as
zero and ignored by the receiver. INIT and INIT_ACK words use them for the
training token and the kept flag (section `Bring-up and retrain`_).

Sequence numbers
----------------

Each direction of a link numbers its data words modulo 256. The number is not
sent. It enters the CRC-8 as context, so the receiver checks each word against
the number it expects next, and a lost, repeated or extra word fails like a
corrupted one. At most 128 data words are unacknowledged at any time.

CRC-8
-----

The CRC-8 is computed over the 80-bit message {context[7:0], word[71:0]},
most significant bit first, with polynomial 0x2F (x^8 + x^5 + x^3 + x^2 + x +
1), initial value 0, no reflection and no final XOR. This is the
CRC-8/OPENSAFETY parameter set, whose check value over the ASCII string
"123456789" is 0x3E. As a shift register, for each message bit b taken from
bit 79 down to bit 0::

    f   = crc[7] ^ b
    crc = {crc[6:0], 1'b0} ^ (f ? 8'h2F : 8'h00)

The context depends on the word as follows.

======================== =========================================================
Word                     CRC-8 context
======================== =========================================================
Data word (kinds 0 to 5) Its own sequence number
ACK, NAK                 Number of the next data word the sender will send
REPLAY(n)                n, the number of the first replayed word
INIT, INIT_ACK           0
======================== =========================================================

Control words do not advance the sequence number. During a replay the next
data word is the next word to be replayed.

The CRC has a zero initial value and is linear, so a word checked with the
wrong context fails by the CRC-8 of {a ^ b, 72'b0}, where a and b are the two
contexts. For a = 64 and b = 63 this is 0x08, a single bit. A word with one
flipped CRC bit can therefore pass a check made with the wrong context, which
is why the receiver stops checking sequenced words after a failure (section
`Receiver`_).

Control messages
----------------

An ACK, NAK or REPLAY word carries the payload below.

======== ========== ================================================================
Bits     Field      Meaning
======== ========== ================================================================
63:48    crc16      CRC-16 over payload[47:0]
47:45    ctype      0 ACK, 1 NAK, 2 REPLAY, 3 INIT, 4 INIT_ACK, 5 to 7 reserved
44:37    ack        Next sequence number the sender's receiver expects
36:29    seq        Refused number, equal to ack (NAK), n (REPLAY), zero (ACK)
28:25    hint       Congestion hint of the sender, 0 (idle) to 15
24:0     reserved   Zero, ignored on receipt
======== ========== ================================================================

The ack field is a cumulative acknowledgement for the reverse direction. All
ACK, NAK and REPLAY words carry it, so each of them acknowledges the words
before ack. The seq field of an ACK is ignored on receipt.

An INIT or INIT_ACK word carries the payload below.

======== ============ ==============================================================
Bits     Field        Meaning
======== ============ ==============================================================
63:48    crc16        CRC-16 over payload[47:0]
47:45    ctype        3 INIT, 4 INIT_ACK
44:37    expected     Next sequence number the sender's receiver expects
36       lost_state   The sender cannot resume its transmit stream
35:27    held[3]      Flits held for VC3
26:18    held[2]      Flits held for VC2
17:9     held[1]      Flits held for VC1
8:0      held[0]      Flits held for VC0
======== ============ ==============================================================

held[v] is the number of VC v credits the sender still owes its peer. It is
the VC v flits in its input buffer and the buffer's staging registers, plus
the VC v credits on their way from the buffer to the transmitter, plus the VC
v credits pending at the transmitter. All three are taken in one cycle, so
the release of a flit does not change the sum. Credits carried by words in
its replay buffer are not included. It is the value from which the peer sets
its credit count for VC v when state was lost (section `Bring-up and
retrain`_).

CRC-16
------

The CRC-16 of a control word is computed over payload[47:0], most significant
bit first, with polynomial 0x1021, initial value 0xFFFF, no reflection and no
final XOR, and it is placed in payload[63:48]. This is the CRC-16/IBM-3740
parameter set (often called CCITT-FALSE), whose check value over "123456789"
is 0x29B1. The CRC-8 of the word covers the CRC-16 as well.

Examples
--------

The words below were computed with the definitions above. They are given in
hexadecimal as word[79:0].

======================================================================== ======= ====================
Content                                                                  Context word[79:0]
======================================================================== ======= ====================
Head, VC0, no credit, payload 0x0005ABCD_12345678                        0x05    b8400005abcd12345678
Null, credit for VC2                                                     0x80    e5060000000000000000
ACK, ack 0x21, hint 3                                                    0x40    34c0279c042006000000
INIT, token 0, expected 0, lost_state 1, held all zero                   0x00    1dc05552601000000000
INIT_ACK, token 1, echo 2, expected 0x10, held 3, 0, 150, 1 (VC0 to VC3) 0x00    8bcafed782000a580003
======================================================================== ======= ====================

Receiver
--------

The receiver of a link port is in one of three states: TRAINING, UP and
UP_DISCARD. It keeps one expected sequence number. Words received in TRAINING
are described in section `Bring-up and retrain`_.

In UP each word is checked against the single context of the expected number,
whatever its kind, as follows.

================================== ======================================= ================================================
Word                               Check that must pass                    Action
================================== ======================================= ================================================
Data word, kind 0 to 5             CRC-8 with the expected number          Accepted, expected number advances by one
ACK, NAK or REPLAY                 CRC-8 with the expected number, CRC-16  Accepted, passed to the local transmitter
INIT or INIT_ACK                   CRC-8 with context 0, CRC-16            Bring-up rules apply
Anything else                      (failed)                                Enter UP_DISCARD, send one NAK(expected)
================================== ======================================= ================================================

A failure is a CRC-8 or CRC-16 mismatch, kind 7, a reserved ctype, or a REPLAY
whose seq differs from the expected number. An accepted data word of kind 1 to
5 delivers its flit to the input buffer, and a credit is taken from an
accepted word only. A REPLAY whose seq equals the expected number has no
further effect while UP.

In UP_DISCARD every data word is discarded unchecked, together with any credit
it carries. A word of kind 6 whose CRC-16 passes is read, because the context
of the CRC-8 is no longer known, and its ack, NAK and hint are used as in UP.
A REPLAY whose seq equals the expected number and which also passes the CRC-8
with the expected number returns the receiver to UP, and the replayed words
follow it. Every other REPLAY leaves the receiver discarding, and a control
word with a reserved ctype is ignored. A good INIT is handled as in UP.

After the one NAK, further NAKs are suppressed until the matching REPLAY
arrives or the NAK timer expires. On expiry NAK(expected) is sent again and
the timer restarts. The NAK timer is a design constant of 160 cycles, longer
than the replay round trip at every supported serializer latency (section
`Link rate and round trip`_).

Two reasons lie behind these rules. After a failure the receiver no longer
knows the context the sender used, so a later word with one flipped CRC bit
could alias (section `CRC-8`_), and discarding until the REPLAY removes that
case. While UP, control words are checked against the same context as data
words, so a flipped kind bit never turns a control word into an accepted data
word or the reverse. Only in UP_DISCARD, where no data is accepted, is the
CRC-16 the sole check of a control word, and so both ends can still read each
other's NAKs when both directions failed within one round trip.

One case is left open. When a word is lost outright rather than corrupted, the
receiver still expects its number, and the next word passes the check if a bit
error changes its CRC by exactly the pattern between the two contexts. The
lost word then goes undetected. This needs a lost word and one specific error
pattern together, and it is a residual limit of the 8-bit CRC.

Transmitter
-----------

The transmitter sends data words in sequence order and keeps each one in a
128-word replay buffer until it is acknowledged. When 128 words are
unacknowledged it sends no further data word until an acknowledgement arrives.
Control words can be placed between any two data words and do not advance the
sequence number.

An acknowledgement value a is valid when it lies between the oldest
unacknowledged number and the next number to be sent, both included, counted
modulo 256. A valid a releases the words before a. An ack outside that range
is ignored and counted as a protocol error.

On a NAK(n) with n valid in the same sense, the transmitter releases the words
before n, sends REPLAY(n) and then sends again the words from n onward in
order, each as first sent (flit, VC and credit). A NAK outside the range is
ignored and counted as a protocol error. An acknowledgement that covers words
still waiting to be replayed releases them, and the replay goes on after them.
A NAK with n equal to the next number to be sent is valid and is answered with
a REPLAY(n) alone, so a receiver that failed on a control word returns to UP.
A NAK received during a replay restarts the replay from its own n.

Each ACK, NAK and REPLAY carries the ack of the local receiver and the local
congestion hint. While the link is up, a control word is sent at least once
every half heartbeat period (HEARTBEAT_PERIOD / 2). An ACK is also sent once K
accepted words are unacknowledged, and K cycles after the last control word
when any accepted word is unacknowledged. The ACK cadence K is 32 words, and
it is shortened on long links as given in section `Link rate and round
trip`_. When the transmitter has sent data
words and then has nothing more to send, it sends one ACK two cycles after its
last data word, or three cycles after it when the slot was held for a flit
that the output queue announced and did not send. A NAK, REPLAY or INIT_ACK
due in that slot is sent instead of the ACK. A lost last word is then found by that ACK, whose context no longer
matches, rather than by the next heartbeat.

Link rate and round trip
------------------------

The serializer latency L is the number of cycles from a word on link_tx_word
to the same word on link_rx_word of the peer, and it is assumed equal in both
directions. The acknowledgement loop D is the number of cycles from the cycle
in which the transmitter decides to send a data word to the first cycle in
which an ACK covering it frees its place in the window. It is D = 2L + 8,
made of L in each direction and 8 cycles of the two pipelines (receive
register, expected number, ACK slot, transmit register, receive register,
decoded ack and window update).

A transmitter keeps sending at full rate as long as its window never holds
128 words. With an ACK every K words the window peaks at D + K - 1 words, and
4 words are kept in reserve for control words that delay an ACK, so full rate
needs D + K <= 125. With K = 32 this holds for L <= 42.

Each transmitter measures D on its own link. It times one data word at a time
from its send to the cycle its acknowledgement frees the window, keeps the
shortest time seen since the link last came up, and sets the cadence of its
own ACKs to K = 124 - D, limited to 1 to 32 words. The two directions have
the same D, so each side acknowledges the peer's words before the peer's
window fills. The window therefore stays open up to L = 58. A direction that
carries the ACKs spends one word in min(K + 1, H) on a control word, so the
heartbeat sets the share (1 in 31 at the reset period) up to L = 43, and the
shorter cadence sets it from L = 44 on.

The replay round trip R is the number of cycles from a corrupted data word
leaving the transmitter pins to the first cycle its resend leaves them, when
both control slots are free. It is R = 2L + 11, and a receiver sees the resend
R cycles after the corrupted word. A flit delayed by one replay is delivered
at most R cycles later than on an error-free link. The NAK timer of 160 cycles
exceeds R for every L up to 74 cycles.

The figures measured in the link testbench (make test) are listed below.

============ ==================== ============ ========================= =======================
Latency L    Test                 R measured   Flits per cycle, both     Window closed
                                               directions saturated
============ ==================== ============ ========================= =======================
4            link_efficiency,     19           0.968                     never
             link_replay_rtt
20           link_efficiency_20,  51           0.968                     never
             link_replay_rtt_20
40           link_efficiency_40,  91           0.968                     never
             link_replay_rtt_40
============ ==================== ============ ========================= =======================

Credits
-------

Each side counts, for each VC v, the flits it has sent and that have not been
credited back (count[v]). A flit of VC v (kind 1 to 5) may be sent when

* count[v] < 32, or
* the sum over the four VCs of max(0, count[v] - 32) is below 384.

Sending the flit adds one to count[v], and a received credit for VC v
subtracts one. Null and control words use no credit. The rule mirrors the
receiving buffer of 512 flits, in which 32 flits are reserved for each VC and
384 are shared. Both ends of a link apply the same rule, so a peer of the
router must accept any flit sent under it. A flit that the router receives
beyond the rule is a credit violation. It is dropped and counted, and no
credit is returned for it. If it belongs to an open packet, that packet is
closed with an error end mark and its remaining flits are dropped.

Every other flit the router accepts from a link returns exactly one credit for
its VC, unless a bring-up that loses state comes first. Such a bring-up cancels
every credit that the peer has not accepted, whether a restart or flush removed
it, the transmitter dropped it during a restart or it was carried in a
discarded replay buffer, and the peer's load accounts for all of them (below).
The credit is queued at the transmitter of the same port when the flit leaves
the input buffer or is dropped, whether it was forwarded or not. An error end
mark that the router makes at an input is not a received flit, so it returns
no credit and is not counted in held[v]. Pending credits leave one per data
word on the next data word sent, which is a null word when no flit is waiting.
The order in which pending credits of different VCs leave is free. Control
words carry no credit.

Credits travel in sequenced words, so a replayed word carries its credit
again. The receiver takes a credit only from an accepted word and accepts each
sequence number once, so each credit is counted once.

For each VC of each direction, count[v] of the sender equals G[v] (section
`Bring-up and retrain`_), plus the flits handed to its link and not yet
accepted by the peer, plus the peer's held[v], plus the credits sent back and
not yet accepted by the sender. A word that the receiver ignored, or that
will be replayed, counts as in flight. The sum holds in every cycle, across
deaths and retrains that keep state. It does not hold from the first cycle of
a flush, port restart or core reset of either side, or from the first count
load of a bring-up that loses state, until each side has loaded its counts
from an INIT or INIT_ACK of the peer's current training attempt. The data
word that a side forms in its last cycle up leaves the pins one cycle later,
which can be the cycle of its count load. It belongs to the replay buffer
that the load discards, so its credit is not in flight after the load.

In a bring-up that loses state each side loads its counts from the held[v] of
the peer's INIT. It does this for every INIT and INIT_ACK it takes before it
is up, so it can load several times in one bring-up. Until it is up it sends
no flit on the link and takes no credit, so the last load before it goes up
decides, and earlier loads can differ. A peer sends the same held counts in
every INIT and INIT_ACK of one training attempt, but a side can go up on an
INIT_ACK of an earlier attempt of the peer, for example one sent before a
restart of the peer. It then sends flits on the old counts until the peer's
next INIT retrains it with lost state, and packets that started to leave
meanwhile are cut and counted as given in section `Replay window after a
lost state`_.

A port restart empties the input buffer, and so does the flush before it that
a pointer or free-list double error causes. No credit is returned for the
flits removed, and credits that the buffer had not yet handed to the
transmitter are dropped with them. The transmitter also drops any credit
offered to it while the port is in restart. Credits already pending at the
transmitter stay pending. A credit already placed in a data word belongs to
the replay buffer and is discarded with it, even when the restart keeps that
word off the pins. The held[v] of the port's next INIT is then its pending
credits only, and the peer's load from it makes the sum exact again.

Heartbeat and link death
------------------------

A side whose link is up declares the link dead when 4 x HEARTBEAT_PERIOD
cycles in a row (256 cycles after reset) pass at its receive pins without a
good control word. A link therefore survives a gap of up to
4 x HEARTBEAT_PERIOD cycles between two good control words, and a gap of one
cycle more kills it. Counting the cycle of the last good control word at the
pins as cycle 0, the decision is taken in cycle 4 x HEARTBEAT_PERIOD + 1. The
link reports it in the next cycle, as the event that LINK_DEATH counts, and
leaves UP one cycle later.
The port is masked no later than cycle 4 x HEARTBEAT_PERIOD + 16 in both
builds. From then on its live bit is clear and it is no longer a choice in
any adaptive set or for any route.
For this count a control word is good when its CRC-16 passes and its ctype is
ACK, NAK, REPLAY, INIT or INIT_ACK, whatever its CRC-8 context, because such a
word shows that the peer is sending. A word that fails its context check in UP
still sends the receiver to UP_DISCARD.

After death the side retrains with lost_state set. It closes its open
packets at once, as listed for a bring-up that lost state, and holds the
packets of its replay window as unknown until the peer's INIT resolves them
(section `Replay window after a lost state`_). The input buffer is not
flushed. The side never replays old words after the link recovers, because
VC0 may have moved to another link of the group meanwhile. The port stays
masked after the link is up again, until management re-enables it.

While its link is up, the transmitter sends a control word at least once in
every H = HEARTBEAT_PERIOD / 2 cycles, rounded down (32 cycles at the reset
period). When no other control word is due, it loads an ACK as a heartbeat two
cycles before H runs out, and the heartbeat leaves the pins H - 1 cycles after
the control word before it (31 cycles at the reset period). An ACK due after a
batch or a burst of data words, a NAK, a REPLAY, an INIT and an INIT_ACK can
follow sooner, and each of them starts the count again. The heartbeat is sent
twice per period, so that a drop of three periods ends inside the death time,
as given below.

An ACK or heartbeat that becomes due in a cycle in which the output queue
announces a flit for the next cycle and offers none is loaded one cycle
later, so the flit is not delayed behind it. It is never held in two cycles
in a row, and a held heartbeat leaves exactly H cycles after the control word
before it. NAK, REPLAY, INIT and INIT_ACK are never held. The gap between two
control words is therefore never longer than H. On a link that carries no
other word in either direction, it is H - 1 cycles.

A drop of the serializer link that loses every word for T cycles, while both
sides stay up, leaves the receiver at most T + 2 x H - 1 cycles without a
good control word, because the last control word before the drop and the
first one after it each lie within H cycles of it. With
H = HEARTBEAT_PERIOD / 2 this is at most T + HEARTBEAT_PERIOD - 1 cycles. A
drop of at most 3 x HEARTBEAT_PERIOD cycles (192 cycles at the reset period),
in one direction or both, therefore leaves at most 4 x HEARTBEAT_PERIOD - 1
silent cycles, one fewer than the death time. It is recovered by retry alone,
and nothing is lost or repeated. A drop of 4 x HEARTBEAT_PERIOD cycles or more
ends in a death at a side that stays up through it. Between the two, the
outcome depends on where the control words fall.

The bound also holds when the peer is in TRAINING or answering during the
drop, for example after a port restart of the peer inside the drop or after
an INIT_ACK lost to a bit error just before it. Such a peer sends INIT or
INIT_ACK every H cycles (section `Bring-up and retrain`_), so the side that
is up meets the same silence of at most T + 2 x H - 1 cycles.

A port restart of the peer keeps its transmitter silent for the 16 cycles of
the restart and the transmit register after it. When such a restart ends a
drop, the first control word after the drop can come up to 17 cycles after
its end, so the bound is T + max(2 x H, H + 17) - 1 cycles. Below a
HEARTBEAT_PERIOD of 34, retry alone therefore recovers a drop that ends in a
peer restart only when it lasts at most 4 x HEARTBEAT_PERIOD - H - 17
cycles.

HEARTBEAT_PERIOD must lie between 16 and 255 cycles. Because the heartbeat is
loaded two cycles before H runs out, an idle link carries one control word in
H - 1 cycles, which at the smallest period (H = 8) leaves 6 cycles in 7 for
data words. The death rule is tested at periods of 16, 64, 135 and 255, with
equal periods at both ends.

Each side times the death by its own HEARTBEAT_PERIOD but hears control words
at the spacing H of its peer, and the bounds above assume equal periods at
both ends. An idle link stays up only while 4 x HEARTBEAT_PERIOD of each side
is at least the H of its peer plus one. A new period is therefore written one
router at a time, in steps that keep this true on every link.

Bring-up and retrain
--------------------

A side enters TRAINING after a core reset, at the end of a port restart, after
declaring its link dead and when a retrain starts while up. It sets lost_state
in its own INITs after a core reset, a port restart, a link death, an
uncorrectable error in its replay buffer and a resume outside its window
(below). It keeps lost_state set until it has seen the peer up, that is until
it accepts a data word or a good ACK, NAK or REPLAY from the peer, even if a
retrain comes first. Each side keeps a 2-bit training token. A core reset sets
it to 0, and each later entry into TRAINING adds one modulo 4. INIT and
INIT_ACK words use header bits that are otherwise unused in control words, as
below.

======== ============ ==========================================================
Bits     Field        Use in INIT and INIT_ACK
======== ============ ==========================================================
68:67    vc           Training token of the sender
66       credit_valid kept: the expected number was kept since the link was
                      last up (0 after a core reset until the link is up)
65:64    credit_vc    INIT_ACK: token of the peer INIT it answers. INIT: zero
======== ============ ==========================================================

In TRAINING a side sends an INIT every H = HEARTBEAT_PERIOD / 2 cycles,
counted from the last INIT or INIT_ACK it was asked to send, whether by this
cadence or in answer to a peer INIT. After a core reset or a port restart
the first INIT is requested at once. After a death or a retrain from up, the
first INIT is requested within H cycles of leaving up. Once it holds an INIT
from the peer, it sends INIT_ACK in place of INIT, echoing the
token of the last INIT or INIT_ACK received from the peer. It sends no data
word. It ignores all data words and all ACK, NAK and REPLAY words, including
their ack fields. A good INIT or INIT_ACK is one whose CRC-8 with context 0
and CRC-16 both pass, and its contents (token, kept, expected, lost_state
and held) are recorded as the peer's INIT. A side goes up when it receives a
good INIT_ACK whose echo equals its own current token. An INIT_ACK with another
echo answers an earlier training attempt and is taken as an INIT only.

On going up, the side keeps a copy of the INIT contents it sent, and its
transmitter continues from the expected number in the peer's recorded INIT.
The receiver expects 0 after a core reset and otherwise keeps its expected
number, across a port restart and a retrain as well. Its kept flag is 0 from
a core reset until the link is first up again, and 1 after that.

When neither side has lost_state set, nothing is lost, repeated or counted
twice. The peer's expected number must lie between the oldest unacknowledged
number and the next number to be sent. The words before it are released, the
words from it onward are sent again in order without a REPLAY word, and both
credit counts continue unchanged. If the number lies outside that range, a
protocol error is counted and the side retrains with lost_state set.

When either side has lost_state set, both sides act as follows:

* The replay buffer is discarded together with the credits its words carry,
  and its packets are counted as given in section `Replay window after a
  lost state`_. The next number to be sent becomes the peer's expected
  number.
* Every packet open in the input buffer is closed with an error end mark and
  counted (IN_LINK_CLOSE).
* The rest of every packet open on an output VC is dropped.
* count[v] is set to the peer's held[v] plus G[v] for each VC. G[v] is the
  number of VC v flits granted on a credit of this port and not yet handed to
  the link or discarded at the output, in the switch pipeline and the output
  queue, and in the large build also the credits drawn by the credit assigner
  and not yet spent or given back. A grant or refund in the load cycle is
  applied after the load.
* Pending credits stay pending and are sent after the link is up.

From going up until it accepts the first data word of the peer, a side is
answering. While answering it repeats its INIT_ACK with the contents it came
up with, so a lost INIT_ACK cannot hang the bring-up. Each INIT_ACK is loaded
H - 1 cycles after the one before it, which is the cycle in which the
heartbeat falls due on a link that carries no data word. On such a link the
INIT_ACK takes the place of the heartbeat, and the control words stay H - 1
cycles apart.
While up or discarding, a good INIT or INIT_ACK is handled as follows:

* An INIT_ACK whose contents equal the peer INIT the link came up on is
  ignored.
* An INIT, and an INIT_ACK with other contents, retrain the link at once, and
  the word is recorded as the peer's INIT. A peer sends INIT only before it
  holds this side's INIT, so an INIT after going up means that the peer is
  training again. This holds even when its contents equal those the link came
  up on, as they do after a core reset of the peer that comes before its
  first word on the link.

Replay window after a lost state
--------------------------------

Each packet whose head or single word is in the replay window is counted
once, on one side of the link, when the window is discarded. The body and
tail words of packets whose head was already acknowledged are not counted by
the sender, because those packets are open at the peer. A packet that ends
with an error end mark in the window is not counted by the sender either,
because the unit that cut it has counted it already (IN_TRUNCATION, for
example). A walk therefore holds each head it would count until it reads the
end of that packet. It counts the packet at a tail, drops it at an error end
mark, and counts the packets still open at the end of the window, one per
cycle.

At a link death the side walks its replay window at once, from the oldest
unacknowledged number to its next number, and counts its packets in
LINK_REPLAY_UNKNOWN. The register holds this number as a level while the link
is down. The words stay in the buffer and are never sent again. Each walk
reads one word per cycle and ends within 136 cycles of its start.

At the bring-up that follows, the side resolves its window against the
expected number e of the peer's INIT, in a second walk, as listed below.
LINK_REPLAY_UNKNOWN reads 0 once this walk is done.

============================================ ============================================
Packet, by its head or single word           Counted
============================================ ============================================
At or after e, peer kept 1                   LINK_REPLAY_TRUNCATED of this side. The
                                             peer never received any of it.
Before e, peer kept 1                        Not here. The peer delivered it whole or
                                             holds it open and closes it in
                                             IN_LINK_CLOSE.
Anywhere in the window, peer kept 0, or e    LINK_REPLAY_UNRESOLVED of this side. The
outside the window                           peer lost its receive state, so delivery
                                             cannot be decided.
============================================ ============================================

A packet that was cut before it reached this link, whose head lies before e
and whose error end mark lies at or after e, is open at the peer and is
closed there like any packet whose end was lost (IN_LINK_CLOSE). The peer
cannot tell the two apart. Such a packet still leaves the fabric with an end
mark, and IN_LINK_CLOSE is not one of the losses summed in section `Table
update`_, so among the losses it is counted once, where it was cut. With
this, the window rule counts every packet exactly once. A packet cut by its
timer at a dead output is the exception given in section `Dead and retraining
outputs`_.

A peer INIT that arrives while the death walk runs is recorded and applied
when the walk ends, because the words from e onward would overwrite slots the
walk has not read yet. In every bring-up that loses state the side goes up
only after its resolution walk, so it can follow its peer up by as much as
one walk.

A port restart keeps the expected number and sends kept 1, so its peer
resolves the window as above, and packets the restarted side had already
received are counted by its own flush (IN_FLUSH or IN_LINK_CLOSE). After a
core reset the peer counts its whole window in LINK_REPLAY_UNRESOLVED and
nothing in LINK_REPLAY_TRUNCATED.

The expected number of a receiver can be read in LINK_REPLAY_UNKNOWN bits
15:8 at any time, and it stays there while the link is dead. Bit 16 reads the
kept flag of the receiver, 0 from a core reset until the link is first up
again. Bits 23:20 read the window generation of the side, a count modulo 16
that moves by one each time the link leaves up and at each death decision.
A core reset sets it to 0, and a port restart keeps it.

The packets of a window whose link never comes back stay in
LINK_REPLAY_UNKNOWN until management resolves them. It first reads the
generation of this side, then reads the expected number and the kept flag
at the peer over another path. If the peer reads kept 1, it writes the
generation into bits 23:20, the peer's number into bits 15:8 and sets bit 16.
The side then runs the resolution walk against that number, as if it had
come in a peer INIT with kept 1, and LINK_REPLAY_UNKNOWN reads 0 when the
walk is done. When the peer cannot be read or reads kept 0, a write with bit
16 clear counts the whole window in LINK_REPLAY_UNRESOLVED. The write never
changes the expected number of the local receiver.

The write takes effect only while the link is not up, the side has lost its
state, no walk and no peer INIT are pending, and bits 23:20 equal the current
generation. Otherwise it is ignored. The generation check drops a delayed
write whose number was read before the link came up again, carried traffic
and died again, because that number would mark packets of the newer window
as received. It is meant for a dead port (PORT_STATUS bit 3). A later
bring-up finds the window empty and counts nothing more.

Packets
=======

Flits and packets
-----------------

A packet is a head, any number of bodies and a tail, or a single flit of kind
4. It is 1 to 32 flits long, and all its flits travel on one VC. The router
does not check the length, and a longer packet is not supported. A sender
never interleaves the flits of two packets within one VC, while flits of
different VCs can interleave freely. An error end mark ends a packet that was
cut, and it counts as that packet's last flit. Its payload carries no
information.

The header is the upper 32 bits of the head or single flit. The router never
changes the lower 32 bits of a head or the data of any other flit. The header
has two forms, chosen by bit 63. Both share the bits below.

====== ============ ===================================================
Bit    Field        Meaning
====== ============ ===================================================
63     path_mode    0 logical addressing, 1 path addressing
62     epoch        Table epoch the packet is routed on
61     misroute     Set once the packet has taken a non-minimal hop
60     reserved     Sent as 0, forwarded unchanged
====== ============ ===================================================

A logical header holds the fields below.

======== ========== =======================================================
Bits     Field      Meaning
======== ========== =======================================================
59:48    dest       Logical destination, the route table row
47:32    user       Not used by the router, forwarded unchanged
======== ========== =======================================================

A path header holds the fields below.

======== ========== =======================================================
Bits     Field      Meaning
======== ========== =======================================================
59:57    count      Hops remaining, 0 to 5
56:52    hop0       Output port at this router
51:47    hop1       Output port at the next router
46:42    hop2       Output port two routers on
41:37    hop3       Output port three routers on
36:32    hop4       Output port four routers on
======== ========== =======================================================

Path addressing
---------------

A path packet with count 0 is delivered to port 0 (management) of the router
it arrives at. A packet with count 1 to 5 leaves on port hop0 on the VC it
arrived on. Before it leaves, the used hop is stripped. hop1 to hop4 move up
one place, hop4 becomes 0 and count decreases by one. A hop0 of 0 delivers the
packet to management. A packet is dropped at routing and counted
(drop_no_port) when hop0 is P or more, when the port hop0 is not live, or when
count is 6 or 7. Path packets are not stamped, keep their VC and are not held
by the VC0 ingress hold.

A port is live when it is enabled in PORT_ENABLE, its link is up and it is not
masked. Port 0 is live while bit 0 of PORT_ENABLE is set. A path packet, or a
VC0 or escape route, may leave on the port the packet arrived on. The adaptive
sets exclude it.

Logical addressing
------------------

A logical packet is routed by the table row dest. Each row holds two halves,
one per epoch, and the epoch bit chosen below selects the half. A half holds a
valid bit, a VC0 port, an escape port, a minimal port mask and a non-minimal
port mask. The packet is dropped at routing and counted when dest is not below
the number of table rows (drop_range), when the half is not valid
(drop_invalid) or when the half has an uncorrectable error
(drop_uncorrectable). Table contents are not cleared by any reset, so software
must write a row before packets are sent to it. The scrubber reads every row,
so a half never written is seen with whatever the RAM held at power-up. It can
count in SCRUB_UNCORRECTABLE and set UNCORRECTABLE, be corrected and written
back, or read as valid. Software writes every row after power-up.

The output port and VC follow from the VC on which the packet arrived, as
below.

============== ====================================================================
Arrival VC     Legal outputs
============== ====================================================================
VC0            VC0 on the VC0 port
VC1            VC1 on the escape port
VC2, VC3       VC2 or VC3 on a live port of the minimal mask, or on a live port of
               the non-minimal mask when misroute is clear, other than the
               arrival port, or VC1 on the escape port
============== ====================================================================

The cost of a port is the flits held downstream divided by 8 plus its
neighbor's hint shifted left by COST_SHIFT. A waiting head adds one to its
minimal cost for every 4 cycles it has waited. The cheapest port of each set
is taken, the lower number on a tie, and the non-minimal one only when no
minimal port is left or the minimal cost exceeds its cost plus
NONMINIMAL_BIAS.

Taking a non-minimal port sets misroute, so a packet takes at most one
non-minimal hop. A port in both masks counts as minimal. A bulk head that has
waited ESCAPE_WAIT cycles without an adaptive output VC moves to VC1 on the
escape port, and it stays on VC1 to its destination because VC1 arrivals are
routed on the escape port. When neither adaptive set has a port left, the head
takes the escape port at once. A packet that has no legal output at all is
dropped and counted (drop_no_port).

Each link port belongs to a link group (LINK_GROUP), the set of parallel links
to one neighbor. When the VC0 port or the escape port named by the table is
not live, the lowest-numbered live port of the same group is used in its
place. When the group has no live port the packet is dropped and counted
(drop_no_port). The rules that keep VC0 in order when the VC0 port of a group
changes are given in section `VC0 across a link group`_. On a death the dead
port's replay buffer is never sent again, and its packets are counted as given
in section `Replay window after a lost state`_.

Epochs and the VC0 hold
-----------------------

A logical packet that enters on an edge port (EDGE_PORT) or from port 0 is
stamped. Its epoch bit is set to ACTIVE_EPOCH as sampled when its lookup is
issued, and that epoch selects the table half. On any other port the packet's
own epoch bit selects the half and is not changed.

While VC0_HOLD is set, a logical VC0 head that would be stamped waits at the
front of its input VC before its lookup, and the packets behind it on that VC
wait too. Its packet timer does not run while it waits. Path packets and
other VCs are not held. Requests from the flight computer during an update
should therefore travel path-addressed or on VC1.

Each router counts, for each epoch, the packets it stamped and the stamped
packets whose last remaining part ended there, once for VC0 and once for all
classes (epoch counters in the register map). A packet is counted as stamped
on its ingress router when its head leaves the input there. It is counted as
having left exactly once, where the first of the following happens:

* its tail, single flit or error end mark is sent on an edge port or delivered
  to management,
* it is dropped at routing on a router after its ingress router,
* it is removed at an input by a timeout or a flush after its lookup was
  granted and before its head left, on a router after its ingress router.

A packet dropped or removed on its ingress router before its head left has not
entered the fabric and counts neither as stamped nor as left. The epoch used
is the one the packet carries or, on the ingress router, the one it was
stamped with. A truncated packet is counted where the part ending with the
error end mark ends, and not again for its dropped rest. The counters wrap and
are compared modulo 2^32. Summed over a fabric, the packets that left equal
those stamped, for each epoch and class, once every packet of that epoch has
ended.

Some losses cannot be attributed to an epoch, because no head was read for
them: a double-bit error in a head flit, packets removed from a flushed buffer
before their lookup was granted, and packets in a replay buffer discarded
after a lost state. These are counted only in their fault counters
(IN_HEAD_DISCARD, IN_FLUSH, LINK_REPLAY_TRUNCATED and
LINK_REPLAY_UNRESOLVED), and the sums then do
not meet. The update procedure below therefore bounds its wait for the sums.

Table update
------------

The flight computer changes the route tables of a running fabric in the steps
below. It sends its requests path-addressed, or on VC1, so that they never
wait behind a held VC0 packet. The shortfall of an epoch is its STAMPED
counter less its LEFT counter, summed over the fabric modulo 2^32, for VC0
(STAMPED_VC0, LEFT_VC0) or for all classes (STAMPED_ALL, LEFT_ALL). For each
epoch the flight computer keeps the two shortfalls that the epoch had when it
was last retired (step 9). Both are zero after the core reset of the fabric,
because the counters then start equal.

#. Start a clone in every router and wait until it has finished in each.
#. Write the changed entries into the inactive half.
#. Read the fault sum S0 over every port of every router (below).
#. Set VC0_HOLD in every router.
#. Flip ACTIVE_EPOCH in every router.
#. Read the old epoch's counters until its VC0 shortfall equals the VC0
   shortfall kept for it, or until W cycles have passed since the last flip.
#. Clear VC0_HOLD in every router.
#. Read the old epoch's counters in the same way until its shortfall for all
   classes equals the one kept for it, or until W cycles have passed since the
   last flip.
#. Retire the old epoch. Read the fault sum S1, check it as below, and keep
   the two shortfalls read now for the next update on this epoch. The next
   update can start after this step.

The wait bound W follows from the packet timer. A flit at the front of an
input VC is forwarded within PACKET_TIMEOUT + 62 cycles, or its packet is cut
there, and at most Q flits of one VC are buffered ahead of it in a router. Q
is 416 (32 reserved and 384 shared) in the small build and 420 in the large
build, which adds the 4-flit subswitch buffer. With H the largest number of
routers on a VC0 route of the old tables, the bound is::

    W = H * Q * (PACKET_TIMEOUT + 62) cycles

After W cycles every packet of the old epoch has been delivered or cut, so VC0
order holds whether or not the sums met. With the reset timeout, H = 3 and
the small build, W is 2,633,280 cycles (4.4 ms at 600 MHz). The bound holds
only while no link group on a VC0 route of the old tables closes, because a
VC0 head that waits for its link group to open has no running packet timer.
No re-enable (PORT_CTRL bit 1), PORT_ENABLE change or LINK_GROUP write may
therefore be made between steps 4 and 7. A link of a group that leaves up
during the wait can delay old-epoch VC0 beyond W.

The fault sum is taken over the counters below, which count the losses that
cannot be given an epoch. LINK_REPLAY_UNKNOWN is a level that falls when a
dead link returns, so it is left out of S0 and added to S1 only. The counters
must not be cleared between steps 3 and 9.

=============================================================== ======================= ========
Loss                                                            Counter                 In
=============================================================== ======================= ========
Double-bit error in a head flit in an input buffer              IN_HEAD_DISCARD         S0, S1
Packets removed by a flush or restart before their lookup       IN_FLUSH                S0, S1
Packets in a replay buffer discarded after a lost state         LINK_REPLAY_TRUNCATED   S0, S1
Packets in a replay buffer whose peer lost its receive state    LINK_REPLAY_UNRESOLVED  S0, S1
Packets cut by their timer at an input                          IN_TRUNCATION           S0, S1
Packets whose head was dropped at a dead output                 DROP_NO_PORT            S0, S1
Packets of a dead link whose delivery is not yet known          LINK_REPLAY_UNKNOWN     S1
=============================================================== ======================= ========

At step 9 the shortfall for all classes less the one kept for the epoch must
not exceed S1 - S0. The fault counters carry no epoch or class, so S1 - S0
can be larger. A larger excess means that a packet was lost without being
counted, and it is reported as a fabric fault. The epoch is retired in both
cases, and a loss stays in its kept shortfall, so the next update on that
epoch does not wait for it. For example, a double-bit error in the head of
one old-epoch VC0 packet during the wait raises both shortfalls by 1 and
IN_HEAD_DISCARD of that port by 1. VC0_HOLD is cleared W cycles after the
last flip, the epoch is retired with both kept shortfalls one higher, and two
updates later the waits of steps 6 and 8 end as soon as the new packets of
that epoch have left.

A core reset of a router during an update clears its counters and its
ACTIVE_EPOCH. The update is then repeated from step 1 once the router has
been configured again. The kept shortfalls no longer apply after a core reset
of any router, so the flight computer waits W cycles and then keeps the
shortfalls read at that time for both epochs.

Header changes
--------------

The router changes the header only as listed below.

============ ================================================================
Field        Change
============ ================================================================
epoch        Set to the sampled ACTIVE_EPOCH when the packet is stamped
misroute     Set when the packet takes a non-minimal port
count, hops  Stripped by one hop when a path packet leaves on hop0
============ ================================================================

Errors, drops and truncation
----------------------------

A packet is delivered once, intact, or it is cut or dropped and counted. A cut
packet ends with an error end mark on its VC, right after the last flit that
was forwarded. The cases are listed below.

======================================================= =====================================================
Case                                                    Outcome
======================================================= =====================================================
Single-bit error in a buffer, table, crossbar or        Corrected and counted, packet unaltered
voted register
Double-bit error in a head flit in the input buffer     Packet discarded at the input, counted
Double-bit error in a later flit, or a flit at the      Flit replaced by an error end mark, rest of the
wrong output or out of order in its packet              packet dropped, counted
Logical or path routing failure                         Packet dropped at the input, counted
No flit forwarded for PACKET_TIMEOUT cycles             Truncated, counted (below)
Link dies or loses state with a packet half received    Packet closed with an error end mark, counted
Body or tail on a VC with no open packet                Flit dropped, counted as a protocol error
Head or single on a VC with an open packet              Open packet closed with an error end mark, new
                                                        packet accepted, counted as a protocol error
Error end mark on a VC with no open packet              Dropped, counted as a protocol error
======================================================= =====================================================

Each input VC has a packet timer, described with PACKET_TIMEOUT in the
register map. It runs while the VC holds an open packet or a head waits at the
front of its queue, and it restarts when a flit of the VC is forwarded or
while the head waits under VC0_HOLD. When it expires the packet is truncated.
If its head has not left, the packet is discarded at the input. Otherwise the
rest is dropped at the input and an error end mark follows the last forwarded
flit on its output VC. Section `Dead and retraining outputs`_ gives the
case of a dead output port.

Order and delivery
------------------

The reference model can rely on the rules below.

* Every packet is delivered exactly once, or it is cut or dropped and counted.
* Flits of two packets never interleave within one VC on any link.
* VC0 packets that enter on one port and leave on one port leave in the order
  they entered. VC0 packets for one destination also keep their order when the
  VC0 port of a link group changes (section `VC0 across a link group`_), and
  in a fabric across a table update made with the VC0 hold.
* The order of bulk packets (VC1 to VC3) is free.
* The order between packets from different input ports is free.
* The credit sum of section `Credits`_ holds for each VC of each link
  direction, in the cycles given there.

Dead and retraining outputs
---------------------------

A packet is committed to an output port from the cycle in which its head is
granted an output VC of that port until its last flit or error end mark has
passed the switch. An output VC is granted only in a cycle in which its port
is live. A table-addressed head that waits for its output VC is routed again
in every cycle, so it never waits for a port that is not live. A head that
this routing drops, or whose VC0 offer it withdraws, is not granted a VC in
that cycle, and the next head of the input VC is routed on its own table
row. A path-addressed head keeps its port, and it waits at its input while
that port is not live.

A port that is not live and not dead keeps every packet committed to it. This
covers a link that is down, retrains or restarts, a port masked after a death
whose link is up again, and a port cleared in PORT_ENABLE. Its flits are sent
on credits once the link is up, and none is dropped at the output while the
port waits. A packet has started to leave once the link has taken one of its
words into its replay buffer, even if a restart then keeps that word off the
pins, and only such a packet is open on its output VC. After a
bring-up that kept state it continues unchanged. After one that lost state
the rest of it is dropped at the output as given in section `Bring-up and
retrain`_, and a committed packet that had not started to leave is sent
whole.

A port is dead from a death decision until its link is next up, and PORT_STATUS
bit 3 shows it. A death decision is taken by the link watchdog (section
`Heartbeat and link death`_) or when the settle time of the port runs out
(section `VC0 across a link group`_). While a port is dead, its output queue
drops every flit that it holds or receives, and the switch grants it no flit
on a credit. Each packet whose head is dropped there is counted once, in
DROP_NO_PORT of the port. A committed packet with flits still at its input
therefore waits there, and its packet timer runs. When the timer expires the
packet is truncated at its input and counted once in IN_TRUNCATION of the
input port. If its head has not left the input, the packet is discarded there
and its output VC is released with no flit and no end mark. Otherwise the
rest is dropped at the input and an error end mark is granted to the output
VC, which releases the VC.

The wait has a cost. The input VC of a committed packet is blocked for up to
PACKET_TIMEOUT plus 62 cycles after the last flit the packet forwarded, and so
are the packets queued behind it on that VC, whatever their output. A router
upstream that feeds that VC runs out of credits for it, and a packet at the
front of its own input VC can then reach its packet timer there and be
truncated, although it was never committed to the dead port. On VC1 this can
cut escape packets upstream.

No flit that the output queue drops changes count[v] or the count of VC0 flits
sent and not yet credited that the link group rule uses. An error end mark to
a dead port is granted without a credit, and it is never refunded, even when
it reaches the output queue after the port is up again. Every other flit that
is dropped at the output was granted on a credit, and the credit is returned
to count[v] in the cycle after the drop.

A committed packet goes on when the link is up again before its packet timer
expires. A death always retrains with lost state, so the outcome depends on
how far the packet had left at the death decision, as listed below.

=================================== ===============================================================
Committed packet at the death       Outcome after the link is up again
=================================== ===============================================================
Head still at its input             Sent whole on credits and delivered once. Nothing is counted.
Head in the output queue            The head is dropped at the death and counted in DROP_NO_PORT
                                    of the port. The rest is forwarded from the input and dropped
                                    at the output.
Head sent and accepted by the peer  The peer closes its received part with an error end mark and
(before its expected number e)      counts it in IN_LINK_CLOSE. Downstream of the peer the packet
                                    ends after the word before e with that end mark, and nothing
                                    more of it arrives. The rest is forwarded from the input and
                                    dropped at the output.
Head sent, at or after e            Nothing of the packet reaches the peer. It is counted with the
                                    replay window (section `Replay window after a lost state`_),
                                    and the rest is forwarded from the input and dropped at the
                                    output.
=================================== ===============================================================

A packet that goes on adds nothing to IN_TRUNCATION. A packet truncated by its
timer whose head had left the input is counted in IN_TRUNCATION and once more
by the row above that fits it. Its error end mark is dropped at the output and
never reaches the replay window. Among the losses summed in section `Table
update`_ this counts the packet twice when the row is DROP_NO_PORT or the
replay window. The link rows are counted when the link is up again, or as
LINK_REPLAY_UNKNOWN and at the peer's own death while it stays dead. A packet
of the peer that was being received on the dead port is closed as given in
section `Heartbeat and link death`_. A head that arrives for a dead port and
has no other legal port is dropped at routing and counted in DROP_NO_PORT, as
given in section `Logical addressing`_.

VC0 across a link group
-----------------------

A table-addressed VC0 packet leaves on the VC0 port of its table entry or, when
that port is not live, on the lowest-numbered live port of the same link group
(LINK_GROUP). The choice changes only when the set of live ports of the group
changes. The rules below keep VC0 in order across such a change, and they
apply in the same way to every cause of the change.

A group is closed in every cycle in which the set of its live ports changes,
and a write of any LINK_GROUP register closes every group. The close takes
effect no later than the cycle in which the live set changes. While a group is
closed, every VC0 head that would leave on a port of the group waits at its
input. These are the table-addressed heads whose table VC0 port lies in the
group and the path-addressed heads whose hop0 is a live port of the group. A
waiting head is neither dropped nor truncated, because its packet timer does
not run, and it is counted nowhere. The packets behind it on the same input VC
wait with it, path-addressed ones included. VC1 to VC3 are not affected.

A VC0 head that was already waiting for an output VC when its group closed is
not routed again while the group stays closed. It keeps waiting for the VC of
the port it was routed to as long as that port is live. When the port stops
being live, the head stops waiting for it and waits as above, and it is
routed again when the group opens. No output VC of a dead port is granted to
any head.

A port is settled when no VC0 packet is committed to it (section `Dead and
retraining outputs`_) and one of the following holds:

* its link is up and every VC0 flit sent on the port has been credited,
* its link has not been up since the core reset,
* its link left up at least S cycles ago and has not been up since.

A head waiting at its input for a closed group to open is not committed. The
settle time S is 8 x HEARTBEAT_PERIOD + 256 cycles, which is 768 cycles at the
reset value. A closed group opens once every one of its ports has been
settled for two cycles, and no later than 4 cycles after that. After a
LINK_GROUP write, a port that the write moved to another group also counts
as a port of its old group, until both groups have opened.

When the settle time of a port runs out while the port is not masked, that is
a death decision of the port, taken as described for the link watchdog in
section `Heartbeat and link death`_, except that LINK_DEATH does not count it.
The port is masked and dead (PORT_STATUS bits 2 and 3), and the link retrains
with lost state. Like a port masked after a watchdog death, it stays masked
until a re-enable is written while its link is up, so VC0 returns to it only
on that management action.

When the link of a port leaves up for any reason, the router counts the VC0
flits then held in that port's input buffer. The count falls by one as each of
these flits leaves the buffer, forwarded or discarded, whether or not the link
is up again, and a port restart clears it. Until the count is zero, every
table-addressed VC0 head that arrives on another port of the same group waits
at its input with its timer stopped. Heads arriving on the port that left up
and path-addressed heads are not held. The hold is in place from the second
cycle after the link leaves up.

Together these rules give the following for one VC0 flow from a source to a
destination through a group of links. No later packet of the flow is
delivered before an earlier one that is delivered, whether the flow moves
because a link died in both directions or in one, because either side
restarted the port, or because of PORT_ENABLE, a re-enable or LINK_GROUP.
Every packet of the flow is delivered exactly once or counted by the counters
above. A change of PORT_ENABLE, a re-enable or a LINK_GROUP write made while
the links of the group are up loses nothing. A port restart is not such a
change, because it flushes the input buffer and the peer's replay window. The
guarantee on the receiving side needs a peer that applies the same rules.

The rules make VC0 wait as listed below. Path-addressed VC0 requests to a
neighbor wait in the same way, so the flight computer should send on VC1
while it changes links.

================================================ ==========================================================
Event                                            VC0 toward the group waits
================================================ ==========================================================
The link of a group port leaves up and is up     Until the link is up and the VC0 flits sent on the group
again within S cycles                            have been credited
The link of a group port leaves up and is not    S cycles after it left up, and longer while a VC0 packet
up again within S cycles, or dies                is still committed to the port, up to its packet timer
                                                 (PACKET_TIMEOUT plus 62 cycles after its last forwarded
                                                 flit). The port is masked and carries traffic again only
                                                 after a re-enable
PORT_ENABLE or a re-enable changes a group port  Until the VC0 flits sent on the group have been credited
LINK_GROUP is written                            Until the ports of the group, old and new, are settled
The link of a port leaves up, at the receiver    Table-addressed VC0 arriving on the other ports of its
                                                 group waits until the counted VC0 flits have left
================================================ ==========================================================

A top-level test of these rules can expect the following for one VC0 flow
from a source to a destination through a group of two links A and B, with A
its table VC0 port. After both directions of A are cut, the flow continues on
B no later than 256 + S + 64 cycles after the last good control word from A
when no VC0 packet of the flow is committed to A at the death, and every
packet of the flow that enters the router after the mask is delivered. When
only the direction from the router to A is cut, the router masks A S cycles
after its link left up, with LINK_DEATH unchanged, and the flow continues on
B. After A retrains and is re-enabled, the flow returns to A once the VC0
flits sent on B have been credited and the peer of A has returned the credits
for the VC0 flits it held when the link came up. When A is cleared in
PORT_ENABLE and set again, the flow moves to B and back with no packet lost
and no counter raised, and no packet of the flow leaves on the new port
before every older packet of the flow has left the input buffer of the peer.
When the router restarts port A and A is up again within S cycles, the flow
stays on A.

Management
==========

The management unit holds one register map. The local controller reaches it
through the APB slave, and any node reaches it in band with request packets
that arrive at port 0. The register map, its access rules and the in-band
request and response formats follow.

Register map
------------

.. include:: regmap.inc

Resets and port restart
=======================

Three mechanisms bring logic back to a known state. Their effects are given
below.

================ ============================== ================================================================
Event            Started by                     Effect
================ ============================== ================================================================
Core reset       rst_core_n low                 The whole router, including the APB slave, counters and
                                                configuration, returns to its reset state. Every link
                                                retrains with lost_state set and expected number 0.
APB reset        rst_apb_n low                  Only the APB slave is reset. Forwarding, in-band management,
                                                counters and configuration continue. pready is low throughout.
Port restart     Register write, or an          The input buffer of the port is flushed and its link retrains
                 uncorrectable error in the     as a side that lost state, keeping its expected number. Other
                 buffer pointers or free list   ports are not affected.
================ ============================== ================================================================

The APB reset takes effect three cycles after its pin falls, because of the
synchronizer and its filter, and ends two cycles after the pin rises. The
core reset reaches the logic through one more register stage, so it takes
effect four cycles after its pin falls and ends three cycles after the pin
rises. A pin must be sampled low at two rising edges in a row to be taken as
a reset, and a low pulse sampled at one edge only is ignored. A single upset
in a synchronizer flop, in the length counter or in a flop of the added
stage neither starts nor ends a reset.

The core reset lasts at least 160 cycles, however short the pin pulse. A pin
sampled low at k rising edges in a row gives a core reset of the larger of
k - 1 and 160 cycles. The minimum exceeds the round trip of the longest
supported link, which the NAK timer also covers. A core reset sets the
training token back to 0, and an INIT_ACK that answers an INIT sent before the
reset could otherwise arrive after it and be taken for an answer to a new INIT
with the same token. The length counter has no reset of its own, so at
power-up rst_core_n must be held low for at least 160 cycles. The APB reset
has no minimum length. Note that the peer hears no control word during a core
reset, and it declares the link dead when the reset outlasts its death time
less the time since the last control word it received. No port accepts a transfer while the logic behind it is
in reset or restart. Link words received during a core reset are ignored. A
link port in restart ignores all received words until the restart ends and it
starts sending INIT. A port that is not up is not live, so no packet is routed
to it. The APB slave holds pready low during either reset, and section
`Resets`_ of the register map gives what happens to an APB access that meets a
reset.

A port restart removes every packet whose head word the port accepted and
whose last flit has not left the input buffer. The staging registers and the
cut-through bypass belong to the buffer, so a head waiting there is removed
too. A removed packet whose head has not left is discarded and adds one to
IN_FLUSH of the port. A removed packet whose head has left is closed with an
error end mark on its output VC and adds one to IN_LINK_CLOSE. A packet counts
once however many of its flits were received. A packet that is already being
removed (by a route drop, a timeout or a double-bit error) or closed (by a link
drop) when the restart starts is counted only by that earlier cause. The rest
of a packet cut by a restart or flush is dropped as it arrives and counted
nothing more, and a new head is then taken without a framing error. Packets
leaving on the port are handled as in a bring-up that lost state (section
`Bring-up and retrain`_). A restart request to a port already in restart has
no further effect.

A pointer or free-list double error flushes the buffer in the cycle after the
error is found, and the restart follows in the next cycle. The flush counts
the packets in the buffer as above, and words accepted in the flush cycle
stay and are counted when the restart starts. From its first cycle the
restart accepts no word, so the expected number that the port sends in its
first INIT divides the peer's packets exactly. A packet whose head word lies
before that number is counted by this port as above, or was delivered whole.
A packet whose head word lies at or after it is counted by the peer in
LINK_REPLAY_TRUNCATED (section `Replay window after a lost state`_).

The first cycle after a reset ends is an ordinary cycle. A link word received
in it is handled as in TRAINING. An APB access presented in it is served with
the usual wait states, after a core reset on the reset values of the
registers.

Requests that meet
==================

Where two requests can meet on one register, row, counter or channel, the
outcome is fixed as below, or the order is free.

======================================= ==========================================================================
Requests                                Outcome
======================================= ==========================================================================
APB access and in-band request on one   Served one at a time in arrival order. APB wins a tie in the same cycle.
register
Table write, lookup and scrub on one    The half is written in one cycle, so a lookup sees the old half or the new
row                                     one, never a mix. Scrub and management accesses to a row are done one at a
                                        time, so a scrub write-back never undoes a management write.
Table access during a clone walk        The access starts after the walk finishes. Software sees the table busy
                                        until then.
Epoch flip and a lookup in flight       The epoch sampled when the lookup was issued is used and stamped.
Hold change and a head at an edge port  The hold is sampled when the lookup would be issued, as the epoch is.
Credit return and replay                A credit is taken only from an accepted word. Replayed words carry their
                                        credits again, and each sequence number is accepted once, so each credit
                                        counts once.
Truncation and a tail already granted   If the tail won the output stage, the packet is complete and is not
                                        truncated. Otherwise an error end mark follows the last forwarded flit.
Counter clear and an event in the same  The counter is cleared and the event is counted, so no event is lost.
cycle
In-band requests from several ports     Served in the order they reach port 0. The order between ports is free.
Configuration write and packets in      Heads routed after the write use the new value. A packet that already
flight                                  holds its output VC continues on its port.
VC0 packets from several inputs to one  Output VC0 serves every input that holds a waiting VC0 head at least
output                                  once in any P consecutive packets. Each head follows the tail before it
                                        with no idle cycle in the small build and after at most two idle cycles
                                        in the large build.
Retrain and a packet in progress        The packet resumes without loss when neither side lost its state.
                                        Otherwise its received part is closed with an error end mark and its rest
                                        is dropped at the sender.
======================================= ==========================================================================

Figures for verification
========================

Latency is counted from cycle 0, the cycle in which the word is on the receive
pins, to the cycle in which the output word is on the transmit pins. The
targets that the tests measure are listed below.

=================================================== =========================================================
Target                                              Value
=================================================== =========================================================
VC0 head, idle router, small build                  At most 9 cycles
VC0 head, idle router, large build                  At most 14 cycles
8-flit VC0 packet, head in to tail out, with every  At most 60 cycles
input offering 100% bulk load and VC0 at 10%
Uniform random bulk traffic, large build            Accepted load of at least 80% of link rate
Adversarial permutation on the four-router fabric   At least 1.5 times the throughput with minimal-only
                                                    tables
Link death under traffic                            Packets committed to the dead link truncated and
                                                    counted, every other packet delivered exactly once
Bit error rate of 1e-6 on all links                 Nothing lost or duplicated, no packet later than the VC0
                                                    bound plus one replay round trip
Single-bit upset anywhere                           Corrected, no packet altered
Double-bit upset                                    Packet truncated with an error end mark, or discarded
                                                    when its head is hit, and counted
Table update under traffic                          Each packet routed on one epoch, no loss, no VC0
                                                    reordering
=================================================== =========================================================

The fabric for the permutation target has four small-build routers, fully
connected, with two links on every pair and one endpoint on each router. In
the permutation the endpoints of routers 1 and 2 send to each other, and so do
those of routers 3 and 4. This fabric misses the target with a ratio of 1.00
at full length (fab_uc2_pairs_full, make fabric) and 1.01 in the cut run
(fab_uc2_pairs, make fabric FABRIC_MANIFEST=dv/fabric/ci_tests.txt), because
the two minimal links of a pair already carry the whole load of one endpoint.
The miss is a known issue. A further fabric has two links between routers 1
and 2 and between routers 3 and 4, one link on each of the other four pairs,
and three endpoints on each router. Its permutation sends all traffic of each
endpoint across a pair with one link, and it reaches 1.66 (fab_uc2_mixed_full,
make fabric). Throughput tests use packets of 8 to 32 flits, and the VC0 test
prints the measured distribution of tail latency.

The timeouts and their values after reset are listed below.

======================= ================== ===============================================
Timeout                 After reset        Condition
======================= ================== ===============================================
Heartbeat gap H         32 cycles          HEARTBEAT_PERIOD / 2, longest gap between
                                           control words sent while the link is up
Link death              256 cycles         4 x HEARTBEAT_PERIOD cycles without a good
                                           control word
Port mask               272 cycles         4 x HEARTBEAT_PERIOD + 16 cycles from the last
                                           good control word to the port being masked
Packet truncation       2,048 to 2,110     PACKET_TIMEOUT plus up to 62 cycles of timer
                        cycles             resolution
Escape                  64 cycles          ESCAPE_WAIT, bulk head waiting for an adaptive VC
Port restart            16 cycles          Restart held before the link retrains
======================= ================== ===============================================
