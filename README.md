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
  is dropped where it has not.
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

Not built yet: formal proofs, layout and equivalence checking (see the
known issues below).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `ol_switch.f` (synthesis list) and `ol_sim.f` (with macro models) |
| `rtl/include/ol_defs.vh` | widths, record layouts and constants |
| `rtl/lib/`, `rtl/sim/` | RAM wrappers and library modules, simulation models of the ASAP7 macros |
| `dv/` | testbench, checkers, unit benches, scripts, cases and mutants |
| `doc/` | interface specification, design description, test plan, design review |
| `syn/` | timing constraints and layout settings |
| `sw/` | register description, its generator and the generated C header |
| `tools/` | tool-specific commands and notes (see `tools/README.rst`) |

## Building and testing

`make test` runs the regression in the simulator: the unit benches and the
top-level tests on fixed seeds with every checker bound. `make test-vl`
runs a fixed subset of the same tests in Verilator, and `make test-vl-all`
runs all of them there. `make coverage` runs every test in Verilator with
line coverage and reports line and branch points of `rtl/`. `make lint`
runs Verilator and slang, `make elab` checks that synthesis finds no latch,
loop, undriven or multiply driven net, and `make synth` synthesizes the
whole design at the slow corner. `make mutants` applies each planted fault
of `dv/mutants/table.tsv` to a copy of the RTL and runs its test, and `make
model` runs the two protocol models (outside CI). `make regs` regenerates the
C register header and the testbench's register table from
`sw/registers.tsv`. `.ci/run` installs what
the flow needs and runs lint, elab, mutants, test and test-vl. The tools
behind each target are listed in `tools/README.rst`.

In Verilator the runner builds the top-level testbench and each unit bench
once, and every test selects itself through `+test=` and its plusargs. Each
run starts from a random initial state (`+verilator+rand+reset+2` with the
seed of its line) with assertions on. The whole Verilator regression does
not fit CI beside the simulator regression, so CI runs `make test-vl`, the
fixed subset in `dv/verilator/ci_tests.txt` (short top-level tests that use
every testbench model, five replays, and the CRC and classification unit
benches), and `make test-vl-all` and `make coverage` run every test.
Coverage leaves out the testbench and the macro models in `rtl/sim`, and
`dv/verilator/coverage.vlt` gives the reason for each.

## Measured results

| figure | result | target | make target |
|---|---|---|---|
| regression in the simulator | 97 passed, 0 failed, 2 known failing (14 unit bench runs, 85 top-level runs) | every test passes | `make test` |
| cut-through latency, every equal-rate port pair at every wheel phase (`ct_latency`) | 1 Gb/s 50, 2.5 Gb/s 64, 5 Gb/s 57, 10 Gb/s 54 cycles worst | at most 64 cycles | `make test` |
| cut-through latency on an R-TAG removal port (`ct_latency_rtag`) | 10 Gb/s 57, 5 Gb/s 64 cycles worst; 2.5 Gb/s at least 75 and 1 Gb/s up to about 118 (the test stops at its error limit) | at most 64 cycles | `make test` |
| express start behind saturated preemptable queues (`mm_express_bound`), worst against the model's bound | add_frag_size 0: 47 of 61, 1: 55 of 88, 2: 92 of 116, 3: 75 of 143 cycles | bound plus 8 cycles | `make test` |
| shaped stream rate, unit bench of the shapers (`tb_ol_qm_shaper`, 10,000 frames each of 64, 65, 71, 72, 512 and 1,522 bytes, and one 64-byte stream at 75% of the line against best effort) | within 0.009% of the idle slope for the six sizes and 0.06% for the 75% stream, bursts within hiCredit | within 0.5% | `make test` |
| shaped stream rate at the top level, 3/4 of 10 Gb/s with best-effort frames of 64 to 1,522 bytes on the same port (`cbs_rate`, `cbs_sizes`) | 64 bytes -0.030% (`cbs_rate`) and -0.024%, 65 bytes +0.077%, 71 bytes +0.061%, 72 bytes -0.084% over 10,000 frames each; 512 bytes -0.009% over 1,700 frames and 1,522 bytes +0.009% over 600 frames | within 0.5% over 10,000 frames | `make test` |
| shaped stream bursts (`cbs_burst`, `cbs_rate`) | longest back-to-back runs 2, 6, 3 and 11 frames against bounds of 2, 6, 3 and 11 from hiCredit; 1,165 bytes above the slope against 1,477 allowed | within hiCredit | `make test` |
| stream frames lost with eight line ports receiving back-to-back 65-byte frames at 10 Gb/s and the host port saturated (`loss_b2b65`) | 0 of 2,959; 2,254 best-effort copies lost, each counted in `ADM_DROP` | none lost | `make test` |
| back-to-back 64-byte frames, egress rate against ingress line rate (`b2b64`) | 99.99% | 100% | `make test` |
| worst setup slack at the slow corner, 533 MHz, ideal clocks, per unit | `ol_frer` -237.2 ps, `ol_cls` -216.9 ps, `ol_qm` -171.5 ps, `ol_rx` -145.1 ps, `ol_tx` -120.6 ps, `ol_buf` -103.0 ps, `ol_csr` +24.0 ps; +8.7 ps by the layout estimate; 1,361,669 cells | 0 ps or more | `make synth` |
| planted faults (mutants) killed by their test | 29 of 30, the other one waived as equivalent | 30 of 30, at most two waived | `make mutants` |
| Verilator regression | CI subset (16 top-level runs and 3 unit bench runs) 19 of 19 pass at this revision; every test at the previous release: 72 passed, 0 failed, `ct_latency_rtag.55` and `cbs_rate` failing as in the simulator then, the three shaper bench runs stopped unfinished, no run differing from the simulator | every test passes | `make test-vl`, `make test-vl-all` |
| line coverage of `rtl/` (Verilator line points) | 82.1%, measured before MAC merge, recovery and shaping were added | 90% | `make coverage` |
| branch coverage of `rtl/` (Verilator branch points) | 88.1%, measured at the same revision | 90% | `make coverage` |

## Known issues

Each line is a failing test, a missed target, a weakness found by reasoning
or a feature not built yet.

- The clock is not met (fourth whole-design figures, `make synth` on this
  revision). At the slow corner with ideal clocks the worst slack per unit
  is `ol_frer` -237.2 ps (a context register to a context's write pointer),
  `ol_cls` -216.9 ps (from the same `ol_frer` register), `ol_qm` -171.5 ps
  (a shaper's idle flag to its credit), `ol_rx` -145.1 ps (the receive end
  check to its event register), `ol_tx` -120.6 ps (a read engine to the
  transmit staging word) and `ol_buf` -103.0 ps (a read engine's late take
  to its cell register); `ol_csr` meets it with +24.0 ps, and the layout
  estimate gives +8.7 ps. The paths fixed since the third run (`ol_rx`
  header record, `ol_buf` free count, emitter) no longer limit, but units
  that were not changed moved by up to 250 ps between runs, so single
  figures carry that much noise. The three earlier attempts missed by
  109.7, 212.2 and 296.7 ps.
- The best-effort limit admits too many copies (`adm_be_limit`): a port's
  cells in use count a copy's cells from the write slot that takes them,
  which comes after admission, so copies admitted back to back pass
  `PORT_BE_LIMIT` (22 admitted against a limit of 20 one-cell copies).
- Cut-through latency on an R-TAG removal port misses 64 cycles at 2.5 and
  1 Gb/s (`ct_latency_rtag.55`): such a copy needs each word one word time
  later and gets no early start promise. This is the second attempt at the
  latency target, after which 1 Gb/s on other ports meets it.
- Worked out from the RTL, the cut-through latency can reach 65 cycles at
  1 Gb/s and 68 at 2.5 Gb/s in rare combinations of transmit strobe phase
  and slot timing that `ct_latency` does not produce. Queue management's 7
  cycles from admission answer to descriptor leave this gap.
- An egress port that removes R-TAGs from back-to-back 69-byte frames needs
  about 0.5% more read slots than the wheel gives it, so such a port falls
  behind its line rate (design review row 21).
- The whole Verilator regression last ran at the previous release, where
  it matched the simulator (72 passed, the known failures alike); at this
  revision Verilator runs the CI subset (`make test-vl`).
- Counters: the high half of a byte counter is exercised only at zero,
  because simulations send far less than 4 GiB; `RX_DROP_FULL`,
  `RX_DROP_BACKLOG` and `ADM_DROP_CELL` are checked only to stay zero. A
  recovery counter copy does not include an event that `ol_frer` has
  decided but still holds in its event queue; the next copy does.
- FRER: a duplicate held for a passed copy still arriving is dropped if the
  next frame of its own context arrives first, and a third overlapping copy
  of one sequence number is discarded; each loses a frame only if the first
  copy then ends bad. Recovery needs a history length larger than the path
  skew (doc/model.rst). `frer_timer_frame` decides frames throughout the
  reset window, but the ports do not show whether a decision fell in the
  very cycle of the sweep reset.
- The interface specification leaves these mode changes without a stated
  outcome, and no test covers them: when channel selection sees MAC merge
  active after the link comes up, whether hold set before MAC merge becomes
  active counts in `MM_HOLD`, `PORT_CTRL.tx_en` cleared while a frame is
  held, `MM_PRE_MASK` cleared for the class of a held frame,
  `add_frag_size` changed during a preemptable frame, `MM_CTRL.rx_en` set
  during an mPacket, and MAC merge disabled while a verify or respond is on
  the line.
- `b2b64` measures 99.99% of line rate where an earlier revision measured
  100.00%; the cause is not known.
- A cut-through copy taken from its queue one or two cycles before its
  frame ends bad is sent and stomped, although none of it has left.
- Queue management keeps one bit per head cell (4,096 flops) for the end
  status of frames, and the shapers grow it to about 500,000 cells.
- Coverage is below the requirement and was not measured at this revision.
  Formal proofs are not built.
- `size_sweep` runs each frame size at one of the 18 wheel phases. Every
  size at every phase is its `+full_sweep` option, which is not run in CI.
- A fanout-zero frame is released one cell every two cycles by a single
  walker, so several released frames queue behind each other.
- Layout, equivalence checking and gate-level simulation (`make pnr`) are
  not built.
