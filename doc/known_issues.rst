Known issues
============

This list holds every failing test, missed target, feature not yet built and weakness
known from reasoning or from a probe, each with its reason. The checks read three lists
only: the first column of the failing-tests table names the test targets that may fail
without failing ``make test`` or ``make coverage``, and the two plain lists that follow it
name the cover bins accepted as unhit and the waived mutant survivors, each with its
reason. A line in these lists that a check cannot read fails the check, and a name quoted
anywhere else accepts nothing. Figures name the make target that measured them.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test target
     - Reason
   * - ``test-gaps-late-send-backpressure``
     - The engine's header output is held low for random stretches of 1 to 15 ticks and
       once for 40 ticks as a message held back by its sender's SRPT resumes. The packets
       held in the 40-tick stall count as settled and are sent again for the peer's RESEND
       (20,480 bytes, R6-5). Nothing was dropped.
   * - ``test-timer-gaps``
     - A deadline 32,767 ticks ahead, armed while the timer wheel lags 8 ticks at a
       16-cycle tick, is filed on the late list and expires at once, 5 times while the
       wheel lags, and then once a lap as every deadline more than a lap ahead does. The
       owner arms it again each time, 133 times in all. Nothing is lost, and the last
       expiry comes at the deadline (R6-34).
   * - ``test-ref-model-reordered``
     - The model pair with incast and outcast at once and a reordering fabric. With the
       give-up measured from the last answer, four delivered messages end with TX
       TIMEOUT, because their first answer waited behind a control backlog of 753 headers
       for longer than PROBE_LIMIT x PROBE_TIMEOUT (one message got its MSN at tick 34,
       gave up at tick 154 and heard its first answer at tick 168). The model's control
       queue is unbounded, which the engine's is not, but the case shows that a delivered
       message whose answers are held back for GIVE_UP is reported TIMEOUT. The backlog is
       the receiver's, so the rule that a sender's own holding never counts toward the
       give-up does not cover it.
   * - ``test-recovery-forced-under-loss``
     - A random loss run at full load with 1% drops and duplicates and tail drops forced
       no resend pass, so the forced path is exercised only by directed tests
       (``test-recovery-level0-backlog``, ``test-recovery-forced-cost``, ``test-inbound``).
   * - ``test-ports-hold-header-held``
     - The header output is held for five give-up times while a 300-byte message A waits
       at it. A is given up at its limit during the hold, and at the release its DATA
       header, which was already presented and cannot be withdrawn, leaves 4 cycles ahead
       of its ACK ABORTED. The peer delivers A, which software saw end TIMEOUT (Packets
       committed at the outputs below).

Cover bins accepted as unhit
----------------------------

- ``c_completion_held``: the sender's coverage run uses its main unit test alone, and
  no run of CI's coverage set holds a TX completion behind its command's descriptors.
  The cases that do (``test-sender-held``, ``test-ports-tx-completion-order``) are
  outside the coverage set.
- ``c_completion_parked``: as ``c_completion_held``, for a second completion that
  passes the held one.
- ``c_transit_full``: as ``c_completion_held``. No run of the coverage set fills a list
  of packets in transit.
- ``c_expiry_past_limit_held_back``: only ``test-sender-limit`` holds an expiry past a
  message's limit, and it holds the table's expiry input by forcing two nets, which do
  not act alike under the coverage simulator, so that target is outside the coverage set.
- ``c_late_answer``: as ``c_expiry_past_limit_held_back``, for an answer taken past the
  limit.
- ``c_retransmission_past_limit``: as ``c_expiry_past_limit_held_back``, for a
  retransmission refused past the limit.
- ``c_posted_full``: no run of CI's coverage set fills a posted write buffer of seven
  entries. Admission keeps room for every write in flight, so a buffer fills only while
  its half is read in every cycle, and the coverage set's traffic does not keep that up.

Waived mutant survivors
-----------------------

- ``M31``: equivalent, proved by ``make equiv-mutants``. The mutated compare differs only
  at equality, where both branches give the same value.
- ``M37``: equivalent, proved by ``make equiv-mutants``. The mutated compare differs only
  at equality, where both branches give the same value.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Heap proof at eight entries
     - ``make formal`` proves the heap unbounded (target ``heap-prove``) only at 15 places
       with keys narrowed to 1 bit, arrivals to 2 bits and slots to 1 bit. The product
       sizes (LEVELS 10 and 11, 20-bit keys, 32-bit arrivals) are covered by simulation and
       by the bounded check at full widths over the first 19 cycles (target ``heap``). The
       proof assumes that a refused operation stays offered, while the checker lets a
       refused insert on a full heap be withdrawn. Two lemmas of the proof (each past model
       is the replay of the next, and every past model is sound) are not in the checker.
       The harness and the checker read internal names of the heap, so a rename breaks both.
       The checker's place and model-heap checks are made only for heaps of up to seven
       levels (``test-heap`` at four, ``test-sender`` at seven), because at 2,047 places they
       took over 6 GB of memory in each two-engine run. The 2,047-place heaps of
       ``test-heap`` and of every top-level run have the port-level checks only.
   * - Protocol model with up to three messages
     - ``make model`` checks the protocol only at cut-down sizes, which the block
       specification (protocol model section) states. With PROBEs in line, two messages
       holding an MSN at once ran past the limit with a duplication (15.8 million states in
       470 s) and with a reset (9.8 million states in 300 s), so ``protocol`` and
       ``protocol_reset`` hold one message at a time. Duplication, resets and the liveness
       check therefore never meet two messages live at the sender, and no run has a
       two-packet message among three. All five runs of ``make model`` pass on 4 threads,
       the longest protocol run (``protocol_overlap``) in 82 s at a load average of 6 to 8
       and in 89 s at about 11.
   * - Test plan cover points
     - ``make coverage COVERAGE_SET=ci`` hit all 118 bins of the coverage plan in the last
       CI run. In the CI set several bins are hit only by a unit testbench
       (``c_window_wrap``, ``c_lookup_all_full``, ``c_rx_grant``, ``c_rx_busy_not_sent``,
       ``c_rx_ack_aborted_receiver``, c_past_clear_newer_inc and c_abort_older_hit by
       the classifier's, ``c_cpl_tx_timeout``, ``c_cpl_tx_peer_aborted``,
       ``c_cpl_tx_peer_reset`` by the sender's, and the timer wheel's bins by its own).
       ``c_timer_backoff`` is inferred from a DATA header at offset 0 with a nonzero
       attempt. No test skips a base word and still finds the MSN past the window. The
       recovery, edge and gap tests are not in the coverage set.
   * - Timer wheel formal check
     - ``make formal`` proves the timer wheel unbounded only at two slots (four links),
       four buckets, a 5-bit time and a 16-cycle tick, with deadlines armed at most 7 ticks
       ahead or 4 past and an owner that takes each expiry within 2 cycles. At that tick
       the wheel never falls behind now, so the skip over several buckets, a take ahead of
       the pointer and a due of more than one tick are checked in simulation only. Eight
       links with 16 buckets, and ticks of 8 to 12 cycles, did not finish. No formal check
       runs at 256 buckets. The wait counter of the proof restarts at every arm and every
       held expiry, so a wait bound under any arm load is not proved. At that size each
       flag vector is one word behind one clock gate, so the word decode of the 32 link
       words and 4 bucket words is checked in simulation only.
   * - Mutants
     - The row of M13 left the table when its line changed, and a draw added M41. CI's run
       of the 30 rows on the final RTL killed 28. ``M31`` and ``M37`` survive and are waived: each changes
       a compare only at equality, where both branches give the same value, and
       ``make equiv-mutants`` proved each mutated copy's synthesized netlist equal to the
       original host unit and to the copy's own RTL. That proof is one-way and does not
       pair registers one to one, and it takes about 20 minutes, so it runs outside CI.
       ``M24`` is killed by a sender test that reaches its state only at exact cycles (the
       test asserts that it got there). The test's order check covers only the late
       messages among themselves.

Weaknesses known from reasoning or probes
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Weakness
   * - PROBE in line
     - A PROBE in line tells a lost packet 0 from a queued one only while the fabric keeps
       the order of one priority level. A hold of DATA that lets PROBEs of the same level
       pass, as the upstream hold of ``test-recovery-probe-held-upstream`` does, makes a
       RESEND LOST of packets still on their way, and packet 0 is sent once more (4,096
       bytes in that test, which bounds the copies by one packet for each early PROBE). A PROBE in line also leaves the block ahead of DATA, so a packet 0 that
       waits in the transmit path (payload fetch, header backpressure) for longer than
       PROBE_TIMEOUT can be passed by it. In line is read from the PROBE's wire priority and
       priority field, which both follow CUTOFF and PRIO_SPLIT when the PROBE is sent, so a
       write of those registers while messages are in flight can make a PROBE look in line
       at a level above its packets.
   * - Lost packet 0
     - A lost packet 0 of a message below priority 7 is sent again about 2 x PROBE_TIMEOUT
       plus two round trips plus its level's backlog after it left, so the timer order row
       on 2,048 messages of 256 bytes holds only while CUTOFF[0] keeps such messages at
       priority 7. A multi-packet message that lost every unscheduled packet gets the rest
       from the resend passes, about RESEND_TIMEOUT later, and about 3 x RESEND_TIMEOUT a
       packet while its level reads undrained (R6-13).
   * - Priority 7
     - Unscheduled DATA of messages up to CUTOFF[0] (1,024 bytes) travels at priority 7
       with the control packets, so a backlog of small messages delays PROBEs and their
       answers, and the give-up can then end live messages with TIMEOUT.
   * - Inbound state, forced passes
     - A pass is forced after a deferral of min(2 x RESEND_TIMEOUT, 32,768) ticks. With
       nothing dropped, a level whose backlog lasts longer than 3 x RESEND_TIMEOUT (60 us)
       can cost one packet a message every 60 us (design review R4-2), and a message
       missing k packets at a starved level needs about k x 60 us. Level 0 is drained only
       by an idle downlink, and a stalled input or a clear CTRL.ENABLE is never idle, so
       under steady backpressure level 0 recovers only through forced passes. A deferred
       pass re-arms every 4 ticks, and beyond about 100 starved messages the timer share of
       the inbound pipeline makes the expiries late.
   * - Sender, send guard
     - The guard is fixed at 32 ticks. With TICK_CYCLES below 43 a 2 us round trip no
       longer fits in it, and late-send copies can return (R6-4), although
       ``test-gaps-short-tick-late-send`` measured none at TICK_CYCLES 40, because its
       testbench adds less than the 7 ticks of waits the rule allows for. A packet that waits in the
       transmit path (DATA_GAP, header backpressure, payload fetch) for longer than the
       guard's margin of about 15 ticks counts as settled and can be sent twice (R6-5).
       During a refusal's backoff the engine still serves a RESEND below the old sent
       offset, where the reference model answers BUSY NOT_SENT and the protocol model
       ignores it.
   * - Sender, refusals
     - A refusal taken after a later packet of the same attempt allocated restarts the
       message from offset 0 and resends accepted bytes (design review R3-7).
       ``test-recovery-refusal-after-allocation`` measured 2,498,560 bytes sent again by 18
       such messages of 40 KiB with nothing dropped, and every message delivered once. The final
       PROBE settles a duplicated packet 0 only if the fabric delivers the copy within
       BACKOFF of its original. The give-up is measured from the end of a backoff, so
       an answer taken after the backoff deadline but before its late expiry is covered
       by reasoning only, and an ACK UNKNOWN acted on by sender rule 1 during a backoff
       has no test.
   * - Sender, SRPT order
     - Every larger message may send one packet while a smaller one is sendable, so a
       small message can wait behind one packet of each message that was current, taken
       ahead of time, in flight from the heap or queued ahead of it at its arrival. By
       reasoning, at most four follow the cycle it is compared with the current message
       or enters the heap, and the specification states no total. The random runs of the
       sender order test measured up to six such packets while one message was sendable.
       The bound counts from the cycle the transmit scheduler takes the message in, and
       the current message keeps sending while a command or GRANT reaches it. By
       reasoning, a message that waits at the scheduler's input behind two others that
       wait for the heap can be compared with the current message only after its send
       result has come back, so that the current message sends a second packet. The
       random runs saw none.
   * - Sender, out-of-window abort
     - A sender's ACK ABORTED for an MSN still past the receiver's window after the hole
       rule is dropped. This can only follow a give-up, PROBE_LIMIT x PROBE_TIMEOUT
       without an answer, and a DATA copy of that message that arrives after the window
       has moved could still be delivered after the sender reported TIMEOUT. Within the
       stated fabric bounds no copy can arrive after the MSN enters the window.
       ``test-edge-abort-past-window`` runs the reachable part, and shows the delivery
       after TIMEOUT only with copies held back about 215 ticks.
   * - Timer order after a backoff
     - ``test-sender-gaps`` loads the sender's wheel to 35 ticks of lateness, not the 91 of
       the timer order, and measured a give-up 13 ticks past its intended deadline at the
       legal registers and 32 ticks past it at PROBE_LIMIT 2 (R6-25).
       ``test-gaps-refused-then-tombstoned`` reaches a tombstone made during a sender's
       backoff only with the engine as receiver and the model as sender, whose timers are
       exact, and with a margin one RESEND_TIMEOUT wider than the edge the rule guards
       (R6-24).
   * - Fabric assumptions
     - The TX and RX outcomes of a message agree only while the fabric keeps its stated
       bounds: a round trip of 2 us, answers not held back for PROBE_LIMIT x
       PROBE_TIMEOUT, and copies of a packet that arrive within BACKOFF of each other. The
       sender rows on refusals, the out-of-window abort and the probe timer, and
       ``test-ref-model-reordered``, are the cases where a fabric past these bounds makes
       them disagree. Payload is never delivered twice or altered in any
       of them.
   * - Sender, probe timer
     - The give-up is measured from the last answer or the end of the last backoff, so a
       delivered message whose answers are held back for PROBE_LIMIT x PROBE_TIMEOUT ends
       with TX TIMEOUT (see
       ``test-ref-model-reordered``). Each expiry arms the next from its own tick, so the
       PROBEs drift by the timer lateness, and the give-up lands between PROBE_LIMIT x
       PROBE_TIMEOUT and one PROBE_TIMEOUT plus the lateness later. The Python model does
       not model a stalled receive input.
   * - Probe load
     - Every message outside the active eight is probed every PROBE_TIMEOUT, and so is a
       message that sends for longer than PROBE_TIMEOUT without an answer. With many
       waiting messages the probes and their answers take a share of the downlink
       (R3-9). ``test-incast-srpt`` measures the downlink utilization (see the README).
   * - Receive input with table writes
     - The classifier takes one header a cycle only while the writes to its tables find
       free cycles. A stream in which every header writes the peer row of a different
       peer, all with even src ids, is taken at one header every two cycles (0.519 in
       ``test-classifier``), and each release takes a cycle of the input, so DATA of
       16-packet messages from 10 peers goes at 0.947 a cycle rather than one, and at
       0.948 at the top (``make test-ports-rx-input-rate-a``). The inbound state admits
       operations on one slot at most one every two cycles, so DATA of one multi-packet
       message that arrive back to back are taken at half the rate, and a stream whose
       slots all lie in one half of the inbound RAMs at about six operations in ten cycles
       (0.606 in ``test-inbound``). The top-level rate of a single message's DATA back to
       back was not measured.
   * - Lookup hashes
     - Sets of consecutive peers that start at some bases fill the banks unevenly. Of
       the 3,972 sets of 16 x 8, 16 x 64, 32 x 32 and 64 x 16 messages with MSNs from 0,
       one for each base of the src ids, 57 do not fit in peer-major or MSN-major
       arrival order, all of them 16 x 64. From bases 120, 248, 376, 504, 632, 760 and
       888 only 784 of 1,024 are placed, and the other 240 are refused BUSY NO_ROOM. This
       is a count of the specified hashes, made outside the testbench.
   * - Timestamps
     - A hole silent for between 2^16 and 2^16 + HOLE_TIMEOUT ticks looks fresh again
       and is skipped up to HOLE_TIMEOUT later (R3-12). The arm-port assertion does not
       catch deadlines 65,280 to 65,535 ticks ahead, which look like passed ones. A give-up
       time above 2^15 ticks is taken as 2^15 (R5-1, ``test-edge-give-up-saturation``). The
       limit's span saturates there too, so at that give-up time an answer taken 2^15 ticks
       or more after the answer tick reads as taken before it and still counts. The
       specification states no lower bound for TICK_CYCLES, and no lateness bound for
       deadlines armed 256 ticks or more ahead.
   * - Timer wheel
     - The lateness bound of 72 ticks assumes that the owner takes each expiry when
       offered. The outbound live lane admits one in four under full load, which stretches
       the worst case to 9,732 cycles (91 ticks), the figure the timer order counts. It is
       an estimate. ``test-timer`` measured 6,898 cycles (64.5 ticks) with the owner taking
       one expiry in four at the default tick. The bounds hold only while the wheel stays
       within one lap of now. At a 16-cycle tick with one expiry taken in four, the wheel
       falls a lap behind and expiries came 14,355 cycles (897 ticks) late; the unit test
       ``owner_holds_expiries_off_short_tick`` in ``test-timer`` shows it and is marked
       as expected to fail, so the target passes (R6-33). A deadline nearly 2^15 ticks
       ahead, armed while the wheel lags, is filed on the late list, expires at once and is
       linked again until the wheel catches up (R6-34). Nothing is lost.
   * - Timer wheel checker
     - The checker's wait limit ``a_wheel_watch_expires`` (links plus 16 cycles once
       nothing holds the expiry off) is below a legal wait: ``test-timer`` logged 2,491
       cycles over 112 buckets, and the assertion held only because its watched timer was
       not the last one (R6-32). ``a_wheel_near_now`` checks only while the tick is at
       least 4 cycles per armed timer. Deadlines already passed when armed expired 7 to 8 cycles after the arm
       at every phase of the tick (``test-timer``).
   * - Transmit heap room
     - The intake limit of 1,983 messages cannot be reached in the block, whose outbound
       table holds 1,024 slots, so it is tested only in the sender testbench with a heap
       of 7 levels.
   * - Power measurement
     - About 2,700 flops of the flat netlist of ``make power`` are still clocked on every
       edge: registers whose enable synthesis finds late (the largest are 322 bits of the
       skid buffer at the outbound table's control input and the inbound state's 175-bit
       stage 1 op), registers with a synchronous reset, which synthesis leaves ungated
       while the reset is untimed, and sets of fewer than four bits. About 17% of output
       bit-cycles after reset are unknown in the RTL run and go unchecked in the netlist
       replay, which runs without delays.
   * - Posted read data
     - The data of a posted read is valid only in the cycle after the read. The inbound
       state, the peer window and the lookup take it then, which was read in their source
       (R8-3), and no assertion checks it.
   * - Clock gate enables in four-state simulation
     - An unknown enable at a clock gate loads its registers in four-state simulation,
       where an enable multiplexer would hold them (R8-5). A testbench that drives an
       unknown valid after reset can see unknown values that the netlist would not.
   * - Equivalence of the gated netlist
     - ``make pnr`` proves the routed netlist of every unit, with the clock gates of its
       synthesis, equal to the unit's RTL, with the hints of the same synthesis run and
       registers that the reset leaves unset taken as chosen after reset. ``make
       equiv-synth``, which proves the netlists of ``make synth`` from the synthesis
       script's own hints, was not run on the final RTL. In its last run it proved the
       classifier, the inbound state and the outbound table, and the transmit scheduler,
       host interface, heap and grant scheduler ended without an answer (no relation
       found between the registers within 1,800 s), the timer wheel without an answer on
       the control rule at the RAM wrapper's row clock gate, and the flat design (332,326
       cells) without an answer at its 1,200 s budget. The proofs hold only from a reset
       held for one cycle, and the hints' key that lets a register be matched to its
       complement is left out, because the checker takes it only with registers paired
       one to one.
   * - RAM wrapper
     - The equivalence reference reports that the read of one row's data in the wrapper
       can index past the vector when an array has a single row. The check passed.
   * - Outbound table
     - Timer visits read the descriptor and cookie RAMs, a third access per message that
       the storage budget does not list.
   * - Heap
     - LEVELS must be at least 4. Ops start on alternate cycles, so ``s_op_ready``
       toggles under load.
   * - Formal sizes
     - The free-list proofs run at four slots and the active-set proofs at four and eight
       places, with 3-bit keys and arrivals. A slot held both in the heap and in the
       active set is checked only in simulation (``a_active_distinct``). The timer
       wheel's wait bound of 3 x links + 6 x buckets + 4 cycles is proved only at the
       small size.
   * - Cover properties
     - Some cases of the test plan's bullets have no bin: a hole time left alone by seen
       MSNs and lookup hits, the pass cursor inside a run of missing packets, and a
       repeated GRANT ahead of a grant decision in flight. ``c_end_pairing`` does not tell
       the two orders of ending apart. ``c_refusal_window_past_limit`` counts refusals
       through the attempt number, which also counts NO_ROOM refusals. The ACK UNKNOWN
       echo bins count neither an echo equal to the ACK's own incarnation. The
       classifier's bins read its internal lookup nets, and ``c_window_wrap``,
       ``c_window_move_all_words`` and ``c_timer_probe_held_back`` read internal
       registers. A bind to a name that its target lacks gets an implicit net that stays
       0, so a rename shows only as a missed bin, and ``make lint`` does not read the
       checkers.
   * - Timing margin
     - ``make synth`` met 533 MHz on the final RTL with +1 ps for the worst unit (the host
       interface) and +38 ps for the flat design, because synthesis trades spare time for
       area, so these figures move by tens of picoseconds between runs of nearly the same
       RTL. The flat design's worst path runs in the classifier's peer window, from the row
       write flag to the row register of stage 4. In layout the transmit scheduler keeps
       +86.3 ps of setup slack at WC and the inbound state +10.3 ps of hold slack at BC, the
       least of the units (``make pnr``). The port budgets count the clock at each port
       from an ungated flip-flop of the unit (``pnr/constraints.sdc``), which takes the
       top's clock tree to balance the units. The assembled timing of
       ``make pnr-assembled`` uses an ideal clock, times no wire of the top level, which is
       not laid out, and leaves the engine's own ports to the units' layouts. The units'
       skew to each other is therefore not timed.
   * - CI scope and time
     - CI runs the shorter coverage set (``COVERAGE_SET=ci``), which leaves out the
       two-engine build and the five longest top-level runs, because the full set took 41
       min on a shared machine (``make -j4 coverage``). The equivalence proofs of the
       waived mutants (``make equiv-mutants``, about 20 minutes), the equivalence proofs
       of the synthesized netlists (``make equiv-synth``), the layout, the power run and
       ``make model`` stay outside CI. The last CI run took 17 min 4 s on 8 cores with
       nothing else running, within the aim of half an hour, but an earlier run on
       another machine of the same size took 40 min 6 s, so the aim holds only on a
       machine like the last one.
   * - Receive ready
     - ``s_axis_rx_hdr_tready`` is a flop of the classifier gated with reset, the units'
       init-done flags and the CTRL.ENABLE flop.
   * - CTRL_DROPPED at a tombstone
     - An ACK UNKNOWN or BUSY NOT_SENT that hits a tombstone is dropped without a counter
       event, although the same header is counted for a slot waiting for its release and,
       once the tombstone is released, as a lookup miss. CTRL_DROPPED therefore reads low
       while tombstones stand.
   * - TX completion incarnation of ACK OK and ACK ABORTED
     - These two completions take the answering header's src incarnation, because they
       read no send-state row. A receiver that keeps the rules sends them only about a
       packet whose dst incarnation was its own, which is the recorded one. A faulty
       receiver can make the completion name another incarnation.
   * - TX completions behind a held one
     - A TX completion waits until the descriptors of its own command have left. One such
       completion is parked and the later ones pass it, but a second one waits at the head
       of the completion queue and holds the rest. If the descriptor output is then held
       long enough for the eight-entry completion queue to fill, every later end keeps its
       slot ended until the hold ends, and ended slots can fill the table and stop command
       intake (1,024 slots). A completion waits only when an answer overtook the command's
       own DATA or retransmissions, so this needs two such commands at once.
   * - Packets committed at the outputs
     - A header presented at ``m_axis_tx_hdr`` cannot be withdrawn, so a DATA header that
       waits at a held header output leaves ahead of its message's ACK ABORTED once the hold
       ends, and a message given up at its limit during the hold can then be delivered
       (``test-ports-hold-header-held``). The same holds, without any hold, for a packet
       handed to the transmit path in the last cycles before a give-up. Under a hold of the
       descriptor output, the packets whose headers left before it (up to the descriptor
       queue and its output buffer, about six) are sent after the hold, and only the
       ACK ABORTED, which leaves during the hold, keeps their receiver from delivering a
       message that software saw end TIMEOUT. If it is lost in the fabric, or the receiver
       drops it for want of completion room, they can deliver it. A discard of ended
       messages' packets inside the transmit path was planned and reviewed (design review
       R10-13, R10-14) but not built. Closing the case of a presented header needs a bound
       on holds of the header output or a discard at the interface.
   * - Answers behind a held output
     - A hold of the header output stops the engine's answers, and once the control
       request queue is full also its receive input, and a hold of ``m_axis_rx_desc``
       stops the receive input at once. Answers that the receive neighbor drops meanwhile
       count for nothing, and an answer held in the receive path for two ticks or more no
       longer puts a give-up off, so a message delivered by its receiver can end TIMEOUT.
       Its peers likewise give up messages that the engine delivered while its header
       output was held.
   * - Completion ring full
     - While the completion ring is full, single-packet DATA and last packets that the
       engine would store are dropped and sent again by their senders, resend passes and
       aborts that need an output entry are put off 4 ticks at a time, and ended outbound
       slots wait for room. Each wait ends once software consumes. A pass put off for 2^15
       ticks or more can see the 16-bit age of its first deferral wrap, which delays its
       forced pass after the wait. A PROBE that finds no room is not sent and not counted.
   * - Testbench receive shadow
     - The testbench's replay of the receive side has no completion ring. Where the engine
       drops a completing packet for completion room, the comparison accepts the drop only
       while the testbench's host saw the ring full, and then treats the packet as lost.
