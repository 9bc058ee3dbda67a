Protocol models
===============

The sequencing and recovery protocol of hfh_seq, hfh_gap and hfh_recov is model-checked in Murphi with rumur. Two models in ``dv/model`` cover it. The recovery model follows one channel at message level, with lines A, B and R, a recovery server and the request contexts. The pipeline model follows one lane of hfh_seq cycle by cycle, with the state RAM, forwarding, the gap list, hfh_gap's runs and drain list, and the cells of hfh_buf. A message or event that a state does not expect stops the check with an error, as does a violated invariant, a deadlock, a state from which the end can no longer be reached, or a cover point that is never hit.

Recovery model
--------------

``dv/model/recovery.m`` holds the state of one channel in hfh_seq (E, H, current and previous session, epoch, gap list, held positions, the session hold) and the request contexts of hfh_recov. The feed has two sessions. Each session has three messages at positions 0 to 2 and ends with a heartbeat at position 3, and a third session id stands for a corrupted one. Lines A and B send the feed in packets of one or two messages, in order on each line, and either line may lose any packet or heartbeat, so the lines reorder freely against each other. The recovery server answers each request with one packet on line R, and it may answer late, after the context was reused, or after the session changed.

Every message goes through the classification of the plan, including the provisional handling of a packet until it closes, the session hold in AB mode, the gap window, the request, the timeout with one retry, the re-request of the gap's current range, the snapshot fallback, lost gaps and the generation and epoch checks of responses. Timers have no time in the model. A gap window, a request timeout or the hold window expires at any point that the environment mode allows. A drain is a single step here, since the pipeline model covers its timing.

.. list-table:: Recovery model size
   :header-rows: 1

   * - Item
     - Value
   * - Channels and lines
     - one channel, lines A, B and R
   * - Sessions
     - two, and one corrupted id
   * - Positions per session
     - 0 to 3 (three messages and a closing heartbeat)
   * - Gap slots
     - 2
   * - Request contexts
     - 1
   * - Retries
     - 1
   * - Generations and epochs
     - modulo 2
   * - Packets
     - one or two messages

The model starts in one of three environment modes.

.. list-table:: Environment modes
   :header-rows: 1

   * - Mode
     - Responses
     - Session hold window
     - Frames
   * - timely, clean
     - every request is answered, and no timeout fires while its answer is due
     - expires only after both lines reached the progress of the leading line at the start of the hold
     - no error
   * - timely, corrupted
     - as above
     - as above
     - one damaged frame: a corrupted session id, a corrupted sequence number or a truncation, each after one released message
   * - late, clean
     - answers may come at any later time, and timeouts fire at any time
     - may expire at any time
     - no error

The server answers every request in the end. That also covers a lost answer, because an answer that comes after its context timed out is dropped. Timely runs allow one heartbeat in mid-session so that a requested gap can grow. The lines may straddle a session change at any point, also before the channel has synchronized.

The model checks these properties:

* each record on the lane output (message, gap record or snapshot range) starts at the next position of its session, so positions rise by exactly one or a record names the exact range,
* no position is delivered twice, and a message is delivered only under its own session,
* every position that the lines showed (by an intact message or a heartbeat) while its session was open is delivered or named by a gap record when the session closes or the run ends,
* in timely runs, every position that an intact message or heartbeat of a closed session shows was delivered or named by a gap record,
* in timely clean runs, no gap record and no snapshot appear, except gap records for gaps still open when their session closes,
* between E and H every position is held or inside a gap, and a settled channel has a gap that is not lost at E,
* each requested gap owns exactly one live context of the current epoch, every live context belongs to a gap, and at most one snapshot is outstanding,
* a corrupted session id never becomes current,
* no state is a deadlock, and from every state the run can reach its end with both lines finished, no request, response, gap or hold left.

The model leaves out line health and the A only and B only modes, and with them the exception of rule 13 for a line whose partner is down, packet mode, sequence wrap, buffer exhaustion and quota refusals, response credit and chunked requests, configuration commits, resets, and the records that wait while a channel drains. With one context it never reaches the rule for a second gap whose retries run out while a snapshot is outstanding, and with two gap slots and three messages it never reaches the gap limit. The combination of late responses with a damaged frame is not run, because its state count passes the time limit.

Pipeline model
--------------

``dv/model/pipeline.m`` follows one lane with two channels. One channel sends positions 0 to 3, enough for two gaps (a gap, a held position, a gap, a held position), and the other sends positions 0 and 1. The ports deliver at most one message per cycle in any order, and each position is sent until it is accepted. One duplicate copy arrives while its channel still has an event in the pipeline. hfh_buf has three cells, so holds of the two channels compete and the quota refuses.

The pipeline has five stages.

.. list-table:: hfh_seq stages in the model
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - arbitration, ports first, and the state RAM read
   * - R
     - read data (the RAM returns old data on a read during a write, as hfh_ram_1r1w does)
   * - C
     - forwarding, classification, new state, quota check
   * - U
     - hfh_gap command and direct lane output
   * - W
     - write back, and the arbiter's copy of E

hfh_gap keeps a run per held position and a drain list per channel. Its drain engine holds one item in an output register, sends it in a cycle that the U stage leaves free, and may pause in any free cycle, which stands for a pause while a subscribed ring is backlogged. When the last item of a drain list leaves, hfh_gap posts a report with that position, and the report enters the pipeline in a cycle without a port message.

The model checks these properties:

* the lane output of each channel rises by exactly one from position 0, with no duplicate,
* every cell is free, in one run, on one drain list or in the output register, and each run and drain entry points at a cell it owns,
* the free cells equal the quota plus the grants not yet taken, and every drain list is in position order,
* the draining flag clears only when the drain list is empty and the output register holds nothing of the channel, and a channel that is not draining has an empty drain list,
* no state is a deadlock (a state with no successor other than itself), and from every state a step that accepts a position, sends one or clears a flag can be reached. Such steps are finite in number, so every run ends with all positions sent.

The model leaves out sessions, gap records and the other records that hfh_seq makes, timer and recovery events other than messages, the order between the two ports, data beats, the banks and link RAMs of hfh_buf, reservations and caps, the 2,048-cycle bound on a drain pause, and the second lane.

Rules the models fixed
----------------------

The plan left the following open. Each rule is part of the specification, and the models check the design with them.

Recovery and sessions:

1. When a packet closes without error, its provisional messages are classified again in position order as if they arrived then. Positions that the other line or line R filled meanwhile are dropped as duplicates.
2. An unsynchronized channel synchronizes when its first packet closes without error, with E and H at the packet's lowest position, or at its first heartbeat, with E and H at the heartbeat's position.
3. A heartbeat is never provisional, because its packet is complete. A heartbeat of a session that is neither current nor previous starts a session change like a message. During a session hold, a heartbeat of the pending session is kept as the highest position it shows and applied after the change.
4. During a session hold, the first message of the pending session from the other line ends the hold at once, because a packet that closed without error already confirmed the id. A message of a session that is neither current nor pending is dropped as stale.
5. When a session closes, every gap still open in it is reported lost, including a gap with a request outstanding. The recovery target therefore holds for gaps that close before their session ends.
6. A context's generation advances with every request it issues (the first request, a retry, a request for a changed range and a snapshot). hfh_recov accepts a response only when its context, generation and session match at the start, and it acts on the end of a response only when context, generation and epoch still match. A false match then needs 256 requests from one context while one response packet is in flight.
7. After a response ends with its gap still open, the gap's range has changed, and hfh_recov requests the current range with the retries restored. After a timeout, a changed range is requested with the retries restored, an unchanged range is requested again while retries remain, and then the snapshot fallback follows.
8. A message that splits a requested gap leaves the context with the lower part, and the upper part becomes pending for a context of its own. A split of a waiting gap leaves both parts waiting.
9. A message or heartbeat above H extends the tail gap when that gap ends at H and is waiting, pending or requested, and then opens no gap and leaves GAPS unchanged. Otherwise a new gap [H, s) opens.
10. A snapshot replaces the range from E to its sequence q, where q is at least the last position requested. It removes the gaps inside that range, trims a gap that straddles q, drops held positions up to q, and sets E to q + 1 and H to at least q + 1. A channel has at most one snapshot outstanding, and a gap whose retries run out while another snapshot is outstanding is marked lost.
11. Messages on line R are never provisional, since they lie below H of the epoch that requested them.
12. A message released cut-through at E, or into an open gap, under a corrupted sequence number is taken at the false position, and the true message of that position is later dropped as a duplicate. The frame's error is counted, and the corruption is not repaired. This residual is the cost of cut-through and is outside the rule for provisional messages.
13. A line that has not carried the current session since that session became current is lagging, and a packet or heartbeat of a new id on a lagging line is stale and starts no session change. A line has carried the session once one of its packets of that id closed without error or one of its heartbeats of that id was taken. At synchronization only the synchronizing line has carried it, and at a session change only the line that started the hold, until the other line's packet of the pending id closes. Ids have no order, so a line that never showed the current session may be behind it, and without the rule a channel that synchronized on the leading line's newer session changes to the lagging line's older one and then drops the newer one as stale. A line whose partner is down is never lagging, and that case still adopts whichever session reaches it first.

Pipeline:

14. The classify stage forwards, youngest first, from the events in the U and W stages and from the two write-backs of the previous two cycles, because the read is issued two cycles before classification and a read during a write returns old data.
15. The quota is checked and charged in the C stage. hfh_gap takes the cell when it executes the command in the U stage, and a cell returns to the quota when its item leaves on the lane output.
16. The fill bypass applies only while the channel is not draining. A message at E of a draining channel needs a cell and is refused without one.
17. One hfh_gap command per event appends the message at E first and then the run behind the closed head gap.
18. hfh_gap reports an empty drain list when its last item leaves on the lane output, not when that item is read from the list, and the report names that position. hfh_gap keeps one report per channel, and a newer report replaces one that has not yet entered the pipeline.
19. The drain engine's output register yields to the pipeline's own output, and a paused drain keeps its register full.
20. The arbiter's copy of E is written at write-back, so it may lag E but is never ahead, and it drops only true duplicates.

Counterexamples
---------------

Each counterexample below has a directed test of the same name in dv/top, which drives the block through its ports. The test checks the property that the model found violated, and it compares the records with the reference model or, in the recovery cases and in seq_start_across_session_change, with the publisher history of the recovery server model. The three pipeline cases depend on the cycle in which two events meet inside hfh_seq or hfh_gap, which cannot be set from the ports, so their tests sweep the timing around the case and do not show that the exact cycle was reached. ``make counterexample`` keeps the first seven as records: it turns one rule off in a copy of the model, and it fails if that copy no longer violates the named property.

.. list-table::
   :header-rows: 1

   * - Case found
     - Property violated
     - Directed test
   * - Without provisional messages, a frame with a corrupted session id synchronizes or changes the channel to the false session before its error arrives.
     - a corrupted session never becomes current
     - seq_corrupted_session_frame (passes): a false session id in a frame that the MAC flags at its last beat, seven of its eight messages ending before the beat that carries the error, on an unsynchronized channel, an AB channel and an A_ONLY channel
   * - Without the session hold, the leading line loses the end of a session and changes session at once, and the lagging line's intact message of the old session is dropped as stale.
     - intact message of a closed session was neither delivered nor named
     - seq_session_lagging_line (passes): the leading line loses the last two packets of the session or only its last message, with line A leading on one lane and line B on the other
   * - Without the re-request of the current range, a requested gap grows by a heartbeat, the retries ask again for the stored range, and the gap falls back to a snapshot although the server would have answered.
     - snapshot although every response came inside the timeout
     - recov_grown_gap_rerequest (passes): the model's case in snapshot mode with one retry, and the same growth followed by a timeout, after which the whole current range is requested with the retries restored
   * - Without rule 13, line B synchronizes the channel on the newer session while line A still sends the older one. A's heartbeat starts a hold for the older session, the hold window expires, and B's next message of the newer session is dropped as stale.
     - intact message of a closed session was neither delivered nor named
     - seq_start_across_session_change (passes): the model's case with either line leading, the lagging line sending five messages and a heartbeat of the older id before the hold window would expire
   * - Without forwarding from the two previous write-backs, a duplicate whose read met the first copy's write-back sees the old E and is delivered again.
     - position sent twice on the lane output
     - seq_forward_write_back (passes): nearest case, both lines carrying the same packets back to back with the second copy 0 to 11 cycles behind, for 24-byte and 64-byte messages on both lanes
   * - With the empty report sent when the last item is read rather than when it leaves, a paused drain holds that item in the output register while the flag clears.
     - flag cleared with an item in the output register
     - gap_drain_report_after_output (passes): nearest case, held runs drained behind live messages at E into a ring whose host accepts W beats in 30% of cycles, slower than a drain, so the ring's queue is expected to fill and pause the drain (the pause cannot be seen at the ports)
   * - Clearing the flag on any empty report strands an item that was appended just after the report was posted.
     - flag cleared with items on the drain list
     - seq_drain_stranded_append (passes): nearest case, twelve drains on each lane that end while line A is still sending at E, with the lag, packet size and idle time varied
   * - With generations modulo 2, a response outlived two requests of its context, and its end was taken for the end of the current request.
     - response ended and left its gap unchanged
     - recov_late_response_after_reuse (passes): the model's case with generations modulo 256, an answer arriving after its context issued two more requests and again after the context was reused

With the two flag assertions removed, both pipeline copies go on to send a position out of order on the lane output, because a message at E is delivered directly ahead of the item still waiting. That was run by hand and is not part of the target. The fourth case led to rule 13, and the timely runs no longer assume that the channel synchronizes before its lines straddle a session change. The last case was found while the model compared generations at the end of a response. The model now marks a response dead when its context issues a new request or is freed, acts on the end of a live response only, and asserts that a live response still matches its context's generation and epoch.

Results
-------

``make model`` generates the C verifier with ``rumur --deadlock-detection stuttering --threads 2``, compiles it with ``cc -O2 -mcx16``, and runs it with a limit of 300 s. A model fails if it reports an error, does not print that no error was found, or runs past the limit. Every cover point in both models was hit. The run below was on an 8-core machine under other load.

.. list-table:: make model
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Verifier time
     - Result
   * - recovery
     - 638,757
     - 2,943,928
     - 134 s
     - passed
   * - pipeline
     - 631,135
     - 6,880,318
     - 275 s
     - passed

Both rows are from one ``make model`` run of the current models on a heavily loaded machine, which took 8 min 14 s with generation and compilation. The same pipeline model took 94 s and the recovery model 85 s in an earlier run on a less loaded machine. ``make counterexample`` found all seven recorded counterexamples in 2 min 25 s. rumur comes from the Debian package of the same name.
