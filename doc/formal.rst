Formal proofs
=============

``make formal`` proves properties that simulation reaches only by chance:
progress of the arbiters within a stated bound, the MAC merge split rule
and the shaper's credit limits. Each
proof runs under SymbiYosys, with Yosys reading the SystemVerilog through
its built-in slang front end. A harness in ``dv/formal`` instantiates the
unit, models its environment with free inputs and assumptions, and states
the property as immediate assertions. ``dv/formal/run.py`` runs the proofs
two at a time and prints each one's status and run time. A proof passes
only when sby exits 0 and reports PASS, so a failed, undecided or timed-out
proof, or one that does not build, fails the target.

Two cover checks guard against assumptions that would leave nothing to
prove. ``ol_tx_frag_cover`` reaches a split within 24 cycles, also one
that only the edited length of a frame allows, and
``ol_qm_shaper_cover`` reaches credit equal to a negative loCredit and to a
positive hiCredit within 8 cycles. An unreached cover fails the target too.

Every property is also written as a concurrent assertion in the bound
checkers (``dv/chk``), so that it is checked in every simulation.

Proofs
------

Every proof is unbounded. The k-induction proofs use the smtbmc engine in
prove mode, which checks the base case and the induction step to the depth
given. The others use ABC's property-directed reachability (``abc pdr``).

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - property
     - method
     - run time
   * - ``ol_rr_arb``
     - ``ol_rr_arb`` with 4 requesters
     - Exactly one requester is granted whenever any asks. A requester that
       has waited through 3 accepted grants to others is granted next.
     - PDR
     - under 1 s
   * - ``ol_qm_lrs``
     - ``ol_qm_lrs`` with 5 queues
     - Each channel grants exactly one of its requesters whenever any asks.
       A queue that has waited on its channel through 4 grants of that
       channel to other queues is granted next.
     - PDR
     - under 1 s
   * - ``ol_qm_shaper_sq0_7`` to ``ol_qm_shaper_sq24_31``
     - ``ol_qm_shaper`` at full size, 32 stream queues, in four runs of 8
       queues each
     - The credit of an enabled shaper lies between the loCredit and
       hiCredit that its last update used. A disabled shaper's credit is
       zero.
     - k-induction, depth 3, Bitwuzla
     - 12 to 13 s each
   * - ``ol_tx_frag_prove``
     - ``ol_tx_frag`` and ``ol_tx_emit`` at full size
     - A preemptable frame is split only after a fragment of at least
       ``64 * (1 + add_frag_size) - 4`` frame bytes and with at least 60
       frame bytes left, which with the FCS make the 64 that must remain,
       whether the rest is known from the feed or from the stored length.
       The stored length of each frame is exactly its length as sent after
       R-TAG editing and padding, or zero for a cut-through copy.
     - k-induction, depth 4, Yices
     - 2 s

The run times are the processor times that sby reports for each proof
under ``make formal``. The two cover checks take 4 s and 5 s. The whole
target used 61 s of processor time, and with two jobs it took 31 s of
wall-clock time on a machine with a load average of about 16 on 8 cores.
The cell and queue counts of ``ol_qm_shaper`` and
``ol_tx_emit`` are fixed by the shared definitions and read through no
parameter, so those units are proved at full size. The shaper's per-queue
logic is one generate loop, and each of its four runs elaborates all 32
queues but asserts only 8 of them, because one induction over all 32 did
not finish in five minutes.

Properties on internal state
----------------------------

The harnesses read a few internal registers, either because the property
is about them or because the induction needs a stronger invariant than the
property itself.

.. list-table::
   :header-rows: 1

   * - proof
     - registers read
     - use
   * - ``ol_qm_shaper``
     - ``g_sq[i].credit_reg``, ``g_sq[i].cfg_reg``
     - the credit itself, and the stored parameters, which must equal those
       committed through the command port
   * - ``ol_tx_frag``
     - ``frag_start_reg``, the stored-length FIFO ``u_lens``, its push
       ``lens_push`` and the R-TAG decision registers (``open_reg``,
       ``second_reg``, ``vlan_reg``, ``insert_reg``, ``len_kept_reg``,
       ``len_edited_reg``) of ``ol_tx_frag``, and ``p_drain_reg``,
       ``p_held_reg``, ``src_preempt_reg``, ``src_express_reg`` and
       ``phase_reg`` of ``ol_tx_emit``
     - The fragment bytes counted from the words sent equal the unit's own
       count unless the frame is being drained. No preemptable word is sent
       while its frame is drained or held. The FIFO holds the frame's
       length, exactly as sent, from its push on. Until the push the
       decision registers hold the frame's padded lengths, unedited and
       edited, and the word of the frame that comes next.
   * - ``ol_buf_free``
     - ``map_reg``, the ready queue and its pointers, ``in_flight``
     - the places of the tracked cell, and the ready queue's count, which
       must agree with its pointers and leave room for the searches in
       flight

Environment assumptions
-----------------------

Each free input models what the unit's neighbours may do. The assumptions
below restate the interface rules that the neighbours keep, and nothing
else is assumed. Every harness holds reset in its first cycle.

.. list-table::
   :header-rows: 1

   * - proof
     - assumption
     - source of the rule
   * - ``ol_rr_arb``
     - a grant is accepted only while some requester asks
     - each user accepts its grant only with a request present
   * - ``ol_qm_lrs``
     - A queue asks on one channel at a time. A channel accepts only while
       one of its queues asks, and at most one channel accepts a cycle. A
       direct dequeue serves one queue that asks on neither channel, in a
       cycle in which no channel accepts.
     - ``ol_qm_port`` splits the queues between the channels by class and
       dequeues once a cycle, express first; it dequeues directly only
       while no queue asks
   * - ``ol_qm_shaper``
     - a commit never sets a negative hiCredit or a positive loCredit
     - the shaper registers in the interface specification
   * - ``ol_tx_frag``
     - A frame holds 1 to 1,518 data bytes as received, its FCS excluded,
       and one that carries an R-TAG holds its EtherType. The two bytes at
       the R-TAG's place are ``0xF1C1`` exactly when the frame carries one.
       The frame's words are read one at a time from its start to its end
       while the stored-length FIFO has room, and one frame is read at a
       time. Its first word reaches the head only after its first word was
       read, and its last only after its last was read. The feed never
       counts more bytes after its head word than the frame still has. A
       channel's head word stays until it is taken. ``add_frag_size`` does
       not change during the run.
     - The longest tagged frame before an inserted R-TAG, the R-TAG rule
       of the interface specification, the descriptor's length of a stored
       frame before editing, the read channel, which the charge report's
       queue FIFO holds back before the stored-length FIFO fills, the path
       through the editor and the feed, and the feeds' FIFO behaviour. A
       change of ``add_frag_size`` in the middle of a frame is not covered,
       nor a frame read while the one before it is still at the head.
   * - ``ol_buf_free``
     - No more cells are taken than are offered. Only cells in use are
       returned, and the two returns of one cycle are different cells.
     - The commit decision takes only offered cells, and each cell reaches
       the free list once, from the read counts or from the release of a
       dropped frame.

In ``ol_buf_free`` a cell in use is written as one that is neither free
in the map nor in the ready queue, and one cell, free to take any value but
fixed in a run, is followed through its uses. The assertion that every
cell is in exactly one place makes the two readings of "in use" agree.

Not proved
----------

The free list of ``ol_buf_free`` has a harness (``ol_buf_free.sby``) for
the property that no cell is handed out while in use and that every cell is
in exactly one place: free in the map, in the ready queue, or in use. At the
full size of 4,096 cells its base case passes to depth 5, but the induction
step did not finish within 500 seconds, and elaboration alone takes about
two minutes. It is therefore left out of ``make formal`` and run only by
``dv/formal/run.py --all``, where it fails by time-out. The unit reads the
cell count from the shared definitions through no parameter.

The linked-list queues of ``ol_qm_port`` and the read counts of
``ol_buf_cnt`` are not proved. ``ol_qm_port`` keeps 2,048 descriptors and
40 queues in a RAM of the full size, and ``ol_buf_cnt`` keeps the counts of
4,096 cells in a 256-row RAM, with no parameter for a smaller size, and an
induction over either RAM at full size does not fit the time budget. A
parameter for the number of descriptors and queues, and one for the number
of cells in ``ol_buf_free`` and ``ol_buf_cnt``, would let all three be
proved at small sizes. Until then their order,
loss, duplication and conservation rules are checked in simulation only,
by ``ol_qm_port_chk``, ``ol_qm_chk``, ``ol_buf_cnt_chk`` and ``ol_buf_chk``.

The free count of ``ol_buf_free`` is checked in simulation only: it must
equal the cells free in the map and in the ready queue
(``a_free_count_exact``), and with the cells in use it must equal the
buffer size (``a_cells_conserved``).

Assertions in simulation
------------------------

.. list-table::
   :header-rows: 1

   * - proof
     - concurrent assertions
   * - ``ol_rr_arb``
     - ``a_done_grant_bound`` in ``ol_buf_chk``, on the arbiter of done cells
   * - ``ol_qm_lrs``
     - ``a_exp_served_bound``, ``a_pre_served_bound`` in ``ol_qm_port_chk``
   * - ``ol_qm_shaper``
     - ``a_credit_between_limits`` in
       ``ol_qm_shaper_chk``
   * - ``ol_tx_frag``
     - ``a_split_min_fragment``, ``a_split_not_last``, ``a_split_rest`` in
       ``ol_tx_chk``, and ``a_lens_exact``, ``a_lens_present`` and
       ``a_lens_room`` for the stored length
   * - ``ol_buf_free``
     - ``a_take_not_used0``, ``a_take_not_used1``, ``a_map_not_used``,
       ``a_free_count_exact`` in ``ol_buf_chk``

In the switch the done-cell arbiter accepts in every cycle with a request,
so its bound of one grant to each other channel is also a bound of 17
cycles. The selection of ``ol_qm_port`` registers its requests, so the
queue bound counts dequeues of the channel.
