# Nanyuki-FEC

Nanyuki-FEC is the forward error correction of one coherent subcarrier, in
both directions. The transmit side encodes 64-bit information beats into
frames of a rate-compatible QC-LDPC code (nine rates from 2/3 to 6/7) and
sends 16 coded bits a cycle. The receive side takes 16 five-bit LLRs a cycle,
finds the frames, decodes each with up to eight layered min-sum iterations and
releases it a fixed time after its last LLR. An estimator measures Es/N0 from
the LLRs and asks the far end for a rate through our own frame headers.

```
 s_info (AXI4-S 64b) --> nyk_enc ---------------------------------> m_code (16b)
                           ^    ^ our request        peer's request
                           |    +----------- nyk_est <------+
                           |                   ^   ^        |
 s_llr (16 x 5b) -----> nyk_sync --columns--> nyk_buf <--> nyk_dec
                           |                   |  4 buffers, release timers
                           |                   v
                           |                nyk_out --> m_info (AXI4-S 64b + tuser)
 s_axil (AXI4-Lite) --> nyk_csr  (policy, thresholds, counters, irq)
```

## Features

- One 600 MHz clock, synchronous reset, Verilog-2005 RTL with the lifting
  size as a parameter (`LIFT` = 256 for the product, 32 for layout).
- Protograph QC-LDPC code with 24 information columns, a 4-row dual-diagonal
  core (rate 6/7) and 8 extension rows (down to rate 2/3), 107 circulants,
  girth 6 (`doc/code.rst`).
- 128-bit header with an alignment word (complemented in fill frames) and two
  CRC-protected control words carrying the rate, a four-frame countdown and
  the rate request. Frame-synchronous scrambling of the code bits, and fill
  frames whose payload runs on from an x^23 + x^18 + 1 sequence.
- Hunt at all 16 lane offsets, lock after three good headers, loss after
  five misses, soft combining of the control words, and every frame's length
  checked against the next alignment word, so that neither a lost
  announcement nor a false CRC pass can cut a frame at the wrong place.
- Four frame buffers with exclusive ownership, a fixed release time
  L(e) = 2F(e) + 128 after each frame's last LLR, and a fixed final-check
  slot for every frame.
- Layered normalized min-sum decoder (factor 0.75, 6-bit messages stored
  compressed, 8-bit posteriors kept in their last rotation), two write lanes,
  a per-column scoreboard, earliest-deadline-first interleaving of up to three
  frames, exact early stop.
- Es/N0 estimator from LLR magnitude histograms with a scale tracker and a
  two-input correction table, computed by a sequenced datapath with one
  narrow multiplier, and a recommender with programmable thresholds and
  hysteresis that drives our request.
- AXI4-Lite registers, counters with snapshot, sticky events and an
  interrupt. The software header is `sw/nyk_fec_regs.h`.

The specification is `doc/interface.rst`. The design note with the unit
interfaces is `doc/architecture.rst`, and the estimator is specified in
`doc/estimator.rst`. Synthesis results are in `doc/timing.rst`, layout in
`doc/layout.rst`, netlist runs in `doc/gatelevel.rst`, proofs in `doc/formal.rst`, the review table in
`doc/design_review.rst` and the test plan in `doc/test_plan.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared include `nyk_defs.vh`, file lists `nyk_fec_z256.f` and `nyk_fec_z32.f` (one per shipped build) |
| `dv/` | top-level testbench (`tb/`), unit benches (`unit/`), bound checkers (`checkers/`), trace checks (`scripts/`), test inputs (`tests/cases/`), mutants (`mutants/`), coverage lists (`coverage/`) |
| `formal/` | proofs of ownership, order, scoreboard, progress and output properties |
| `model/` | NumPy reference model (`nyk/`), code table and its checks, schedule model, protocol models (`murphi/`) |
| `doc/` | specification, design note, code, estimator, design review, test plan, models, accuracy, timing, layout, proofs |
| `syn/` | timing constraints, layout settings and report check, the ASAP7 view of the RAM wrapper and its macro map (`syn/macros.rst`) |
| `sw/` | register header |
| `tools/` | commands of the team's synthesis, simulation, layout and equivalence tools (see `tools/README.rst`) |

Three generated constant tables are committed with their generators:
`rtl/nyk_code_table.v` from `model/code_table.txt` by
`model/gen_code_table.py`, `rtl/nyk_est_table.v` by `model/gen_est_table.py`
and `rtl/nyk_enc_fill_table.v` by `model/gen_fill_table.py`.

## Running

The test command is

```
make test
```

which runs every registered test (`dv/tests/suite.d/*.txt`) and ends with a
`N passed, N failed` line. CI (`.ci/run`) runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`. Other
targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | the synthesis tool's lint: no latch, loop, undriven or multiply driven net, and no warning outside its waiver list |
| `make test` | unit, model and top-level tests on fixed seeds |
| `make coverage` | the suite again with Verilator line and branch coverage, merged over both sizes, and the test plan's cover points |
| `make formal` | the SymbiYosys proofs (`doc/formal.rst`) |
| `make mutants` | the mutants of the units whose own tests pass |
| `make model` | the Murphi protocol models (outside CI, needs the Debian package rumur) |
| `make accuracy` | decoder and estimator accuracy runs of the model (outside CI, about 30 minutes) |
| `make synth` | synthesis of the full-size design at 600 MHz on ASAP7 (outside CI, about 4 minutes) |
| `make pnr` | synthesis and layout of each unit at LIFT = 32 on ASAP7 at the slow and fast corners, with a check of the reports (outside CI, about 10 minutes) |
| `make equivalence` | equivalence of one routed unit with its RTL (`EQUIV_UNIT`, default `nyk_out`, outside CI) |
| `make gatelevel` | synthesis of the whole top at LIFT = 32 and top-level cases on the netlist in the second simulator from unknown values (outside CI, under a minute) |

Python 3 with NumPy, Verilator 5, slang, SymbiYosys and the tools named in
`tools/` are needed.

Coverage is counted over the RTL files alone: the testbench, the checkers
and the three generated tables are left out, and any excluded line stands in
`dv/coverage/exclusions.txt` with its reason. Verilator counts a line point
for each block of statements and a branch point for each arm of an `if` or
conditional expression.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput at Z = 256, every rate held in turn (8 to 0 and 0 to 8), jumps between 2/3 and 6/7, random rate changes | 16 LLRs a cycle, no frame dropped, eight iterations on every frame | 254 frames over seven tests, every one delivered with eight iterations, none stopped or dropped | `make test` (`top_thru_*`) |
| Release latency at Z = 256 | L(e), 1,040 at 6/7 to 1,296 at 2/3, identical for every frame of a rate | exactly L(e) for every frame at each of the nine rates (1,040, 1,072, ..., 1,296) | `make test` (`top_thru_down_z256`, `top_thru_up_z256`) |
| Decode slack before R - 200 at Z = 256 | positive, and at least the schedule model's for the same traffic | at least 123 cycles, never below the model's figure for the same frame | `make test` (`top_thru_*`) |
| Decoder schedule slack, eight iterations on every frame (lone, steady, steps, random rate changes) | positive | at least 141 cycles | `make test` (`schedule_budget`) |
| Fixed-point decoder penalty at FER 1e-2, 2/3 | at most 0.2 dB | 0.04 dB | `make accuracy` |
| Fixed-point decoder penalty at FER 1e-2, 4/5 | at most 0.2 dB | 0.02 dB | `make accuracy` |
| Fixed-point decoder penalty at FER 1e-2, 6/7 | at most 0.2 dB | 0.00 dB (curve shallow, about 0.1 dB uncertain) | `make accuracy` |
| Estimator error from one frame, 6 to 16 dB, scale 0.7 to 1.4, after 64 settling frames | within 0.3 dB | worst 0.25 dB over 11,000 frames | `make accuracy` |
| Estimator, recommender and our REQUEST at the top level | bit-exact with the model | 2,294 estimates, 4,945 ESTIMATE reads, 993 OUR_REQUEST reads and 2,681 REQUEST fields over 44 tests, no mismatch | `make test` (every `top_` test) |
| Idle-source estimate at Z = 256, 7 to 14 dB, scale 0.7 to 1.4 | within 0.3 dB | worst 0.18 dB over 183 frames | `make test` (`top_idle_*_z256`) |
| Closed rate loop, the far end following our request | every far-end frame delivered on time at its rate | 522 frames, none lost, over 22 far-end rate changes | `make test` (`top_loop_*`) |
| Setup slack at 600 MHz, slow corner, full size, by the layout estimate | at least 0 ps | +3 ps (472,797 cells, 169,466 um2) | `make synth` |
| Worst setup slack after layout, LIFT = 32, slow / fast corner | at least 0 ps | +163.7 ps (`nyk_est`) / +591.0 ps (`nyk_dec`) | `make pnr` |
| Worst hold slack after layout, LIFT = 32, slow / fast corner | at least 0 ps | +46.0 ps / -5.3 ps (`nyk_sync`), every other unit at least +6.7 ps | `make pnr` |
| Routing after layout, LIFT = 32 | every net routed, no router DRC violation | every net routed and no violation in all seven units | `make pnr` |
| Cells and area after layout, LIFT = 32 | none set | 244,501 cells, 42,664 um2 over seven units | `make pnr` |
| Synthesized netlist at LIFT = 32 in top-level cases, started from unknown values | every trace check passes and every control output is known after reset | `top_smoke_loopback` and `top_reset` pass on the 166,225-cell netlist, and all 17 LIFT = 32 top-level cases give traces identical to the RTL's | `make gatelevel` |
| Routed units equal to their RTL | every unit | all seven units, register files compared at their pins | `make equivalence` |
| Line and branch coverage of the RTL, both sizes merged | at least 90% each, every cover point hit | 99.0% of lines (494 of 499), 99.4% of branches (789 of 794), no exclusion, every cover point and checker cover property hit | `make coverage` |
| Proofs of ownership, order, scoreboard, progress, register response and output flag | every property proved | six proofs unbounded (k-induction or PDR) at LIFT = 32, the check engine's flag bounded at depth 47, enough for one whole check at rate 0 only | `make formal` |
| Mutants (30 one-line faults, deliberate test bugs applied to copies) | all killed or proved, at most two waived | 22 killed, 8 proved equivalent at the ports that read them, none waived | `make mutants` |

A clean clone runs `.ci/run` in about 10 minutes on 8 cores: `make lint`
8 s, `make elab` 1 s, `make test` 130 s, `make coverage` 315 s and
`make mutants` 137 s one after the other, with `make formal` (590 s, most of
it the bounded check-engine proof on one core) running alongside them.

The synthesis figure is an estimate (`doc/timing.rst`). The layout is made
unit by unit at LIFT = 32 (`doc/layout.rst`), because the whole top at that
size has 163,353 cells.

## Known issues

| Item | Reason |
|---|---|
| Hold at the fast corner in `nyk_sync` | After layout on the final RTL a register that feeds itself through its enable misses hold at `BC` by 5.3 ps (best of the runs -0.1 ps), because the hold repair runs out of buffers. The 50 ps clock uncertainty applies to hold as well. |
| Layout unit by unit | There is no top-level assembly of the seven units and no layout at LIFT = 256, so paths between units are timed only through the port budgets. |
| Small synthesis margin | The whole design meets 600 MHz by 3 ps in the estimate. In their own unit runs the border flops `check_uncorrectable`, `check_bits` and `decode_done_stopped` of `nyk_dec` and `chk_rd_post_a` of `nyk_buf` are negative (-14.1 ps at worst), although every path across the whole design has at least +3 ps. |
| Gate-level runs | Zero delay only, without the bound checkers (they bind to RTL internals), with our own register-file models (`syn/macros.rst`), and from unknown values only, because neither a Verilator build of the netlist nor a random two-state start finished in reasonable time. |
| Frames in DECODE | The corner case of a step from 2/3 to 6/7 puts three frames inside their decode windows at once, but DECODE itself never holds more than two, because the oldest frame finishes its eight iterations before the third closes. |
| Late close below full size | At Z below 256 a locked frame closes only when the next burst's header arrives, several hundred cycles after its stamp, so frames can be stopped at R - 200 after about six iterations, and with EARLY_STOP off every frame is. The specification allows it and the rate tests that need eight iterations run at Z = 256. |
| Last frame before the line stops | A frame closes only once the position of the next header has been tested, so the last frame before the line goes quiet is delivered only when the line resumes (or at full size, when 128 more beats have arrived). |
| Estimator frame-end filter | Legal traffic no longer brings two frame ends within 128 cycles, so the filter that ignores them is driven by the unit bench only (`est_close_ends`). |
| Estimator lock delay | The delay from the third good header to `rx_locked` is not specified, so the top-level estimator check fits one value from 1 to 16 cycles per segment. |
| Proof gaps | The check engine's flag is proved at rate 0 only, because a proof deep enough for rate 8 (depth 63) does not fit the run time. The decoder's drain after its deadline, the write lanes and the rate term of the release time are not proved, and the buffer proofs assume that no write control comes in the cycle of its frame's `decode_done`, which the decoder checker asserts in simulation (`doc/formal.rst`). |
| Not driven | Counter saturation (2^32 events), a reset while an AXI4-Lite access is in flight, and follow mode across a reset. Our transmitter's reaction to a new far-end request is checked only within a 256-cycle window, and the loop tests run in Verilator only. |
