Known issues
============

This list holds every failing test, missed target, feature not yet built and weakness
known from reasoning or from a probe, each with its reason. A test target named here as
a literal (such as ``test-name``) may fail without failing ``make test``. Figures name
the make target that measured them.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test target
     - Reason
   * - none
     - Every target of ``make test`` passed in the last full run.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Heap proof at eight entries
     - ``make formal`` checks the heap to depth 20 only. k-induction failed its step from
       unreachable states, and the PDR engine gave no answer in 20 minutes.
   * - Protocol model with up to three messages
     - See the block specification, protocol model section, for the sizes that finish
       within five minutes and what they leave out.
   * - Test plan cover points
     - ``make coverage`` counts them through cover properties in the bound checkers.
       Malformed reasons, lookup hits in bank 0, bank 1 and the CAM, and the active-set
       points (full with the heap holding entries, demotion, promotion of a stale entry)
       have cover properties. ``cover-packet-types``, ``cover-window-cases``,
       ``cover-lookup-all-full``, ``cover-completion-status``, ``cover-resend-and-timers``
       and ``cover-rings`` have none yet, so they are not measured.
   * - Timer wheel formal check
     - ``make formal`` checks the timer wheel only to depth 18, at four slots with a
       10-bit time and at most two timers armed. The unbounded proof was left undecided
       after 35 minutes.
   * - CI time
     - On a shared 8-core machine formal took 5 min (``make -j4 formal``) and the full
       coverage set 41 min (``make -j4 coverage``). CI therefore runs the shorter
       coverage set (``COVERAGE_SET=ci``), which leaves out the two-engine build and the
       five longest top-level runs, and ``make ci`` as a whole still exceeds the
       half-hour aim.
   * - Mutants
     - The ten rows whose lines were gone after the classifier and sender reworks left
       the table, and a draw added ten rows (M31 to M40). A run of the 30 rows killed 26.
       M13 is waived as equivalent by reasoning, not proved with an equivalence tool.
       ``M31`` and ``M37`` survive, and each changes a compare only at equality, where
       both branches give the same value. An equivalence run of the unit with the
       mutated copy against the original, partitioned at matched registers, proved
       ``M37`` equivalent. That run was made once by hand and is not a make target.
       ``M31`` is equivalent by reasoning. ``M24`` (the transmit scheduler's queue of
       messages taken from the heap ahead of time, when a preempted message is given
       back with three already waiting) survives because no test reaches that state.

Weaknesses known from reasoning or probes
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Weakness
   * - Classifier, PROBE of an unseen MSN
     - The answer is a RESEND of the whole unscheduled range with no drain evidence. A
       PROBE, sent at priority 7, can overtake its message's queued unscheduled packets,
       which are then sent twice with nothing dropped, once at every PROBE until the
       originals arrive (design review R3-2 and R3-13). The fix is the same drain rule,
       with the PROBE carrying its data priority, or a slot allocated on the PROBE.
   * - Inbound state, drain evidence
     - Level 0 is drained only by an idle downlink, and a deferred pass never times out.
       Under a sustained backlog a message with a lost packet at level 0 waits, unbounded,
       until the downlink goes idle, and with the table full of such messages new
       messages end with NO_ROOM (design review R3-15). A RESEND can still name packets
       that a sender sends just after holding the message back with SRPT (R3-14). A
       stalled receive input looks like an idle downlink (R3-17). A deferred pass re-arms
       every 4 ticks, and beyond about 100 starved messages the timer share of the inbound
       pipeline makes the expiries late. Unscheduled data queued at one level for longer
       than RESEND_TIMEOUT is not covered.
   * - Sender, give-up time
     - DATA sends restart the probe timer, so a message whose packets are spaced by
       sender SRPT gives up later than the hole timeout assumes (design review R3-6).
   * - Sender, refusals
     - A refusal taken after a later packet of the same attempt allocated restarts the
       message from offset 0 and resends accepted bytes (R3-7). A refusal can also arrive
       after the packet that completed the message, and the BUSY_LIMIT-th such refusal
       reports NO_ROOM for a delivered message (R3-8).
   * - Sender, out-of-window abort
     - A sender's ACK ABORTED for an MSN still past the receiver's window after the hole
       rule is dropped. This can only follow PROBE_LIMIT probes none of which was
       answered, and a DATA copy of that message arriving after the window has moved
       could still be delivered.
   * - Sender, probe timer
     - A retransmitted packet does not restart the probe timer, the RESEND that asked for
       it does, while the model restarts it on the retransmission. The model sends no
       probe during a backoff and does not restart the timer when the backoff ends, while
       the RTL restarts it then. No test checks that PROBEs leave at priority 7.
   * - Probe load
     - Every message outside the active eight is probed every PROBE_TIMEOUT. With many
       waiting messages the probes and their answers take a share of the downlink
       (R3-9). ``test-incast-srpt`` still measures 0.975.
   * - Timestamps
     - Timers compare 16-bit ticks in serial order, so a peer idle for more than 2^15
       ticks finds its hole time newer than now, and timer registers accept values of
       2^15 or more (R3-12). The arm-port assertion does not catch deadlines 65,280 to
       65,535 ticks ahead, which look like passed ones.
   * - Timer wheel
     - The lateness bound of the specification assumes that the owner takes each expiry
       when offered. The outbound live lane admits one in four under full load, which
       stretches the worst case to 9,732 cycles (91 ticks).
   * - Transmit heap room
     - The intake limit of 1,983 messages cannot be reached in the block, whose outbound
       table holds 1,024 slots, so it is tested only in the sender testbench with a heap
       of 7 levels.
   * - Power measurement
     - The margin is thin. About 5,700 flops are still clocked on every edge (the timer
       wheel's link and non-empty bits, the host counters and configuration registers).
       About 19% of output bit-cycles after reset are unknown in the RTL run and go
       unchecked in the netlist replay, which runs without delays.
   * - Equivalence of the gated netlist
     - Synthesis writes the clock-gating hints, but the equivalence checker has been run
       only on the routed units of ``make pnr``, not on ``make synth``'s whole netlist.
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
       wheel's expiry bound in simulation (links plus 16 cycles once nothing holds it
       off) is an estimate, proved only at the small size.
   * - Classifier cover properties
     - They read the classifier's internal lookup nets, so a rename breaks them.
   * - Timing margin
     - ``make synth`` met 533 MHz in the last run (+109 ps flat, every unit alone at +4 ps
       or more), but the flat figure moved by about 100 ps between runs of nearly the same
       RTL and missed by 2 ps once, because synthesis trades spare time for area. In
       layout the outbound table met the clock only with a sparser floorplan, on paths
       from its configuration ports into the deadline adders (the first try at the
       default floorplan missed by 16 ps). The constraints count a neighbouring unit's
       clock latency as zero at the ports.
   * - Receive ready
     - ``s_axis_rx_hdr_tready`` is a flop of the classifier gated with reset, the units'
       init-done flags and the CTRL.ENABLE flop.
