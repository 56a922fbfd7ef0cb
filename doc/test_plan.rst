Test plan
=========

The block is checked at the top level by one SystemVerilog testbench with
models of the outside world and one frame-level reference model, both
written from the interface specification. ``ol_buf`` and ``ol_cls`` also
have unit testbenches with their own models. Frames are built by scapy into
``dv/tests/cases``, every FCS on the captures is checked with
``zlib.crc32``, and the listeners' captures are decoded by tshark. Tests run
on fixed seeds with concurrent assertions enabled.

Invariants
----------

Every test checks these at its end or throughout.

* Every accepted frame leaves each egress port of its bitmap exactly once
  and in order per ingress port and class, apart from counted drops.
* Cells are conserved: ``FREE_CELLS`` reads 4,096 when the block is idle.
* Every frame on a line port has a correct FCS, or an inverted one when it
  was stomped, and is decoded by tshark.
* Counters agree with the reference model.

Where the MAC merge link partner receives, it requires of every frame that
the switch splits that each fragment but the last holds the minimum fragment
of the configured ``add_frag_size``, and that the final fragment carries at
least 64 bytes of the frame after its fragment count, its FCS included, as
IEEE 802.3 clause 99 requires. No frame shorter than 124 bytes is therefore
split. ``check_mpackets.py`` checks the same on the captured mPackets, with
the minimum fragment of ``add_frag_size`` 0.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``smoke``
     - one frame between two ports after learning
   * - ``unicast``
     - learned unicast between every pair of ports
   * - ``flood``
     - unknown unicast and broadcast flooded by the flood masks
   * - ``multicast``
     - a stream table entry sends a group address to three ports
   * - ``learn_age``
     - learning, refresh, and removal by aging
   * - ``size_sweep``
     - every frame size from 64 to 1,522 back to back at 10 Gb/s, each
       size at one of the 18 wheel phases (``+full_sweep`` runs every size
       at every phase)
   * - ``b2b64``
     - 2,000 back-to-back 64-byte frames, egress rate measured against the
       ingress rate
   * - ``rate_1g``
     - 1 Gb/s ingress to a 10 Gb/s egress, store and forward, with other
       queues active
   * - ``runts``
     - runts of 1 to 21 bytes, each followed by a good frame
   * - ``fdb_race``
     - a host FDB write and a learn of one address at 64 offsets in time
   * - ``learn_lookup``
     - a learn followed closely by frames to the learned address
   * - ``host_stream``
     - host frames both ways with backpressure on both AXI4-Stream sides
   * - ``errors``
     - bad FCS, runt, oversize and code error, with their counters
   * - ``mcast_all``
     - 64-byte frames to every port, then cell conservation
   * - ``reset_traffic``
     - reset in mid-traffic, then an access in the first cycle after it
   * - ``overload``
     - more traffic than an egress port can take; refused copies against
       ``ADM_DROP``
   * - ``random``
     - mixed random traffic on three fixed seeds
   * - ``replay``
     - the scapy cases in ``dv/tests/cases``, one run each
   * - ``runt_burst``
     - all eight line ports at 10 Gb/s receive 69-byte good frames each
       followed by two runts, over the write-slot phases; every good frame
       forwarded
   * - ``runt_gap``
     - good frames that start right after runts, and while earlier headers
       wait for classification; every one accepted
   * - ``tx_underrun``
     - a cut-through frame from an ingress whose PCS is slower than its
       configured rate underruns; error character, ``TX_UNDERRUN``, next
       frame intact
   * - ``link_down_tx``, ``link_down_rx``
     - link down in mid-frame on transmit and on receive; started copies
       end bad, queued copies are dropped, later frames intact
   * - ``learn_fail_multi``
     - learns from several ports into one full bucket in the same cycles;
       ``LEARN_FAIL`` counts each
   * - ``head_reuse``
     - a 1 Gb/s cut-through frame while seven 10 Gb/s ports keep the free
       list turning, with a store-and-forward frame behind it, good and bad
       endings; cell conservation
   * - ``sf_no_block``
     - a slow store-and-forward frame does not hold a cut-through frame of
       its class to the same egress
   * - ``reserve_express``
     - stream frames admitted from the reserve while best-effort copies are
       refused
   * - ``ct_latency``, ``ct_latency_rtag``
     - cut-through latency for every equal-rate pair at every wheel phase at
       1, 2.5, 5 and 10 Gb/s, with underrun check, and on R-TAG removal
       ports
   * - ``mm_verify``
     - verify that succeeds, fails after the limit (all traffic express),
       and is disabled
   * - ``mm_express_bound``
     - express starts behind saturated preemptable queues, against the
       model's bound plus 8 cycles, for add_frag_size 0 to 3
   * - ``mm_rx``
     - preemptable frames from the link partner between express frames,
       fragment counts wrapping, with mCRC, count and SMD errors
   * - ``mm_hold``
     - hold and release, preemption at the next legal point, ``MM_HOLD``
   * - ``mm_both``
     - a frame preempted upstream and again on egress with wrapping
       fragment counts, forwarded store-and-forward
   * - ``mm_lost_final``
     - a lost final fragment, ended by a new start, link down, ``rx_en``
       cleared and a verify, each with its counter
   * - ``stomp3``
     - a cut-through frame with a bad FCS replicated to three ports by a
       stream entry and by flooding, at 10, 2.5 and 1 Gb/s, the error found
       after every copy has started; all three stomped and whole,
       ``RX_FCS_ERR``, cell conservation, the next frame intact
   * - ``mm_abort_held``
     - link down, and a verify restarted against a silent partner, while a
       frame is held; the frame is dropped and counted in ``MM_TX_DROP``,
       later frames intact and express once MAC merge is inactive
   * - ``mm_express_69``
     - a 69-byte express frame after every fragment of a saturated
       preemptable stream, at every third wheel phase (``+mm69_phase_step``),
       and express frames ready within the first 60 bytes of a preemptable
       frame against the express bound; no underrun
   * - ``mm_mode_change``
     - MAC merge enabled during an express frame, disabled with a
       continuation on the line and with a frame held, verify restarted and
       link lost with a preemptable frame on the line, hold while MAC merge
       is inactive, and receive ``rx_en`` cleared during a start mPacket
   * - ``mm_mc_link_up``
     - frames of a preemptable class queued behind an express frame at
       1 Gb/s while the link goes down and comes back, with ``verify_dis``
       (every one leaves preemptable) and with verify (none preemptable
       before the respond); nothing lost
   * - ``mm_mc_hold_early``
     - hold set while MAC merge is inactive and kept as it becomes active:
       no preemptable frame starts, express frames pass, ``MM_HOLD`` counts
       once, and again after MAC merge goes inactive and active
   * - ``mm_mc_tx_en_held``
     - ``PORT_CTRL.tx_en`` cleared while a frame is held: the held frame is
       finished once hold clears, nothing else starts until ``tx_en`` is
       set, then the queued frames leave
   * - ``mm_mc_mask_held``
     - ``MM_PRE_MASK`` cleared for the class of a held frame: the frame is
       continued preemptable, a later frame of the class leaves express and
       after it
   * - ``mm_mc_add_frag``
     - ``add_frag_size`` changed from 3 to 0 and from 0 to 3 within the
       first 60 bytes of a preemptable frame, then hold: the first fragment
       ends at the new value's first legal point
   * - ``mm_mc_rx_en``
     - receive ``rx_en`` set during a start mPacket: the mPacket is
       discarded, its continuation finds no open frame, the next frame is
       reassembled
   * - ``mm_mc_disable_verify``
     - ``MM_CTRL.tx_en`` cleared during a verify and ``rx_en`` during a
       respond: each mPacket ends whole, no verify follows, a later verify is
       not answered
   * - ``mm_mask_held_c2``, ``mm_mask_held_sq``
     - a 1,500-byte class 2 frame held after its first fragment and a
       100-byte class 2 frame from the same port behind it while
       ``MM_PRE_MASK`` goes from 0x0F to 0x0B, written after the short frame
       is queued, before it arrives, and out and back to 0x0F before hold
       clears, with ``ct_en`` clear and set; the held frame is completed
       first every time (``_sq``: both frames in one stream queue)
   * - ``mm_slot_starve``
     - a stored 388-byte class 2 frame on a port with MAC merge active and
       ``MM_PRE_MASK`` 0x0F, ``ct_en`` on every port, and a 64-byte class 7
       cut-through frame from another port whose ingress start is aimed
       from 40 to 10 cycles before the stored frame's egress start in steps
       of three cycles, at each of the nine wheel phases of a 256-cycle
       strobe period, from two source ports; then 400 back-to-back frames
       of 64 to 400 bytes from one port to that port (class 2) or the host
       (class 4) with express frames now and then; no underrun, every frame
       intact
   * - ``mm_last_frag_edge``
     - with ``add_frag_size`` 0, express frames swept in steps of two
       cycles over preemptable frames of 124 to 130 and 188 bytes; then, for
       ``add_frag_size`` 0 to 3, hold written at every word, and two cycles
       later, of frames of the smallest preemptable length (124 bytes for 0)
       and of 3, 4, 6 and 64 bytes more: every legal point from the first to
       the last is taken, and hold after the last leaves the frame whole
   * - ``mm_last_frag_random``
     - preemptable frames of 64 to 600 bytes in classes 0 to 3 from two
       ports at 112% of the line, and 64-byte express frames every 50 to
       300 cycles, for ``add_frag_size`` 0 to 3; final fragments of 64 to
       71 bytes occur
   * - ``mm_frag_edited``
     - one stored frame at a time to a 10 Gb/s port with MAC merge active,
       ``MM_PRE_MASK`` 0xFF and ``ct_en`` clear everywhere: plain frames
       through the FDB, a stream with ``gen`` (R-TAG inserted), and two
       streams to a removal port, one without an R-TAG and one with it (six
       bytes removed); 120 to 140 bytes as sent, and for ``add_frag_size`` 1
       also 185 to 205, three times each after a random pause, then random
       lengths; hold is written as the start word is taken and cleared once
       the first mPacket ends. The first fragment ends at the first legal
       point of the frame as sent, or the frame leaves whole when it has
       none, and the reassembled frame carries the configured edit. A frame
       whose hold took effect less than 24 bytes before that point is
       reported and not checked
   * - ``commit_order_all``
     - a 69-byte express frame after every fragment of a saturated
       preemptable stream on all eight line ports at once, at three sets of
       wheel phases; every frame intact, no receive drop or reassembly
       error, no underrun
   * - ``frer_two_paths``
     - a generated stream from one port to a path pair, R-TAGs inserted or
       renumbered from 0; two copies of a recovery stream on two ports, with
       a skew of up to three frames, about 10% losses on each path and
       numbers wrapping, each number delivered once and in the model's order
       to a port that removes the R-TAG; recovery counters against the model
   * - ``rtag_edit``
     - insertion, renumbering and removal on tagged and untagged frames of 64
       to 1,500 bytes, removal from 64-byte frames with padding, cut through
       and then stored and forwarded
   * - ``cbs_rate``
     - a shaped stream of 64-byte frames at 3/4 of 10 Gb/s with best-effort
       frames of 64 to 1,522 bytes on the same egress; rate over 10,000
       frames, burst bound, credit range, and best-effort frames using at
       least half of the line that the stream leaves
   * - ``loss_b2b65``
     - back-to-back 65-byte frames on all eight line ports at 10 Gb/s, a
       quarter of them shaped or class 7 stream frames, over a third
       best-effort frames to port 0, with the host port saturated; no stream
       frame lost, best-effort losses against ``ADM_DROP`` and ``RX_DROP``
   * - ``frer_rollback``
     - a passed copy that ends bad after it started on three ports: rollback
       and a later good copy, a held duplicate sent in its place, a held
       duplicate discarded after a good first copy, one forced out by its
       port's next frame, and a bad first frame after a commit
   * - ``frer_held_short``
     - a short duplicate held and ended while its 1,500-byte passed copy
       still arrives: sent in place of the copy when it ends bad, discarded
       when it ends good; a long duplicate still arriving when a short
       first copy ends bad
   * - ``frer_take_any``
     - a frame passed in the take-any state after a commit ends bad: with a
       held duplicate the duplicate leaves and the window stays at its
       number (a far number is rogue), without one a far number passes
   * - ``frer_lost_forced``
     - a held duplicate discarded by its port's next number, then the first
       copy ends bad: the number is lost as the interface specification
       declares, and counted as lost when it leaves the window
   * - ``frer_lost_third``
     - three overlapping copies of one number: the third is discarded, the
       held second leaves when the first ends bad; with the held second bad
       as well, the good third copy is lost as declared
   * - ``frer_held_port``
     - a 300-byte duplicate held while its passed copy of about 1,500
       bytes arrives at 1 Gb/s on another port, and right after it a
       64-byte frame with the next number on the duplicate's port, on the
       other MAC merge context (``pre_express``, ``express_pre``) or on the
       same one (``same_context``); the duplicate is discarded at the next
       number's decision and never leaves, whether the passed copy then
       ends bad or good, and the recovery counters show it discarded once
   * - ``frer_wrap_timer``
     - numbers wrapping on one path while the other is silent, then the
       reset timer on a silent stream, and the late path's frames taken
       after the reset; resets counter and ``IRQ_STATUS`` bit 4
   * - ``frer_reset_traffic``
     - reset during generated and recovered traffic, an access in the first
       cycle after it; counters zero, table empty, numbers again from 0
   * - ``frer_bad_after_reset``
     - after a reset by the timer, a far-off number passed in the take-any
       state, cut through to three ports and ended bad, then good frames
       with the stream's next numbers, each of which must pass; after a second
       timer reset, a bad far-off copy during which the next number passes,
       so only the bad number is unmarked and a late duplicate is
       discarded; counters against the model and against values worked out
       from the specification, ``IRQ_STATUS`` bit 4 clear (no rogue frame)
   * - ``frer_window_edges``
     - numbers on one path to a recovery stream at the edges of its window,
       for ``H`` of 8, 2, 32 and 1 and across the wrap from 65,535 to 0:
       deltas of ``H - 1`` and ``1 - H`` inside the window, ``H`` and ``-H``
       rogue without moving it, so the numbers below a rogue one still pass
       in order; each frame's outcome and the counters against values worked
       out from IEEE 802.1CB-2017, 7.4.3.4, and against the model
   * - ``cbs_sizes``
     - a shaped class 6 stream at 3/4 of 10 Gb/s and best-effort class 0
       frames of 64 to 1,522 bytes on one 10 Gb/s port, one run per stream
       frame size (``+cbs_sizes``) of 64, 65, 71, 72, 512 and 1,522 bytes;
       charged rate over whole frames within 0.5% of the idle slope, over
       10,000 frames at 64 to 72 bytes, 1,700 at 512 and 600 at 1,522
       (``+cbs_frames``), burst bound, and credit reads against the credit
       replayed from the frames that left
   * - ``cbs_burst``
     - a shaped stream at 1/4 of 10 Gb/s with hiCredit of one to eight of
       its frames, held off by class 7 frames from two ports and by
       best-effort frames of up to 1,522 bytes, then released; credit reads
       hiCredit while held off, stays between loCredit and hiCredit and
       follows the replay, burst bound, and no more frames back to back
       than hiCredit allows
   * - ``cbs_rewrite``
     - a shaper's four parameters committed four times while its frames
       leave (smaller hiCredit, en cleared, en set again with both command
       bits), then a command to port 9; every commit reads back whole, the
       credit is in the new range at once and zero while en is clear, the
       credit follows the replay across commits, and every frame leaves
       once and in order
   * - ``frer_timer_frame``
     - duplicates of a recovery stream's last passed number from seven
       ports, one decided about every five cycles, through four reset
       windows (``reset_time`` of 2 ticks), then a silent window; one frame
       passes in each window and inside it, the others are discarded, the
       resets counter counts one per window and none again while silent
   * - ``counters_all``
     - every port counter of every port driven by its event and compared
       with the model after each phase: good frames with the frame and byte
       counters read back to back while they count, the byte count latch
       (low read, count moves, high read), receive errors, receive disabled,
       transmit underrun, learning into a full bucket,
       the descriptor reserve, a full descriptor store and the link lost
       around classification, and the MAC merge receive and transmit
       counters; ``RX_DROP_FULL``, ``RX_DROP_BACKLOG`` and ``ADM_DROP_CELL``
       are not driven here and must stay zero, and the byte counts stay
       below 2^32 (``cnt_drop_full`` and ``cnt_bytes_wrap`` drive the first
       cause and the high half)
   * - ``cnt_drop_full``
     - stream copies fill the buffer behind a stopped egress until fewer
       than 32 cells are free; frames starting then on a line port and on
       the host port are counted in ``RX_DROP`` and ``RX_DROP_FULL``, and
       frames pass again once the egress drains
   * - ``cnt_bytes_wrap``
     - the low half of ``RX_BYTES`` of port 2 preloaded near its wrap by a
       testbench deposit, three times; low and high read as pairs while
       64-byte frames carry the count across the wrap, the carry into the
       high half, and a high read without a new low read returning the
       latch (RTL only, the gate-level build leaves the deposit out and
       stops this test)
   * - ``adm_be_limit``
     - ``PORT_BE_LIMIT`` of 20 cells on a port whose transmitter is
       stopped, 40 back-to-back one-cell best-effort copies; exactly 20
       refused and counted in ``ADM_DROP`` and ``ADM_DROP_LIMIT``
   * - ``adm_be_limit_host``
     - ``PORT_BE_LIMIT`` of 8, 16, 22, 31 and 40 cells on port 8 with
       ``m_axis_tready`` held low, three 10 Gb/s ports sending best-effort
       frames to it back to back for 1,500 cycles, once of 64 bytes and once
       of 64 to 67; at most the limit admitted, exactly the limit of 64-byte
       copies, refusals last per ingress port and counted in ``ADM_DROP``
       and ``ADM_DROP_LIMIT``, every admitted copy delivered intact once
       ``m_axis_tready`` rises
   * - ``adm_be_limit_hold``
     - MAC merge active on a random line port with ``verify_dis``, and
       ``PORT_BE_LIMIT`` of 8, 14, 32, 40 and a random 8 to 40 cells while
       its preemptable channel is held with the line idle (``+adm_variant``
       ``express`` stops the express channel, ``MM_PRE_MASK`` 0, by
       withholding the PCS strobes, and ``pcs`` stops the preemptable
       channel the same way); three 10 Gb/s ports send one-cell frames of 64
       to 67 bytes to it through static FDB entries back to back for 1,500
       cycles. Nothing leaves while stopped, exactly the limit is admitted,
       admitted copies plus the rise of ``ADM_DROP_LIMIT`` equal the copies
       sent, refusals come last per ingress port, and after the release
       every admitted copy leaves intact and in order as one mPacket of its
       channel, with ``MM_HOLD`` counting each hold
   * - ``irq_causes``
     - each ``IRQ_STATUS`` cause raised by its port event with and without
       its enable, the ``irq`` level and the write of one to clear; the
       delays from port event to ``irq`` and from write handshake to its
       fall are measured and compared with the interrupt table (causes 4
       and 5 from the header word, with starts in lane 0 and lane 4,
       tagged and untagged frames, at three receive strobe phases), and a
       clear
       is then swept over seven cycles around the cycle of a new cause,
       which must stay set from that cycle on
   * - ``table_rewrite``
     - a stream table entry (egress ports, class and R-TAG removal), an FDB
       entry and the class of a stream queue rewritten while frames that use
       them arrive and wait; every frame follows the old or the new entry
       whole, in arrival order, and nothing is lost or duplicated
   * - ``port_flush``
     - ``PORT_CMD`` flush of a line port with copies in four of its queues,
       with the link up, with it down and with ``tx_en`` left set, and of
       the host port held by ``m_axis_tready``; a frame still arriving keeps
       the flush running, ``TX_FLUSHED`` counts the discarded copies, no
       more than the frame on the line and one copy taken behind it leave,
       later frames are forwarded and ``FREE_CELLS`` returns to 4,096
   * - ``regs_reset``
     - after reset and ``STATUS.ready``, every register of the register
       description read under AXI4-Lite backpressure against its reset
       value, every unused address below 0x1400 and a sample above it read
       as zero with ``OKAY``, every stream entry, recovery counter set and
       shaper read as zero
   * - ``regs_rw``
     - every read-write register written with fixed and random patterns and
       byte strobes and read back, read-only registers and unused addresses
       written without effect, ``IRQ_STATUS`` cleared only by a one with its
       strobe and ``irq`` following it, the FDB, stream table, recovery
       counter and shaper commands with their strobe, both-bits and
       out-of-range cases, a flush of a 1 Gb/s port with 12 frames queued
       against ``TX_FLUSHED``, byte counters over frames of known length
   * - ``reset_first_cycle``
     - an AXI4-Lite access, a start word on every line port and a host
       stream beat in the first cycle after reset, and again just after
       ``STATUS.ready`` is read; nothing accepted and every output at its
       reset value while in reset, early line frames dropped and counted in
       ``RX_DROP`` and ``RX_DROP_DIS``, the early host frame held until ready
       and forwarded, the later frames forwarded
   * - ``reset_tables``
     - reset alone in random traffic on every port while stream table, FDB
       and shaper commands are written; every register, stream entry,
       recovery counter set and shaper reads its reset value, the old FDB
       addresses are gone, and later traffic, including frames to the old
       stream and FDB addresses, is forwarded as the reference model says
   * - ``rx_gap_noise``
     - ports paired at 10, 5, 2.5 and 1 Gb/s with junk on the receive bus
       in every cycle without ``s_rx_valid``: lane 4 starts with good and
       broken preambles, lane 0 starts, terminates and random words.
       Express frames go both ways, then split preemptable frames come
       from the MAC merge partner on ports 0 and 6. Every frame is
       delivered once and in order, and no MAC merge SMD error is counted
   * - ``mm_frame_count``
     - an 800-byte preemptable frame split at 100, 300 and 500 bytes whose
       SMD-C carries another frame count at its first, second and third
       continuation, each followed by a good split preemptable frame and
       an express frame. The bad frame is discarded and counted in
       ``MM_ASSY_ERR`` and ``MM_SMD_ERR``, the next frames are delivered,
       and ``RX_FCS_ERR``, ``RX_CODE_ERR``, ``RX_DROP`` and ``RX_RUNT``
       change exactly as the interface specification says
   * - ``rx_cut_short``
     - frames of 64 to 1,517 bytes without a terminate, cut short by the
       next start, with their last byte in each of the lanes 0 to 7 (one
       lane per port) so that the start is in lane 4 of the same word or
       lane 0 of the next, each followed by a good frame of 64 to 200 bytes
       and two more; with ``ct_en`` clear at 10 and 2.5 Gb/s, set at 10 and
       1 Gb/s, and with MAC merge receive enabled and some frames sent as
       one-fragment SMD-S mPackets. The cut frame is counted in
       ``RX_CODE_ERR`` and never leaves good, and a long express one that
       was cut through leaves stomped. Every later frame leaves intact, with
       no ``RX_DROP`` or ``RX_DROP_BACKLOG``, no underrun and cell
       conservation (``+rx_lanes`` limits the lanes tried)
   * - ``rx_oversize_ct``
     - oversize frames with ``ct_en`` set on every port and ``PORT_MAX_LEN``
       of 128 to 1,522, unicast, to three ports by a stream entry and
       flooded, toward idle ports at the ingress rate, at 10 and 5 Gb/s and
       at 2.5 and 1 Gb/s. Every cut-through copy ends stomped after at most
       ``PORT_MAX_LEN`` bytes (with ``PORT_MAX_LEN`` of 250 or more every
       copy is cut through), no underrun is counted, ``RX_OVERSIZE``,
       ``RX_FRAMES`` and ``TX_FRAMES`` follow the model, and the next frame
       leaves intact
   * - ``mm_rx_order``
     - every line port at 10 Gb/s, with ``ct_en`` and MAC merge receive set,
       sends to the next port through static FDB entries groups of an
       express frame now and then, a preemptable frame of 64 to 300 bytes in
       one to three mPackets and an express frame, back to back and all in
       class 2. Frames of one ingress port leave each egress port in the
       order in which they ended on the ingress line, each once and intact,
       every preemptable frame stored and forwarded, with the receive and
       MAC merge counters. With ``+order_sf`` and ``ct_en`` clear, each
       69-byte preemptable frame is followed at the shortest gap of 11 bytes
       by a 64-byte express frame, both stored and forwarded. With
       ``+order_split`` the even ports send the express frames two ports on,
       and each one after a preemptable frame starts on its idle port within
       64 cycles of its VLAN word. With ``+order_preempt`` that express frame
       starts between two mPackets of the preemptable frame, may leave before
       it, and is held to the same 64 cycles (``+order_groups`` sets the
       groups per port)

Unit benches: ``tb_ol_tx`` (legal points, the 64 bytes left after a split
with an express frame offered at every point of 123- to 188-byte frames, the
first legal point of a stored frame whose second cell comes late, and of
frames of every R-TAG edit with 122 to 130 data bytes as sent (186 to 194
with ``add_frag_size`` 1) whose last words are read late, fragment counts
under hold, verify and respond, failed verify, abort on disable and
link down, against its own decoder; R-TAG insertion, renumbering and removal
on tagged and untagged frames from 14 bytes up against its own editing model,
removal from 64-byte frames with padding, preemption and hold of edited
frames, cut-through frames arriving as late as the buffer allows at each
rate, and the charge report summed per frame), ``tb_ol_buf`` (sizes, random,
multicast with and without backpressure, reset in traffic), ``tb_ol_cls``
(results against a model, table commands, learning, aging, reset),
``tb_ol_frer`` (recovery against a sequential model of vector recovery,
numbers ``H-1`` and ``H`` ahead and behind for history lengths 1 to 32, then
overlapping traffic checked for order per context and per port, duplicates and the checker's row
shadow), ``tb_ol_qm_shaper`` (the shapers of one port against a reference
model every cycle under random charge reports, holds, link drops and
parameter writes, then rate and burst over 10,000 frames of 64, 65, 71, 72,
512 and 1,522 bytes), ``tb_ol_qm_order`` (one port's queue management with
a transmitter model, every frame sent whole checked against the earlier
copies of its queue, directed cases and 30,000 random cycles of mask, mode
and hold changes, link drops and flushes), ``tb_ol_qm`` (directed cases of
the cut-through copies of an express frame held behind a waiting
preemptable copy of its port: decisions in consecutive cycles, a release by
the head record, another queue, and the preemptable end record one or two
cycles ahead of the express head record, with the copy order checked at
each port) and ``tb_crc`` for the CRC-32 against vectors from
``zlib.crc32``.

Recovery cases
--------------

Each case comes from the recovery pipeline model (FRER recovery pipeline
model in the model description). Cases 1, 2, 3 and 5 run at the top level as
phases of ``frer_rollback``, and again in ``frer_held_short`` (1 and 2),
``frer_take_any`` (3) and ``frer_lost_forced`` (5). Case 6 is aimed at by ``frer_timer_frame``, which
has frames of the stream decided about every five cycles through the whole
reset window, although the ports do not show whether one of them fell in the
very cycle of the reset. Cases 4 and 7 are not aimed at there. On
the unit, ``tb_ol_frer`` runs cases 1, 3 and 7 as directed phases, and case
5 as one with a duplicate held on the preemptable context of a port and
dropped by the next express frame of that port. The duplicate's request must
leave first and its discard must be counted. One of its paths arrives on
both contexts of one port, and its exact runs compare every decision of
random interleavings against its model and count, and require, held frames
forwarded and dropped, held frames forced out, also by the other context of
their port, and copies that ended bad before their decision (cases 1, 2, 4
and 5). Every request is checked to leave in header order per context and
per port. The rogue copy of case 4 and the race of case 6 are not aimed at
by the unit bench.

#. ``frer_held_first_bad``. Two copies of one number overlap, and the first
   ends bad. The second is held and forwarded, and counted as passed.
#. ``frer_held_first_good``. The same with the first copy good. The second
   is dropped when the first ends, and counted as discarded.
#. ``frer_take_any_corrupt``. Just after a recovery reset, a bad frame with
   a corrupted number is taken and ends bad. The next good frames pass.
#. ``frer_end_before_decision``. The first copy of a number ends bad before
   its result is decided, the other path's copies arrive later. The bad copy
   never reaches recovery, and a later number already taken makes a good
   copy ``H`` or more behind rogue; with a longer history it passes.
#. ``frer_held_forced``. The held frame's port receives its next frame, in
   either context, before the verdict. The held frame is sent first and
   dropped.
#. ``frer_sweep_race``. The reset timer of a stream expires in the cycle in
   which a frame of the stream is decided, for every order of the two in the
   pipeline. No frame passes twice and the reset is counted once.
#. ``frer_lagging_window``. With a history of 2, a bad copy with a
   corrupted number is taken in the take-any state and turns away the
   leading path's next number, and its rollback restores the take-any state.
   The lagging path's copy of the first number then starts the window, the
   leading path's following number is 2 ahead and rogue, and the lagging
   path's copy of it ends bad, so that number is lost.

Stream checks
-------------

Every frame of the FRER and shaping tests carries the EtherType ``0x88B5``
followed by ``0xC81B`` and a 16-bit marker. The testbench writes the marked
frames it expects on each port, in order, with their R-TAG numbers, and
``check_tsn.py`` decodes the captures with tshark and compares them. For
``frer_two_paths`` and ``frer_wrap_timer`` the testbench also writes the
reference model's pass order of each recovery stream, and the script requires
the numbers decoded on each egress port of the stream to be that order: the
R-TAG sequence number where the R-TAG is kept, and the marker, which these
tests set to the sequence number, where it is removed. A frame is charged its
bytes as it leaves plus 20. The burst check takes every pair
of starts of the shaped stream's frames and requires the bytes charged to
the frames between them to exceed what the idle slope earns in that time by
no more than hiCredit plus 40 cycles of idle slope, which covers start-word
timing. Frames sent back to back, each within its predecessor's time on the
line plus one word, may number at most ``hiCredit / (c * (1 - s / r))`` plus
one, with ``c`` the bytes charged per frame, ``s`` the idle slope and ``r``
the line rate, and hiCredit again widened by 40 cycles of idle slope. The
rate runs stop with an error once they have taken a quarter more time than
the idle slope needs. Over ``n`` frames of ``c`` bytes the rate measured
from start to start can differ from the idle slope by the change of credit
between the two starts, at most hiCredit (800 cycles of idle slope), so the
frame counts keep that below 0.17%.

The credit replay follows the shaping rules of the interface specification
over the frames that left the port, each charged evenly from its first to
its last byte and the 20 bytes with the last one. Every ``CBS_CREDIT`` read
must lie within the replayed credit over the cycles from the read command
to the end of ``busy``, widened by 64 bytes and 48 cycles at the line rate
for the lag of the charge reports.

Cover points
------------

* Start character in lane 0 and in lane 4.
* Every frame size from 64 to 1,522 bytes, at each of the 18 wheel phases.
* Frames ending in each of the eight byte lanes.
* Runts of every length from 1 to 21 bytes, and a frame ending inside the
  R-TAG.
* Each receive error cause, and each one arriving in the last word.
* Learn into a full bucket, and a learn and a host write to one bucket in
  adjacent cycles.
* Admission refused for each reason.
* A frame whose fanout is zero, released by its ingress context.
* A read count reaching the fanout in the same cycle as another update to
  the same cell.
* Backpressure on AXI4-Lite read and write responses and on AXI4-Stream.

The testbench samples some of these in covergroups and keeps a hit count
per bin, which every test that reaches its end writes to ``cover_bins.txt``
in its folder as ``group.bin hits`` lines, the format that ``make coverage``
reads:

* express frame sizes (64, 65 to 127, 128 to 511, 512 to 1,023, 1,024 to
  1,518 and longer) crossed with the port rate, from the receive words;
* first and middle fragment lengths sent by the switch crossed with
  ``add_frag_size``, and the fragment count of every continuation;
* the requirements' five cases, as the testbench sees them: an express
  frame that starts within 64 cycles of the last fragment of a preemptable
  frame, a fragment count of 0 after 3 in one frame, a frame stomped on
  three ports, a recovery stream whose passed numbers wrap and whose reset
  timer fired, and an express frame after three verifies without a
  respond;
* the seven mode changes of the interface specification (Mode changes),
  counted by the tests that make them;
* the recovery counters that moved, and held, forwarded, discarded and
  forced-out duplicates and rollbacks, from the reference model.

Shaper limits reached and the other cover points above are not sampled
yet.

Mutants
-------

``dv/mutants/table.tsv`` lists one-line faults planted on purpose to test
the tests. Each row gives the file, the line, the old and the new text and
the test that must catch it; ``make mutants`` applies each to a copy of the
RTL and runs that test, which kills the mutant when the simulator exits
with an error, the test's own pass line is missing, the testbench's cycle
watchdog fires or, for a top-level test, a capture check of the regression
fails. A build error or a wall-clock time-out is never a kill. The runner
refuses a test whose pass line differs from the one its testbench prints.

A row whose test column names a proof line of ``dv/mutants/tests.txt`` is
decided by the equivalence check instead: the mutated copy is compared
with the RTL from one reset tick, with every input free after it, at the
named module and at each parameter value that the design gives it. It is
proved equivalent when every check says so, and a survivor when one finds
a difference. A check that gives no answer fails the run. A survivor needs
a new test, a proof, a waiver in ``dv/mutants/waivers.txt`` (at most two,
each shown equivalent) or a line with its reason in
``dv/mutants/known_survivors.txt``, which is a known issue. A row that is
killed or proved while it is still waived or listed also fails the run,
so that both lists stay true. ``make mutants MUTANT_IDS=12,27`` runs only
the rows named.

On this revision the table has 42 rows. Rows 23, 26 and 37 are proved
equivalent at ``ol_qm_port``, ``ol_tx_feed`` (at both depths that
``ol_tx`` uses) and ``ol_rx_dec``. Row 23 was waived before on a reading
of the code alone, and the waiver list is now empty. Rows 33 and 38 are
killed by ``mm_frame_count`` and ``rx_gap_noise``. Rows 12 and 27 are
killed in ``tb_ol_buf`` by two checker assertions, that every free-list
search finds a cell and that each in-flight register marks at most one
group, since neither fault changes what leaves ``ol_buf`` beyond which
cell numbers are handed out. Rows 11 and 19 had left the table when the
transmit and receive RTL was rewritten and are back with their first
faults: row 19 on the same line, and row 11 on the line that now gives
the frame-done flag of a frame whose end spills into the next word, with
the flag inverted as before. Row 11 is killed by ``size_sweep``. No row
has been redrawn and no fault rewritten; the other edits since the first
draw moved rows to the lines that ``ol_buf``'s split left them on, or
named another test.

``dv/mutants/draw.py`` draws the lines with shuf, half from control logic
and half from datapath logic, and gives each the first operator of its
fixed list that applies. The first draw took 30 rows across every unit.
The second took 10 rows over ``rtl/ol_rx*.v``, ``rtl/ol_tx*.v``,
``rtl/ol_frer*.v`` and ``rtl/ol_qm_shaper.v`` with
``--seed-file dv/tests/cases/crc32_vectors.hex``; the random source of the
first draw is not recorded. A row leaves the table only when its line is
gone or it does not build, and later draws only add rows.

Building and testing
--------------------

The regression lists are ``dv/tests/regress.txt`` for the top level and
``dv/tests/units.txt`` for the unit benches. Both simulators run them.

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make test``
     - every run of both lists in the simulator
   * - ``make coverage``
     - the Verilator regression: the top-level testbench and each unit
       bench built once with line, branch and cover point coverage, then
       every run of both lists from a random initial state with assertions
       on, passes and failures counted as in ``make test``, and the report
       of ``dv/scripts/coverage.py``, outside CI
   * - ``make targets``
     - the runs of ``dv/tests/targets.txt`` in Verilator: ``cbs_rate`` and
       ``cbs_sizes`` over 10,000 frames (1,700 at 512 bytes, 600 at 1,522)
       and ``size_sweep +full_sweep``, outside CI
   * - ``make test-vl``, ``make test-vl-all``
     - the subset in ``dv/verilator/ci_tests.txt``, or every run, in
       Verilator without coverage

The simulator compiles the testbench for every run, while Verilator builds
each top once and every run selects its test through ``+test=``. Each run
prints its wall time and its CPU time, which includes the simulator's
compile.

In the regression the shaping runs measure the rate over fewer frames than
the 10,000 of the requirement: 3,500 frames of 64 to 72 bytes, 600 of 512
and 200 of 1,522. These are the fewest for which a change of credit of
hiCredit (800 cycles of idle slope) between the first and the last start
moves the measured rate by less than 0.5%, so a shaper that keeps its idle
slope cannot fail the shorter run through that change alone. The limit of
0.5% is the same in both forms, and ``make targets`` gives the figures over
10,000 frames.

Coverage counts the line and branch points of ``rtl/``. The testbench, the
bound checkers, the unit benches, the macro models in ``rtl/sim`` and the
tool's standard package are left out by ``dv/verilator/coverage.vlt``, with
the reason for each. The report fails below 90% of lines or of branches, and
when any cover property of the checkers, covergroup bin or bin of a
``cover_bins.txt`` file was hit by no run. ``dv/scripts/coverage.py --help``
gives the format of ``cover_bins.txt`` and of
``dv/verilator/coverage_known.txt``, which lists a figure below the target
with the floor it must not fall under, or a cover point never hit, as a
known issue with its reason.

``.ci/run`` installs its packages, then runs ``make test`` on five cores in
eight, and beside it ``make lint``, ``make elab``, ``make formal`` and
``make mutants`` one after another on three more. It prints each step's
log, exit status and time, and ends with the count of runs passed and
failed. The Verilator runs are not part of CI: the top level's Verilator
build took 26 CPU-minutes to translate and about 640 C++ files to compile
without coverage, and with coverage 679 files of which 114 compiled in 40
minutes on three cores of a loaded machine.

Run times
~~~~~~~~~

The times below were measured on a machine with 8 cores shared with other
work, whose load average stayed between 60 and 100 throughout, so each wall
time is several times what the same run takes alone. The first column is a
run of the whole regression in the simulator with four runs at a time
(``make test JOBS=4``, stopped after an hour), the second the simulator's
share of the CI run of ``.ci/run`` on a clean clone, five runs at a time.
Runs missing from both had not ended when the measurements stopped.

.. list-table::
   :header-rows: 1

   * - run
     - simulator, -j 4 (s)
     - simulator in CI, -j 5 (s)
   * - ``adm_reserve``
     - 
     - 199
   * - ``b2b64``
     - 503
     - 
   * - ``errors``
     - 328
     - 174
   * - ``fdb_race``
     - 417
     - 279
   * - ``flood``
     - 107
     - 111
   * - ``head_reuse``
     - 
     - 425
   * - ``host_stream``
     - 321
     - 157
   * - ``learn_age``
     - 235
     - 329
   * - ``learn_fail_multi``
     - 
     - 110
   * - ``learn_lookup``
     - 450
     - 255
   * - ``link_down_rx``
     - 
     - 130
   * - ``link_down_tx``
     - 
     - 167
   * - ``mcast_all``
     - 256
     - 119
   * - ``multicast``
     - 121
     - 141
   * - ``overload``
     - 
     - 513
   * - ``random.101``
     - 
     - 571
   * - ``rate_1g``
     - 689
     - 256
   * - ``replay_b2b_64``
     - 
     - 145
   * - ``replay_errors``
     - 
     - 254
   * - ``replay_mixed_random_11``
     - 
     - 376
   * - ``replay_mixed_random_23``
     - 
     - 393
   * - ``replay_mixed_random_47``
     - 
     - 346
   * - ``replay_multicast_single_cell``
     - 
     - 116
   * - ``replay_rtag``
     - 
     - 162
   * - ``replay_runts``
     - 
     - 171
   * - ``replay_sizes_64_1522``
     - 
     - 398
   * - ``reserve_express``
     - 
     - 325
   * - ``reset_traffic``
     - 414
     - 271
   * - ``runt_burst``
     - 
     - 210
   * - ``runt_gap``
     - 
     - 240
   * - ``runts``
     - 149
     - 128
   * - ``sf_no_block``
     - 
     - 266
   * - ``size_sweep``
     - 2397
     - 
   * - ``smoke``
     - 37
     - 124
   * - ``tx_underrun``
     - 
     - 271
   * - ``unicast``
     - 124
     - 164
   * - ``unit_crc.1``
     - 0
     - 1
   * - ``unit_tb_ol_buf.1``
     - 28
     - 52
   * - ``unit_tb_ol_buf.2``
     - 27
     - 53
   * - ``unit_tb_ol_cls.1``
     - 16
     - 23
   * - ``unit_tb_ol_cls.2``
     - 16
     - 22
   * - ``unit_tb_ol_frer.1``
     - 2
     - 6
   * - ``unit_tb_ol_frer.2``
     - 2
     - 6
   * - ``unit_tb_ol_qm_flush.1``
     - 1
     - 2
   * - ``unit_tb_ol_qm_flush.2``
     - 0
     - 2
   * - ``unit_tb_ol_qm_shaper.1``
     - 1393
     - 283
   * - ``unit_tb_ol_qm_shaper.2``
     - 870
     - 
   * - ``unit_tb_ol_qm_shaper.3``
     - 1976
     - 
   * - ``unit_tb_ol_tx.1``
     - 2
     - 5
   * - ``unit_tb_ol_tx.2``
     - 2
     - 6

In an earlier CI run on the same machine, with every run of the
regression in the simulator at eight at a time, each 10,000-frame
``cbs_sizes`` run took about 5 minutes, ``cbs_rate`` 7 and ``size_sweep``
6, the whole simulator regression 33 minutes, and the Verilator subset 16
minutes, nearly all of it the build of the top-level testbench.

A top-level run in the simulator spends about 70 s of CPU time compiling
the testbench before it simulates (``smoke``, which sends two frames, took
70 s and 86 s of CPU time alone). Verilator builds each top once per
regression. In the CI run, with one compile job each, the unit benches
built with coverage in these times:

.. list-table::
   :header-rows: 1

   * - bench
     - wall (s)
     - CPU (s)
   * - ``tb_crc``
     - 70
     - 34
   * - ``tb_ol_cls``
     - 202
     - 113
   * - ``tb_ol_buf``
     - 428
     - 229
   * - ``tb_ol_tx``
     - 194
     - 99
   * - ``tb_ol_frer``
     - 185
     - 91
   * - ``tb_ol_qm_shaper``
     - 224
     - 107
   * - ``tb_ol_qm_flush``
     - 199
     - 101

The top-level testbench with coverage spent 14.5 minutes of CPU time in
Verilator's translation to C++ (15.7 minutes without coverage, for ``make
targets``), which runs mostly on one core, and then began compiling 266 C++
files on three jobs; 19 of them were compiled 44 minutes after the build
started, when these figures were taken.
