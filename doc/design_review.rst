Hibbing-FH design review
========================

The plan was reviewed before design work by working concrete cases through it, and the table gives
the twelve findings of the design review of the plan (D1 to D12), six further cases found by
reading the plan (F1 to F6) and five cases of the review of the record-granular delivery change
(D13 to D17), each with its fix and, in parentheses, the sections of the architecture
specification that state it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - One channel filled its port pair with 24-byte messages and A lost a packet. Each drained item needed a pipeline slot, but only 0.25 slots per cycle were free while new messages joined the run at 0.375, so the run grew until quota refusals broke recovery.
     - high
     - One event moves E across a whole run, and hfh_gap streams the drain list into free output cycles (Drain, Progress rules).
     - gap_review, where a held run behind a port pair full of 24-byte messages drains at 0.630 items per cycle and shrinks by 0.247 items per cycle beyond its appends (seed 1, make test). The rate is measured at the top level only
   * - D2
     - A run drained its last cell just before the next message at E was held as a new run. No gap emptied after that, so nothing started its drain and the channel hung.
     - high
     - A draining flag sends messages at E to the open drain list, and it clears only when the last position placed is E - 1 (Drain).
     - top_drain_append, where the next packet at E is held within two cycles of the run's last drained item in at least one of 32 rounds, seq_drain_stranded_append, and the pipeline model of make model, which checks that the draining flag clears only when the drain list and the output register hold nothing of the channel (Protocol models, Pipeline model). The top-level tests sweep the timing around the case and cannot show that the exact cycle was reached
   * - D3
     - In packet sequencing a ring whose queue freed in mid-packet got the tail of a packet without its head or a GAP record, and a quota refusal in mid-packet turned the other line's copy of the refused message into a duplicate.
     - high
     - hfh_fanout drops whole packets per ring, and a refusal inside a packet discards the packet's held messages so the whole packet is recovered (Progress rules, hfh_fanout).
     - fanout, and top_packet_mode, where a cap of 20 cells refuses the third message of a held packet, the packet's held messages are discarded (REFUSED 4, CELLS_USED 16) and line B then delivers every packet whole
   * - D4
     - A short message on A completed behind a long one in hfh_frame's output, so B's later copy reached the arbiter first and won.
     - medium
     - hfh_frame pushes each descriptor when its message completes, apart from the data, and the arbiter merges the ports by stamp (hfh_frame, Lane arbitration).
     - frame, top_long_short
   * - D5
     - The master-link budget counted message bytes, but a 24-byte message makes a 48-byte record, so four rings subscribed to one line of minimum messages need about 172 Gb/s against 131 Gb/s.
     - high
     - Guarantees are stated in record bytes, delivery sheds load per ring with exact GAP records, and hfh_regs refuses rates beyond the sustained rate (Budgets).
     - sched, top_overload
   * - D6
     - A moved to a new session while B still sent the old one, so each B message looked like another change, and the changes back and forth delivered messages twice.
     - high
     - The previous session id is kept and its messages are dropped as stale, and responses are checked against their context's session (Session change, Recovery).
     - seq_session (case lagging line), and at the top level seq_session_lagging_line (line A leading on one lane, line B on the other) and top_session (channels 40 and 43), which stand for top_session_skew
   * - D7
     - With the pool held by other channels, a raised reservation granted holds for which no cell was free.
     - high
     - The quota unit keeps the committed count and grants above a reservation only within it, and a raise is accepted only up to the total less that count (hfh_buf).
     - buf, where a raise into a full pool and one into a pool in use are clipped at the total less the committed count and a hold within the raised reservation is then granted, gap_exhaust and top_quota_change
   * - D8
     - A reset after an AW and two of four W beats left the interconnect expecting two beats and holding responses, which then completed and retired new bursts.
     - high
     - The block reset is ARESETn of both AXI interfaces, QUIESCE drains writes before a reset of the block alone, and the inputs discard up to the next tlast after reset (Reset and disable).
     - top_reset (reset in mid-traffic with the host memory reset alongside, quiesce then reset, an access in the first cycle after reset)
   * - D9
     - A 20,000-message response for lane 0 waited behind lane 0's ports, and lane 1's responses queued behind it in frame 4 until lane 1's channel exhausted its quota.
     - medium
     - Each lane has its own response buffer after frame 4, and each request's credit is reserved in the lane's buffer (Recovery).
     - recov_lanes at the top level, where lane 0 recovers a 3,000-message gap under full line traffic while lane 1 recovers single lost packets with nothing lost or refused. The 20,000-message response of the case is not run
   * - D10
     - With both lines delivering the same large frames back to back, a lane saw 1.23 events per cycle and the last message of a 1,500-byte frame waited 22 to 31 cycles.
     - high
     - The arbiter drops duplicates below its copy of E without a slot, and the frame FIFOs absorb back-to-back bursts at a cost in latency (Lane arbitration, Budgets).
     - frame, top_back_to_back
   * - D11
     - With one burst per 48-byte record at 80% load, 64 slots were used up in 107 cycles while the first response came at cycle 320, so records waited up to 213 cycles for their AW.
     - high
     - hfh_ring packs waiting records, paces issue and gives a free slot to the oldest waiting record, and the latency budget has a slot-wait row (hfh_ring, Budgets).
     - top_latency, which misses the target (see the README's known issues)
   * - D12
     - Holds and drains on both lanes needed eight link RAM accesses per cycle from a two-port macro.
     - high
     - The links are banked beside the cells with a write queue per bank, and each bank keeps its free cells in an index FIFO (hfh_buf).
     - buf, where both lanes write and read every cycle (201 bank conflicts in 20,000 cycles at full rate and 1,908 in 10,000 cycles of same-bank reads at seed 1) and a reset with 16,362 cells held is followed by the whole pool handed out again, and top_reset_cells, where a block reset in mid-traffic leaves COMMITTED_CELLS, every CELLS_USED and REFUSED at 0 and four channels then fill exactly 16,384 cells
   * - F1
     - A bit error in the session id or sequence number of a frame whose first messages were already released switched the channel to a false session or opened a gap to a false position, after which every real message was dropped.
     - high
     - Messages that would change the session, synchronize the channel or reach or pass H stay provisional until their packet closes, and hfh_frame closes every packet with a last or an aborted descriptor (Packet close, Session change).
     - frame, seq_judge, and seq_corrupted_session_frame for a false session id at the top level. The top-level cases of a bit error in the sequence number and in a message are not written
   * - F2
     - B lagged A, A lost the last message of a session and changed session at once, so B's copy arrived as stale and the message was lost without a GAP record.
     - high
     - In AB mode the old session stays open until the other line changes too, the session timer expires or the other line goes down, and the new session waits in a pending bank (Session change).
     - seq_session, and at the top level seq_session_lagging_line and top_session (channel 40), which stand for top_session_end
   * - F3
     - Draining 2,304 recovered short messages to two rings needed 96 record bytes per cycle against 51.2, so the queues overflowed within about 275 cycles and dropped other channels' messages too.
     - high
     - hfh_fanout exports a backlog flag per ring, and hfh_gap pauses a drain for at most 2,048 cycles while a subscribed ring with host space is backlogged, never holding live messages (Progress rules).
     - fanout and top_drain_pause (see D17). Neither observes the pause itself, because it cannot be seen at the ports
   * - F4
     - Two overloaded rings always held urgent GAP records, and because the urgent class is served first the other 14 rings fell below their guaranteed minimums.
     - high
     - A token bucket per ring limits urgent service, urgent bytes are charged to the deficit, and the urgent rates count in the rate rule (hfh_sched).
     - sched, top_urgent_overload
   * - F5
     - A tail gap kept growing after its context stored its range, and the responses filled only that range until the retries ran out, so the rest was marked lost without ever being requested.
     - high
     - After each response and timeout hfh_recov reads the gap's current range, the retry count restarts when positions were filled, and RECOV_LOST applies only to an unchanged range (Recovery).
     - recov_grown_gap_rerequest and recov_retry (channel 3) at the top level, which stand for top_growing_gap
   * - F6
     - At 1 us write latency 64 slots allow one burst per five cycles, so with 16 low-latency rings each ring got a slot only every 80 cycles, beyond the 48-cycle target.
     - high
     - The write tracker holds 256 bursts and 256 beats and the slot-wait row is recomputed, and the beat limit still needs records packed two to a burst (hfh_ring, Budgets).
     - top_latency, which misses the target (see the README's known issues)
   * - D13
     - A 64 KiB ring with largest records of 1,048 bytes, a threshold of 1,056 and no timer or urgent records ran until 1,200 bytes were free, 600 at the tail and 600 at the head. No publish rule fired and the next record fitted neither part, so 64 KiB stayed unpublished while the host waited.
     - high
     - hfh_regs refuses a threshold below twice the largest record the ring can hold plus 56, which covers the record, its largest wrap skip and the 64 bytes that stay free (Configuration and commit). The plan's twice the largest record plus a wrap marker did not cover the space rule.
     - delivery_threshold_floor
   * - D14
     - A ring reported 100 bytes free while its deficit covered three 48-byte records, and hfh_sched chose all three in consecutive cycles before the report changed, so hfh_ring had to stall every ring or drop a record without a GAP record.
     - high
     - hfh_sched keeps a space credit per ring, charged with the record and its largest wrap skip when it chooses the record and refilled by hfh_ring (hfh_sched).
     - delivery_space_credit
   * - D15
     - In packet mode a frame of 40 messages was cut after 12. Its 40-flit reservation was released only at a last item that never came, and after four such frames no packet fitted the 128-flit queue.
     - high
     - The reservation is the packet's flit bound from hfh_frame and is also released at the channel's next item that is not the packet's next message and at a channel or ring disable (hfh_fanout).
     - delivery_cut_packet, fanout
   * - D16
     - At 80% load of 24-byte messages the block made about 0.56 records per cycle, and with 64 four-beat slots each held about 320 cycles every burst had to carry about three records of one ring, which at 16 rings took about 80 cycles to collect.
     - high
     - The write tracker allows 256 bursts and 512 beats, each lowered by WRITE_LIMIT, and the latency target is measured with the channels spread over 16 low-latency rings (hfh_ring, Budgets).
     - delivery_perf at 4 and 16 rings, which misses the delivery rows of the budget at 16 rings; top_latency, which misses the target at 4 and 16 rings
   * - D17
     - A 20,000-message gap filled, and its drain ran at up to 0.7 items per cycle into a ring that also took another channel of the lane and was served about 0.55 records per cycle, so the queue filled in about 430 cycles and the other channel's messages were dropped.
     - high
     - The drain pauses while a subscribed ring that still makes progress has that lane's queue over its backlog mark, and a ring that made no progress for the pause limit no longer holds drains (Progress rules).
     - top_drain_pause, where 7,980 items of a 24-byte channel drain into a ring slowed to 10% AW and 50% W ready that a live channel of the same lane shares, the ring is backlogged in 12,678 cycles, and every record of both channels arrives with RING.DROPS 0 (seed 1, make test). The test does not observe the pause itself. top_isolation also covers the case
