Hibbing-FH interface
====================

Hibbing-FH is a market-data feed handler. It receives UDP multicast feeds on
four Ethernet ports, splits each packet into messages, puts the messages of
every channel in sequence order with A/B line arbitration, recovers what both
lines lost, and writes the ordered messages as records into host memory rings
through a 512-bit AXI4 write master. Software configures the block and reads
its statistics through an AXI4-Lite slave.

This document specifies what is seen at the ports and registers. The records of
one channel in one ring, and every byte of them, follow from the rules given
here. How records of different channels interleave within a ring depends on
timing and is not specified. Timestamps of records that the block makes itself
are the time input at the moment the record is made.

Sizes are those of the full configuration (``HFH_CFG_FULL``). The reduced
configuration (``HFH_CFG_PNR``) has 16 channels, 4 data rings, 16 request
contexts and 1,024 cells, and the register blocks of absent channels and rings
are unmapped.

Ports
-----

Parameters
~~~~~~~~~~

==============  ========================  ============================  ===========================================
Parameter       Kind                      Default                       Description
==============  ========================  ============================  ===========================================
``CFG``         ``hfh_pkg::hfh_cfg_t``    ``hfh_pkg::HFH_CFG``          sizes and counts of the configuration
``axi_req_t``   type                      ``hfh_pkg::hfh_axi_req_t``    AXI4 master request (AW, W, BREADY)
``axi_rsp_t``   type                      ``hfh_pkg::hfh_axi_rsp_t``    AXI4 master response (AWREADY, WREADY, B)
``lite_req_t``  type                      ``hfh_pkg::hfh_lite_req_t``   AXI4-Lite slave request
``lite_rsp_t``  type                      ``hfh_pkg::hfh_lite_rsp_t``   AXI4-Lite slave response
==============  ========================  ============================  ===========================================

Signals
~~~~~~~

=====================  =====  ========================  ====================================================
Port                   Dir    Type                      Description
=====================  =====  ========================  ====================================================
``clk_i``              in     ``logic``                 core clock, 320 MHz
``rst_ni``             in     ``logic``                 reset, active low, asserted asynchronously
``time_i``             in     ``logic [63:0]``          time in nanoseconds, synchronous to ``clk_i``
``mac_axis_i[4]``      in     ``hfh_axis_t``            receive stream of MAC port 0 to 3
``mac_tready_o[4]``    out    ``logic``                 ready of each MAC stream
``recovery_axis_i``    in     ``hfh_axis_t``            recovery response stream
``recovery_tready_o``  out    ``logic``                 ready of the recovery stream
``m_axi_o``            out    ``axi_req_t``             AXI4 write master, request channels
``m_axi_i``            in     ``axi_rsp_t``             AXI4 write master, response channels
``s_lite_i``           in     ``lite_req_t``            AXI4-Lite slave, request channels
``s_lite_o``           out    ``lite_rsp_t``            AXI4-Lite slave, response channels
``irq_o``              out    ``logic [16:0]``          interrupt of data ring 0 to 15, bit 16 the request ring
=====================  =====  ========================  ====================================================

Every input is synchronous to ``clk_i``. The reset ``rst_ni`` is also the
ARESETn of both AXI interfaces. In a reduced configuration the ``irq_o`` bits of
absent data rings are tied low, and the request ring keeps bit 16 and AXI ID 16.

Streams
~~~~~~~

``mac_axis_i[p]`` and ``recovery_axis_i`` are AXI4-Stream interfaces of 16-byte
beats. Byte *i* of a beat is ``tdata[8i+7:8i]``, and byte 0 of the first beat of
a MAC frame is the first byte of the destination MAC address. The MAC removes
the preamble, and an FCS left in the frame is ignored as trailing bytes. The
sources must keep these rules:

* ``tkeep`` is all ones on every beat except the last,
* on the last beat ``tkeep`` is contiguous from bit 0 and has at least one bit set,
* ``tuser`` is valid on the last beat only, where 1 flags a MAC error for the frame.

The outcome for a frame that breaks these rules is not specified. The ready
outputs are low in reset and high at every other time, so the block never holds
off a MAC or the recovery source. A MAC reset that cuts a frame must end it with
``tlast`` and ``tuser`` set.

AXI4 master
~~~~~~~~~~~

The master writes only. It has no read channels and never reads host memory.
Every write carries these values:

==========  ==========================================================
Field       Value
==========  ==========================================================
``id``      ring index, 0 to 15 for data rings and 16 for the request ring
``addr``    64-byte aligned
``len``     0 to 3 (one to four beats)
``size``    6 (64 bytes per beat)
``burst``   1 (INCR)
``cache``   ``4'b0010`` (normal, non-cacheable, non-bufferable)
``prot``    ``3'b010`` (unprivileged, non-secure, data)
``strb``    set for the bytes written, see `Bursts`_
==========  ==========================================================

``b_ready`` is high at all times out of reset, from the first cycle after the
block leaves reset (see `Reset`_). A response of OKAY or EXOKAY completes a
burst, and SLVERR or DECERR is a write error (see `Write errors`_). At most 256
bursts and 512 beats are outstanding at once over all IDs, and ``WRITE_LIMIT``
lowers either limit for an interconnect that accepts fewer. A burst is
outstanding from its AW handshake until its write response, and the slot of a
burst whose response is accepted in one cycle can carry a new AW from the next
cycle. A new ``WRITE_LIMIT`` holds for every AW that becomes valid after the
cycle in which ``b_valid`` of its AXI4-Lite write rises. An AW that is already
valid then completes, and after a lowered limit no AW becomes valid that would
take the outstanding bursts or beats above it.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave decodes a 20-bit byte address into 32-bit registers, and
``aw_addr[1:0]`` and ``ar_addr[1:0]`` are ignored. ``aw_prot`` and ``ar_prot``
are ignored. The slave handles one write and one read at a time, and the AW and
W of a write may arrive in either order. A write is complete when its B response
is sent, and a read whose AR handshake follows that response sees the new value.
When a read and a write are accepted in the same cycle, the write is performed
first. Responses are OKAY or SLVERR, and a read answered with SLVERR returns 0.
The cases that return SLVERR are listed in `Refused accesses`_.

Interrupts
~~~~~~~~~~

``irq_o[r]`` is high while ring *r* has ``IRQ_STATUS.PUBLISH`` set and
``CONTROL.IRQ_ENABLE`` set. The line is a level, and software clears it by
writing 1 to ``IRQ_STATUS.PUBLISH``.

Ingress
-------

Each MAC port is parsed by its own ``hfh_rx_parse``. A frame is accepted when it
is Ethernet II with at most one 802.1Q tag, carries IPv4 with or without
options, is not a fragment, passes the IPv4 header checksum, carries UDP, and
its destination address and UDP destination port match an entry of the port's
group table. The UDP checksum is not checked. The destination MAC address, the
source addresses and the VLAN ID are not checked.

An accepted frame forwards its UDP payload, which is the UDP length less 8
bytes, to framing together with the channel and line of the matching entry and
the timestamp of the frame. Bytes after the UDP length (Ethernet padding, FCS)
are ignored. The timestamp is ``time_i`` in the cycle in which the first beat of
the frame is accepted.

Frame checks
~~~~~~~~~~~~

In the table, L2 is 18 when bytes 12 and 13 of the frame are 0x8100 and 14
otherwise, IHL is the IPv4 header length in 32-bit words, and a frame's length
is its byte count up to ``tlast``. Every dropped frame is counted once, under the
first row in this order whose condition holds, in the drop counter of its port
(``PORT.DROP_*``).

=====  ===============  ===============================================================================
Order  Reason           Condition
=====  ===============  ===============================================================================
1      ``DISABLED``     ``GLOBAL.CONTROL.ENABLE`` or the port's ``CONTROL.ENABLE`` is 0 at the first beat
2      ``MAC_ERROR``    ``tuser`` is set on the last beat
3      ``RUNT``         the frame is shorter than L2 + 20 bytes
4      ``NOT_IPV4``     the EtherType at bytes L2-2 and L2-1 is not 0x0800, or the IPv4 version is not 4
5      ``LENGTH``       IHL is below 5
6      ``RUNT``         the frame is shorter than L2 + 4 x IHL + 8 bytes
7      ``CHECKSUM``     the ones' complement sum of the 4 x IHL header bytes is not 0xFFFF
8      ``FRAGMENT``     the More Fragments flag is set or the fragment offset is not 0
9      ``NOT_UDP``      the IPv4 protocol is not 17
10     ``LENGTH``       the total length is below 4 x IHL + 8, the UDP length is 8 or less,
                        or the UDP length exceeds the total length less 4 x IHL
11     ``NO_GROUP``     the group table has no entry for (destination address, UDP destination port)
12     ``LENGTH``       the frame is shorter than L2 + 4 x IHL + UDP length bytes
=====  ===============  ===============================================================================

A second 802.1Q tag, or an S-tag, fails row 4 because the EtherType read at
L2-2 is not 0x0800. Rows 2 and 12 can apply to a frame whose payload has already
been forwarded, because the block forwards payload as it arrives. Such a frame
is counted under ``MAC_ERROR`` or ``LENGTH``, and framing treats its last beat
as an error (see `Framing errors`_). A frame that passes every row is counted
in ``PORT.FRAMES``.

No maximum frame length is enforced, so a 9,018-byte jumbo frame is accepted
like any other.

After reset each port discards beats up to and including the next ``tlast``
without counting them, because it cannot tell whether a frame started in reset.

Group table
~~~~~~~~~~~

Each port has its own group table of 64 sets of four ways and an 8-entry stash.
An entry holds a key (IPv4 address, UDP port), a channel and a line (0 for A,
1 for B). Keys are unique within a table. The set of a key is a 6-bit XOR fold
of the 48-bit value K = {address[31:0], udp_port[15:0]}::

    set = K[5:0] ^ K[11:6] ^ K[17:12] ^ K[23:18] ^ K[29:24] ^ K[35:30] ^ K[41:36] ^ K[47:42]

For the group 239.10.4.12 (address 0xEF0A040C) and port 31012 (0x7924), K is
0xEF0A040C7924 and the set is 0x23. With ``CFG.group_sets`` = 2\ :sup:`b` for
another *b*, K is folded in *b*-bit slices from bit 0, and the last slice is
zero-extended.

==========  ============================================================================================
Command     Effect and status
==========  ============================================================================================
insert      ``GROUP_DUPLICATE`` if the key is present. Otherwise the entry goes into the lowest free way
            of its set, else the lowest free stash entry, and the status is ``GROUP_OK``. With both full
            the status is ``GROUP_FULL``.
delete      removes the entry of the key and returns ``GROUP_OK``, or ``GROUP_MISSING`` if absent
lookup      returns ``GROUP_OK`` with the entry's channel and line, or ``GROUP_MISSING``
==========  ============================================================================================

An entry in the stash stays there after a way of its set frees up. A frame is
looked up once, when its UDP destination port has arrived. Commands run in
cycles between frame lookups, and the outcome of a command that meets a lookup
is given in `Concurrency`_. Commands are issued through the port registers (see
`Port block`_), where the register block also refuses an insert that would
break the pair rule with status ``PAIR``.

Both lines of a channel must be mapped on ports of one pair, ports 0 and 1
(lane 0) or ports 2 and 3 (lane 1), because a channel is sequenced in the lane
of its pair. A channel may have several entries, on one port or on both ports
of its pair.

Framing
-------

Each port, and the recovery stream, has an ``hfh_frame`` that splits packets
into messages with the framing profile of the packet's channel. There are eight
profiles. The profile is read when a packet starts and holds for the whole
packet.

Profile fields
~~~~~~~~~~~~~~

Offsets of header fields count from byte 0 of the UDP payload (of the response
packet on the recovery stream). The offset of the length field counts from the
first byte of each message.

========================  ====  ===============================================================
Field                     Bits  Meaning
========================  ====  ===============================================================
``header_bytes``          8     bytes of the packet header, and the offset of the first message
``session_offset``        8     offset of the session id
``session_bytes``         4     width of the session id, 0 to 10 (0 means no session id)
``session_big_endian``    1     byte order of the session id (no effect, see below)
``sequence_offset``       8     offset of the sequence number
``sequence_bytes``        4     width of the sequence number, 1 to 8
``sequence_big_endian``   1     1 if the most significant byte comes first
``count_offset``          8     offset of the message count
``count_bytes``           2     width of the message count, 0 to 2 (0 means no count field)
``count_big_endian``      1     byte order of the message count
``length_offset``         8     offset of the length field within a message
``length_bytes``          2     width of the length field, 1 or 2
``length_big_endian``     1     byte order of the length field
``length_adjust``         16    signed, message length = length field + ``length_adjust``
``packet_sequencing``     1     0 if the sequence number counts messages, 1 if it counts packets
``first_sequence``        64    expected sequence of a new session
========================  ====  ===============================================================

Every header field must lie inside the header, and the length field must lie
inside the smallest message. Session ids are compared as byte strings, so
``session_big_endian`` has no visible effect, and records give the id in wire
order.

Messages and positions
~~~~~~~~~~~~~~~~~~~~~~

The first message starts at ``header_bytes``, and each message starts where the
previous one ends. Message bytes include the length field, so a record carries
the message as it was on the wire. With a count field the packet holds that
many messages. Without one, messages run to the end of the payload.

Each message has a 64-bit sequence position. With a sequence field of
*w* = 8 x ``sequence_bytes`` bits, positions are *w*-bit values, arithmetic on
them is modulo 2\ :sup:`w`, and records carry them zero-extended. Position *a*
is below position *b* when (*b* - *a*) mod 2\ :sup:`w` lies in
[1, 2\ :sup:`w-1`).

==================  ==========================================  ==================================
Mode                Position of message *i* (from 0)            Index of message *i*
==================  ==========================================  ==================================
message sequencing  sequence + *i*                              *i*
packet sequencing   sequence                                    *i*
==================  ==========================================  ==================================

The first and the last message of a packet are flagged as first and last in
packet.

A packet with no messages is a heartbeat. It is a packet whose count field is 0,
or without a count field a packet whose payload ends at ``header_bytes``. Its
position is its sequence field, which names the next position of its line, and
it is flagged first and last in packet.

Framing errors
~~~~~~~~~~~~~~

A message is released to sequencing as soon as its last byte has arrived, unless
that byte lies in the beat that ingress flags with an error. The beat that
ingress flags with an error is the last 16-byte payload beat that it passes to
framing, counted from the first byte of the UDP payload, also when the error
arrives in a later beat of padding or FCS. An error ends the packet. The message
in progress and the rest of the packet are dropped, and messages already
released stand. Framing reports the packet once, under the first error it finds
as the bytes arrive, and under the upper row of this table when two are found at
the same point.

==================  ============================================================================
Reason              Condition
==================  ============================================================================
``FRAME_SPLIT``     the payload is shorter than ``header_bytes``, a message or its length field
                    runs past the end of the payload, or a message length is below
                    ``length_offset`` + ``length_bytes``
``FRAME_COUNT``     the payload ends at a message boundary with fewer messages than the count,
                    bytes remain after the count-th message, or a count of 0 comes with bytes
                    after the header
``OVERRUN``         framing cannot keep up with the port, see `Message size`_
error on last beat  a MAC error or truncation reported by ingress (counted there, not here)
==================  ============================================================================

A framing error found in the same beat as an error on the last beat gives way
to it. A framing row is counted in the drop counters of the packet's port, or
of the recovery stream for responses. An error on the last beat is counted only
where it is detected, under ``MAC_ERROR`` or ``LENGTH`` of the port or under
``RESPONSE_ERROR``. A packet whose framing error was found in an earlier beat
than the error beat is therefore counted twice, once under the framing row and
once under the error.

When bytes remain after the count-th message, that message has been released
without the last-in-packet flag. The end-of-session packet of some feeds, which
carries a count of 0xFFFF and no messages, is dropped as ``FRAME_COUNT``. A
packet that ends in error after at least one message was released still closes
its packet in sequencing, as an aborted packet (see `Provisional messages`_).

Message size
~~~~~~~~~~~~

Framing starts at most one message per cycle. A 24-byte message every 24 bytes
at the 25 Gb/s line rate is handled on all four ports at once. Smaller messages
are legal, but the rate is not guaranteed. When a port's framing falls behind
and has no room for the next message, the packet ends there as an error counted
under ``OVERRUN``.

Example profile
~~~~~~~~~~~~~~~

In this example profile 2 is laid out like MoldUDP64. The header is a
10-byte session id, an 8-byte big-endian sequence number and a 2-byte big-endian
message count. Each message starts with a 2-byte big-endian length that counts
the bytes after it.

==================  ==========  ==================================
Register            Value       Fields
==================  ==========  ==================================
``HEADER``          0x00000014  20 header bytes, message sequencing
``SESSION``         0x00010A00  offset 0, 10 bytes
``SEQUENCE``        0x0001080A  offset 10, 8 bytes, big endian
``COUNT``           0x00010212  offset 18, 2 bytes, big endian
``LENGTH``          0x00010200  offset 0, 2 bytes, big endian
``ADJUST``          0x00000002  +2
``FIRST_SEQ_LO``    0x00000001  first sequence 1
``FIRST_SEQ_HI``    0x00000000
==================  ==========  ==================================

A message whose length field is 0x0016 is 24 bytes long.

Sequencing
----------

Ports 0 and 1 feed lane 0, ports 2 and 3 feed lane 1, and recovery responses
join the lane of their channel. Each lane orders the messages of its channels,
drops duplicates, tracks gaps and releases each channel's messages in position
order, once each, to delivery. The rules here are per channel.

Channel state
~~~~~~~~~~~~~

=====================  =======================================================================
State                  Meaning
=====================  =======================================================================
E                      expected position, the next position to deliver
H                      high-water mark, one past the highest position held, delivered or in a gap
session                current session id, and the previous one
epoch                  8-bit count of session starts, in every record of the channel
gaps                   up to four open gaps, sorted ranges inside [E, H)
line health            up or down for line A and line B
=====================  =======================================================================

Every position in [E, H) is either held in the reorder buffer or inside a gap.
A newly enabled channel is unsynchronized with epoch 0.

Arbitration
~~~~~~~~~~~

==========  ====================================================================
Mode        Lines used
==========  ====================================================================
``AB``      first arrival over lines A and B
``A_ONLY``  line A, messages of line B are ignored and not counted
``B_ONLY``  line B, messages of line A are ignored and not counted
==========  ====================================================================

The arrival of a message is the cycle in which its last byte reaches framing. It
follows from the cycles in which the beats of its frame are accepted on the MAC
stream, by the ingress timing rules of the Hibbing-FH architecture
specification, section hfh_rx_parse. Of two messages, the one that arrived first
is judged first, and at equal arrival the one from the lower port. Messages of
one port keep their stream order. This holds at message granularity, so packets
of the two lines that overlap in part are split, and each message goes to the
copy that arrived first. Recovery messages (line R) enter the lane when the lane
has a free slot, and between a recovery copy and a line copy of one position
either may win. Heartbeats follow the same rules as messages.

Judging a message
~~~~~~~~~~~~~~~~~

A message of the current session at position *s* is judged as follows. The
first matching row applies.

==================================================  ========================================================
Case                                                Outcome
==================================================  ========================================================
*s* below E, or in [E, H) and not inside a gap      duplicate, dropped and counted in DUP_A, DUP_B or DUP_R
line R and *s* not inside a gap                     dropped and counted in DUP_R
*s* = E                                             delivered now (cut-through), E advances, and the head
                                                    gap shrinks if *s* was its first position
*s* inside a gap                                    held, the gap shrinks or splits around *s*
*s* at or above H                                   provisional, see below
==================================================  ========================================================

A provisional message is judged again when its packet closes. If *s* is then
still at or above H and not E, the message is held, the gap [H, *s*) is opened,
or the tail gap extended (see `Gaps`_), if *s* is above H, and H becomes
*s* + 1. Held messages are delivered in position order as soon as every gap
below them has closed. No position is delivered twice or out of order within a
session.

A heartbeat at position *s* is delivered as a HEARTBEAT record when *s* = E and
no heartbeat has been delivered since E last moved, and the channel is not
draining held messages. Draining held messages includes the messages of a
provisional packet that leave the buffer after its close. A heartbeat is never
provisional, because its packet is complete when it arrives. A heartbeat above H
opens the gap [H, *s*), or extends the tail gap (see `Gaps`_), and sets H to *s*
when it is judged. Other heartbeats, and heartbeats on line R, are dropped
without being counted.

A message whose session id is the previous session id is stale, dropped and
counted in STALE. A message whose session id is neither the current nor the
previous one starts a session change (see `Session change`_).

Provisional messages
~~~~~~~~~~~~~~~~~~~~

A message whose effect would be a new session, the start of an unsynchronized
channel, or a position at or above H (opening a gap or raising H) is
provisional until its packet closes. A packet closes with its last message, or
with an abort when framing cut it short after releasing at least one message.
A provisional message is held with its effect pending. When its packet closes
without error, the pending messages of the packet are judged again in packet
order, as if they arrived in the cycle of the close, and their effects are
applied. When the packet is aborted, its provisional messages and their effects
are discarded, and their positions stay open for the other line or recovery.
Messages at E of the current session are never provisional. Once a message of
a packet is provisional, the later messages of the packet are provisional too,
except a message at E, which is delivered and makes the packet's earlier
provisional messages duplicates. A packet holds at most 512 provisional
messages. Its later messages that would be provisional are refused and counted
in REFUSED, and their positions stay open. The same holds for the rest of a
packet after one of its provisional messages was refused by the buffer quota.

Both lines can hold a position provisionally, so that the copy of one line
stands when the other line's packet is aborted. A message of port 0 or port 1
that would be provisional asks for its cells and is held as above, also when the
other port of its lane holds an open provisional run of the same channel and
session id that contains its position. In packet sequencing the run contains
every message of its packet. Such a message is a second copy, and the buffer
holds it only beside the rest of the other port's packet (see `Reorder buffer`_).
Where a second copy whose packet has no provisional message yet and no message
refused by the buffer quota would be refused, by the buffer quota, for want of a
fifth gap, or as a packet-sequenced message above index 0 that continues no run
(see `Packet sequencing`_), it is a duplicate instead. The message is dropped
and counted in DUP_A or DUP_B and not in REFUSED, takes no cells, and leaves its
packet as it was, so the port's next message of the packet is judged by this
rule again. Its position is left to the other port's run. A second copy that
continues provisional messages of its own packet and is refused by the buffer
quota is refused with the rest of its packet, as any provisional message. When
the other port's packet is aborted, the positions that its run held stay open
like the rest of that packet, and the copies of them that this port holds
stand. When the other port's packet closes without error first, the provisional
messages of this port at the positions that it filled are duplicates when their
own packet closes. A packet whose last message is dropped by this rule has
closed nothing, so in a session change it does not count as a packet of the new
id from its line. Line R messages are judged without this rule.

As a consequence, when one line's packet holds positions above H, a copy of
those positions from the other line that reaches E first is delivered first,
even if it arrived later.

The first packet of an unsynchronized channel synchronizes it when it closes
without error. E and H are set to the position of the packet's message 0 as its
header gives it (the packet number in packet sequencing), or of the heartbeat,
also when the packet's first provisional message lies above it. The epoch is
raised by one, a SESSION record is delivered, and then the packet's
provisional messages are judged, so a packet whose provisional messages begin at
*p* above E opens the gap [E, *p*).

Gaps
~~~~

A channel has at most four open gaps. A message that would need a fifth gap is
dropped, counted in REFUSED, and its position stays uncovered above H, so a
later message or heartbeat opens a gap over it. Every gap opened above H
increments GAPS, except a gap over a partly delivered packet alone (see
`Packet sequencing`_). Splitting a gap does not. A message or heartbeat above H
extends the tail gap when that gap ends at H and is not lost, and then opens no
gap and leaves GAPS unchanged.

A gap has a window of ``gap_window`` ticks, started when it opens, for the other
line to fill it. The upper part of a split gap starts a window of its own, and
the upper part of a lost gap is lost. In ``A_ONLY`` and ``B_ONLY`` modes, and in ``AB`` mode for a
gap opened while the other line is down, a gap skips its window. When the window
expires, the gap is recovered according to the channel's recovery mode.

=============  ==============================================================================
Mode           Action at window expiry
=============  ==============================================================================
``REQUEST``    retransmission requests, and when the retries are spent the gap is lost
``SNAPSHOT``   retransmission requests, and when the retries are spent a snapshot request,
               and when its retries are spent the gap is lost
``NONE``       the gap is lost
=============  ==============================================================================

While the request ring is disabled, every mode acts as ``NONE``, and a gap whose
request is already out is lost at that request's answer or timeout.

Retransmission
~~~~~~~~~~~~~~

A request names the gap's current range and its session, and is written to the
request ring as a request record (see `Request ring`_). A request times out
after ``request_timeout`` ticks without a response frame flagged LAST. After
each response flagged LAST and after each timeout, the block reads the gap's
current range again and requests what is still missing, so a gap that has grown
or shrunk is requested as it stands. The retry count is ``retries``, so a gap
gets at most ``retries`` + 1 requests of one range. The count starts afresh for
a new gap, and whenever the gap's range changed since the last request, because
some of its positions were filled or it grew. A gap that closes frees its
request context, and late responses to it are dropped.

Recovered messages enter the lane as line R and are judged like other messages.
Each one that is delivered increments RECOVERED.

Snapshots
~~~~~~~~~

A snapshot is requested only for the head gap, and a gap that is not the head
waits until it is. The response is a run of snapshot messages between a
response frame flagged SNAP_BEGIN and one flagged SNAP_END, and every frame of
it carries the snapshot sequence *q* (see `Recovery responses`_). When the frame flagged SNAP_BEGIN is accepted, a
SNAP_BEGIN record names the replaced range [E, *q*]. Snapshot messages are then
delivered as SNAP_MESSAGE records in arrival order, with the positions their
packets give them. Held messages stay held meanwhile. When the frame flagged
SNAP_END closes, a SNAP_END record is delivered, E is set to the larger of E and
*q* + 1, H to at least *q* + 1, gaps and held messages below *q* + 1 are discarded without
records, and delivery continues from E. A snapshot whose frames stop before
SNAP_END is continued by a request of kind SNAPSHOT_CONTINUE under the same
retry rules.

Lost gaps
~~~~~~~~~

A gap marked lost waits until it is the head gap and no held run is draining.
The block then delivers a GAP record naming the gap's exact range [*a*, *b*],
sets E to *b* + 1, delivers the run held behind it, and increments LOST.
Positions of the lost range that arrive later are duplicates.

Session change
~~~~~~~~~~~~~~

A session change starts only after a packet carrying the new id has closed
without error. In ``A_ONLY`` and ``B_ONLY`` modes the change starts at once. In
``AB`` mode the old session stays open until the other line also delivers a
packet of the new id that closes without error, the ``gap_window`` expires
(counted from the first packet of the new id), or the other line is down. The
old session is served normally meanwhile, and messages of the new id from
either line are held as provisional messages of the new session. A message
whose id is neither the old, the previous nor the new one is stale during this
hold.

A line can be behind the current session when it has not carried that session
since it became current. A line has carried it once one of its packets of that
id closed without error, or one of its heartbeats of that id was taken. When a
channel synchronizes, only the line that synchronized it has carried the
session, and after a change only the line that started it, until a packet of
the new id from the other line closes. A packet or heartbeat of a new id from a
line that is behind is stale, dropped and counted in STALE, and starts no
session change. In ``A_ONLY`` and ``B_ONLY`` modes, and in ``AB`` mode while
the other line is down, a line is never behind. Session ids have no order, so
without this rule a channel that synchronized on the newer session while its
other line still carried the older one would change back to the older session
and then drop the newer one as stale.

The change then runs in this order.

1. Every open gap of the old session is marked lost and reported in position
   order as a GAP record, and the runs between the gaps are delivered. A
   snapshot still arriving is abandoned without a SNAP_END record when its
   context is freed in step 2, and the gaps it was to replace are reported lost
   here with the others.
2. The channel's recovery contexts are freed, and responses still on their way
   are dropped.
3. The old id becomes the previous id, the epoch is raised by one, and E and H
   are set to ``first_sequence`` of the channel's profile.
4. A SESSION record names the new id, with ``first_sequence`` as its position.
5. The held messages of the new session are judged in the order in which their
   packets closed. A heartbeat of the new id that closed during the hold opens
   a gap below its position as usual, but is not delivered as a HEARTBEAT
   record when it lies at E.

Positions of the old session above H are not reported, because the block has no
knowledge of them.

Line health
~~~~~~~~~~~

A line is down after ``line_timeout`` ticks without a packet of that line for
the channel, and up again at its next packet. Heartbeats count as packets. Each
change from up to down increments LINE_DOWN. A ``line_timeout`` of 0 keeps both
lines up. Both lines of a newly enabled channel start up, and their timeouts
count from the commit event. Line health is tracked in every arbitration mode.

Packet sequencing
~~~~~~~~~~~~~~~~~

With a profile that counts packets, positions are packet numbers. First arrival
is judged per packet, gaps and GAP records name packet numbers, and a packet
that was cut short on the winning line is completed by index from the other line
or by recovery. A quota refusal inside a packet discards the messages of that
copy held so far, so the packet number stays missing and is recovered whole, or
completed by index where an earlier copy left part of it held (see below).

Within packet E the messages are delivered in index order. A message of packet
E whose index lies above the next expected index is refused and counted in
REFUSED while no message of packet E has been delivered, so the packet stays
missing and is completed by the other line or recovered whole. Once part of
packet E has been delivered, such a message is a duplicate, because the packet
is then completed by index from the next expected message. The exception is a
message that continues a provisional packet of its line. That packet stays
provisional when the other line delivers part of it meanwhile, and its close
delivers its messages from the next expected index.

When a copy of packet E of the current session ends in error after releasing at
least one message (an aborted packet, see `Framing errors`_), from line A, line
B or line R, while packet E is partly delivered and no gap covers it, the gap
[E, E] is opened at once and H becomes E + 1. Likewise, while packet E is
partly delivered and no gap covers it, a heartbeat or a packet at a position *s*
above E opens the gap [E, *s* - 1] when it is judged, as a position above H
does otherwise. The gap has its window like any other gap, so the rest of
packet E is requested when the window expires, and a message of packet E with
the next expected index completes it by index, from the other line or from the
answer. Messages of packet E below the next expected index are duplicates and
are counted in DUP_A, DUP_B or DUP_R. When the gap is lost, its GAP record
follows the delivered messages of packet E and names the gap's range [E, *b*],
E moves to *b* + 1 with the index at 0, and later messages of packet E are
duplicates. The same holds for a copy of a packet of the lost range that is still
arriving when the gap is lost. A gap that covers only a partly delivered packet E does not
increment GAPS, because it only bounds the wait for a packet that has started.

A packet inside a gap leaves the gap only when its last message is held. When a
copy of a packet of the current session inside a gap ends in error after
releasing at least one message, from line A, line B or line R, the released
messages are held and stand, and the packet's position stays inside a gap as
that gap's first position, with the index after the last held message as the
packet's next expected index. Where the position lay above the gap's first
position, the gap splits below it, as for any message inside a gap. A split
that would need a fifth gap refuses the released messages, which are counted in
REFUSED, and the packet stays missing whole. A copy inside a gap that skips an
index ends at the skip in the same way: its messages before the skip stand, and
its later messages are refused and counted in REFUSED. A later copy of the packet
from any line completes it by index. Its messages below the next expected index are
duplicates and are counted in DUP_A, DUP_B or DUP_R, and the rest are held as
above, so a copy that ends the packet closes the position and one that ends in
error again raises the next expected index. Once the gaps below it have closed,
the held messages are delivered and the packet is partly delivered at E, with
the gap still covering it. The rest is then completed by index or recovered as
for packet E above, and a GAP record that names the packet lost follows its
delivered messages.

Every record of the channel that sequencing releases carries the
packet-sequencing flag, and message records carry their index.

A packet at or above H is provisional from its message 0, and so are the first
packet of an unsynchronized channel and the first packet of a new session id. A
message of such a packet whose index is above 0 and whose packet holds no
provisional message of its port is refused and counted in REFUSED, so the
packet stays missing, and an unsynchronized channel is synchronized by a later
packet. This happens when the quota refused the packet's message 0, when a
channel starts in the middle of a packet, and when message 0 was a duplicate of
the other line's run (see `Provisional messages`_) and that run was then
aborted. While the other line's open run holds the packet, the message is a
duplicate instead.

Reorder buffer
~~~~~~~~~~~~~~

Held messages are kept in a shared buffer of ``CFG.num_cells`` cells of 64
bytes. A held message takes max(1, ceil(length / 64)) cells. The committed count
is the sum over channels, disabled ones included, of the larger of each
channel's use and its reservation. A channel's holds are always granted up to
``reserve_cells``. Above it, a hold of *k* cells by a channel with use *u* is
granted only while *u* + *k* is at most ``reserve_cells`` + ``cap_cells`` and
the committed count plus the growth of the channel's share,
*u* + *k* - max(*u*, ``reserve_cells``), is at most the total. A freed cell
counts for later holds from the second cycle after its free, and a raised
``reserve_cells`` or ``cap_cells`` applies to holds from the second cycle after
its commit event.

A second copy (see `Provisional messages`_) is held only where the channel can
also hold the rest of the other port's packet, so that the second copy never
takes room that the copy holding the position first may still need. Its hold of
*k* cells is granted only where a hold of *k* + *r* cells would be granted by
the rules above, and it takes *k* cells. *r* is the flit bound of the other
port's packet in progress (see `Ring queues`_) less the cells of the messages of
that packet judged before the second copy, held or not, and at least 0. The
packet is no longer in progress after its last message or its abort. Where the
flit bound is 255 or more, *r* has no bound and the second copy is refused. A copy
that one line brings whole is therefore lost to a cut copy on the other line
only where the channel's reservation, cap and the free cells cannot hold it
beside that bound.

A lowered setting applies to holds at most ``CFG.num_channels`` + 1 cycles after
its commit event (65 cycles in the full configuration), also for a channel that
asks for cells in every cycle. The reservation then falls to the larger of
``reserve_cells`` and the channel's use, and the cap to the larger of
``cap_cells`` and the use above the reservation, where the use counts a hold
asked in that cycle. Both keep following the use down at least once every
``CFG.num_channels`` cycles until they reach the committed values. Holds are
checked against the reservation and cap as they fall, not against the committed
values, and the committed count takes the same reservation.

The cells are spread over banks, and the two lanes must write distinct banks in
a cycle. A hold is therefore also refused, within its reservation too, when the
free cells outside the bank holding the most free cells would not cover every
cell granted and not yet written, unless the other lane has no cell left to
write. It refuses only while the free cells not yet promised to granted holds
are fewer than the free cells of one bank plus the hold, which in the block
happens only near the total. The exact timing of this rule is that of hfh_buf
in the architecture document.

A refused message is dropped and counted in REFUSED. A refused position inside
a gap stays in it, so it is recovered like any other loss. A refused position at
or above H stays uncovered above H, as for a fifth gap, until a later message or
heartbeat opens a gap over it. The buffer never stalls ingress.

A message at E that fills the head gap of a channel that is not draining is
delivered without entering the buffer, so recovery does not wait for buffer
space. When the head gap closes, the run behind it drains in position order, and
the channel is draining until the run is empty. Messages arriving at E
meanwhile, recovered ones included, join the end of the drain and need quota
like any other hold. A drain pauses while a ring subscribed to the channel, that
has host space, has a queue more than half full. A paused drain still releases
one cell of its run for every cell that joins it, so the channel's own arrivals
pass at their rate and an overloaded ring drops them at delivery. A ring that
writes no record for 2,048 cycles no longer pauses drains, and a paused drain
releases at least one message in every 1,024 cycles, so every drain ends in
bounded time. Live messages of other channels never wait for a drain.

A disabled channel is flushed. Its held messages are discarded without records,
its cells are freed, its contexts are freed, and its later messages are dropped
without being counted.

Invariants
~~~~~~~~~~

* Per channel and ring, positions rise by exactly one from record to record, or
  a GAP record names the exact missing range.
* No message is delivered twice.
* Allocated plus free cells equal ``CFG.num_cells``, and no channel holds more
  than its reservation plus its cap.
* No published pointer covers a write that has not received its response.

Delivery
--------

Subscriptions
~~~~~~~~~~~~~

Each channel has a ring mask, bit *r* for data ring *r*, and for each ring a
set of urgent kinds, bit *k* for record kind *k*. Each item a channel releases
is copied to each enabled ring in its mask. A record's urgent flag is the urgent
bit of its kind for its ring. A ring that counts heartbeats and gaps as urgent
has urgent kinds 0x0C.

When a ring joins a channel's mask, it receives that channel's items from the
next item boundary on, with no GAP record before the first.

Ring queues
~~~~~~~~~~~

Each data ring has a queue per lane of ``CFG.queue_beats`` (128) flits. An item
takes one flit per 64 bytes of payload, and at least one. An item fits a ring
when its queue has room for all its flits when it starts, and its record bytes
are at most half the ring size less 32 (the rule of `Geometry and pointers`_),
for example 2,016 bytes in a 4 KiB ring. An item that does not fit is dropped for that
ring alone, and ``RING.DROPS`` counts it. Items of other rings and channels are
not affected, and the queues never hold up sequencing. A message longer than
8,192 bytes never fits a queue and so is never delivered.

For each channel and ring, delivery keeps the next expected position and the
epoch. When a MESSAGE, HEARTBEAT, GAP or SNAP_BEGIN item of that channel is
written to the ring with a position above the expected one, a GAP record naming
the missed positions is written just before it. SNAP_MESSAGE and SNAP_END items
are not checked. The GAP record and the item are written together or both
dropped. After an item the expected position becomes the value in this table,
except that within an epoch it never moves backwards.

===============  ==================================================================
Item             Expected position after it
===============  ==================================================================
MESSAGE          position + 1 (in packet sequencing, packet number + 1 after the
                 last message of the packet)
HEARTBEAT        its position
GAP              last position of the range + 1
SESSION          its position, and the expectation restarts without a GAP record
SNAP_BEGIN       its position
SNAP_END         snapshot sequence + 1
===============  ==================================================================

The expectation also restarts without a GAP record when an item's epoch differs
from the stored one, and when the ring is enabled. GAP records made here have
line 3, flag bit 4 (delivery drop) set and the packet-sequencing flag clear, and
their timestamp is ``time_i`` when they are read from the queue for writing. A
ring drops whole packets of a channel that uses packet sequencing, deciding at
the packet's first message, which reserves room for the packet's flit bound, and
then its GAP record names packet numbers. The flit bound is the packet's payload
(the UDP payload, or the packet of a response frame) in 64-byte flits, rounded
up, plus its message count, or without a count field plus its payload bytes
divided by the largest power of two not above ``length_offset`` +
``length_bytes``, rounded down. A packet that is cut short returns the room it
did not use at the channel's next item, or when the channel is disabled. A
message of the packet that arrives after that return is charged on its own and
cuts the packet when it does not fit. Because any one message of a packet can be
as long as the packet's flit bound, a packet whose bound x 64 + 32 exceeds the
ring's record limit is dropped whole at its first message. A ring that drops any
item between SNAP_BEGIN and SNAP_END drops the rest of the snapshot, and before
its next item writes a GAP record naming the replaced range.

Scheduler
~~~~~~~~~

One record is chosen at a time, and a record of several flits is written
before the next one is chosen. Classes are served in this order.

1. Urgent. Data rings whose queue holds an urgent record, and the request ring
   while it holds a record, in round robin by ring index with the request ring
   after ring 15. Each ring has an urgent token bucket that gains
   ``URGENT_RATE`` bytes per tick, and a ring is served in this class while its
   bucket is positive.
2. Guaranteed. Rings whose guaranteed token bucket is positive, in round robin.
   The bucket gains ``MIN_RATE`` bytes per tick.
3. Weighted. Deficit weighted round robin over data rings by record bytes, with
   a quantum of ``WEIGHT`` x ``GLOBAL.QUANTUM`` bytes. A ring keeps its turn
   while its deficit covers its next record, and the next ring's record can
   follow in the cycle the turn moves. A ring of weight 0 takes no share. The
   request ring is not served in this class.

Bytes served in the urgent class are taken from the urgent bucket. Every byte
served, in any class, is taken from the guaranteed bucket, and every byte served
outside the guaranteed class from the deficit, so urgent bytes also count
against the weighted share. The urgent bucket holds at most 16,384 bytes and
never less than -131,072, because one grant can serve more than the bucket
holds. The guaranteed bucket holds at most 16 x ``MIN_RATE`` bytes and never
more than 65,536. A ring whose queues are empty loses its deficit. A ring whose
host space cannot take its next record is skipped in every class (see
`Geometry and pointers`_), so a full ring never holds up the others. In the weighted class a ring
is not skipped while its earlier records wait for the host bus, and its turn waits for them instead,
so the weights and not the bus set the shares when the bus is the limit. Guarantees are stated in record
bytes, and the sum of guarantees is limited by the rate rule of `Refused
accesses`_. The request ring is served only while ``URGENT_RATE`` or its
``MIN_RATE`` is above 0.

Records
-------

A ring holds a sequence of records. Each record is a 24-byte header, the
payload, and zero padding up to the next multiple of 8 bytes. Every word is
little endian. The record bytes are 24 plus the payload rounded up to a multiple
of 8 (``hfh_pkg::record_bytes``).

======  =====  ============================================================================
Offset  Bytes  Content
======  =====  ============================================================================
0       8      length word
8       8      timestamp in nanoseconds
16      8      sequence position
24      n      payload, then zero padding to a multiple of 8
======  =====  ============================================================================

Length word
~~~~~~~~~~~

=======  =========  ===========================================================================
Bits     Field      Meaning
=======  =========  ===========================================================================
15:0     length     record bytes without padding, 24 + payload
19:16    kind       record kind, see the next table
23:20    line       0 line A, 1 line B, 2 line R, 3 made by the block
31:24    flags      bit 0 urgent, 1 first in packet, 2 last in packet, 3 packet sequencing,
                    4 delivery drop, bits 5 to 7 zero
39:32    channel    channel number
47:40    epoch      channel epoch
63:48    index      index of a MESSAGE or SNAP_MESSAGE in its packet, 0 for other kinds
=======  =========  ===========================================================================

Kinds
~~~~~

======  ================  ========  =============================  =================================================
Code    Kind              Line      Word 2 (position)              Payload
======  ================  ========  =============================  =================================================
0x1     ``MESSAGE``       A, B, R   message position               the message bytes
0x2     ``HEARTBEAT``     A, B      heartbeat position             none
0x3     ``GAP``           3         first missing position         8 bytes, last missing position
0x4     ``SESSION``       3         E of the new session           10 bytes, session id in wire order, zero filled
0x5     ``SNAP_BEGIN``    R         first replaced position        8 bytes, last replaced position (*q*)
0x6     ``SNAP_MESSAGE``  R         position from its packet       the message bytes
0x7     ``SNAP_END``      R         snapshot sequence *q*          none
0x8     ``REQUEST``       3         first requested position       32 bytes, see `Request ring`_
0xF     ``WRAP``          0         absent                         absent, the marker is 8 bytes long
======  ================  ========  =============================  =================================================

The timestamp of MESSAGE, HEARTBEAT and SNAP_MESSAGE records is the start of
frame time of the winning copy. For other kinds it is ``time_i`` when the block
made the record. The first-in-packet and last-in-packet flags are set on
MESSAGE, SNAP_MESSAGE and HEARTBEAT records as framing set them, and are 0 on
other kinds. Kind 0 never appears in a ring.

Wrap marker
~~~~~~~~~~~

A record never crosses the end of its ring. When the next record would, a wrap
marker is written at the write pointer and the writer continues at offset 0. The
marker is the length word alone with length 8, kind 0xF and every other field 0,
bytes ``08 00 0F 00 00 00 00 00``. The bytes from the marker's end to the ring
end are not written. A record that ends exactly at the ring end is followed by no
marker, and the write pointer becomes 0.

Message record example
~~~~~~~~~~~~~~~~~~~~~~

Channel 12 in epoch 1 receives a one-message packet on line A. The message is
24 bytes at position 1000, its frame started at time 1,000,000,000 ns, and ring 5
does not count MESSAGE as urgent. The record is 48 bytes with no padding.

======  =========================================  ============================================
Offset  Bytes                                      Content
======  =========================================  ============================================
0x00    ``30 00 01 06 0C 01 00 00``                length 48, kind 1, line A, flags first and
                                                   last in packet, channel 12, epoch 1, index 0
0x08    ``00 CA 9A 3B 00 00 00 00``                timestamp 0x3B9ACA00
0x10    ``E8 03 00 00 00 00 00 00``                position 1000
0x18    ``00 16 41 01 02 03 04 05``                message bytes 0 to 7, length field 0x0016
0x20    ``06 07 08 09 0A 0B 0C 0D``                message bytes 8 to 15
0x28    ``0E 0F 10 11 12 13 14 15``                message bytes 16 to 23
======  =========================================  ============================================

Gap record example
~~~~~~~~~~~~~~~~~~

Positions 1001 to 1003 of channel 12 are lost, and ring 5 counts GAP as urgent.
The record made at time 0x3B9B0000 is 32 bytes.

======  =========================================  ============================================
Offset  Bytes                                      Content
======  =========================================  ============================================
0x00    ``20 00 33 01 0C 01 00 00``                length 32, kind 3, line 3, flags urgent,
                                                   channel 12, epoch 1, index 0
0x08    ``00 00 9B 3B 00 00 00 00``                timestamp 0x3B9B0000
0x10    ``E9 03 00 00 00 00 00 00``                first missing position 1001
0x18    ``EB 03 00 00 00 00 00 00``                last missing position 1003
======  =========================================  ============================================

A GAP record for a delivery drop has the same layout with flags 0x10 or 0x11.

Rings
-----

Geometry and pointers
~~~~~~~~~~~~~~~~~~~~~

A ring occupies 2\ :sup:`SIZE_LOG2` bytes from ``BASE``, with ``SIZE_LOG2``
from 12 to 30 (4 KiB to 1 GiB) and ``BASE`` aligned to 4 KiB. The write pointer
(block) and the read pointer (host) are byte offsets in [0, size), and both are
multiples of 8. With used = (write - read) mod size, equal pointers mean an
empty ring. Enabling a ring sets its write pointer, read pointer, published
pointer and publish count to 0.

A record of *n* record bytes is taken for a ring when used + promised + 2 x
*n* - 8 is at most size - 64, where promised counts the same sum for the
records already taken and not yet written, and 2 x *n* - 8 is the record plus
the largest wrap skip it can cause. When the record does not fit before the ring
end, the wrap marker is written first and the record follows at offset 0. So the
ring never fills completely, and a record of at most (size - 56) / 2 bytes
always fits once the host has caught up. A record is written when all its bytes
have been placed into bursts or into the staging block, and the write pointer
then moves past it.

The host consumes records from its read pointer up to the published pointer and
writes its new read pointer to ``READ_POINTER``. Bits 2:0 and the bits at and
above ``SIZE_LOG2`` of that write are ignored. The block does not check the
value against the published pointer.

Bursts
~~~~~~

A burst writes a contiguous range [*a*, *b*) of ring offsets that lies within
one 256-byte block of the ring. Its address is ``BASE`` + *a* rounded down to
64, it has one beat for each 64-byte line that the range touches, and its
strobes are set for the bytes of the range and no others. Every record byte, padding
byte and wrap marker byte is written once. Bursts of a ring use the ring's AXI
ID, and W beats follow AW order.

===============  ===================================================================================
Mode             Burst issue
===============  ===================================================================================
low latency      A burst is issued as soon as its records are complete and a write slot is free.
                 Records already waiting are packed into it, a free slot goes to the ring with the
                 oldest waiting record, and issue may be paced so that short bursts leave slots for
                 other rings.
write combining  Record bytes are staged in a 256-byte block per ring. The block is issued when it is
                 full, when a publish is due, or ``COMBINE_TIMER`` ticks after its first byte was
                 staged. The next records continue in the same block with their own strobes.
===============  ===================================================================================

A ``COMBINE_TIMER`` of 0 disables the timer, so a staged block then waits for
the block to fill or for a publish.

Publish
~~~~~~~

A publish tells the host how far the ring is valid. It starts on exactly three
rules, those of the ring buffer in "A Dynamic Hardware Architecture for Future
Networks", section 2.4.3 Ring Buffer.

1. Timer. A timer starts at the first record written after the previous publish
   started, and the publish starts when it expires after ``PUBLISH_TIMER``
   ticks. A value of 0 disables this rule.
2. Free space. After a record is written, size - used is below ``THRESHOLD``.
   A value of 0 disables this rule. Once the rule has started a publish it
   rests until the host writes a new value to ``READ_POINTER``, because until
   then the host has not answered that publish, and records written meanwhile
   do not start one. When the rule wakes and a record written while it rested
   is not yet covered by a started publish, a publish starts if size - used,
   taken with the new read pointer, is still below ``THRESHOLD``. A nonzero
   value below twice the largest record the ring can hold plus 56 is refused
   (VALUE). A record needs its own bytes, its largest wrap skip (its bytes less
   8) and the 64 bytes that always stay free, so at this floor a ring whose
   next record does not fit has already published every record it holds, or
   publishes the rest when the host next moves its read pointer. The largest
   record is the smaller of 8,216 bytes and half the ring size less 32, so the
   floor is 4,088 bytes for a 4 KiB ring and 16,488 bytes from 32 KiB up.
3. Urgent. A record with the urgent flag is written.

A publish takes as its target the write pointer at the moment it starts. It
waits until every burst holding bytes below the target has its write response,
and then writes the 8-byte writeback value to ``WRITEBACK`` with the ring's AXI
ID. The value is
little endian, with the write pointer in bytes 0 to 3 and the publish count in
bytes 4 to 7. The publish count is the number of publishes since the ring was
enabled, including this one, so the first writeback carries 1. Rules that fire
while a publish waits are collected into the next publish, which starts and
takes its target when the waiting one is issued, so every rule that fires is
covered by a writeback within two write latencies. A writeback does not wait
for the response of the ring's previous writeback. Writebacks of a ring are issued in order,
and ``PUBLISHED_POINTER`` holds the pointer of the last one issued. A publish
never covers a burst whose write response was an error.

The writeback is a one-beat burst with strobes on its 8 bytes. When its
response arrives, ``IRQ_STATUS.PUBLISH`` is set (see `Interrupts`_). ``WRITEBACK`` must be 8-byte aligned and
outside every ring.

Write errors
~~~~~~~~~~~~

A write response of SLVERR or DECERR to any burst of a ring, writeback included,
sets the matching bit of the ring's ``ERROR_STATUS`` and stops the ring. The
ring then behaves as if software had disabled it, and ``CONTROL.ENABLE`` reads
0. No AW of the ring becomes valid later than two cycles after the handshake of
the failing response. The ring stays stopped until software enables it again,
which is allowed while the error bit is still set. A stopped ring keeps
``irq_o`` low from the second cycle after the handshake of the failing response
until it is enabled again, even while ``IRQ_STATUS.PUBLISH`` is set, and a writeback response that
arrives after the error does not set ``IRQ_STATUS.PUBLISH``.

Request ring
~~~~~~~~~~~~

Ring 16 carries request records from the recovery unit to the host, which
passes them to the feed's retransmission server. It has the same registers and
rules as a data ring, except that it has no subscriptions or queues, its records
are always urgent, they wait for space instead of being dropped, and the ring is
served in the urgent class. A request record has kind REQUEST, line 3, the
urgent flag alone as its flags, the channel and epoch of the gap, and a 32-byte
payload.

======  =====  =========================================================================
Offset  Bytes  Content
======  =====  =========================================================================
0       8      length word, length 56, kind 0x8
8       8      ``time_i`` when the request was made
16      8      first position of the requested range
24      8      last position of the requested range
32      1      request context, 0 to ``CFG.num_contexts`` - 1
33      1      generation of the request
34      1      request kind, 0 RETRANSMIT, 1 SNAPSHOT, 2 SNAPSHOT_CONTINUE
35      1      zero
36      4      credit, the most response bytes the block accepts for this request
40      10     session id, in wire order, zero filled
50      6      zero
======  =====  =========================================================================

A request takes the lowest free context. A context freed while a response frame
for it is arriving is free again once that frame has ended. Each context keeps an 8-bit
generation, reset to 0, that is incremented before each request it carries, so
the first request of a context after reset carries generation 1. A request
record that leaves after its context was freed also uses up a generation, so a
response to it is counted as ``RESPONSE_GENERATION`` once the context is reused.

The credit is 24 bytes for each unit of the response buffer of the channel's
lane that the request reserves, where a unit is one message descriptor and one
64-byte beat. Each lane buffer has 1,024 units, and 32 of them are kept for
frames still on their way. A retransmission of a range of *m* positions asks
for 5 x *m* + 4 units, at least 24 and at most 224. A retry of an unchanged
range and a snapshot ask for 224. A request waits until its lane can give it
what it asks for, or 88 units when it asks for more, and then reserves what it
asked for or all the lane can give, whichever is less. A credit therefore lies
between 576 and 5,376 bytes, and between 2,064 and 5,328 bytes for a snapshot,
which keeps two units for its SNAP_BEGIN and SNAP_END records. A server must
split its answer into frames that stay within the credit.

A message longer than the credit of its request less 16 bytes and the packet
header (540 bytes with a 20-byte header in the smallest credit) is carried only
by the retry of an unchanged range, so a channel with such messages needs
``retries`` of at least 1. The same holds for a channel with packet
sequencing, whose positions count packets.

Recovery responses
------------------

The server answers on ``recovery_axis_i``. Each response frame starts with a
16-byte header beat and continues with one packet of the channel's profile.

======  =====  ==========================================================================
Offset  Bytes  Content
======  =====  ==========================================================================
0       1      magic and version, 0xA1
1       1      request context
2       1      generation
3       1      flags, bit 0 LAST, bit 1 SNAP_BEGIN, bit 2 SNAP_END, other bits zero
4       2      packet length in bytes, little endian
6       2      zero
8       8      snapshot sequence *q*, little endian, in every frame of a snapshot,
               otherwise zero
16      n      the packet, framed like the UDP payload of the channel
======  =====  ==========================================================================

The start of frame time of a response frame, which its MESSAGE and
SNAP_MESSAGE records carry, is ``time_i`` in the cycle in which its header beat
is accepted. LAST marks the final frame of the response to one request. A
frame flagged LAST with packet length 0 carries no packet. It ends the request
once sequencing has taken every message of the frames accepted before it. Bytes after the
packet length are ignored. For the credit, a frame counts 16 + packet length
bytes. A server answers a retransmission request from its first position on,
splits the answer into frames that stay within the credit, and sets LAST on the
final frame, which may leave the range incomplete.

A response frame is dropped whole, and counted in the recovery counters of the
global block, under the first row that applies.

=============================  ============================================================
Counter                        Condition
=============================  ============================================================
``RESPONSE_FORMAT``            the frame is shorter than 16 bytes, or byte 0 is not 0xA1
``RESPONSE_CONTEXT``           the context is free
``RESPONSE_GENERATION``        the generation is not the context's current one
``RESPONSE_CREDIT``            the frame would take the request's bytes beyond its credit
``RESPONSE_SESSION``           the packet's session id is not the channel's current one
``RESPONSE_ERROR``             ``tuser`` on the last beat, or the frame is shorter than
                               16 + packet length
=============================  ============================================================

The session id is compared on each message of the packet as framing releases it,
with the session that the request named. A frame whose id differs loses every
message and is counted once, at its first message. A frame that passed the
earlier rows takes its bytes from the credit even when its session fails. Once
sequencing has taken the last message of the frame flagged LAST, or the request
has timed out, no credit is left, so further frames of that request are dropped
as ``RESPONSE_CREDIT``. The same holds once an empty frame flagged LAST
has ended the request. ``RESPONSE_ERROR`` can also end a frame whose first
messages have been released, which then stand as with a MAC frame. A frame of a
foreign session that also ends in error is counted under both rows. Framing
errors of response packets are counted in ``RESPONSE_SPLIT``, ``RESPONSE_COUNT``
and ``RESPONSE_OVERRUN``. The credit assumes messages of at least 24 bytes, and
a response of shorter messages can end as ``RESPONSE_OVERRUN`` before it reaches
its credit. A frame is counted in ``RESPONSES`` when its first message or
heartbeat passes the session check, so a frame with no message, or one cut by
framing before its first message, is not counted there. After reset the recovery stream
discards beats up to and including the next ``tlast``.

Registers
---------

The map spans 20 address bits. Every register is 32 bits wide, and bits not
listed read as 0 and ignore writes.

==============  ===================  ===========  ========================================
Block           Base                 Stride       Count
==============  ===================  ===========  ========================================
global          0x00000                           1
port            0x01000              0x100        4
profile         0x02000              0x40         8
channel         0x04000              0x100        ``CFG.num_channels`` (64)
ring            0x10000              0x100        ``CFG.num_rings`` (16), and ring 16 at 0x11000
==============  ===================  ===========  ========================================

=======  ======================================================================================
Access   Meaning
=======  ======================================================================================
RW       read and write
RO       read only, a write to a register whose fields are all RO is refused
WO       write only, reads as 0
W1C      read, and writing 1 clears the bit
=======  ======================================================================================

Every statistics counter is 32 bits, counts up by one per event unless its row
says otherwise, wraps at 2\ :sup:`32`, is cleared only by reset, and is RO.
Software reads differences.

Refused accesses
~~~~~~~~~~~~~~~~

A refused access changes nothing except ``GLOBAL.ERROR_STATUS`` and
``GLOBAL.ERROR_ADDRESS``, and is answered with SLVERR. It sets the bit of
every cause in the table that holds, except that an access to an unmapped
address sets ``UNMAPPED`` alone. ``ERROR_ADDRESS`` holds the byte address of
the access with bits 1:0 cleared.

===============  ==================================================================================
Error bit        Refused access
===============  ==================================================================================
``READ_ONLY``    a write to a register whose fields are all RO
``UNMAPPED``     a read or write of an address that holds no register (SLVERR, not DECERR)
``STROBE``       a write whose ``w_strb`` is not 0xF
``VALUE``        a write of a value outside a field's range, as listed with the field, or a
                 ``COMMIT`` that enables a channel whose profile has ``sequence_bytes`` 0,
                 ``length_bytes`` 0, or a session, sequence or count field ending beyond
                 ``header_bytes``
``BUSY``         a ``GROUP_COMMAND`` while the port's command is busy, a ``COMMIT`` while the
                 channel's commit is pending, or a write setting ``ENABLE`` of a disabled ring
                 while its ``STATUS.ACTIVE`` is still 1
``RATE``         a write that would break the rate rule below
``RESERVE``      a ``COMMIT`` that raises ``reserve_cells`` by more than the total less the
                 committed count, that is new reserve > old reserve + ``CFG.num_cells`` -
                 ``COMMITTED_CELLS``
``RING_STATE``   a write of ``BASE_LO``, ``BASE_HI``, ``SIZE_LOG2``, ``WRITEBACK_LO``,
                 ``WRITEBACK_HI`` or a change of ``CONTROL.MODE`` while the ring is active, or a
                 ``READ_POINTER`` write while the ring is disabled
``PROFILE_USE``  a write of a profile register while a channel whose committed settings are
                 enabled uses that profile
===============  ==================================================================================

The rate rule bounds the guaranteed service by the rate that 64 outstanding
four-beat bursts sustain at 1 us write latency, 131 Gb/s, which is 51.2 bytes
per cycle. With S the sum of ``MIN_RATE`` + ``URGENT_RATE`` over the enabled
rings, the request ring included, in bytes per tick, the registers must always
satisfy
5 x S <= 256 x ``TICK_PERIOD``. At the reset ``TICK_PERIOD`` of 320 this is
S <= 16,384 bytes per tick. A write of ``MIN_RATE``, ``URGENT_RATE``,
``TICK_PERIOD`` or a ring enable that would break it is refused.

A group insert that would map a channel on ports of both pairs completes with
status ``PAIR`` and is not sent to the port. It is a command status, not a
refused access, and the write of ``GROUP_COMMAND`` itself is answered with OKAY.

Global block
~~~~~~~~~~~~

=======  ==========================  =======  ======  ==========  ==============================================================
Offset   Register.Field              Bits     Access  Reset       Description
=======  ==========================  =======  ======  ==========  ==============================================================
0x000    ``ID``                      31:0     RO      0x48460100  block identifier 0x4846 and version 1.0
0x004    ``CONFIG.CHANNELS``         7:0      RO      CFG         ``CFG.num_channels``
0x004    ``CONFIG.RINGS``            15:8     RO      CFG         ``CFG.num_rings``
0x004    ``CONFIG.CONTEXTS``         23:16    RO      CFG         ``CFG.num_contexts``
0x004    ``CONFIG.PROFILES``         27:24    RO      CFG         ``CFG.num_profiles``
0x008    ``CELLS``                   16:0     RO      CFG         ``CFG.num_cells``
0x010    ``CONTROL.ENABLE``          0        RW      0           accept frames on enabled ports
0x010    ``CONTROL.QUIESCE``         1        RW      0           issue no new bursts
0x014    ``STATUS.IDLE``             0        RO      0           QUIESCE is set and no write is outstanding
0x018    ``TICK_PERIOD``             15:0     RW      320         cycles per tick, 256 to 65,535 (VALUE)
0x01C    ``QUANTUM``                 15:0     RW      512         DWRR bytes per weight unit, 0 refused (VALUE)
0x020    ``URGENT_RATE``             15:0     RW      0           urgent bytes per tick for each ring, the request ring included
0x024    ``RATE_SUM``                21:0     RO      0           S of the rate rule
0x028    ``COMMITTED_CELLS``         16:0     RO      0           committed count of the reorder buffer
0x030    ``ERROR_STATUS.*``          8:0      W1C     0           causes of refused accesses, bits below
0x034    ``ERROR_ADDRESS``           19:0     RO      0           address of the last refused access
0x040    ``REQUESTS``                31:0     RO      0           request records written to ring 16
0x044    ``TIMEOUTS``                31:0     RO      0           requests that timed out
0x048    ``RESPONSES``               31:0     RO      0           response frames accepted
0x04C    ``RESPONSE_FORMAT``         31:0     RO      0           see `Recovery responses`_
0x050    ``RESPONSE_CONTEXT``        31:0     RO      0
0x054    ``RESPONSE_GENERATION``     31:0     RO      0
0x058    ``RESPONSE_SESSION``        31:0     RO      0
0x05C    ``RESPONSE_CREDIT``         31:0     RO      0
0x060    ``RESPONSE_SPLIT``          31:0     RO      0           response packets dropped as FRAME_SPLIT
0x064    ``RESPONSE_COUNT``          31:0     RO      0           response packets dropped as FRAME_COUNT
0x068    ``RESPONSE_ERROR``          31:0     RO      0           see `Recovery responses`_
0x06C    ``RESPONSE_OVERRUN``        31:0     RO      0           response packets dropped as OVERRUN
0x070    ``WRITE_LIMIT.BURSTS``      8:0      RW      256         outstanding bursts, 1 to 256 (VALUE)
0x070    ``WRITE_LIMIT.BEATS``       25:16    RW      512         outstanding beats, 4 to 512 (VALUE)
=======  ==========================  =======  ======  ==========  ==============================================================

``ERROR_STATUS`` bits are ``READ_ONLY`` (0), ``UNMAPPED`` (1), ``STROBE`` (2),
``VALUE`` (3), ``BUSY`` (4), ``RATE`` (5), ``RESERVE`` (6), ``RING_STATE`` (7)
and ``PROFILE_USE`` (8).

Port block
~~~~~~~~~~

Port *p* is at 0x01000 + 0x100 x *p*.

=======  ==========================  =======  ======  ======  ==========================================================
Offset   Register.Field              Bits     Access  Reset   Description
=======  ==========================  =======  ======  ======  ==========================================================
0x00     ``CONTROL.ENABLE``          0        RW      0       accept frames, read at each frame's first beat
0x10     ``GROUP_ADDRESS``           31:0     RW      0       IPv4 destination address of the command key
0x14     ``GROUP_UDP_PORT``          15:0     RW      0       UDP destination port of the command key
0x18     ``GROUP_TARGET.CHANNEL``    5:0      RW      0       channel of an insert, below ``CFG.num_channels`` (VALUE)
0x18     ``GROUP_TARGET.LINE``       8        RW      0       line of an insert, 0 A, 1 B
0x1C     ``GROUP_COMMAND.OP``        1:0      WO      0       1 insert, 2 delete, 3 lookup, 0 no operation
0x20     ``GROUP_STATUS.STATUS``     2:0      RO      0       0 OK, 1 FULL, 2 DUPLICATE, 3 MISSING, 4 PAIR
0x20     ``GROUP_STATUS.CHANNEL``    13:8     RO      0       channel found by a lookup
0x20     ``GROUP_STATUS.LINE``       16       RO      0       line found by a lookup
0x20     ``GROUP_STATUS.BUSY``       31       RO      0       command in progress
0x40     ``DROP_NOT_IPV4``           31:0     RO      0       frames dropped, see `Frame checks`_
0x44     ``DROP_NOT_UDP``            31:0     RO      0
0x48     ``DROP_FRAGMENT``           31:0     RO      0
0x4C     ``DROP_CHECKSUM``           31:0     RO      0
0x50     ``DROP_LENGTH``             31:0     RO      0
0x54     ``DROP_RUNT``               31:0     RO      0
0x58     ``DROP_NO_GROUP``           31:0     RO      0
0x5C     ``DROP_MAC_ERROR``          31:0     RO      0
0x60     ``DROP_DISABLED``           31:0     RO      0
0x64     ``DROP_FRAME_SPLIT``        31:0     RO      0       packets cut short, see `Framing errors`_
0x68     ``DROP_FRAME_COUNT``        31:0     RO      0
0x6C     ``DROP_OVERRUN``            31:0     RO      0
0x80     ``FRAMES``                  31:0     RO      0       frames accepted that ended without error
=======  ==========================  =======  ======  ======  ==========================================================

The drop counter of reason *d* (``hfh_drop_e``) is at 0x40 + 4 x *d*. Writing
``GROUP_COMMAND`` starts the command on the key and target held in the registers
at that moment, and sets ``BUSY``. A write of ``OP`` 0 does nothing. The status
fields are valid when ``BUSY`` has cleared. A command completes within 64 cycles.

Profile block
~~~~~~~~~~~~~

Profile *n* is at 0x02000 + 0x40 x *n*. Every field is RW with reset 0.

=======  ==============================  =======  ======================================================
Offset   Register.Field                  Bits     Profile field and range
=======  ==============================  =======  ======================================================
0x00     ``HEADER.BYTES``                7:0      ``header_bytes``
0x00     ``HEADER.PACKET_SEQUENCING``    8        ``packet_sequencing``
0x04     ``SESSION.OFFSET``              7:0      ``session_offset``
0x04     ``SESSION.BYTES``               11:8     ``session_bytes``, 0 to 10 (VALUE)
0x04     ``SESSION.BIG_ENDIAN``          16       ``session_big_endian``
0x08     ``SEQUENCE.OFFSET``             7:0      ``sequence_offset``
0x08     ``SEQUENCE.BYTES``              11:8     ``sequence_bytes``, 0 to 8 (VALUE)
0x08     ``SEQUENCE.BIG_ENDIAN``         16       ``sequence_big_endian``
0x0C     ``COUNT.OFFSET``                7:0      ``count_offset``
0x0C     ``COUNT.BYTES``                 11:8     ``count_bytes``, 0 to 2 (VALUE)
0x0C     ``COUNT.BIG_ENDIAN``            16       ``count_big_endian``
0x10     ``LENGTH.OFFSET``               7:0      ``length_offset``
0x10     ``LENGTH.BYTES``                11:8     ``length_bytes``, 0 to 2 (VALUE)
0x10     ``LENGTH.BIG_ENDIAN``           16       ``length_big_endian``
0x14     ``ADJUST``                      15:0     ``length_adjust``, two's complement
0x18     ``FIRST_SEQ_LO``                31:0     ``first_sequence[31:0]``
0x1C     ``FIRST_SEQ_HI``                31:0     ``first_sequence[63:32]``
=======  ==============================  =======  ======================================================

A width of 0 in ``SEQUENCE.BYTES`` or ``LENGTH.BYTES`` marks a profile that is
not set up, and a channel cannot be enabled on it. ``first_sequence`` is used
modulo 2\ :sup:`w`.

Channel block
~~~~~~~~~~~~~

Channel *c* is at 0x04000 + 0x100 x *c*. Registers 0x00 to 0x2C are shadows.
They read back what was written and take effect only through ``COMMIT``. Every
shadow resets to 0.

=======  ============================  =======  ======  =====================================================================
Offset   Register.Field                Bits     Access  Description
=======  ============================  =======  ======  =====================================================================
0x00     ``CONTROL.ENABLE``            0        RW      channel enabled
0x00     ``CONTROL.PROFILE``           6:4      RW      framing profile
0x00     ``CONTROL.ARBITRATION``       9:8      RW      0 ``AB``, 1 ``A_ONLY``, 2 ``B_ONLY``, 3 refused (VALUE)
0x00     ``CONTROL.RECOVERY``          13:12    RW      0 ``REQUEST``, 1 ``SNAPSHOT``, 2 ``NONE``, 3 refused (VALUE)
0x04     ``GAP_WINDOW``                15:0     RW      gap window in ticks, 0 skips the window
0x08     ``LINE_TIMEOUT``              15:0     RW      line timeout in ticks, 0 keeps both lines up
0x0C     ``REQUEST_TIMEOUT``           15:0     RW      request timeout in ticks, 0 acts as 1
0x10     ``RETRIES``                   3:0      RW      requests after the first for one range
0x14     ``RESERVE_CELLS``             14:0     RW      reserved cells, at most ``CFG.num_cells`` (VALUE)
0x18     ``CAP_CELLS``                 14:0     RW      cells above the reservation, at most ``CFG.num_cells`` (VALUE)
0x1C     ``RING_MASK``                 15:0     RW      subscribed data rings, bits of absent rings read 0
0x20     ``URGENT_KINDS_0``            31:0     RW      urgent kinds of rings 0 to 3, 8 bits per ring, ring 0 in 7:0
0x24     ``URGENT_KINDS_1``            31:0     RW      urgent kinds of rings 4 to 7
0x28     ``URGENT_KINDS_2``            31:0     RW      urgent kinds of rings 8 to 11
0x2C     ``URGENT_KINDS_3``            31:0     RW      urgent kinds of rings 12 to 15
0x30     ``COMMIT.COMMIT``             0        WO      1 loads every shadow of the channel
0x30     ``COMMIT.PENDING``            1        RO      a commit is being loaded
0x34     ``STATE.SYNCED``              0        RO      the channel is synchronized
0x34     ``STATE.LINE_A_UP``           1        RO      line A is up
0x34     ``STATE.LINE_B_UP``           2        RO      line B is up
0x34     ``STATE.DRAINING``            3        RO      a held run is draining
0x34     ``STATE.GAPS``                6:4      RO      open gaps, 0 to 4
0x34     ``STATE.EPOCH``               15:8     RO      current epoch
0x38     ``CELLS_USED``                14:0     RO      cells the channel holds
0x40     ``MESSAGES``                  31:0     RO      see `Statistics`_
0x44     ``DUP_A``                     31:0     RO
0x48     ``DUP_B``                     31:0     RO
0x4C     ``DUP_R``                     31:0     RO
0x50     ``STALE``                     31:0     RO
0x54     ``REFUSED``                   31:0     RO
0x58     ``GAPS``                      31:0     RO
0x5C     ``RECOVERED``                 31:0     RO
0x60     ``LOST``                      31:0     RO
0x64     ``LINE_DOWN``                 31:0     RO
=======  ============================  =======  ======  =====================================================================

The urgent kinds of ring *r* are bits 8 x (*r* mod 4) + 7 to 8 x (*r* mod 4) of
``URGENT_KINDS_``\ *r*/4, and bit *k* makes kind *k* urgent in that ring. The
``STATE`` and ``CELLS_USED`` registers and the counters reset to 0. A
reservation of 16 KiB and a cap of 128 KiB are 256 and 2,048 cells.

Ring block
~~~~~~~~~~

Data ring *r* is at 0x10000 + 0x100 x *r*, and the request ring at 0x11000.

=======  ============================  =======  ======  =======  =========================================================
Offset   Register.Field                Bits     Access  Reset    Description
=======  ============================  =======  ======  =======  =========================================================
0x00     ``CONTROL.ENABLE``            0        RW      0        ring enabled
0x00     ``CONTROL.MODE``              1        RW      0        0 low latency, 1 write combining
0x00     ``CONTROL.IRQ_ENABLE``        2        RW      0        drive ``irq_o[r]`` from ``IRQ_STATUS``
0x04     ``STATUS.ACTIVE``             0        RO      0        enabled, or disabled with writes still outstanding
0x08     ``BASE_LO``                   31:12    RW      0        ring base, bits 31:12
0x0C     ``BASE_HI``                   31:0     RW      0        ring base, bits 63:32
0x10     ``SIZE_LOG2``                 4:0      RW      12       ring size, 12 to 30 (VALUE)
0x14     ``WEIGHT``                    3:0      RW      1        DWRR weight
0x18     ``MIN_RATE``                  15:0     RW      0, 512   guaranteed bytes per tick, 512 on the request ring
0x1C     ``PUBLISH_TIMER``             15:0     RW      1        publish timer in ticks, 0 disables
0x20     ``COMBINE_TIMER``             15:0     RW      1        combining timer in ticks, 0 disables
0x24     ``THRESHOLD``                 31:0     RW      0        free-space publish threshold in bytes, 0 disables
0x28     ``WRITEBACK_LO``              31:3     RW      0        writeback address, bits 31:3
0x2C     ``WRITEBACK_HI``              31:0     RW      0        writeback address, bits 63:32
0x30     ``READ_POINTER``              31:0     RW      0        host read pointer
0x34     ``WRITE_POINTER``             31:0     RO      0        write pointer
0x38     ``PUBLISHED_POINTER``         31:0     RO      0        pointer of the last writeback issued
0x40     ``IRQ_STATUS.PUBLISH``        0        W1C     0        set when a writeback's response arrives
0x44     ``ERROR_STATUS.SLVERR``       0        W1C     0        a write of the ring got SLVERR
0x44     ``ERROR_STATUS.DECERR``       1        W1C     0        a write of the ring got DECERR
0x50     ``RECORDS``                   31:0     RO      0        see `Statistics`_
0x54     ``BYTES``                     31:0     RO      0
0x58     ``DROPS``                     31:0     RO      0
0x5C     ``PUBLISHES``                 31:0     RO      0
=======  ============================  =======  ======  =======  =========================================================

Writes of ``MIN_RATE``, ``WEIGHT``, the timers, ``THRESHOLD`` and
``IRQ_ENABLE`` take effect at once. The floor of a nonzero ``THRESHOLD`` (see
`Publish`_) follows ``SIZE_LOG2``, so a ``SIZE_LOG2`` write that would leave a
nonzero ``THRESHOLD`` below the floor of the new size is refused (VALUE) as
well.

Configuration commit
--------------------

Channel settings are written to shadows and committed per channel. A write of 1
to ``COMMIT.COMMIT`` checks the shadows (``VALUE``, ``RESERVE``), copies all of
them to the committed set at once, and sets ``PENDING``. Each unit then loads
the committed set at its next message boundary for that channel, which is at
once when the unit has nothing of that channel in progress, so no message is
handled with a mix of old and new settings within a unit. ``PENDING`` clears
when every unit has loaded, which takes at most the time of one packet on each
port. A shadow
write without a commit has no effect on traffic.

==========================  ======================================  ==========================================
Unit                        Settings                                Boundary
==========================  ======================================  ==========================================
framing (each port)         profile                                 start of the channel's next packet
sequencing                  enable, arbitration, recovery mode,     a commit event in the lane, between two
                            line timeout                            messages of the channel
reorder buffer              reserve, cap                            the same commit event
gap timers                  gap window                              gaps opened after the commit event
recovery                    request timeout, retries                requests made after the commit event
delivery                    ring mask, urgent kinds                 start of the channel's next item
==========================  ======================================  ==========================================

Messages judged before the commit event use the old settings, and messages
judged after it use the new ones. A packet that started before the commit is
framed with the old profile, even when its messages are judged after the
commit event. A reservation or cap that is lowered takes effect in the reorder
buffer once the channel's use has fallen to it, and no held message is
discarded for it. A commit that clears ``ENABLE`` flushes the channel at the
commit event (see `Reorder buffer`_), and a commit that sets it leaves the
channel unsynchronized with epoch 0.

Concurrency
-----------

================================================  ================  ===============================================
Requests that meet                                Resource          Outcome
================================================  ================  ===============================================
``READ_POINTER`` write and a publish of the ring  ring pointers     order free, because the writeback value does
                                                                    not depend on the read pointer. The new read
                                                                    pointer is used from the cycle after the write.
``COMMIT`` and traffic on the channel             channel settings  each unit switches at its own boundary, see
                                                                    `Configuration commit`_
two lanes taking the last free cell               buffer quota      lane 0 gets the cell and lane 1's message is
                                                                    refused
group command and a lookup of the same key        group entry       order free, the lookup sees the entry either
                                                                    before or after the command, and each entry
                                                                    is atomic
group insert and a lookup of the same key         group entry       as above, so the frame is dropped as NO_GROUP
                                                                    or mapped by the new entry
ring disable and a grant to that ring             ring writer       bursts whose AW was issued complete, nothing
                                                                    more is written, and no publish is made
statistics read and an increment of the counter   counter           order free, the read returns the value before
                                                                    or after, and no increment is lost
``QUIESCE`` and an urgent publish                 AXI master        a writeback not yet issued waits until QUIESCE
                                                                    clears, and IDLE waits for the response of one
                                                                    already issued
``IRQ_STATUS`` clear and a publish                interrupt status  the publish wins and the bit stays set
``ERROR_STATUS`` clear and a write error          error status      the error wins and the bit stays set
ring enable and the end of a disable              ring state        the enable is refused (BUSY) until
                                                                    ``STATUS.ACTIVE`` reads 0
recovery copy and line copy of one position       channel state     order free, the first judged is delivered and
                                                                    the other is a duplicate
response and a session change of its channel      request context   a response judged after the change is dropped
                                                                    by context or generation, or its messages as
                                                                    stale
``COMMIT`` raising a reservation and other holds  committed count   order free, the check uses the count in the
                                                                    cycle of the write
================================================  ================  ===============================================

Timers, reset and disable
-------------------------

Timers
~~~~~~

A tick is a pulse every ``TICK_PERIOD`` cycles, 1 us at the reset value. A new
``TICK_PERIOD`` applies from the next tick. Timers count ticks, and a
timer of *N* ticks expires at the *N*-th tick after it starts, so its duration
lies between *N* - 1 and *N* tick periods. The publish and combining timers act
in the cycle they expire. The gap window, line timeout and request timeout are
found by a scan and acted on within one tick period after they expire.

Reset
~~~~~

``rst_ni`` is asserted asynchronously. Its release is synchronized in two
stages, so the block is in reset while ``rst_ni`` is low and until the second
rising edge of ``clk_i`` after it rises. The block reset is also ARESETn of the
AXI4 master and the AXI4-Lite slave, so the host side of each must be reset with
it, because bursts in flight are cut.

In reset every ready and valid output is low. This covers ``mac_tready_o``,
``recovery_tready_o``, ``aw_valid``, ``w_valid`` and ``b_ready`` of the master,
and ``aw_ready``, ``w_ready``, ``ar_ready``, ``b_valid`` and ``r_valid`` of the
slave. ``irq_o`` is low as well.

After reset every register holds its reset value, every counter is 0, the group
tables are empty, channels and rings are disabled, contexts are free and every
cell is free. RAM contents are not reset, and nothing depends on them. Requests
outstanding at a reset are void. The recovery source is reset with the block and
answers no request made before the reset. An access in the first cycle after
reset is handled normally. A MAC or recovery beat in that cycle is accepted and
discarded with the rest of its frame, and an AXI4-Lite access is accepted and
answered.

Quiesce
~~~~~~~

Software sets ``QUIESCE`` before a reset of the block alone. The block then
issues no new AW, completes the W beats of bursts already issued, and sets
``STATUS.IDLE`` after the last write response. Ingress and sequencing keep
running, and items that cannot be written are dropped per ring with GAP records
as usual. Clearing ``QUIESCE`` resumes writing.

Disable
~~~~~~~

==========  ==================================================================================
Unit        Effect of clearing its enable
==========  ==================================================================================
port        Frames from the next first beat on are dropped and counted in ``DROP_DISABLED``.
            A frame in progress completes. The group table keeps its entries and commands run.
channel     Takes effect at the commit event. Held messages are discarded without records,
            cells and contexts are freed, and later messages of the channel are dropped
            uncounted. Records already released are delivered.
ring        The ring's queued items are dropped uncounted and it receives no new items. Bursts
            already issued complete, and no publish is made. ``STATUS.ACTIVE`` clears when
            the last response has arrived.
==========  ==================================================================================

Statistics
----------

=========================  ==================================================================================
Counter                    Increments
=========================  ==================================================================================
``PORT.DROP_*``            once per frame or packet dropped for that reason, see `Frame checks`_ and
                           `Framing errors`_
``PORT.FRAMES``            once per frame that passed every check and ended without error
``CHANNEL.MESSAGES``       once per MESSAGE or SNAP_MESSAGE item the channel releases to delivery
``CHANNEL.DUP_A``          once per line A message dropped as a duplicate
``CHANNEL.DUP_B``          once per line B message dropped as a duplicate
``CHANNEL.DUP_R``          once per line R message dropped as a duplicate or outside every gap
``CHANNEL.STALE``          once per message dropped for its session id
``CHANNEL.REFUSED``        once per message refused by the buffer quota, for needing a fifth gap or
                           beyond the provisional limit, and in packet sequencing once per held
                           message discarded with a refused one
``CHANNEL.GAPS``           once per gap opened above H
``CHANNEL.RECOVERED``      once per line R message delivered, snapshot messages included
``CHANNEL.LOST``           once per GAP record made by sequencing
``CHANNEL.LINE_DOWN``      once per change of line A or line B from up to down
``RING.RECORDS``           once per record written, wrap markers excluded
``RING.BYTES``             by the record bytes of each record written, padding included
``RING.DROPS``             once per item dropped for the ring by delivery, up to two in one cycle
``RING.PUBLISHES``         once per writeback issued
``GLOBAL.REQUESTS``        once per request record written to ring 16
``GLOBAL.TIMEOUTS``        once per request that timed out
``GLOBAL.RESPONSE*``       once per response frame, see `Recovery responses`_
=========================  ==================================================================================

Messages of a disabled channel, messages ignored by ``A_ONLY`` or ``B_ONLY``,
heartbeats that are not delivered and frames discarded after reset are counted
nowhere.
