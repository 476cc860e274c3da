Block specification
===================

Balonne-RDT keeps the transport state of up to 1,024 inbound and 1,024 outbound
messages for one endpoint of the interconnect and turns transport headers into
decisions. Payload never enters the block. The receive neighbor passes in every
received 64-byte transport header and takes back one verdict for each payload
(store it at a message offset, or drop it) and one end record for each finished
inbound message. The transmit DMA neighbor takes every header the block sends
and, for each header that carries payload, a descriptor that says where the
payload is in host memory. Software posts outbound messages on a command ring,
reads results from a completion ring and sets the block up through registers.

The protocol is receiver driven. A sender may send the first UNSCHED_BYTES of a
message without permission. The receiver grants the rest to the eight messages
with the fewest remaining bytes, asks for exact byte ranges again when packets
are missing, and acknowledges every message once. Each ordered pair of
endpoints numbers its messages, and the receiver keeps a window of those
numbers so that a message is never delivered twice. The block runs on one clock
(``clk``, 533 MHz, 1.876 ns) and has one synchronous, active-high reset
(``rst``). Ports, descriptor formats and registers are specified in the
interface document.

::

                  s_axis_rx_hdr
                        |
                        v
   +--------------------------------+  iop   +------------------+  gev/gop  +-----------------+
   | bln_rx_classifier              |------->| bln_inbound_state|<--------->| grant scheduler |
   | header checks, peer windows,   |<-------| rows, bitmaps,   |           | active set of 8 |
   | lookup, free list, single-pkt  |  rel   | tombstones       |           | + bln_srpt_heap |
   +--------------------------------+        +------------------+           +-----------------+
        |  pctl       | creq rxd cpl             | creq rxd cpl                    ^
        v             |                          |                                 |
   +----------------------+   cmd   +-------------------+                  +-------------+
   | bln_outbound_table   |<--------| bln_host_if       |<-- s_axil        | timer wheel |
   | slots, MSN counters, |  cpl    | registers, rings, |--> m_axi, irq    | (all units) |
   | credit, refusals     |-------->| counters          |                  +-------------+
   +----------------------+         +-------------------+
        | send ops  ^ results               ^ cpl (merged)
        v           |                       |
   +----------------------+    creq (merged: classifier, inbound state, outbound table)
   | bln_tx_scheduler     |<-----
   | sender SRPT heap,    |
   | arbiter, formatter   |---> m_axis_tx_hdr, m_axis_tx_desc
   +----------------------+

   rxd (merged: classifier, inbound state) ---> m_axis_rx_desc

Sizes
-----

=============================  ===============================
Item                           Value
=============================  ===============================
Endpoint ids                   0 to 1,023
Inbound and outbound messages  1,024 each
Message length                 1 to 1,048,576 bytes
MTU payload                    4,096 bytes
Packets per message            1 to 256
Message sequence number        32 bits, per ordered endpoint pair
Window W                       2,048 MSNs
Incarnation                    16 bits, 0 means unknown
=============================  ===============================

A message of L bytes travels as ceil(L / 4096) packets at offsets k x 4096.
Every packet but the last carries 4,096 bytes. Packet i of a message, at offset
i x 4096, is bit i of the message's 256-bit bitmap. A message of at most 4,096
bytes is a single-packet message.

Wire protocol
-------------

Header
~~~~~~

The transport header is 64 bytes. On the 512-bit streams ``tdata[7:0]`` is
byte 0, and every field is little-endian. Bits are numbered from bit 0 of
byte 0.

=========  ================  ==========================================================
Bits       Field             Contents
=========  ================  ==========================================================
3:0        version           1
7:4        type              1 DATA, 2 GRANT, 3 RESEND, 4 ACK, 5 BUSY
10:8       priority          wire priority, 0 to 7, 7 is served first
11         RETRANSMIT        DATA only, the packet is sent again
12         PROBE             DATA only, no payload, asks for the message's state
13         RECEIVER          set when the message's receiver sends the packet
14         URGENT            RESEND only, retransmit the range at priority 7
15         reserved flag     0
31:16      src id            endpoint that sends this packet, below 1,024
47:32      dst id            endpoint that receives this packet, equal to LOCAL_ID
63:48      src incarnation   the packet sender's own incarnation, never 0
79:64      dst incarnation   the destination's incarnation as the packet sender knows it
111:80     MSN               message sequence number, counted by the message's sender
121:112    sender slot       outbound slot of the message at its sender
127:122    slot generation   generation of that slot
159:128    message length    1 to 1,048,576, in every type
191:160    offset            DATA payload offset, GRANT offset, RESEND range start, else 0
223:192    length            DATA payload bytes (0 for a PROBE), RESEND range bytes, else 0
231:224    code              ACK and BUSY codes below, else 0
234:232    priority field    GRANT: priority of the bytes it grants. PROBE: priority of the
                             message's unscheduled DATA. Else 0
239:235    reserved          sent as 0, ignored on receipt
247:240    attempt           DATA: the message's attempt number. BUSY NO_ROOM and BUSY WINDOW:
                             the attempt of the DATA header they refuse. RESEND UNSEEN and
                             RESEND LOST: the PROBE's attempt. Else 0
263:248    echo incarnation  ACK UNKNOWN with RECEIVER = 0: the dst incarnation of the GRANT or
                             RESEND it answers. Else 0
511:264    reserved          sent as 0, ignored on receipt
=========  ================  ==========================================================

Bits 127:112 together are the sender handle. Every packet a receiver sends
about a message echoes the message's MSN, sender handle and message length. Its
src incarnation is the receiver's own. Its dst incarnation is the src
incarnation of the packet it answers, or for a GRANT or RESEND started by the
receiver, the incarnation kept with the message.

Packet types and codes
~~~~~~~~~~~~~~~~~~~~~~

======  ====  ==========  ===================================================================
Type    Code  Sent by     Meaning
======  ====  ==========  ===================================================================
DATA    0     sender      payload at an offset, or a PROBE
GRANT   0     receiver    the sender may send up to the grant offset, at the grant priority
RESEND  0     receiver    send the range (offset, length) again
RESEND  1     receiver    UNSEEN: answer to a PROBE of an unseen MSN that is not in line
RESEND  2     receiver    LOST: answer to a PROBE in line of an unseen MSN
ACK     0     receiver    OK: the message was delivered
ACK     1     either      ABORTED: the side that sends the ACK gave the message up
ACK     2     either      UNKNOWN: the side holds no such message, or the dst incarnation
                          is not its own
BUSY    0     receiver    NO_ROOM: not accepted for lack of room, retry under the same MSN
BUSY    1     receiver    WINDOW: MSN at or past the window end, retry under the same MSN
BUSY    2     receiver    WAITING: accepted and waiting for grants (answer to a PROBE)
BUSY    3     sender      NOT_SENT: the RESEND range lies at or past the settled offset
======  ====  ==========  ===================================================================

The RECEIVER flag tells which end of the message sent the packet. It removes
the ambiguity of the two ACK codes that either side can send.

=================================================  ========
Packet                                             RECEIVER
=================================================  ========
DATA (with or without PROBE), BUSY NOT_SENT        0
ACK ABORTED or ACK UNKNOWN sent by the sender      0
GRANT, RESEND                                      1
ACK OK                                             1
ACK ABORTED or ACK UNKNOWN sent by the receiver    1
BUSY NO_ROOM, BUSY WINDOW, BUSY WAITING            1
=================================================  ========

Malformed headers
~~~~~~~~~~~~~~~~~

A malformed header is dropped and counted in MALFORMED[index]. The reasons are
checked in the order of the table, and only the first that applies is counted,
so exactly one counter increments for each malformed header. A malformed header
whose tuser payload byte count is nonzero still gets exactly one DROP verdict.

=====  ===========  ==================================================================================
Index  Reason       Condition
=====  ===========  ==================================================================================
0      VERSION      version is not 1
1      TYPE         type is not 1 to 5
2      ENDPOINT     src id 1,024 or more, dst id not LOCAL_ID, or src incarnation 0
3      MSG_LEN      message length 0 or over 1,048,576
8      FLAGS        reserved flag set, PROBE or RETRANSMIT on a type other than DATA, URGENT on a
                    type other than RESEND, PROBE and RETRANSMIT both set, or RECEIVER not as in the
                    RECEIVER table for the type and code. A code without a row there (ACK 3 or more,
                    BUSY 4 or more) is judged by CODE
9      CODE         DATA or GRANT with a code other than 0, RESEND above 2, ACK above 2, BUSY above 3
4      OFFSET       DATA whose offset is not a multiple of 4,096 or is not below the message length
5      PAYLOAD_LEN  DATA without PROBE whose length field is not min(4096, message length - offset),
                    or whose tuser payload bytes differ from the length field. PROBE with a nonzero
                    length field or tuser payload. Any other type with a nonzero tuser payload
6      GRANT        GRANT whose offset is 0, above the message length, or neither a multiple of 4,096
                    nor equal to the message length
7      RANGE        RESEND whose length is 0, whose offset is not a multiple of 4,096, whose end
                    (offset + length) passes the message length, or whose end is neither a multiple
                    of 4,096 nor the message length
=====  ===========  ==================================================================================

The checking order is VERSION, TYPE, ENDPOINT, MSG_LEN, FLAGS, CODE, OFFSET,
PAYLOAD_LEN, GRANT, RANGE. The index is the counter's position in the register
map, not its place in this order. A RECEIVER flag on an ACK ABORTED or ACK
UNKNOWN is valid either way, and the flag then selects the handling below.

Incarnations
------------

The INCARNATION register holds the block's own incarnation. Software writes a
new nonzero value after every reset and before it sets CTRL.ENABLE. Incarnations
compare in serial order: a is newer than b when (a - b) mod 2^16 lies in
[1, 2^15). The value 0 means unknown.

Receiver check
~~~~~~~~~~~~~~

Every well-formed header whose dst incarnation differs from the own
incarnation is counted in INC_MISMATCH and handled as follows.

=============================  ==================================================================
Header                         Action
=============================  ==================================================================
DATA, PROBE included           DROP verdict if it has payload, answer ACK UNKNOWN with RECEIVER = 1
GRANT or RESEND                answer ACK UNKNOWN with RECEIVER = 0
ACK or BUSY                    drop
=============================  ==================================================================

The receiver keeps one peer row per source endpoint, holding the peer's
incarnation, the window base, the word summaries and the hole time (see
Window). Only DATA headers and the sender's ACK ABORTED consult it for
incarnations. Such a header whose src incarnation is newer than the row's, or
that finds the row's incarnation at 0, resets the row to that incarnation, base
0, every MSN unseen and hole time now, and is then classified against the new
row. A DATA header whose src incarnation is older than the row's is dropped and
counted in STALE_INC, even when its lookup would hit a live slot. An ACK
ABORTED must reset the row too, because an abort
that overtakes the first DATA of a newer incarnation would otherwise be lost
when that DATA resets the row. An ACK ABORTED older than the row marks nothing
and is counted in STALE_INC, but its lookup still takes place (see below).

Sender rules
~~~~~~~~~~~~

The sender keeps, for each destination, the known incarnation (0 after reset)
and the next MSN. When a message is given its MSN, the known incarnation is
recorded in its slot. Every packet the sender sends about that message (DATA,
PROBE, retransmission, ACK ABORTED, BUSY NOT_SENT) carries the
recorded incarnation as dst incarnation, never a newer known one. A message
numbered under an old incarnation is thereby never accepted by the new one.

An ACK UNKNOWN with RECEIVER = 1 is handled only when its echo matches a live
slot (generation and MSN). Otherwise it is dropped and counted in
CTRL_DROPPED. For a match, with X the ACK's src incarnation and Y the
incarnation recorded in the slot:

1. If X is newer than the known incarnation, or the known incarnation is 0,
   the known incarnation becomes X and the destination's next MSN becomes 0.
2. If Y is 0 (first contact), the message starts again from offset 0 and takes
   a new MSN, under the known incarnation, when its first packet is next sent.
   Until then the slot holds no MSN, so a further ACK UNKNOWN about the old MSN
   is dropped and counted in CTRL_DROPPED.
3. Otherwise, if X is newer than Y, the message ends with TX completion
   PEER_RESET, because the old receiver may have delivered it.
4. Otherwise the ACK answers a packet sent before the current MSN was assigned.
   It is dropped and counted in CTRL_DROPPED.

An ACK UNKNOWN with RECEIVER = 0 answers a GRANT or RESEND that its receiver
cannot place, either because the handle is unknown or stale or because the
GRANT or RESEND was addressed to an earlier incarnation of the sender. It
carries in its echo incarnation field the dst incarnation of the packet it
answers, and its dst incarnation is the src incarnation of that GRANT or RESEND.
The message's receiver looks it up with that incarnation rather than
with the ACK's src incarnation, so a restarted sender's answer about its old
message never aborts a new message that took the same MSN.

Exactly-once delivery
---------------------

Window
~~~~~~

The window of a peer covers 2,048 MSNs from its base, which is always a
multiple of 64. The window is kept as 32 words of 64 seen bits, and MSN m
falls in word m[10:6] at bit m[5:0]. The peer row holds the incarnation, the
base word number (MSN[31:6] of the base), the hole time, a past bit and two
summary bits for each word: full (every MSN of the word is seen) and current
(the word holds bits of the present window). The seen bits sit in a separate table of 64-bit
words addressed by the src id and m[10:6]. A word whose current bit is 0 reads
as all zero, so a word that re-enters the window needs no clearing. A header
reads and writes at most one peer row and one seen word.

MSNs compare in 32-bit serial order. With d = m - base, an MSN with d of 2^31
or more lies behind the base and is seen. An MSN with d below 2,048 is in the
window and is seen when its word is full or its bit is set. An MSN with d of
2,048 or more is past the window end.

An MSN is marked seen when the receiver accepts its message (a single-packet
message is delivered, a multi-packet message gets a slot), and when the
sender's ACK ABORTED arrives for it, in the table or not, as long as the MSN
lies in the window. A refused MSN (BUSY NO_ROOM or BUSY WINDOW) stays unseen,
and its sender retries the same message under the same MSN and generation
after its backoff. Marking sets the bit and the word's current bit, and sets
full when the word becomes all ones. When the base word becomes full, the base
advances over every consecutive full word, 32 words (2,048 MSNs) when all are
full, and each word it leaves gets full and current cleared.

The hole time measures how long the oldest unseen MSNs have been silent. It is
set to now when a DATA header, PROBE or ACK ABORTED about an unseen MSN of the
base word arrives, and when the first header about an MSN past the base word
arrives while the past bit is 0, which then sets the past bit. Moving the base
clears the past bit. Because a sender numbers its messages in order when it
first sends them, a header past the base word shows that every MSN of the base
word has been sent, so the hole clock never runs for an MSN that is not yet in
use. Headers about seen MSNs leave the hole time alone, so a live message whose
MSN is seen cannot hold a dead hole.

A single-packet DATA header (offset 0 and message length at most 4,096) never
takes a slot and skips the lookup. A multi-packet DATA header is looked up
first, and a hit goes to the inbound state. A miss, and every single-packet
DATA header, is classified by the window.

=================================  ==============================================================
MSN against the window             Action
=================================  ==============================================================
in window, unseen, not a PROBE     single-packet: STORE_END verdict, RX completion OK, ACK OK,
                                   mark seen, or with no room for the completion a DROP verdict,
                                   DATA_DROPPED, no answer, and the MSN stays unseen (the header
                                   still counts for the hole time). Multi-packet: allocate a slot,
                                   mark seen, and pass
                                   the header to the inbound state as a new message. No room:
                                   BUSY NO_ROOM and a DROP verdict
in window, unseen, a PROBE         nothing stored or marked. Answer with the PROBE's attempt and
                                   the range [0, min(message length, 4,096)): RESEND LOST if the
                                   PROBE is in line, else RESEND UNSEEN, whatever the drain
                                   evidence reads
seen, or behind the base           drop (DROP verdict if it has payload) and answer ACK OK, a
                                   PROBE as well
at or past base + 2048             if the past bit is set and now - hole time >= HOLE_TIMEOUT,
                                   mark the whole base word seen, advance the base and classify
                                   once more, and if the MSN is still out, as below. Otherwise
                                   drop and answer BUSY WINDOW
=================================  ==============================================================

A PROBE at priority 7 can overtake its message's unscheduled packets, which may
still be queued at the receiver's downlink or held upstream of it, where no
drain evidence reaches. A PROBE is in line when its wire priority equals its
priority field, the priority of the message's unscheduled DATA. It travels in
the level of those packets, and because the fabric keeps the order within one
level up to its jitter, it arrives after every one of them that was sent
before it. An unseen MSN at its arrival shows that all of those were lost,
while a PROBE that is not in line may have overtaken them. The answer tells
the sender which of the two it met, and the sender acts on it (outbound
message life cycle). The first packet of the message that arrives allocates
its slot, and the resend passes ask for whatever is missing.

Any in-window unseen packet of a multi-packet message allocates, not only
offset 0. The lookup entry holds the full MSN and the src incarnation, and a
hit needs the key, the MSN and the incarnation to be equal.

A word is skipped only when each of its unseen MSNs has been in use and
silent for HOLE_TIMEOUT, and the timer order below makes sure that the sender
of each such message has ended it by then. An MSN behind the word-aligned base
is answered as seen.

A 32-bit MSN wraps after 2^32 messages of one ordered pair. At one 256-byte
message every 5.12 ns this takes 22 s, far beyond the longest message life,
which the timers below bound to well under a second.

Other headers about inbound messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================  ===============================================================
Header (RECEIVER = 0)             Action
================================  ===============================================================
ACK ABORTED                       lookup whatever the incarnation, a hit is a peer abort for the
                                  inbound state. The incarnation rule of the peer row applies to
                                  the marking only, and the MSN is marked seen, hit or miss, if
                                  the row's incarnation is then the ACK's and it lies in the
                                  window. Past the window
                                  end the hole rule applies as for DATA, and an ACK ABORTED still
                                  past the end is dropped and counted in CTRL_DROPPED
ACK UNKNOWN (answer to a GRANT    lookup with the echo incarnation in place of the src
or RESEND)                        incarnation, a hit aborts the message as PEER_ABORTED. A miss
                                  is dropped
BUSY NOT_SENT                     lookup, a hit counts as progress for the resend timer. If the
                                  range ends past min(message length, UNSCHED_BYTES), the hit is
                                  also answered with a GRANT repeating the grant offset, because
                                  the sender may have lost the GRANT. A miss is dropped
================================  ===============================================================

Tombstones
~~~~~~~~~~

A BUSY NOT_SENT is progress, so without the repeated GRANT a lost GRANT would
leave the message blocked at the sender while the receiver asks for the same
range again and again, with neither side ever giving up.

A message that the receiver aborts itself (resend rounds run out) keeps its
slot and lookup entry as a tombstone for TOMBSTONE ticks. A DATA header or
PROBE that hits a tombstone gets a DROP verdict if it has payload and is
answered ACK ABORTED with RECEIVER = 1. An ACK ABORTED, ACK UNKNOWN or BUSY
NOT_SENT that hits a tombstone is dropped. When the tombstone timer expires the
lookup entry is deleted and the slot freed. The MSN stays seen, so a later
header for it is answered ACK OK. The timer ordering below makes sure that the
sender has ended the message by then.

Lookup
------

The lookup key is {src id[9:0], MSN[9:0]}, 20 bits. The table has two banks of
512 buckets, each bucket two ways, and a 16-entry overflow CAM. An entry holds
a valid bit, the key, the full MSN, the src incarnation and the inbound slot.
An insert goes to bank 0 if its bucket has a free way, else to bank 1, else to
the CAM. With all three full the message is refused with BUSY NO_ROOM.

=====  ===================  ===============================================================================
Bank   Bucket index         Hash of the key, s = src id[9:0], m = MSN[9:0]
=====  ===================  ===============================================================================
0      h0(k), 9 bits        m[8:0] ^ rotl(rev(s[8:0]), 1) ^ rotl(rev(s[8:0]), 5) ^ {s[9], m[9], 7'b0}
1      h1(k), 9 bits        rev(m[8:0]) ^ rotl(s[8:0], 2) ^ rotl(s[8:0], 6) ^ {4'b0, m[9], 3'b0, s[9]}
=====  ===================  ===============================================================================

Here rev(x) is x with its nine bits in reverse order and rotl(x, n) is x
rotated left by n bits, so each index bit is the XOR of at most four key bits.
Bank 0 spreads consecutive src ids over the index bits that low MSNs leave
free, and bank 1 does the same for ids that step by a power of two. Exactly 8
keys share any pair of buckets. With MSNs from 0, peers numbered consecutively
from 0 or from 100, or from 0 at a power-of-two stride, all find a way in the
banks as 16 peers x 64 MSNs, 32 x 32 or 64 x 16. An entry's location is 12
bits: {cam, bank, way, index}, with the CAM entry number in the index field
for a CAM entry. The inbound state keeps the location with the slot and hands
it back when the slot is released.

Inbound message life cycle
--------------------------

A slot is allocated from a free list of 1,024. Allocation is refused (BUSY
NO_ROOM) when the free list is empty, when the number of live slots has
reached INBOUND_LIMIT, or when both buckets and the CAM are full. The inbound
row of a slot holds the src id, src incarnation, MSN, sender handle, message
length, lookup location, received bytes, grant offset, state (ACTIVE or
TOMBSTONE) and the timer counts. The grant offset starts at
min(message length, UNSCHED_BYTES) and only the grant scheduler raises it. Each
slot also has a 256-bit bitmap.

==========================  ============================================================================
Event                       Action
==========================  ============================================================================
DATA                        the sender handle is updated from the header. A packet whose bit is set,
                            or whose offset is at or past max(grant offset, min(length,
                            UNSCHED_BYTES)), gets a DROP verdict and is counted in DATA_DROPPED.
                            Otherwise the bit is set, the bytes are added and the verdict is STORE
last missing packet         END verdict (status OK, length = message length), RX completion OK,
                            ACK OK, then release
PROBE                       one answer: a GRANT repeating the grant offset if it exceeds min(length,
                            UNSCHED_BYTES), else BUSY WAITING. A PROBE never gets a RESEND
grant decision              grant offset written, GRANT sent at the decided priority
resend timer                one RESEND a pass, of the next missing range below the credit (see below),
                            while the message's priority level is drained, else the pass is deferred.
                            A pass deferred for too long is forced (see below)
resend rounds run out       END verdict TIMEOUT, RX completion TIMEOUT, ACK ABORTED (RECEIVER = 1),
                            state TOMBSTONE
peer abort                  END verdict PEER_ABORTED, RX completion PEER_ABORTED, release. No answer
DATA after a peer abort     DROP verdict if it has payload, answer ACK OK, as the window answers once
                            the slot is released (the MSN is seen). The same holds from the end of a
                            tombstone until its release
tombstone timer             release
==========================  ============================================================================

An operation that would end its message while the inbound state has no room
for its RX completion (the completion ring is full) is handled as if its header
had been lost, so the receive input never waits on the ring. The last missing
packet gets a DROP verdict, is not recorded and is counted in DATA_DROPPED, but
it counts as progress, so the message waits for a later pass to ask for it
again. A peer abort is dropped and counted in CTRL_DROPPED. Timer expiries are
admitted without room for a RESEND, an END record, a completion or an event to
the grant scheduler, and an expiry that would need one of them without room is
tried again 4 ticks later, with no RESEND sent and no round counted, so that the
inbound state takes every expiry whatever the outputs hold.

A release deletes the lookup entry at the kept location and only then returns
the slot to the free list, so a lookup never hits an entry whose slot is being
reused. A release takes effect shortly after the message's last packet, or
later while an output back-pressures, and a new message that needs the slot
before then may be refused BUSY NO_ROOM. The STORE verdict of every packet
precedes its message's END verdict
on ``m_axis_rx_desc``. Any header from the sender about the message, BUSY
NOT_SENT included, counts as progress and restarts the resend rounds. DATA and
BUSY NOT_SENT also restart the time to the next RESEND pass. A PROBE does not,
because the sender probes more often than the timer runs.

A resend pass asks for exactly one range: the first missing packet at or after
the end of the range that the previous pass asked for, extended over the
following missing packets up to the next received packet or the credit, or,
if there is none, the first such range from offset 0. A repeated GRANT (for a
PROBE or a BUSY NOT_SENT) carries the grant offset and the last decided grant
priority, 0 before any decision. The order between such a repeat and a grant
decision in flight for the same message is free: the repeat may carry the
offset from before the decision, and the decision's own GRANT follows.

A RESEND names only ranges that can no longer be in flight. Ranges are asked
for only by the resend timer, whose pass runs after RESEND_TIMEOUT without DATA
or BUSY NOT_SENT about the message. RESEND_TIMEOUT must exceed the longest time
a granted packet can queue at the receiver's downlink, because a hole below a
received packet is often a packet that was overtaken. Packets of a message
overtake each other when its grant priority rises, or when higher-priority
traffic delays one packet and not the next. With eight messages granted one
GRANT_WINDOW each, at most 8 x 96 KiB (15.7 us at 400 Gb/s) of granted data can
be queued ahead of a packet, and the default of 100 ticks (20.1 us) also covers
a 2 us round trip.

That bound holds only for a level that is being served. At full load,
unscheduled packets of new messages sit at higher priorities and can hold
granted packets back for longer than any timeout, and a level that is served
only part of the time holds its backlog longer too. A pass therefore also
needs drain evidence. A downlink with strict priority serves a packet at
priority q only while every level above q is empty, so a DATA header that
arrives at priority q shows that every level above q was empty at that moment.
An arrival at level p itself shows nothing about older packets of level p.
The block keeps, for each priority p, the tick of the last DATA header (not a
PROBE) that arrived at a priority below p, and the tick of the last DATA header
at all. Level p is drained when a DATA header below p arrived within the last 4
ticks (0.8 us), or when no DATA header at all arrived within the last 4 ticks,
because an idle downlink holds nothing. Level 0 is therefore drained only by
an idle downlink. Every cycle in which ``s_axis_rx_hdr_tready`` is low, whatever
``s_axis_rx_hdr_tvalid`` is, counts as a DATA arrival for the idle test (not
for the levels), because the receive neighbor drops what arrives while the
input is stalled, and a stalled input must not read as an idle downlink.

The inbound row keeps the lowest priority at which the message's DATA arrived
or its bytes were granted, and a pass issues its RESEND only while that level
is drained. The lowest level matters, not the latest, because packets granted
at a lower priority are overtaken by later ones once the message's grant
priority rises. Otherwise the pass is tried again after 4 ticks, with no
RESEND and no round counted toward RESEND_ROUNDS. A pass whose rounds have run
out is deferred in the same way.

A deferral is bounded, because level 0 is drained only by an idle downlink and
a level can be served without ever being drained. The row keeps the tick of a
pass's first deferral. DATA and BUSY NOT_SENT about the message end the
deferral, as they restart the time to the next pass, and so does an issued
pass. A try whose unsigned 16-bit age since the first deferral is at least
min(2 x RESEND_TIMEOUT, 32,768) ticks is forced. A forced pass asks for one
packet only, the first packet of the range the pass would ask for, sets URGENT
so that the sender retransmits it at priority 7 past any backlog, and counts a
round. A forced try of a pass whose rounds have run out aborts the message as
an issued pass would. With nothing dropped, a level whose backlog lasts longer
than 3 x RESEND_TIMEOUT (60 us) can thus cost one packet a message every
60 us. Every
DATA header counts for the row's priority, duplicates and retransmissions
included, and PROBEs do not. The drain monitor counts every accepted header
with version 1 and type DATA whose PROBE flag is clear, and an arrival counts
while now minus its tick is below 4, and never again, whatever the wrap of the
16-bit tick. The vector reads every level drained at reset. The input is not
ready during the init sequence and while CTRL.ENABLE is clear, so no level is
drained from a few cycles after reset until 4 ticks after the input is first
ready, and every level is then drained before any DATA has arrived.

Outbound message life cycle
---------------------------

A command carries a host address, a length of 1 to 1,048,576 bytes, a dst id
below 1,024 and a cookie. The host interface checks each command. A bad one is
not executed, is counted in BAD_COMMAND, sets ERROR.BAD_COMMAND and gets a TX
completion with status BAD_COMMAND and its cookie.

The MSN is assigned from the destination's counter (post-increment) when the
packet at offset 0 is first sent, and the known incarnation is recorded with
it. Messages leave in sender SRPT order, with key length - sent offset - 1 and
ties to the older command, so offset-0 packets to one destination leave in MSN
order. The credit is max(min(length, UNSCHED_BYTES), grant offset). A message
sends while its sent offset is below its credit, then waits for a GRANT, or for
the ACK once everything is sent.

The transmit scheduler keeps one current message, and every other sendable
message waits in the transmit heap. A message that becomes sendable and is
smaller than the current one is sent before the current message's next packet.
If the current message is waiting for the result of its last send, the smaller
message goes into the heap, and the current message goes back into the heap
before its next packet, so it resumes only after every smaller message in the
heap has left. Up to three messages are taken from the heap ahead of time, so
that single-packet messages cost one heap operation each. A message taken
before another one entered the heap may be larger than that one. Such a
message, and one that preempts it, goes back into the heap as the current
message before its next packet, after the other messages taken ahead of time,
so that the heap returns the smallest of all. It first sends one packet if
that packet is its last, or if the heap returned it straight into the current
place, so that sending never waits on later arrivals. A message counts as
sendable from the cycle the transmit scheduler takes it in until it has sent
what its credit allows. While it is sendable, every message whose key is
larger when it sends (ties to the older command) sends at most one packet.
Command intake waits while the transmit heap holds
2^LEVELS - 65 messages or more (its places less a margin of 64). In bln_rdt
that is 1,983 messages, more than the 1,024 outbound slots, so intake there
waits only for a free slot.

Control from peers (RECEIVER = 1) is checked against the slot's generation,
the low 8 MSN bits kept in flops and the slot's liveness. A GRANT or RESEND
that fails the check is answered ACK UNKNOWN with RECEIVER = 0. Anything else
that fails it is dropped and counted in CTRL_DROPPED.

==================  ================================================================================
Control             Action
==================  ================================================================================
ACK OK              TX completion OK, slot freed
ACK ABORTED         TX completion PEER_ABORTED, slot freed
ACK UNKNOWN         sender rules of the incarnation section
BUSY NO_ROOM or     taken only if its attempt equals the slot's attempt and the message is sending,
WINDOW              else dropped and counted in CTRL_DROPPED. A refusal taken stops sending and
                    increments the attempt. After BACKOFF ticks the message starts again from
                    offset 0 with the same MSN and generation. The BUSY_LIMIT-th NO_ROOM refusal
                    taken puts the message in the final state (below). WINDOW refusals never end
                    a message
BUSY WAITING        an answer to a probe, nothing else
GRANT               grant offset := max(grant offset, offset). Scheduled packets carry the grant
                    priority of the GRANT that last raised the grant offset, so a GRANT that raises
                    nothing changes no priority. A blocked message sends again
RESEND              the part below the settled offset goes to the resend queue and is sent again
                    with RETRANSMIT, ahead of new data, at priority 7 if the RESEND carries URGENT.
                    The part at or past the settled offset is answered BUSY NOT_SENT with that
                    range echoed
RESEND UNSEEN       nothing is sent again. If its attempt equals the slot's attempt and the message is
                    sending (neither backing off nor in the final state), it sets the slot's in-line
                    bit (below)
RESEND LOST         if its attempt equals the slot's attempt and the message is sending, served as a
                    RESEND, which sends packet 0 again, and the attempt advances. Otherwise nothing
                    is sent
==================  ================================================================================

A RESEND is served only below the settled offset, so that packets first sent
less than the send guard ago, which may still be on their way, are not sent
twice. Time is cut into epochs of 32 ticks (bits 15:5 of now). The send-state
row keeps the epoch of the last first send and the sent offset, in packets, at
the end of each of the two epochs before it. In epoch e the settled offset is
the sent offset at the end of epoch e - 2, so every byte below it was first sent
at least 32 ticks ago, and every byte first sent 64 ticks ago or more is below
it. Packet 0 counts as settled once it is sent, so the answer to a PROBE of a
lost message always gets it. A restart of the attempt clears the history with
the sent offset, and a wrap of the epoch after 65,536 ticks can only lower the
settled offset. A packet that waits in the transmit path (behind DATA_GAP,
header backpressure or the payload fetch) for longer than the guard's margin
counts as settled and can still be sent twice.

Each slot keeps an in-line bit. The next PROBE on the timer after a RESEND
UNSEEN has set it goes out in line if packet 0 of the attempt has been sent,
and clears the bit. Every send of packet 0 as new data (the first one, and the
first of every restart) and every RESEND LOST that is served clear it too, so
a PROBE in line leaves at least PROBE_TIMEOUT after packet 0 of its attempt.
A PROBE on the timer is otherwise at priority 7, and it is in line only for a
message whose unscheduled DATA travels at priority 7. A lost packet 0 is
thus sent again about 2 x PROBE_TIMEOUT plus two fabric round trips plus the
backlog of its level after it left (10 us and the backlog at the defaults with
a 2 us round trip), or PROBE_TIMEOUT plus a round trip for a message at
priority 7, and nothing is sent again with nothing lost, however long the
level holds the packets. The rest of a message whose unscheduled packets were
all lost is asked for by the resend passes once packet 0 has allocated its
slot. The attempt that advances with a served RESEND LOST turns the answers
of other PROBEs in line still on their way into answers of an earlier
attempt, so one loss sends packet 0 again once. A PROBE in line leaves the
block ahead of DATA, so a packet 0 that waits in the block's transmit path
for longer than PROBE_TIMEOUT can be passed by it and be sent twice.

The attempt number of a slot starts at 0 and counts the refusals the message
has taken and the RESEND LOST answers it served, wrapping from 255 to 1, so
that 0 belongs only to a message that had neither and can never match a
RESEND that a receiver starts itself, which carries attempt 0. Every DATA header and PROBE carries it, and a refusal
echoes the attempt of the header it refuses. A refusal of an earlier attempt,
overtaken by the restarted one, therefore never stops the restarted attempt
and never counts twice.

A BUSY WINDOW means that the receiver's window is held by a hole, which the
hole rule skips within HOLE_TIMEOUT. Counting it toward BUSY_LIMIT would end
messages whose ACK ABORTED then falls past the window end, where it cannot be
marked. The sender sends an ACK ABORTED for an MSN past the receiver's window
only at its give-up, PROBE_LIMIT x PROBE_TIMEOUT after its last answer or the
end of its last backoff.

Every freed slot takes the next generation. Each slot keeps an answer tick,
set to now when the MSN is assigned and whenever the slot takes an answer: a
GRANT, RESEND or BUSY WAITING that passes the slot check, a refusal that is
taken, or an ACK UNKNOWN acted on by sender rule 1 or 2. A refusal that is taken
sets it to the backoff deadline (the tick of the refusal plus BACKOFF) instead,
and so does any other answer taken while a backoff runs and before its deadline
is reached. Refusals not taken, dropped ACK UNKNOWNs and control that fails the
check leave it alone, because they tell nothing of the receiver's hole. The
probe timer runs for every message that holds an MSN, whatever its send state.
It is armed for PROBE_TIMEOUT when the MSN is assigned, at every expiry, at the
end of every backoff and whenever the answer tick is set outside a backoff, and
packets sent do not restart it. At an expiry the message ends with TX
completion TIMEOUT and sends ACK ABORTED (RECEIVER = 0) if PROBE_LIMIT x
PROBE_TIMEOUT ticks or more have passed since its answer tick (unsigned 16-bit
difference), and sends a PROBE otherwise, whatever it sent meanwhile. The
give-up is thus measured from the last answer or the nominal end of the last
backoff, whichever is later, at an absolute deadline, so a message whose
packets are spaced by sender SRPT, or an expiry made late by the timer wheel,
cannot outlive the receiver's HOLE_TIMEOUT, and a backoff never counts toward
the give-up. While a refusal's backoff runs, the backoff timer takes the place
of the probe timer, so no give-up is checked while the answer tick lies ahead of
now. The product PROBE_LIMIT x PROBE_TIMEOUT is kept in a flop, takes effect at
most 11 cycles after either register is written, and saturates at 32,768
ticks, so that an age checked at least every 2^15 ticks cannot wrap past it.

Time for which the block itself holds an answer never counts toward the
give-up. An answer counts from the tick at which it was taken at
``s_axis_rx_hdr``, and sets the answer tick to that tick unless the answer tick
is already later. A GRANT, RESEND or BUSY WAITING that reaches the outbound
live lane PROBE_LIMIT x PROBE_TIMEOUT ticks or more after it was taken is
dropped and counted in CTRL_DROPPED, because the receiver may have ended the
message meanwhile. The give-up is judged at the tick at which the oldest header
still held in the receive path was taken, or at now if none is held or that
header was taken two ticks or more before now. The receive path runs from the
input to the admission of a control word into the outbound live lane, so an
answer taken shortly before the give-up is due lands first. A probe expiry whose
give-up is held back only by such headers sends a PROBE as any other expiry
does.

A DATA packet, retransmission or PROBE of the message counts as held when a
probe expiry finds it still waiting to leave the header or descriptor output
and it was already waiting at the message's previous probe expiry. A probe
expiry that finds a held packet sends no PROBE and arms the probe timer again.
When the give-up is due at a probe expiry that finds a held packet, or whose
previous probe expiry found one, the message is not given up. The answer tick
is moved on by PROBE_LIMIT x PROBE_TIMEOUT instead, and the probe timer is
armed again. This deferral is granted once, and another one needs an answer
that sets the answer tick in between. A packet that has waited for less than
one probe interval holds nothing back, so a message that keeps sending is still
ended from its last answer.

Every message has a limit, its answer tick plus 2 x PROBE_LIMIT x
PROBE_TIMEOUT, or plus PROBE_LIMIT x PROBE_TIMEOUT once the deferral has been
granted, with the span saturated at 32,768 ticks. A probe expiry at or past the
limit gives the message up, held packets or not, and one that the receive path
holds back sends no PROBE once now is past the limit and is armed again for the
next tick. A GRANT, RESEND, BUSY WAITING, refusal, or ACK UNKNOWN that would
restart the message, taken at or past the limit, is dropped and counted in
CTRL_DROPPED, and no DATA or retransmission of the message is sent once now is
past the limit. An ACK OK, ACK ABORTED or ACK UNKNOWN that ends the message acts
until the give-up. While a backoff runs the limit does not apply, as the
give-up does not.

No expiry waits on an output. The live lane admits an expiry without room for
its completion, its PROBE or its ACK ABORTED. A PROBE without room is not sent,
as if it had been lost, and an end without room keeps the slot ended (below).
The inbound state admits its expiries in the same way (inbound message life
cycle), so both owners take every expiry whatever the outputs hold, and the
timer wheel's lateness bound applies to every give-up.

A message whose answers are all lost is given up PROBE_LIMIT x PROBE_TIMEOUT +
PROBE_TIMEOUT ticks and the timer wheel's lateness after its last answer or the
end of its last backoff (226 ticks with the defaults), or PROBE_LIMIT x
PROBE_TIMEOUT later after a deferral (346 ticks), plus up to two ticks of the
receive-path judge. The timer order below counts that worst case. The TX
completion can come later, once the command's descriptors have left (interface,
TX header and descriptor) and the completion queue has room.

A message that ends while the table's completion queue is full does not wait
for it. Its slot is kept in an ended state, with the completion status in the
send-state row and, for OK and PEER_ABORTED, the ACK's src incarnation in place
of the recorded one. A give-up whose ACK ABORTED finds the control request
queue full keeps the slot ended in the same way, with the ACK ABORTED owed. An
ended slot fails the slot check for every operation, so it sends nothing else
and takes no answer. Its probe timer runs on with PROBE_TIMEOUT. An expiry that
finds room sends the owed ACK ABORTED and queues the completion, and the slot
is freed once it owes neither. The live lane therefore never waits on the
completion ring, and at most 1,024 completions wait this way.

The BUSY_LIMIT-th NO_ROOM refusal taken stops sending and puts the message in
the final state, in which it sends no DATA. After BACKOFF it sends a PROBE,
which carries the incremented attempt, and the probe timer then runs as
above. In the final state:

* ACK OK, ACK ABORTED and ACK UNKNOWN act as in every state.
* A RESEND UNSEEN or RESEND LOST whose attempt equals the slot's attempt is
  the answer to the final PROBE for an unseen MSN. The message ends with TX
  completion NO_ROOM and sends
  ACK ABORTED (RECEIVER = 0), which marks the MSN seen.
* A GRANT or BUSY WAITING that passes the slot check shows that the receiver
  holds the message, because a copy of one of its packets allocated a slot. The
  message leaves the final state and starts again from offset 0 as after a
  backoff. Its refusal count stays at BUSY_LIMIT, so a later NO_ROOM taken
  returns it to the final state.
* A RESEND is answered BUSY NOT_SENT for its whole range, because the sent
  offset is 0 in the final state. A RESEND UNSEEN or RESEND LOST of another
  attempt sends nothing.
* A refusal taken in the final state backs off and is followed by one more
  PROBE. Refusals of an earlier attempt are not taken, as in every state.
* A GRANT or BUSY WAITING taken during the final backoff ends the final state,
  and the message starts again from offset 0 when that backoff ends.
* A WINDOW refusal never puts a message in the final state, even when its
  NO_ROOM count stands at BUSY_LIMIT after it left the final state.

Without the final PROBE, a duplicated packet 0 whose one copy is refused and
whose other copy completes the message would end it NO_ROOM after the receiver
delivered it. The rule assumes that a copy made by the fabric arrives within
BACKOFF of its original.

A TX completion carries kind TX, status, cookie, MSN, peer id, message length
and the incarnation recorded with the MSN. For OK and PEER_ABORTED it carries
the src incarnation of the ACK, which a receiver that keeps the rules sends
only as the recorded one.

Grants and priorities
---------------------

A message longer than UNSCHED_BYTES is scheduled. The grant scheduler grants
only the eight scheduled messages with the fewest remaining bytes, its active
set. Remaining bytes are the message length minus its grant offset, ties to
the older message. A message leaves the active set when it is fully granted,
completes or is aborted, and the waiting message with the fewest remaining
bytes takes its place.

A message's grant offset is decided when it enters the active set and at every
DATA header other than a PROBE that it receives while active. The grant window
is max(GRANT_WINDOW, 4,096) and the step is min(GRANT_QUANTUM, the grant window
rounded down to a multiple of 4,096). The target is the message length if the
received bytes plus the grant window reach it, else the received bytes plus the
grant window rounded down to a multiple of 4,096. The grant offset is raised to
the target when the target exceeds it and either equals the length or is at
least the grant offset plus the step. Once every granted byte has arrived the
target lies at least one packet past the grant offset, so every register value
grants each message to its end. A GRANT carries the priority of its message's
rank once its offset is raised.

Control packets (GRANT, RESEND, ACK, BUSY) and PROBEs are sent at priority 7,
and so are retransmissions asked for by an URGENT RESEND. A PROBE in line is
sent at the priority of its message's unscheduled DATA instead.
Unscheduled DATA of a message of length L is sent at
7 - #{i in 0 .. 6 - PRIO_SPLIT : L > CUTOFF[i]}, and never below PRIO_SPLIT.
Scheduled DATA carries the grant priority of the GRANT that last raised the
grant offset. The
receiver gives the message of rank r in its active set (rank 0 has the fewest
remaining bytes) the grant priority max(0, PRIO_SPLIT - 1 - r).
The transmit arbiter serves control packets first, then retransmissions, then
new data. At most DATA_GAP control or retransmit headers are sent in a row
while new data waits with room in the descriptor queue. New data that waits for
that room holds back no control header.

Flow control and errors
-----------------------

Every internal queue back-pressures and nothing is dropped inside the block
except as listed here. The receive neighbor drops packets while
``s_axis_rx_hdr`` is not ready, and the protocol recovers them.

===================================================  ================================================
Condition                                            Response
===================================================  ================================================
malformed header                                     drop, count by reason, DROP verdict for payload
no free slot, INBOUND_LIMIT reached, lookup full     BUSY NO_ROOM, MSN stays unseen
MSN at or past the window end, hole not expired      BUSY WINDOW, MSN stays unseen
duplicate of a delivered or given-up message         ACK OK
header for a tombstone                               ACK ABORTED
dst incarnation not the own one                      ACK UNKNOWN or drop, see incarnations
src incarnation older than the peer row's            drop, STALE_INC
DATA past the credit, or a packet already received   DROP verdict, DATA_DROPPED
control with an unknown or stale sender handle       GRANT, RESEND: ACK UNKNOWN. Others: drop,
                                                     CTRL_DROPPED
ACK ABORTED from the sender                          RX completion PEER_ABORTED, slot freed
bad command                                          TX completion BAD_COMMAND, counted
no room for an RX completion (completion ring full)  single-packet DATA that would be stored, last
                                                     missing packet: DROP verdict, not recorded,
                                                     DATA_DROPPED. Peer abort: drop, CTRL_DROPPED.
                                                     Resend rounds run out: tried again after 4
                                                     ticks
no room for a TX completion (completion ring full)   the outbound slot is kept ended until there is
                                                     room
no room for the PROBE of an outbound expiry          the PROBE is not sent
no room for the ACK ABORTED of a give-up             the slot is kept ended until the ACK ABORTED
                                                     is sent
no room for the RESEND or END of an inbound expiry   the pass or abort is tried again after 4 ticks
TX completion whose command still has a DATA packet  the completion waits. One waiting completion is
or retransmission in the transmit path               parked and later ones pass it, a second waits
                                                     at the head of the completion queue
===================================================  ================================================

Timers
------

The timebase ``now`` counts ticks of TICK_CYCLES cycles. With the default of
107 cycles a tick is 200.7 ns. Timers compare 16-bit tick values in serial
order. The timer registers hold 15 bits, so every timeout is below 2^15 ticks.
A hole time can never lie ahead of now, so a hole whose age has bit 15 set
(a peer silent for 2^15 ticks or more) counts as expired.

==============  ========  ========  ==============================================================
Register        Default   Time      Use
==============  ========  ========  ==============================================================
RESEND_TIMEOUT  100       20.1 us   receiver, silence of an incomplete message before a RESEND pass
RESEND_ROUNDS   8         181 us    receiver, RESENDs without progress. The pass after the last
                                    one aborts the message
PROBE_TIMEOUT   15        3.01 us   sender, time from the answer tick, or the last PROBE, to a PROBE
PROBE_LIMIT     8         24.1 us   sender, PROBE_LIMIT x PROBE_TIMEOUT without an answer before
                                    TX TIMEOUT
BACKOFF         10        2.01 us   sender, wait after a refusal
BUSY_LIMIT      16                  sender, NO_ROOM refusals before the final PROBE
TOMBSTONE       368       73.9 us   receiver, life of a tombstone
HOLE_TIMEOUT    384       77.1 us   receiver, silence about the base before it may be skipped
==============  ========  ========  ==============================================================

The defaults keep the following order. Software that changes the timer
registers must keep it as well.

=================================================  ======================  =======================
Rule                                               Default                 Reason
=================================================  ======================  =======================
PROBE_TIMEOUT + fabric round trip below the time   3.01 + 2 us < 10.5 us   one lost message does
2,048 messages of 256 bytes take at line rate                              not push later MSNs
                                                                           out of the window
BACKOFF, twice the give-up time PROBE_LIMIT x      10 + 2 x 120 + 15 +     the base is skipped
PROBE_TIMEOUT (once for a deferral by held         91 + 2 + 10 < 384       only after the sender
packets), one PROBE_TIMEOUT, the timer wheel's     ticks                   ended the message
lateness of 91 ticks, two ticks of the
receive-path judge and a fabric round trip,
below HOLE_TIMEOUT
the same sum without BACKOFF below TOMBSTONE       358 < 368 ticks         a tombstone outlives
                                                                           the sender's interest
the whole sum below RESEND_TIMEOUT + TOMBSTONE     368 < 468 ticks         a message refused,
                                                                           then held and aborted,
                                                                           is not answered ACK OK
give-up time at least 91 ticks                     120 >= 91 ticks         a late end of backoff
                                                                           does not move the
                                                                           give-up
RESEND_TIMEOUT above eight grant windows at line   15.7 + 2 us < 20.1 us   a RESEND never asks
rate plus a fabric round trip                                              for a queued packet
fabric round trip plus 7 ticks within the send     10 + 7 <= 32 ticks      a RESEND never meets a
guard of 32 ticks (TICK_CYCLES of 43 or more at                            packet still on its way
2 us)
RESEND_TIMEOUT at least twice the send guard       64 <= 100 ticks         the guard holds back a
                                                                           lost packet for one
                                                                           pass at most
=================================================  ======================  =======================

Both rows of the send guard bound cost, not correctness. Below them a packet
can be sent twice, or a lost packet can be answered NOT_SENT by up to
ceil(64 / (RESEND_TIMEOUT + 10)) passes, none of which counts a resend round.

The round trip is taken as 2 us (10 ticks). A fabric whose one-way delay can
exceed that needs larger HOLE_TIMEOUT and TOMBSTONE values.

Every deadline armed in the timer wheel must lie less than 2^15 ticks ahead of
now, and the arm port's assertion refuses one that does not. The wheel takes
at least one visit step in every 3 cycles whatever the arm load, and each
visited bucket costs at most 6 more cycles, so an expiry is emitted at most
3E + 6B + 4 cycles after its deadline, where E is the number of entries visited
up to and including it and B the number of buckets. With 2,048 links in 256
buckets that is 7,684 cycles (72 ticks), provided the owner takes each expiry
when offered and every deadline is armed less than 256 ticks ahead. While an
expiry waits for the outbound live lane, at most three other operations are
admitted ahead of it, so under full load expiries take one admission in four,
which stretches the bound for the outbound table's expiries to 9,732 cycles (91
ticks). The timer order above counts that figure. The bounds hold only while
the wheel stays less than one lap of 256 buckets behind now. At 2,048 links and
one expiry taken in four cycles, that needs a tick of at least 38 cycles. The
timer order rests on these conditions. Neither owner waits on an output to take
an expiry (outbound and inbound life cycles), so no hold of an output stretches
the bound.

A deadline that the wheel has already passed when it is armed is linked on a
late list instead of a bucket. The wheel's next pass visits the late list ahead
of the bucket it takes, or alone when no bucket is due, so a passed deadline
counts from its arm within the same bound and never waits for the next tick.
The time given with an expiry is the tick of the bucket visited, and for a
late-list entry the last tick the wheel has taken, so it is never ahead of now.
For a deadline armed less than one lap (256 ticks) ahead it is never before the
deadline. A deadline further ahead expires once a lap, and its owner compares
the time with the deadline and arms it again. The default TOMBSTONE lies more
than a lap ahead, so a tombstone is armed twice, and a late end only keeps it
longer.

Units
-----

==================  ===================  ===================================  ===========================================
Unit                Module               Holds                                Does
==================  ===================  ===================================  ===========================================
receive classifier  bln_rx_classifier    peer table, two lookup banks, CAM,   checks headers, counts malformed ones,
                                         inbound free list                    runs incarnation and window rules, looks
                                                                              up and allocates, finishes single-packet
                                                                              messages, routes control to the outbound
                                                                              table
inbound state       bln_inbound_state    inbound rows, bitmaps                applies every operation on an inbound
                                                                              slot, completion, PROBE answers, RESEND
                                                                              ranges, tombstones, verdicts
grant scheduler     bln_grant_scheduler  active set of 8 in registers, one    keeps the eight grantable messages with
                                         bln_srpt_heap                        the fewest remaining bytes active, decides
                                                                              every grant in event order
outbound table      bln_outbound_table   descriptor, cookie and send-state    commands, slots, MSNs, credit, control
                                         RAMs, per-slot flops, MSN counters,  from peers, refusals, probe and backoff
                                         resend queue, packets in transit,    timing, TX completions
                                         take ticks of received control
transmit scheduler  bln_tx_scheduler     one bln_srpt_heap, current message   sender SRPT, packetizing, arbiter, header
                                                                              and descriptor formatting
timer wheel         bln_timer_wheel      timebase, bucket lists, non-empty    resend, tombstone, probe and backoff
                                         bitmap                               timers, expiries to the owning pipeline
host interface      bln_host_if          registers, ring pointers, counters   AXI4-Lite, command fetch, completion
                                                                              writes, interrupt
==================  ===================  ===================================  ===========================================

Every stream between units is valid/ready. A transfer happens in a cycle where
both are high, and valid, once high, stays high with stable data until ready.
Units count nothing themselves. They raise one-cycle event pulses that the host
interface counts.

Serialization and hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

Every change to a live inbound slot passes through the inbound state pipeline,
and every change to a live outbound slot through the outbound table's live
lane. Each of these pipelines reads a row and writes it back a few cycles
later. An operation on the same slot that enters before the write lands takes
the new value by forwarding. The classifier is a third such pipeline over the
peer table and the lookup banks. A key being allocated is compared with every
younger lookup, one 20-bit compare per stage. A peer row is forwarded
between back-to-back headers of one peer, and a seen word between headers of
the same peer and word. A read also takes a posted write that has not reached
its RAM yet (see Storage and port budget). Two headers of one peer in
consecutive cycles therefore behave exactly as if they were far apart.

The outbound table's intake lane writes a freshly allocated slot and touches no
live slot. The slot enters the transmit heap only after those writes land.

==================  ===============================================================
Pipeline            Sources, in priority order
==================  ===============================================================
classifier          releases from the inbound state, then received headers
inbound state       classifier, then grant scheduler and timer wheel with a
                    guaranteed share
outbound live lane  classifier (control from peers), transmit scheduler, timer
                    wheel with a guaranteed share
outbound intake     command fetch
==================  ===============================================================

Scheduler membership changes only through the owning scheduler, which decides
it in event order. Rows only record the result. The order between different
output queues is free unless this document states it.

Loops between units
~~~~~~~~~~~~~~~~~~~

A pipeline admits an operation only when every output queue it may write has
room for everything already admitted, using almost-full thresholds. After
admission it never stalls. This closes every loop below, because the receiving
side of each loop never waits on the side that feeds it.

====================================  ========================================================
Loop                                  Bound
====================================  ========================================================
classifier to inbound state and       releases enter the classifier ahead of headers and never
back (releases)                       wait on any output of the classifier
inbound state and grant scheduler     grant operations are per-slot pending state in the
                                      scheduler, at most one per active message (8); events
                                      are admitted only with room in the event queue
transmit scheduler and outbound       at most one send operation per message in flight, and
table                                 results are admitted only with room
each pipeline and the timer wheel     a slot is linked in the wheel at most once; expiries are
                                      admitted only with room in the owning pipeline's queue
control request merge (3 sources)     each source admits an operation only with room for its
                                      own worst case in its queue ahead of the merge
completion merge (3 sources)          as above, and no writer waits on a full completion ring:
                                      an operation without room handles its end as lost or
                                      keeps its slot ended (flow control)
outbound table and the transmit       a send or retransmission is admitted only with room in
path (packets in transit)             its list of packets in transit (16 and 8 entries), and
                                      an expiry's PROBE only with room in the PROBE list (16);
                                      the outputs empty the lists and never wait on the table,
                                      and a TX completion waits only on the descriptor output
====================================  ========================================================

Storage and port budget
~~~~~~~~~~~~~~~~~~~~~~~

Every table is a single-port RAM behind bln_ram_sp and is read and written at
most once for each header that touches it. At the 256-byte rate a message
passes each way every 2.73 cycles, so no RAM on that path may need more than
two port operations per message. Hot per-slot outbound state (state,
generation, low MSN bits) sits in flops in banks of 64 slots.

The classifier posts its writes to the peer table, the seen words and the
four lookup RAMs (one for each bank and way). Each of these is split into two
halves, each its own single-port RAM, on an address bit that src id bit 0
enters: src id bit 0 for the peer rows and seen words, index bit 0 for a bank
0 bucket and index bit 2 for a bank 1 bucket. A write enters a buffer of seven
entries in front of its RAM, and a write to an address already buffered
replaces that entry, which stays buffered even if its old data goes to the RAM
in the same cycle. In every cycle in which a half is not read, it writes one
of its buffered entries. A read compares its address with the buffer and with
the write entering in its own cycle and takes the newest such data in place of
the RAM data, so it finds every earlier write whether or not that write has
reached the RAM. A header or release that may write a table is admitted only while
that table's buffer has room for it and for every operation ahead of it of a
kind that may write the table, whether or not that operation will write. No
header is admitted while a release waits, so the halves it waits for drain.

With no output back-pressuring, the classifier therefore takes a header that
writes no table every cycle, and a release takes a cycle of its own. A write
that finds no free cycle in its half costs one cycle of input. The worst case
is a stream in which every header writes the peer row of a different peer,
all in one half, and it is taken at one header every two cycles. The
classifier takes DATA from consecutive peers, or of messages already
allocated, at one a cycle apart from the cycles that releases take.

The inbound state posts its writes to the row and bitmap RAMs in the same way.
Each is split into halves on slot bit 0 and has a buffer of seven entries, and
an operation reads both at admission and writes them three cycles later. An
operation is admitted only while the row buffer has room for one write beyond
those of every operation ahead of it that may write the rows (every kind but a
promotion), and a NEW or DATA only while the bitmap buffer has room in the same
way. An operation on the slot of the operation admitted in the cycle
before waits a cycle, because that operation decides its row only in the next
stage. The operation two ahead reaches it by forwarding, and every older one
through the RAM or its buffer.

With no output back-pressuring, the inbound state therefore admits one
operation a cycle while each is on another slot than the one before and the
slots spread over both halves (1.000 on ten slots in ``make test-inbound``).
Operations on one slot are admitted at most one every two cycles. A stream
whose reads and writes all fall in one half drains its buffers only in cycles
without a read of that half, and ten even slots are admitted at 0.606 a cycle
(``make test-inbound``).

======================  ====================================================  =======================  =======
Storage                 Size                                                  256-byte path            Ops/msg
======================  ====================================================  =======================  =======
peer table              1,024 rows of 123 bits (16-bit incarnation, 26-bit      DATA read and write      2
                        base word, 16-bit hole time, past bit, 32 full and
                        32 current bits)
seen words              32,768 x 64 bits, addressed by src id and word        DATA read and write      2
lookup banks            2 x 512 buckets x 2 entries                           not touched              0
inbound rows, bitmaps   1,024 rows of 249 bits, 1,024 x 256 bits              not touched              0
grant scheduler heap    2,047 places                                          not touched              0
outbound descriptor     1,024 x (peer, length, address, flags)                intake write, send read  2
outbound cookie         1,024 x 64 bits                                       intake write,            2
                                                                              completion read
outbound send state     1,024 x 181 bits (MSN, incarnation, offsets, counts,  send write, and an end  1
                        attempt, answer tick, final state, send history,      without completion
                        held, deferred and in-line bits, ended status and     room
                        owed ACK ABORTED)
MSN counters            1,024 x (32-bit next MSN, known incarnation)          first send read, write   2
transmit heap levels    2,047 places                                          one replace              2
timer links             2,048 next pointers                                   under 1 per message      below 1
======================  ====================================================  =======================  =======

==================  ==========================================  ================
Stream              Per 256-byte message                        Load
==================  ==========================================  ================
m_axis_tx_hdr       outgoing DATA, ACK for the inbound message  0.73 a cycle
s_axis_rx_hdr       incoming DATA, the peer's ACK               0.73 a cycle
m_axis_rx_desc      one STORE_END                               0.37 a cycle
m_axi               one command beat, two completion beats      1.1 beats a cycle
==================  ==========================================  ================

The throughput measurement drives random backpressure on every output that
leaves each output more capacity than its load in this table.

Reset, power and idle
---------------------

The block has one clock domain and one reset. Reset clears all control state
and loses every message in flight. After reset an init sequence clears every
RAM that holds valid bits and fills the free lists, and STATUS.INIT_DONE is set
when it ends. No port accepts a transfer during reset or the init sequence.
Software sets a new incarnation before it enables the block again, and the
incarnation rules turn every message that the reset interrupted into a failed
completion at the peer (PEER_RESET), never into a silent loss or a second
delivery. The interface document states what the neighbors must do at reset.

Registers have clock enables and hold when there is no work. Pipeline stage
registers are enabled by their stage's valid bit, and RAM enables are asserted
only for an access. Synthesis turns enables into clock gates except where the
enable reads the synchronous reset, so registers with a reset that hold for
long sit behind bln_clock_gate instances of their own: per-slot flops in banks
of 64, the timer wheel's flag vectors in words of 64, and the host's counters
and register groups.
While the block is idle only the timebase and the timer wheel pointer change.
STATUS.IDLE is set when no message is in either table, no timer is armed, no
stale heap entry is left and every pipeline and queue is empty.

Protocol model
--------------

The message protocol above is checked by a Murphi model (``model/protocol.m``,
run by ``make model``). It has one sender and one receiver and a channel each
way that loses, reorders and duplicates packets. A packet that a state does
not expect is an error. Messages are a scalarset, so runs that differ only in
which message is which are explored once. The model checks the following:

* a message is never delivered twice
* a TX completion OK follows its delivery
* the receiver never fails a delivered message
* no message is delivered after the receiver took its sender's ACK ABORTED
* PEER_RESET only follows a receiver incarnation change
* a RESEND never names a packet still on its way to the receiver
* a sender's ACK ABORTED after refusals lies in the receiver's window
* the base word is never full
* no reachable state is a deadlock
* without give-up, every message can end and the receiver can drain
* a pass issued after the sender's guard held back a lost packet never holds
  it back again, and without give-up such a packet still reaches the receiver
* packet 0 is settled once sent, and nothing unsent is settled
* a RESEND LOST never sends packet 0 again while a copy of packet 0 of its
  attempt is on its way

The model runs at four sizes, each with two messages of 2 and 1 packets except
``protocol3``. ``protocol`` has first contact, one duplication and the liveness
check, and only one message holds an MSN at a time. ``protocol_reset`` also
holds one message at a time, with one reset of either end in place of the
duplication, the receiver's incarnation known from the start and no liveness
check. ``protocol_overlap`` lets both messages hold an MSN at once, with first
contact but no duplication, no reset and no liveness check. ``protocol3`` has
three single-packet messages, at most two holding an MSN at once, no
duplication, no reset and no liveness check. In all four the unscheduled
allowance is 1 packet, the window one word of 2 MSNs (MSNs 0 to 3 compared as
integers), the inbound table 1 slot that any allocation may find full, the
channel 2 packets toward the receiver and 1 toward the sender (a packet sent
into a full channel is lost), BUSY_LIMIT 2, and attempts count mod 3 and skip
0 after the first refusal.

================  ===========  ======  ======
Run               States       Time    Result
================  ===========  ======  ======
protocol          1,378,055    20 s    pass
protocol_reset    1,435,935    18 s    pass
protocol_overlap  5,226,948    82 s    pass
protocol3         2,144,150    45 s    pass
pipeline          716,536      104 s   pass
================  ===========  ======  ======

The protocol figures are from one run of each target of ``make model`` on 4
threads (``make -C model protocol THREADS=4`` and so on), while the load average
of the shared 8-core machine stood between 6 and 10, and the pipeline figure from
one ``make -C model pipeline`` on 8 threads at a load average of about 14. Built the same way and run under
a load average of 11 to 19, ``protocol`` took 53 s, ``protocol_reset`` 76 s on
3 threads and ``protocol_overlap`` 89 s. With IN_LINE_PROBE false, ``protocol``
fails after 502 states (PM-14).

No run has two messages holding an MSN at once together with a duplication, a
reset or the liveness check. With PROBEs in line such a run of ``protocol``
passed 15.8 million states in 470 s, and of ``protocol_reset`` 9.8 million in
300 s, both without an error, so these runs hold one message at a time. There
a second message is numbered only after the first has ended at the sender, so
duplication, resets and the liveness check never meet two messages live at the
sender. No run has a two-packet message among three, and a single run with
duplication and a reset together reached 12.9 million states in 635 s, so the
two run apart.

The model also checks that a message ending with TX NO_ROOM was neither
delivered nor held by the receiver at that moment, and is never delivered
afterwards. Timer values are not counted. A give-up may fire at any time while
a message sends or waits in its final state, which covers every deadline
measured from the answer tick. The base word may be skipped, and a tombstone
may expire, only while no live message holds the MSN, which stands for the
timer order. The resend timer runs only while nothing of its message is on its
way to the receiver, which stands for the drain evidence, except the forced
pass, which may fire while DATA of its message is in flight and asks for one
packet. URGENT and priorities are not modelled, because the channel reorders
freely, except that a PROBE in line is never delivered while a packet 0 of its
message sent before it is still in the channel, which stands for the order
the fabric keeps within a level. The receiver answers a PROBE of an unseen
MSN with RESEND UNSEEN, or RESEND LOST if it is in line, and the sender keeps
the in-line bit as the block does. A packet 0 sent again leaves before the
next PROBE in line. The attempt counts three values, and with PROBEs in line
the packets whose attempt comes round again are dropped, which stands for an
attempt number that never wraps while a packet of its message is on its way.
The sender serves a RESEND only below its settled offset. A free rule settles sent packets in
order, packet 0 is settled when it is sent, and every restart that sets the
sent offset to 0 clears the settled offset. The first pass after the sender
took a RESEND settles every packet sent before that RESEND, which stands for
the timer order of the send guard (two guard times within RESEND_TIMEOUT).
Both cover points of the guard, a lost packet held back and such a message
delivered, must be reached, except in ``protocol3``, whose single-packet
messages are never held back. The final backoff ends only once no DATA of the message is left in
the channel toward the receiver, which stands for the assumption that copies
arrive within BACKOFF of their original. A restarted sender loses every
message that held an MSN, and messages not yet started are sent after the
restart. The model's own README gives the constants and each run's settings.

Each rule below was decided from a counterexample of the model. Setting the
named constant to false in a copy of the model brings back the rule that
failed. Each counterexample is a directed test input in
``dv/tests/cases/protocol_*.json``, replayed at the top by
``make test-loss-pipeline-cases``.

=====  ======================  =========================================================  ============================================
Case   Constant                Failing trace without the rule                             Rule
=====  ======================  =========================================================  ============================================
PM-1   REFUSED_STAY_UNSEEN     a refused MSN is marked seen, a later copy of the          a refused MSN stays unseen and is retried
                               message is answered ACK OK, and the sender completes OK    under the same MSN
                               without delivery
PM-2   DATA_SLOT_INC           after first contact a message numbered under               every packet carries the incarnation
                               incarnation 0 is sent with the new incarnation, its MSN    recorded with its MSN
                               is given to another message, and one of them is answered
                               ACK OK without delivery
PM-3   STALE_UNKNOWN_DROP      a duplicated ACK UNKNOWN of the first contact matches the  an ACK UNKNOWN whose src incarnation is not
                               restarted message and ends it with PEER_RESET              newer than the recorded one is dropped
PM-4   PROBE_EVERY_MSN         a message that holds an MSN and still has credit sends     the probe timer runs for every message that
                               nothing, its tombstone expires or its hole is skipped,     holds an MSN
                               and its next packet is answered ACK OK without delivery
PM-5   NOT_SENT_REGRANTS       a lost GRANT leaves the sender blocked while the receiver  BUSY NOT_SENT past the allowance is
                               asks for the ungranted range forever (liveness)            answered with a repeated GRANT
PM-6   ECHO_INC_LOOKUP         a restarted sender answers a GRANT or RESEND of its old    a sender's ACK UNKNOWN is looked up with its
                               message with ACK UNKNOWN, which is looked up under its     echo incarnation
                               new incarnation and aborts its new message of the same
                               MSN, whose next packet is answered ACK OK without
                               delivery
PM-7   ABORT_INCARNATION       a sender's ACK ABORTED of a newer incarnation arrives      a sender's ACK ABORTED takes the incarnation
                               before the first DATA and is not marked, so the DATA       rule of DATA before it marks its MSN
                               resets the row and the aborted message is delivered
PM-8   ABORTED_SLOT_ACKS       DATA that arrives between a peer abort and the release of  DATA or PROBE on a slot released after a
                               its slot completes the aborted message                     peer abort is dropped and answered ACK OK
PM-9   NO_ROOM_ONLY_COUNTS     (protocol3) two BUSY WINDOW refusals end a message, and    only BUSY NO_ROOM counts toward BUSY_LIMIT
                               its ACK ABORTED names an MSN past the window, where it
                               cannot be marked
PM-10  FINAL_PROBE             a duplicated packet 0: one copy is refused, the other      the BUSY_LIMIT-th NO_ROOM leads to a final
                               allocates, and the BUSY_LIMIT-th NO_ROOM ends the message  PROBE, whose answer decides
                               NO_ROOM while the receiver holds it
PM-11  LATE_COPIES_GONE        the final PROBE is answered by a stateless RESEND, then    copies made by the fabric arrive within
                               a late copy of packet 0 allocates                          BACKOFF of their original (an assumption)
PM-12  ATTEMPT_SKIPS_ZERO      the final attempt wraps to 0 and a RESEND of the           the attempt wraps from its largest value
                               receiver's own pass is taken for the stateless answer      to 1, never to 0
PM-13  GUARD_IN_TIMEOUT        a two-packet message loses packet 1 and two passes in a    two guard times fit in RESEND_TIMEOUT (a
                               row are both held back by the send guard                   cost rule, not a failure of delivery)
PM-14  IN_LINE_PROBE           a PROBE overtakes packet 0, and the stateless answer       a PROBE that may have overtaken its packets
                               sends packet 0 again while the original is on its way      is answered UNSEEN, and only a PROBE in
                                                                                          line gets LOST, which sends packet 0 again
=====  ======================  =========================================================  ============================================

PM-13 has no directed test input, because its cost shows only with a
RESEND_TIMEOUT below 64 ticks. The final state now takes only RESEND UNSEEN
and RESEND LOST as its answer, which a receiver's own pass never sends, so
with its constant false and attempts counted mod 2, ``protocol`` and
``protocol_overlap`` no longer find PM-12. PM-1 to PM-4, PM-6 to PM-8, PM-10,
PM-11, PM-13 and PM-14 were run again at the present sizes and still fail, PM-2
only in ``protocol_overlap``. With today's rules, a complete run without PM-5
finds no failure, because the
GRANT that answers a PROBE also repeats a lost GRANT. The rule is kept for the
sender that answers a RESEND before it probes. Two further rules hold in the
model but were not refuted at its size. A complete run of ``protocol`` with
PROBE answers that carry a RESEND passes, because a gap below the highest
packet received needs more packets than the model has. A complete run of three
single-packet messages with refusals not tied to their attempt also passes.

The model leaves out the following, which other tests cover:

* three messages together with duplication, first contact, resets or the
  liveness check, and a two-packet message among three
* duplication and a reset in one trace, and first contact with a reset
* PROBEs during a backoff, and the BUSY NOT_SENT answer in the final state
* a window of more than one word, the wrap of MSNs, attempts and incarnations,
  reuse of sender slots and the slot generation
* allocation by a packet other than offset 0, which needs a message with more
  packets than the allowance
* the hashes, ways and CAM of the lookup (one slot, found by MSN and
  incarnation), and INBOUND_LIMIT
* the grant scheduler and priorities (a new slot is granted in full at once)
* more than one reset in a trace
* more than one PROBE or RESEND of one message in flight at a time

The classifier's pipeline is checked cycle by cycle by a second model
(``model/pipeline.m``). A header reads its peer row and seen word in one cycle,
is decided in the next, and its writes land one cycle after the decision. The
model forwards the peer row per peer, the seen word per peer and word, and the
write that lands in the read cycle, and checks against a window kept by MSN
that back-to-back headers behave as if far apart. Turning off any one of these
forwarding paths gives a counterexample within a few thousand states. A landed
write goes to a buffer of two entries in front of the peer rows and another
in front of the seen words, at most one entry for each address, and each
peer's half of a table writes one buffered entry in every cycle in which it is
not read. A read takes the buffered data of its address, and a header is
admitted only while both buffers have room for it and for every write in
flight. The lookup bucket is read and written in one cycle, so the model says
nothing about the lookup's buffers, and its stage timing is the plan's, one
stage shorter than the RTL's.
