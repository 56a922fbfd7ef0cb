Olite-TSN design description
============================

Olite-TSN stores every frame once in a shared buffer of 4,096 cells of 64
bytes and queues it by reference on each egress port of its bitmap. The
header is classified while the frame is still arriving, so a frame can be
decided, admitted and queued before its end. One clock drives the whole
block. Widths, record layouts and constants are defined once in
``rtl/include/ol_defs.vh``, and this document gives the rules that the
records follow.

.. code-block:: text

     line rx[0..7] --+--------- data words ---------> ol_buf ---- read data ---> line tx[0..7]
     host framer ----+                                  ^  |                  +-> host deframer
                     +-- header --> ol_cls --result-->  |  +-- head, end --+  |
                     +-- tag ---------------> ol_frer --+-- request -----> ol_qm -- descriptor --> ol_buf
                     +-- learn --> ol_cls            ol_csr: registers, counters, tables, host port

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``ol_rx``
     - 8
     - XGMII decode, SMD classification, FCS and mCRC checks, four-byte
       hold-back, preemptable reassembly, verify and respond reception,
       data words, header, tag and learn records
   * - ``ol_buf``
     - 1
     - wheel, staging and cell commit, free cells, link RAM, read counts,
       read engines with prefetch FIFOs, head and end records
   * - ``ol_cls``
     - 1
     - header arbitration, stream table, FDB with learning and aging,
       class, egress and cut-through bitmaps
   * - ``ol_frer``
     - 1
     - join of results with tag records, sequence generation, vector
       recovery with rollback, reset timers and recovery counters
   * - ``ol_qm``
     - 1
     - admission, descriptor stores, class and stream queues, selection
   * - ``ol_tx``
     - 8
     - preamble, fresh FCS, padding, inter-frame gap, cut-through start
       rule, underrun and link-down endings, express and preemptable mux,
       mCRC, verify and respond, hold
   * - ``ol_csr``
     - 1
     - AXI4-Lite registers, counters, interrupt, table commands, host
       framer and deframer for port 8

Contexts
--------

An ingress context is one stream of words into the buffer. Line port ``p``
has the express context ``2p`` and the preemptable context ``2p+1``, and
the host port has context 16. Records are matched by order per context:
every frame that sends a start word produces exactly one header record, one
tag record, one head record, one forwarding request, one admission answer
and one end record, in the order of its words.

Records between units
---------------------

.. list-table::
   :header-rows: 1

   * - record
     - from, to
     - handshake
     - rule
   * - data word
     - ingress, ``ol_buf``
     - strobe
     - at most one a cycle per port; every word but the last of a frame
       holds 8 bytes; the first has ``start``; the last has ``end``, 0 to 8
       bytes and the end status
   * - header
     - ingress, ``ol_cls``
     - valid/ready
     - sent in the cycle after the word that completes the VLAN tag (byte
       15), or the EtherType of an untagged frame (byte 13), or later on a
       line port by the record spacing; a frame that ends first sends no
       records; VID and PCP already replaced by the port's defaults for an
       untagged frame
   * - tag
     - ingress, ``ol_frer``
     - valid/ready
     - sent with the header record or after it, at the word that completes
       the R-TAG (byte 21 tagged, byte 17 untagged) or shows that there is
       none, or at the end with ``short``
   * - learn
     - ingress, ``ol_cls``
     - strobe
     - at the end of a good frame whose SA is unicast
   * - result
     - ``ol_cls``, ``ol_frer``
     - valid/ready
     - in header order per port
   * - request
     - ``ol_frer``, ``ol_qm``
     - valid/ready
     - in header order per port
   * - head
     - ``ol_buf``, ``ol_qm``
     - strobe
     - at the first commit of a frame, at most one a cycle
   * - end
     - ``ol_buf``, ``ol_qm`` and ``ol_frer``
     - strobe
     - at the commit of the frame's final cell, after which every byte of
       the frame is in the RAM; ``len`` is the stored length
   * - answer
     - ``ol_qm``, ``ol_buf``
     - strobe
     - one per request, fanout and accepted bitmap
   * - descriptor
     - ``ol_qm``, ``ol_buf``
     - valid/ready per channel
     - one per copy, for the port's express or preemptable channel
   * - read data
     - ``ol_buf``, ``ol_tx``
     - valid/ready per channel
     - data words of one frame after another; the descriptor is shown with
       the start word; the last word has the end status and, on a
       cut-through copy only, can hold no bytes; ``level`` is the number of
       words in the prefetch FIFO, shown as zero while a start word waits
       for its gate

A head record and an end record in the same cycle belong to one frame, and
a frame's head record never comes before the end record of the previous
frame of its context. Between the two contexts of a line port, the end
record of an express frame never comes before the end record of a
preemptable frame whose end word entered the buffer before the express
frame's start word, and the express frame's head record has ``after_pre``
(``OL_HEAD_AFTER_PRE``) set while that end record can still follow it (see
Order behind a preemptable frame). Queue management relies on all of
these, and the checkers assert them.

The header arbiter serves a waiting port within nine cycles, or within
sixteen while table commands hold grants. The host framer holds its records
in a two-entry FIFO, and a line port in a four-entry FIFO as described under
Receive.

Receive
-------

``ol_rx`` registers every input at the port boundary. The decoder finds the
start, preamble, SMD and terminate in each word and the packer realigns a
lane 4 frame, holds back the last four bytes until they are known to be
data or FCS, and checks the FCS over every byte against the CRC-32 residue.
The end word carries the end status, and the learn record and one counter
event follow the frame's end.

An express frame longer than ``PORT_MAX_LEN`` is truncated to its first
``PORT_MAX_LEN`` minus four bytes. It is known bad from there, so the packer
sends its end word, marked bad, with the first word past the truncation
point, and a cut-through copy is stomped without waiting for the rest of the
frame. The end word never leaves before the frame's fourth word, in which
the tag record is decided at the latest, so the tag record always goes
first. The rest of the frame is not stored, and its counter event follows
its end on the line.

A frame is accepted at its start only when the block is ready, the port's
receive is enabled, ``ol_buf`` reports ``room`` (32 or more free cells) and
the header and tag FIFOs can take one more record each on top of every
record still owed. The sum is registered a cycle ahead and counts an accept
in that cycle, so it never undercounts and the four entries never overflow,
which the checkers assert. A frame refused at its start is discarded whole
and counted in ``RX_DROP``. With classification keeping up, at most one
record waits per port, so only a frame that meets three earlier frames still
waiting, which happens only while queue management holds classification
back, is refused.

Each frame that reaches the buffer first sends its header and tag records,
and its data words wait in a hold buffer until then. A frame sends its
records at its header word, or later, but never sooner than 18 cycles (one
wheel turn) after the port's previous frame sent its own, and only while it
is still open. A frame that ends first, which only a runt can do, leaves no
record and no data word, and its held words are dropped. It is still
counted. Every frame with records therefore takes one classification slot
and at least one write slot, and no port sends more than one such frame a
wheel turn, so runts at line rate never crowd out the good frames that
follow them. The record spacing delays the header of a frame that follows a
runt with a header by at most 15 cycles. A start in lane 0 that cuts an open
frame ends that frame and accepts the next in the same word. Only the cut
frame can be discarded in that cycle, and the new frame owes its records
from then on. The hold buffer has eight words and
is written at its free tail entry every cycle, so the late push decision
reaches only its pointers. Words ahead of the held ones leave one a cycle,
and a word with nothing ahead of it passes straight to the output
register.

The SMD is classified in the start word of a lane 0 mPacket and in the next
word of a lane 4 one, and the decision to take, discard or only check the
mPacket is made there. The decoder keeps the open reassembly (frame count,
next fragment count) and counts the SMD and assembly errors itself. An
mPacket cut by a lane 0 start is closed before the SMD of the same word is
decided, as it is for a lane 4 start, so it ends once, as a code error. The
packer treats every mPacket alike and reports at its end whether the last
four bytes were a good FCS or a good mCRC, the CRC-32 residues ``0xDEBB20E3``
and ``0x609D321C``. The verdict reaches the decoder two cycles after the
terminate word, before the next SMD can be decided at the line rate. The
reassembly stage behind the packer passes express words through. It joins
the words of the preemptable context across fragments, carrying up to seven
bytes from one fragment to the next, so that every word of the context but
the last holds eight bytes, and it computes the frame's FCS over the stored
bytes and compares it with the last four bytes of the final fragment. A
final fragment whose bytes and carried rest exceed eight leaves two words,
the second one cycle later. An open reassembly that ends for another reason
(a new SMD-S, a verify, a wrong continuation, link down or receive MAC
merge cleared) ends with a bad end word of the carried bytes, sent in the
first cycle with no other word. Verify and respond mPackets are checked by
the packer and never leave words. The end check of a reassembled frame is
registered before it sets the counter event and the learn record, which
therefore leave two cycles after the packer registers the end, as they do
after a second end word. The byte count of the end is summed a cycle
earlier, from the count that the packer is about to register, because two
ends are always at least three cycles apart.

Buffer and wheel
----------------

A fixed 18-slot wheel gives each cycle to one buffer access: slot ``2p``
writes for port ``p`` and slot ``2p+1`` reads for port ``p``. The buffer is
4,096 rows of 512 bits, one cell a row, in single-port macros. Read data
returns a fixed number of cycles after its slot. The link RAM holds, per
cell, the next cell, a last flag, the byte count of a last cell and its bad
flag. It is written in write slots and read in read slots.

Each context stages up to three cells. At each write slot of its port the
write engine commits one cell of the port's contexts in this order: a
complete or final express cell, a complete or final preemptable cell, an
open express cell, an open preemptable cell. The final cell of an express
frame that is behind a preemptable frame ranks as an open cell (see Order
behind a preemptable frame). Open cells are committed
partly so that a cut-through reader never waits for a cell to fill.
Complete cells go first because a stream of short express frames would
otherwise take every slot for partial commits and overflow the preemptable
staging. A write slot whose port has nothing to commit takes a complete or
final cell of another port, starting from the port whose own slot passed
last. Every frame needs at least one commit, and the receiver sends at
most one frame a wheel turn to the buffer from each port, however closely
runts follow each other. A commit writes the whole row and the link entry of the cell, and
publishes the committed byte count in the context's progress register.
The first commit of a frame allocates its head cell and sends the head
record, unless the head cell was taken ahead of it as described under
cut-through latency, and every commit that needs a new cell allocates it
from the free list. A frame that finds no free cell is truncated and ends bad.

Every write is also driven on a write bus to all read engines. A read
engine that has caught up with a frame still being written takes later
commits of that frame from the bus instead of waiting for its read slot.
Either channel of a port captures in this way, and a channel that is behind
reads whole cells in its read slots until it has caught up.

A read engine passes on every committed word at once. The receiver can end
a frame with an empty end word after a full last data word, and a
cut-through reader has then already passed that word, so it ends the frame
with an end word of no bytes that carries the end status. A
store-and-forward copy is read from complete cells and never ends this way.

The read slot of a port goes to the channel whose prefetch FIFO would run
dry first if passed over, else to the express channel. Only the channel on
the line can run dry, and it would when it holds fewer than eight words,
counting words still on their way from the RAM. The transmitter holds at
most six words of an express frame before the frame starts, seven after an
R-TAG removal, so an express frame that has given more is on the line and
gets every slot it asks for until it has given its last word. Otherwise the
preemptable channel is taken to be on the line while it is sending, that is
while it has given a word of the frame it still reads within the last 40
cycles (a word time at 1 Gb/s). An express frame that is still arriving or
waits for a legal point cannot use the slot yet, so it never takes the slot
from a preemptable frame that would run dry. A preemptable channel just
held by an express frame still counts as sending for the few cycles until
that frame has given more words than the transmitter holds, and can take
one slot then.

Both channels of a port can hold a frame at once, each with its own
prefetch FIFO of 16 words and a queue of four descriptors. The word at the
read pointer is kept in a register of its own, loaded from the entry after
it on a pop or from a word pushed into that entry, so the read channel
leaves the buffer from a register and not from the 16-entry select. A frame
that the transmitter drains without sending is read like any other, so its
cells are counted and freed as they are read.

A cell is freed by reads. Each descriptor carries the frame's fanout. Each
read engine counts a cell once when it needs nothing more from it, and the
engine that brings the count to the fanout frees the cell. A frame whose
answer has fanout zero is released by its ingress context, which frees
the cells it committed before the answer and commits no more of that
frame.

A fanout-zero frame is released by walking its cells. The buffer keeps a
second copy of each cell's next pointer in a RAM of its own, written with
the link RAM and read in the cycles between, so a release frees one cell
every two cycles and takes no read slot. Cells committed before the answer
are counted per frame, and a frame that closes before its answer waits in
a queue of four per context with its head cell and count.

Frames are identified in later records by their head cell, but head and end
records are matched to requests by order per context, never by head cell.
A head cell can be freed by its last reader while its frame is still being
received and reused by another frame, so a match by cell could complete or
kill the wrong frame.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``ol_buf``
     - wheel, RAMs and their returns, done list and read counts, port
       occupancy
   * - ``ol_buf_ctx``
     - staging of one ingress context, answers, closed frames waiting for
       their answer, progress register, start gate
   * - ``ol_buf_commit``
     - commit decision at each write slot, spare slots, write bus, head and
       end records
   * - ``ol_buf_rd``
     - read engine of one channel, captures, prefetch FIFO, done cells
   * - ``ol_buf_rslot``
     - read slot between the two channels of a port
   * - ``ol_buf_free``
     - free cells
   * - ``ol_buf_cnt``
     - cell read counts
   * - ``ol_buf_release``
     - release walk of fanout-zero frames and early cell counts

Order behind a preemptable frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A preemptable frame is queued at its end record, and an express frame that
follows it on the same port can be queued at its head record, so the buffer
keeps the end records of the two contexts of a line port in the order in
which their frames ended. An express frame whose start word enters the
buffer while a preemptable frame of its port has ended and its final cell
has not yet been decided is behind that frame. Each express context of a
line port counts the end words and the decided final cells of the
preemptable context of its port (three bits each, as at most three ended
frames can be staged). A staged express cell keeps its frame's mark and the
end count at the frame's start, and the mark clears when as many final
cells have been decided.

Every cell of a marked frame ranks as an open cell, complete or final, so
the closeable cells of the preemptable context, the final cell of the frame
ahead among them, go first at the port's own write slot and in spare slots.
The preemptable context receives nothing while the express frame arrives, so
once those cells are committed no preemptable cell delays the express frame
again, and its first commit comes no later than it would for an open first
cell without the mark (see Cut-through latency). The end record
of the preemptable frame, sent three cycles after its final cell is
decided, therefore comes before the express frame's end record. The mark
lasts while the preemptable frame's last cells wait for their slots, up to
two slots in the common case. Those cells yield only to the express cells
staged when the frame ended and to complete express cells, which come at
most once in 27 cycles at 10 Gb/s, so the checker asserts that the final
cell of a frame with an express frame behind it is decided within 18 wheel
turns and 2 cycles of its end word. The 340 cycles that the interface
specification (Forwarding) allows from the end of the preemptable frame
cover these 326 cycles and the few cycles that the receiver takes to send
the end word.

The head record of a marked frame has ``after_pre`` set. The mark is taken
from the candidate register, which shows a decided final cell two cycles
after its decision. A head record sent at a commit leaves three cycles
after its decision, as an end record does, and a head cell taken ahead of
the commit sends its head record one cycle after its decision, in a cycle in
which no end record is sent. In both cases the head record is marked
exactly while the end record of the frame ahead has not been sent, apart
from a frame truncated for lack of cells, whose end record is sent early
and which marks until its final cell is dropped. A head record that comes
with its own end record is never marked, because a marked final cell waits
for the final cell ahead. Queue management holds back the cut-through
copies of a marked frame as described under Admission and queues.

Cut-through latency
~~~~~~~~~~~~~~~~~~~

Latency is counted from the cycle in which ``ol_rx`` takes the word that
completes the VLAN tag (``V``) to the cycle in which the egress PCS takes
the start word. Only the start word must come within 64 cycles. Every later
word is then on time, because the buffer holds the start word back until
no later word of the frame can be late for it.

Any word of a frame still arriving is offered on the read channel at most
43 cycles after it entered the buffer: 2 cycles to reach its context's
candidate, up to 17 waiting for the write slot of its port, 18 more when the
slot at a cell boundary goes to the cell before, and 6 from the commit
decision to the prefetch FIFO. Each context counts the cycles since the
start word of the frame it is receiving entered the buffer. A cut-through
read engine offers that start word only after 42 cycles, which puts the
offer at least 45 cycles after the start word entered. The two cycles
beyond 43 cover the rounding of word times to whole cycles and the extra
cycle that the receiver takes for an end word. A frame that has already
ended waits as long, because its last word can still be 43 cycles from the
read channel. When the last cell fills just before the end, as in a
69-byte frame, the full cell and the final cell take one write slot each.

A closeable preemptable cell goes before an open express cell. A
preemptable context receives nothing while an express frame arrives on its
port, so when the express frame starts the context holds at most the last
cells of the frame before it: two closeable cells when that frame's last
cell filled just before its end, both closeable from its end word. They take
the port's next two write slots, and the express frame's first commit comes
at the latest in the third, at most 55 cycles after the preemptable end
word. The express start word enters at least one cycle after that end word,
so in the worst case, a preemptable frame cut short by the express frame's
start, the start word is offered up to 60 cycles after it entered instead of
45 and the frame starts up to 15 cycles later. The words that entered with
it are offered together with it, and the later ones within 43 cycles of
their entry. ``rx_cut_short.186`` measured such a first commit at most 41
cycles after the express start word entered. A marked express frame (see
Order behind a preemptable frame) waits in the same way with a complete or
final first cell, so its first commit also comes by the third slot at the
latest, and its later cells are not delayed by preemptable cells.

The budget does not hold for an express frame that preempts a preemptable
frame when a closeable cell of that frame is still staged after the express
frame's first cell has become complete, which needs an earlier express frame
to have left the cell staged, or a write slot that found no free cell. The
complete express cell goes first and the preemptable cell takes the next
slot, so a word of the express frame's second cell can be offered 61 cycles
after it entered, and a cut-through copy at 10 Gb/s can run dry. An express
frame that starts after the preemptable frame has ended is marked and waits
for all of its cells, so it never meets this case. No test reaches it.

The head cell of a frame is taken ahead of its first commit. In the cycles
between write decisions, one context whose first cell is open and not yet
answered gets its head cell and sends its head record, provided its port is
not decided in the next cycle and at least three free cells are ready. Its
progress register then shows the head cell with no bytes, so a read engine
that gets the descriptor before the commit takes the commit from the write
bus. These head records come in the other cycles of the wheel from those of
commits, so a head record never meets an end record. A read engine that
takes its descriptor in the cycle of a commit captures that commit one cycle
later from a registered copy of the write bus. Its capture decision for the
copy is made apart from the one for the write bus, from the cell's word
limit worked out in the take cycle, and the copy's flag only chooses
between the two.

When an express data word is not at hand at the strobe that should load
it, the emitter presents an error word in its place and replaces it with
the data word if that comes before the next strobe. Only a word that misses
that strobe ends the frame with an underrun. The start rule below does not
rely on this, but at 1 Gb/s it lets the start word go out before the first
data word. A read
engine that takes the descriptor of a cut-through frame raises ``m_rd_soon``
when its prefetch FIFO holds nothing else, its done list has room, the
frame keeps its R-TAG, and the frame's start word entered the buffer at
least 17 cycles earlier. The start word of that frame is then offered
within 27 cycles, because with the egress idle the express channel gets
the next read slot and the start gate has at most 27 cycles to run. A
transmitter whose threshold is zero words (1 Gb/s) sends the start word in
the second cycle after the promise if its feed is empty. The first data
word is then due at the strobe after the one that takes the start word, at
least 36 cycles after the promise. Every later word is due one word time
later than the start rule needs, so at 1 Gb/s the start word may be taken
14 cycles after the frame's start word entered the buffer, and the 17-cycle
age keeps it at least 20 cycles after.
A frame that loses its R-TAG needs every word out six bytes sooner and
never gets the promise.

The path below is for a frame that starts in lane 0 at the ingress, with
idle ports. A lane 4 start brings the data one word earlier relative to
``V``. The last column gives the range measured by ``ct_latency``, in
which all eight ports receive at once, so headers wait behind up to seven
others.

.. list-table::
   :header-rows: 1

   * - step
     - unit
     - cycles after ``V``
     - measured
   * - header record offered to classification
     - ``ol_rx``
     - 1
     - 2 to 9 taken
   * - classification result
     - ``ol_cls``
     - 8, and up to 8 more behind other ports' headers
     - 9 to 16
   * - forwarding request
     - ``ol_frer``
     - 10, and one word more for a stream with recovery enabled
     - 12 to 19
   * - admission answer
     - ``ol_qm``
     - 12
     - 14 to 21
   * - bytes 0 to 7 enter the buffer, held back by ``ol_rx`` until the
       word that completes the VLAN tag
     - ``ol_rx``
     - 2
     -
   * - head record, from the head cell taken ahead of the commit
     - ``ol_buf``
     - 6, and 2 more for each context served first
     - 6 to 20
   * - descriptor taken by the read engine, 1 cycle after the answer or 3
       after the head record, whichever is later, by the direct dequeue
     - ``ol_qm``
     - 13 to 23
     -
   * - start word in the prefetch FIFO, from the frame's next commit on the
       write bus or from the egress port's read slot
     - ``ol_buf``
     - at most 23 after the descriptor
     -
   * - start word offered, after the start gate
     - ``ol_buf``
     - 47 at the earliest, set by the gate, because the start word is in
       the prefetch FIFO by 46
     -
   * - start word on ``m_tx_data``, in place of an idle word
     - ``ol_tx``
     - 3 after the offer, or at 1 Gb/s 2 after the descriptor
     -
   * - start word taken at the next PCS strobe
     - PCS
     - up to one word time less a cycle
     -

.. list-table::
   :header-rows: 1

   * - port rate
     - 1 Gb/s
     - 2.5 Gb/s
     - 5 Gb/s
     - 10 Gb/s
   * - word time in cycles
     - 34.1
     - 13.7
     - 6.8
     - 3.4
   * - start word on ``m_tx_data``, latest
     - 25
     - 51
     - 51
     - 51
   * - start word taken, latest
     - 59
     - 64
     - 57
     - 54
   * - measured by ``ct_latency``, worst
     - 50
     - 64
     - 57
     - 54
   * - measured by ``ct_latency_corner``, worst
     - 59
     - 64
     - not run
     - not run
   * - target
     - 64
     - 64
     - 64
     - 64

The latest figures at 1 Gb/s are bounds worked out from the RTL, and come
when the port is the last of eight whose headers and head records arrive
together, and the PCS strobe falls in the cycle before the start word is
presented, with the next one the longest strobe gap later. Above 1 Gb/s the
start gate alone sets the offer, and the latest presentation is the 51
cycles that ``ct_latency`` measured there, to which the longest strobe gap
less a cycle is added. Every cycle that the transmitter takes beyond 3
from the offer to ``m_tx_data`` adds one cycle to these totals. The
descriptor comes by the direct dequeue (see Admission and queues), because
the egress is idle, so the start word reaches the prefetch FIFO by cycle
46. Through
the descriptor RAM the descriptor came 6 cycles later, which left the
bounds at 65 cycles at 1 Gb/s and 68 at 2.5 Gb/s, the latter only when the
start word's read slot was also 17 cycles away. ``ct_latency_corner``
measured 65 and 64 cycles there. That test sends from all eight ports at
once with every VLAN word on one residue of the wheel, and places the
egress strobes so that one falls at each offset around the presentation of
the start word and the next comes the longest gap later, at every residue.
It does not steer which port's header is served last or where the read
slot falls.

The transmitter starts a cut-through frame by this rule:

.. list-table::
   :header-rows: 1

   * - port rate
     - start threshold (words offered, or the frame's end)
   * - 1 Gb/s
     - 0 with the buffer's promise, else 1
   * - 2.5 Gb/s
     - 1
   * - 5 Gb/s
     - 1
   * - 10 Gb/s
     - 1

The rule holds for a transmitter that takes the start word at a strobe at
least 3 cycles after it was offered and needs each later word on the read
channel no earlier than 2 cycles before its own strobe. A transmitter with
a longer path from the read channel to the PCS must start later by the
difference. On the promise, the path may be up to 6 cycles longer. The rule
assumes equal ingress and egress rates or a slower egress, and a frame that
arrived express, because a preemptable context can be paused for a whole
express frame.

A cut-through frame whose R-TAG is removed needs each word one word time
sooner than this rule gives, because every word out takes six bytes of the
next word in. ``ol_tx`` therefore holds its start until one more PCS strobe
has passed after its first word was read, and it never starts on the
promise. Such a frame misses the target below 10 Gb/s.

The buffer's unit testbench sends cut-through frames at each rate to
readers that take words as such a transmitter would, at random strobe
phases, and checks both the 45-cycle offer and that every later word is on
time. It does not drive the promise. The top-level test ``ct_latency``
measures the latency for every pair of line ports and every wheel phase,
and checks that no frame underruns.

RAMs
----

Every RAM sits behind the wrappers ``ol_ram_sp`` (single port) and
``ol_ram_1r1w`` (one read and one write port). Arrays of 4,096 bits or
fewer are flops, and larger ones are tiled from ASAP7 macros.

.. list-table::
   :header-rows: 1

   * - store
     - organization
     - macros
   * - cell buffer
     - 4,096 x 512, one port
     - 32 fakeram7_256x256
   * - link RAM (next, last, byte count, bad)
     - 4,096 x 21, one port
     - 2 fakeram7_2048x39
   * - release copy of next pointers
     - 4,096 x 12, one port
     - 2 fakeram7_2048x39
   * - cell read counts
     - 256 x 64 (sixteen 4-bit counts a row), one read and one write
     - 2 fakeregfile_128x64
   * - FDB
     - 512 x 256, one port
     - 2 fakeram7_256x256
   * - stream configuration
     - 256 x 64, one port
     - 1 fakeram_256x64
   * - recovery state and generation counters
     - 256 x 127, one read and one write
     - 4 fakeregfile_128x64
   * - recovery counters
     - 256 x 224, one port
     - 1 fakeram7_256x256
   * - descriptors, per egress port
     - 2,048 x 77, one port
     - 2 fakeram7_2048x39 each, 18 in all

The free cells are a bitmap in flops with a pipelined two-level search that
keeps a small FIFO of ready cells filled. The search alternates between the
two halves of the groups and skips groups with a search in flight.

Classification
--------------

``ol_cls`` samples the ports with a waiting header and serves each of them
before sampling again, one header a cycle. The stream table is 256 entries
in flops, compared in parallel, with a registered match vector. A hit
reads the stream configuration by handle. A miss looks up the FDB, 512
buckets of four ways in RAM, indexed by a CRC hash of MAC and VID. Learns
and host commands go through one write engine that reads a bucket, merges
its change and writes it back, with the bucket locked from read to write.
Valid, static and hit bits are flops. A header is granted only while an
entry of the 16-entry output queue is set aside for it. The entry of a
result that ``ol_frer`` takes is given back one cycle later, so that the
late ready of ``ol_frer`` does not reach the grant. The bucket hash is the
CRC-9 with polynomial x^9 + x^4 + 1 over the 60 bits {VID, MAC}, VID bit 11
first, with a zero start value. A host command and a learn taken in the
same cycle are applied host command first.

Each port holds one learn in front of the learn queue, and a learn that
finds its port's holder still full is dropped. Every cycle can therefore
lose a learn on each of the nine ports and see one full bucket at the write
engine. ``ol_cls`` reports the number of failures of each cycle
(``learn_fail_count``, 0 to 10), and ``LEARN_FAIL`` adds it, so failures
that coincide are all counted.

Classification allows cut-through toward egress ``e`` when ``ct_en`` is set
on both ports, neither is the host port, the egress rate is no higher than
the ingress rate and the frame arrived express. ``ol_qm`` then removes the
ports on which the copy would leave on the preemptable channel (see below).
A preemptable channel can preempt only a frame whose remainder is already
stored, so a cut-through copy on it could not be preempted in time.

Admission and queues
--------------------

``ol_qm`` takes one request a cycle and answers it for every port of its
bitmap in one step, two cycles after taking it, and never waits for the
frame's head record. The answer goes back to ``ol_buf``. A cut-through copy
is enqueued as soon as the frame's head record is in, which is at once if
it came first. A store-and-forward copy waits in its context's
pending list until the frame's end record arrives and is then enqueued,
complete, with its end status and length. This keeps a slow frame still
arriving from blocking the other frames of its class on the egress port.
A bad frame's copies are still enqueued and their read engines drain them
without sending. A cut-through copy is enqueued before its frame ends, so
``ol_qm`` keeps the bad status of every ended frame in one bit per head cell,
cleared by the head record and set by the end record. A cut-through
descriptor read from its queue after its frame ended bad goes to the read
engine with ``BAD`` set and is drained like a stored one. The bit stays
valid for as long as the copy is queued, because the head cell is not freed
before every copy of its frame has been read.

A cut-through copy of an express frame whose head record has ``after_pre``
set is held back on every egress port where a store-and-forward copy of the
same queue waits in the pending list of the preemptable context of its
port. The held copy joins the store-and-forward map of the frame's own list
entry, and the frame's end record enqueues it as a stored copy, with ``CT``
clear, its length and its end status. The buffer sends the end record of
the preemptable frame ahead first (see Order behind a preemptable frame),
so that frame's copies are enqueued first, and a release by an end record
reaches the queue ahead of any release in a later cycle, through the
enqueue FIFO and the direct dequeue alike. The copies of the express frame
on other ports and in other queues are released as usual. The waiting
copies are those of the list as it stands at the start of the cycle. For a
release at the decision they come from a register loaded a cycle ahead,
from the four entries of the request's port whose queue matches the
request's, leaving out the entry that an end record takes in that cycle and
counting the entry that a preemptable request of that port and queue adds,
so a preemptable frame decided in one cycle holds back the express request
decided in the next. For a release by the head record the four entries are
compared with the queue of the waiting entry in the cycle itself. Requests
of one port reach ``ol_qm`` in header order, so a preemptable frame that
ended before the express frame started has been decided by the time the
express copies are released. A preemptable duplicate held by recovery (see
Frames in flight) is the exception: its request can come after the express
frame's, and its copies are then enqueued after the express frame's. The
unit testbench ``tb_ol_qm`` drives both releases, requests decided in
consecutive cycles, another queue, and an end record one or two cycles
ahead of the head record.

The best-effort limit compares a port's cells in use (``port_cells`` from
``ol_buf``) with ``PORT_BE_LIMIT``. ``ol_buf`` counts the head cell of every
copy on its port in the cycle after the answer, and leaves the head cell out
where it counts the cells of a commit or the early cells of a frame. The
count reaches ``ol_qm`` two cycles after the decision, so ``ol_qm`` adds the
copies admitted in the cycle of the compare and the cycle before, and every
admitted copy is seen by the next decision. Both outcomes of the compare
are formed ahead and the admission of the current cycle selects one, which
keeps the adder off the decision path. The cell reserve compares the
buffer's free cells, which fall only when a cell is taken.

A cell stays counted until its port has sent or dropped the word that ends
it. The read engine marks that word on the read channel (``m_rd_cell``).
It is the eighth word of every cell and the frame's end word, unless the end
word is an empty one after a full cell. The mark is set as the word enters
the prefetch FIFO, so the eighth word of a cut-through cell carries it
before the engine knows that the cell is complete. A drained frame gives
the FIFO no words, and each of its cells leaves the count when the read
engine ends it. Every other cell leaves when its port's transmitter reports
the mark finished (``cell_done``, the cells finished on a channel in the
cycle). The report is registered in the transmitter and again where it
enters ``ol_buf``, and the count falls one cycle later, three cycles after
the word was sent or dropped. Words held by a stopped or held transmitter
therefore keep their cells counted, although the read counts may already
have freed them. The host port finishes a cell when the beat that carries
its mark is taken on ``m_axis``, or at once for an empty end word that its
deframer drops.

The link state of the egress ports (``link_map``) is registered where it
enters ``ol_qm``, so admission and dequeue see a link change one cycle
later than its input. On a line port a link coming up reaches the dequeue
two cycles later still, once the class selectors have seen the
``mm_active`` that follows the link, and while the link is down the port
keeps the ``mm_active`` it had, so a descriptor waiting for the
preemptable channel stays there until the link is up. A link going down
reaches the dequeue at once. A refused copy is counted per port by
``adm_drop_event``, and a refused copy of a frame that hit the stream table
also raises ``adm_prot_event`` for its port in the same cycle.

Each egress port has a descriptor store of 2,048 entries and forty linked
queues, eight class queues and 32 stream queues. Selection is strict
priority by class, with the least recently served queue first among the
queues of one class. A channel's next descriptor is handed to its read
engine while the current frame is still being sent.

A cut-through copy of a class queue pushed alone into the empty enqueue
FIFO of an idle port skips the descriptor RAM. When in the next cycle every
queue of the port is empty, no dequeue is in flight, no flush runs, the link
is up, the express read engine is ready and the copy's queue is not held
back (see below), the copy goes straight to the
express channel's descriptor register, one cycle after the answer or three
after the head record that released it, where the path through the RAM
takes seven or nine. It updates the least-recently-served list and returns
its descriptor at once. Its frame can have ended only in that cycle or, for
a copy released by its head record, in the cycle before, so the bad end
records of those two cycles are compared with its head cell in place of the
per-cell status. Stream queues always go through the RAM, because their
shapers count the copies taken.

Queue numbers reach 63 but only 40 queues exist, so queue heads and tails
are read through one-hot selects, and no index can pass the end of an
array. The same holds for the 17 contexts.

Express and preemptable channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line port has two channels toward its read engines, express (0) and
preemptable (1). The channel of a copy is decided when it is taken from its
queue, not when it is enqueued. A queue belongs to the preemptable channel
while the port's ``mm_active`` is set and the bit of the queue's class is set
in ``MM_PRE_MASK`` (``cfg_pre_mask``), and to the express channel otherwise.
The class of a stream queue is that of its last enqueued copy. The host port
has the express channel only.

Each channel has its own class selector, so strict priority holds within
each channel. One least-recently-served list of the forty queues serves both
channels (``ol_qm_lrs``): a queue belongs to one channel at a time, so each
channel's grant is its own least recently served queue of the top class,
and one list of pairs costs half the flops of two. One dequeue is in flight
per port. When the port is idle, the
express channel is served if its read engine is ready and it has an eligible
queue, and otherwise the preemptable channel under the same conditions.

.. list-table::
   :header-rows: 1

   * - case
     - handling
   * - copy admitted while its class is preemptable on an active port
     - not cut through: it waits for its end record and is enqueued
       complete, so its descriptor has ``CT`` clear
   * - cut-through copy already queued when its class becomes preemptable
     - selected by the preemptable channel but still arriving, so it is
       handed to the express channel, or put back while an earlier frame of
       its queue is outstanding on the preemptable channel
   * - descriptor waiting for the preemptable channel when ``mm_active``
       falls
     - offered to the express channel from that cycle on, or once no
       earlier frame of its queue is outstanding on the preemptable channel
   * - copies queued when ``mm_active`` rises or falls, or when
       ``MM_PRE_MASK`` changes
     - take the channel of the state at their dequeue
   * - descriptor already taken by the preemptable read engine when
       ``mm_active`` falls
     - stays there, and the transmit side sends it or aborts it as the
       interface specification states

Deciding at dequeue keeps every queue on one channel at a time, and a failed
verify never strands queued frames on a channel that no longer sends. The
cut-through decision must be taken at admission, because a copy enqueued
at its head record is still arriving.

A queue can move to the express channel while frames taken from it by the
preemptable channel are still in the read engine or the transmitter, held
or not, and the express channel would overtake them. ``ol_qm_order`` keeps
the order of each queue across such a change. For each of the forty queues
it counts the frames taken by the preemptable read engine with ``BAD``
clear whose ``DONE`` has not come on the preemptable charge report. A
drained copy never reaches the transmitter and is not counted, and a frame
aborted on the line reports ``DONE`` when it is cut. The count has four
bits, and the checker asserts that it never passes 15.

While a queue's count is not zero, or a preemptable dequeue of it is in
flight, a registered bit holds the queue back from the express class
selector, neither eligible nor waiting, so the lower classes of the express
channel still go. The in-flight term covers the express requests of the
cycle after the take, which were registered before the count rose. The bit
is combined with ``nonempty_reg`` ahead of the shaper's eligibility, so the
shaper command path into the selectors keeps its length. A class queue that
is held back takes no direct dequeue either. Two handoffs to express come
after the selection and follow the same rule:

.. list-table::
   :header-rows: 1

   * - case
     - handling
   * - descriptor waiting for the preemptable channel when ``mm_active``
       falls, behind an earlier frame of its queue on that channel
     - stays on the preemptable channel, whose frames started while MAC
       merge is inactive are sent whole with SMD-E
   * - cut-through copy selected by the preemptable channel, behind an
       earlier frame of its queue on that channel
     - put back at the head of its queue and not counted by its shaper.
       The queue sits out of the preemptable selector until its count is
       zero, and the port stays busy for one more cycle, so the request
       registered before the put-back is not taken again

The order of a queue thus holds whichever way ``MM_PRE_MASK`` changes, when
``mm_active`` falls with or without an abort, across a link drop and after a
flush, which takes only queued copies. A held frame that is never released
holds back only its own queue.

The rule has a unit testbench on ``ol_qm_port``. Its transmitter model sends
express frames first, splits a preemptable frame for a waiting express
frame or for hold while MAC merge is active, aborts a held frame when MAC
merge goes inactive or the link goes down, and reports ``DONE`` on the
frame's channel for every frame taken. Directed cases cover a held frame
whose class leaves the mask, a cut-through copy queued behind a
preemptable frame, and ``mm_active`` falling during a preemptable dequeue.
30,000 cycles of random traffic follow, with changes of ``MM_PRE_MASK``,
``mm_active`` and hold, link drops and flushes. A frame sent whole must
come after every earlier copy of its queue, and at the end every copy must
have been sent, aborted or drained.

Credit-based shapers
~~~~~~~~~~~~~~~~~~~~

Each stream queue of a port has its own shaper, and the 32 shapers of a
port form one ``ol_qm_shaper`` inside ``ol_qm_port``, 288 in all. A shaper
keeps its parameters (``OL_SHP_*``), its credit, the number of frames taken
from its queue whose ``DONE`` has not been reported, and the charge still
due for them in whole bytes (19 bits). All are flops, and all are zero after
reset. Class queues are not shaped.

The charge reports (``tx_charge``), ``link_map`` and the shaper commands
are registered where they enter ``ol_qm``. The credit is then updated in
two stages, so that the credit loop holds one add and a select on
registered operands:

#. The delta stage decodes the port's two channel reports by
   ``OL_CHG_QUEUE`` for every stream queue and registers the delta, which
   is the stored idle slope (zero while stalled) minus 65,536 times the
   bytes reported for the queue, and the bytes alone. It also registers the
   upper limit of the next update: zero if the queue is idle (neither
   backlogged nor stalled), else ``hiCredit``, the written one after a
   write in the same cycle. ``BYTES`` and ``DONE`` count whenever the
   report names the queue, and ``HELD`` stalls the queue only with
   ``BUSY``.
#. The credit stage adds the delta to the credit and, in parallel, forms
   the credit plus the delta minus the registered upper limit and minus
   ``loCredit`` as three-input sums in carry-save form. Their signs select
   the sum or a limit. A disabled shaper gets zero. Every operand is a
   register; the idle flag does not enter the stage, as it is folded into
   the registered upper limit. The sum and both signs are written as
   parallel prefixes of the carries, because plain additions were built as
   ripple chains that missed the clock in the synthesis of ``ol_qm``.

The transmitter reports bytes only for frames that are outstanding, so an
idle queue is never charged and its sum is the credit plus the slope. The
upper limit of an idle queue is therefore zero in place of ``hiCredit``: a
positive sum means positive credit or a rise past zero, and either gives
zero.

.. list-table::
   :header-rows: 1

   * - input in cycle t at ``ol_qm``
     - effect
   * - charge report, ``link_map``
     - in the credit register from cycle t+3
   * - shaper write
     - parameters replaced in cycle t+2. The limits and ``en`` are used by
       the update of the reports of cycle t, which reaches the credit
       register in cycle t+3, and the slope from the reports of cycle t+1
       on
   * - shaper read or write
     - ``shp_rsp_valid`` in cycle t+4, with the parameters after the command
       and the credit of cycle t+2

The outstanding count rises in the cycle after a stream queue is selected,
falls for every ``DONE`` that names it (both channels can report the same
queue in one cycle) and falls when the descriptor leaves with ``BAD`` set or
is put back in its queue, because neither copy is sent. The queue is backlogged while it is
not empty or its count is not zero. The count has five bits. The read
engines and transmitters hold far fewer frames of one queue, and the
checker asserts that it never passes 31.

The channel takes its next descriptor while the current frame is still
being sent, so eligibility looks ahead to the credit after the frames
already taken. ``ol_qm_port`` works out the charge due of every descriptor
that it reads, ``max(LEN + 6, 60) + 24`` for an R-TAG insertion and
``max(LEN, 60) + 24`` otherwise, from ``OL_DESC_LEN`` and
``OL_DESC_RTAG_OP``. Whether the editor inserts or removes six bytes
depends on the frame, so the longer case is taken. The shaper registers the
descriptor's due with its queue, ``CT`` and drain flags, a cycle after the
read, and adds the due to the queue's count of bytes due. The bytes of the
delta stage are taken off it in the same cycle as they reach the credit, so
the two agree in every cycle. A rest left by a frame that was charged less
than its due is cleared when the outstanding count is zero.

A shaped queue is offered to the class selectors when the integer part of
its credit is at least its due, no descriptor of it is between its take and
the registered read, and no cut-through copy of it is outstanding. A
cut-through descriptor has no length yet, so its queue waits until its
outstanding count is zero. The compare is 20 bits wide on registered
inputs, and its result is registered. The class selector registers its
requests again, so a selection uses the state of two cycles before it.
Charges in those two cycles lower the credit and the due alike, and the
read marker covers the cycles before a taken frame's due is added, so a
queue is never selected twice on one eligibility. A write that sets ``en``
withdraws the queue from the selectors in its own cycle, so that an
unshaped queue with frames still outstanding is not selected on its old
eligibility. An unshaped queue is always offered.

A shaped queue that is not offered but has credit of zero or more is
waiting, and the shaper registers that beside eligibility. ``ol_qm_sel``
counts a waiting queue, if it holds a frame, when it finds the highest
class present on its channel, but it requests only eligible queues. A
waiting queue therefore holds back the lower classes of its channel, and
its frame is selected as soon as it becomes eligible, while queues of its
own class still go. Waiting ends when the due is paid or the credit falls
below zero, at the latest with the ``DONE`` of the frames outstanding, so
the lower classes are never held for longer than those frames take. A wait
that ends late leaves the line idle for the few cycles that the next
descriptor takes to reach it.

The waiting rule keeps the selection point of IEEE 802.1Q. The channel
asks for its next descriptor as soon as a frame starts, when the frame just
taken is still due in full, so a stream running near its slope is rarely
eligible at that moment. Without the rule a lower class would take those
turns, and the stream would make up its rate later from the credit gained
meanwhile, as long as ``hiCredit`` leaves room for it. With the rule, a
shaped frame that waits only for the charge of the frames ahead of it keeps
its place, at the cost of a few idle cycles when a wait ends late.

The shapers rely on ``CBS_HI`` not negative and ``CBS_LO`` not positive,
as the interface specification requires. Under that rule no parameter write
can make a credit of zero or more negative.

The shapers have a unit testbench with a reference model of the credit,
due and selection rules. It drives random charge reports on both channels,
holds, link drops, drained and cut-through copies, frames charged less than
their due, parameter writes and reads, and compares every credit,
eligibility and waiting bit in every cycle and every read response. Its
transmitter model takes the next frame of a channel while the current one
is on the line, with one descriptor held beside it. It then measures six
streams of 64, 65, 71, 72, 512 and 1,522-byte frames of one class sharing a
10 Gb/s transmitter with best-effort frames of a lower class, which are
taken whenever no stream queue is eligible or waiting. The idle slopes are
in proportion to the frame sizes, with a total load of 45, 60 or 80 percent
of the line set by the seed. Over 10,000 frames after 100 frames of
warm-up, each stream's rate must be within 0.5% of its idle slope. Over
every interval, the bytes charged beyond the idle slope's share must not
exceed ``hiCredit`` plus one frame and its overhead. A seventh stream is
held off in long spells so that its credit reaches ``hiCredit``, and its
burst must come within half of that bound. A last run sends one stream of
64-byte frames at three quarters of the line against best-effort frames,
under the same rate and burst checks. In both runs the best-effort frames
must get at least half of the line that the streams leave.

Egress
------

Each line port has one ``ol_tx`` with two feeds, one per read channel of
``ol_buf`` (channel 0 express, channel 1 preemptable), an R-TAG editor in
front of each feed, a verify unit, a fragment unit and an emitter. ``link_up``, ``cfg_tx_en``, ``cfg_mm`` and the
verify and respond strobes from ``ol_rx`` are registered where they enter.
The emitter sees a link coming up a cycle after the verify unit, so its
first start finds ``mm_active`` already following the link.

A feed (``ol_tx_feed``) takes one word a cycle from its channel, masks the
bytes past the end, pads frames shorter than 60 data bytes with zeros and
runs the FCS. Each prepared word (fields ``OL_TXE_*``) carries its data,
byte count, first, last and bad flags, the cut-through flag, the FCS
register after the word, the frame byte offset after it and the number of
cells that it ends. Words wait in a
FIFO (four deep on the express channel, eight on the preemptable one) and
then in an output register, which is refilled only when it is empty, one
cycle after a pop, so the emitter's pop never drives the FIFO read mux or
the wide load enable. The PCS takes a word at most every third cycle, and
that is enough time. A word that finds the FIFO and the output register
empty passes the FIFO by, so a word offered on the read channel is at the
output two cycles later. A second small FIFO keeps the end offsets of the frames
held, which tells how many bytes of the frame at the output are known to
follow it.

The R-TAG editor (``ol_frer_rtag``, part of FRER by function) sits between
the read channel and the feed, so the feed's padding, FCS and offsets all
see the edited frame. It takes the operation, sequence number and tagged
flag from the descriptor with the frame's first word. An output word is
formed in the cycle its input word is taken, from fixed lane moves of two
and six bytes and one carry register holding the bytes left from the word
before, so editing adds no cycle to the path. Insertion places the R-TAG
bytes from a register prepared at the first word and then runs six bytes
behind. Removal keeps the frame's second word in the carry register whether
or not the frame has an R-TAG, and from then on sends each word when the
next one arrives: the words after an R-TAG move up two lanes, and a frame
without one passes one word late. Holding the second word every time keeps
the read handshake independent of the data. A frame that leaves with more
bytes than its last input word can carry ends with one word from the carry
register, and the read channel waits during that cycle. The buffer closes a
frame whose end it learns late with an empty end word, and the editor then
ends the frame with the bytes it holds.

.. list-table::
   :header-rows: 1

   * - word taken
     - insertion
     - removal
   * - second
     - untagged: R-TAG looked for in lanes 4-5, and without one its first
       four bytes placed in lanes 4-7
     - held in the carry register; untagged: R-TAG looked for in lanes 4-5
   * - third
     - tagged: R-TAG looked for in lanes 0-1, then six bytes placed or the
       sequence number replaced in lanes 4-5; untagged: last two bytes
       placed or the sequence number replaced in lanes 0-1
     - second word sent; tagged: R-TAG looked for in lanes 0-1
   * - later
     - six bytes from the carry register, two from the word
     - two bytes from the carry register, six from the word, or the carry
       register alone without an R-TAG

The emitter (``ol_tx_emit``) takes express words straight from the express
feed and keeps a registered copy of the word at the output of the other
sources, the preemptable feed and the verify and respond generator, which
keeps their mux out of the byte stream. Between mPackets the copy follows
the source that would start next, because a start word that replaces an
idle can be taken in the very next cycle. The emitter places the start character
in lane 0 or lane 4 by the deficit idle count, so back-to-back frames and
mPackets leave at the full line rate, and after a lane 4 start the data
words leave four bytes late through a carry register. The last word of an
mPacket is followed by the FCS or the mCRC and the terminate, spilling into
a tail word when they do not fit.

A store-and-forward frame starts as soon as its first word is at the
feed's output. A cut-through frame starts when the feed, the stage and the
prefetch FIFO together hold the start threshold of the port's rate, or the
frame's end. The thresholds are one table in ``ol_tx`` and follow the rule
of the cut-through latency section above, one word at every rate but
1 Gb/s, where the start may go out on the buffer's promise of the start
word. The express path from the read channel to the byte stream is two
cycles, as that rule assumes.

A frame that turns out bad ends with the inverted FCS. An empty feed in
mid-frame is an underrun, on the express feed once an error word has stood
in for the missing word until the next strobe. The frame ends with the
error character, the rest of it is drained and ``OL_TXEV_UNDERRUN`` is
sent. When the link goes down,
the frame in progress ends with the error character and the rest of it is
drained.

With MAC merge active a preemptable frame starts with SMD-S and the next
frame count. The fragment unit (``ol_tx_frag``) keeps the CRC of the
fragment before the feed's output word and registers the CRC with that
word included, which gives the mCRC, together with the legal-point flag
for a split after the word. The flag needs the fragment to hold the
minimum fragment, ``64 * (1 + add_frag_size) - 4`` bytes, and at least 60
frame bytes to follow, which with the FCS makes the 64 that must remain. A
fragment ends at a word boundary, so with an ``add_frag_size`` of 0 the
shortest frame that can be split has 124 data bytes, 128 with the FCS.

The bytes to follow are known in two ways, and either is enough. The
fragment unit keeps the length of each frame as sent (four entries, zero
for a cut-through copy) and pops it with the frame's last word. It takes
the stored length from the descriptor with the frame's first word and
watches the words that the R-TAG editor takes, so the length is pushed as
soon as the editor has decided: with the first word for a frame that is
not edited, and otherwise with the second word of an untagged frame or the
third of a VLAN-tagged one, where the R-TAG's place is looked at. Six
bytes are added for an insertion into a frame without an R-TAG and taken
off for a removal from a frame with one, and the result is padded to 60
bytes as the feed pads the frame. The feed also counts the bytes behind
its output word, exactly once the frame's end is in the feed. With the
stored length a long frame can be split at its first legal point while
only its first cells have been read, whatever its editing.

The emitter ends the fragment after a word whose flag is set when an
express frame is ready or hold is set (``preempt_reg``), sends the mCRC,
marks the frame held and resumes it later with SMD-C and the fragment
count. A held frame is resumed only with MAC merge active and hold clear,
and when MAC merge becomes inactive it is drained from its feed and
``OL_TXEV_MM_DROP`` is sent. While ``cfg_tx_en`` is clear a held
continuation is the only mPacket that may start, and no express frame ends
the fragment on the line, so a held frame is still finished whole.

The verify unit (``ol_tx_verify``) runs the verify state machine, counts
the verify time in units of 512 cycles, keeps a pending respond for every
``mm_verify_rx`` while ``rx_en`` is set, and drives ``mm_active``,
``mm_status``, the effective hold and the events ``OL_TXEV_HOLD`` and
``OL_TXEV_VERIFY_CHG``. Verify and respond mPackets come from a small
generator of eight words, 60 zero bytes, whose CRC field is a constant.

The charge report (``tx_charge``, fields ``OL_CHG_*``, channel 0 in the
low half) tells queue management what each channel sends, for the
shapers. It is registered, one cycle behind the emitter.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``BUSY``
     - from the cycle the frame's first word is taken for the line through
       its ``DONE``
   * - ``HELD``
     - the preemptable frame is preempted or held and waits for its
       continuation (channel 1 only)
   * - ``DONE``
     - one cycle per frame read from the channel, in the cycle after the
       report of its last word, or after the emitter ends it early
       (underrun, link down, abort of a held frame)
   * - ``BYTES``
     - data bytes of the word taken for the line, 4 more on the frame's
       last word for the FCS, and 20 in the ``DONE`` cycle
   * - ``QUEUE``
     - ``OL_DESC_QUEUE`` of the frame

``DONE`` comes a cycle after the last word so that a full word, its FCS and
the overhead never meet in one five-bit count. The emitter never ends a
frame before its start word is on ``m_tx_data``, and a word there is always
taken, so the overhead is charged for every frame. The queue of each frame
is kept in a four-entry FIFO per channel from its first word read to its
``DONE``, and the read channel waits while that FIFO is full. An express
frame started on the buffer's promise can end before its first word is read,
and its queue is then taken from the descriptor at the channel head, while
its first word, read later to be drained, adds no entry. The mCRC and the
preamble of a continuation are not counted.

The cell marks of the read channel go through the R-TAG editor and the
feed with their words. When the editor moves the last byte of a marked word
into its carry register, the mark moves to the next output word, which
always takes the whole carry (the next edited word, or the drain word after
an end word). An output word can therefore end two cells. The emitter
finishes a mark when the PCS takes the word that holds the cell's last
byte. That is the word loaded for the next strobe, or, after a lane 4
start, the word at the strobe after, because the upper half of each word
goes on in the carry register. A word drained from a feed (the rest of a
frame ended early, or a held frame dropped) is finished at once. A channel
finishes at most three cells at a strobe and two in a drained word, and
``cell_done`` (``OL_DONE_W`` bits a channel) is registered one cycle behind
the emitter.

Registers and counters
----------------------

``ol_csr`` decodes the AXI4-Lite bus in ``ol_csr_regs``. A read is answered
a fixed four cycles after its address is taken: registers are sampled one
cycle after the address is taken, and counters show the increments of every
cycle before the one in which the address was taken. Counter events from
the units are registered once and then added, so a counter never sees more
than one event a cycle, apart from ``LEARN_FAIL``, which adds a count. A
write is applied in the cycle after both its address and data are held,
and the write response is raised at the same edge, so the response marks
the first cycle of the new value. ``IRQ_STATUS`` takes the causes of a
cycle at the same edge as a clear, cause after clear, so a cause never
meets a clear without being kept.

The port statistics page (``0x1000`` to ``0x123F``) is held in
``ol_csr_stats``. Its eight event counters per port sit at the index of
word offset bits 2:0 and use the same counter block as the port counters.
The receive drop causes come with ``OL_RXEV_DROP`` in ``OL_RXEV_CAUSE``, the
admission refusal kinds with ``adm_drop_event`` in ``adm_drop_kind``, and
``flush_event`` of ``ol_qm`` counts ``TX_FLUSHED``. A cause outside the
three receive drop causes is counted as backlog, so every drop is counted
once. The byte counts (``ol_csr_bytes``) add the length of the registered
event to a 32-bit low half and register its carry, which the high half
adds in the next cycle. The exact count is therefore the high half plus the
pending carry. That sum is the next value of the high half, and a read of
the low half copies it into the counter's latch, so a low and a high read
give the count of the low read's sample cycle without a 64-bit adder. The
low read's sample is also the latch's write, one cycle after the address is
taken, as for every counter.

``PORT_CMD`` keeps one flush bit per port in ``ol_csr_regs``, driven as
``cfg_flush``. A write of 1 sets it when it is clear, and ``flush_done``
from ``ol_qm`` clears it. ``ol_qm`` raises ``flush_done`` only after
``cfg_flush`` has been high for a cycle and every queue of the port is
empty, so a write of 1 in the cycle of ``flush_done`` finds the bit still
set and is ignored.

The MAC merge page of the line ports (``0x0800`` to ``0x09FF``) is held in
``ol_csr_mm``. It keeps ``MM_CTRL`` and ``MM_PRE_MASK`` per port, drives
them as ``cfg_mm`` (fields ``OL_MMCFG_*``) and ``cfg_pre_mask``, returns
``mm_status`` from ``ol_tx`` as ``MM_STATUS``, and counts the receive events
``OL_RXEV_ASSY_ERR`` to ``OL_RXEV_MM_DROP`` and the transmit events
``OL_TXEV_FRAG``, ``OL_TXEV_HOLD``, ``OL_TXEV_MM_DROP`` and
``OL_TXEV_UNDERRUN``. Its counters sit in a block of sixteen per port, at
the index of their word offset (4 to 12), so a read never indexes past the
block. ``OL_TXEV_VERIFY_CHG`` of any port, raised by ``ol_tx`` on every
change of ``mm_status``, sets ``IRQ_STATUS`` bit 2.

The recovery counter page (``0x0A00``) is held in ``ol_csr_frer``. A write
of ``FRER_CMD`` sends one request on the counter read port of ``ol_frer``
and copies the 224-bit answer into the seven counter registers, with
``busy`` set from the write to the answer. The shaper page (``0x0C00``) is
held in ``ol_csr_cbs``. A write of ``CBS_CMD`` sends one command on the
shaper command port of ``ol_qm`` in the next cycle, and ``busy`` clears with
the answer four cycles later, which also loads the staging registers and
``CBS_CREDIT`` after a read. ``IRQ_STATUS`` bits 3 to 5 are set by the
underrun events of the line ports, by the rogue and reset strobes of
``ol_frer`` and by the protected admission drops of ``ol_qm``.

The host egress deframer (``ol_csr_host_out``) drives the charge report of
port 8 one cycle after each beat taken on ``m_axis``, with the beat's byte
count and 20 bytes more with the last beat. Port 8 has one channel, so its
preemptable report is zero. It also sums the bytes of each frame on
``m_axis`` for ``TX_BYTES`` of port 8, and the host framer sums the bytes of
each good frame taken on ``s_axis`` for ``RX_BYTES``. The framer reports a
dropped frame with cause ``OL_RXDROP_DIS`` while ``rx_en`` is clear and
``OL_RXDROP_FULL`` otherwise, since it holds the host back instead of
dropping for backlog.

Frame replication and elimination
---------------------------------

``ol_frer`` joins each classification result with its tag record, in order
per ingress context. The join waits for the tag record only when the result
has recovery enabled (``RCV``), so other frames never wait for the R-TAG.
Each stream with generation enabled has a 16-bit counter in its state row.
The frame's operation in the recovery pipeline reads it, gives its value to
the frame and writes back the next one, so numbers follow the order of the
joins. Every joined result then passes one recovery pipeline, which decides
recovery streams and forwards all others unchanged. Recovery decides at
header time, so a passed frame can be cut through, and it corrects the
decision later when the frame ends bad.

Recovery pipeline
~~~~~~~~~~~~~~~~~

The pipeline takes one operation a cycle. An operation names one stream and
reads and writes that stream's state row. There are four kinds.

.. list-table::
   :header-rows: 1

   * - operation
     - source
     - priority
   * - end
     - end record of a frame that recovery passed or held
     - 1, highest
   * - configuration
     - a stream table commit seen on the host command port
     - 2
   * - frame
     - the joined result
     - 3, or 4 in a cycle in which the sweep is forced
   * - sweep
     - the reset-timer sweep
     - 5, but 3 after 15 cycles without a sweep

It has two stages. In the select stage the chosen operation issues the read
of its state row. In the decide stage the row arrives, the operation
computes the new row, writes it in the same cycle, updates the per-context
frame records and pushes its results: at most two forwarding requests into
the output queue and at most two counter events. Every operation writes its
row back, changed or not. The decide stage never stalls. The output queue
holds eight requests and the counter event queue sixteen events, and with
``L`` entries in a queue and ``B`` set while the decide stage holds an
operation:

* a frame enters the decide stage only when ``L + 2B + 2`` is at most eight
  for the output queue,
* every operation enters only when ``L + 2B + 2`` is at most sixteen for the
  counter event queue,
* a held frame whose verdict is in leaves on its own only when ``L + 3`` is
  at most eight and the decide stage pushes no held frame in that cycle.

Together these keep both queues from overflowing whatever ``ol_qm`` does
with ``m_fwd_ready``. A frame also waits in the join stage while its
context's next frame record still belongs to an older frame. That record is
found from registers alone: a flag set in the select cycle tells whether
the next frame in the join stage belongs to the context of the frame that
enters the decide stage, and so whether its record is at the context's
decide position or one after it.

The state is a one-read one-write RAM (``ol_ram_1r1w``, 256 x 127, four
fakeregfile_128x64 macros), because a single-port macro cannot serve a read
and a write in every cycle. A row holds the 111 bits of recovery state and,
above them, the stream's generation counter. The recovery counters take a
fakeram7_256x256. A row read in the select stage of the next operation and
the row written by the decide stage of the current one meet in the same
cycle. The written row and its stream are kept in a bypass register for one
cycle, and the decide stage takes the row from that register instead of the
RAM when the streams match. This is the only bypass, and back-to-back
operations on one stream never stall. An operation two cycles behind reads
the RAM after the write. The sweep and configuration operations go through
the same path, so a reset never races a frame of its stream.

.. list-table::
   :header-rows: 1

   * - state field
     - bits
     - meaning
   * - ``rcv_en``
     - 1
     - recovery enabled, from the stream configuration
   * - ``hist_m1``
     - 5
     - history length ``H`` minus one, ``H`` from 1 to 32
   * - ``reset_ticks``
     - 16
     - reset time in ticks, 0 turns the timer off
   * - ``take_any``
     - 1
     - the next frame with a sequence number passes whatever its number
   * - ``recov_seq``
     - 16
     - highest sequence number passed
   * - ``history``
     - 32
     - bit ``i`` set when ``recov_seq - i`` has passed, ``i`` below ``H``
   * - ``last_pass``
     - 16
     - tick of the last passed frame
   * - ``generation``
     - 8
     - advanced by every recovery reset
   * - ``pass_count``
     - 16
     - advanced by every passed frame
   * - ``gen_count``
     - 16
     - number for the stream's next frame, advanced by every frame of a
       generation stream and by no other operation

Vector recovery
~~~~~~~~~~~~~~~

A frame of a recovery stream with an R-TAG is decided by the vector
recovery algorithm of IEEE 802.1CB on its sequence number ``n``, with
``delta = n - recov_seq`` taken modulo 2^16 as a signed number.

.. list-table::
   :header-rows: 1

   * - case
     - decision
     - state change
     - counters
   * - ``take_any``
     - pass
     - ``recov_seq = n``, ``history = 1``, ``take_any`` cleared
     - passed
   * - ``delta`` from 1 to ``H-1``
     - pass
     - history shifted up by ``delta``, bit 0 set, ``recov_seq = n``
     - passed; out-of-order when ``delta`` is not 1; lost by the clear bits
       that leave the window
   * - ``delta`` from ``1-H`` to 0, bit ``-delta`` clear
     - pass
     - bit ``-delta`` set
     - passed, out-of-order
   * - ``delta`` from ``1-H`` to 0, bit ``-delta`` set
     - duplicate, discarded or held (below)
     - none
     - discarded, once the duplicate is finally dropped
   * - ``delta`` of ``H`` or more, or of ``-H`` or less
     - discard
     - none
     - rogue

A number ``H`` or more ahead or behind is out of range, as in IEEE
802.1CB-2017, 7.4.3.4, for every length that ``hist_m1`` gives. With ``H``
of 1 only ``recov_seq`` itself is in the window, and every other number is
rogue.

A frame is decided at header time, so a copy that later ends bad advances
the window as a good copy of its number would, and a rollback clears only
its bit. A path that lags another by ``H`` frames or more then finds its
frames behind the window, and a frame whose copy on the leading path was
bad is lost. The window can also be started by the lagging path, when its
copy is the first one taken in the take-any state, and the leading path's
frames are then ahead of it by the skew and rogue from ``H`` on. The history
length must therefore exceed the largest path skew in frames. The recovery
pipeline model found both cases (FRER recovery pipeline model in the model
description).

Every pass also sets ``last_pass`` to the current tick and advances
``pass_count``. History bits at ``H`` and above are kept clear. A frame of a
recovery stream without an R-TAG is discarded and counted as tagless, because
nothing would then stop its copies from all passing. A short frame and a
frame whose end record already said bad when it reached the decide stage are
discarded without reading or changing the state and without a count, since
a bad copy must never reach recovery. A frame of a stream without ``RCV`` is
forwarded as before and never touches the state.

Frames in flight
~~~~~~~~~~~~~~~~

Each ingress context keeps a ring of four frame records, one per frame in
the order of the context's frames. A record is filled from whichever comes
first, the frame's decision or its end record, and is freed once both are
in. It holds the frame's kind (forwarded without recovery, discarded,
passed or held), its stream and sequence number, and for a passed frame
whether it was taken in the take-any state, the ``generation`` and
``pass_count`` after its pass, and a link to a held duplicate.

The end record of a passed or held frame does not free its record at once.
It queues an end operation (eight entries), and the record stays open until
that operation is decided, so the pipeline sees every end in the same order
as the frames around it. An end record that arrives in the cycle in which
its own frame is being decided counts as arriving after the decision. The
end record of any other frame frees its record at once.

A duplicate is held instead of discarded when the passed copy of the same
stream and sequence number is still open in some context and that copy has
no held duplicate yet. The passed copy is found by comparing all 68 records
at once. Stream and sequence number are compared in the select cycle with
those of the frame in the join stage, and the record that the decide stage
writes in that cycle is compared with that operation's own stream and
number instead. The decide stage then takes the matches whose records are
passed, open and without a held duplicate. The held frame's forwarding
request is parked in its context's park register, the passed copy's record
points to it, and no count is made yet.

When the passed copy's end operation is decided:

* A good end drops the held frame: its request is sent with ``pass``
  clear, and it is counted as discarded.
* A bad end forwards the held frame in place of the passed copy: its
  request is sent with ``pass`` set and it is counted as passed. The state
  is not changed, because the history bit now stands for the held copy.
  If the held frame is still open, its record becomes a passed record with
  the passed copy's take-any flag, ``generation`` and ``pass_count``, so
  that its own bad end rolls back as the first copy's would have.

A held frame's own bad end drops it at once (counted as discarded) and
clears the link. A held frame's good end changes nothing, so its request can
still be forwarded later. When the next frame of the held frame's port, in
either context, is decided before the verdict, the held frame is dropped
and counted as discarded, and its request is sent ahead of that frame's.
Requests of one port therefore leave in header order, and a port holds at
most one frame. The park registers are kept per context. The select stage
registers the other context of a frame's port beside the operation's own
context, so the decide stage finds the port's held frame from registers
alone, and its decision path is not lengthened.
``ol_qm`` sees only a forwarding request that arrives later than usual, and
``ol_buf`` keeps the held frame's cells as it does for any frame that has no
answer yet, so no other unit changes. A held frame gives up cut-through while
it waits. Two limits remain, and both lose a frame only when the passed copy
then ends bad. The first is a held frame dropped because the next frame of
its port came first. This needs the held frame's port to be faster than the
passed copy's, or the port's next frame to arrive in its other context (an
express frame that preempts a held preemptable frame, for example). The
second is a third overlapping copy of one number, which is discarded.

The bad end of a passed frame with no held duplicate rolls back:

#. If ``generation`` differs from the record's, a reset came between, and
   nothing is done.
#. Else, if the frame was taken in the take-any state and ``pass_count``
   equals the record's, no frame of the stream has passed since, and
   ``take_any`` is set again with ``history`` cleared. A corrupted sequence
   number in a bad frame therefore keeps the window only when another frame
   passes before the bad frame ends.
#. Else, if ``recov_seq - n`` is below ``H``, bit ``recov_seq - n`` is
   cleared, so that a good copy arriving later passes. A window that has
   moved on is left as it is.

Counters are never rolled back. A frame that passed and ended bad stays
counted as passed, and a later copy that passes after the rollback is
counted as passed and out-of-order.

Reset timer
~~~~~~~~~~~

A shared tick advances every 8,192 cycles (about 15.4 us). The sweep visits
the streams in turn as operations through the same pipeline and bypass as
frames. A visited stream with ``rcv_en`` set, ``take_any`` clear and a
nonzero ``reset_ticks`` is reset when the current tick less ``last_pass``,
modulo 2^16, is more than ``reset_ticks``, so that at least ``reset_ticks``
whole ticks have passed since the frame. A reset sets ``take_any``, clears
``history``, advances ``generation`` and counts one reset. The sweep gets
every free select slot and is forced once in every 16 cycles, so a round
takes at most 4,096 cycles and a stream resets within one tick and one
round after its time has passed. A configuration operation writes
``rcv_en``, ``hist_m1`` and ``reset_ticks`` from the committed entry and
resets the stream without counting a reset.

Counters
~~~~~~~~

The seven counters of each stream are 32 bits and wrap, held in one row of
a single-port RAM (``ol_ram_sp``, 256 x 224, one fakeram7_256x256). Counter
events queue in front of it. Every group of four cycles reads two rows and
writes them back two cycles later, so two events pass in four cycles, about
twice the highest frame rate. The second event of a group adds to the first
one's result when both name the same stream. A host read takes the first
read of a group ahead of the events and returns the row as the RAM holds
it.

.. list-table::
   :header-rows: 1

   * - bits of the row
     - counter
   * - 31:0
     - passed
   * - 63:32
     - discarded
   * - 95:64
     - out-of-order
   * - 127:96
     - rogue
   * - 159:128
     - lost
   * - 191:160
     - tagless
   * - 223:192
     - resets

The read port for the registers is a valid/ready request with the stream
and a response strobe with the whole row.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_cnt_valid``
     - in
     - 1
     - read request
   * - ``s_cnt_ready``
     - out
     - 1
     - request taken, at most once in four cycles
   * - ``s_cnt_stream``
     - in
     - 8
     - stream handle
   * - ``m_cnt_valid``
     - out
     - 1
     - response, two cycles after the request is taken
   * - ``m_cnt_data``
     - out
     - 224
     - the seven counters as in the row

Configuration and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ol_frer`` watches the stream table commits on the host command port and
turns each into a configuration operation. The reset time is bits 52:37 of
the stream configuration word (``OL_SCFG_RESET``). After reset, ``ol_frer``
writes zero into every state row, generation counter included, and every
counter row, one stream a cycle, and sets ``init_done`` after 256 cycles.
The join takes no result before that.
