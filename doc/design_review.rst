Design review
=============

The plan was read by reviewers who had only the requirements and the plan, later a
second time, and a third time when the peer window moved to word storage and the resend
and refusal rules changed (rows R3). The drain rule as finally built was read once more
(rows R3-13 to R3-17). The changes that closed the R3 rows left open were read as
a plan (rows R4) and once more as built (rows R5). The send guard, the first-packet
PROBE answer and the give-up past a backoff were read as plans, and the timer wheel's
late list as built (rows R6). The mends of defects found at the ports (lookup hashes,
receive rate, sender SRPT order, grant pacing, the answer to a PROBE of an unseen MSN,
TX completions and the give-up) were read as plans, and again as revised (rows R7). The
clock gates of the timer wheel and the host interface and the posted read select were
read as built (rows R8). The give-up under held packets and receive stalls was read as
a plan (rows R9); the every-cycle stall rule that closed R9-5 and R9-6 came from that
reading and was not read again. Its replacement, a bounded give-up with ended slots, control
headers that pass data waiting for descriptor room and a receive path that never waits on
the completion ring, was read as a plan, then for a discard of ended messages' packets in
the transmit path, which was not built, and then for expiries that never wait on an output
(rows R10). Each row below is a case that broke the plan, the change that closed it, and
the test or run that covers it. Tests are named by their make target, and by the cocotb
test inside it where a target holds several. The state of each covering test is in the
known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - 256-byte messages at line rate need three operations of one outbound pipeline per
       message (intake, send, ACK), 1.1 a cycle against a ceiling of one, and the ACK
       check read the descriptor again.
     - high
     - Intake lane apart from the live lane. The echo is checked against generation and
       low MSN bits kept in flops. Writes of the live lane wait in a short queue behind
       reads, so a send enters every cycle a RAM port is free.
     - ``test-throughput-256``
   * - DR-2
     - A 1 MiB message posted ahead of 300 small ones to the same peer. The small ones
       leave first and overrun the receiver's window while the large one holds its base.
     - high
     - The MSN is taken when a message's first packet is sent, so offset-0 packets of
       one destination leave in MSN order.
     - ``test-top-large-then-small-one-peer``
   * - DR-3
     - One lost 256-byte message of a line-rate peer holds the window base for over
       2 us, and a 64-MSN window refuses hundreds of later messages.
     - high
     - Window of 2,048 MSNs, and a refused message is retried under its own MSN.
     - ``test-loss-line-rate-small``
   * - DR-4
     - A sender gives up a message of which nothing arrived and its ACK ABORTED is lost.
       The base never passes the hole and the peer is refused from then on.
     - high
     - The sender's ACK ABORTED marks the MSN seen. An arrival past the window skips a
       base that nothing has touched for the hole timeout, which exceeds the sender's
       give-up time.
     - ``test-loss-hole-timeout``, protocol model
   * - DR-5
     - The receiver resets in mid-traffic. A rebuilt window either refuses everything
       or answers ACK OK for a message never delivered.
     - high
     - Incarnations in every header, ACK UNKNOWN with the receiver's own incarnation,
       MSNs restarted per destination, interrupted messages end with PEER_RESET.
     - ``test-pair-reset-a``, ``test-pair-reset-b``, ``test-top-reset-mid-traffic``,
       protocol model
   * - DR-6
     - Two live messages of one peer whose 20-bit keys alias (MSNs 1,024 apart, or the
       same MSN after a peer restart). The second one's packets hit the first entry.
     - high
     - Lookup entries hold the full MSN and the source incarnation, compared beside the
       key.
     - ``test-classifier`` (test_alias_keys, test_incarnations)
   * - DR-7
     - A lost single-packet message is probed with a zero-payload DATA, and the receiver
       delivers an empty message or answers nothing.
     - high
     - A PROBE never delivers. A PROBE of an unseen MSN in the window gets a RESEND of
       the unscheduled range, built from the header alone.
     - ``test-loss-single-packet-probe``
   * - DR-8
     - The receiver asks for granted bytes that the sender has not sent yet because its
       SRPT serves other messages. They are sent twice, or the message aborts.
     - high
     - The sender retransmits only below its sent offset and answers the rest with BUSY
       NOT_SENT, which counts as progress.
     - ``test-loss-starved-grant``, ``test-sender``
   * - DR-9
     - A new message demotes an active one, and DATA for the demoted one issues another
       grant before the demotion lands. Nine messages hold grants.
     - high
     - The grant scheduler decides every grant and membership change in event order and
       owns the active grant offsets. The inbound state only writes them.
     - ``test-grant`` (test_demotion_under_data), ``test-incast-srpt``
   * - DR-10
     - A burst of small scheduled messages fills the scheduler's queue to the inbound
       state while the inbound state's queue to the scheduler is full. Both wait forever.
     - high
     - Admission only with room in every queue an operation may write, bounded pending
       grants per active entry, and release and expiry paths that never wait on their
       consumer.
     - ``test-grant`` (test_burst_of_1000), pipeline model
   * - DR-11
     - Many waiting messages abort after a peer restart and leave stale heap entries. New
       messages are refused while slots are free, or one is promoted ahead of a smaller
       waiting one.
     - medium
     - Heap of 1,024 live and 1,023 stale places, admission counting live entries, and
       new messages go through the heap whenever it holds entries.
     - ``test-grant`` (test_stale_entries_and_admission)
   * - DR-12
     - A heap operation reads a level row that the previous operation has not written
       yet. Without a bypass only one operation every four cycles can start.
     - medium
     - Bypass of the previous operation's moving item and fetched children, with four
       children in one row, so one operation starts every two cycles.
     - ``test-heap`` (test_back_to_back_rate), ``make formal`` (bounded)
   * - DR-13
     - An ACK per message doubles the headers on the transmit output, a separate end
       record doubles the RX descriptor rate, and checking incarnations on every header
       gives the peer table three operations per message.
     - medium
     - One combined verdict and end record for single-packet messages. Incarnations are
       checked on DATA only. Data keeps a minimum share at the transmit arbiter.
     - ``test-throughput-256``, ``test-classifier`` (test_single_packet_rate)
   * - DR-14
     - At 10% load unit-level clock gates stay open for whole operations, and lazily
       deleted heap entries are popped after the idle bit is set.
     - medium
     - Gating per stage and per bank of 64 slots, registers that hold when there is no
       work, and an idle bit that requires every pipeline, queue and heap empty.
     - ``test-idle-window``, power measurement not yet written
   * - R2-1
     - The table is full, and the first packet of a message is refused with BUSY
       NO_ROOM while its MSN is marked seen. The next packet of the same burst is
       answered ACK OK and the sender reports a delivery that never happened.
     - high
     - A refused MSN stays unseen and the sender retries the message under the same MSN
       and generation after its backoff.
     - ``test-classifier`` (test_table_full), ``test-incast-table-full-burst``
   * - R2-2
     - One loss from a line-rate peer pushes later MSNs out of the window. Refused MSNs
       become permanent holes, and the flow stops.
     - high
     - Refusals past the window are answered BUSY WINDOW and retried under the same MSN,
       and the window holds 2,048 MSNs.
     - ``test-classifier`` (test_window), ``test-loss-line-rate-small``
   * - R2-3
     - A new short message can replace the largest active one only while the heap is
       empty, so under incast SRPT preemption never happens.
     - high
     - Every new message is compared with the largest active one whatever the heap
       holds, after any pending promotion.
     - ``test-grant`` (test_preempt_full_set), ``test-incast-srpt``
   * - R2-4
     - A 16-bit MSN wraps during a long message's life, so a probe of the finished
       message looks new and the message is delivered twice.
     - high
     - The MSN is 32 bits in the header, the peer table, the lookup and the send state.
     - ``test-classifier`` (test_window, behind-base compare across the wrap)
   * - R2-5
     - A reset in mid-traffic discards a queued payload descriptor whose header the DMA
       neighbour already took, so later headers pair with the wrong payloads.
     - high
     - Payload descriptors carry a tag and the engine's incarnation, and the neighbour
       pairs by both and drops what has no partner. The AXI interconnect port is reset
       with the engine.
     - ``test-pair-reset-a``, ``test-pair-reset-b``
   * - R3-1
     - Eight granted messages with full windows at priorities 3 to 0, then 16 peers each
       start a message of 96 KiB or more. Their unscheduled bytes at priority 4 take 31.5 us,
       and the resend timer of 100 ticks (20.1 us) asks for granted packets that are only
       queued. ``test-loss-incast`` measured 1.81 times the dropped bytes with the timer rule
       alone.
     - high
     - Drain evidence. A resend pass issues its RESEND only while the message's priority
       level has been served in the last 4 ticks or the downlink was idle, and is deferred
       otherwise without counting a round.
     - ``test-inbound`` (test_pass_deferred_until_drained,
       test_deferred_pass_counts_no_round, test_random_loss_starved_levels), ``test-drain-
       monitor``, ``test-loss-incast``
   * - R3-2
     - A 200 KiB message's unscheduled packets queue behind a burst at their priority while
       its PROBE, at control priority, overtakes them. The PROBE finds the MSN unseen and is
       answered with a RESEND of the whole unscheduled range, which is then sent twice with
       nothing dropped.
     - high
     - The PROBE carries its unscheduled priority. The stateless answer asks for the whole
       unscheduled range only while that level is drained, and for the first packet
       otherwise, so a copy costs at most one packet a PROBE.
     - ``test-recovery-probe-overtakes``, which fails, ``test-classifier``
       (test_probe_answer_by_level)
   * - R3-3
     - PROBEs travelling at the message's data priority queue behind a 63 us backlog, so the
       sender gives up with TIMEOUT and no loss. The same backlog lets a hole skip pass over
       a message whose DATA are still queued.
     - high
     - PROBEs and the sender's ACK ABORTED already travel at control priority 7, so they are
       answered in time. The hole-skip half is closed by R3-4.
     - ``test-classifier`` (test_hole_waits_for_later_word),
       ``test-recovery-probe-priority``
   * - R3-4
     - An idle peer's base word holds 63 seen MSNs. Much later the peer sends the last MSN of
       the word (lost) and then 2,048 messages. The first header past the window end finds
       the hole time old and skips the word, and the lost message's next PROBE is answered
       ACK OK without delivery.
     - high
     - The hole clock starts only once a header past the base word has arrived (past bit in
       the peer row, cleared when the base moves), because MSNs are numbered in order when
       first sent.
     - ``test-classifier`` (test_hole_waits_for_later_word)
   * - R3-5
     - A dead unseen MSN and a live seen message in the base word. The live message's PROBEs
       refresh the hole time, so every later message of the peer is refused BUSY WINDOW for
       as long as the live one is starved.
     - high
     - Only headers about unseen MSNs of the base word refresh the hole time.
     - ``test-classifier`` (test_hole_ignores_seen_msns)
   * - R3-6
     - A message's DATA sends, spaced by sender SRPT, keep restarting its probe timer, so its
       give-up comes long after the receiver's hole timeout and a late packet can be answered
       ACK OK.
     - medium
     - The give-up is an absolute deadline, PROBE_LIMIT x PROBE_TIMEOUT after the last answer
       the slot took, and a PROBE goes out at every expiry whatever was sent.
     - ``test-recovery-slow-sender-dropped``, ``test-sender-give-up``
   * - R3-7
     - The table fills during an unscheduled burst. Packet 0 is refused, a slot frees, packet
       1 allocates and the rest are stored. The refusal then restarts the message from offset
       0 and 92 KiB are sent twice with nothing dropped.
     - medium
     - None in this release. The receiver drops the copies, so only bytes are lost. Listed.
     - ``test-recovery-refusal-after-allocation`` (delivery and outcomes; the cost is
       reported, not bounded)
   * - R3-8
     - A duplicated packet 0 at the BUSY_LIMIT-th attempt: one copy is refused, the other
       completes the message. The refusal arrives first and the sender reports NO_ROOM for a
       delivered message.
     - medium
     - The BUSY_LIMIT-th NO_ROOM puts the message in a final state, and a final PROBE
       decides: a RESEND echoing its attempt ends it NO_ROOM, a GRANT or BUSY WAITING
       restarts it, ACK OK completes it.
     - ``test-recovery-duplicate-at-busy-limit``, ``test-loss-window-refusals``,
       ``test-sender-give-up``
   * - R3-9
     - Every message outside the active eight is probed every 3 us. With hundreds of waiting
       messages the probes and their answers take a large share of the downlink and of the
       classifier.
     - medium
     - None in this release. ``test-incast-srpt`` still measures its downlink utilization
       above 0.95. Listed.
     - ``test-incast-srpt`` (utilization)
   * - R3-10
     - A sender gives up a message and restarts with a newer incarnation whose first DATA
       resets the peer row. The ACK ABORTED of the old message then arrives, is dropped as
       stale, and the old message is not aborted.
     - low
     - The sender's ACK ABORTED is always looked up. The incarnation rule applies only to the
       window marking.
     - ``test-classifier`` (test_stale_abort_hits)
   * - R3-11
     - Words 1 to 31 of the window are full when the last MSN of word 0 arrives. A 5-bit
       advance count cannot move the base by 32 words.
     - low
     - The advance counts 0 to 32 words.
     - ``test-classifier`` (test_window_all_words_full)
   * - R3-12
     - 16-bit serial timestamps: a peer idle for over 2^15 ticks finds its hole time newer
       than now, and timer registers of 2^15 or more are legal.
     - low
     - The timer registers hold 15 bits, and a hole whose age has bit 15 set counts as
       expired. A hole silent for 2^16 ticks looks fresh again for at most HOLE_TIMEOUT,
       which delays and never skips early. Listed.
     - ``test-recovery-timer-registers``, ``test-rings-registers``, ``test-classifier``
       (test_hole_age_past_half_range)
   * - R3-13
     - A 200 KiB message's 24 unscheduled packets wait behind 147 ticks of higher-priority
       bursts. Its PROBE overtakes them, the MSN is unseen, and the answer is a RESEND of the
       unscheduled range, repeated at every PROBE until the originals arrive, about 480 KiB
       sent again with nothing dropped.
     - high
     - As R3-2. BUSY WAITING for an undrained level was rejected (R4-3).
     - ``test-recovery-probe-overtakes``, which fails
   * - R3-14
     - A sender holds a granted message back with SRPT for 40 us and then sends it at line
       rate. The receiver's next pass finds the level drained before the first new packet
       arrives and asks for the whole granted range, 68 KiB sent twice with nothing dropped.
     - high
     - None in this release. A cap at a sent offset carried by the PROBE was planned and
       dropped (R4-4, R4-5). Listed.
     - ``test-recovery-late-send``, which fails
   * - R3-15
     - Sixteen messages each wait with a hole at level 0 while refused traffic keeps the
       downlink busy. Level 0 is drained only by an idle downlink and deferred passes never
       time out, so the table stays full and new messages end with NO_ROOM.
     - high
     - A pass deferred for min(2 x RESEND_TIMEOUT, 32,768) ticks is forced: one packet,
       URGENT, one round.
     - ``test-recovery-level0-backlog``, ``test-inbound``
       (test_deferral_forces_one_packet, test_deferral_bound_capped)
   * - R3-16
     - 16-bit tick stamps of the drain monitor wrap after 2^16 ticks, so an old arrival below
       a level could look recent again.
     - medium
     - Not a fault of the RTL: a stamp counts only while its fresh bit is set, and the bit
       drops once the stamp is 4 ticks old, whatever the wrap. The specification states it.
     - ``test-drain-monitor`` (test_time_wrap)
   * - R3-17
     - The receive input is stalled for 5 ticks while the neighbour drops every arriving
       packet. The monitor sees no DATA and reads the downlink as idle, so a pass asks for a
       packet still queued.
     - medium
     - Every cycle with the input not ready, whatever tvalid is, counts as an arrival for
       the idle test.
     - ``test-recovery-stalled-input``, ``test-drain-monitor`` (test_stalled_input)
   * - R4-1
     - Sixteen messages wait with a lost packet granted at priority 0 while refused
       unscheduled retries at priorities 4 to 7 keep the downlink busy. A forced RESEND
       retransmitted at the grant priority queues behind the same backlog, and the
       sender's PROBEs keep restarting the rounds, so the table stays full.
     - high
     - A forced pass asks for one packet and carries URGENT, and the sender
       retransmits an URGENT range at priority 7.
     - ``test-recovery-level0-backlog``, ``test-inbound`` (test_deferral_forces_one_packet),
       ``test-sender-give-up``
   * - R4-2
     - Sixteen peers start two 96 KiB messages each with nothing dropped, 63 us of
       unscheduled data ahead of granted packets at priority 0. The forced pass at 60 us
       asks for a packet that is only queued.
     - high
     - A forced pass asks for one packet only, so the cost is at most one packet per
       message every 3 x RESEND_TIMEOUT under a backlog longer than that. Listed.
     - ``test-recovery-forced-cost``
   * - R4-3
     - Line-rate small messages all at priority 7 and one lost MSN. A PROBE answered
       BUSY WAITING until level 7 drains is never answered with the RESEND, its PROBEs
       keep the hole fresh, and the window stays blocked.
     - high
     - The stateless answer is always a RESEND: the whole unscheduled range while the
       PROBE's unscheduled level is drained, otherwise the first packet only.
     - ``test-loss-line-rate-small``, ``test-classifier`` (test_probe_answer_by_level)
   * - R4-4
     - A PROBE carrying its sent offset in the offset field is malformed when the offset
       equals the message length, and a single-packet PROBE leaves the single-packet path.
     - high
     - The PROBE does not carry a sent offset. The cap of every RESEND at a sent offset
       was dropped from the change, and R3-14 stays listed.
     - not applicable, the change was dropped
   * - R4-5
     - A PROBE overtakes packets sent just before it, so a sent offset taken when the
       PROBE leaves names packets still on the wire.
     - medium
     - Dropped with R4-4.
     - not applicable, the change was dropped
   * - R4-6
     - Two copies of packet 0 in attempt BUSY_LIMIT - 1, one refused and one allocating,
       then a final PROBE answered BUSY WAITING. Ending NO_ROOM there aborts a message
       the receiver may still complete, and any NO_ROOM of the same burst would decide
       at once.
     - medium
     - The final PROBE carries the incremented attempt, so refusals of the old attempt
       are not taken. Only a RESEND echoing that attempt (the MSN is unseen) ends the
       message NO_ROOM. A GRANT or BUSY WAITING restarts it. A fabric duplicate is taken
       to arrive within BACKOFF of its original.
     - ``test-recovery-duplicate-at-busy-limit``, ``test-sender-give-up``
   * - R4-7
     - Timer lateness adds up over the PROBE_LIMIT + 1 expiries of a give-up counted in
       probes, so the give-up can come after the hole skip.
     - medium
     - The give-up is an absolute deadline from the last answer, late by at most one
       expiry. The timer order counts 91 ticks of lateness, and the defaults of
       HOLE_TIMEOUT and TOMBSTONE rise to 256 and 240.
     - ``test-recovery-slow-sender-dropped``
   * - R4-8
     - The protocol model did not follow the changed give-up, NO_ROOM end and PROBE
       answers.
     - medium
     - The protocol model and the Python model follow them.
     - ``make model``
   * - R4-9
     - A deferral counted in tries stretches with timer lateness, and a serial compare of
       2 x RESEND_TIMEOUT fails at 2^15 or more.
     - low
     - The deferral keeps its start tick and compares the unsigned 16-bit age with
       min(2 x RESEND_TIMEOUT, 32,768).
     - ``test-inbound`` (test_deferral_bound_capped)
   * - R4-10
     - A pass capped at the sent offset that finds nothing still counts a round.
     - low
     - Dropped with R4-4.
     - not applicable, the change was dropped
   * - R4-11
     - A stall test qualified with tvalid stays blind to a neighbour that drops packets
       without presenting them.
     - low
     - Every cycle with the input not ready counts, whatever tvalid is. Under
       backpressure level 0 then recovers through the forced pass. Listed.
     - ``test-drain-monitor`` (test_stalled_input)
   * - R4-12
     - A late duplicate ACK UNKNOWN or a refusal of an older attempt restarts the give-up
       clock without telling anything about the receiver's hole.
     - low
     - Only answers that are taken set the answer tick.
     - ``test-sender-give-up``
   * - R5-1
     - PROBE_TIMEOUT 300 and PROBE_LIMIT 255 saturate the give-up time at 65,535 ticks. An
       unsigned age checked about every 300 ticks wraps before it reaches that value, so
       the message probes for ever.
     - low
     - The give-up time saturates at 2^15 ticks, which every check spacing below 2^15
       reaches.
     - ``test-sender-final``
   * - R5-2
     - 240 WINDOW and 16 NO_ROOM refusals bring the attempt to 0 in the final state. A
       RESEND of the receiver's own pass, which carries attempt 0, then ends the message
       NO_ROOM although the receiver holds it.
     - low
     - The attempt wraps from 255 to 1, never to 0. The protocol model found the same case.
     - ``test-sender-final`` (test_final_attempt_wraps), ``make model``
   * - R5-3
     - With UNSCHED_BYTES below 4,096 a first-packet answer asked for a range that ended
       neither on a packet boundary nor at the message end, which the sender drops as
       malformed.
     - low
     - The first-packet answer is always 4,096 bytes, and UNSCHED_BYTES must be a multiple
       of 4,096.
     - ``test-classifier`` (test_probe_answer_by_level)
   * - R5-4
     - The classifier's unit model took a RESEND's attempt as 0 on its way to the outbound
       table, so a fault that dropped it would pass the unit tests.
     - low
     - The model passes the attempt of a RESEND.
     - ``test-classifier``
   * - R5-5
     - The sender's timer settings loaded every cycle and the control stage of the
       transmit scheduler was enabled in every idle cycle, so neither could be gated.
     - low
     - Each setting loads only when it differs, and the control stage only when it has
       work.
     - ``test-idle-window`` (which does not watch these flops), ``make power``
   * - R5-6
     - The PROBE priority (seven compares and a count) and the deferral compare were added
       in single stages.
     - low
     - Synthesis met 533 MHz with both in place.
     - ``make synth``
   * - R5-7
     - The drained vector reads every level drained at reset, and a clear CTRL.ENABLE keeps
       every level undrained.
     - low
     - The specification states both.
     - ``test-drain-monitor`` (test_stall_through_init)
   * - R5-8
     - No test reaches a final-state PROBE refused again, a GRANT during the final backoff,
       or asserts that a random test forced a pass.
     - low
     - Listed.
     - ``test-sender-final``, ``test-recovery-forced-under-loss``, which fails
   * - R6-1
     - Packet 0 of a restarted attempt could be held back by the send guard when the restart
       fell in the epoch of its refusal, so a lost restart was asked for again about 60 ticks
       later.
     - medium
     - Every send stores at least one packet as settled, so packet 0 is settled once sent,
       also after a restart.
     - ``test-sender`` (test_restart_in_the_epoch_of_its_refusal)
   * - R6-2
     - With the resend queue full, a RESEND at or past the settled offset but below the sent
       offset was dropped whole, with no BUSY NOT_SENT, and cost the receiver a round.
     - low
     - The drop and the split both test the settled offset.
     - ``test-sender`` (test_full_queue_answers_recent_range)
   * - R6-3
     - A RESEND_TIMEOUT below 64 ticks is legal, and then a lost packet can be held back by
       more than one pass.
     - low
     - The timer order states it as a cost rule with its bound. No round is counted.
     - ``make model`` (PM-13)
   * - R6-4
     - The send guard is fixed at 32 ticks while TICK_CYCLES is writable. Below 43 cycles a 2
       us round trip no longer fits and late-send copies return.
     - low
     - A timer order row states the limit. Listed.
     - ``test-gaps-short-tick-late-send`` (0 bytes sent twice at TICK_CYCLES 40)
   * - R6-5
     - The guard's margin leaves out time spent in the transmit path (DATA_GAP, header
       backpressure, payload fetch). A packet held there longer counts as settled and is sent
       twice.
     - low
     - The specification states it. Listed.
     - ``test-gaps-late-send-backpressure``, which fails
   * - R6-6
     - The protocol model could settle every packet before a pass, which would hide the
       delayed recovery of a lost, unsettled packet.
     - low
     - The model settles only what was sent before the previous RESEND, and covers a lost
       packet held back and then delivered.
     - ``make model``
   * - R6-7
     - The new compares of stage 3 sit on the outbound table's tightest layout path from
       ``now``.
     - low
     - The guard epoch of now is taken in stage 2, so stage 3 compares RAM data with flops.
     - ``make synth``, ``make pnr-outbound``
   * - R6-8
     - The RTL and the Python model could decide a clip on different ticks at an epoch
       boundary.
     - low
     - No testbench compares the engine's sender answers with the model, so nothing changed.
     - not applicable
   * - R6-11
     - ``test-recovery-probe-overtakes`` counted the copies of every peer's messages against
       the early PROBEs of one message. All 16 early PROBEs were answered with one packet
       each, and no level read drained.
     - medium
     - The test bounds the copies of each message by one packet for each of its own early
       PROBEs.
     - ``test-recovery-probe-overtakes``
   * - R6-12
     - No test showed the drain misread of R3-13. A 200 KiB message held 6,000 cycles
       upstream of the downlink was sent again by 98,304 bytes for one PROBE.
     - medium
     - The stateless answer is always the first packet, and the classifier checker asserts
       it.
     - ``test-recovery-probe-held-upstream``, ``test-classifier``
       (a_probe_answer_first_packet)
   * - R6-13
     - With the first-packet answer, a multi-packet message that lost every unscheduled
       packet waits for a resend pass for the rest, about RESEND_TIMEOUT longer, and about 3
       x RESEND_TIMEOUT a packet if its level reads undrained.
     - medium
     - The specification states the cost. Listed.
     - ``test-loss-incast`` (ratio unchanged at 1.03)
   * - R6-14
     - Copies made for early PROBEs count as retransmitted bytes. With queues deeper than
       PROBE_TIMEOUT and 1% drops, the ratio to dropped bytes can exceed 1.25 under either
       answer rule.
     - medium
     - Listed.
     - ``test-gaps-early-probes-under-loss``, which fails
   * - R6-15
     - Leftovers of the old answer: the drained input of the classifier, the model's drained
       choice, and a single-packet answer of length 0 when UNSCHED_BYTES is 0.
     - low
     - The input and the choice are gone, and a single-packet message is answered with its
       whole length.
     - ``test-classifier`` (test_probe_answer_by_level), ``make model``
   * - R6-20
     - A message refused once, with BACKOFF 106, PROBE_TIMEOUT 15 and PROBE_LIMIT 8, gave up
       121.6 ticks after the refusal although its restart was delivered and acknowledged at
       123.7. The backoff counted toward the give-up age.
     - high
     - A refusal taken sets the answer tick to the backoff deadline.
     - ``test-edge-backoff-into-give-up``, ``test-sender-give-up``
   * - R6-21
     - Any answer taken during the backoff set the answer tick back to now, which brought
       R6-20 back.
     - medium
     - An answer taken while the backoff runs and is not yet due keeps the backoff deadline.
     - ``test-sender-give-up`` (the five backoff cases)
   * - R6-22
     - The reference model's probe timer ran through a backoff and sent PROBEs there. It also
       dropped refusals in the final state, did not saturate the give-up, restarted at once
       on a GRANT in the final backoff, and put a message back in the final state on a WINDOW
       refusal.
     - medium
     - The model follows the specification on each point.
     - ``test-ref-model`` (the final-state and backoff cases)
   * - R6-23
     - The registers of the backoff case broke the timer order once the backoff counts in it.
     - low
     - The test raises HOLE_TIMEOUT to 350 and TOMBSTONE to 250.
     - ``test-edge-backoff-into-give-up``
   * - R6-24
     - A refused MSN can still be held by the receiver (R3-7) and tombstoned while its sender
       backs off.
     - low
     - A timer order row keeps the whole sum below RESEND_TIMEOUT + TOMBSTONE.
     - ``test-gaps-refused-then-tombstoned``
   * - R6-25
     - A backoff expiry made late by the wheel moves the first give-up check past the
       intended deadline when the give-up time is short.
     - low
     - A timer order row asks for a give-up time of at least 91 ticks.
     - ``test-sender-gaps``
   * - R6-26
     - Several sentences still measured the give-up from the last answer alone.
     - low
     - Reworded.
     - not applicable
   * - R6-30
     - A deadline already passed when armed, after the wheel had left that tick, waited in
       the pointer's bucket for the next tick: 7 to 112 cycles at the default tick, against
       the bound of 13 for a lone timer.
     - medium
     - Such deadlines go on a late list that the next pass visits ahead of its bucket.
     - ``test-timer``
   * - R6-31
     - The timer wheel proof passed on the faulty wheel too, because its wait limit allows a
       tick.
     - medium
     - The harness proves that a waiting wheel with late entries starts a pass at the next
       edge. A planted copy that waits for the tick fails it at step 7.
     - ``make formal`` (timer-wheel)
   * - R6-32
     - The checker's wait limit of links plus 16 cycles is below a legal wait (2,491 cycles
       seen), so the checker could fire on a correct wheel.
     - medium
     - Listed.
     - ``test-timer``
   * - R6-33
     - At a 16-cycle tick with one expiry taken in four cycles, the wheel falls a lap behind
       and expiries come 14,355 cycles late.
     - medium
     - The specification states that the bounds hold only within one lap. The unit test that
       shows it is expected to fail and is listed.
     - ``test-timer`` (owner_holds_expiries_off_short_tick)
   * - R6-34
     - A deadline nearly 2^15 ticks ahead is filed late while the wheel lags, expires at once
       and is linked again until the wheel catches up.
     - low
     - Listed. Nothing is lost.
     - ``test-timer-gaps``, which fails
   * - R6-35
     - The visit registers loaded on every pass, also one that only skips empty buckets.
     - low
     - They load only on a pass that visits.
     - ``test-timer``, ``make formal``
   * - R6-36
     - The new path from the bucket heads to the link RAM's write data was timed only before
       the final commit.
     - low
     - Synthesis was run again on the final RTL.
     - ``make synth``, ``make pnr-timer``
   * - R6-37
     - No formal cover joins the late list to a bucket.
     - low
     - The harness covers it, and ``make formal`` runs the cover task, which fails on an
       unreached cover.
     - ``make formal`` (timer-wheel-cover)
   * - R7-1
     - Peers numbered consecutively with MSNs from 0 fill part of the lookup: 16 peers x 8
       MSNs place 112 of 128 messages, 16 x 64 place 272 of 1,024, and the rest are refused
       BUSY NO_ROOM with slots free.
     - high
     - New bank hashes, each an XOR of a permutation of the MSN and two rotations of the src
       id, so that consecutive and power-of-two strided ids spread over both banks.
     - ``test-classifier`` (test_consecutive_peers_fill), ``test-ports-rx-lookup-16x8``,
       ``-16x64``, ``-32x32``, ``-64x16``
   * - R7-2
     - The first new hash placed 208 of 1,024 keys for 64 peers at a stride of 16 with 16
       MSNs each, the state of every peer after a new incarnation.
     - medium
     - Bank 0 and bank 1 mix the src id by two different rotations each. Seven bases of 16
       consecutive peers x 64 MSNs still place 784 of 1,024, listed.
     - ``test-classifier`` (test_consecutive_peers_fill)
   * - R7-3
     - Back-to-back DATA from ten peers is taken one header in two cycles, because the
       single-port peer-row, seen-word and lookup RAMs are read at stage 1 and written at
       stage 4.
     - high
     - Posted write buffers with forwarding in front of each of these RAMs, each RAM split
       in halves on the address bit that src id bit 0 enters, and admission by buffer room.
       The inbound state still admits one operation in two cycles, listed.
     - ``test-classifier`` (test_input_rate), ``test-ports-rx-input-rate-b``,
       ``test-ports-rx-input-rate-a``
   * - R7-4
     - A stage-4 write that replaces the buffered entry draining in the same cycle is lost,
       and with it a seen bit, so a duplicate single-packet message is delivered twice.
     - high
     - The replaced entry stays buffered with the new data. The pipeline model drains and
       replaces one address in the same step.
     - ``test-classifier`` (buffer assertions and cover), ``make model`` (pipeline)
   * - R7-5
     - A read that matches both a buffered entry and the write entering in its cycle has no
       stated winner, and a one-hot OR returns a corrupt row.
     - medium
     - The entering write wins, and an assertion checks it.
     - ``test-classifier``
   * - R7-6
     - A release that waits for buffer room can be passed without bound by headers that read
       the table and write nothing.
     - low
     - No header passes a waiting release.
     - ``test-classifier``
   * - R7-7
     - A stream in which every header writes the row of a different peer is taken at one
       header every two cycles, below one a cycle.
     - low
     - Listed with the figures.
     - ``test-classifier`` (test_input_rate)
   * - R7-8
     - A message taken from the transmit heap ahead of time is never compared with a smaller
       one that enters the heap later, so it is sent whole ahead of it (A x26, S, A x12, B
       x62, S2 in the sequence of the test).
     - high
     - Every insertion marks the messages already taken out as stale. A stale current
       message hands the queued ones back and goes through the heap before its next packet,
       and only a last packet or a message the heap returned straight into the current place
       is sent first.
     - ``test-sender-order``, ``test-ports-tx-sender-srpt-order``,
       ``test-ports-tx-sender-srpt-random``
   * - R7-9
     - A chain of arrivals that preempt a stale current message each send a packet ahead of
       a smaller sendable message, up to 1,023 packets.
     - low
     - A notification that preempts a stale current message sends no packet before the heap
       is consulted.
     - ``test-sender-order`` (test_order_preempt_chain)
   * - R7-10
     - The order check ended a message's wait at its last packet, so messages waiting for a
       GRANT were never checked.
     - low
     - A wait ends at the send that uses up the credit, and GRANTs arrive late in one case.
     - ``test-sender-order`` (test_order_late_grants)
   * - R7-11
     - With GRANT_QUANTUM above GRANT_WINDOW, or GRANT_WINDOW below 4,096, a message stops
       being granted once its granted bytes have arrived, and its PROBEs are answered BUSY
       WAITING forever.
     - high
     - The grant window is max(GRANT_WINDOW, 4,096) and the step min(GRANT_QUANTUM, the
       window rounded down to 4 KiB). The specification states the pacing rule.
     - ``test-grant`` (test_stalling_registers, test_quantum_past_window_random),
       ``test-ports-rx-grant-pacing``, ``test-ports-rx-grant-pacing-registers``
   * - R7-12
     - A step taken from the window register's old value after a write to GRANT_WINDOW could
       pair the new window with the old step and stall a message.
     - low
     - Window and step are formed from the registers in the same cycle.
     - ``test-grant`` (test_registers_written_mid_message)
   * - R7-13
     - BUSY_SENT does not count the BUSY WAITING answers of the inbound state.
     - low
     - The inbound state raises a counter event for each, added to the classifier's.
     - ``test-inbound``, ``test-ports-rx-busy-sent``
   * - R7-14
     - A PROBE at priority 7 overtakes its queued packet 0, the unseen MSN is answered with
       packet 0, and it is sent again with nothing dropped.
     - high
     - A PROBE of an unseen MSN is answered RESEND UNSEEN, after which the sender's next
       PROBE goes in line at packet 0's priority. Only a PROBE in line that finds the MSN
       unseen is answered RESEND LOST, which sends packet 0 again.
     - ``test-ports-rx-probe-overtakes-first``, ``test-recovery-probe-overtakes``,
       ``test-gaps-early-probes-under-loss``, ``test-sender`` (test_unseen_answers), ``make
       model`` (PM-14)
   * - R7-15
     - The first plan sent packet 0 again on the second UNSEEN answer, a fixed 8 us after
       the first. A queue of 8.6 us, as in the test, or the 31 us of the incast use case
       still makes a copy.
     - high
     - Replaced by the PROBE in line, which does not depend on the queue depth.
     - as R7-14
   * - R7-16
     - Restarting the message on RESEND LOST sends again packets that the PROBE in line
       passed by jitter or inside the block, and can leave two sends of one message in
       flight.
     - medium
     - RESEND LOST sends packet 0 only and advances the attempt, so other LOST answers still
       on their way are stale.
     - ``test-sender`` (test_unseen_answers), ``make model``
   * - R7-17
     - A PROBE in line sent at once can leave right behind a restarted packet 0 and overtake
       it by jitter.
     - medium
     - The PROBE goes in line on the timer once packet 0 is out, and every send of packet 0
       clears the in-line bit.
     - ``make model``
   * - R7-18
     - A write of CUTOFF or PRIO_SPLIT while messages are in flight makes a PROBE look in
       line at another level, and the window's timer order holds only for CUTOFF[0] of 256
       or more.
     - low
     - Listed.
     - none
   * - R7-19
     - A TX completion PEER_RESET carries the incarnation of the answering ACK UNKNOWN, and
       BUSY NOT_SENT the src incarnation of the RESEND, instead of the incarnation recorded
       with the MSN.
     - medium
     - Operations that read the send-state row take the recorded incarnation from it. ACK OK
       and ACK ABORTED take the answer's, which the receiver's check makes equal to it.
     - ``test-sender-held``, ``test-sender``, ``test-ports-tx-peer-reset-incarnation``
   * - R7-20
     - Reading the send-state row for every ACK to find the recorded incarnation takes three
       port operations per 256-byte message against the budget of two.
     - medium
     - ACK OK and ACK ABORTED keep the answer's incarnation, listed as a weakness for a
       faulty receiver.
     - ``test-throughput-256``
   * - R7-21
     - A TX completion OK is written while descriptors of the command's restarted packets
       are still held at the descriptor output, so the DMA neighbour reads a buffer that
       software already has back.
     - high
     - Lists of packets in transit per slot and generation. A TX completion waits until its
       command's descriptors have left, in one park register that later completions pass.
     - ``test-sender-held``, ``test-ports-tx-completion-order``
   * - R7-22
     - One completion that waits for its descriptors holds every later completion, and a
       held descriptor output then stops the receive input.
     - medium
     - One park register lets later completions pass. A second waiting completion still
       holds the queue, listed.
     - ``test-sender-held``
   * - R7-23
     - With the completion ring full, a probe expiry admitted ahead of an ACK OK already
       taken ends a delivered message TX TIMEOUT.
     - high
     - An answer counts from the tick it was taken at the input, and the give-up is judged
       at the oldest tick still held in the receive path.
     - ``test-sender-held``, ``test-ports-tx-give-up-ring-full``
   * - R7-24
     - Judging the give-up at an old held tick lets an answer held for 1,100 ticks renew a
       message that its receiver has aborted and forgotten, which is then answered ACK OK.
     - high
     - A GRANT, RESEND or BUSY WAITING that reaches the live lane a give-up time after it
       was taken is dropped and counted in CTRL_DROPPED.
     - ``test-sender-held`` (test_stale_answer_is_dropped)
   * - R7-25
     - Packets or PROBEs held at the block's own outputs count toward the give-up, so a
       delivered message ends TX TIMEOUT.
     - high
     - A probe expiry that finds the message's packets waiting since its previous expiry
       sends nothing and defers the give-up, at every such expiry (R9).
     - ``test-sender-held``, ``test-ports-tx-give-up-headers-held``,
       ``test-ports-tx-give-up-descriptors-held``, ``test-ports-hold-retransmission-held``
   * - R7-26
     - An unbounded deferral under a congested header output lets the receiver abort the
       message and drop its tombstone, after which a PROBE is answered ACK OK for a message
       that was not delivered.
     - high
     - A deferral granted once ended delivered messages TX TIMEOUT under a long hold and
       was replaced by the unbounded one. The case stands as R9-2, listed.
     - ``test-sender-held`` (test_held_header_gives_up_after_release)
   * - R7-27
     - The known-issues readers accepted any quoted test name, cover bin or mutant, so tests
       named in reason texts could fail with CI passing, and a row whose test fails
       unmutated counted as killed.
     - high
     - Each reader takes only its own list of the known-issues file and fails on a line it
       cannot read. The mutant run runs each test once on the unmutated design.
     - ``make test``, ``make coverage``, ``make mutants``
   * - R7-28
     - The power ratio was measured on gated netlists while the units were laid out from
       netlists without clock gates.
     - medium
     - The units are laid out from netlists with the same clock gating as the power
       measurement.
     - ``make pnr``
   * - R7-29
     - Every unit port had a quarter period of budget on each side, so the two sides of a
       wire between units could take 1.5 periods, and combinational paths through a unit
       were timed against the full period.
     - medium
     - Each wire between units has an arrival time, so that both sides add up to one period,
       and the engine assembled from the routed units is timed.
     - ``make pnr`` (pnr-assembled)
   * - R8-1
     - The proof's always-open gate model was checked by a property that held by
       construction, so a word gate that missed the set never failed it.
     - high
     - The property reads the gate's own enable. With the set left out of the link word's
       enable (on a copy) the proof fails at step 5.
     - ``make formal`` (timer-wheel)
   * - R8-2
     - The timer wheel's flag vectors were each written from many gated clocks, with the
       lint waiver for several drivers.
     - medium
     - Each word is a register of its own, and the vectors are wires gathered from them.
     - ``make lint``, ``test-timer``
   * - R8-3
     - A posted read's data is valid only in the cycle after the read, and nothing checks
       that a consumer takes it then.
     - medium
     - Every consumer was read (inbound stage 1, peer window and lookup stage 2, all
       without stalls) and the rule is stated at the port. No assertion, listed.
     - ``test-inbound``, ``test-classifier``
   * - R8-4
     - Some gate enables come from unit inputs (the expiry ready of the timer wheel, the
       register port's valids, the host's event inputs), which leave a latch-type gate
       less time than a data enable.
     - medium
     - The enables are timed in the unit layouts against the port arrivals, and between
       units in the assembled timing.
     - ``make pnr`` (pnr-timer, pnr-host, pnr-assembled)
   * - R8-5
     - An unknown enable at a clock gate loads the register in four-state simulation,
       where an enable multiplexer would hold it.
     - low
     - Left as it is, listed.
     - none
   * - R9-1
     - A hold of the outputs longer than the timer order's margin keeps a message whose
       packet 0 was lost past the receiver's hole timeout. A later message's DATA at the
       window end overtakes the held retry in the fabric, the MSN is skipped, and the
       retry is answered ACK OK.
     - high
     - The give-up is bounded again by one deferral and a limit past which no
       answer counts and nothing is sent, whatever the outputs hold.
     - ``test-ports-bound-aborted-after-hold``, ``test-ports-backlog-header-held-bound``,
       the skip itself untested
   * - R9-2
     - Under a long hold, TX completions that wait for their descriptors stall the
       receive input, the receiver's ACK ABORTED after its resend rounds is dropped, and
       its tombstone is freed before the hold ends. The held retransmission is then
       answered ACK OK.
     - high
     - As R9-1, and ended slots keep waiting completions from stalling the input.
     - ``test-ports-hold-completion-stall``, ``test-ports-bound-aborted-after-hold``
   * - R9-3
     - A hold of one engine's outputs also holds its ACK OK to a peer, which gives up a
       message that the engine delivered.
     - high
     - Control headers pass data that waits for descriptor room, so a hold of the
       descriptor output no longer holds the engine's answers. A hold of the header output
       still does, listed.
     - ``test-pair-descriptors-held``
   * - R9-4
     - The changed text let a packet that was only waiting suppress the PROBE, so a
       message that sends its last packets slowly under backpressure was given up without
       a PROBE.
     - high
     - Only a held packet suppresses the PROBE, as the live lane does.
     - ``test-ports-tx-give-up-descriptors-held``, ``test-ports-hold-header-held``
   * - R9-5
     - A stall mark sampled at probe expiries misses a stall between two expiries, which
       drops the last answer before the give-up.
     - high
     - The stall rule is gone. A full completion ring no longer stalls the input
       (R10-1), and answers dropped at an input that a hold of an output stops count for
       nothing, listed.
     - ``test-ports-hold-short-stall``, ``test-ports-tx-give-up-input-stalled``
   * - R9-6
     - One probe interval after a stall leaves one PROBE 1 us over the round trip.
     - medium
     - As R9-5.
     - ``test-ports-hold-silent-peer-stall``
   * - R9-7
     - Stalls that keep coming put off the give-up of messages to a receiver that is
       gone for as long as they go on.
     - medium
     - No stall puts the give-up off any more.
     - ``test-ports-bound-silent-peer-slow-host``
   * - R9-8
     - The changed text still said that a waiting packet defers once, gave the old worst
       case, and did not say when the stall bit is cleared.
     - low
     - Reworded. The worst case is 226 ticks after the latest of the last answer, the end
       of the last backoff and the last stall, plus one give-up time for each deferral.
     - none
   * - R10-1
     - A full completion ring still stopped the timer wheel. Every inbound expiry waited
       for completion room, the wheel's one expiry stream waited on it, and no outbound
       PROBE or give-up ran until software consumed.
     - high
     - Inbound expiries are admitted without completion room, and an abort without an
       entry is tried again 4 ticks later (later widened by R10-17).
     - ``test-inbound`` (test_abort_waits_for_completion_room),
       ``test-ports-bound-long-stall``
   * - R10-2
     - Under a hold of the descriptor output, one ACK ABORTED was all that kept a
       given-up message's packets, whose headers had left, from being delivered after the
       hold. A DMA neighbor that sends headers in order, a receiver that drops the abort
       for completion room, or one loss in the fabric lets them through.
     - high
     - The interface states the DMA neighbor's order (a header without payload is sent as
       it is taken). A discard of ended messages' packets inside the transmit path was
       planned (R10-13, R10-14) and not built, so a lost or dropped ACK ABORTED still
       lets those packets through, listed.
     - ``test-ports-tx-give-up-descriptors-held``,
       ``test-ports-backlog-descriptors-held-control``
   * - R10-3
     - A DATA header presented at a held header output cannot be withdrawn. A message
       given up at its limit during the hold is delivered by it after the release, ahead
       of its ACK ABORTED.
     - high
     - None within AXI4-Stream, which lets the neighbor hold ready low for any number of
       cycles. Listed, with the choice between a bound on holds and a discard at the
       interface left to the customer.
     - ``test-ports-hold-header-held``, which fails
   * - R10-4
     - The plan changed the expected outcome of the earlier tests of held outputs and
       receive stalls and did not say how.
     - high
     - Each was rewritten to the new rules: holds longer than twice the give-up time end
       TIMEOUT with nothing delivered afterwards, and the completion ring no longer
       stalls the input.
     - ``test-ports-tx-give-up-descriptors-held``, ``test-ports-tx-give-up-input-stalled``,
       ``test-ports-hold-*``, ``test-pair-descriptors-held``,
       ``test-pair-slow-host-loopback``
   * - R10-5
     - The tick at which an expiry is judged against the limit was not defined. At now, an
       answer taken just before the limit and still in the receive path loses to the
       give-up. At the judged tick, a PROBE can leave two ticks past the limit.
     - medium
     - Judged at the receive-path tick, and an expiry held back by the receive path sends
       no PROBE once now is past the limit. The timer order counts the two ticks.
     - a_no_probe_past_limit of the outbound checker, ``test-sender-limit``,
       ``test-ports-bound-long-stall``
   * - R10-6
     - A limit held as a 16-bit tick wraps once the give-up time reaches 16,384 ticks, and
       every message would be given up at its first expiry.
     - medium
     - Ages are compared against a span saturated at 32,768 ticks.
     - ``test-edge-give-up-saturation``, ``test-sender-give-up``
       (test_give_up_time_saturated)
   * - R10-7
     - A BUSY NO_ROOM for single-packet DATA without completion room counts toward the
       sender's BUSY_LIMIT, so slow software would end its peers' messages NO_ROOM.
     - medium
     - Such DATA is dropped unanswered and left unseen, as if lost, and the sender's
       PROBE recovers it.
     - ``test-ports-backlog-single-packet-dropped``, ``test-classifier``
   * - R10-8
     - Whether a last packet dropped for completion room counts as progress was left open.
       If not, the rounds run out while software is slow.
     - medium
     - It counts as progress, as every DATA does.
     - ``test-inbound`` (test_last_packet_without_completion_room),
       ``test-ports-backlog-rx-last-packet``
   * - R10-9
     - The list of what stays open missed the stall cases that return for holds of other
       outputs, the wheel's stop, and the known issues that the change closes.
     - medium
     - The known issues list each.
     - none
   * - R10-10
     - The plan did not say where an ended slot keeps its status, and its expiry reads the
       descriptor RAM, which the port budget does not list.
     - low
     - A status field and an abort-owed bit in the send-state row. Every expiry already
       reads the descriptor RAM, as listed.
     - none
   * - R10-11
     - How the transmit path learns that a queued send belongs to an ended message was not
       said.
     - low
     - Every send passes the live lane's slot check, which an ended slot and a slot past
       its limit fail.
     - a_no_data_past_limit of the outbound checker, ``test-sender-limit``
   * - R10-12
     - Under a long descriptor hold, parked completions turn later ends into ended slots,
       which can fill the table and stop command intake until the hold ends.
     - low
     - Bounded by the 1,024 slots, listed.
     - none
   * - R10-13
     - The discard of packets inside the transmit path (not built) still leaves the header
       presented at a held header output, and up to two packets committed at the output
       buffers.
     - high
     - As R10-3. The discard was not built.
     - none
   * - R10-14
     - The discard would need rules the plan lacked: a packet waiting to be discarded must
       not count as waiting data, the void flag must belong to the packet at the head in
       the cycle of the pick, and a discard must not share a cycle with a leave of its
       kind. Without the descriptor FIFO, earlier tests lose their premise.
     - high
     - Recorded for the discard, which was not built.
     - none
   * - R10-15
     - Building the plan showed that the ACK OK rule (an ACK OK taken past the limit ends
       the message TIMEOUT) needs a read of the send-state row by every ACK OK, a third
       access of that single-port RAM per message. The sender's rate fell to one DATA header
       in 3.1 cycles (0.322 a cycle), below the requirement.
     - high
     - The rule was dropped. Instead no expiry waits on an output (R10-16, R10-17), so the
       wheel's lateness bound, which the timer order counts, covers an ACK OK taken between
       the limit and the give-up.
     - ``test-sender`` (test_throughput_256)
   * - R10-16
     - Expiries that send a PROBE or an ACK ABORTED waited for control request room, so a
       hold of the header output stopped the outbound give-ups.
     - high
     - The live lane admits expiries without that room. A PROBE without room is not sent,
       and an ACK ABORTED without room is owed by the ended slot and sent by a later expiry.
     - ``test-sender-held`` (test_held_control_owes_abort),
       ``test-ports-backlog-header-held-bound``
   * - R10-17
     - Inbound expiries also waited for room in the event queue, which a grant scheduler
       held up by a GRANT waiting for the header output can keep full, and for RESEND and
       END room.
     - high
     - Inbound expiries are admitted without room in the RX descriptor, control request,
       event and completion queues, and a pass or abort without its entries is tried again
       4 ticks later.
     - ``test-inbound`` (test_pass_waits_for_control_room,
       test_abort_waits_for_descriptor_room, test_abort_waits_for_event_room)
   * - R10-18
     - The timer order now rests on the wheel's lateness bound, whose own conditions must
       hold.
     - medium
     - The specification states them with the bound.
     - none
   * - R10-19
     - An ACK OK held in the receive path for two ticks or more while a hold of an output
       stops the input is overtaken by the give-up, and a delivered message ends TIMEOUT.
     - medium
     - None, listed.
     - none
   * - R10-20
     - A PROBE skipped for control room is not counted, and a pass put off for the whole of
       a hold of 2^15 ticks or more can see its deferral age wrap.
     - low
     - The flow-control table states the skipped PROBE, and the wrap is listed.
     - none
