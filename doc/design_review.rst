Design review
=============

The plan was read by reviewers who had only the requirements and the plan, later a
second time, and a third time when the peer window moved to word storage and the resend
and refusal rules changed (rows R3). The drain rule as finally built was read once more
(rows R3-13 to R3-17). Each row below is a case that broke the plan, the change that closed it, and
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
     - None in this release. The fix is the same drain evidence for the stateless PROBE
       answer, with the PROBE carrying its data priority. Listed in the known-issues list.
     - none yet
   * - R3-3
     - PROBEs travelling at the message's data priority queue behind a 63 us backlog, so the
       sender gives up with TIMEOUT and no loss. The same backlog lets a hole skip pass over
       a message whose DATA are still queued.
     - high
     - PROBEs and the sender's ACK ABORTED already travel at control priority 7, so they are
       answered in time. The hole-skip half is closed by R3-4.
     - ``test-classifier`` (test_hole_waits_for_later_word). No test checks the PROBE
       priority at the ports yet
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
     - None in this release: the give-up time should count from the last packet received from
       the receiver. Listed.
     - none yet
   * - R3-7
     - The table fills during an unscheduled burst. Packet 0 is refused, a slot frees, packet
       1 allocates and the rest are stored. The refusal then restarts the message from offset
       0 and 92 KiB are sent twice with nothing dropped.
     - medium
     - None in this release: a restart should first probe. Listed.
     - none yet
   * - R3-8
     - A duplicated packet 0 at the BUSY_LIMIT-th attempt: one copy is refused, the other
       completes the message. The refusal arrives first and the sender reports NO_ROOM for a
       delivered message.
     - medium
     - None in this release: a final PROBE before completing NO_ROOM would settle it. Listed.
     - none yet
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
     - None in this release. Listed.
     - none yet
   * - R3-13
     - A 200 KiB message's 24 unscheduled packets wait behind 147 ticks of higher-priority
       bursts. Its PROBE overtakes them, the MSN is unseen, and the answer is a RESEND of the
       unscheduled range, repeated at every PROBE until the originals arrive, about 480 KiB
       sent again with nothing dropped.
     - high
     - None in this release (same fault as R3-2). The proposed fix answers such a PROBE with
       BUSY WAITING unless the message's unscheduled level is drained, or allocates the slot
       on the PROBE so that the timer and drain rule apply. Listed.
     - none yet
   * - R3-14
     - A sender holds a granted message back with SRPT for 40 us and then sends it at line
       rate. The receiver's next pass finds the level drained before the first new packet
       arrives and asks for the whole granted range, 68 KiB sent twice with nothing dropped.
     - high
     - None in this release. The proposed fix caps every RESEND at an offset known to be
       sent, from the highest DATA received or a sent offset carried by the PROBE. Listed.
     - none yet
   * - R3-15
     - Sixteen messages each wait with a hole at level 0 while refused traffic keeps the
       downlink busy. Level 0 is drained only by an idle downlink and deferred passes never
       time out, so the table stays full and new messages end with NO_ROOM.
     - high
     - None in this release. The proposed fix bounds the deferral (for example two
       RESEND_TIMEOUTs), after which the pass is issued and counts a round. Listed.
     - none yet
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
     - None in this release. The proposed fix counts every tick of a stalled input as an
       arrival for the idle test. Listed.
     - none yet
