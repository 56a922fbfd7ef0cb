# Olite-TSN

Olite-TSN is a nine-port Ethernet switch for automotive zonal networks: eight
line ports at 1, 2.5, 5 or 10 Gb/s behind 64-bit XGMII-style words, and a
host port with a 64-bit AXI4-Stream pair and 32-bit AXI4-Lite registers. It
runs on one 533 MHz clock and targets ASAP7. Every frame is stored once in a
shared buffer of 4,096 cells of 64 bytes and queued by reference on each of
its egress ports.

```
 XGMII rx 0..7 --> ol_rx x8 --+-- data words ----------------------> ol_buf ---> ol_tx x8 --> XGMII tx 0..7
 AXI4-Stream in -> host framer+   (18-slot wheel, 4,096 x 512 bit)    |   ^
                              +-- header --> ol_cls --> ol_frer ---> ol_qm (admission, 40 queues per port)
                              +-- tag ----------------------^         |
                                                       ol_csr: AXI4-Lite registers, counters, irq,
                                                       host framer and deframer --> AXI4-Stream out
```

## Features in this release

- Receive on every line port: XGMII decode with the start in lane 0 or 4,
  FCS check, four-byte hold-back, runt, oversize and code-error detection,
  each counted. A frame that ends before its header is due leaves no record
  and no data in the buffer, so runts cost no buffer or classification slot.
- IEEE 802.3br MAC merge on every line port: SMD classification,
  reassembly of a preemptable frame across express frames, frame and
  fragment count checks, mCRC, verify and respond, preemption at legal
  points for add_frag_size 0 to 3, hold and release, abort of a held frame
  when MAC merge leaves the active state, the standard's MAC merge
  counters. A failed verify leaves all traffic express.
- Cut-through forwarding between ports of equal rate, and from a faster to
  a slower port, for frames received express and sent on the express
  channel. At 1 Gb/s the start word goes out on the buffer's promise that
  the first data word follows in time. A frame that ends bad after its
  start leaves with an inverted FCS on the ports where it has started and
  is dropped where it has not. An express frame that starts right after a
  preemptable frame of its port is stored and forwarded on the ports and
  queues where that frame still waits for its end, so the two leave in the
  order in which they ended.
- Shared buffer with a fixed 18-slot wheel, three staging cells per
  context, head cells taken before the first commit, partial commits of
  open cells, a write bus to every read engine, two read channels per port,
  free cells returned by the last reader, and release of frames that no
  port accepted.
- Classification: 256-entry exact-match stream table, 2,048-entry four-way
  hashed FDB with learning, aging, static entries and host access through
  one read-merge-write engine, PCP to class mapping, flooding, directed host
  frames.
- IEEE 802.1CB FRER: sequence generation per stream, vector recovery with a
  history of 1 to 32, rollback of passed frames that end bad, duplicates
  held until the passed copy ends, the recovery reset timer, the standard's
  seven counters per stream read through registers, and the R-TAG editor
  in each transmit channel (insertion, replacement of the number, removal
  with padding to the minimum size), which keeps cut-through and
  preemption working.
- Admission with best-effort reserves and per-port limits, eight class
  queues and 32 stream queues per egress port, strict priority with the
  least recently served queue first within a class, separately for the
  express and preemptable channels.
- A credit-based shaper on each of the 288 stream queues, one accumulator
  each updated every cycle, charged by the bytes that the transmitter
  reports plus 20 per frame, stalled while its frame is held or the link is
  down, with loCredit and hiCredit, configured through registers. A shaped
  queue is eligible once its credit covers the charge still due for its
  frames already taken, and while it waits for that charge lower classes
  of its channel are held back, so a stream keeps its idle slope beside
  best-effort traffic.
- Transmit with fresh FCS, padding, the deficit idle count with lane 0 and
  lane 4 starts, and underrun and link-down endings.
- AXI4-Lite registers with staged table entries and commits (stream table,
  FDB, shaper parameters) whose effect on frames in flight is specified,
  32-bit frame and error counters that wrap, 64-bit byte counters read
  through a latch, drop counters per cause and admission refusals per
  kind, MAC merge and stream recovery counters, a flush command per port,
  and one interrupt with six causes whose delays are specified. Every
  counter counts every event, also several in one cycle and in the cycle
  of a read.
- A C register header, `sw/ol_switch_regs.h`, generated with
  `sw/gen_regs.py` from the register description `sw/registers.tsv`, which
  also generates the testbench's register table `dv/tb/ol_tb_regs.svh`.
  `make regs` regenerates both, and `make lint` fails when they differ from
  the description and compiles the header as C99 and C++11.
- Host stream port in both directions.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `ol_switch.f` (synthesis list) and `ol_sim.f` (with macro models) |
| `rtl/include/ol_defs.vh` | widths, record layouts and constants |
| `rtl/lib/`, `rtl/sim/` | RAM wrappers and library modules, simulation models of the ASAP7 macros |
| `dv/` | testbench, checkers, unit benches, formal harnesses, scripts, cases and mutants |
| `doc/` | interface specification, design description, test plan, design review, formal proofs, layout |
| `syn/` | timing constraints, layout settings and the layout report check |
| `sw/` | register description, its generator and the generated C header |
| `tools/` | tool-specific commands and notes (see `tools/README.rst`) |

## Building and testing

`make test` runs the regression in the simulator: the unit benches and the
top-level tests on fixed seeds with every checker bound. `make test-vl`
runs a fixed subset of the same tests in Verilator (`dv/verilator/ci_tests.txt`),
and `make test-vl-all` runs all of them there. `make lint` runs Verilator
and slang, `make elab` checks that synthesis finds no latch, loop,
undriven or multiply driven net, `make formal` runs the proofs of
`doc/formal.rst`, and `make mutants` applies each planted fault of
`dv/mutants/table.tsv` (deliberate test bugs, applied to a copy of the
RTL, never to the product) and runs its test. `.ci/run` installs what the
flow needs and runs lint, elab, test, formal and mutants.

Outside CI: `make coverage` builds the testbench with line, branch and
cover point coverage in Verilator, runs every test and reports against the
90% target; `make targets` runs the 10,000-frame shaping runs and the full
size sweep; `make synth` synthesizes the whole design at the slow corner;
`make pnr` lays out the design unit by unit, since the whole switch is
far past 40,000 cells: each of the seven units is synthesized and laid out
as its own top from one config and one SDC, `ol_rx` and `ol_tx` once for
their eight instances. It checks each unit's reports, proves each routed
netlist equal to its RTL, runs the whole synthesized netlist in the
simulator, goes on after a failing unit, prints every result and fails if
any step failed (`doc/layout.rst`). It needs the layout flow in
`FLOW_HOME`, tshark for the capture checks of the gate-level run, and
about 40 GB of free disk for its build folder.
`make model` runs the two protocol models.
`make regs` regenerates the C register header and the testbench's register
table from `sw/registers.tsv`. The tools behind each target are listed in
`tools/README.rst`.

In Verilator the runner builds the top-level testbench and each unit bench
once, and every test selects itself through `+test=` and its plusargs. Each
run starts from a random initial state (`+verilator+rand+reset+2` with the
seed of its line) with assertions on.

## Measured results

Every figure below was measured on this revision unless its line says
otherwise.

| figure | result | target | make target |
|---|---|---|---|
| regression in the simulator | 149 runs (unit benches and top-level tests): 148 passed, 0 failed, 1 listed known failure (`ct_latency_rtag.55`) | every test passes | `make test` |
| Verilator subset | not run on this revision (its top-level build took 26 CPU-minutes to translate, then about 640 C++ files to compile); 19 of 19 at an earlier release | every test passes | `make test-vl` |
| cut-through latency, every equal-rate port pair at every wheel phase (`ct_latency`) | 1 Gb/s 50, 2.5 Gb/s 64, 5 Gb/s 57, 10 Gb/s 54 cycles worst | at most 64 cycles | `make test` |
| cut-through latency at the transmit strobe and wheel phase corners (`ct_latency_corner`) | 1 Gb/s 59, 2.5 Gb/s 64 cycles worst | at most 64 cycles | `make test` |
| cut-through latency on an R-TAG removal port (`ct_latency_rtag`) | 10 Gb/s 57, 5 Gb/s 64 cycles worst; 2.5 Gb/s at least 75 and 1 Gb/s up to 117 | at most 64 cycles | `make test` |
| express start behind saturated preemptable queues (`mm_express_bound`), worst against the model's bound | add_frag_size 0: 38 of 64, 1: 75 of 92, 2: 62 of 119, 3: 64 of 146 cycles | bound plus 8 cycles | `make test` |
| shaped stream rate, unit bench of the shapers (`tb_ol_qm_shaper`, 10,000 frames each of 64, 65, 71, 72, 512 and 1,522 bytes, and one 64-byte stream at 75% of the line against best effort) | within 0.005% of the idle slope for the six sizes and 0.06% for the 75% stream, bursts within hiCredit | within 0.5% | `make test` |
| shaped stream rate at the top level, 3/4 of 10 Gb/s beside best-effort frames (`cbs_rate`, and `cbs_sizes` over 3,500 frames of 64 to 72 bytes, 600 of 512 and 200 of 1,522) | `cbs_rate` -0.315%; `cbs_sizes` 64 bytes -0.279%, 65 bytes +0.088%, 71 bytes +0.316%, 72 bytes +0.007%, 512 bytes -0.002%, 1,522 bytes -0.124% | within 0.5% over 10,000 frames | `make test` |
| the same over 10,000 frames (1,700 of 512 and 600 of 1,522 bytes) | not run on this revision; at an earlier release 64 bytes -0.030% and -0.024%, 65 bytes +0.077%, 71 bytes +0.061%, 72 bytes -0.084%, 512 bytes -0.009%, 1,522 bytes +0.009% | within 0.5% | `make targets` |
| shaped stream bursts (`cbs_burst`, `cbs_rate`) | longest back-to-back runs 2, 6, 3 and 11 frames against bounds of 2, 6, 3 and 11 from hiCredit | within hiCredit | `make test` |
| stream frames lost with eight line ports receiving back-to-back 65-byte frames at 10 Gb/s and the host port saturated (`loss_b2b65`) | none lost; best-effort copies refused are counted in `ADM_DROP` | none lost | `make test` |
| back-to-back 64-byte frames, egress rate against ingress line rate (`b2b64`) | 99.99% over the 2,000 frames of the test; 100.00% over 20,000 (`+b2b_frames=20000`) at an earlier release; the egress start lags its ingress start by 68 to 79 cycles throughout (first 69, last 78), so the shortfall is the measurement window | 100% | `make test` |
| formal proofs (`doc/formal.rst`) | 9 of 9 pass, all unbounded: arbiter and least-recently-served bounds, shaper credit limits, MAC merge split rule with 64 bytes left, and two covers | every proof passes | `make formal` |
| planted faults (mutants) killed by their test or proved equivalent | 42 rows (deliberate test bugs, each applied to a copy of the RTL): 33 killed, 3 proved equivalent from reset, none waived, 6 survivors listed in `dv/mutants/known_survivors.txt` | every row, at most two waived | `make mutants` |
| worst setup slack at the slow corner, 533 MHz, ideal clocks, per unit, whole-design synthesis | `ol_rx` -176.9 ps, `ol_buf` -162.4 ps, `ol_tx` -149.0 ps, `ol_csr` -3.7 ps, `ol_qm` +2.5 ps, `ol_frer` +3.5 ps, `ol_cls` +124.6 ps | 0 ps or more | `make synth` |
| worst setup slack by the layout estimate, the same run | +15.0 ps; 1,440,612 cells, 271,900 registers | 0 ps or more | `make synth` |
| unit layouts at 533 MHz, WC and BC (`doc/layout.rst`) | `ol_qm`, `ol_frer`, `ol_cls`, `ol_csr`, `ol_tx` and `ol_rx` pass every check (setup at WC +10.9, +186.3, +86.8, +217.3, +82.0 and +338.9 ps, no DRC violation, every net routed, equal to the RTL; all but `ol_qm` laid out at earlier revisions on RTL unchanged since); `ol_buf` misses setup at WC by 37.2 ps on 62 endpoints, with every net routed and no DRC violation, its equivalence not run; `make pnr` as a whole not run on this revision | no negative slack, no violation, every net routed, equal | `make pnr` |
| gate-level simulation of the whole synthesized netlist | `smoke` passes with its capture checks, and from unknown state every valid, ready and interrupt output is known and low from the third clock of reset | passes | `make pnr-gls` |
| line and branch coverage of `rtl/` | not measured on this revision; last measured 82.1% of lines and 88.1% of branches, before MAC merge, recovery and shaping | 90% | `make coverage` |
| CI time (`.ci/run` on a clean clone, 8 cores) | 55 minutes (3,318 s) on a clean clone of this revision's RTL and tests, every step passing, with no layout beside it; 26 minutes at an earlier revision with one equivalence check beside it | about half an hour | `.ci/run` |

## Known issues

Each line is a failing test, a missed target, a weakness found by reasoning
or a feature not built yet.

- The clock is not met in whole-design synthesis (`make synth`, slow
  corner, ideal clocks). Worst paths: `ol_rx` -176.9 ps (the reassembly's
  rest flags into the hold-back FIFO), `ol_buf` -162.4 ps (a context's
  pending read register into the release walk count), `ol_tx` -149.0 ps
  (the `m_tx_ready` input into the emitter's gap count), `ol_csr` -3.7 ps
  (a transmit byte increment into its byte counter). These figures
  come from the ideal-clock report, whose high-fanout nets are not yet
  buffered, while the layout estimate of the same run meets the clock with
  +15.0 ps. Synthesis gives the same figures when it runs one revision
  again, but a change in one unit can move the figures of units whose RTL
  did not change by 100 ps or more.
- Unit layouts (`make pnr`, which therefore fails): `ol_buf` misses setup
  at WC by 37.2 ps on 62 endpoints. Every failing path starts at an input
  port (the descriptor and data inputs and `rst`) and carries the 563 ps
  input delay and the hold buffers that the 0 ps minimum input delay
  needs. Registering those inputs would move the descriptor handshake by
  a cycle against a cut-through latency already at its limit, and was not
  done. Its routed netlist was not proved equal, and `make pnr` was not
  run end to end on this revision.
  Unit ports are timed with 30% of the period for the logic outside and a
  0 ps minimum delay. No release is tagged.
- Cut-through latency on an R-TAG removal port misses 64 cycles at 2.5 and
  1 Gb/s (`ct_latency_rtag.55`, after two attempts): such a copy needs each
  word one word time later. Giving it the early start promise without an
  extra word of margin underran at 1 Gb/s at cell boundaries.
- An express frame that starts right after a preemptable frame of its port
  waits for that frame's last cells at the write slots: its start word can
  be offered up to 60 cycles after it entered the buffer instead of 45 (a
  frame cut short by the express start), which adds up to 15 cycles of
  cut-through latency; no test measures this case. An express frame that
  preempts a preemptable frame while a closeable cell of that frame is
  still staged after the express frame's first cell has become complete
  can have a word of its second cell offered 61 cycles after it entered,
  so a 10 Gb/s cut-through copy can run dry. Found by reasoning; no test
  reaches the second case.
- A preemptable context's staging can need a fourth cell: a 129-byte
  preemptable frame split at ingress after its first cell by a two-cell
  express frame, whose cells take the port's next two write slots, followed
  by another preemptable frame (`tb_ol_buf` seed 5, not in the regression).
  Not reached by a top-level test.
- No test checks the channel that a copy already waiting in its queue
  takes after a write of `MM_PRE_MASK` (`mm_mask_held_c2` and
  `mm_mask_held_sq` write it while a copy waits, and check order but not
  the channel), nor the first cycle in which the channel selectors work
  with the written mask. Assertions tie the cut-through decision to the
  control block's mask from the first cycle of `s_axil_bvalid`, and check
  a queue port's channel map against the mask at that port, but none
  checks that the port's mask is the control block's. Found by reading the
  tests.
- A queue held back from the express channel while an earlier frame of it
  is outstanding on the preemptable channel lets lower express classes go
  first. Nothing holds back the other direction (a class that becomes
  preemptable while an earlier frame of its queue is on the express
  channel); order there rests on the transmitter serving express first.
  Found by reasoning.
- A cut-through frame followed on its ingress context by another frame
  less than 42 cycles after its own start (express frames under about 80
  bytes back to back at 10 Gb/s) has its start gate released by the next
  frame's start, at least 36 cycles after its start word entered the
  buffer instead of 42. Found by reasoning; no test drives it.
- `RX_DROP_BACKLOG` and `ADM_DROP_CELL` are checked only to stay zero: the
  first needs classification held back by queue management, which no
  port-level stimulus provokes, and the second needs the buffer to empty
  between a frame's start and its admission.
- FRER: a duplicate held for a passed copy still arriving is dropped if the
  next frame of its port arrives first, and a third overlapping copy of
  one sequence number is discarded; each loses a good frame when the first
  copy then ends bad (`frer_lost_forced`, `frer_lost_third` check
  the specified loss). A held duplicate that itself ends bad is counted as
  discarded and its number is later counted lost, which the specification
  does not state. Recovery needs a history length larger than the path
  skew (`doc/model.rst`). A recovery counter copy does not include an
  event still in the unit's event queue.
- A store-and-forward copy admitted while a flush of its egress port runs
  is enqueued at its frame's end record, which can come after the flush has
  finished, and it is then sent. Found by review.
- An egress port that removes R-TAGs from back-to-back 69-byte frames needs
  about 0.5% more read slots than the wheel gives it (design review row
  21).
- A stomped copy of a frame cut short before its last four bytes reached
  the buffer is padded with zeros in their place.
- No top-level test cuts short a frame that still owes its header records;
  only a scratch receive bench covered it.
- Verilator runs are not in CI, because the top level's Verilator build
  alone (26 CPU-minutes of translation, then about 640 C++ files) does not
  fit the CI budget beside the simulator regression. The tests added since
  the last Verilator run have run only in the simulator.
- Coverage was not measured on this revision and `make coverage` is not in
  CI: its Verilator build of the top level with coverage took longer than
  the CI budget. The covergroups of the test plan's cover points exist, but
  shaper limits reached are not sampled, and no run has yet shown which
  bins are hit.
- Six mutants survive (`dv/mutants/known_survivors.txt`): the FDB hash's
  shifted-in bit (14, a changed hash that only moves bucket placement),
  and five reset values, of the stream match valid flag (7), the buffer's staging final flags (21), and the receive decoder's
  preemptable and odd-word flags and the packer's truncation flag (39, 19,
  42). For 19, 39 and 42 the equivalence check at their own module finds a
  difference with free inputs, and no test or proof at an enclosing module
  has decided them. Row 21 is equivalent inside `ol_buf` by a reading of
  the code, but the equivalence check of `ol_buf` gives no answer in
  600 s, so it is not waived. Rows 12 and 27 are caught only by checker
  assertions inside `ol_buf`, since neither fault changes what leaves it
  beyond the cell numbers handed out. The same-group bypass of the free
  list that row 12 changes is never used, because the in-flight masks
  already keep a group out of the search while its picks are in flight
  (no use in 69,674 searches of `tb_ol_buf` seed 1).
- The free cell list, the read counts and the linked-list queues are not
  formally proved: they have no size parameter, and the full-size proofs
  do not fit the time budget. Their rules are checked by assertions in
  simulation.
- A cut-through copy taken from its queue one or two cycles before its
  frame ends bad is sent and stomped, although none of it has left.
- Queue management keeps one bit per head cell (4,096 flops) for the end
  status of frames.
- A fanout-zero frame is released one cell every two cycles by a single
  walker, so several released frames queue behind each other.
