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
       frames, burst bound and credit range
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
   * - ``frer_wrap_timer``
     - numbers wrapping on one path while the other is silent, then the
       reset timer on a silent stream, and the late path's frames taken
       after the reset; resets counter and ``IRQ_STATUS`` bit 4
   * - ``frer_reset_traffic``
     - reset during generated and recovered traffic, an access in the first
       cycle after it; counters zero, table empty, numbers again from 0

Unit benches: ``tb_ol_tx`` (legal points, fragment counts under hold, verify
and respond, failed verify, abort on disable and link down, against its own
decoder; R-TAG insertion, renumbering and removal on tagged and untagged
frames from 14 bytes up against its own editing model, removal from 64-byte
frames with padding, preemption and hold of edited frames, cut-through
frames arriving as late as the buffer allows at each rate, and the charge
report summed per frame), ``tb_ol_buf`` (sizes, random, multicast with and
without backpressure, reset in traffic), ``tb_ol_cls`` (results against a
model, table commands, learning, aging, reset), ``tb_ol_frer`` (recovery
against a sequential model of vector recovery, then overlapping traffic
checked for order, duplicates and the checker's row shadow),
``tb_ol_qm_shaper`` (the shapers of one port against a reference model every
cycle under random charge reports, holds, link drops and parameter writes,
then rate and burst over 10,000 frames of 64, 65, 71, 72, 512 and 1,522
bytes) and ``tb_crc`` for the CRC-32 against vectors from ``zlib.crc32``.

Recovery cases
--------------

Each case comes from the recovery pipeline model (FRER recovery pipeline
model in the model description). Cases 1, 2, 3 and 5 run at the top level as
phases of ``frer_rollback``, and cases 4 and 6 are not aimed at there. On
the unit, ``tb_ol_frer`` runs cases 1 and 3 as directed phases, and its
exact runs compare every decision of random interleavings against its model
and count, and require, held frames forwarded and dropped, held frames
forced out and copies that ended bad before their decision (cases 1, 2, 4
and 5). The rogue copy of case 4 and the race of case 6 are not aimed at by
the unit bench.

#. ``frer_held_first_bad``. Two copies of one number overlap, and the first
   ends bad. The second is held and forwarded, and counted as passed.
#. ``frer_held_first_good``. The same with the first copy good. The second
   is dropped when the first ends, and counted as discarded.
#. ``frer_take_any_corrupt``. Just after a recovery reset, a bad frame with
   a corrupted number is taken and ends bad. The next good frames pass.
#. ``frer_end_before_decision``. The first copy of a number ends bad before
   its result is decided, the other path's copies arrive later. The bad copy
   never reaches recovery, and a later number already taken makes a good
   copy more than ``H`` behind rogue; with a longer history it passes.
#. ``frer_held_forced``. The held frame's context receives its next frame
   before the verdict. The held frame is sent first and dropped.
#. ``frer_sweep_race``. The reset timer of a stream expires in the cycle in
   which a frame of the stream is decided, for every order of the two in the
   pipeline. No frame passes twice and the reset is counted once.

Stream checks
-------------

Every frame of the FRER and shaping tests carries the EtherType ``0x88B5``
followed by ``0xC81B`` and a 16-bit marker. The testbench writes the marked
frames it expects on each port, in order, with their R-TAG numbers, and
``check_tsn.py`` decodes the captures with tshark and compares them. A frame
is charged its bytes as it leaves plus 20. The burst check takes every pair
of starts of the shaped stream's frames and requires the bytes charged to
the frames between them to exceed what the idle slope earns in that time by
no more than hiCredit plus 40 cycles of idle slope, which covers start-word
timing. At the top level the rate is measured with 64-byte frames only, and
the run stops with an error once it has taken a quarter more time than the
idle slope needs.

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
