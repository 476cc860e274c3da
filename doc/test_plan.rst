Test plan
=========

Every test is self-checking. Expected values come from the transaction-level model of
both endpoints and the fabric (``dv/model``), written from the specification, or from an
independent reference inside a unit testbench. Bound SystemVerilog checkers
(``dv/checkers``) carry the concurrent assertions and are on in every run. A run passes
only with a results file, no failed test and no assertion message in the log. Each make
target below is one verdict, and ``make test`` runs them all. Seeds are fixed in the
tests.

Unit testbenches
----------------

Only the units whose faults are hardest to reach from the top have a testbench of their
own.

=========================  ==================================================================
Target                     Contents
=========================  ==================================================================
``test-heap``              Heap at 15 and 2,047 places against a sorted reference: random
                           mixes of the three operations, full and empty heap, equal keys,
                           arrival wrap, REPLACE below the minimum, back-to-back rate (one
                           operation every two cycles), reset in mid-operation
``test-classifier``        Classifier against its own reference: aliasing keys, two
                           incarnations, table and CAM full, allocation by back-to-back
                           packets, window cases and the 2^32 wrap, hole timeout, malformed
                           headers by reason, single-packet rate, release racing a lookup,
                           random traffic, reset in traffic, the pipeline model's cases,
                           peers filling the lookup banks (16 x 8, 16 x 64, 32 x 32 and
                           64 x 16 from src 0 and 100, 64 x 16 at stride 16 and 128 x 8
                           at stride 8), input rate of DATA
                           from 10 peers back to back, with and without table writes, of
                           the worst case and of the 256-byte mix from 64 peers, single-packet
                           DATA dropped while the completion output is held, the
                           answer to a PROBE of an unseen MSN in line and not
``test-inbound``           Inbound state with a reference of its rules: random messages,
                           unaligned allowance, back-to-back operations on one slot,
                           backpressure, PROBE answers, resend scans, rounds exhausted,
                           tombstone and release, grant path, one BUSY_SENT event for every
                           BUSY WAITING answer, admission rate of DATA on ten slots in turn
                           and on ten slots in one half of the RAMs, and with the completion,
                           control request, RX descriptor, event and timer-arm outputs held:
                           a last packet dropped unrecorded, a peer abort dropped, passes and
                           aborts put off 4 ticks at a time, grant decisions taken only with
                           room
``test-grant``             Grant scheduler against an event-ordered reference: random events,
                           demotion under DATA, a burst of 1,000 scheduled messages with a
                           watchdog, stale entries and admission, preemption of a full active
                           set, equal remaining bytes, reset in traffic, pacing registers that
                           once stopped grants (quantum past the window, window below 4,096
                           or 0) and the largest register values, each message to its end,
                           random traffic with the quantum past the window, window and
                           quantum written between two events of live messages
``test-timer``             Timer wheel against a reference: arms and re-arms, backpressure on
                           expiries, reset with an arm waiting, idle activity, deadlines
                           already passed at every phase of the tick, an owner that holds
                           expiries off or stalls, 2,048 timers due at once, arms far ahead
                           and just behind now, with the lateness of every expiry
``test-sender``            Outbound table and transmit scheduler with a peer model: grants,
                           SRPT order, control answers, RESEND service and BUSY NOT_SENT,
                           backoff, BUSY_LIMIT, probes, PROBE_LIMIT, 256-byte rate, reset,
                           a preempted message given back with three taken ahead (M24),
                           RESEND UNSEEN and LOST: the PROBE in line on the timer, packet 0
                           sent again with the next attempt and a LOST of an earlier attempt
``test-sender-give-up``    The answer tick and the give-up from the last answer or the end of
                           a backoff, answers taken during a backoff, a PROBE at
                           every expiry while sending, refusals not taken, the final state
                           and its decisions, URGENT retransmission at priority 7, the PROBE's
                           priority field
``test-sender-final``      The give-up time saturated at 2^15 ticks (R5-1), a final PROBE
                           refused again and an answer during the final backoff (R5-8), the
                           attempt wrapping from 255 to 1 (R5-2)
``test-sender-order``      Sender SRPT order against a reference of the rule for messages
                           taken from the transmit heap ahead of time: small messages posted
                           while large ones are sent, a chain of preempting arrivals, random
                           lengths and times with the header output stopped now and then,
                           GRANTs in steps that arrive late, and one heap operation a message
                           for a stream of single-packet messages
``test-sender-held``       The incarnation recorded with the MSN in PEER_RESET and BUSY
                           NOT_SENT after a first-contact restart, no TX descriptor after the
                           command's TX completion while another completion passes it, an
                           answer behind a held control output, no give-up while
                           descriptors or a PROBE of the message wait at the outputs for one
                           and a half give-up times, the give-up at the limit during a hold
                           of the header output, a receive stall that puts no give-up off,
                           no give-up while the message's ACK OK waits behind a full
                           completion queue, control taken and expiries run while the
                           completion output is held, and an ACK ABORTED owed while the
                           control output is held, sent with or ahead of the completion,
                           with the control input through a queue as deep as the
                           classifier's
``test-sender-limit``      Answers one tick before the limit and at it, with and without a
                           deferral, a late expiry past the limit, DATA and retransmissions
                           past it, an ACK OK past the limit before the give-up and after
                           it, an ACK OK to an ended slot, and a first-contact restart at the
                           limit
``test-ref-model``         The model against itself, without the simulator: traffic both
                           ways with reordering and duplicates, the word window and its
                           hole skip, the past bit and the hole clock, a base move over
                           all 32 words, sender ACK ABORTED under the incarnation and
                           window rules and the lookup of an older one, PROBE answers,
                           attempt numbers and stale refusals, WINDOW refusals beyond
                           BUSY_LIMIT, echo incarnations, src incarnations on RX
                           descriptors, probes of held-back messages, the give-up from
                           the last answer or a backoff's end and its saturation, no
                           give-up while a PROBE waits in the sender's own queue, the
                           final PROBE and refusals in the final state, forced passes, the
                           RESEND UNSEEN and LOST answers to a PROBE of an unseen MSN, the
                           sender's PROBE in line on the timer and packet 0 sent again for
                           LOST, grant pacing under
                           extreme register values, resend passes deferred
                           without drain evidence, the pass cursor, a repeated GRANT
                           ahead of a decision in flight, answers after a tombstone, and
                           the incast without loss. The incast of ``test-loss-incast``
                           and its light variant, through the strict-priority downlink
                           against the 1.25 retransmission bound, is the target
                           ``test-ref-model-incast-loss``, and the incast with outcast
                           through a reordering fabric is ``test-ref-model-reordered``
=========================  ==================================================================

Top-level tests
---------------

==========================================  ==================================================
Target                                      Requirement or review row
==========================================  ==================================================
``test-top-single-engine-to-peer``,         messages of 1 byte, 256 bytes, 4 KiB, 4 KiB + 1
``test-top-single-peer-to-engine``          and 96 KiB each way
``test-top-many-peers-both-ways``           sixteen peers both ways, exactly once, byte-exact
``test-top-large-then-small-one-peer``      DR-2
``test-top-first-contact`` and two          incarnation handshake, DR-5
variants
``test-top-malformed-headers``              use case 5, every malformed reason
``test-top-bad-command``                    command checks
``test-top-backpressure-everywhere``        backpressure on every output
``test-top-random-start``                   random initial state
``test-top-reset-alone``,                   reset alone, in mid-traffic, access in the first
``test-top-reset-mid-traffic``,             cycle after reset
``test-top-first-cycle-after-reset``
``test-incast-srpt``                        use case 1: granted set after every decision,
                                            grant offsets, downlink utilization of 95%
``test-incast-*`` (five more)               equal remaining bytes, a 1-byte message, lengths
                                            not a multiple of 4 KiB, a grant crossing a
                                            retransmission, the table filling during an
                                            unscheduled burst (R2-1)
``test-loss-incast``,                       use case 2: completion, RESEND ranges, the 1.25
``test-loss-incast-light``                  retransmission bound, duplicates (full load and
                                            0.9 load, strict priority at the downlink, 1%
                                            drops, tail drops)
``test-loss-line-rate-small``               DR-3, R2-2
``test-loss-hole-timeout``                  DR-4
``test-loss-single-packet-probe``           DR-7
``test-loss-starved-grant``                 DR-8
``test-loss-peer-abort``,                   use case 5
``test-loss-resend-timeout``,
``test-loss-table-full-busy``
``test-loss-sender-restart``,               a restarted sender's ACK UNKNOWN names the old
``test-ref-model-sender-restart``           message by its echo incarnation, in the engine
                                            and in the model
``test-loss-data-after-peer-abort``         DATA and PROBE 0 to 8 cycles after a sender's
                                            ACK ABORTED, before the slot is released
``test-loss-abort-before-new-incarnation``  ACK ABORTED before the first DATA of a newer
                                            sender incarnation, a late DATA of the aborted
                                            message, a stale abort, an abort past the window
``test-loss-hole-past-bit``                 the hole clock waits for a header past the base
                                            word, ignores seen MSNs, restarts for a PROBE of
                                            an unseen one, and starts again after a skip
``test-loss-end-pairing``                   two live messages with one src id and MSN under
                                            two incarnations, ended in both orders
``test-loss-refusal-overtaken``             a refusal repeated during the backoff and a stale
                                            refusal of each code after the restart
``test-loss-window-refusals``               WINDOW refusals beyond BUSY_LIMIT, then NO_ROOM
                                            refusals up to BUSY_LIMIT
``test-loss-held-back-probe``               messages held back by sender SRPT behind
                                            four-packet messages, past the peer's hole and
                                            tombstone times (PM-4)
``test-recovery-probe-priority``            priorities at the transmit port, R3-3
``test-recovery-level0-backlog``            forced pass under a level-0 backlog, R3-15, R4-1
``test-recovery-stalled-input``             stalled receive input, R3-17
``test-recovery-probe-overtakes``           PROBEs ahead of their queued packets, copies
                                            bounded per message, R3-2, R6-11
``test-recovery-probe-held-upstream``       packets held upstream of the downlink while the
                                            level reads drained, R3-13, R6-12
``test-recovery-late-send``                 RESEND racing a late send, R3-14
``test-recovery-slow-sender-dropped``       give-up before the hole skip, R3-6, R4-7
``test-recovery-duplicate-at-busy-limit``   duplicated packet 0 at the last refusal, R3-8
``test-recovery-timer-registers``           15-bit timer registers, R3-12
``test-recovery-forced-cost``               cost of forced passes with nothing dropped, R4-2
``test-recovery-refusal-after-allocation``  refusal after a later packet allocated, R3-7
``test-recovery-forced-under-loss``         a forced pass in a random loss run, R5-8
``test-edge-final-refused-again``           final PROBEs refused again, R5-8
``test-edge-grant-in-final-backoff``        GRANT or BUSY WAITING during the final backoff,
                                            R5-8
``test-edge-give-up-saturation``            give-up time saturated at 2^15 ticks, R5-1
``test-edge-abort-past-window``             the reachable part of the out-of-window abort
``test-edge-backoff-into-give-up``          a long backoff before the give-up, R6-20
``test-ports-tx-peer-reset-incarnation``    the incarnation recorded with the MSN in TX
                                            PEER_RESET and in BUSY NOT_SENT
``test-ports-tx-sender-srpt-order``         sender SRPT while larger messages send, each
``test-ports-tx-sender-srpt-random``        packet against a reference of the rule, in a
                                            fixed sequence and with 40 random messages
``test-ports-tx-completion-order``          no TX descriptor of a command after its TX
                                            completion, descriptor output held
``test-ports-tx-give-up-ring-full``         no give-up for an ACK OK taken while the
                                            completion ring is full
``test-ports-tx-give-up-descriptors-held``  with the descriptor output held for three
                                            give-up times, both messages end TIMEOUT at their
                                            limit, each ACK ABORTED leaves before the held
                                            descriptors and the peer delivers neither
``test-ports-tx-give-up-headers-held``      with the header output held for three give-up
                                            times, a message ends OK only if delivered
``test-ports-tx-give-up-input-stalled``     with the completion ring full, the input keeps
                                            taking headers, single-packet DATA without room
                                            are dropped unanswered and stored once offered
                                            again, and a message's ACK OK is taken and ends
                                            it OK
``test-ports-hold-retransmission-held``     a retransmission whose descriptor is held for
                                            four give-up times: TIMEOUT within the limit,
                                            ACK ABORTED ahead of the held descriptor, never
                                            delivered
``test-ports-hold-header-held``             a DATA header held on the header output for five
                                            give-up times: TIMEOUT within the limit and never
                                            delivered (fails, listed)
``test-ports-hold-completion-stall``        TX completions waiting for held retransmissions
                                            while ACK OKs arrive: the input keeps taking
                                            headers and every message ends OK
``test-ports-hold-short-stall``             a PROBE's ACK OK taken while the ring is full
                                            just before the give-up, the message ends OK
``test-ports-hold-silent-peer-stall``       a silent peer's message ends TIMEOUT within the
                                            give-up bound while the ring is full
``test-ports-bound-aborted-after-hold``     a message that its receiver aborts during a long
                                            descriptor hold ends TIMEOUT, its ACK ABORTED
                                            leaves by the limit's bound and no PROBE follows
``test-ports-bound-silent-peer-slow-host``  a message to a silent peer ends TIMEOUT within
                                            the bound while software drains the ring in
                                            bursts
``test-ports-bound-long-stall``             the ring full for six give-up times: the ACK OK
                                            is taken, the message ends OK, no PROBE past the
                                            limit
``test-ports-backlog-*`` (5 targets)        the same cause elsewhere: 48 TX completions
                                            beyond the ring with the input never stalled, a
                                            last packet dropped for completion room then
                                            asked for and delivered once, single-packet DATA
                                            dropped unanswered and stored once sent again,
                                            control headers leaving during a descriptor hold
                                            with a given-up message's ACK ABORTED ahead of its
                                            descriptors, and no ACK OK past the limit ending
                                            OK a message never delivered
``test-ports-rx-busy-sent``                 BUSY_SENT counts BUSY NO_ROOM, WINDOW and WAITING
``test-ports-rx-lookup-16x8``,              16 peers with 8 or 64 MSNs each, 32 peers with
``-16x64``, ``-32x32``, ``-64x16``          32 and 64 peers with 16, from peer 0 and MSN 0:
                                            every message gets a slot while slots are free
                                            and is delivered once
``test-ports-rx-input-rate-a``              800 DATA headers of 16-packet messages from ten
                                            peers back to back, every output ready: one
                                            header a cycle, less one cycle for each slot
                                            release
``test-ports-rx-input-rate-b``              throughput target at the receive input: 256-byte
                                            DATA from 64 peers at 0.37 a cycle in random
                                            order beside the engine's own 256-byte sends and
                                            their ACKs, 90% ready on every output and AXI
                                            channel, a receive neighbour that drops what
                                            arrives while the input is not ready, 0.366 DATA
                                            headers a cycle each way
``test-ports-rx-grant-pacing``,             every message granted to its end: UNSCHED_BYTES
``test-ports-rx-grant-pacing-registers``    8,192 with GRANT_WINDOW 8,192 and GRANT_QUANTUM
                                            16,384, windows of 0, 2,048 and 6,000 against a
                                            quantum of 16,384, quanta of 0 and 2^21 - 1, and
                                            a window of 2^21 - 1
``test-ports-rx-probe-overtakes-first``     a PROBE ahead of its message's queued first
                                            packet with nothing dropped: no byte sent again
``test-pair-both-ways``, ``-lossy``         use case 3, two engines against the model
``test-pair-reset-a``, ``-reset-b``         DR-5, R2-5, reset of each engine alone
``test-pair-descriptors-held``              use case 3 with the TX descriptor output of one
                                            engine held for three give-up times while both
                                            engines post: its ACK OKs keep leaving, and the
                                            two agree on every completion
``test-throughput-256``                     throughput target, DR-1, DR-13
``test-idle-window``                        use case 4 (idle window), DR-14
``test-rings-counter-carry``                145,280 malformed and mismatched headers at one
                                            a cycle take RX_HEADERS past 2^17 and
                                            MALFORMED[0] and [1] past 2^16 under counter reads
                                            back to back, each carrying header at another
                                            phase of the reads: no read below the last value
                                            read or above the events offered, exact counts
                                            once idle, and no other counter moves
``test-rings-*`` (14 targets)               rings, wrap, empty and full, AXI errors, IRQ,
                                            registers, counters, AXI master rules
==========================================  ==================================================

The counterexamples of the protocol and pipeline models are replayed by the targets of
``dv/mk/cases.mk``.

The replay of the engine's receive side feeds the model every header in the cycle the
engine accepts it, so the model's drain evidence sees the same arrivals as the engine.
The replay counts ticks from the first cycle of the testbench and the engine from its own
timebase, so the ticks between two headers can differ by one, and the header-list tests
keep two ticks from every timer boundary. A repeated GRANT may carry the grant offset and priority from before a grant
decision made up to 256 cycles earlier for the same message, and the comparison takes
either form. RESEND passes are not replayed, and the RESEND rule checks them instead.

Every incast test, and every loss test with random traffic, fails when the peers
retransmit more than 1.25 times the bytes the fabric dropped. With nothing dropped, a
single retransmitted byte fails it. The engine-as-sender tests drop the engine's packets
and answer its attempts from the test itself, and the header-list tests offer headers on
consecutive cycles while the engine is ready. Every one of them runs with random
backpressure on the outputs and under the testbench's cycle watchdog.

Cover points
------------

Each point is counted by cover properties of the bound checkers, and ``make coverage``
lists every bin with its count and the runs that hit it, beside the line and branch
coverage. A bin placed at a unit's ports also counts in that unit's testbench. Received
packets are counted at the classifier's decision, well-formed headers only, and sent
packets at the transmit scheduler's header output, each direction with 13 bins.

- every packet type and code received and sent, every malformed reason
- every window case (in window, seen, behind base, past the window with and without the
  hole timeout), the 2^32 wrap, a base word skipped whole by the hole rule, a base move
  over all 32 words
- past bit set by the first header past the base word, cleared by a base move and by a
  newer incarnation, set again by the header that caused a skip, and a hole time left
  alone by seen MSNs and lookup hits
- sender ACK ABORTED from a newer, the same and an older incarnation, in the window and
  past it, an older one that hits a live message, and DATA or PROBE between a peer
  abort and the release
- refusals dropped for a stale attempt and during the backoff, WINDOW refusals beyond
  BUSY_LIMIT
- ACK UNKNOWN with an echo incarnation that names a live message, and one that names
  none
- END descriptors of two live messages with one src id and MSN
- lookup in bank 0, bank 1 and the CAM, all full
- every completion status on both sides
- active set full with the heap holding entries, demotion, promotion of a stale entry
- resend queue full, BUSY NOT_SENT, a repeated GRANT for BUSY NOT_SENT past the
  allowance, backoff, probe limit, probes of a message held back by sender SRPT, resend
  rounds exhausted, tombstone expiry
- resend pass deferred for lack of drain evidence, issued on an arrival below the
  message's level and on an idle downlink, pass cursor inside a run of missing packets,
  repeated GRANT ahead of a grant decision in flight
- command and completion ring wrap, empty, full, AXI error on each channel
- timer wheel: a deadline already passed when armed, at the start of a tick and after the
  wheel has left it, the late list visited alone and ahead of a bucket, a skip over several
  buckets, a take ahead of the pointer, a due of more than one tick, many timers due at
  once, an owner that holds expiries off, arms far ahead and just behind now, the watched
  timer on the late list, and the near-now check under load
- no completion room: a single-packet DATA dropped at the classifier, a last packet
  dropped and a peer abort dropped at the inbound state, an abort put off, an outbound
  slot kept ended and then freed
- a give-up deferred once for held packets, and the give-up after that deferral

An issued pass counts as drained by an arrival when level 0 reads starved, and as drained
by an idle downlink when level 0 reads drained, because only an idle downlink drains
level 0.

Other checks
------------

=================  ================================================================
Target             Contents
=================  ================================================================
``make formal``    heap at eight live entries (see the known-issues list for its
                   depth): the result is the minimum, and no entry is lost or
                   duplicated. Free lists and the grant active set at small sizes,
                   unbounded. Timer wheel at four links and four buckets, unbounded
``make model``     protocol model (two endpoints, lossy, reordering and duplicating
                   channel, the three sizes of the specification) and the cycle
                   model of the classifier and inbound pipelines
``make equiv-      each waived mutant's copy proved equal to the original unit by
mutants``          the equivalence checker
``make mutants``   one-line faults drawn by ``scripts/mutants.py``, table in
                   ``dv/mutants.tsv``, each run against its catching test
=================  ================================================================
