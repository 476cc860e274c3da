Interface
=========

This document specifies what is seen at the ports of ``bln_rdt``: the
streams and their descriptors, the host rings, the registers, reset, and the
outcome wherever two requests meet on one address or resource. The protocol
rules behind the streams are in the block specification. ``bln_rdt`` has no
parameter that a test needs to change.

Ports
-----

=========================  =====  =====  ==================================================
Port                       Dir    Width  Use
=========================  =====  =====  ==================================================
clk                        in     1      533 MHz
rst                        in     1      synchronous, active high
s_axis_rx_hdr_tdata        in     512    received transport header
s_axis_rx_hdr_tuser        in     32     [15:0] packet handle, [28:16] payload bytes
s_axis_rx_hdr_tvalid       in     1
s_axis_rx_hdr_tready       out    1
m_axis_rx_desc_tdata       out    128    RX descriptor
m_axis_rx_desc_tvalid      out    1
m_axis_rx_desc_tready      in     1
m_axis_tx_hdr_tdata        out    512    transmitted transport header
m_axis_tx_hdr_tuser        out    17     [15:0] tag, [16] has payload
m_axis_tx_hdr_tvalid       out    1
m_axis_tx_hdr_tready       in     1
m_axis_tx_desc_tdata       out    128    TX payload descriptor
m_axis_tx_desc_tvalid      out    1
m_axis_tx_desc_tready      in     1
s_axil_*                   -      -      AXI4-Lite slave, 12-bit address, 32-bit data
m_axi_*                    -      -      AXI4 master, ID 4 bits, 64-bit address, 256-bit data
irq                        out    1      level, high while IRQ_STATUS & IRQ_ENABLE is nonzero
=========================  =====  =====  ==================================================

The AXI4-Lite slave has the signals awaddr, awprot, awvalid, awready, wdata,
wstrb, wvalid, wready, bresp, bvalid, bready, araddr, arprot, arvalid,
arready, rdata, rresp, rvalid and rready, each prefixed ``s_axil_``. The AXI4
master has awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot,
awvalid, awready, wdata, wstrb, wlast, wvalid, wready, bid, bresp, bvalid,
bready, arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot,
arvalid, arready, rid, rdata, rresp, rlast, rvalid and rready, each prefixed
``m_axi_``. The names match cocotbext-axi buses with the prefixes
``s_axil`` and ``m_axi``.

Streams
-------

Every stream follows the AXI4-Stream handshake. A beat transfers in a cycle
where valid and ready are both high. An output holds valid high with stable
data and user bits until ready is seen. The block never makes valid on an
output depend on ready, and the neighbors may hold ready low for any number
of cycles. Every stream carries one header or descriptor per beat and has no
tlast.

Every output of the block is driven by a flop. A valid or ready output may
also pass one AND gate with ``rst``, so that it is low from the first cycle of
a reset, and ``s_axis_rx_hdr_tready`` also with the units' init-done flags and the
CTRL.ENABLE flop.

``s_axis_rx_hdr_tready`` is low during reset, during the init sequence that
follows it and while CTRL.ENABLE is 0. Otherwise it is high whenever the
classifier can take a header. While no output back-pressures, the block takes
one header every cycle, less the cycles that releases and table writes take
and a cycle for each header that directly follows one of the same multi-packet
message (block specification, Storage and port budget). The payload byte count
in tuser must be the number of payload bytes that follow the header in the
neighbor's buffer. The packet handle is returned in the verdict for that
payload and has no other meaning to the block.

RX descriptor
~~~~~~~~~~~~~

=========  ===============  ============================================================
Bits       Field            Contents
=========  ===============  ============================================================
3:0        kind             1 STORE, 2 DROP, 3 END, 4 STORE_END
7:4        status           END and STORE_END: completion status. Else 0
23:8       packet handle    STORE, DROP, STORE_END: tuser handle of the header. END: 0
33:24      src id           peer that sent the message
49:34      src incarnation  the sender's incarnation that the message was numbered under
81:50      MSN              message MSN
102:82     offset           STORE: payload offset in the message. Else 0
123:103    length           STORE: payload bytes. END, STORE_END: message length. DROP: 0
127:124    reserved         0
=========  ===============  ============================================================

A DROP descriptor carries the src id, src incarnation and MSN of its header if
the header was well formed, and 0 otherwise. The neighbor pairs the STORE
descriptors of a message with its END by (src id, src incarnation, MSN), which
tells apart two live messages with the same source and MSN under two
incarnations of the sender.

============  ======  =======================================================
Status        Value   Meaning
============  ======  =======================================================
OK            0       delivered
TIMEOUT       1       aborted by the block (resend rounds at the receiver,
                      probes at the sender)
PEER_ABORTED  2       aborted by the peer
PEER_RESET    3       the peer changed incarnation
NO_ROOM       4       refused BUSY_LIMIT times
BAD_COMMAND   6       command not executed
============  ======  =======================================================

Rules on ``m_axis_rx_desc``:

* Every received header with a nonzero payload byte count gets exactly one
  STORE, STORE_END or DROP descriptor, whatever happens to the header.
* A header without payload gets no verdict.
* The END of a message follows every STORE of that message.
* A STORE_END is the whole message (verdict and end in one).
* Descriptors of different packets and of different messages come in any order.

TX header and descriptor
~~~~~~~~~~~~~~~~~~~~~~~~

``m_axis_tx_hdr_tuser[16]`` is set on a header that carries payload (DATA that
is not a PROBE). Each such header gets the next value of a 16-bit tag counter,
which starts at 0 after reset and wraps. The tag of a header without payload
has no meaning.

=======  ============  ==================================================
Bits     Field         Contents
=======  ============  ==================================================
63:0     address       host address of the payload
76:64    length        payload bytes, 1 to 4,096
79:77    reserved      0
95:80    tag           tag of the header it belongs to
111:96   incarnation   the block's own incarnation when it was sent
127:112  reserved      0
=======  ============  ==================================================

One TX descriptor is sent for each header that carries payload, and the
descriptors leave in the order of their headers. A descriptor may leave before,
with or after its header. New DATA waits for room in the block's descriptor
queue, and headers without payload do not wait behind it, so a hold of
m_axis_tx_desc holds only payload-carrying headers. The DMA neighbor sends a
header without payload as it takes it, and a header with payload once its
descriptor has arrived. It pairs a header with a descriptor
whose tag equals the header's tuser tag and whose incarnation equals the
header's src incarnation. It discards a header or descriptor that has no
partner of the same incarnation. Because software sets a new incarnation after
every reset, a header sent before a reset is never paired with a payload
described after it.

Every TX descriptor of a command leaves before the command's TX completion is
written, so the buffer is no longer read once software sees the completion.
Headers without payload (a PROBE or an ACK ABORTED) can still leave after it.

Host rings
----------

The command ring and the completion ring live in host memory. Each entry is
32 bytes, one beat of ``m_axi``. The entry index is the pointer modulo
2^SIZE, and the number of pending entries is PROD - CONS in 32-bit arithmetic.
Ring bases are 32-byte aligned.

Command entry
~~~~~~~~~~~~~

========  ========  =======================================
Bits      Field     Contents
========  ========  =======================================
63:0      address   host address of the message
95:64     length    1 to 1,048,576 bytes
111:96    dst id    below 1,024
127:112   flags     reserved, written as 0, ignored
191:128   cookie    returned in the completion
255:192   reserved  written as 0, ignored
========  ========  =======================================

Software writes entries, then writes CMD_PROD. The block fetches entries in
ring order in bursts of up to 8 beats, with several bursts in flight, and
advances CMD_CONS as it takes each entry. An entry counts as taken when its
data has arrived. Up to 132 taken commands wait inside the block for a free
outbound slot, and software may reuse their ring entries. A command with
length 0 or above
1,048,576, or with a dst id of 1,024 or more, is not executed. It is counted
in BAD_COMMAND, sets ERROR.BAD_COMMAND and gets a TX completion with status
BAD_COMMAND and its cookie. Software must keep PROD - CONS at most 2^SIZE.

Completion entry
~~~~~~~~~~~~~~~~

========  ============  =============================================================
Bits      Field         Contents
========  ============  =============================================================
63:0      cookie        TX: the command's cookie. RX: 0
95:64     MSN           message MSN (0 for BAD_COMMAND)
111:96    peer id       TX: dst id. RX: src id
127:112   reserved      0
159:128   length        message length
167:160   kind          1 TX, 2 RX
175:168   status        status code of the RX descriptor table
191:176   peer inc      TX: incarnation recorded with the MSN (for OK and PEER_ABORTED, the
                        src incarnation of the ACK, which a receiver that keeps the rules
                        sends only as the recorded one). RX: src incarnation
254:192   reserved      0
255       phase         bit SIZE of CPL_PROD when the entry is written, inverted
========  ============  =============================================================

A BAD_COMMAND entry carries MSN and peer inc 0, and the peer id and length as
written in the command.

The first pass through the ring writes phase 1, the second 0, and so on, so
software can tell a new entry from an old one without reading CPL_PROD. A TX
completion returns the command and its buffer to software (see TX header and
descriptor).
Completions are written in the order the block produces them. The order
between the completions of different messages is free. CPL_PROD advances once
the entry's write response has arrived. While CPL_PROD - CPL_CONS equals
2^CPL_SIZE the ring is full. The block then goes on taking headers, and a
header whose handling would write an RX completion is handled as if it had been
lost (block specification, Flow control and errors), while outbound messages
that end keep their slots until their TX completions can be written.

Registers
---------

The registers are 32 bits wide at byte addresses in a 12-bit space. Writes use
full words. Reads of an unused address return 0 and writes to it or to a
read-only register are ignored, both with an OKAY response.

===========  ================  ======  ============  ======================================================
Address      Name              Access  Reset         Fields
===========  ================  ======  ============  ======================================================
0x000        ID                RO      0x424C4E01
0x004        CTRL              RW      0             [0] ENABLE
0x008        STATUS            RO      0             [0] INIT_DONE, [1] IDLE
0x00C        ERROR             W1C     0             [0] CMD_READ_ERR, [1] CPL_WRITE_ERR, [2] BAD_COMMAND
0x010        LOCAL_ID          RW      0             [9:0], write ignored while ENABLE is 1
0x014        INCARNATION       RW      0             [15:0], write ignored while ENABLE is 1
0x018        UNSCHED_BYTES     RW      98304         [20:0]
0x01C        GRANT_WINDOW      RW      98304         [20:0]
0x020        GRANT_QUANTUM     RW      16384         [20:0]
0x024        PRIO_SPLIT        RW      4             [2:0]
0x028        CUTOFF[0]         RW      1024          [20:0]
0x02C        CUTOFF[1]         RW      8192          [20:0]
0x030        CUTOFF[2]         RW      65536         [20:0]
0x034        CUTOFF[3]         RW      1048576       [20:0]
0x038        CUTOFF[4]         RW      1048576       [20:0]
0x03C        CUTOFF[5]         RW      1048576       [20:0]
0x040        CUTOFF[6]         RW      1048576       [20:0]
0x044        INBOUND_LIMIT     RW      1024          [10:0]
0x048        DATA_GAP          RW      2             [3:0]
0x04C        TICK_CYCLES       RW      107           [15:0]
0x050        RESEND_TIMEOUT    RW      100           [14:0] ticks
0x054        RESEND_ROUNDS     RW      8             [7:0] 
0x058        PROBE_TIMEOUT     RW      15            [14:0] ticks
0x05C        PROBE_LIMIT       RW      8             [7:0] 
0x060        BACKOFF           RW      10            [14:0] ticks
0x064        BUSY_LIMIT        RW      16            [7:0] 
0x068        TOMBSTONE         RW      368           [14:0] ticks
0x06C        HOLE_TIMEOUT      RW      384           [14:0] ticks
0x080        CMD_BASE_LO       RW      0             [31:5] address bits 31:5, [4:0] read as 0
0x084        CMD_BASE_HI       RW      0             [31:0] address bits 63:32
0x088        CMD_SIZE          RW      0             [4:0] log2 of the entries, 4 to 16
0x08C        CMD_PROD          RW      0             free running, written by software
0x090        CMD_CONS          RO      0             free running, entries taken by the block
0x0A0        CPL_BASE_LO       RW      0             [31:5] address bits 31:5, [4:0] read as 0
0x0A4        CPL_BASE_HI       RW      0             [31:0] address bits 63:32
0x0A8        CPL_SIZE          RW      0             [4:0] log2 of the entries, 4 to 16
0x0AC        CPL_PROD          RO      0             free running, entries written by the block
0x0B0        CPL_CONS          RW      0             free running, entries consumed by software
0x0C0        IRQ_ENABLE        RW      0             [0] CPL, [1] ERROR
0x0C4        IRQ_STATUS        W1C     0             [0] CPL, [1] ERROR
0x0C8        IRQ_THRESHOLD     RW      1             [15:0]
0x100        RX_HEADERS        RO      0             counter
0x104        TX_HEADERS        RO      0             counter
0x108        RX_DELIVERED      RO      0             counter
0x10C        TX_COMPLETED      RO      0             counter
0x110        BUSY_SENT         RO      0             counter
0x114        DATA_DROPPED      RO      0             counter
0x118        CTRL_DROPPED      RO      0             counter
0x11C        RETRANSMITTED     RO      0             counter
0x120        INC_MISMATCH      RO      0             counter
0x124        STALE_INC         RO      0             counter
0x128        BAD_COMMAND       RO      0             counter
0x140 + 4i   MALFORMED[i]      RO      0             counter, i = 0 to 9 is the reason index
===========  ================  ======  ============  ======================================================

STATUS.INIT_DONE reads 0 during the init sequence and 1 after it. Bits of a
register that are not listed read as 0 and ignore writes. UNSCHED_BYTES must
be a nonzero multiple of 4,096, because every RESEND range that a receiver
derives from
it must start and end on a packet boundary or at the message end.

Every counter is 32 bits and wraps. It counts one-cycle events of the units.

===============  =========================================================================
Counter          Counts
===============  =========================================================================
RX_HEADERS       headers taken on s_axis_rx_hdr
TX_HEADERS       headers sent on m_axis_tx_hdr
RX_DELIVERED     inbound messages delivered (RX completion OK)
TX_COMPLETED     TX completions of any status
BUSY_SENT        BUSY headers sent with RECEIVER = 1 (NO_ROOM, WINDOW, WAITING)
DATA_DROPPED     DATA dropped by the inbound state (already received, past the credit, or a
                 last packet without room for the RX completion), and single-packet DATA
                 dropped by the classifier without room for the RX completion
CTRL_DROPPED     control from peers dropped: stale handle or attempt at the outbound table, an
                 answer that reached it a give-up time after it was taken or was taken past
                 its message's limit, a peer abort without room for the RX completion, lookup
                 miss (a sender's ACK ABORTED only past the window end and not counted in
                 STALE_INC), and ACK UNKNOWN or BUSY NOT_SENT for a slot waiting for its
                 release (counted as the miss it will be once released), not control that hits
                 a tombstone
RETRANSMITTED    DATA headers sent with RETRANSMIT
INC_MISMATCH     headers whose dst incarnation is not the own one
STALE_INC        DATA and sender ACK ABORTED whose src incarnation is older than the peer row's
BAD_COMMAND      commands not executed
MALFORMED[i]     malformed headers by reason index (block specification, malformed headers)
===============  =========================================================================

ERROR bits are set by the host interface:

==============  ====================================================================
Bit             Set when
==============  ====================================================================
CMD_READ_ERR    a command fetch returns RRESP other than OKAY
CPL_WRITE_ERR   a completion write returns BRESP other than OKAY
BAD_COMMAND     a command is not executed
==============  ====================================================================

IRQ_STATUS.ERROR is set by every event that sets an ERROR bit.
IRQ_STATUS.CPL is set when IRQ_THRESHOLD completion entries have been written
since the bit was last cleared. A write of 1 while the bit reads 0 does not
restart the count. IRQ_THRESHOLD must be at least 1.

Start sequence
--------------

1. Assert ``rst`` for at least one cycle, then release it.
2. Wait until STATUS.INIT_DONE reads 1.
3. Write LOCAL_ID and a nonzero INCARNATION that differs from the one before
   the reset.
4. Write CMD_BASE_LO, CMD_BASE_HI, CMD_SIZE, CPL_BASE_LO, CPL_BASE_HI, CPL_SIZE,
   and any other configuration register to change.
5. Write CTRL with ENABLE = 1.

Software posts messages by writing command entries and then CMD_PROD.

Reset
-----

The block has one clock domain and one reset, so a reset always covers the
whole block. While ``rst`` is high every ready output (``s_axis_rx_hdr_tready``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``) is low, so no port
accepts a transfer, and every valid output (``m_axis_rx_desc_tvalid``,
``m_axis_tx_hdr_tvalid``, ``m_axis_tx_desc_tvalid``, ``s_axil_bvalid``,
``s_axil_rvalid``, and the ``m_axi`` valids) and ``irq`` are low. During the init
sequence that follows, the receive input stays not ready and no command is
fetched, while the register file already answers, so that software can poll
STATUS.INIT_DONE.

Reset returns every register to its reset value, clears all message state,
timers, queues and counters, and restarts the TX tag counter at 0. Every
message in flight is lost without a completion. The peers learn of it from the
new incarnation and end those messages with PEER_RESET. A header accepted by a
neighbor before the reset whose descriptor was still inside the block is
discarded by the neighbor's pairing rule.

The interconnect behind ``m_axi`` must be reset together with the block, so
that no response to a transaction issued before the reset reaches the block
after it. The AXI4-Lite master must not have a transaction open across the
reset.

An AXI4-Lite access in the first cycle after ``rst`` falls is served at once, and
a read of STATUS then shows INIT_DONE at 0. A header offered in that cycle waits
until INIT_DONE and CTRL.ENABLE are both 1.

Requests that meet
------------------

=========================================================  ===================================================
Case                                                       Outcome
=========================================================  ===================================================
W1C write and a hardware set of the same IRQ_STATUS or     the set wins and the bit reads 1 afterwards, so no
ERROR bit in one cycle                                     event is lost
counter read in the cycle of its increment                 either the old or the new value (order free). The
                                                           increment is never lost
two events of one counter in one cycle                     the counter advances by the number of events
CMD_PROD written while a fetch is in flight                the fetch in flight completes unchanged. Entries
                                                           up to the new CMD_PROD are fetched after it, in
                                                           ring order
CPL_CONS written while a completion write is in flight     the write completes. The new value frees room for
                                                           later writes only
LOCAL_ID or INCARNATION written while ENABLE is 1          ignored
ENABLE cleared                                             header intake and command fetch stop. Work already
                                                           inside the block continues
other configuration registers written while enabled        take effect within a few cycles for later headers,
                                                           packets and timers. The effect on messages already
                                                           in flight is not specified, and tests change them
                                                           only while ENABLE is 0
AXI4-Lite read and write accepted in one cycle             the read returns the old or the new value (order
                                                           free), and software must not rely on either
two headers of one message in consecutive cycles           same result as with any gap between them
END and STOREs of one message                              END after every STORE of the message
verdicts of different packets                              any order
completions of different messages                          any order, each written once
an RX completion and the END descriptor of one message     any order (different outputs)
a TX header and its descriptor                             any order, paired by (tag, incarnation)
a packet's verdict and the control header that answers it  any order (different outputs)
command fetch with RRESP not OKAY                          ERROR.CMD_READ_ERR is set. Entries before the
                                                           failed one run normally. The failed entry and
                                                           every later one already requested are discarded
                                                           as they arrive, and CMD_CONS stays on the failed
                                                           entry. No read is issued while the bit is set.
                                                           Once software clears it, fetching restarts at the
                                                           failed entry in ring order, so each command is
                                                           handed on once. A repeated failure stops it again
completion write with BRESP not OKAY                       ERROR.CPL_WRITE_ERR is set. The entry counts as
                                                           written and CPL_PROD advances
=========================================================  ===================================================
