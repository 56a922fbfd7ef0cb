Olite-TSN interface specification
=================================

Olite-TSN is a nine-port Ethernet switch on one clock (``clk``, 533 MHz).
Ports 0 to 7 are line ports with a 64-bit XGMII-style word each way. Port 8
is the host port, an AXI4-Stream pair. Registers are reached through a 32-bit
AXI4-Lite slave, and one level interrupt (``irq``) reports events. This
document gives what is seen at the ports and registers, which is what the
testbench checks. The internal structure is in the design description.

Top-level ports
---------------

Vectors of the line ports are packed, port ``p`` in bits ``[W*p+W-1:W*p]``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - core clock, 533 MHz
   * - ``rst``
     - in
     - 1
     - reset, active high, synchronized inside the block
   * - ``s_rx_data``
     - in
     - 8x64
     - receive word, lane 0 in bits 7:0 is first on the wire
   * - ``s_rx_ctrl``
     - in
     - 8x8
     - receive control bit per lane
   * - ``s_rx_valid``
     - in
     - 8
     - receive word strobe from the PCS, one per word time
   * - ``link_up``
     - in
     - 8
     - link status from the PCS
   * - ``m_tx_data``
     - out
     - 8x64
     - transmit word
   * - ``m_tx_ctrl``
     - out
     - 8x8
     - transmit control bit per lane
   * - ``m_tx_valid``
     - out
     - 8
     - transmit word present, high from the first cycle after reset
   * - ``m_tx_ready``
     - in
     - 8
     - transmit strobe from the PCS, one per word time
   * - ``s_axis_tdata``
     - in
     - 64
     - host frame into the switch, first byte in bits 7:0
   * - ``s_axis_tkeep``
     - in
     - 8
     - byte enables, contiguous from bit 0, all ones except on the last beat
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of the frame
   * - ``s_axis_tuser``
     - in
     - 9
     - directed egress bitmap, sampled on the first beat, zero for a switched
       frame
   * - ``s_axis_tvalid``
     - in
     - 1
     - beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - beat accepted
   * - ``m_axis_tdata``
     - out
     - 64
     - frame to the host
   * - ``m_axis_tkeep``
     - out
     - 8
     - byte enables, contiguous from bit 0
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of the frame
   * - ``m_axis_tuser``
     - out
     - 4
     - ingress port of the frame, valid on every beat
   * - ``m_axis_tvalid``
     - out
     - 1
     - beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - beat accepted
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data, ``awprot`` and
       ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - interrupt, active high level

Clock and reset
---------------

There is one clock and one reset domain. ``rst`` passes through a two-stage
synchronizer. When ``rst`` is first sampled high at rising edge ``n``, the
block takes its reset at edge ``n + 2`` and every later edge while it lasts.
When ``rst`` is first sampled low at edge ``k``, edge ``k + 1`` is the last
at which the block takes its reset and edge ``k + 2`` the first at which it
acts on its inputs, so the cycle that ends at edge ``k + 2`` is the first
cycle after reset. ``rst`` must be held for at least four cycles.

From edge ``n + 2`` until the first cycle after reset, every output is at
its reset value: ``m_tx_valid``,
``s_axis_tready``, ``m_axis_tvalid``, ``irq`` and every AXI4-Lite ready and
valid are low. After reset the block initializes its free lists and tables,
which takes 4,200 cycles at most, and then sets ``STATUS.ready``.

* AXI4-Lite is served from the first cycle after reset. An access in that
  cycle completes normally, and every register reads its reset value.
* ``m_tx_valid`` is high from the first cycle after reset, and every line
  port sends idle until a frame is queued.
* ``s_axis_tready`` is low until ``STATUS.ready`` is set.
* Receive words on a line port are discarded until ``STATUS.ready`` is set.
  A frame whose start arrived before ``ready`` is discarded whole, up to its
  terminate, and counted in ``RX_DROP``.
* Every counter, table and queue is empty after reset, and every register
  takes its reset value.

Line ports
----------

The receive word follows the XGMII 10 Gb/s convention with 64-bit words.
Lane ``i`` holds bits ``[8i+7:8i]`` with control bit ``i``. A frame starts
with the start character (``0xFB``, control) in lane 0 or lane 4, followed by
six preamble bytes (``0x55``) and the SMD. The express SMD is ``0xD5``. The
frame, from destination address to FCS, follows, and it ends with the
terminate character (``0xFD``, control) in the lane after its last byte.
Idle is ``0x07`` with control set, and ``0xFE`` with control set is the error
character. The PCS asserts ``s_rx_valid`` once per word time of the port's
rate (one cycle in 3.41 at 10 Gb/s and in 34.1 at 1 Gb/s), and the block
takes the word in that cycle. Words without ``s_rx_valid`` are ignored.

The transmit side presents its word on ``m_tx_data`` and ``m_tx_ctrl`` with
``m_tx_valid`` high, and moves to the next word in each cycle in which
``m_tx_ready`` is high. The PCS takes the word only in those cycles, and
the word may change between them (an idle word not yet taken can become a
start word). The start character is placed in lane 0 or lane 4. The gap
between frames, counting the terminate, is kept by the deficit idle count:
it is never below nine bytes and averages twelve, so back-to-back frames
leave at the full line rate. With the deficit ``D`` zero after reset, the
next start goes in the first lane 0 or 4 whose gap is at least ``9 + D``
bytes, and ``D`` then becomes ``max(0, D + 12 - gap)``. A lane 4 start word
holds ``FB 55 55 55`` in lanes 4 to 7, and the next word holds
``55 55 55 D5`` in lanes 0 to 3. A frame that cannot be completed
(underrun, link down) ends with the error character in place of the
terminate, after any bytes already due, and is followed by idle.

A frame is discarded whole and counted in ``RX_DROP`` when its start
arrives while the port's ``rx_en`` is clear, before ``STATUS.ready``, while
fewer than 32 cells are free, or while three earlier frames of the port
still wait for classification. The last happens only while queue
management holds classification back, and never because of runts.

A received frame is sent on to the buffer and classification at its header
word, the receive word that holds frame byte 13, or byte 15 when bytes 12
and 13 are ``0x8100``. It is sent in the cycle of that word, or in the first
later cycle that is at least 18 cycles after the cycle in which the port
last sent a frame on, and only if the frame has not ended by then. A
terminate or a new start in a word received up to and including that
cycle ends it, and so does the link going down. A frame that ends first is only counted, in
``RX_RUNT`` or ``RX_CODE_ERR``, and never appears at an egress port. Only
runts can end first. A runt that was sent on may start on an egress port in
cut-through mode, and it then ends there with an inverted FCS. A good frame
is never refused or lost because runts came before it.

The rate of each line port is set in ``PORT_CTRL.rate``. It is used for the
cut-through decision (see Forwarding) and is expected to match the PCS
strobe rate.

When ``link_up`` is low, the receive side ends an open frame as bad, and the
transmit side ends a frame in progress with the error character, discards
the rest of it, and then sends idle. Frames are not forwarded to a port whose
link is down. Frames already queued for it stay queued until the link comes
back.

Frame handling
--------------

A frame is the bytes from the destination address to the FCS. Its length is
counted over those bytes.

* A frame is good when its FCS is correct, its length is 64 bytes or more and
  no more than ``PORT_MAX_LEN``, and no error character was received in it.
* A frame shorter than 64 bytes is a runt. A frame longer than
  ``PORT_MAX_LEN`` is oversize and is truncated at that length. A frame that
  contains an error character is a code error. The FCS check counts only
  frames that are neither runts nor code errors.
* Each received frame is counted once, in the first of ``RX_DROP``,
  ``RX_CODE_ERR``, ``RX_RUNT``, ``RX_OVERSIZE``, ``RX_FCS_ERR`` and
  ``RX_FRAMES`` that applies. A preemptable frame that a reassembly error
  ends is counted in ``MM_ASSY_ERR`` instead. A frame open when the link
  goes down, or cut short by a new start character, is a code error. An
  mPacket whose preamble or SMD is unknown is counted as described under MAC
  merge.
* Only good frames are forwarded. When a frame turns out bad after its
  cut-through copies were queued, each copy already taken from its egress
  queue is sent and ends with an inverted FCS (stomped), even if none of it
  has left yet. A copy still in its queue when the frame ends is dropped
  without being sent.
* Every frame leaves with a recomputed FCS. The frame bytes leave unchanged,
  except for R-TAG editing.
* A VLAN tag is recognized by TPID ``0x8100``. An untagged frame takes the
  port's ``PORT_VLAN.pvid`` as its VID and ``PORT_VLAN.pcp`` as its priority.
  Frames leave with the tagging they arrived with.

R-TAG editing
~~~~~~~~~~~~~

The R-TAG is six bytes: the EtherType ``0xF1C1``, two reserved bytes and
the 16-bit sequence number, most significant byte first. Its place is frame
byte 16 in a frame with a VLAN tag and byte 12 in an untagged frame. A frame
carries an R-TAG when the two bytes at its place are ``0xF1C1``.

A copy of a stream's frame leaving on a line port is edited as follows.

.. list-table::
   :header-rows: 1

   * - egress port
     - frame without an R-TAG
     - frame with an R-TAG
   * - in ``ST_CFG0.rm_ports``
     - unchanged
     - R-TAG taken out, six bytes shorter
   * - not in ``rm_ports``, stream with ``ST_CFG0.gen`` set
     - R-TAG inserted at its place, with zero reserved bytes and the
       frame's generated number, six bytes longer
     - sequence number replaced by the generated number, length unchanged

Every other copy, and every copy to port 8, leaves as it was received. A
frame that ends inside the place of its R-TAG has only the bytes it holds
taken out or replaced. A frame shorter than 60 bytes without FCS after
editing is padded with zeros to 60, as host frames are. The FCS, and the
fragments and mCRCs of a preemptable frame, cover the edited bytes.

Forwarding
----------

The egress bitmap of a frame received on port ``i`` is decided in this order:

1. A host frame with a nonzero directed bitmap goes to that bitmap.
2. A frame whose destination address and VID hit a valid stream table entry
   goes to the entry's egress bitmap, with the entry's class.
3. A unicast destination address found in the FDB with the frame's VID goes
   to the entry's port.
4. Any other frame (unknown unicast, broadcast, multicast that is not in the
   stream table) is flooded to ``PORT_FLOOD`` of port ``i``.

Port ``i`` itself, ports whose ``PORT_CTRL.tx_en`` is clear and line ports
whose link is down are always removed from the bitmap. The class of a frame
that is not a stream is ``PCP_MAP`` of port ``i`` at the frame's priority.

A copy is cut through, and can start on its egress port while its frame is
still arriving, when ``PORT_CTRL.ct_en`` is set on both its ingress and its
egress port, neither is the host port, the egress rate is no higher than the
ingress rate and the frame arrived express, unless MAC merge makes it
preemptable (see MAC merge). Every other copy is stored and forwarded. A
copy of an express frame that starts on its ingress port less than 340
cycles after the end of a preemptable frame of that port may also be stored
and forwarded, on an egress port to which that preemptable frame goes in the
same queue and where that preemptable frame has not started when the express
frame's header word is received, so that the two keep their arrival order
there. An express frame of this kind that ends bad leaves that port stomped
or not at all, and either is correct.

Learning writes {SA, VID} to port ``i`` after a good frame ends, when
``PORT_CTRL.learn_en`` of port ``i`` is set and the SA is unicast. A learn
of an address already present refreshes it and moves it to port ``i``
unless the entry is static. A learn into a full bucket is counted in
``LEARN_FAIL``. The new entry is used by frames whose header is classified
after the learn is written, which is at least 16 cycles after the frame
ends. A host FDB command and a learn to the same bucket in adjacent cycles
both take effect, in arrival order.

Aging runs when ``AGE_PERIOD`` is nonzero. Each dynamic entry has a hit bit,
set when written or refreshed and when the entry forwards a frame. Every
``AGE_PERIOD`` times 1,024 cycles a sweep removes dynamic entries whose hit
bit is clear and clears the hit bit of the others, so an unused entry is
removed after one to two periods. Static entries never age.

Every copy of a frame leaves each egress port of its bitmap exactly once,
apart from copies refused by admission (counted in ``ADM_DROP`` of the
egress port) and bad frames. Frames from one ingress port to one egress port
in one queue (class queue or stream queue, see Credit-based shaping) leave
in arrival order. Frames arrive in the order in which their last bytes are
received, so an express frame that preempts a preemptable frame of its port
arrives first. Between classes strict priority holds, class 7 first.
Among queues of one class the least recently served goes first.

Admission
---------

Each copy is admitted when the frame's header is classified. A copy is
refused when the egress port has no free descriptor, when the buffer has no
free cell, or when the port's link went down after the frame was
classified. A best-effort copy is also refused when fewer than
``ADM_CELL_RESERVE`` cells are free, when the egress port has fewer than
``ADM_DESC_RESERVE`` free descriptors, or when the port's cells in use are
``PORT_BE_LIMIT`` or more. A copy is best-effort unless its frame hit the
stream table. Every refused copy is counted in ``ADM_DROP`` of its egress
port. A frame whose every copy is refused is dropped, and it is not counted in
``RX_DROP``. An admitted frame
that runs out of cells is truncated and ends bad.

A frame takes one 64-byte cell for every 64 bytes of its length without FCS,
rounded up. The cells in use of a port are the cells of its admitted copies
that it has not yet sent or discarded. A copy's first cell counts from its
admission, so each admitted copy is seen by the decision on the next one,
and every further cell counts from the write that takes it. A further cell
taken before its copy was admitted, which happens only when a frame's second
cell is needed before its header has been decided, counts a few cycles after
the admission. The free cells are those that no frame has taken yet, so the
cells that an admitted frame has still to take count as free.

Each egress port holds up to 2,008 copies in its queues, besides the copies
already taken from them for transmission (see ``PORT_CMD``). Its descriptor
store has 2,048 entries, and 40 of them are kept as the empty tails of its
queues.

Host stream port
----------------

The host sends frames without FCS on ``s_axis``. The block appends no FCS
on entry, and each frame is forwarded as if it had arrived good, with the
FCS computed at egress. ``s_axis_tready`` paces the host at the 10 Gb/s
word rate, accepting at most 10 beats in 34 cycles, and after the last beat
of a frame it waits as long as 2.5 more beats would take, which stands for
the preamble and gap of a line port. A host frame whose
header is incomplete (fewer than 14 bytes, or fewer than 16 when bytes 12
and 13 are ``0x8100``) is dropped and counted as a runt, and a frame longer than
``PORT_MAX_LEN`` minus four is truncated and dropped as oversize. A frame
of fewer than 60 bytes is padded with zeros at egress on the line ports.

Frames switched to port 8 leave on ``m_axis`` without FCS, with
``m_axis_tuser`` set to the ingress port. ``m_axis`` is stalled by
``m_axis_tready`` without loss, and frames for the host wait in its queues
meanwhile. Only good frames reach the host.

Frame replication and elimination
---------------------------------

A frame that hits a stream table entry belongs to that stream (handle 0 to
255, the entry's index). ``ST_CFG0`` and ``ST_CFG1`` of the entry select the
IEEE 802.1CB functions applied to it.

Sequence generation (``ST_CFG0.gen``) gives each frame of the stream the
next value of a 16-bit counter, in the order in which the frames'
headers are classified. The counter of every stream is 0 after reset and
wraps. The number is carried to every egress port of the frame in an R-TAG,
as described under R-TAG editing.

Sequence recovery (``ST_CFG0.rcv``) passes the first copy of each sequence
number and discards the others, by the vector recovery algorithm of IEEE
802.1CB-2017, 7.4.3.4, with a history length ``H`` of ``ST_CFG1.hist_m1``
plus one (1 to 32). With ``n`` the frame's sequence number and
``d = n - recov_seq`` taken modulo 2^16 as a signed number:

.. list-table::
   :header-rows: 1

   * - case
     - frame
     - recovery state
     - counted in
   * - first frame after reset, commit or recovery reset
     - passed
     - ``recov_seq = n``, history holds ``n`` only
     - passed
   * - ``d`` from 1 to ``H-1``
     - passed
     - window moves up by ``d``, ``n`` marked
     - passed, out-of-order when ``d`` is not 1, lost for every unmarked
       number that leaves the window
   * - ``d`` from ``1-H`` to 0, ``n`` not marked
     - passed
     - ``n`` marked
     - passed, out-of-order
   * - ``d`` from ``1-H`` to 0, ``n`` marked
     - discarded
     - none
     - discarded
   * - ``d`` of ``H`` or more, or of ``-H`` or less
     - discarded
     - none
     - rogue
   * - no R-TAG
     - discarded
     - none
     - tagless

With ``H`` of 1 every number other than ``recov_seq`` is rogue.

The decision is made when the frame's header is classified, so a passed
copy can be cut through. A copy is decided only if it has not ended bad by
then, and a copy that ended bad or short first is dropped without a
decision or a count. When a passed copy later ends bad, the decision is
corrected:

* A duplicate of the same number that arrived while the passed copy was
  still being received was held. It is forwarded in place of the bad copy
  and counted as passed. If the passed copy ends good, the held duplicate
  is discarded and counted. A held duplicate is also discarded when the
  next frame of its own ingress port is decided before the passed copy
  ends, and a third copy of one number that overlaps the other two is
  discarded.
* Without a held duplicate, ``n`` is unmarked if it is still in the window,
  so that a later good copy passes. If the bad copy was the first frame
  after a reset and no other frame of the stream passed since, the stream
  returns to the state after a reset. Counters are never decremented.

``ST_CFG1.reset_time`` sets the recovery reset timer in ticks of 8,192
cycles, 0 turning it off. A stream whose last passed frame is at least that
many ticks old returns to the state after a reset, which is counted in the
resets counter. A stream already in that state, with no frame passed since,
is not reset again. The check visits every stream once in 4,096 cycles, so a
stream resets between ``reset_time`` and ``reset_time`` plus one tick and
4,096 cycles after its last passed frame. A commit of the entry also
returns the stream to that state, without a count. After reset the
recovery state and the counters of every stream are zero.

The history length must exceed the largest skew, in frames, between the
paths of a stream. A path that lags by ``H`` frames or more finds its
frames outside the window and counted as rogue.

Credit-based shaping
--------------------

Each egress port has 8 class queues and 32 stream queues. A frame of a
stream table entry with ``ST_CFG0.sq_valid`` set is queued on stream queue
``ST_CFG0.sq`` of each of its egress ports, in the class of the entry. Every
other frame goes to the class queue of its class. Stream queues take part
in strict priority by their class, and in the least-recently-served order
among the queues of that class, exactly as class queues do. All frames of a
stream queue leave in order.

Each stream queue has a credit-based shaper, configured through the shaper
registers. While ``CBS_CTRL.en`` is clear the queue is not shaped and its
credit stays zero. The credit is a signed 32-bit number in units of
1/65,536 byte. ``CBS_SLOPE`` is the idle slope in the same units per cycle,
so a slope ``s`` stands for ``s * 533e6 * 8 / 65536`` bit/s.

A queue is backlogged in a cycle when it holds a frame, or when a frame
taken from it for transmission has not been sent in full yet. The shaper
is stalled while the port's link is down or while the queue's frame is
held by preemption (preempted, and not yet continued). In each cycle:

#. Unless stalled, the credit of a backlogged queue rises by the slope. A
   queue that is not backlogged has positive credit set to zero, and
   negative credit rises by the slope, at most to zero.
#. Each byte sent from the queue's frame takes 65,536 off the credit. The
   bytes are the frame from destination address to FCS as it leaves (after
   R-TAG editing and padding), and 20 more for each frame, charged when its
   last byte leaves, for preamble, SMD and gap. The mCRC and the extra
   preamble of a continuation are not charged. On port 8 the bytes on
   ``m_axis`` count, with the same 20 for each frame.
#. The result is held between ``CBS_LO`` and ``CBS_HI``.

A port takes the next frame of a channel while the current one is still
being sent, so selection looks ahead to the credit that the queue will have
once its frames already taken are charged. Each shaped queue has a charge
due, in bytes. When a stored copy is taken from the queue, its due grows by

``max(L + e, 60) + 24``

where ``L`` is the stored length of the frame without FCS, ``e`` is 6 when
the stream has ``ST_CFG0.gen`` set and the port is not in
``ST_CFG0.rm_ports`` and 0 otherwise, 60 is the padded minimum and 24 is the
FCS and the per-frame 20. Every byte charged to the queue takes one off the
due, which never goes below zero. The due can exceed the bytes that the frame
is charged (an R-TAG already present, a removal, port 8, a frame ended
early). That rest is kept until every frame taken from the queue has been
sent in full or drained, and it is then dropped.

A shaped queue is eligible when its credit is at least 65,536 times its
due, and no cut-through copy taken from it is still outstanding. The length
of a cut-through copy is not known when it is taken, so its queue waits for
that copy to be charged in full, as it is sent. A shaped queue that holds a
frame and has credit of zero or more, but is not eligible, is waiting. A
waiting queue is not selected, but while it waits no queue of a lower class
is selected on its channel. Queues of its own class and of higher classes
are selected as usual. A shaped frame therefore goes as soon as the charges
of the frames before it allow, and a best-effort frame of a lower class
cannot slip in ahead of it. The selection of a cycle uses the credit and
the due of two cycles before. Charges in between lower both by the same
amount.

A frame that ended bad is drained without being sent and is not charged,
and it adds nothing to the due. A frame ended early by the link going down
or by an abort is charged for the bytes sent. The long-run rate of a
backlogged shaped stream, in bytes charged, is its idle slope, as long as
the port can send that rate, and its bursts are bounded by ``CBS_HI``.

Registers
---------

Registers are 32 bits wide. Reads of unused addresses return zero and writes
to them are ignored. Both return ``OKAY``. Write strobes are honored per
byte. Frame and event counters are 32 bits, count up from zero and wrap
from 0xFFFFFFFF to 0. Byte counters are 64 bits and are read as two
registers. A read of the low half also copies the high half of the same
count into a latch, and reads of the high half return that latch until the
next read of the low half, so a low read followed by a high read gives one
consistent value. No counter is cleared by a read or a write.

The block serves one write and one read at a time, and a read and a write
can proceed together. When the later of the AW and W handshakes of a write
is in cycle ``h``, ``s_axil_bvalid`` rises in cycle ``h+2``, and the write
is applied at the clock edge between cycles ``h+1`` and ``h+2``, to the
state of cycle ``h+1``. From the first cycle in which ``s_axil_bvalid`` is
high the register reads its new value and the units work with it. ``s_axil_rvalid`` rises four
cycles after the AR handshake. A register other than a counter returns its
value in the cycle after the AR handshake, so it shows a write whose
``s_axil_bvalid`` rose in that cycle or earlier. A counter returns every
event that its unit reported to ``ol_csr`` before the cycle of the AR
handshake. An event reported in that cycle or later is counted after the
read and seen by the next read, so no increment is lost.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4F4C0100
     - block identifier and version
   * - 0x0004
     - ``STATUS``
     - RO
     - 0
     - [0] ready
   * - 0x0008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] link change on any line port, [1] learn failure, [2] change of
       ``MM_STATUS`` on any line port, [3] transmit underrun on any line
       port, [4] rogue frame or recovery reset on any stream, [5] copy of a
       stream frame refused admission on any port
   * - 0x000C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enable per ``IRQ_STATUS`` bit
   * - 0x0010
     - ``AGE_PERIOD``
     - RW
     - 0
     - [15:0] aging period in units of 1,024 cycles, 0 disables aging
   * - 0x0014
     - ``ADM_CELL_RESERVE``
     - RW
     - 512
     - [12:0] free cells kept for stream traffic
   * - 0x0018
     - ``ADM_DESC_RESERVE``
     - RW
     - 64
     - [10:0] free descriptors per port kept for stream traffic
   * - 0x001C
     - ``LEARN_FAIL``
     - RO
     - 0
     - learns lost to a full bucket or a full learn queue, each counted
       once, also when several are lost in one cycle
   * - 0x0020
     - ``FREE_CELLS``
     - RO
     - 4096 once ready
     - [12:0] free cells in the buffer

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero, in the same
cycle as the register bits. A cause sets its bit at a clock edge, and the
bit reads 1 from the cycle after that edge. The table gives that first
cycle for an event seen at the ports in cycle ``t``, with the block otherwise
idle. A write-one-to-clear is applied at the edge at which its
``s_axil_bvalid`` rises. A bit whose cause sets it at that same edge stays
set, so it reads 1 in the first cycle of ``s_axil_bvalid``. A bit set at an
earlier edge is cleared, and a cause at a later edge sets it again.

.. list-table::
   :header-rows: 1

   * - bit
     - event in cycle ``t``
     - bit reads 1 from
   * - 0
     - ``link_up`` of a line port differs from its value in cycle ``t-1``
     - ``t+1``
   * - 1
     - word with the terminate character of a frame whose learn is lost
     - ``t+12``, later while learns wait in the learn queue
   * - 2
     - word with the terminate character of a respond mPacket that ends a
       verify exchange as succeeded
     - ``t+8``
   * - 2
     - any other change of ``MM_STATUS`` bits 3:0 (verify timeout, link,
       ``MM_CTRL`` change), with ``t`` the first cycle of the new value
     - ``t+1``
   * - 3
     - ``m_tx_data`` word with the error character of an underrun
     - ``t+2``
   * - 4
     - header word (see Line ports) of a rogue frame, untagged with its
       R-TAG after the source address
     - ``t+13``, later while other headers wait for classification
   * - 4
     - recovery reset by the timer
     - the cycle after the reset, with no port event
   * - 5
     - header word of a frame whose stream copy is refused admission
     - ``t+15``, later while other headers wait for classification

FDB access
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0040
     - ``FDB_MAC_LO``
     - RW
     - 0
     - MAC address bits 31:0
   * - 0x0044
     - ``FDB_MAC_HI``
     - RW
     - 0
     - [15:0] MAC address bits 47:32, [27:16] VID
   * - 0x0048
     - ``FDB_DATA``
     - RW
     - 0
     - [3:0] port, [8] static, [9] valid (set by a lookup)
   * - 0x004C
     - ``FDB_CMD``
     - RW
     - 0
     - write: [1:0] command (1 insert, 2 delete, 3 lookup); read: [31] busy,
       [1:0] result of the last command (0 done, 1 not found, 2 bucket full)

MAC bits 47:40 are the first byte of the address on the wire. A write of a
nonzero command starts it with the address, VID, port and static bit staged
in the cycle before its ``s_axil_bvalid`` rises, and ``busy`` stays set
until it is done. A command write applied while ``busy`` is set is ignored,
also in the cycle in which the previous command completes. An insert of an
address that is present overwrites its port and static bit. A lookup returns
the entry's port, static bit and valid bit in ``FDB_DATA``. A lookup that
finds no entry clears valid, and port and static then have no meaning. A
host write to ``FDB_DATA`` applied in the cycle in which a lookup completes
keeps the host's value.

An insert or delete writes its bucket in the cycle in which it completes.
Frames whose header is classified after that cycle use the new entry, and
earlier ones the old entry. Host commands and learns share one write engine
and are applied in the order in which they reach it, a host command first
when both arrive in the same cycle. So a learn that reaches the engine
after a delete of its address adds the address again, and a learn that
reaches it after an insert of a dynamic entry moves the entry to the
learning port. A static entry is never changed by a learn.

Stream table access
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0080
     - ``ST_INDEX``
     - RW
     - 0
     - [7:0] entry index
   * - 0x0084
     - ``ST_DA_LO``
     - RW
     - 0
     - destination address bits 31:0
   * - 0x0088
     - ``ST_DA_HI``
     - RW
     - 0
     - [15:0] destination address bits 47:32, [27:16] VID, [31] valid
   * - 0x008C
     - ``ST_CFG0``
     - RW
     - 0
     - [8:0] ``bitmap``, egress ports, [11:9] ``class``, [12]
       ``sq_valid``, [17:13] ``sq``, stream queue, [18] ``gen``, sequence
       generation, [19] ``rcv``, sequence recovery, [28:20] ``rm_ports``,
       R-TAG removal ports
   * - 0x0090
     - ``ST_CFG1``
     - RW
     - 0
     - [4:0] ``hist_m1``, recovery history length minus one (1 to 31 for
       the IEEE 802.1CB lengths of 2 to 32, and 0 for a length of 1),
       [31:16] ``reset_time``, recovery reset time in ticks of 8,192
       cycles, 0 off
   * - 0x0094
     - ``ST_CMD``
     - RW
     - 0
     - write: [0] commit the staged entry at ``ST_INDEX``, [1] read the
       entry at ``ST_INDEX`` into the staging registers; read: [31] busy

A write of ``ST_CMD`` with both bits set runs the commit only. A command
write applied while ``busy`` is set is ignored, also in the cycle in which
the previous command completes. A read of an entry that was never committed
since reset returns zero. A host write to a staging register applied in the
cycle in which a read answer arrives keeps the host's value, and the other
staging registers take the answer.

A commit replaces the whole entry in one cycle. Frames whose header is
classified before that cycle use the old entry and later ones the new entry,
for the key, the egress bitmap, ``class``, ``sq_valid``, ``sq``, ``gen``,
``rcv`` and ``rm_ports``. A frame keeps the class and stream queue it was
classified with until it leaves, so copies already queued stay in their
queues. The recovery fields (``rcv``, ``hist_m1`` and ``reset_time``) also
go to the stream's recovery state, which the commit resets as a recovery
reset does, without counting it in ``FRER_RESETS``. Every frame of the
stream classified after the commit is decided after that update. A frame of
the stream classified before the commit and not yet decided may be decided
before or after it, in either order, so software commits a recovery stream
while none of its frames are in flight when it needs one outcome.

Stream recovery counters
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0A00
     - ``FRER_INDEX``
     - RW
     - 0
     - [7:0] stream handle
   * - 0x0A04
     - ``FRER_CMD``
     - RW
     - 0
     - write: [0] copy the counters of stream ``FRER_INDEX`` into the
       registers below; read: [31] busy
   * - 0x0A08
     - ``FRER_PASSED``
     - RO
     - 0
     - frames passed
   * - 0x0A0C
     - ``FRER_DISCARDED``
     - RO
     - 0
     - duplicates discarded
   * - 0x0A10
     - ``FRER_OOO``
     - RO
     - 0
     - frames passed out of order
   * - 0x0A14
     - ``FRER_ROGUE``
     - RO
     - 0
     - frames discarded as rogue
   * - 0x0A18
     - ``FRER_LOST``
     - RO
     - 0
     - sequence numbers that left the window without a frame
   * - 0x0A1C
     - ``FRER_TAGLESS``
     - RO
     - 0
     - frames without an R-TAG
   * - 0x0A20
     - ``FRER_RESETS``
     - RO
     - 0
     - recovery resets by the timer

The seven counters of each stream are 32 bits and wrap. A copy takes the
counters as they stand in one cycle while ``busy`` is set, and the
registers keep those values until the next copy. Events of that cycle and
later are counted in the stream and seen by the next copy. A write of
``FRER_CMD`` applied while ``busy`` is set is ignored, also in the cycle in
which the previous copy completes.

Shaper registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0C00
     - ``CBS_INDEX``
     - RW
     - 0
     - [4:0] stream queue, [11:8] egress port
   * - 0x0C04
     - ``CBS_SLOPE``
     - RW
     - 0
     - idle slope in 1/65,536 byte per cycle, unsigned
   * - 0x0C08
     - ``CBS_HI``
     - RW
     - 0
     - hiCredit in 1/65,536 byte, signed
   * - 0x0C0C
     - ``CBS_LO``
     - RW
     - 0
     - loCredit in 1/65,536 byte, signed
   * - 0x0C10
     - ``CBS_CTRL``
     - RW
     - 0
     - [0] en
   * - 0x0C14
     - ``CBS_CMD``
     - RW
     - 0
     - write: [0] commit the staged ``CBS_SLOPE``, ``CBS_HI``, ``CBS_LO``
       and ``CBS_CTRL`` to the shaper at ``CBS_INDEX``, [1] read that
       shaper's parameters into the staging registers and its credit into
       ``CBS_CREDIT``; read: [31] busy
   * - 0x0C18
     - ``CBS_CREDIT``
     - RO
     - 0
     - credit of the shaper last read, signed

The staging registers change only by host writes and by the read command.
A commit replaces all four parameters of one shaper in one cycle, and the
credit is held into the new range by the update of the next cycle. A commit
that clears ``en`` sets the credit to zero. A write of ``CBS_CMD`` with both
bits set runs the commit only, and a write while ``busy`` is set is
ignored. ``CBS_HI`` must not be negative and ``CBS_LO`` must not be
positive. A command for a port number above 8 changes nothing, and its
read returns zero. A host write to a staging register in the cycle in
which a read answer arrives keeps the host's value.

Port registers
~~~~~~~~~~~~~~

Port ``p`` (0 to 8) has its registers at ``0x0100 + 0x40*p``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``PORT_CTRL``
     - RW
     - 0x2F
     - [0] rx_en, [1] tx_en, [3:2] rate (0 1 Gb/s, 1 2.5 Gb/s, 2 5 Gb/s,
       3 10 Gb/s), [4] ct_en, [5] learn_en
   * - 0x04
     - ``PORT_VLAN``
     - RW
     - 0x001
     - [11:0] pvid, [14:12] pcp for untagged frames
   * - 0x08
     - ``PCP_MAP``
     - RW
     - 0xFAC688
     - class of priority ``i`` in bits [3i+2:3i]
   * - 0x0C
     - ``PORT_FLOOD``
     - RW
     - 0x1FF
     - [8:0] flood bitmap
   * - 0x10
     - ``PORT_MAX_LEN``
     - RW
     - 1522
     - [13:0] largest good frame in bytes
   * - 0x14
     - ``PORT_BE_LIMIT``
     - RW
     - 1024
     - [12:0] cells in use of this egress port at which best-effort copies
       are refused
   * - 0x18
     - ``PORT_STATUS``
     - RO
     - link
     - [0] link up, the live ``link_up`` input (always 1 on port 8)
   * - 0x1C
     - ``PORT_CMD``
     - RW
     - 0
     - write: [0] flush the port's queues; read: [0] flush running
   * - 0x20
     - ``RX_FRAMES``
     - RO
     - 0
     - good frames received
   * - 0x24
     - ``RX_FCS_ERR``
     - RO
     - 0
     - frames with a bad FCS
   * - 0x28
     - ``RX_RUNT``
     - RO
     - 0
     - runts
   * - 0x2C
     - ``RX_OVERSIZE``
     - RO
     - 0
     - oversize frames
   * - 0x30
     - ``RX_CODE_ERR``
     - RO
     - 0
     - frames with an error character or a bad control sequence
   * - 0x34
     - ``RX_DROP``
     - RO
     - 0
     - frames discarded at receive (port disabled, block not ready, buffer
       full)
   * - 0x38
     - ``TX_FRAMES``
     - RO
     - 0
     - frames sent complete and good
   * - 0x3C
     - ``ADM_DROP``
     - RO
     - 0
     - copies refused admission to this egress port

A change of ``PORT_CTRL`` takes effect between frames. A frame under way on
a port whose ``rx_en`` is cleared is completed, and later frames are
counted in ``RX_DROP``. While ``tx_en`` of a line port is clear, the port
completes the frame on the line and starts no other, and copies already
queued for it or taken from its queues wait until ``tx_en`` is set again.

A write of 1 to ``PORT_CMD`` bit 0 starts a flush of egress port ``p``, and
the bit reads 1 from the first cycle of the write's ``s_axil_bvalid`` until
the flush ends. While it runs, every copy queued on
the port, in any of its 40 queues, is taken from its queue in queue order
and discarded without being sent, whether the link is up or down, and is
counted in ``TX_FLUSHED``. A copy whose frame is still arriving is taken
when its frame has ended. Copies that the port took from its queues
before the flush started are not discarded: the frame on the line, a held
preemptable frame, and up to four more copies per channel that wait in the
port's read engine are sent as usual, after the link comes back if it is
down. The flush ends in the first cycle in which
every queue of the port is empty, and the bit reads 0 from the cycle after.
Copies admitted while it runs are discarded too, so software clears
``PORT_CTRL.tx_en`` first when the port must end up empty. A discarded copy
is not charged to its shaper. A write of 1 applied while a flush runs, also
in the cycle in which it ends, and a write of 0, change nothing.

Port statistics
~~~~~~~~~~~~~~~

Port ``p`` (0 to 8) has these counters at ``0x1000 + 0x40*p``. The byte
counts are frames from destination address to FCS: as received for
``RX_BYTES``, and as sent (after R-TAG editing and padding, once per
preemptable frame) for ``TX_BYTES``. On port 8 they are the bytes of the
AXI4-Stream frames, without FCS.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``RX_BYTES_LO``
     - RO
     - 0
     - bytes of the frames counted in ``RX_FRAMES``, bits 31:0
   * - 0x04
     - ``RX_BYTES_HI``
     - RO
     - 0
     - the same count, bits 63:32, as latched by the last read of
       ``RX_BYTES_LO``
   * - 0x08
     - ``TX_BYTES_LO``
     - RO
     - 0
     - bytes of the frames counted in ``TX_FRAMES``, bits 31:0
   * - 0x0C
     - ``TX_BYTES_HI``
     - RO
     - 0
     - the same count, bits 63:32, as latched by the last read of
       ``TX_BYTES_LO``
   * - 0x10
     - ``RX_DROP_DIS``
     - RO
     - 0
     - frames of ``RX_DROP`` that started while ``rx_en`` was clear or
       before ``STATUS.ready``
   * - 0x14
     - ``RX_DROP_FULL``
     - RO
     - 0
     - frames of ``RX_DROP`` that started while fewer than 32 cells were
       free
   * - 0x18
     - ``RX_DROP_BACKLOG``
     - RO
     - 0
     - frames of ``RX_DROP`` that started while three earlier frames of the
       port waited for classification
   * - 0x1C
     - ``ADM_DROP_LINK``
     - RO
     - 0
     - copies of ``ADM_DROP`` refused because the port's link went down
   * - 0x20
     - ``ADM_DROP_DESC``
     - RO
     - 0
     - copies of ``ADM_DROP`` refused for want of a free descriptor
   * - 0x24
     - ``ADM_DROP_CELL``
     - RO
     - 0
     - copies of ``ADM_DROP`` refused because the buffer had no free cell
   * - 0x28
     - ``ADM_DROP_LIMIT``
     - RO
     - 0
     - best-effort copies of ``ADM_DROP`` refused by the cell or
       descriptor reserve or by ``PORT_BE_LIMIT``
   * - 0x2C
     - ``TX_FLUSHED``
     - RO
     - 0
     - copies discarded by a flush

Every frame in ``RX_DROP`` is counted in exactly one of the three
``RX_DROP_*`` counters, and every copy in ``ADM_DROP`` in exactly one of the
four ``ADM_DROP_*`` counters. Where several causes hold at once, the first
in table order is counted. A total and its cause counter are raised by the
same event, in the same cycle. Offsets 0x30 to 0x3C read as zero. On port 8
a frame is dropped only while ``rx_en`` is clear (``RX_DROP_DIS``) or fewer
than 32 cells are free (``RX_DROP_FULL``), because ``s_axis_tready`` holds
the host back before ``STATUS.ready`` and while classification is behind.

Each byte counter has its own latch, written only by a read of its own low
half, and reads of other registers leave it unchanged. A read of a high half
before any read of its low half since reset returns zero. The latch holds
bits 63:32 of the same count whose bits 31:0 the low read returned, so the
two reads give one exact 64-bit count.

MAC merge
---------

Each line port has an IEEE 802.3br MAC merge sublayer on both sides. The
preamble byte before the SMD, the SMD codes, the frame count of SMD-S, the
fragment count of a continuation and the mCRC follow IEEE 802.3br clause 99.
An mPacket that is not the last of its frame ends with the mCRC, which is
the FCS computed over the fragment's bytes with its last two octets on the
wire inverted (the standard's XOR with ``0x0000FFFF`` on the CRC in its own
bit order). In terms of ``zlib.crc32`` of the fragment's bytes, sent least
significant octet first like an FCS, the mCRC is that value XOR
``0xFFFF0000``. The frame's own FCS ends the last fragment.

MAC merge is active on a port's transmit side when ``MM_CTRL.tx_en`` is set,
the link is up, and either ``MM_CTRL.verify_dis`` is set or the verify
exchange has succeeded. While it is inactive every frame leaves as an
express frame (SMD-E), whatever ``MM_PRE_MASK`` says. While it is active a
frame of class ``c`` leaves as a preemptable frame when bit ``c`` of
``MM_PRE_MASK`` is set, and as an express frame otherwise.

Verify starts when ``tx_en`` is set with ``verify_dis`` clear and the link
up, and restarts when any of the three changes. The port sends a verify
mPacket (SMD-V, 60 zero bytes and an mCRC) and waits ``verify_time`` units
of 512 cycles for a respond mPacket (SMD-R). After ``verify_limit`` verifies
without a respond the status becomes failed, MAC merge stays inactive and
all frames go express until verify restarts. A respond ends the exchange as
succeeded. The receive side answers every good verify mPacket with a respond
while ``MM_CTRL.rx_en`` is set.

A preemptable frame is split only at a legal point: the fragment sent so far
holds at least ``64 * (1 + add_frag_size) - 4`` bytes of the frame, its
mCRC excluded, and at least 64 bytes of the frame remain, its FCS included,
so the last fragment is at least a minimum-size mPacket. The bytes are those
of the frame as sent, after R-TAG insertion or removal. Bytes not yet received from a frame that is still arriving are not counted
as remaining. ``MM_CTRL.hold`` preempts the current preemptable frame at its
next legal point and starts no preemptable data while it is set.

The transmitter takes each preemption decision as it sends a word of eight
frame bytes, with the express frames and hold present at that time, so a
fragment ends at the first multiple of eight frame bytes at which an express
frame is waiting or hold is set and the rule above holds. Every fragment but
the last therefore holds at least ``64 * (1 + add_frag_size)`` frame bytes,
and the smallest frame that can be split has ``128 + 64 * add_frag_size``
bytes, its FCS included. At a free line it
starts, in this order, an express frame, a respond, a verify, the
continuation of a held frame and a new preemptable frame, the last two only
while hold is clear. The inter-frame gap and the deficit idle count apply
between all mPackets alike. The frame count of the first SMD-S after reset
is 0 and advances by one, modulo 4, with every SMD-S, and the fragment count
of the first continuation of a frame is 0. A frame that starts while MAC
merge is inactive is sent whole with SMD-E, even if MAC merge becomes active
during it. A preemptable frame counts once in ``TX_FRAMES``, at the end of
its last fragment, each continuation counts in ``MM_FRAG_TX``, and
``MM_HOLD`` counts each rise of hold while MAC merge is active. Hold has no
effect while MAC merge is inactive.

The verify timer starts when the verify mPacket starts. A respond counts
only while the port waits for one after a verify, and any other respond is
ignored. ``verify_limit`` counts the verifies sent, so a limit of 0 fails
after the first verify, as a limit of 1 does. Verify and respond mPackets
are sent only while the link is up and ``PORT_CTRL.tx_en`` is set.

When MAC merge leaves the active state, a preemptable frame on the line is
finished whole without further preemption. A frame that was preempted and
not resumed is discarded, nothing more is sent for it, and it is counted in
``MM_TX_DROP``. When the link goes down, the mPacket on the line ends with
the error character, and a preemptable frame that had started, on the line
or held, is counted in ``MM_TX_DROP``.

The receive side classifies each mPacket by its SMD: express (SMD-E), start
(SMD-S0 to S3), continuation (SMD-C0 to C3 with its fragment count), verify
(SMD-V) or respond (SMD-R). An mPacket whose preamble or SMD is none of
these is discarded whole and counted in ``MM_SMD_ERR``, whatever ``rx_en``
says, and leaves an open reassembly as it was. While ``rx_en`` is clear,
every start, continuation, verify and respond is discarded and counted in
``MM_RX_DROP``, and express frames pass as usual.

A port keeps at most one open reassembly, with the frame count of its
SMD-S and the fragment count that the next continuation must carry (0 after
the SMD-S, then one more modulo 4 per continuation). An mPacket that ends
with a good mCRC leaves its frame open for the next continuation. Any other
end is the frame's last: the frame is then checked like an express frame,
with the FCS over all its fragments, and counted once in ``RX_FRAMES``,
``RX_FCS_ERR``, ``RX_RUNT``, ``RX_OVERSIZE`` or ``RX_CODE_ERR``. A fragment
with a bad mCRC therefore ends its frame as an FCS error, and the frame's
later continuations find no open frame. These mPackets change the open
reassembly:

.. list-table::
   :header-rows: 1

   * - received
     - open reassembly
     - outcome
     - counted in
   * - SMD-S
     - none
     - new frame opens
     - 
   * - SMD-S
     - open
     - open frame ends bad, new frame opens
     - ``MM_ASSY_ERR``
   * - SMD-C
     - none
     - mPacket discarded
     - ``MM_SMD_ERR``
   * - SMD-C, other frame count
     - open
     - open frame ends bad, mPacket discarded
     - ``MM_ASSY_ERR`` and ``MM_SMD_ERR``
   * - SMD-C, same frame count, other fragment count
     - open
     - open frame ends bad, mPacket discarded
     - ``MM_ASSY_ERR``
   * - SMD-C, both counts as expected
     - open
     - data appended
     - ``MM_FRAG_RX``
   * - SMD-V
     - open
     - open frame ends bad
     - ``MM_ASSY_ERR``
   * - SMD-R
     - any
     - nothing changes
     - 

An open reassembly also ends bad, counted in ``MM_RX_DROP``, when the link
goes down or ``rx_en`` is cleared while the frame waits between fragments.
Clearing ``rx_en`` while a start or continuation is on the line ends that
frame bad there, counted once in ``MM_RX_DROP``, and discards the rest of
the mPacket. A link that goes down during a start or continuation ends the
frame as a code error, as for an express frame. A frame whose first
fragment ends before its header is sent on (see Line ports) leaves no trace
in the buffer. With a good mCRC it is counted in ``MM_ASSY_ERR`` and its
continuations find no open frame, and otherwise it is counted as an express
frame would be. ``MM_ASSY_OK`` counts the good frames that had at least one
continuation. The SMD-S frame count is not compared with the previous one.

A verify or respond is good when it holds 60 bytes and a good mCRC and no
error character. The contents of the 60 bytes are not checked. Each good
verify received while ``rx_en`` is set is answered by a respond, and each
good respond is passed to the port's verify state. Neither reaches the
buffer or classification.

A preemptable frame sends its header and tag records in its first fragment,
under the same rule as an express frame, with its own context. A first
fragment that ends before its R-TAG is complete sends the tag record at its
end, marked short. A preemptable frame longer than ``PORT_MAX_LEN`` is
counted as oversize when it ends and is never forwarded.

A copy that leaves on the preemptable channel of an active port is never
cut through.

The channel of a copy is chosen when the copy is taken from its queue for
transmission. It goes to the preemptable channel when MAC merge is active on
the port at that time and the bit of its class is set in ``MM_PRE_MASK``,
and to the express channel otherwise. Copies waiting in the queues when
MAC merge becomes active or inactive, or when ``MM_PRE_MASK`` changes, take
the channel of the new state. The cut-through decision is made earlier,
when the frame is classified: a copy is stored and forwarded when, at that
time, MAC merge is active on its egress port and its class is set in
``MM_PRE_MASK``. A cut-through copy whose class becomes preemptable while it
waits leaves on the express channel. Strict priority between classes and
the least-recently-served order within a class hold separately for each
channel, and when both channels can take a frame the express channel gets
its frame first.

Mode changes
~~~~~~~~~~~~

A change of the MAC merge settings in mid-traffic loses, duplicates or
breaks nothing beyond what the rules above count, and never leaves a frame
waiting for good.

Copies that wait in the queues while the link is down are taken once it is
up again, with the channel of the state at that time. With ``verify_dis``
set MAC merge is active as soon as the link is up, so every such copy of a
class in ``MM_PRE_MASK`` leaves as a preemptable frame. Otherwise verify
restarts with the link, and copies taken before the good respond arrives
leave as express frames.

A hold that is already set when MAC merge becomes active takes effect then
and counts once in ``MM_HOLD``, as a rise of hold would. ``MM_HOLD`` thus
counts each cycle in which hold and MAC merge active become true together.

Clearing ``PORT_CTRL.tx_en`` while a preemptable frame is held does not
strand it. Once hold is clear, its continuations are sent to its end, as
the frame on the line would be, and then nothing starts until ``tx_en`` is
set again. A held frame also keeps its channel when ``MM_PRE_MASK`` loses
its class, and it is continued as usual. Copies of that class taken later
leave as express frames, and the class still leaves in arrival order.

A change of ``add_frag_size`` applies from the next preemption decision,
also within the fragment on the line, so that fragment ends at the first
legal point of the new value.

Setting ``MM_CTRL.rx_en`` takes effect at the next mPacket. An mPacket that
started while ``rx_en`` was clear is discarded whole and counted in
``MM_RX_DROP``, and a continuation of its frame then finds no open
reassembly.

An mPacket on the line always ends whole. Clearing ``MM_CTRL.tx_en`` during
a verify, or ``MM_CTRL.rx_en`` during a respond, lets that mPacket finish,
and no further verify is sent while ``tx_en`` is clear.

Port MAC merge registers
~~~~~~~~~~~~~~~~~~~~~~~~

Line port ``p`` (0 to 7) has these at ``0x0800 + 0x40*p``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``MM_CTRL``
     - RW
     - 0x28AA0300
     - [0] tx_en, [1] rx_en, [2] verify_dis, [3] hold, [5:4] add_frag_size,
       [10:8] verify_limit, [31:16] verify_time in units of 512 cycles
   * - 0x04
     - ``MM_PRE_MASK``
     - RW
     - 0
     - [7:0] classes sent preemptable while MAC merge is active
   * - 0x08
     - ``MM_STATUS``
     - RO
     - 0x5
     - [2:0] verify status (0 unknown, 1 initial, 2 verifying, 3 succeeded,
       4 failed, 5 disabled), [3] MAC merge active
   * - 0x10
     - ``MM_ASSY_ERR``
     - RO
     - 0
     - frames with a reassembly error
   * - 0x14
     - ``MM_SMD_ERR``
     - RO
     - 0
     - mPackets with an SMD error
   * - 0x18
     - ``MM_ASSY_OK``
     - RO
     - 0
     - preemptable frames reassembled good from more than one fragment
   * - 0x1C
     - ``MM_FRAG_RX``
     - RO
     - 0
     - continuation mPackets appended to an open frame
   * - 0x20
     - ``MM_FRAG_TX``
     - RO
     - 0
     - continuation mPackets sent
   * - 0x24
     - ``MM_HOLD``
     - RO
     - 0
     - times the preemptable channel was held
   * - 0x28
     - ``MM_RX_DROP``
     - RO
     - 0
     - preemptable frames and mPackets discarded at receive
   * - 0x2C
     - ``MM_TX_DROP``
     - RO
     - 0
     - preemptable frames aborted at transmit
   * - 0x30
     - ``TX_UNDERRUN``
     - RO
     - 0
     - frames ended with the error character because data ran out

Verify status 5 (disabled) is shown while ``tx_en`` is clear or
``verify_dis`` is set, and MAC merge active follows the rule above.

The MAC merge counters are 32 bits and wrap, as every other counter. A
change of ``MM_STATUS`` (verify status or MAC merge active) on any line port
sets ``IRQ_STATUS`` bit 2.
