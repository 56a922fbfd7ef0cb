MAC merge protocol model
========================

The MAC merge exchange of a line port is model-checked before the MAC merge
logic of ``ol_rx`` and ``ol_tx`` is written. The model is
``models/mac_merge.m``, written in Murphi and explored exhaustively by rumur.
It covers one direction of one link. The near end transmits express and
preemptable frames and runs its verify state machine. The far end receives
them, reassembles preemptable frames and answers verify mPackets. A forward
link carries the near end's mPackets in order and a reverse link carries the
far end's verify and respond mPackets. Both ends follow IEEE 802.3, clause 99
(MAC Merge sublayer), and the rules below that the standard leaves open are
the ones the interface specification must state.

``make model`` builds and runs every model in ``models/`` and fails if any
run finds an error or runs past five minutes. It is not part of CI.

Messages
--------

A message is one unit of 64 bytes on the line. The first unit of an mPacket
carries its SMD and the last carries its check. Frame identity and unit
number travel with each unit for the checks only, and no rule of either end
reads them.

.. list-table::
   :header-rows: 1

   * - field
     - values
   * - SMD
     - none (inside an mPacket), SMD-E, SMD-S, SMD-C, SMD-V, SMD-R
   * - frame count
     - 0 to 3, on SMD-S and SMD-C
   * - fragment count
     - 0 to 3, on SMD-C
   * - last, check
     - set on the last unit, with FCS or mCRC
   * - bad
     - set by a line error
   * - frame, unit
     - identity for the checks

Verify and respond mPackets are one unit long and end with an mCRC. Express
frames are one unit long. Preemptable frames are one to six units long.

Transmitter
-----------

When the line is free the near end sends, in this order of priority, the next
express frame, a pending respond, a pending verify, the continuation of a
held preemptable frame, and the start of the next preemptable frame. An
mPacket already under way is never interrupted. While MAC merge is active
(transmit enabled and verify done), preemptable frames start with SMD-S. While
it is inactive they go out whole with SMD-E.

A preemptable fragment ends with an mCRC at the end of a unit when an express
frame is waiting or hold is asserted, the fragment has reached the minimum
fragment size and at least the remaining minimum is still to send. An express
frame or hold may arrive while a unit is on the line, so the first unit of a
fragment can already end it. Hold also keeps preemptable data from starting or
resuming until release.

The frame count advances by one, modulo 4, for each frame started with SMD-S.
The fragment count is 0 on the first continuation of a frame and advances by
one, modulo 4, on each further continuation.

When MAC merge leaves the active state, a held frame is aborted and counted.
A fragment under way is finished to its FCS without further preemption,
unless the link went down.

The near end's verify state machine sends verify, waits for respond, and
resends on each expiry of the verify timer until the verify limit (two in the
model). Expiry of the limit leaves MAC merge inactive. Disabling transmit MAC
merge, enabling it again and link down restart verification.

Receiver
--------

The far end keeps at most one open reassembly with its frame count and its
expected fragment count. Every received mPacket is handled as the table
states, and anything else stops the model with an error.

.. list-table::
   :header-rows: 1

   * - received
     - receiver state
     - action
   * - SMD-E
     - any
     - express frame, delivered on a good FCS, counted on a bad one, open
       reassembly untouched
   * - SMD-S
     - no reassembly open
     - opens a reassembly with the mPacket's frame count, fragment count 0
   * - SMD-S
     - reassembly open
     - open frame ends bad (assembly error), new reassembly opens
   * - SMD-C
     - no reassembly open
     - mPacket dropped, SMD error
   * - SMD-C
     - open, frame count differs
     - open frame ends bad (assembly error), mPacket dropped, SMD error
   * - SMD-C
     - open, fragment count differs
     - open frame ends bad (assembly error), mPacket dropped
   * - SMD-C
     - open, both counts match
     - data appended, expected fragment count advances modulo 4
   * - mCRC at the end of a fragment
     - open
     - reassembly stays open for the next SMD-C
   * - FCS at the end of a fragment
     - open
     - frame delivered, reassembly closed
   * - bad check at the end of a fragment
     - open
     - frame ends bad (assembly error)
   * - SMD-V
     - any
     - open frame ends bad (assembly error), respond sent if receive MAC
       merge is enabled
   * - SMD-R
     - verify waiting for respond
     - verify done
   * - SMD-R
     - any other
     - ignored, reassembly untouched
   * - unknown SMD (corrupted)
     - any
     - mPacket dropped, SMD error, reassembly untouched
   * - SMD-S or SMD-C
     - receive MAC merge disabled
     - mPacket dropped and counted

Disabling receive MAC merge ends an open reassembly as bad, discards the rest
of a preemptable mPacket under way, and cancels a pending respond. Link down
ends the frame being received and the open reassembly as bad.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - express frames delivered exactly once and in order
     - each delivery is whole, not yet delivered, and numbered above every
       earlier delivery, and at the end every frame is delivered, counted or lost
       on the line
   * - preemptable frames delivered exactly once, whole and in order, or
       counted
     - the same, with every unit of the frame present once and in order, so
       a partial or merged frame fails
   * - nothing dropped without a cause
     - until the first line error or mode change, no frame is counted or lost
   * - legal preemption points
     - the receiver checks each fragment ended by an mCRC against the minimum
       fragment and the remaining minimum
   * - express bound
     - once an express frame is ready, the preemptable units sent after the
       one on the line never exceed the minimum fragment less one unit (at
       least one unit) plus the remaining minimum less one unit, which with
       the unit on the line is within one minimum fragment plus the
       remaining minimum
   * - hold
     - no SMD-S or SMD-C starts under hold, and the units sent under hold obey
       the same bound
   * - all traffic express after a failed verify
     - no SMD-S or SMD-C is sent and no preemptable frame is open or held
       while verify has failed, and a partner without MAC merge never
       receives one
   * - no deadlock
     - rumur's deadlock check with its default setting. A run that finishes
       with all frames accounted for starts again, so a run that cannot
       finish is reported as a deadlock
   * - no message out of place
     - assertions in the receiver, such as an mPacket start inside an
       mPacket or data outside one

A preemptable frame may still sit in an open reassembly at the end of a run
when its final fragment was lost or its transmitter aborted it. It ends as
an assembly error when the next SMD-S, SMD-V, link down or receive disable
arrives.

Size and run time
-----------------

Every run has two express frames and two preemptable frames. The near end's
first frame count is chosen so that the second preemptable frame wraps the
frame count from 3 to 0. The forward link holds two units and the reverse
link one mPacket. The partner verifies at most once, the near end's verify
limit is two, and every timer may expire at any time.

.. list-table::
   :header-rows: 1

   * - scenario
     - preemptable sizes (units)
     - minimum fragment (units)
     - hold assertions
     - disturbances
     - states
   * - short frames
     - 1 to 3
     - 1
     - 0
     - one of link down, transmit disable (and enable), receive disable or a
       line error
     - 3,694,185
   * - partner without MAC merge
     - 1 to 3
     - 1
     - 0
     - as above
     - 76,768
   * - long frame
     - 6, then 1
     - 1
     - up to 4
     - one line error
     - 4,919,931
   * - long frame
     - 6, then 1
     - 2
     - up to 4
     - one line error
     - 2,632,961
   * - two line errors
     - 1 to 2
     - 1
     - 0
     - two line errors
     - 1,863,928

A line error loses one whole mPacket on the forward link, corrupts one unit on
it, or loses one mPacket on the reverse link. The long frame wraps the
fragment count, since its fifth continuation carries 0 again. The two-error
scenario is the smallest in which the frame count decides the outcome.

The whole run explores 13,187,773 states and fires 54,427,587 rules in 0.8
GB of memory. On an 8-core machine it took 22 s with the machine otherwise
idle and 124 s under a load average of about 60, with 155 s to 180 s of
processor time. A 2-core machine was not tried, and the processor time
suggests about 90 s there. Generating and compiling the verifier adds about
12 s.

What the model leaves out
-------------------------

* Byte sizes. A unit is 64 bytes, so the remaining minimum of 64 bytes is one
  unit and only forbids preemption inside the final unit, and the minimum
  fragment is 64 or 128 bytes. The byte-exact rules are left to the
  testbench.
* CRC values. FCS and mCRC are good or bad markers, and the model never
  relies on a CRC to catch a misassembled frame. The counts must do that.
* Timing. Inter-frame gap, preamble, verify time values, cut-through, the
  buffer, queue selection and the shaper stall during hold are not modelled.
* Traffic in the other direction, and the partner's own preemptable frames.
* Verification switched off (MAC merge active without verify).
* Hold asserted while MAC merge is inactive.
* Two disturbances in one run, except two line errors, so for example a lost
  final fragment followed by link down is not checked.
* More than two frames of each kind, and express frames longer than one unit.

Decisions for the specification
-------------------------------

The model had to fix each of these, and the interface specification must
state them.

#. A respond received while verify is not waiting for one is ignored and not
   counted. This holds at both ends, and a port's own verify state is the
   only one that uses it.
#. A respond never affects an open reassembly. The transmitter may send a
   respond between two fragments of a held frame.
#. An SMD-C with no open reassembly is dropped and counted as an SMD error.
#. An SMD-C whose frame count differs from the open reassembly's ends that
   frame as an assembly error, and is itself dropped and counted as an SMD
   error. One whose fragment count alone differs ends the open frame as an
   assembly error and is dropped without a second count. Later
   continuations of that frame are SMD errors.
#. An SMD-S while a reassembly is open ends the open frame as an assembly
   error and opens a new reassembly.
#. An SMD-V ends an open reassembly as an assembly error, because the
   partner has restarted verification and abandoned the frame. It is
   answered only while receive MAC merge is enabled.
#. A mPacket with an unknown SMD, including a corrupted one, is dropped and
   counted as an SMD error and leaves an open reassembly as it was.
#. A fragment with a bad mCRC or FCS ends its frame as bad. The
   specification must name the counter for each of the two cases.
#. Disabling receive MAC merge ends an open reassembly as bad, discards the
   rest of a preemptable mPacket under way, and cancels a pending respond.
   After it, SMD-S and SMD-C are dropped and counted, and express frames
   still pass.
#. At a free line the transmitter sends express, then respond, then verify,
   then a held frame, then a new preemptable frame. Respond ahead of express
   breaks the express bound.
#. A preemptable frame that started with SMD-E while MAC merge was inactive
   is finished whole, even if verify completes during it. The express bound
   is measured from its end.
#. When MAC merge leaves the active state without link down, a held frame is
   aborted and counted, and a fragment under way is finished to its FCS
   without further preemption.
#. The preemption decision is taken at the end of each unit with every
   express frame and hold that has arrived by then, so a fragment may end
   after its first unit when the minimum fragment allows it.
#. At link down the transmitter counts the frame it was sending and the
   receiver counts the frame it was receiving. A frame wholly on the wire is
   lost without a count, and both ends restart verification.
#. A reassembly whose final fragment was lost has no timeout. It stays open,
   holding its cells, until the next SMD-S, SMD-V, link down or receive
   disable. If that is not acceptable, the specification must add a
   timeout.
#. A frame lost whole on the line leaves no trace that MAC merge can count.
#. The frame count of an aborted frame is not reused, and the first frame
   count after reset is free. The fragment count restarts at 0 on every
   frame.
#. After a failed verify, MAC merge stays inactive until verification
   restarts (transmit disable and enable, or link down).

Checks of the model
-------------------

Each fault below was put into a copy of the model to confirm that the
properties catch it, and each alternative decision was tried to confirm that
the model rejects it. The copies are not kept in the project.

.. list-table::
   :header-rows: 1

   * - fault or alternative
     - result
   * - receiver ignores the fragment count
     - preemptable frame delivered partly or merged
   * - receiver ignores the frame count
     - merged frame, in the two-error scenario only
   * - SMD-S leaves the open reassembly open
     - deadlock with a frame never accounted for
   * - transmitter ignores the minimum fragment
     - fragment ended at an illegal point
   * - transmitter ignores the remaining minimum
     - not caught, equal to the model at 64-byte units
   * - transmitter preempts for hold only
     - express bound exceeded
   * - fragment count not restarted on a new frame
     - frame dropped without a cause
   * - respond sent ahead of express
     - express bound exceeded
   * - held frame resumed under hold
     - preemptable mPacket started under hold
   * - SMD-V leaves the open reassembly open, or link down or receive
       disable leaves it open
     - not caught, a later SMD-S still ends it, so these only bound how long
       it holds its cells
   * - transmitter keeps its frame across link down
     - data outside an mPacket at the receiver
   * - receiver fragment count saturates instead of wrapping
     - frame dropped without a cause
   * - preemptable traffic after a failed verify
     - preemptable mPacket after a failed verify
   * - rest of an mPacket kept after receive disable
     - preemptable data without a reassembly
   * - orphan continuation not counted
     - deadlock with a frame never accounted for
   * - aborted held frame not counted by the transmitter
     - not caught, the receiver counts it when the reassembly ends
   * - respond outside verify treated as an error, at either end
     - reached with a respond that arrives after the verify timer expired
   * - SMD-C without a reassembly, wrong fragment count, SMD-S or SMD-V while
       open, or SMD-S while disabled, treated as an error
     - each reached with one line error or one mode change
   * - respond ends the open reassembly
     - frame dropped without a cause
   * - pending respond kept on receive disable
     - not caught, a policy choice

Test cases
----------

The first four cases come from counterexamples that the model found while it
was written, and each was fixed in the model. The rest come from the
alternatives that the model rejected. All of them are for the top-level
testbench with the link partner's MAC merge model.

#. ``mm_rx_disable_mid_mpacket``. Disable receive MAC merge while a
   preemptable mPacket is arriving. The rest of the mPacket is discarded,
   the frame is counted once and no data of it reaches the buffer.
#. ``mm_verify_during_plain_frame``. Let the respond arrive while a
   preemptable frame is being sent with SMD-E, and make an express frame
   ready during it. The preemptable frame finishes whole and the express
   bound is met from its end.
#. ``mm_preempt_first_unit``. With the minimum fragment at 64 bytes and at
   128 bytes, make an express frame ready within the first 64 bytes of a
   fragment. The fragment ends at the first legal point and never earlier.
   Also preempt one frame five times with hold so that the fragment count
   wraps from 3 to 0.
#. ``mm_two_losses_orphan``. Lose the final fragment of one preemptable
   frame and the SMD-S fragment of the next. The first is counted as an
   assembly error and the continuation of the second as an SMD error, and
   neither is delivered.
#. ``mm_late_respond``. Delay the partner's respond past the verify time.
   The late respond is ignored without a count, the resent verify is
   answered, and verify completes on that answer. A respond that arrives
   after verify has completed or failed is also ignored.
#. ``mm_respond_between_fragments``. Send the partner a verify while a frame
   of ours is held. Our respond goes out between the fragments and the
   partner's reassembly completes.
#. ``mm_lost_smd_s``. Corrupt and, separately, lose the SMD-S fragment of a
   preempted frame. Its continuations are dropped and counted as SMD errors.
#. ``mm_lost_middle_fragment``. Lose one continuation. The next SMD-C has the
   wrong fragment count, the frame is counted as an assembly error, and its
   later continuations as SMD errors.
#. ``mm_lost_final_fragment``. Lose the final fragment. The reassembly stays
   open until the next SMD-S, which ends it as an assembly error, and the
   new frame is delivered. Repeat with link down, receive disable and the
   partner's verify restart as the ending event.
#. ``mm_verify_restart_held``. Disable and enable transmit MAC merge at the
   partner while its frame is held. The partner counts the abort, and our
   receiver ends the reassembly on SMD-V and answers the verify.
#. ``mm_disabled_receive``. Send SMD-S and SMD-C to a port whose receive MAC
   merge is disabled. They are dropped and counted, express frames pass, and
   no respond is sent to a verify.
#. ``mm_respond_and_express``. Make a respond pending and an express frame
   ready at the same fragment boundary. The express frame goes first.
#. ``mm_failed_verify``. Use a partner without MAC merge. Verify fails after
   the limit and every frame leaves with SMD-E.
#. ``mm_link_down_mid_fragment``. Take the link down while a fragment is on
   the wire and while a frame is held. Both ends count the frame they had
   started, nothing is delivered partly, and verify restarts on link up.

FRER recovery pipeline model
============================

The recovery pipeline of ``ol_frer`` is model-checked cycle by cycle as the
design description states it (Frame replication and elimination). The model
is ``models/frer_recovery.m``. One rule firing is one clock cycle, in which
the output queue may be popped, the decide stage decides its operation with
the row from the bypass register or from the read of the cycle before, an
end record may arrive, the select stage picks the next operation and reads
the RAM as it was before this cycle's write, and the join stage may take a
result. The model holds all of the pipeline's tables: the state RAM, the
bypass register, the frame records of each context, the park registers, the
end operation queue and the output queue, with only the stalls and the
bypass that the design states.

Two ingress contexts each receive a copy of every frame of a short run of
frames, in order. A copy is good, bad, bad with a corrupted sequence number,
or lost on its path, and its fate is chosen when its result or its end
record first arrives. A context's results and end records each come in
order, a result may come before or after its own end record, and a context
has at most two results without their end records, or two end records
without their results, which fits the two frame records per context of the
model. ``ol_qm`` may withhold ``m_fwd_ready``. The reset timer is abstracted
to a time that may advance once. A stream whose last pass is older than the
current time is due for a reset, and the sweep visits the streams in turn
whenever the model chooses to force it.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - data
     - the row that the decide stage uses equals the row of a reference
       that applies every operation in decide order to a plain array, so a
       missing or wrong bypass is caught at the first stale read
   * - order
     - each context's requests leave in frame order, and at the end every
       copy that was not lost has had exactly one request
   * - no duplicate
     - a good copy of a frame is forwarded at most once, unless its stream
       was reset in between
   * - no loss
     - every frame that a recovery fed with good copies only, in the same
       decide order, would pass is forwarded good at least once, unless a
       held frame was forced out, a bad copy advanced the window or a
       corrupted number held it (decisions 1 and 7 below)
   * - tables
     - no queue overflows, an end record always finds its frame record, a
       frame never meets another frame's record, and an end operation always
       finds its open record and, for a held duplicate, its park
   * - no deadlock
     - rumur's deadlock check. A finished run starts again, so a run that
       cannot finish is reported as a deadlock

Size and run time
-----------------

Every scenario copies each frame to both contexts. The sequence space is 8,
so the runs with three frames wrap, and the history lengths are 2 and 3.

.. list-table::
   :header-rows: 1

   * - scenario
     - frames (stream, number)
     - history
     - disturbances
     - states
   * - two streams
     - (0, 7), (1, 3), (0, 0)
     - 2
     - one bad copy, one output stall
     - 214,205
   * - two bad copies
     - (0, 6), (0, 7), (0, 0)
     - 2
     - two bad copies
     - 263,772
   * - corrupted number and loss
     - (0, 6), (0, 7), (0, 0)
     - 3
     - one bad copy, possibly with its number corrupted by 3, one copy lost
     - 355,260
   * - reset timer
     - (0, 6), (0, 7)
     - 2
     - one bad copy, one step of time, one forced sweep
     - 136,423

The whole run explores 969,660 states and fires 5,280,274 rules without
error. With two verifier threads (``rumur --threads 2``, where ``make model``
takes one per hardware thread) it took 1 minute 22 seconds on the shared
8-core machine under a load average of about 4, with 2 minutes 19 seconds of
processor time. Generating and compiling the verifier took another 15
seconds.

A larger configuration, with a forced sweep in the two-stream scenario, two
bad copies that could both carry corrupted numbers, and three frames in the
reset-timer scenario, runs past the five-minute limit, so it was cut to the
scenarios above. With one verifier thread, under a load average of about
55, it stops after 2,668,823 states and 10 minutes on a good copy lost in
the two-bad-copies scenario, which the no-loss property does not excuse.
It is the lagging-window case of decision 1 below. A copy with a corrupted
number is taken in the take-any state and turns away the leading path's
next number, and its rollback restores the take-any state. The lagging
path's copy of the first number then starts the window, the leading path's
following number is 2 ahead and rogue at a history of 2, and the lagging
path's copy of it ends bad.

What the model leaves out
-------------------------

* Widths. Sequence numbers are 3 bits, ``generation`` 2 bits and
  ``pass_count`` 3 bits, which no run can wrap. The design's 16-bit numbers
  and 8-bit generation are argued in the design description.
* The counters and their RAM, and the tagless, short and non-recovery
  frames, which never touch the state. ``tb_ol_frer`` checks them.
* Configuration operations; the sweep's reset stands for them.
* Corrupted numbers together with a second bad copy, a sweep in the
  two-stream scenario, and a third frame in the reset-timer scenario, which
  the larger configuration had. A corrupted number is always 3 above the
  true one.
* More than two contexts or two frame records per context, a third copy of
  a frame, and output queues other than four entries deep with the same
  room rules as the design.
* Two contexts of one port. Each context is a port of its own, so a held
  frame is never dropped by a frame of another context. ``tb_ol_frer``
  covers both contexts of one port.
* Time. Cycles between words, header times and the 8,192-cycle tick are not
  modelled; results and end records may come in any cycle.

Decisions for the specification
-------------------------------

#. A bad copy moves the window when it is decided, before its end is known,
   as a good copy of the same number would. A path that lags the other by
   the history length or more then loses frames that a recovery seeing only
   good copies would pass, because a rollback clears only the bad frame's
   bit. When the lagging path's copy is the first one taken in the take-any
   state, the window starts behind the leading path, whose frames are then
   out of range ahead by the same skew. The history length must cover the
   path skew with one frame to spare. The model found the first case with
   two paths two frames apart and a history of 2, and the larger
   configuration found the second.
#. The first copy of a number that ended bad before its decision never
   reaches recovery, so the next good frame of its path may be the one taken
   in the take-any state, and a lagging path's copy of the earlier number
   can then be rogue. The no-loss property had to be stated against a
   recovery fed with good copies only.
#. An end record and the decision of its own frame in one cycle count as
   the end after the decision.
#. The end of a passed or held frame is an operation of the pipeline, so a
   duplicate decided between the end record and the rollback finds the
   passed frame still open and is held instead of discarded.
#. A held frame is sent ahead of the next frame of its context, dropped if
   its verdict is not in, so a context never holds two frames and requests
   stay in order. The design applies this to the next frame of the held
   frame's port in either context, which is the same rule here, because
   each context of the model is a port of its own.
#. Every operation writes its row back, so the one bypass register always
   holds the row written in the cycle before.
#. A corrupted number taken in the take-any state keeps the window when
   another frame of the stream passed before the corrupted frame ended, as
   the rollback rule says, and frames behind that window are lost. A good
   copy decided while such a frame is open can also be turned away. The
   no-loss property excuses both and nothing else about corrupted numbers,
   so a missing take-any restore is caught.

Checks of the model
-------------------

Each fault below was put into a copy of the model and run on the scenario
named, to confirm that the properties catch it. The copies are not kept in
the project. All but the take-any fault ran on the model before its
corrupted numbers were moved from 1 or 2 above the true number to 3 above
it and the no-loss excuse for them was narrowed; that change touches only
the corrupted-number scenario.

.. list-table::
   :header-rows: 1

   * - fault
     - scenario
     - result
   * - decide stage never takes the bypass register
     - two streams
     - stale row read, after 861 states
   * - duplicates never held
     - two bad copies
     - a good copy lost, after 89,202 states
   * - held frame not sent ahead of the next frame of its context
     - two bad copies
     - the passed copy's end finds the held frame's park taken by another
       frame, after 75,720 states
   * - take-any state never restored by a rollback
     - corrupted number and loss
     - a good copy lost, after 154,584 states
   * - rollback without the generation check
     - reset timer
     - not caught in 137,511 states; it only matters for a frame passed
       after a reset, which may repeat a frame anyway
   * - a decided held frame leaves with only one free output entry
     - two streams
     - not caught in 214,029 states; one stall never fills the queue at
       this size, so the room rules rest on the checker's assertions

Test cases
----------

The recovery cases in the test plan come from this model: the review's
overlapping copies with each ending of the first copy, the corrupted number
after a reset, the end before the decision (from the loss that the model
found), the held frame forced out, and the sweep against a frame of its
stream.
