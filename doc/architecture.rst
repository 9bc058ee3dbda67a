Hibbing-FH architecture
=======================

Hibbing-FH takes four 25GbE receive ports, puts the messages of up to 64 sequenced multicast
channels in order with A/B line arbitration and gap recovery, and writes them as records into 16
host rings through a 512-bit AXI4 write master. This document specifies how the block is built. What
is visible at the ports and registers, including the record, request and response formats and the
rules that decide every record byte, is given in the interface specification, and this document
refers to it instead of repeating it.

The block is one synchronous design on the 320 MHz core clock (clk_i) with one active-low
asynchronous reset (rst_ni), whose release the top synchronizes with hfh_reset_sync. The MAC
streams, the recovery stream, the time input and both AXI interfaces are synchronous to clk_i, and
any clock crossing in front of them lies outside the block. Every module takes the configuration
struct hfh_pkg::hfh_cfg_t as its parameter CFG. Field widths are package constants sized for the
full configuration, while depths and counts come from CFG, so make pnr builds 16 channels, 4 rings
and 1,024 cells from the same RTL.

hfh_regs issues tick_i, a one-cycle pulse every TICK_PERIOD cycles, and every timer in the block
counts these ticks. A free-running 16-bit cycle counter (cycle_i) from the top gives hfh_frame the
stamps by which the lane arbiter orders the messages of two ports.

Data flow
---------

Data moves in three stages. Ingress turns frames into messages. Sequencing puts the messages of each
channel in order, once each, and recovers what both lines lost. Delivery copies each channel's
ordered stream to the rings that subscribe to it and writes the records into host memory.

::

    mac 0 --> rx_parse 0 --> frame 0 --+
                                       +--> seq 0 <--> gap 0 --+
    mac 1 --> rx_parse 1 --> frame 1 --+      ^                |
                                              |               buf
    recovery --> recov --> frame 4 --> recov -+ lane buffers   |
                                              |                |
    mac 2 --> rx_parse 2 --> frame 2 --+      v                |
                                       +--> seq 1 <--> gap 1 --+
    mac 3 --> rx_parse 3 --> frame 3 --+

    lane 0 (seq 0) --+
                     +--> fanout --> ring queues --> ring --> AXI4 master
    lane 1 (seq 1) --+                    |          ^  |
                                          +--> sched-+  +--> irq
    recov request records ---------------------------+ (ring 16)

    AXI4-Lite --> regs --> settings, group tables, tick, statistics

Ports 0 and 1 feed lane 0 and ports 2 and 3 feed lane 1. A channel is sequenced in the lane of its
port pair, so both of its lines are mapped on ports of one pair. Recovery responses pass hfh_recov,
which checks their header, and frame 4, and then wait in the response buffer of their channel's lane
inside hfh_recov. Request records from hfh_recov go to hfh_ring, which writes them to the request
ring (ring 16).

hfh_rx_parse passes UDP payload to hfh_frame in 16-byte beats (hfh_payload_beat_t). hfh_frame passes
one descriptor per message (hfh_message_t) and the message's 64-byte beats (hfh_beat_t) on a
separate stream, so a long message never hides a later message's completion from the lane arbiter.
From the lanes onward units pass items. An item is a descriptor (hfh_item_t) and its beats, carried
as flits (hfh_flit_t) with one beat per flit, and MESSAGE, SNAP_MESSAGE and SESSION items take
max(1, ceil(length / 64)) flits and other kinds one. Lane flits have urgent set to 0.

Every stream is valid/ready unless its table says no ready. A stream without ready feeds a FIFO or
RAM whose depth follows from a bound stated with the unit, and an assertion checks that it never
overflows. The MAC ports and the recovery input never see ready low out of reset, and no ring can
hold up a lane.

Positions are 64-bit values. Arithmetic on them is modulo the width of the profile's sequence field,
and "below" has the meaning given in the interface specification. In packet sequencing every message
of a packet carries the packet's number and its index, and the expected position E of a channel then
includes the index of the next message of the packet at E.

Ingress
-------

hfh_rx_parse
~~~~~~~~~~~~

Each of the four instances (parameter PORT) accepts one 16-byte beat per cycle and keeps s_tready_o
high out of reset. It parses Ethernet with at most one 802.1Q tag, IPv4 with options and UDP,
applies the frame checks of the interface specification in their order, looks up the group table and
forwards the UDP payload realigned to byte 0. A frame dropped before its payload starts produces no
output and one drop pulse. The timestamp is time_i in the cycle of the frame's first beat.

The group table has CFG.group_sets sets of CFG.group_ways ways and CFG.stash_entries stash entries,
indexed by the XOR fold of the interface specification, which the reference model uses too. The ways
of a set share one row of hfh_ram_1r1w, and the valid bit of each way sits in a flop that reset
clears. A command from hfh_regs runs in a cycle between frame lookups, so a command never delays a
lookup, and one command is outstanding at a time. A command that arrives while a frame's lookup is
in flight is deferred until that lookup has read the table, so the lookup sees the table as it was
before the command.

Output timing follows from the input beats alone. A payload beat leaves 5 cycles after the input
beat holding its last byte was accepted, whatever the header shape, with these exceptions:

* When the last output beat of a frame ends inside the input beat in which the beat before it ends,
  every other beat of the frame leaves after 4 cycles.
* The last beat carries the frame's error status, so it leaves 5 cycles after the later of its last
  byte and tlast.
* A truncated frame whose last two output beats both end in its tlast beat sends its last beat 6
  cycles after tlast.

A frame whose payload has started and which then fails on its last beat (MAC error or truncation) is
forwarded to its end with error set on its last payload beat, which therefore leaves 5 cycles after
tlast, or 6 in the truncated case above, and the frame reports MAC_ERROR or LENGTH.

Two messages of different ports can therefore reach hfh_frame in the opposite order to that of their
last bytes on the MAC streams, when they complete within a cycle of each other or when one of them
waits for a later tlast. The stamp is taken at hfh_frame, so the lane arbiter follows the order at
hfh_frame. The reference model must compute arrival with the rules above (the stamp rule), or a test
must keep such near ties between the two ports of a pair out of its traffic.

After reset the port discards beats up to and including the next tlast. A disabled port drops frames
from the next first beat on (DISABLED).

=============  ===  ==================  ======================================================================================
Port           Dir  Type                Description
=============  ===  ==================  ======================================================================================
s_axis_i       in   hfh_axis_t          MAC stream, 16-byte beats
s_tready_o     out  logic               low only in reset
time_i         in   logic [63:0]        time in ns, sampled at a frame's first beat
port_enable_i  in   logic               sampled at a frame's first beat
cmd_i          in   hfh_group_cmd_t     insert, delete or lookup (cmd_valid_i, cmd_ready_o)
rsp_o          out  hfh_group_rsp_t     status, and the channel and line of a lookup (rsp_valid_o), command done, one pulse
out_o          out  hfh_payload_beat_t  payload from byte 0, meta on the first beat, error on the last (out_valid_o), no ready
drop_reason_o  out  hfh_drop_e          reason of the drop (drop_valid_o), one pulse per dropped frame
accepted_o     out  logic               one pulse per frame that passed every check and ended without error, for PORT.FRAMES
=============  ===  ==================  ======================================================================================

accepted_o is needed by hfh_regs and is not yet in the RTL.

hfh_frame
~~~~~~~~~

Five instances split packets into messages with the framing profiles: frames 0 to 3 for the MAC
ports (parameter PORT) and frame 4 for recovery responses (RECOVERY = 1), which takes its input from
hfh_recov with the response header already removed. The channel's committed profile is read in the
cycle in which the packet's first beat is accepted and holds for the whole packet. A 128 to 512 bit
gearbox writes each message into its own 64-byte beats with message byte 0 at data[7:0]. The
descriptor is pushed in the cycle after the message's last byte arrives. This cut-through release is
what makes the latency target reachable.

The stamp of a descriptor is the value of cycle_i in the cycle in which the input beat holding the
message's last byte arrives on in_i, with no delay from that beat. Stamps are compared modulo 2^16.
Stamp a is older than stamp b when (b - a) mod 2^16 lies in [1, 2^15), and equal stamps tie. Stamps
are internal and never reach the host.

Positions, indexes, packet flags, heartbeats and framing errors follow the interface specification.
The session id is packed in wire order into the session field of every descriptor of the packet,
with byte 0 of the wire field in bits 7:0, whatever session_big_endian says. A heartbeat descriptor
has index 0. Frame 4 copies line R, request_context and generation from the meta of its input.

Every packet ends in exactly one of three ways, so that sequencing knows its fate. It ends with a
descriptor with last_in_packet set, an aborted descriptor (kind KIND_NONE, aborted set, length 0)
when an error cut the packet after at least one descriptor was pushed, or with no descriptor at all
when it was cut before any. Messages pushed before an abort stand. An aborted descriptor carries the
packet's channel, line and port, and its other fields are unspecified.

A packet cut short by a framing error (FRAME_SPLIT, FRAME_COUNT or OVERRUN) gives one drop pulse
with that reason. An error on the last beat gives no pulse, because ingress has counted it. When a
packet has both, the pulse is given only if the framing error was found in an earlier beat.

The descriptor FIFO (CFG.port_desc_depth entries) and the beat FIFO (CFG.port_beat_depth beats) sit
behind hfh_ram_1r1w and are written without backpressure. A message's beats become visible to the
reader only when its descriptor is pushed, and a message cut short is rolled back. Together they
hold a full 1,500-byte frame of 24-byte messages (60 descriptors and 60 beats) with nothing read.
When framing has no room for the next beat or descriptor, the packet ends as an OVERRUN error, so the
FIFOs cannot overflow and their assertions check it. Room is judged from the registered pointers
alone, and a message that is not the last of its packet needs two free descriptor entries, so the
aborted descriptor of a packet cut later always fits. A single message longer than the beat FIFO
(8,192 bytes) therefore always ends as OVERRUN.

=================  ===  =======================================  ==============================================================================================================================
Port               Dir  Type                                     Description
=================  ===  =======================================  ==============================================================================================================================
in_i               in   hfh_payload_beat_t                       from hfh_rx_parse, or from hfh_recov for frame 4 (in_valid_i), no ready
profile_i          in   hfh_profile_t [CFG.num_profiles]         committed profiles
channel_profile_i  in   logic [ProfileW-1:0] [CFG.num_channels]  committed profile of each channel
cycle_i            in   logic [StampW-1:0]                       free-running cycle count
desc_o             out  hfh_message_t                            one per message, heartbeat or aborted packet (desc_valid_o, desc_ready_i)
beat_o             out  hfh_beat_t                               message beats, last set on a message's last beat (beat_valid_o, beat_ready_i)
drop_reason_o      out  hfh_drop_e                               FRAME_SPLIT, FRAME_COUNT or OVERRUN (drop_valid_o), one pulse per packet cut short by framing
busy_o             out  logic                                    a packet is in progress, for COMMIT.PENDING
=================  ===  =======================================  ==============================================================================================================================

busy_o is needed by hfh_regs and is not yet in the RTL.

Sequencing
----------

A lane is one hfh_seq with its hfh_gap, and serves the channels of one port pair. hfh_seq is the
only writer of per-channel sequencing state. Messages from its two ports, recovery items, timer
expiries, drain reports, recovery commands and configuration commits all enter one pipeline as
events, one per cycle, so channel state has no second writer and no race. The pipeline reads the
channel's state, classifies the event, computes the new state and its outputs, and writes back, with
forwarding so that back-to-back events of one channel see each other's results. The lane output
carries one flit per cycle and never stalls.

Lane arbitration
~~~~~~~~~~~~~~~~

The arbiter picks one event per cycle from three inputs: the two port descriptor FIFOs, the event
queue, and the recovery input. Ports are served oldest stamp first, with ties to the lower port, and
always win over the other inputs, which can wait. Serving the oldest visible head merges the two
ports in the order in which their messages completed at hfh_frame, which is the first-arrival order
of the interface specification.

The arbiter keeps a copy of each channel's session and E, one copy per port behind hfh_ram_1r1w,
written at every pipeline writeback. It drops a port head that carries the current session and a
position below the copy's E, and counts it as a duplicate of its line, without spending a pipeline
slot. The copy may lag the state by the pipeline depth but is never ahead of it, so a stale copy
costs a slot and never a message. A channel that is disabled or loses its session has its copy
invalidated at the same writeback.

Beats of a port follow its verdicts in order. A delivered message's beats go to the lane output, a
held message's beats go to hfh_gap, and a dropped message's beats are discarded. Flits of drains
fill the output cycles that the pipeline's own output leaves free.

Channel state
~~~~~~~~~~~~~

The state RAM holds, per channel, E, H, the current and previous session ids, the epoch, four gap
slots (range and state: waiting, requested, snapshot wait or lost), the flags synchronized,
draining, heartbeat delivered, snapshot active and session hold, the line health of A and B, and the
settings loaded at the last commit event. During a session hold it also holds the pending session's
id, E, H and four gap slots. The two banks of gap slots are numbered 0 to 7, and a bank bit says
which four belong to the current session.

Line health is tracked in every arbitration mode, and A_ONLY and B_ONLY drop the other line's
messages uncounted. The first descriptor of every packet writes its line's arrival tick into a
line-health array, which hfh_seq scans one entry per cycle, posting a line-down event when
line_timeout ticks have passed without a packet.

Classification
~~~~~~~~~~~~~~

An event for a message of the current session at position s on a synchronized channel gets one
verdict, and the first matching row applies. The interface specification gives the outcome that the
host sees, and this table gives what the pipeline does for it.

=========================================  ========================================================================================================
Case                                       Verdict and action
=========================================  ========================================================================================================
s below E, or in [E, H) outside every gap  duplicate, dropped and counted for its line
line R, s outside every gap                dropped and counted in DUP_R
s = E, channel draining                    held at the end of the drain list (quota checked), E advances
s = E, not draining                        delivered on the lane output, E advances, the head gap shrinks
s inside a gap                             held at the end of the run before the gap, the start of the run after it, or as a new run that splits it
s at or above H                            provisional, held in the port's provisional run until the packet closes
=========================================  ========================================================================================================

When a delivery at E empties the head gap, the same event moves E across the whole run behind it,
sets the draining flag and sends that run to the drain list. A hold whose quota request is refused,
or a split that finds no free gap slot, drops the message and counts it in REFUSED, and its position
stays inside its gap or uncovered above H. A message with the previous session id is stale, and a
message with any other id is handled by the session change rules below. In packet sequencing, s = E
means the packet at E and the index expected next.

A heartbeat at s = E is delivered as a HEARTBEAT item when the channel is not draining and the
heartbeat-delivered flag is clear, and the flag is cleared whenever E moves. A heartbeat above H is
provisional, and its packet (one descriptor, first and last in packet) closes in the same event,
which opens [H, s) and sets H to s. Every other heartbeat, and every heartbeat on line R, is dropped
uncounted.

Packet close
~~~~~~~~~~~~

Each port has at most one provisional run at a time in hfh_gap, because a port's packets close in
order. hfh_gap records the last cell of each message of the port's current packet that it holds in a
message table per port, so a commit can cut the run at any message without following links. The
table has one entry for each provisional message that a packet may hold under the limit of the
interface specification, and the pipeline refuses the packet's provisional messages beyond it.

The descriptor with last_in_packet set closes the packet. If the packet holds provisional messages,
the closing event judges them again in packet order against the state of that cycle, which is the
rule of the interface specification, and does it for the whole run in one event. It cuts the run's
range [p, q] at E, at the bounds of every gap and at H, and each piece gets one action.

=======================================  =====================================================================================
Piece of [p, q]                          Action
=======================================  =====================================================================================
below E, or in [E, H) outside every gap  duplicate, its cells are freed
starting at E                            linked to the drain list, E moves past it and across the run behind any gap it closes
at the bottom of a gap                   appended to the run before the gap, which shrinks from below
at the top of a gap                      put in front of the run after the gap, which shrinks from above
a whole gap                              joins the runs on both sides, and the gap's slot is freed
inside a gap, touching neither end       a new run in a free slot that splits the gap, or refused without a free slot
at or above H                            appended to the tail run, after opening [H, p) if p is above H, and H moves to q + 1
=======================================  =====================================================================================

The pipeline sends one GAP_COMMIT command per piece, in position order, through a command queue in
hfh_seq, whose depth is derived with the pipeline model and checked by an assertion. A run wholly
above H, or wholly duplicate, is one piece, which is the common case. An aborted descriptor discards
the port's provisional run with its effects (GAP_DISCARD), and a packet cut before its first
descriptor leaves nothing to undo. Opening [H, p) right above a tail gap that ends at H - 1 extends
that gap instead of taking a slot, unless the tail gap is lost, and an opening that needs a fifth
slot refuses the piece.

The first packet of an unsynchronized channel is provisional as a whole. Its close sets E and H to
its first position, raises the epoch, emits a SESSION item, and then commits the run, which starts
at E and drains right after the SESSION record.

Drain
~~~~~

A drain starts when the head gap empties. The event that empties it moves E across the whole run
behind the gap, sets the draining flag and sends GAP_DRAIN, which appends the run to the channel's
drain list. hfh_gap streams drain lists onto the lane output in free output cycles, one item at a
time and round robin over the draining channels, and frees each cell as it is read. A drain costs
the pipeline one event per run and no slot per item.

While the flag is set, a message at E is appended to the drain list. Each time a channel's drain
list runs empty, hfh_gap posts a DRAINED event with the last position it placed on the output. The
list stays open at its null link, and hfh_seq clears the flag only when that position is E - 1, so
an append that crosses the report continues the same drain instead of being stranded. An item counts
as placed when the output mux has taken its last flit, so nothing of the channel can overtake it
once the flag clears.

Items that hfh_seq makes for a draining channel (the GAP item of a lost gap, a SESSION item) are not
buffered. The step stays recorded in the channel state, and the event that clears the flag emits the
item. An event's own output always reaches the lane output ahead of any drain flit that the same
event starts, because the drain command reaches hfh_gap after the event has written its output
register.

Gaps and windows
~~~~~~~~~~~~~~~~

Opening a gap starts its window of gap_window ticks (GAP_TIMER_START). The window is skipped in
A_ONLY and B_ONLY modes, in AB mode while the other line is down, and when gap_window is 0, and the
gap then acts at once as if its window had expired. At expiry a gap of a channel in REQUEST or
SNAPSHOT mode becomes requested and hfh_seq posts RECOV_PENDING to hfh_recov, and a gap of a channel
in NONE mode is marked lost. A split keeps the lower part in the old slot, and the upper part takes
a new slot, waiting with a fresh window, or lost if the gap was lost. Each gap slot has at most one
timer event in flight.

A lost gap waits until it is the head gap and the channel is not draining. The event that finds it
so emits a GAP item for its exact range, moves E past it, drains the run behind it and counts LOST.
A closed or lost gap frees its slot, and hfh_seq posts RECOV_CLOSED for it.

Progress rules
~~~~~~~~~~~~~~

- Fill bypass. A message at E that fills the head gap of a channel that is not draining is delivered
  without touching hfh_buf, so recovery does not wait for buffer space. The bypass holds only while
  the channel is not draining (see `Progress and ordering holes`_).
- Exhaustion. A hold asks hfh_buf for quota in the same pipeline stage. A refusal drops the message
  and leaves its position inside a gap or uncovered above H, where it is recovered like any loss.
  Ingress never waits.
- Fifth gap. A message or piece that would need a fifth gap slot is refused, and H does not move
  past it.
- Drain bandwidth. A drain uses output cycles, not pipeline slots. At line rate the output has at
  least 0.24 free cycles per cycle, so a drain list shrinks by at least 0.24 items per cycle beyond
  its appends, finishes in bounded time and frees its cells.
- Packet mode. Gaps and runs count whole packets. A quota refusal inside a packet discards the
  messages of that packet held so far, whose cells the message table gives, and leaves the packet's
  number missing, so it is recovered whole. REFUSED counts the refused message and each discarded
  one. A ring receives whole packets or none, with the exception listed under hfh_fanout.
- Drain pause. hfh_gap pauses a channel's drain while a ring that subscribes to the channel and has
  host space (space_ok) has either lane queue over half full (queue_backlog). One pause lasts at
  most 2,048 cycles, and after a pause that reached the limit the drain runs without pausing until
  its list is empty. A paused channel is skipped, so other channels keep draining, and live messages
  never wait for a drain.

Session change
~~~~~~~~~~~~~~

A message with an id that is neither current nor previous makes its whole packet provisional in the
new session. Nothing changes until that packet closes without error, so a corrupted frame costs at
most its own messages. The change then proceeds by these rules.

1. In A_ONLY and B_ONLY modes, or in AB mode while the other line is down, the old session closes at
   once.
2. In AB mode the channel enters the session hold. The old session stays open and is served
   normally, and the pending session is tracked in the second bank with its own E and H, both
   starting at the profile's first_sequence. Packets of the new id from either line commit into the
   pending bank when they close, and what they deliver joins the pending bank's drain list, which is
   not sent yet. The session timer (gap_window ticks, timer slot 4) starts at the first close.
3. The hold ends when a packet of the new id from the other line closes without error, when the
   session timer expires, or when the other line goes down. During the hold a message whose id is
   neither the old, the previous nor the new one is stale.
4. The old session closes in order. Each open gap is reported lost as its GAP item in position
   order, with the runs between the gaps drained, one step per DRAINED event.
5. hfh_seq posts RECOV_CANCEL, so every context of the channel is freed and late responses are
   dropped by context or generation.
6. The old id becomes the previous id, the epoch is raised, the bank bit flips, a SESSION item with
   first_sequence as its position is emitted, and the pending drain list is released behind it.
   Windows of gaps already open in the new bank start now.

A message with the previous id is stale, so the lagging line can never start another change. A
message at the very end of a session that both lines lost is not reported, because nothing names it.

hfh_seq ports
~~~~~~~~~~~~~

Parameters CFG and LANE. Ports 2 x LANE and 2 x LANE + 1 feed the lane, and their order in the
arrays is the port order.

================  ===  =======================================  ====================================================================================================
Port              Dir  Type                                     Description
================  ===  =======================================  ====================================================================================================
tick_i            in   logic                                    timer tick
time_i            in   logic [63:0]                             timestamp of items the lane makes
port_desc_i       in   hfh_message_t [2]                        from hfh_frame (port_desc_valid_i, port_desc_ready_o)
port_beat_i       in   hfh_beat_t [2]                           from hfh_frame (port_beat_valid_i, port_beat_ready_o)
recovery_desc_i   in   hfh_message_t                            line R message, or SNAP_BEGIN, SNAP_MESSAGE, SNAP_END (recovery_desc_valid_i, recovery_desc_ready_o)
recovery_beat_i   in   hfh_beat_t                               recovered message beats (recovery_beat_valid_i, recovery_beat_ready_o)
lane_flit_o       out  hfh_flit_t                               items to hfh_fanout (lane_valid_o), no ready
profile_i         in   hfh_profile_t [CFG.num_profiles]         sequence width and first_sequence
channel_cfg_i     in   hfh_channel_cfg_t [CFG.num_channels]     committed settings, loaded at the commit event
commit_channel_i  in   logic [ChannelW-1:0]                     the committed channel (commit_valid_i), commit of one channel, one pulse
commit_done_o     out  logic                                    the commit event has passed, one pulse
status_o          out  hfh_channel_status_t [CFG.num_channels]  STATE fields of each channel
hold_o            out  hfh_hold_t                               flits of held items, placement on the first flit (hold_valid_o), no ready
gap_cmd_o         out  hfh_gap_cmd_t                            commit, drain, discard, timer (gap_cmd_valid_o, gap_cmd_ready_i)
gap_event_i       in   hfh_gap_event_t                          timer expiry or drain report (gap_event_valid_i, gap_event_ready_o)
drain_flit_i      in   hfh_flit_t                               drained items (drain_valid_i, drain_ready_o), free output cycle
quota_o           out  hfh_quota_req_t                          channel and cells (quota_valid_o)
quota_grant_i     in   logic                                    answer in the same cycle
recov_event_o     out  hfh_recov_event_t                        pending, closed, cancel, range, commit (recov_event_valid_o), no ready
recov_cmd_i       in   hfh_recov_cmd_t                          query, lost, snapshot wait (recov_cmd_valid_i, recov_cmd_ready_o)
stat_o            out  hfh_seq_stat_t [4]                       counter increments from port 0 drops, port 1 drops, the pipeline and the lane output (stat_valid_o)
================  ===  =======================================  ====================================================================================================

hfh_gap
~~~~~~~

hfh_gap keeps the cell chains of a lane. Per channel it holds the run behind each of the eight gap
slots and two drain lists (current and pending bank), each as head and tail cell, in the run RAM.
Per port it holds one provisional run with its message table. It writes held items into hfh_buf,
links and unlinks chains on command, streams drain lists onto the lane output and frees cells as
they are read or discarded. The flits of one held item arrive on hold_i without ready, and the
placement on the first flit says where the item goes.

===============  ====================================================================================================
Command          Effect
===============  ====================================================================================================
GAP_COMMIT       links messages first to last of the port's provisional run as place says, or frees them (PLACE_FREE)
GAP_DRAIN        appends the run behind slot to the channel's drain list, position and epoch given for the drain
GAP_DISCARD      frees the port's provisional run, the run behind slot, or every chain of the channel (all)
GAP_TIMER_START  starts timer slot (0 to 3 gap windows, 4 the session timer) for ticks ticks
GAP_TIMER_STOP   stops timer slot
GAP_BANK_SWAP    makes the pending bank current and releases its drain list
===============  ====================================================================================================

The drain engine stamps drained items with the epoch of their list and computes their positions from
the run's first position. It applies the drain pause per channel before each item, from
subscription_i, ring_backlog_i and space_ok_i.

Deadlines sit in a timer RAM of five entries per channel (four gap windows and the session timer)
with one more bit than a tick count, so any 16-bit setting compares correctly. The scanner must read
two entries per cycle, because the 320 entries of 64 channels then take 160 cycles, which is within
the shortest tick period of 256 cycles. An expiry is therefore posted no later than 160 cycles after
its tick. An event waits in a small queue until hfh_seq takes it, and each slot has at most one
event in flight.

=================  ===  =====================================  ===========================================================================================
Port               Dir  Type                                   Description
=================  ===  =====================================  ===========================================================================================
tick_i             in   logic                                  timer tick
hold_i             in   hfh_hold_t                             held items and their placement (hold_valid_i), no ready
gap_cmd_i          in   hfh_gap_cmd_t                          from hfh_seq (gap_cmd_valid_i, gap_cmd_ready_o)
gap_event_o        out  hfh_gap_event_t                        timer expiry or drain report (gap_event_valid_o, gap_event_ready_i)
drain_flit_o       out  hfh_flit_t                             drained items (drain_valid_o, drain_ready_i), free output cycle
subscription_i     in   hfh_subscription_t [CFG.num_channels]  ring masks for the drain pause
ring_backlog_i     in   logic [CFG.num_rings]                  queue_backlog_o of hfh_fanout
space_ok_i         in   logic [CFG.num_rings]                  space_ok_o of hfh_ring, data rings
cell_write_o       out  hfh_cell_write_t                       cell data, descriptor and the link to set (cell_write_valid_o), no ready
cell_write_cell_i  in   logic [CellW-1:0]                      cell allocated to the write, same cycle
link_write_o       out  hfh_link_write_t                       link of a chain join (link_write_valid_o), no ready
cell_read_cell_o   out  logic [CellW-1:0]                      cell to read (cell_read_valid_o, cell_read_ready_i), low when the other lane holds the bank
cell_link_i        in   logic [CellW-1:0]                      link of the cell read in the previous cycle
cell_data_i        in   hfh_cell_t                             cell data and descriptor (cell_data_valid_i), data valid two cycles after the read
cell_free_o        out  hfh_cell_free_t                        cell and its channel (cell_free_valid_o), no ready
=================  ===  =====================================  ===========================================================================================

hfh_buf
~~~~~~~

hfh_buf holds CFG.num_cells cells of 64 bytes in CFG.num_banks banks of single-port SRAM
(hfh_ram_sp). Beside each cell's data the bank word holds a 100-bit item descriptor (line,
timestamp, length, index and packet flags), written with an item's first cell, so a held message
takes max(1, ceil(length / 64)) cells as the interface specification counts them. Positions are not
stored, because a run holds consecutive positions and the drain engine counts them.

The next-cell links sit in banks of hfh_ram_1r1w beside the cells, with a one-cycle read, so a chain
is walked at one cell per cycle. The link returns in the cycle after the read and addresses the next
read at once. Data and descriptor return two cycles after the read. This link path is the timing
loop of the unit. Each bank keeps its free cells in an index FIFO behind hfh_ram_1r1w, and hands out
never-used cells from a counter first, so no pass over the free lists is needed after reset.

Each lane writes one cell and reads one cell per cycle. A lane's next cell is chosen a cycle ahead
from the bank with the shortest write queue, and lane 1 avoids lane 0's choice. A write that meets a
read in its bank waits in that bank's queue of four entries, and a read of a queued cell is served
from the queue. Two reads of one bank in one cycle are resolved by cell_read_ready_o, with the lanes
taking turns.

The quota unit keeps each channel's use u in flops and the committed count C, the sum over channels
of max(u, reserve). A hold of n cells is granted when u + n is at most reserve, or when u + n is at
most reserve + cap and C + (u + n - max(u, reserve)) is at most the total. The answer is
combinational from registered counts, and when both lanes ask in one cycle lane 0 is decided first
and lane 1 sees its effect. A QUOTA_COMMIT loads the channel's reserve and cap, and a lowered value
takes effect once u has fallen to it. A granted hold always finds a free cell, because C never
exceeds the total.

=================  ===  ====================================  ========================================================================
Port               Dir  Type                                  Description
=================  ===  ====================================  ========================================================================
cell_write_i       in   hfh_cell_write_t [CFG.num_lanes]      cell data, descriptor and the link to set (cell_write_valid_i), no ready
cell_write_cell_o  out  logic [CellW-1:0] [CFG.num_lanes]     cell allocated, same cycle
link_write_i       in   hfh_link_write_t [CFG.num_lanes]      link of a chain join (link_write_valid_i), no ready
cell_read_cell_i   in   logic [CellW-1:0] [CFG.num_lanes]     cell to read (cell_read_valid_i, cell_read_ready_o)
cell_link_o        out  logic [CellW-1:0] [CFG.num_lanes]     link, one cycle after the read
cell_data_o        out  hfh_cell_t [CFG.num_lanes]            cell data and descriptor (cell_data_valid_o), two cycles after the read
cell_free_i        in   hfh_cell_free_t [CFG.num_lanes]       cell and its channel (cell_free_valid_i), no ready
quota_i            in   hfh_quota_req_t [CFG.num_lanes]       channel and cells (quota_valid_i)
quota_grant_o      out  logic [CFG.num_lanes]                 grant, same cycle
channel_cfg_i      in   hfh_channel_cfg_t [CFG.num_channels]  reserve_cells and cap_cells
committed_cells_o  out  logic [CellW:0]                       committed count C
channel_cells_o    out  logic [CellW:0] [CFG.num_channels]    use of each channel
=================  ===  ====================================  ========================================================================

Recovery
--------

hfh_recov holds CFG.num_contexts request contexts. A context holds the channel, gap slot, epoch,
session, kind (retransmit or snapshot), the range last requested, the retries left, the deadline and
the credit, and its generation sits in flops so that it survives reuse. A gap whose window expires
sets a pending bit for its (channel, slot) through RECOV_PENDING, so a lane never waits for a free
context. The lowest free context is allocated to a pending slot, round robin over pending slots.

Requests and responses
~~~~~~~~~~~~~~~~~~~~~~

A new context first sends RECOV_QUERY and gets the gap's current range in a RECOV_RANGE event from
the pipeline. It then reserves credit in the response buffer of the channel's lane and writes a
request record to ring 16 with the generation raised by one. The record names the range, the
session, the kind and the credit, as the interface specification lays out. The credit is 24 bytes
times the smaller of the free descriptors and the free beats of the lane buffer not yet reserved by
other requests, because a message of at least 24 bytes needs one descriptor and at most one beat per
24 bytes. That is the message size for which the interface specification guarantees the rate. A
response of shorter messages can fill the buffer first, and frame 4 then ends its packet as OVERRUN.
A request waits while its credit would be below 2,048 bytes. While ring 16 is disabled, a pending
gap is answered with RECOV_LOST at once.

The recovery stream is accepted at one beat per cycle without exception. hfh_recov checks each
response frame's header against its context (free context, generation, format) and the session id in
the packet header against the context's session before any message is released, and drops a failing
frame whole and counts it. A frame that would exceed its credit is dropped the same way, so frame
4's FIFOs and the lane buffers cannot overflow. Frames that pass go through frame 4 into the lane's
response buffer (descriptors and beats behind hfh_ram_1r1w), and hfh_seq takes them as line R items
in its free slots. Each lane has its own buffer, so one lane's backlog never blocks the other's
responses.

Retry rule
~~~~~~~~~~

After a response frame flagged LAST has been taken by the pipeline, which hfh_recov sees at its
buffer's read port, and after a timeout, the context sends RECOV_QUERY again, so the answer reflects
every message of the response. Its RECOV_RANGE answer decides the next step.

============================================  ==============================================================
Answer                                        Next step
============================================  ==============================================================
gap closed, or lost                           the context is freed
some positions of the last range were filled  retries restart at retries, and the current range is requested
nothing filled, retries left                  retries drop by one, and the current range is requested
nothing filled, none left, SNAPSHOT mode      the gap falls back to a snapshot
nothing filled, none left, otherwise          RECOV_LOST with the range last requested
============================================  ==============================================================

The current range may have grown at the top, and it is requested as it stands. hfh_seq applies
RECOV_LOST only when the gap's range still equals the range in the command, and answers every
RECOV_QUERY and RECOV_LOST with one RECOV_RANGE, so a gap that changed in the meantime goes back to
the table instead of being marked lost. A RECOV_RANGE for a context that no longer waits for one is
ignored. RECOV_CLOSED frees the context of a gap that closed, RECOV_CANCEL frees every context of a
channel, and a freed context's late responses fail the context or generation check.

Snapshots
~~~~~~~~~

A snapshot is requested only for the head gap. When the fallback finds the gap is not the head, the
context sends RECOV_SNAPSHOT_WAIT and is freed, and hfh_seq posts RECOV_PENDING with the snapshot
flag once that gap is the head gap. hfh_recov marks the frames of a snapshot in its lane buffer. It
writes a SNAP_BEGIN descriptor (position q) ahead of the first frame, gives the snapshot's messages
kind SNAP_MESSAGE, and writes a SNAP_END descriptor after the frame flagged SNAP_END has closed
without error.

hfh_seq takes SNAP_BEGIN only when the channel is not draining, and until then it stays at the head
of the lane's buffer. It emits the SNAP_BEGIN item for [E, q] and sets the snapshot flag.
SNAP_MESSAGE items go to the output in arrival order, while held runs stay held. SNAP_END emits the
SNAP_END item, sets E to the larger of E and q + 1 and H to at least q + 1, discards gaps and runs
below E (RECOV_CLOSED for each gap), drains the run that holds E if there is one, and clears the
flag. A snapshot whose frames stop before SNAP_END keeps the flag, and the context continues it with
SNAPSHOT_CONTINUE under the retry rule.

=====================  ===  =======================================  =============================================================================================================
Port                   Dir  Type                                     Description
=====================  ===  =======================================  =============================================================================================================
tick_i                 in   logic                                    timer tick
time_i                 in   logic [63:0]                             timestamp of request records
recovery_axis_i        in   hfh_axis_t                               response stream
recovery_tready_o      out  logic                                    low only in reset
frame_o                out  hfh_payload_beat_t                       response packet from byte 0, line R, context and generation (frame_valid_o), no ready
frame_desc_i           in   hfh_message_t                            descriptor (frame_desc_valid_i, frame_desc_ready_o)
frame_beat_i           in   hfh_beat_t                               message beats (frame_beat_valid_i, frame_beat_ready_o)
lane_desc_o            out  hfh_message_t [CFG.num_lanes]            line R and snapshot descriptors (lane_desc_valid_o, lane_desc_ready_i)
lane_beat_o            out  hfh_beat_t [CFG.num_lanes]               message beats (lane_beat_valid_o, lane_beat_ready_i)
seq_event_i            in   hfh_recov_event_t [CFG.num_lanes]        from hfh_seq (seq_event_valid_i), no ready
seq_cmd_o              out  hfh_recov_cmd_t [CFG.num_lanes]          to hfh_seq (seq_cmd_valid_o, seq_cmd_ready_i)
request_flit_o         out  hfh_flit_t                               item kind KIND_REQUEST and its payload beat (request_valid_o, request_ready_i), low while ring 16 lacks space
profile_i              in   hfh_profile_t [CFG.num_profiles]         session field of response packets
channel_profile_i      in   logic [ProfileW-1:0] [CFG.num_channels]  profile of each channel
channel_cfg_i          in   hfh_channel_cfg_t [CFG.num_channels]     mode, timeout, retries, loaded at RECOV_COMMIT
channel_lane_i         in   logic [CFG.num_channels]                 lane of each channel
request_ring_enable_i  in   logic                                    ring 16 enabled
stat_o                 out  hfh_recov_stat_t                         increments of the recovery counters
=====================  ===  =======================================  =============================================================================================================

Delivery
--------

hfh_fanout
~~~~~~~~~~

hfh_fanout takes the two lane streams and never stalls them. Each ring has one queue per lane,
CFG.queue_beats flits deep, and each queue is written by its lane alone. The flit data sits behind
hfh_ram_1r1w, and each queue has its own descriptor RAM and item RAM (see `Memories`_). A lane
writes an item to the queue of every subscribed, enabled ring in the same cycles, so multicast costs
no write bandwidth. The subscription is read at each item's first flit, which makes a committed
subscription take effect at an item boundary. Space for the whole item is reserved at its first
flit. An item that does not fit a ring is dropped for that ring alone, and drop_valid_o pulses for
that ring and lane. Both lanes can drop an item for one ring in the same cycle. The fit check uses ring_size_log2_i for the record size limit of the
interface specification.

Per channel and ring a contiguity entry holds the expected position, the epoch, a valid bit and the
state of a packet or snapshot in progress. The entries of a lane sit in one RAM word per channel
holding every ring, so one read and one write per item start cover all rings. A channel's items all
pass one lane, so each lane keeps its own copy and the two lanes never share an entry. The rules for
the expected position, the restart on a new epoch or a ring enable, whole packets in packet
sequencing and whole snapshots are those of the interface specification.

A GAP record that hfh_fanout makes takes no queue flit. It is stored with the item that follows it,
and a pop returns it just before that item. It counts as an item in queue_items_o, and while it is
at the head queue_head_bytes_o shows its 32 record bytes. Its fields are those of the interface
specification (line LINE_BLOCK, delivery-drop flag set, packet flag 0), and its timestamp is time_i
in the cycle after its pop.

In packet sequencing the first message of a packet reserves 64 flits, half of the queue, and a ring
that cannot reserve them drops the whole packet. Later messages of the packet use the reservation.
The unused part is returned at the packet's last message, when another item of the channel arrives,
or when the ring leaves the channel's mask. A packet of more than 64 flits can therefore reach a
ring in part, when the queue runs out of room past the reservation. This breaks the whole-packet
rule of the interface specification and is a known weakness of hfh_fanout.

Queue status is registered. queue_backlog_o[r] is high while either lane queue of ring r holds more
than half of CFG.queue_beats flits, and it drives the drain pause. A flit can be popped 2 cycles
after it arrives on the lane input, and a pop returns its flit exactly 2 cycles later. Disabling a
ring flushes its queues.

==================  ===  ===========================================  ===============================================================================
Port                Dir  Type                                         Description
==================  ===  ===========================================  ===============================================================================
time_i              in   logic [63:0]                                 timestamp of GAP records made here
lane_flit_i         in   hfh_flit_t [CFG.num_lanes]                   lane items (lane_valid_i), no ready
subscription_i      in   hfh_subscription_t [CFG.num_channels]        ring mask and urgent kinds
ring_enable_i       in   logic [CFG.num_rings]                        low flushes the ring's queues
ring_size_log2_i    in   logic [4:0] [CFG.num_rings]                  SIZE_LOG2 of each data ring
pop_ring_i          in   logic [RingW-1:0]                            ring of the pop (pop_valid_i)
pop_lane_i          in   logic                                        lane of the pop
pop_flit_o          out  hfh_flit_t                                   the popped flit, urgent set per ring (pop_flit_valid_o), 2 cycles after the pop
queue_items_o       out  logic [7:0] [CFG.num_rings][CFG.num_lanes]   complete items, saturating
queue_head_bytes_o  out  logic [16:0] [CFG.num_rings][CFG.num_lanes]  record bytes of the head item
queue_urgent_o      out  logic [CFG.num_rings]                        some queued item of the ring is urgent
queue_backlog_o     out  logic [CFG.num_rings]                        a lane queue of the ring is over half full
drop_valid_o        out  logic [CFG.num_rings][CFG.num_lanes]         one pulse per dropped item, per ring and lane
==================  ===  ===========================================  ===============================================================================

hfh_sched
~~~~~~~~~

hfh_sched grants one ring at a time to hfh_ring with a byte budget, and hfh_ring reports the bytes
served when the grant ends. The classes (urgent, guaranteed, weighted), the token buckets and the
deficit rules are those of the interface specification. Each data ring has an urgent bucket filled
at urgent_rate_i per tick, and urgent bytes are also charged to the ring's deficit, so rings that
keep urgent GAP records queued cannot take more than their urgent rate ahead of the guaranteed
minimums of the others. hfh_regs counts the urgent rates in the rate sum it checks. A ring whose
space_ok is low is skipped in every class.

The request ring is slot CFG.num_rings of ring_cfg_i and space_ok_i, and ring 16 on grant_ring_o and
served_ring_i. It takes part in the urgent and guaranteed classes and not in the weighted one. The
budget of a grant depends on its class.

===========  =============================================================================================
Grant        Budget
===========  =============================================================================================
urgent       the larger of the ring's urgent bucket and the smallest head record of its two queues
guaranteed   the larger of the ring's guaranteed bucket and the smallest head record of its two queues
request      as its class gives, and at least 4,096 bytes
weighted     the ring's deficit plus its quantum, one grant per visit of the round robin
===========  =============================================================================================

Because a budget can exceed the bucket, a bucket can fall below zero. Its cap and floor are given in
the interface specification.

Grants are pipelined. At 80% load with records spread over 16 rings each grant carries about one
record, so about 0.6 grants per cycle are needed. hfh_sched therefore issues a grant while earlier
ones are served, and grants a ring again only after the ring's served report has updated its buckets
and deficit.

==================  ===  ===========================================  =====================================================
Port                Dir  Type                                         Description
==================  ===  ===========================================  =====================================================
ring_cfg_i          in   hfh_ring_cfg_t [CFG.num_rings+1]             weight, min_rate, enable
quantum_i           in   logic [15:0]                                 bytes per unit of weight
urgent_rate_i       in   logic [15:0]                                 urgent bucket rate in bytes per tick, every data ring
queue_items_i       in   logic [7:0] [CFG.num_rings][CFG.num_lanes]   from hfh_fanout
queue_head_bytes_i  in   logic [16:0] [CFG.num_rings][CFG.num_lanes]  from hfh_fanout
queue_urgent_i      in   logic [CFG.num_rings]                        from hfh_fanout
request_pending_i   in   logic                                        ring 16 holds a record
space_ok_i          in   logic [CFG.num_rings+1]                      room for the largest record
tick_i              in   logic                                        bucket refill
grant_ring_o        out  logic [RingW-1:0]                            granted ring (grant_valid_o)
grant_urgent_o      out  logic                                        grant in the urgent class
grant_budget_o      out  logic [16:0]                                 bytes the ring may take
grant_ready_i       in   logic                                        grant taken
served_ring_i       in   logic [RingW-1:0]                            ring of the grant (served_valid_i)
served_bytes_i      in   logic [16:0]                                 record bytes served
served_urgent_i     in   logic                                        the grant was urgent
==================  ===  ===========================================  =====================================================

hfh_ring
~~~~~~~~

hfh_ring formats records from items (layout, wrap marker and space rule in the interface
specification), packs them into bursts and writes them through the AXI4 master. Bursts of a ring are
issued in ring order with the ring's own AXI ID, so their write responses return in issue order. The
order between the two lanes' queues of one ring is free, because a channel's items all pass one
lane.

The write tracker holds up to 256 outstanding bursts and 256 outstanding beats in all, which allows
64 four-beat bursts or 256 single-beat ones. Per ring it keeps, in issue order, the end offset of
each burst and whether a record ends there. A ring's acknowledged pointer is the end of the last
record all of whose bursts have their responses. A publish waits until the acknowledged pointer
covers its write pointer, then issues the writeback as a one-beat burst with the ring's ID, and the
interrupt status is set when the writeback's own response arrives. Writebacks take tracker slots
like data bursts.

In low-latency mode a burst is issued as soon as its records are complete and a slot is free,
waiting records of the ring are packed into it, a free slot goes to the ring with the oldest waiting
record, and issue is paced so that short bursts leave slots for other rings. In write-combining mode
each ring stages its bytes in a 256-byte block. Ring 16 takes request flits from hfh_recov. Its
records are urgent and wait for space instead of being dropped, so request_ready_o falls while ring
16 lacks space.

A SLVERR or DECERR response sets the ring's sticky error and stops the ring as a disable does.
quiesce_i stops new AW handshakes, and idle_o rises after the last response.

===================  ===  ===========================================  ================================================================
Port                 Dir  Type                                         Description
===================  ===  ===========================================  ================================================================
ring_cfg_i           in   hfh_ring_cfg_t [CFG.num_rings+1]             ring settings
read_pointer_i       in   logic [31:0] [CFG.num_rings+1]               host read pointers
quiesce_i            in   logic                                        issue no new AW
tick_i               in   logic                                        publish and combining timers
time_i               in   logic [63:0]                                 timestamp of records the block makes
irq_clear_i          in   logic [CFG.num_rings+1]                      write of 1 to IRQ_STATUS.PUBLISH, for hfh_regs
grant_ring_i         in   logic [RingW-1:0]                            granted ring (grant_valid_i)
grant_urgent_i       in   logic                                        urgent class
grant_budget_i       in   logic [16:0]                                 bytes the ring may take
grant_ready_o        out  logic                                        grant taken
served_ring_o        out  logic [RingW-1:0]                            ring of the grant (served_valid_o)
served_bytes_o       out  logic [16:0]                                 record bytes served
served_urgent_o      out  logic                                        the grant was urgent
pop_ring_o           out  logic [RingW-1:0]                            ring of the pop (pop_valid_o)
pop_lane_o           out  logic                                        lane of the pop
pop_flit_i           in   hfh_flit_t                                   popped flit (pop_flit_valid_i), 2 cycles after the pop
queue_items_i        in   logic [7:0] [CFG.num_rings][CFG.num_lanes]   from hfh_fanout
queue_head_bytes_i   in   logic [16:0] [CFG.num_rings][CFG.num_lanes]  from hfh_fanout
request_flit_i       in   hfh_flit_t                                   request item and payload beat (request_valid_i, request_ready_o)
m_axi_o              out  axi_req_t                                    AXI4 write master, default hfh_axi_req_t
m_axi_i              in   axi_rsp_t                                    AXI4 write master, default hfh_axi_rsp_t
irq_o                out  logic [CFG.num_rings+1]                      interrupt per ring
irq_status_o         out  logic [CFG.num_rings+1]                      IRQ_STATUS.PUBLISH, for hfh_regs
space_ok_o           out  logic [CFG.num_rings+1]                      room for the largest record
request_pending_o    out  logic                                        ring 16 holds a record
idle_o               out  logic                                        quiesced and no write outstanding
active_o             out  logic [CFG.num_rings+1]                      STATUS.ACTIVE, for hfh_regs
write_pointer_o      out  logic [31:0] [CFG.num_rings+1]               write pointers
published_pointer_o  out  logic [31:0] [CFG.num_rings+1]               pointer of the last writeback
publish_o            out  logic [CFG.num_rings+1]                      one pulse per writeback
record_o             out  logic [CFG.num_rings+1]                      one pulse per record written
record_bytes_o       out  logic [16:0]                                 record bytes of that record
error_o              out  logic [CFG.num_rings+1]                      sticky write error
error_status_o       out  logic [1:0] [CFG.num_rings+1]                ERROR_STATUS.SLVERR and DECERR, for hfh_regs
===================  ===  ===========================================  ================================================================

The ports marked for hfh_regs are needed by its registers. irq_status_o is not yet in the RTL.

Configuration and commit
------------------------

hfh_regs decodes the AXI4-Lite slave into the register map of the interface specification. Channel
settings, subscriptions included, are written into shadows and copied in one cycle into the
committed set by COMMIT. hfh_regs then sends the commit to the channel's lane. hfh_seq turns it into
a commit event between two messages of the channel, which loads enable, arbitration, recovery mode,
line timeout and gap window into the channel state and sends QUOTA_COMMIT to hfh_buf and
RECOV_COMMIT to hfh_recov in the same event, so messages judged before the event use the old
settings and those after it the new ones. The event reports commit_done. hfh_frame reads the profile
at each packet start, and hfh_fanout reads the subscription at each item start. COMMIT.PENDING
clears once the lane has reported the event and every port has ended the packet it had in progress
at the commit, or had none.

hfh_regs runs the checks of the interface specification that refuse an access (value ranges, the
reservation check against committed_cells_i, the rate rule with the urgent rates, ring state and
profile use), and the pair check of group inserts. It counts MAC_ERROR only from hfh_rx_parse, so a
frame that fails after its payload started is counted once. It issues group commands to the ports
one at a time, generates tick_o and keeps the statistics counters. Counters sit in RAM with a valid
bit per word in flops, so reset clears them at once, and each source of increments has its own
counter bank, so no increment is lost when several arrive in one cycle.

===================  ===  ======================================================  ===============================================================
Port                 Dir  Type                                                    Description
===================  ===  ======================================================  ===============================================================
s_lite_i             in   lite_req_t                                              AXI4-Lite slave, default hfh_lite_req_t
s_lite_o             out  lite_rsp_t                                              AXI4-Lite slave, default hfh_lite_rsp_t
tick_o               out  logic                                                   one pulse every TICK_PERIOD cycles
port_enable_o        out  logic [CFG.num_ports]                                   global and port enable
group_cmd_o          out  hfh_group_cmd_t [CFG.num_ports]                         insert, delete or lookup (group_cmd_valid_o, group_cmd_ready_i)
group_rsp_i          in   hfh_group_rsp_t [CFG.num_ports]                         status (group_rsp_valid_i)
profile_o            out  hfh_profile_t [CFG.num_profiles]                        profiles
channel_profile_o    out  logic [ProfileW-1:0] [CFG.num_channels]                 committed profile of each channel
channel_cfg_o        out  hfh_channel_cfg_t [CFG.num_channels]                    committed channel settings
channel_lane_o       out  logic [CFG.num_channels]                                lane of each channel
subscription_o       out  hfh_subscription_t [CFG.num_channels]                   committed subscriptions
commit_channel_o     out  logic [ChannelW-1:0]                                    committed channel (commit_valid_o), commit to a lane, one pulse
commit_done_i        in   logic [CFG.num_lanes]                                   commit event passed
frame_busy_i         in   logic [CFG.num_ports+1]                                 a packet is in progress in each hfh_frame
ring_cfg_o           out  hfh_ring_cfg_t [CFG.num_rings+1]                        ring settings
quantum_o            out  logic [15:0]                                            QUANTUM
urgent_rate_o        out  logic [15:0]                                            URGENT_RATE
read_pointer_o       out  logic [31:0] [CFG.num_rings+1]                          READ_POINTER of each ring
quiesce_o            out  logic                                                   QUIESCE
irq_status_i         in   logic [CFG.num_rings+1]                                 IRQ_STATUS.PUBLISH of each ring
irq_clear_o          out  logic [CFG.num_rings+1]                                 write of 1 to IRQ_STATUS.PUBLISH
channel_status_i     in   hfh_channel_status_t [CFG.num_lanes][CFG.num_channels]  STATE fields from each lane
committed_cells_i    in   logic [CellW:0]                                         from hfh_buf
channel_cells_i      in   logic [CellW:0] [CFG.num_channels]                      CELLS_USED
rx_drop_reason_i     in   hfh_drop_e [CFG.num_ports]                              drop reason (rx_drop_valid_i)
frame_accepted_i     in   logic [CFG.num_ports]                                   a frame passed every check and ended without error
frame_drop_reason_i  in   hfh_drop_e [CFG.num_ports+1]                            drop reason (frame_drop_valid_i)
seq_stat_i           in   hfh_seq_stat_t [4] [CFG.num_lanes]                      channel counter increments (seq_stat_valid_i)
recov_stat_i         in   hfh_recov_stat_t                                        recovery counter increments
ring_drop_valid_i    in   logic [CFG.num_rings][CFG.num_lanes]                    from hfh_fanout, up to two per ring in a cycle
ring_record_i        in   logic [CFG.num_rings+1]                                 from hfh_ring
ring_record_bytes_i  in   logic [16:0]                                            record bytes
ring_publish_i       in   logic [CFG.num_rings+1]                                 writeback issued
write_pointer_i      in   logic [31:0] [CFG.num_rings+1]                          WRITE_POINTER
published_pointer_i  in   logic [31:0] [CFG.num_rings+1]                          PUBLISHED_POINTER
ring_error_i         in   logic [1:0] [CFG.num_rings+1]                           SLVERR and DECERR status of each ring
ring_active_i        in   logic [CFG.num_rings+1]                                 STATUS.ACTIVE
idle_i               in   logic                                                   STATUS.IDLE
===================  ===  ======================================================  ===============================================================

Reset and disable
-----------------

The block has one clock domain, and a reset of the block is a reset of that domain alone. The top
synchronizes the release of rst_ni in two stages and every unit uses the synchronized reset. In
reset every ready and valid output is low, so no port accepts a transfer while the logic behind it
is in reset, and every control register is cleared. RAM contents are not reset. Whatever must be
valid after reset (group entries, channel state, contexts, timers, queue pointers, counter words)
has its valid bits or pointers in flops, and the buffer's free lists start from their never-used
counters.

The other domains at the block's boundary are the MACs, the recovery source and the host
interconnect. A MAC or the recovery source that resets alone must end a cut frame with tlast and
tuser set, and the block handles it as a MAC error, so released messages stand and the packet is
aborted. The host interconnect cannot reset alone, because rst_ni is also ARESETn of both AXI
interfaces. Software sets QUIESCE and waits for idle before resetting the block alone, so that no
burst is cut. After reset each MAC port and the recovery input discard beats up to and including the
next tlast, and an access in the first cycle after reset is accepted and handled normally.

=============  ============================================================================================================
Unit disabled  Mechanism
=============  ============================================================================================================
port           hfh_rx_parse samples port_enable_i at each first beat and drops frames as DISABLED
channel        commit event: GAP_DISCARD of every chain, RECOV_CANCEL, state cleared, arbiter copies invalidated
ring           hfh_fanout flushes the queues, hfh_ring takes no grant, waits for its writes, then clears pointers and count
request ring   hfh_recov answers pending gaps with RECOV_LOST, so every mode acts as NONE
=============  ============================================================================================================

Progress and ordering holes
---------------------------

The architecture is checked for three progress holes and one ordering hole, and each is closed by a
rule stated above.

- Responses that fill a head gap bypass the buffer. Closed by the fill-bypass rule. A line R message
  at E of a channel that is not draining is delivered on the lane output without a quota request,
  and the messages after it stay at E, so a whole response to the head gap passes without a cell. A
  response that arrives while the channel drains is appended to the drain list and needs quota like
  any append, and the drain frees cells faster than appends take them.
- Buffer exhaustion declares a gap instead of stalling ingress. Closed by the exhaustion rule. A
  refused hold drops the message and leaves its position in a gap or uncovered above H, and neither
  the pipeline nor the ports ever wait for hfh_buf.
- No ring ever backpressures ingress. Closed by the delivery and drain pause rules. hfh_fanout never
  stalls a lane and drops per ring with exact GAP records, and the drain pause is bounded to 2,048
  cycles, applies only to rings with host space and never holds a live message.
- A write pointer is published only after every record below it has its write response. Closed by
  the write tracker. Bursts of a ring are issued in ring order with one AXI ID, the acknowledged
  pointer moves only over records whose bursts all have responses, and the writeback is issued only
  once that pointer covers the published value.

Memories
--------

Every array over 4,096 bits sits behind a RAM wrapper, which maps it to the ASAP7 macros. Sizes are
given for the full configuration and for the make pnr configuration.

==========================  ====================  ============================  =====================  ============
Memory                      Unit                  Full size                     pnr size               Wrapper
==========================  ====================  ============================  =====================  ============
group table                 hfh_rx_parse, each    64 x 220 bits                 same                   hfh_ram_1r1w
descriptor FIFO             hfh_frame, each       64 x 288 bits                 same                   hfh_ram_1r1w
beat FIFO                   hfh_frame, each       128 x 513 bits                same                   hfh_ram_1r1w
channel state               hfh_seq, each         64 x about 2,000 bits         16 x about 2,000 bits  hfh_ram_1r1w
arbiter copies              hfh_seq, two each     64 x 145 bits                 16 x 145 bits          hfh_ram_1r1w
line-health times           hfh_seq, each         128 x 17 bits                 32 x 17 bits           flops
timers                      hfh_gap, each         2 x 160 x 17 bits             2 x 40 x 17 bits       hfh_ram_1r1w
run pointers                hfh_gap, each         64 x 280 bits                 16 x 280 bits          hfh_ram_1r1w
message tables              hfh_gap, two each     512 x 14 bits                 same                   hfh_ram_1r1w
cells and descriptors       hfh_buf               8 x 2,048 x 612 bits          8 x 128 x 612 bits     hfh_ram_sp
cell links                  hfh_buf               8 x 2,048 x 14 bits           8 x 128 x 14 bits      hfh_ram_1r1w
free cell FIFOs             hfh_buf               8 x 2,048 x 14 bits           8 x 128 x 14 bits      hfh_ram_1r1w
contexts                    hfh_recov             64 x about 300 bits           16 x about 300 bits    hfh_ram_1r1w
response buffer             hfh_recov, per lane   512 x 288 and 512 x 513 bits  same                   hfh_ram_1r1w
queue beats                 hfh_fanout            32 x 128 x 512 bits           8 x 128 x 512 bits     hfh_ram_1r1w
queue descriptors           hfh_fanout            32 x 128 x 315 bits           8 x 128 x 315 bits     hfh_ram_1r1w
queue items                 hfh_fanout            32 x 128 x 28 bits            8 x 128 x 28 bits      hfh_ram_1r1w
contiguity state            hfh_fanout, per lane  64 x 16 x 82 bits             16 x 4 x 82 bits       hfh_ram_1r1w
staging blocks              hfh_ring              17 x 2,048 bits               5 x 2,048 bits         hfh_ram_1r1w
write tracker               hfh_ring              256 x about 48 bits           same                   hfh_ram_1r1w
statistics counters         hfh_regs              about 800 x 32 bits           about 250 x 32 bits    hfh_ram_1r1w
committed channel settings  hfh_regs              64 x 234 bits                 16 x 234 bits          flops (open)
==========================  ====================  ============================  =====================  ============

The queues of hfh_fanout take about 3.50 Mbit at full size and 875 kbit at the pnr size, and its
contiguity state 168 kbit and 10.5 kbit.

The committed channel settings and subscriptions are read by several units in parallel through the
array ports channel_cfg_i, channel_profile_i and subscription_i, and are held in flops in hfh_regs
and distributed as arrays. At about 15 kbit in the full configuration they break the 4,096-bit rule.
This is an open point of hfh_regs, not a settled rule. When hfh_regs is built, the arrays are to
move behind hfh_ram_1r1w with a read port per consumer, which adds a lookup stage in each reader.
The widths marked about are fixed by the RTL of units not built yet.

Budgets
-------

A 25 Gb/s port delivers 9.8 bytes per cycle, and a 128-bit port accepts 16. A 1,500-byte frame of
24-byte messages carries 60 messages in 1,538 bytes on the wire, so a port at line rate brings 0.38
messages per cycle and a lane at most 0.76 events per cycle from its ports. That leaves a quarter of
each lane's slots for events and recovery items. The lane output carries one beat per delivered
message, so at least 0.24 output cycles per cycle are free for drains, and 0.62 when the two ports
carry the two lines of the same channels. Back-to-back delivery at one beat per cycle on both ports
of a pair reaches 1.23 events per cycle, which the frame FIFOs absorb for one full frame per port at
a cost in latency.

The AXI master peaks at 163.8 Gb/s. 256 outstanding beats at 1 us write latency sustain 131 Gb/s,
which is 51.2 bytes per cycle. Following the worst-case link load method of "A Dynamic Hardware
Architecture for Future Networks", section 2.3.2 The Total Link Flow Measure, the five sources (four
ports and the recovery stream) can drive at most five rings at full rate at once, and each lane link
carries at most three sources. In record bytes that demand exceeds the master link, because a
24-byte message becomes a 48-byte record, the recovery stream runs at 16 bytes per cycle, and
multicast multiplies both. Delivery therefore sheds load per ring with exact GAP records, guarantees
are stated in record bytes, and the rate rule of the interface specification keeps the guaranteed
minimums, the urgent rates and the request ring within the sustained rate.

At 1 us write latency a slot is reused every 320 cycles, so 256 slots allow 0.8 bursts per cycle. At
80% load of 24-byte messages the block makes 0.6 records per cycle, so even with one record per
burst about 192 slots are busy on average, and a record waits for a slot only when arrivals bunch.
The 256-beat limit binds before the 256-burst limit. Within a ring, 48-byte records start at offsets
0, 48, 32 and 16 modulo 64 in turn, so a record alone in a burst touches 1.5 beats on average and
single-record bursts need 0.9 beats per cycle against the 0.8 that 256 beats allow. Two records
packed into one burst take 2.25 beats, so the load fits only when about 45% of records share a burst
with the next record of their ring. Records must therefore wait to share bursts, which is a risk to
the latency target below. top_latency measures this wait, and a miss of the target is listed.

Latency is counted from the cycle in which a message's last byte is accepted on the winning port to
the AW handshake of the burst that carries the first byte of its record. The target is 48 cycles in
low-latency mode at 80% load.

==================================================  ========
Stage                                               Cycles
==================================================  ========
hfh_rx_parse                                        5
hfh_frame                                           4
lane arbitration                                    2
hfh_seq pipeline                                    5
hfh_fanout                                          2
hfh_sched                                           2
hfh_ring to the AW handshake                        4
total without queueing                              24
lane arbitration queueing, both ports at line rate  up to 6
grant and write slot wait, 256 slots at 1 us        up to 10
budget                                              40
==================================================  ========

The rows leave 8 cycles of margin. The slot row assumes the packing discussed above.

Decisions forced by the protocol models
---------------------------------------

The two protocol models run by make model are described in the protocol model specification, which
lists every rule they forced with its counterexample. Those rules bind the units above as written
there, in particular: provisional messages are classified again in position order when their packet
closes; a heartbeat is never provisional; a context's generation advances with every request it
issues; the classify stage forwards from the two stages behind it and from the write-backs of the
previous two cycles; hfh_gap reports an empty drain list when its last item leaves on the lane output;
and the arbiter's copy of E is written at write-back, so it never runs ahead of E. One case has no
rule yet: a channel that synchronizes while its two lines straddle a session change can adopt the
older session and then drop the newer one as stale.
