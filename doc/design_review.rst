Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. A second review of the plan
added rows 22 to 27. Row 28 was found by a top-level test once the design
was built. Each row gives the failing case, its severity, the fix
and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - With only the first cell committed partly, byte 64 of a cut-through
       frame below 10 Gb/s reaches the egress too late and the frame misses
       64 cycles or underruns.
     - serious
     - Every open cell is committed partly at its port's write slot, and
       read engines capture commits from the write bus.
     - ``ct_latency``: every port pair at every wheel phase at 1, 2.5, 5
       and 10 Gb/s, with underrun check; ``tb_ol_buf`` paced cut-through
       phase
   * - 2
     - With two staging cells, back-to-back frames of 64k+5 to 64k+19 bytes
       at 10 Gb/s need a full cell, a final cell and the next frame's first
       word at once.
     - serious
     - Three staging cells per context.
     - ``size_sweep``: every size from 64 to 1,522 at 10 Gb/s back to
       back, each size at one of the 18 wheel phases (all sizes at every
       phase is ``make targets``, outside CI); ``replay`` of
       ``sizes_64_1522``
   * - 3
     - Waiting for the egress read slot after each commit pushes the
       cut-through path on an R-TAG removal port to about 65 cycles.
     - serious
     - Write-bus capture removes the slot offset.
     - ``ct_latency_rtag``: 10 and 5 Gb/s meet 64 cycles; 2.5 and 1 Gb/s
       miss it (known failing), because removal costs one word time
   * - 4
     - A preemptable cell committed ahead of an express cut-through frame's
       final cell delays it by up to 35 cycles.
     - serious
     - Final and complete express cells go first at a write slot.
     - commit order assertion in the buffer checker; ``tb_ol_buf``
       ``two_channel``; ``mm_rx``, ``mm_both``
   * - 5
     - Express-first read slots starve a preemptable frame short of a legal
       point, which then underruns.
     - serious
     - The read slot goes to the channel that would run dry first. Only a
       channel on the line can run dry: an express frame counts once it
       has started, so an express frame still arriving never takes the
       slots of a preemptable frame being sent.
     - read-slot assertions in the buffer checker; ``tb_ol_buf``
       ``preempt_feed`` (a line model with the transmitter's feeds, splits
       and continuations); ``mm_slot_starve``; ``mm_express_69``
   * - 6
     - Queue management could not tell when a store-and-forward frame had
       ended.
     - serious
     - End record from the buffer to queue management.
     - ``rate_1g`` (1 Gb/s ingress to a 10 Gb/s egress with other queues
       active)
   * - 7
     - A runt ending before its header shifted the record pairing of every
       later frame of its context.
     - serious
     - Exactly one header, tag, request and end record per frame, with the
       short flag.
     - ``runts``, ``runt_burst``, ``runt_gap``, ``replay`` of ``runts``
   * - 8
     - An open preemptable reassembly whose continuation never comes hangs
       its queues.
     - serious
     - The receiver ends it bad on link down, disable, verify restart or a
       new SMD-S.
     - ``mm_lost_final``, ``mm_rx``
   * - 9
     - A held preemptable frame stays held when MAC merge goes inactive.
     - serious
     - The held frame is aborted and drained.
     - ``tb_ol_tx`` (abort on disable and on link down);
       ``mm_abort_held`` (link down, failed verify), ``mm_mode_change``
       (disable)
   * - 10
     - Shaper eligibility from an old visit lets a frame start with
       negative credit.
     - serious
     - One accumulator per shaper, updated every cycle.
     - ``tb_ol_qm_shaper`` (credit against a reference model every cycle,
       burst bound); credit range assertion on every shaper; ``cbs_rate``
       (burst of 1,165 bytes against 1,477 allowed); ``cbs_burst`` passes (seed 145: hiCredit
       of one to eight frames, longest back-to-back runs of 2, 6, 3 and 11
       frames against bounds of 2, 6, 3 and 11, credit read at hiCredit
       while held off, 108 reads within range and against the credit
       replay); ``cbs_rewrite`` passes (seed 146: four commits while frames
       leave, 132 reads against the replay, credit zero while en is clear)
   * - 11
     - Charging credit per word makes frames of 65 and 71 bytes cost the
       same.
     - serious
     - Charge by bytes sent plus the fixed overhead.
     - ``tb_ol_qm_shaper``: rate over 10,000 frames of 64, 65, 71, 72, 512
       and 1,522 bytes; ``cbs_rate``: -0.030% over 10,000 frames of 64 bytes at 3/4 of
       10 Gb/s with best-effort traffic; ``cbs_sizes``
       at 3/4 of 10 Gb/s with best-effort traffic, one run per size, all
       pass: -0.024%, +0.077%, +0.061% and -0.084% over 10,000 frames of
       64, 65, 71 and 72 bytes, -0.009% over 1,700 frames of 512 bytes and
       +0.009% over 600 frames of 1,522 bytes
   * - 12
     - A learn and a host FDB write to one bucket overwrite each other.
     - serious
     - One FDB write engine with read-merge-write and a bucket lock.
     - ``fdb_race``, ``tb_ol_cls``
   * - 13
     - Nothing carried a passed frame's stream and sequence number to its
       end, so a bad frame could not be rolled back.
     - serious
     - Passed-frame state per ingress context, end status by context.
     - ``tb_ol_frer``, recovery pipeline model (``make model``);
       ``stomp3`` stomps the copies on three ports; ``frer_rollback``
       rolls back a recovery stream's copy stomped on three ports
   * - 14
     - A channel that asks for its next frame only when idle caps a 10 Gb/s
       egress near 64% with 64-byte frames.
     - moderate
     - The next descriptor is taken while the current frame is sent.
     - ``b2b64``: 100.00% of line rate over 20,000 frames, with the egress
       start lag held within two wheel turns over any run
   * - 15
     - The express bound measured from enqueue cannot hold for a
       store-and-forward frame.
     - moderate
     - Measured from when the frame would have started on an idle port.
     - ``mm_express_bound`` for add_frag_size 0 to 3
   * - 16
     - The best-effort reserve could be eaten by admitted frames still
       growing.
     - moderate
     - The reserve covers every context finishing a maximum frame.
     - ``overload`` (admission refusals against ``ADM_DROP``),
       ``reserve_express``
   * - 17
     - Recovery state was not cleared after reset.
     - moderate
     - Cleared during initialization.
     - ``frer_reset_traffic``
   * - 18
     - The reset-timer sweep could race a frame of the same stream.
     - moderate
     - Sweep resets go through the frame pipeline.
     - recovery pipeline model (``make model``), ``tb_ol_frer``;
       ``frer_wrap_timer`` fires the timer at the top level;
       ``frer_timer_frame`` decides a duplicate about every five cycles
       through four reset windows and passes (seeds 147 and 148: one pass
       in each window, 20,412 to 24,712 cycles after the last pass, resets
       counted once each), although the ports do not show whether a decision fell
       in the very cycle of the reset
   * - 19
     - R-TAG removal from a 64-byte frame leaves a runt.
     - moderate
     - Pad to the minimum size.
     - ``rtag_edit``; ``tb_ol_tx`` removal from 64-byte frames
   * - 20
     - Read-count updates to one cell in nearby slots can be lost.
     - moderate
     - Bypass.
     - ``mcast_all``, ``tb_ol_buf`` multicast phases
   * - 21
     - An egress stripping R-TAGs from 69-byte frames needs 0.5% more read
       slots than it has.
     - minor
     - None, listed as a known limit.
     - README known issues
   * - 22
     - A head cell freed by its reader while its frame is still arriving is
       reused by another frame, and an end record matched by head cell then
       completes or kills the wrong frame.
     - serious
     - Head and end records are matched to requests by order per context;
       the head cell only locates the data.
     - ``head_reuse``; the order matching is asserted in the ``ol_qm``
       checker
   * - 23
     - A passed copy that ends bad after its duplicate was discarded loses
       the frame although one path delivered it.
     - serious
     - The duplicate is held until the passed copy ends.
     - recovery pipeline model (``make model``), ``tb_ol_frer``;
       ``frer_rollback``, ``frer_held_short``, ``frer_lost_forced``,
       ``frer_lost_third``
   * - 24
     - A cut-through copy on a preemptable channel can never be preempted
       in time.
     - serious
     - Cut-through only for copies on the express channel.
     - channel assertions in the queue checker; ``mm_both``
   * - 25
     - A store-and-forward frame queued at its header blocks its class on
       the egress port while it arrives slowly.
     - serious
     - Store-and-forward copies are queued when their end record arrives.
     - ``rate_1g``, ``sf_no_block``
   * - 26
     - Partial express commits take every write slot and overflow the
       preemptable staging.
     - serious
     - Complete and final cells of both contexts go before open cells.
     - commit order assertion in the buffer checker; ``mm_express_69`` (a
       69-byte express frame after every fragment at 10 Gb/s),
       ``commit_order_all`` (the same on all eight line ports at once)
   * - 27
     - A corrupted sequence number accepted after a recovery reset moves the
       window, and good frames are discarded until the next reset.
     - serious
     - Rollback restores the take-any state.
     - recovery pipeline model (``make model``), ``tb_ol_frer``,
       ``frer_bad_after_reset``, ``frer_take_any``
   * - 28
     - A 69-byte express frame cut through at 10 Gb/s while every line port
       receives preemptable traffic ends before the start age, and its
       start word was offered at its end, while its full cell and its final
       cell still waited for two write slots; the copy underran after 64
       bytes.
     - serious
     - The start word waits for the whole start age even when the frame
       has ended.
     - ``commit_order_all``

Shared credit engines
---------------------

A later proposal replaced the per-queue credit updates by a few shared
engines, each of which visits its stream queues in turn every few cycles and
applies what was counted since its last visit. Its review found the cases
below, and the proposal was withdrawn: each of the 288 shapers keeps its own
credit, updated in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - A stream of 64-byte frames at 75% of 10 Gb/s with best-effort frames
       of a lower class: eligibility seen about 13 cycles late keeps the
       stream queue always waiting or eligible, so best-effort frames never
       go and about a quarter of the line stays idle.
     - serious
     - Engines withdrawn.
     - ``cbs_rate`` checks the best-effort throughput beside the stream
   * - E2
     - An engine write computed before a take marks the queue eligible again
       for up to 11 cycles, so a second frame is taken on one eligibility;
       the credit is then clipped at loCredit and the burst bound breaks.
     - serious
     - Engines withdrawn.
     - burst and credit-range assertions with frames taken back to back:
       ``cbs_burst`` and the shaper checker
   * - E3
     - Counts lose the order of events: a queue that empties and refills
       between two updates, or reaches hiCredit before a charge, ends with a
       credit that no cycle-by-cycle rule gives (up to 12 bytes too much at
       75% of 10 Gb/s).
     - serious
     - Engines withdrawn.
     - ``tb_ol_qm_shaper`` compares every cycle against its model
   * - E4
     - The rule that a queue is eligible only once its previous frame is
       fully charged, with any added lag, gives about 86% of the idle slope
       with 64-byte frames.
     - serious
     - The look-ahead rule, as built: the credit must cover the charge still
       due for the frames already taken.
     - ``cbs_sizes`` at 64 bytes
   * - E5
     - A parameter commit racing an engine write in flight leaves the credit
       above a lowered hiCredit, or a stale negative credit after en is
       cleared.
     - minor
     - Engines withdrawn; commits act as the specification gives.
     - ``cbs_rewrite``

Order between the two receive contexts
--------------------------------------

A later proposal kept arrival order between a frame that arrived
preemptable and an express frame after it on the same port, in the same
queue. The preemptable frame is stored and enqueued at its end record, the
express frame can be cut through and enqueued at its header, and so it can
leave first. The proposal cleared the cut-through bitmap of every express
frame of a port while that port's preemptable context had a copy waiting
for its end record. One reviewer who had no part in it read the
requirements, the design description and the interface specification. The
proposal was withdrawn, and the fault was mended by the proposal under
Order behind a preemptable frame.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - O1
     - An express frame that preempts a 1,522-byte preemptable frame on its
       ingress port loses cut-through for every egress port, and a
       store-and-forward express frame of about 120 bytes or more misses 64
       cycles at 10 Gb/s, every frame at 1 Gb/s.
     - serious
     - Proposal withdrawn. A fix must act only where order can break: on
       egress ports that hold a waiting copy of a preemptable frame that had
       ended before the express frame's header, holding the express copy
       in its pending list instead of clearing its cut-through bit.
     - ``ct_latency`` (no preemptable traffic), ``mm_rx_order.214``
       (express frames inside preemptable ones) and ``mm_rx_order.213``
       (express frames to another port), 64 cycles to an idle port
   * - O2
     - An upstream port that clears its transmit MAC merge enable while a
       preemptable frame is held leaves that frame open on the receive side,
       so every later express frame of the port would lose cut-through until
       the next SMD-S or SMD-V.
     - serious
     - Proposal withdrawn, as O1.
     - none, as the proposal was not built
   * - O3
     - A 69-byte preemptable frame needs two commits, the second up to 37
       cycles after its end. A 64-byte express frame behind it with the
       minimum gap completes its final cell first, and express final cells
       commit first, so the express frame's end record still comes first:
       the order breaks even when neither frame is cut through.
     - serious
     - Proposal withdrawn; enforcing the order needs the enqueue of the
       express copy held behind the preemptable one, or the preemptable
       final cell committed ahead of the express frame's cells.
     - ``rx_cut_short.186`` and ``mm_rx_order.212``
   * - O4
     - The proposed cut-through condition depends on when an end record
       reaches queue management, which cannot be seen at the ports, so a
       bad express frame could leave stomped or not at all.
     - moderate
     - Proposal withdrawn.
     - none
   * - O5
     - A preemptable duplicate of a recovery stream, held while its passed
       copy is still arriving on another port, is released after an express
       frame of its own port that came later. The interface specification
       discards a held frame when the next frame of its port is decided, the
       design only when the next frame of its own context is.
     - minor
     - Fixed apart from the proposal. The next frame of the held frame's
       port, in either context, drops it, and its request is sent first.
     - ``frer_held_port`` (both orders of the two contexts, and one
       context); ``tb_ol_frer`` (directed phase and both contexts of one
       port in its random runs); order per port asserted in the ``ol_frer``
       checker

Order behind a preemptable frame
--------------------------------

A second proposal kept the same order by changing only what must change: the
buffer sends the end record of a preemptable frame ahead of the end record of
an express frame that started after it ended, and queue management holds
back the cut-through copies of such an express frame only on the egress
ports and queues where a copy of the preemptable frame still waits for its
end record (design description, Order behind a preemptable frame, and
Admission and queues). One reviewer who had no part in it read the
requirements, the design description, the interface specification and the
proposal. The proposal was built with the fixes below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - B1
     - A preemptable duplicate held by recovery sends its request after the
       request of a later express frame of its port, so the express copies
       are released before its entry is in the pending list.
     - serious
     - Recovery drops a held duplicate when the next frame of its port, in
       either context, is decided, as the interface specification states,
       and sends its request first, so requests of one port reach queue
       management in header order.
     - ``frer_held_port`` (a held preemptable duplicate and the next express
       frame of its port, the mirror case, and one context);
       ``tb_ol_frer``; order per port asserted in the ``ol_frer`` checker
   * - B2
     - A preemptable and an express request of one port decided in
       consecutive cycles: a map formed from the registered list misses the
       entry written by the first decision.
     - moderate
     - The map of the request is registered a cycle ahead from the list as
       it will be, counting the entry that a preemptable request of the
       same port and queue adds in that cycle.
     - ``ol_qm`` checker's model of every copy's release; ``rx_cut_short``
   * - B3
     - With one map per egress port, an express frame of another class than
       the preemptable frame before it loses cut-through and can miss
       64 cycles.
     - moderate
     - Only list entries of the express frame's queue are ORed.
     - ``ol_qm`` checker's model; no latency test with a preceding
       preemptable frame
   * - B4
     - Whether an express frame is stored or cut through on a shared port
       depends on internal timing, which the interface specification did
       not allow for, and a bad one is then dropped rather than stomped.
     - moderate
     - The interface specification (Forwarding) allows a stored copy for an
       express frame that starts less than 340 cycles after the end of a
       preemptable frame of its port, on the ports and queues they share
       where that frame has not started when the express frame's header word
       is received.
     - ``rx_cut_short.186``
   * - B5
     - A release by an end record could be overtaken in ``ol_qm_port`` by a
       release by a head record one cycle later.
     - moderate
     - None needed: both go through the enqueue FIFO in order, and the
       direct dequeue takes a copy only when it entered an empty FIFO and
       every queue is empty. The checker now asserts the FIFO order.
     - ``ol_qm_port`` checker, every top-level test
   * - B6
     - A mark taken at the express start word and a flag taken at the head
       record could disagree when the preemptable frame ends in between.
     - minor
     - ``after_pre`` is the express frame's own mark at its head record.
     - ``ol_buf`` checker asserts the flag exactly
   * - B7
     - A preemptable frame released for fanout zero or truncated could keep
       the mark set for good.
     - moderate
     - The mark clears when the frame's final cell is decided, which a
       released or truncated frame's final cell also is.
     - ``ol_buf`` checker asserts 18 wheel turns; two turns is exceeded by
       ``tb_ol_buf`` (up to 93 cycles) while complete express cells go
       first
   * - B8
     - Moving an express frame's complete cells behind the preemptable
       frame's cells could delay its first commit.
     - moderate
     - Every cell of the express frame waits, so its later cells never
       wait behind preemptable cells after its first commit, which a
       cut-through copy at 10 Gb/s could not absorb. The latency budget is
       restated: with two preemptable cells left, the first commit comes by
       the third slot after the preemptable end word, as it already did for
       an open first cell.
     - ``ct_latency``, ``rx_cut_short``, ``mm_rx_order``; ``tb_ol_buf``
       seeds 1 to 8 (not in the regression beyond seeds 1 and 2); the
       commit rank asserted in the ``ol_buf_commit`` checker; the added
       latency is not measured
   * - B9
     - A stored express frame followed by a cut-through one of the same
       context could be overtaken.
     - moderate
     - None needed: a head record never comes before the end record of the
       previous frame of its context, which the checkers assert.
     - ``ol_qm`` checker
   * - B10
     - A copy held for its end record is enqueued after a flush of its port
       has finished, and is sent.
     - minor
     - Not changed; it holds for every stored copy.
     - none
   * - B11
     - Arrival order of a preemptable frame and an express frame that
       preempted it was undefined.
     - minor
     - The interface specification (Forwarding) orders frames by the end of
       their last byte.
     - existing preemption tests

Cells in use until the transmitter has finished
-----------------------------------------------

A proposal kept a cell in its port's cells in use until the transmitter has
finished with the word that ends it, instead of until that word leaves the
read engine's prefetch FIFO, so that the words in the transmitter's feeds
stay counted (design description, Admission and queues, and Egress). The
same reviewer read the requirements, the design description, the interface
specification and the proposal. The proposal was built with the fixes below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - A1
     - The host port has no transmitter, so nothing would report its cells
       finished, and its count would never fall.
     - serious
     - The host deframer carries the marks and reports a cell when the beat
       that holds its last byte is taken on ``m_axis``.
     - ``adm_be_limit_host``; host traffic in every test with the
       deframer's mark checker and the end-of-test check that every port
       count is zero
   * - A2
     - A cell's mark can be lost where no output word holds the cell's last
       byte: an empty end word of a cut-through frame, a runt whose last
       bytes are removed with its R-TAG, a lane 4 start whose last bytes
       leave a word later, an error word standing in for a late word.
     - serious
     - The read engine marks the eighth word of a cell or the frame's end
       word when it enters the prefetch FIFO. The R-TAG editor moves a mark
       to the next output word with the bytes it carries, an output word
       can carry two marks, the emitter finishes a mark when the PCS takes
       the word that holds the last byte, and a drained word finishes its
       marks at once. The error word is never a pop and carries no mark.
     - transmitter and host mark checkers (marks taken and not yet reported,
       every cycle); end-of-test zero count check; ``rtag_edit``,
       ``replay_rtag``, ``runts``, ``ct_latency``, ``tx_underrun``,
       ``link_down_tx``
   * - A3
     - A two-bit report could overflow if a feed dropped several marked
       words in one cycle.
     - minor
     - The report is three bits a channel, and a feed gives up at most one
       word a cycle, which the checker asserts.
     - transmitter mark checker
   * - A4
     - The proposal named no test.
     - moderate
     - A top-level test of a port stopped by hold and by withheld PCS
       strobes.
     - ``adm_be_limit_hold`` (limits 8 to 40, the preemptable channel held
       or stopped, and the express channel stopped)
