# Nanyuki-FEC

Nanyuki-FEC is the forward error correction of one coherent subcarrier, in
both directions. The transmit side encodes 64-bit information beats into
frames of a rate-compatible QC-LDPC code (nine rates from 2/3 to 6/7) and
sends 16 coded bits a cycle. The receive side takes 16 five-bit LLRs a cycle,
finds the frames, decodes each with up to eight layered min-sum iterations and
releases it a fixed time after its last LLR. An estimator measures Es/N0 from
the LLRs and asks the far end for a rate through our own frame headers.

```
 s_info (AXI4-S 64b + start mark) --> nyk_enc --------------------> m_code (16b)
                           ^    ^ our request        peer's request
                           |    +----------- nyk_est <------+
                           |                   ^   ^        |
 s_llr (16 x 5b) -----> nyk_sync --columns--> nyk_buf <--> nyk_dec
                           |                   |  4 buffers, release timers
                           |                   v
                           |                nyk_out --> m_info (AXI4-S 64b + tuser)
 s_axil (AXI4-Lite) --> nyk_csr  (policy, thresholds, counters, irq)
```

## Release 1.1 and work since

Release 1.1 holds the codec and the carrier-phase recovery (`nyk_cpr`,
below). Since then the repository has gained the distribution matcher and
dematcher (`nyk_dm`, below), the codec's shaped line order for it, and in the
carrier-phase recovery rings for the rotator's delay lines, split table
products and a floating-point comparison of a joint-polarization phase
search. A start mark on the codec's information input and an end of a
received frame at a gap in the dematcher let either block be reset alone in
mid-frame with only the cut frame lost. The distribution matcher has every feature of its specification
(`doc/dm_interface.rst`) at its top and passes its tests against its model,
but its closure (coverage target, proofs, layout, equivalence and a netlist
run) has not been done, so no new release is stated. The codec and the
carrier-phase recovery keep every test of release 1.1. Every figure below
names the make target that measured it. The targets missed and everything
else still open are in the known-issues list at the end, each with its
reason.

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
  L(e) = 2F(e) + 128 after each frame's last LLR, a fixed final-check
  slot for every frame, and a guard that drops a frame released less than
  200 cycles after the one before it, which only a receiver that has lost
  the rate below full size can produce.
- Layered normalized min-sum decoder (factor 0.75, 6-bit messages stored
  compressed, 8-bit posteriors kept in their last rotation), two write lanes,
  a per-column scoreboard, earliest-deadline-first interleaving of up to three
  frames, exact early stop.
- Es/N0 estimator from LLR magnitude histograms with a scale tracker and a
  two-input correction table, computed by a sequenced datapath with one
  narrow multiplier, and a recommender with programmable thresholds and
  hysteresis that drives our request.
- A shaped line order of data frames for probabilistic amplitude shaping
  (SHAPE register): information columns 0..13 on the amplitude lanes and
  columns 14..27 on the sign lanes for the first 28Z/16 beats, the same at
  every rate, no scrambling of the shaped bits, a programmable prior on
  them at the receiver, and an offset for the estimator.
- A start mark on the information input (`s_info_tuser`) that begins a new
  frame, so that a source reset alone in mid-frame loses only the frame it
  cut. Tied low, frames are found by `tlast` alone.
- AXI4-Lite registers, counters with snapshot, sticky events and an
  interrupt. The software header is `sw/nyk_fec_regs.h`.

The specification is `doc/interface.rst`. The design note with the unit
interfaces is `doc/architecture.rst`, and the estimator is specified in
`doc/estimator.rst`. Synthesis results are in `doc/timing.rst`, layout in
`doc/layout.rst`, netlist runs in `doc/gatelevel.rst`, proofs in `doc/formal.rst`, the review table in
`doc/design_review.rst` and the test plan in `doc/test_plan.rst`.

## Carrier-phase recovery

The repository also holds `nyk_cpr`, the carrier-phase recovery of one
subcarrier. It sits between the equalizer and the demapper, takes four
DP-16QAM symbols a cycle (two per polarization), removes the residual carrier
frequency and the laser phase noise by blind phase search, and finds the
codec's frame headers in the symbol stream to resolve the four-fold phase
ambiguity at start-up and to correct cycle slips from the first symbol of
the next header. It has its own top, file list (`rtl/nyk_cpr.f`),
specification (`doc/cpr_interface.rst`), register header
(`sw/nyk_cpr_regs.h`) and tests, and shares the include file, the CRC-16 and
counter modules and the testbench's peer transmitter with the codec.

```
 s_sym (4 x 8b I/Q) --> nyk_cpr_nco --+--> nyk_cpr_bps (X) --+--> nyk_cpr_phase --+
          frequency word ^            +--> nyk_cpr_bps (Y) --+   unwrap, loop      | P, K
                         +---------------------------------------+                  |
                                      +--> delay --> nyk_cpr_rotate <---------------+
                                                       |  rotated symbols      ^ fix, marks
                                                       +--> nyk_cpr_frame -----+
                                                       +--> lookahead, quadrant fix --> m_sym (+ sideband)
 s_axil (AXI4-Lite) --> nyk_cpr_csr  (controls, status, counters, irq)
```

Features:

- A fixed latency of 64 cycles for every symbol, setting and mode, with no
  stall and no backpressure. Invalid beats pass through marked invalid and
  touch no state.
- A 22-bit oscillator (286 Hz steps at 1.2 GBd) with a quarter-wave table,
  and a first-order frequency loop on the unwrapped phase of both
  polarizations, with a register gain and a writable frequency word.
- Blind phase search per polarization over 16 test phases, with constant
  rotations as add-shift trees, clipped squared distances, a window of up to
  17 cycles built as a masked adder tree over a fixed delay line (exact
  across a write of the window and after reset) and a pipelined argmin.
- Rotation by the unwrapped phase with symmetric saturation to -127..127,
  then a 31-cycle lookahead whose per-polarization quadrant fix starts a
  correction at the first symbol of the header in which it was found.
- A frame tracker that hunts the alignment word at both slot offsets in all
  eight patterns per polarization, reads the control word softly from both
  copies, acquires on a header and confirms on the next, decides slips from
  the alignment word alone with its own threshold, predicts lengths from the
  rate countdown and confirms them among the nine lengths, and loses lock
  after five misses.
- AXI4-Lite registers with the codec's conventions, saturating counters with
  snapshot, sticky events and an interrupt, and an output sideband (acquired,
  header start and slot, slips).

The unit split and the stage timing are in `doc/cpr_architecture.rst`, the
models in `doc/cpr_models.rst`, the accuracy runs in `doc/cpr_accuracy.rst`
and the tests in `doc/cpr_test_plan.rst`. The block's review cases are in
`doc/design_review.rst` (CPR-01 to CPR-05).

Measured results of the carrier-phase recovery, each from the make target
named:

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput | 4 symbols a cycle at 600 MHz, every cycle | every cycle, no stall, in every top-level case | `make test` (`cpr_*`) |
| Latency | fixed, identical for every symbol and setting, at most 64 cycles | 64 cycles, every output cycle (valid, symbols, sideband, `irq`) and every register read bit-exact with the model in every top-level case | `make test` (`cpr_*`, through `dv/scripts/cpr_check.py`) |
| Phase-noise penalty, 200 kHz, offsets 0 and +-5 MHz, BER 2e-2 | at most 1.0 dB over known-phase detection (12.71 dB) | 0.94 dB (0 MHz), 0.97 dB (-5 MHz), 1.03 dB (+5 MHz); 0.28 dB without the bursts of the block's own slips | `make accuracy` |
| Fixed-point penalty over the floating-point model, same B, W and loop | at most 0.2 dB, with the RTL bit-exact at the corner points | -0.04 to 0.07 dB (level A = 24); the RTL bit-exact with the model at 200 kHz, 13.7 dB and 0, +5 and -5 MHz | `make accuracy`, `make test` (`cpr_corner_200k_*`) |
| Frequency capture, Es/N0 17 dB, 200 kHz combined linewidth, LEVEL 24 | +-5 MHz from reset and a 1 MHz step settled within 20,000 cycles (from 20,000 cycles after reset or the step on, the mean of the frequency word over every sliding window of 60 reads, one each 100 cycles, within 300 kHz of the offset), no uncorrected slip | missed. 500 runs, a seed each, +5 to +4 MHz and -5 to -4 MHz, judged to 32,000 cycles after: settled in every run, the worst 6,000-cycle mean per run 8.8 to 186.5 kHz off after reset (median 70.3) and 13.8 to 218.5 kHz after the step (median 67.5). Single reads reach 461.5 kHz off. In 6 runs the first frame was lost with no slip mark (known issues). Every run bit-exact with the model | `make accuracy-cpr-freq` |
| Slips | a quarter, half or three-quarter turn in either polarization or both corrected from the first header after it with a valid control word; only that frame lost through the codec | every scripted and spontaneous slip corrected at the next header; through the demapper and the codec only the frame of each slip lost, every other frame delivered on time | `make test` (`cpr_slip_*`, `cpr_step_*`, `cpr_cr01_slip_ber`, `cpr_system_*`) |
| False corrections at 10 dB, 200 kHz | none in 10^5 frames | none in 104,400 frames (floating-point model, 49,440 true corrections), none in 2,000 frames of the bit-exact model | `make accuracy` |
| False acquisition of a frame-less stream at T = 6 | never | 257 candidates, none confirmed | `make accuracy`, `cpr_cr04_frameless` |
| Acquisition | both polarizations right from the first header with a valid word, acquired flag at the confirming header | missed during pull-in (known issues). Every rotation pair, in data and fill frames, right from the first header at 18 dB. During a pull-in from +-5 MHz at 200 kHz: at 13.7 dB not before the fourth header, at 17 dB at the first header in 28 of 500 runs, the second in 134, the third in 321, the fourth or fifth in 17 | `make test` (`cpr_acquire_rotations`, `cpr_corner_200k_*`), `make accuracy-cpr-freq` |
| Clock at synthesis, 600 MHz, slow corner | at least 0 ps by the layout estimate | -2 ps, missed on the frequency loop of `nyk_cpr_phase` (known issues); 87,461 cells, 20,729 registers, 13,529 um2 | `make synth-cpr` |
| Worst setup slack after layout, six units, slow / fast corner | at least 0 ps | +107.0 ps (`nyk_cpr_phase`) / +753.1 ps (`nyk_cpr_csr`) | `make pnr-cpr` |
| Worst hold slack after layout, six units, slow / fast corner | at least 0 ps | +50.2 ps (`nyk_cpr_csr`) / +7.0 ps (`nyk_cpr_rotate`) | `make pnr-cpr` |
| Routing after layout | every net routed, no router DRC violation | every net routed and no violation in all six units | `make pnr-cpr` |
| Cells and area after layout | none set | 83,958 cells, 11,310 um2 over six units, 120,200 cells and 16,303 um2 with the second `nyk_cpr_bps` | `make pnr-cpr` |
| Whole block laid out flat, slow / fast corner | every net routed, no router DRC violation, setup and hold at least 0 ps | pass: setup +77.3 ps / +765.3 ps, hold +71.7 ps / +7.7 ps, every one of 129,034 nets routed, no violation, 116,517 cells, 16,093 um2 | `make pnr PNR_UNITS=nyk_cpr PNR_LIST=rtl/nyk_cpr.f` |
| Routed units equal to their RTL | every unit | all six units | `make equivalence EQUIV_LIST=rtl/nyk_cpr.f` |
| Synthesized netlist in top-level cases, started from unknown values | every check passes and every control output is known after reset | all 23 cases of the block alone pass on the 87,461-cell netlist, bit-exact with the model | `make gatelevel-cpr` (`cpr_smoke` by default, the others through `CPR_GATE_CASES`) |
| Line and branch coverage of `rtl/nyk_cpr*.v` | at least 90% each, every exclusion with its reason, every cover point hit | 100% of lines (244 of 244), 100% of branches (268 of 268), 42 lines excluded inside three constant functions that run only at elaboration, all 63 cover points and every checker cover property hit | `make test COVERAGE_DATA=...`, `make coverage-report` |
| Proofs | the fixed latency, the correction boundary, corrections only at expected or confirmed header positions, the window sum, counters and reset rules | 6 proofs, all unbounded (PDR or k-induction at depth 3 or 4) at small sizes, each property also an assertion in the bound checkers | `make formal` (`cpr_*`) |
| Mutants (30 one-line faults, deliberate test bugs applied to copies) | all killed or proved, at most two waived | 27 rows: 19 killed, 8 proved equivalent (3 of them only where they are read), none waived; 3 rows left the table because their faults do not build (`dv/mutants/README.rst`) | `make mutants` |

## Distribution matcher

`nyk_dm` adds probabilistic amplitude shaping to a subcarrier. On transmit it
turns the client's continuous bit stream into the codec's information frames,
with 28 blocks of N = Z/2 bits that each hold exactly W ones, made by a
binary constant-composition arithmetic coder, and 10Z raw client bits. The
codec's shaped line order puts the blocks on the amplitude lanes. On receive
it dematches the decoded frames back into one client packet per frame, a
fixed time after the codec's last beat, with a sideband that flags
uncorrectable frames, weight errors and frames across a composition change.
It has its own top, file list (`rtl/nyk_dm.f`), specification
(`doc/dm_interface.rst`), register header (`sw/nyk_dm_regs.h`) and tests.

```
 s_data (AXI4-S 64b) --> nyk_dm_in --> nyk_dm_match (12 x 4) --> nyk_dm_frame --> m_info --> codec s_info
 m_data (AXI4-S 64b) <-- nyk_dm_out <-- nyk_dm_dematch (20 x 3) <-- nyk_dm_deframe <-- s_info <-- codec m_info
 s_axil (AXI4-Lite) --> nyk_dm_csr  (enables, compositions, guard, counters, irq)
```

Features:

- Exact integer matcher with a 12-bit range and split ratios of 14 fraction
  bits from a reciprocal table. The input size k(W) of each composition is
  the largest for which the map is injective, from a dynamic program over
  every reachable state (`model/gen_dm_tables.py`); it is at least
  floor(log2 C(N, W)) - 2 for every W.
- Matcher lanes (12 lanes of 4 interleaved blocks) and dematcher lanes (20
  of 3) that take one step a cycle each, with the ratios of both next states
  formed a step ahead and blocks leaving in the order they started. The
  dematcher keeps its index in carry-save form and rounds it up over several
  cycles after the last step, so no wide add sits in one cycle.
- A transmit gearbox and double frame buffer under the codec's backpressure,
  with no bit lost or repeated across frames, composition changes and idle
  periods, and no frame offered while the client is dry.
- A receive path that keeps up with back-to-back frames at 6/7 and with
  bursts 200 cycles apart, and delivers every packet's last beat exactly 480
  cycles after the codec's last beat of the frame, at every composition.
- Forced bits and a weight-error flag for a received block of the wrong
  weight, a guard that flags the frames after a receive composition change,
  and a combined bad flag, so that no frame matched at another composition
  is delivered as good.
- A start mark on the first beat of every frame to the codec, and a received
  frame that ends at a cycle without a beat, so that a reset of the block or
  of the codec alone in mid-frame loses only the frame it cut.
- AXI4-Lite registers with the codec's conventions, counters with snapshot,
  sticky events and an interrupt.

The unit split, lane sizing and unit interfaces are in
`doc/dm_architecture.rst`, the models in `doc/dm_models.rst`, the shaping
gain in `doc/dm_accuracy.rst` and the tests in `doc/dm_test_plan.rst`. The
review cases are DM-01 to DM-06 in `doc/design_review.rst`.

Measured results of the distribution matcher, each from the make target
named:

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Exactness | dematch(match(x)) = x for every input and W, exactly W ones in every block | every input of every W at N = 16 and random and corner inputs (fewest and most doublings) of every W at N = 128 in the model; the same through the lanes' RTL at LIFT 32 and 256; every top-level case bit-exact with the model in every cycle | `make test` (`dm_model_*`, `dm_unit_*`, `dm_*`) |
| Matcher rate | k(W) >= floor(log2 C(N, W)) - 2 for every W | met with at least 1 bit to spare at N = 16, 32, 64 and 128 (k(37) = 106 at N = 128) | `make test` (`dm_model_size_entropy`), `model/gen_dm_tables.py --check` |
| Transmit throughput | no fill frame with the client always valid, any rate mix and step, every W | no fill frame after the first data frame at W = 0, 1, 37 and 64 and across rate steps, through the codec | `make test` (`dm_system_throughput_*`, `dm_system_rate_steps`) |
| Receive latency | fixed per composition, at most 512 cycles, back to back at 6/7 and bursts 200 cycles apart | exactly 480 cycles for every packet at W = 0 to 64, at LIFT 256 and 32; at least 35 cycles of margin inside the block at LIFT 256 | `make test` (`dm_back_to_back`, `dm_bursts_200*`) |
| Reset of one block alone in mid-frame, through the codec | only the frame cut by the reset lost, every frame sent after it delivered | the matcher reset alone after the codec took 1, 47, 94 or 95 beats (W = 0 and 37, resets of 1 and 3 cycles): one framing error at the codec and every later frame encoded and delivered; the receiving codec reset alone after it delivered 5, 47 or 89 beats: one framing error at the dematcher and a packet for every later frame | `make test` (`dm_system_reset_tx_*`, `dm_system_reset_rx_*`, `dm_reset_mid_frame`, `dm_rx_cut`, `top_start_mark_restart*`) |
| Integrity | no packet of a frame matched at another W, or with a block of the wrong weight, delivered unflagged | every such packet flagged, in the block cases and through the codec, shaped mode mismatched included | `make test` (`dm_w_*`, `dm_guard`, `dm_weight_errors*`, `dm_system_*_mismatch`) |
| Shaping gain | at least 0.2 dB less Es/N0 for FER 1e-2 than uniform 16QAM at a net rate within 3%, near 12 client bits a cycle | 0.66 dB: 11.15 dB at W = 37 and rate 6/7 (12.12 bits a cycle) against 11.81 dB uniform at rate index 3 (12.19 bits a cycle), 0.67 dB with a second seed | `make accuracy-dm` |
| Codec in shaped mode | every invariant, the latency, the throughput and the tests as in the standard order, four lost announcements included | H.c = 0 at every rate after the shaped order is undone; every rate, rate steps with three frames in decode, odd and even extension counts, four lost announcements and fill frames pass bit-exact with the model | `make test` (`model_shape`, `shaped_*`, `shape_loop_*`) |
| Estimator in shaped mode | within 0.3 dB over 6 to 16 dB, scale 0.7 to 1.4, every tested W | missed: worst single frame 0.60 to 2.26 dB at W = 28, 37 and 46 (known issues) | `make accuracy` |
| Clock at synthesis, 600 MHz, slow corner | at least 0 ps by the layout estimate | missed by 82 ps on the matcher lane's loop, which the start mark and the gap rule do not touch (73 ps before them, 67 ps best seen); 180,856 cells, 59,516 registers, 31,563 um2 | `make synth-dm` |
| Line and branch coverage of `rtl/nyk_dm*.v` | at least 90% each, every exclusion with its reason, every cover point hit (at closure) | 98.7% of lines (153 of 155), 99.2% of branches (383 of 386), no exclusion; reported without a target, and the block's cover points are not defined yet. The lane bench's spare delay stages, built at RX_INTERLEAVE 4 and 5, added lines; in that run the data of the RX_INTERLEAVE 5 case was overwritten by the other's, which is mended, so the shift between stages shows as missed | `make test COVERAGE_DATA=...`, `make coverage-report` |
| Mutants (30 one-line faults, deliberate test bugs applied to copies) | all killed or proved, at most two waived | 28 rows: 24 killed, 4 proved equivalent (2 of them only where they are read), none waived; 2 rows left the table because their faults do not build (`dv/mutants/README.rst`) | `make mutants` |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared include `nyk_defs.vh`, file lists `nyk_fec_z256.f` and `nyk_fec_z32.f` (one per shipped build of the codec), `nyk_cpr.f` (the carrier-phase recovery) and `nyk_dm.f` and `nyk_dm_z32.f` (the distribution matcher) |
| `dv/` | top-level testbench (`tb/`), the carrier-phase recovery's testbench, runner and unit benches (`cpr/`), the distribution matcher's testbench, runner, loopback and unit benches (`dm/`), unit benches (`unit/`), bound checkers (`checkers/`), trace checks (`scripts/`), test inputs (`tests/cases/`), mutants (`mutants/`), coverage lists (`coverage/`) |
| `formal/` | proofs of ownership, order, release time, scoreboard, write lanes, check flag, register and output properties |
| `model/` | NumPy reference model (`nyk/`), the carrier-phase recovery's models (`cpr/`), the distribution matcher's model (`dm/`), code table and its checks, schedule model, protocol models (`murphi/`) |
| `doc/` | specification, design note, code, estimator, design review, test plan, models, accuracy, timing, layout, proofs |
| `syn/` | timing constraints, layout settings and report checks, the check of the paths between units, the ASAP7 view of the RAM wrapper and its macro map (`syn/macros.rst`) |
| `sw/` | register header |
| `tools/` | commands of the team's synthesis, simulation, layout and equivalence tools (see `tools/README.rst`) |

Generated constant tables are committed with their generators:
`rtl/nyk_code_table.v` from `model/code_table.txt` by
`model/gen_code_table.py`, `rtl/nyk_est_table.v` by `model/gen_est_table.py`
and `rtl/nyk_enc_fill_table.v` by `model/gen_fill_table.py`. The
carrier-phase recovery's sine table `rtl/nyk_cpr_sine_table.v` is written by
`model/gen_cpr_sine_table.py`. The distribution matcher's reciprocal and input-size tables,
`rtl/nyk_dm_inverse_table.v` and `rtl/nyk_dm_size_table.v`, are written by
`model/gen_dm_tables.py`.

## Running

The test command is

```
make test
```

which runs every registered test (`dv/tests/suite.d/*.txt`) and ends with a
`N passed, N failed` line. CI (`.ci/run`) runs `make lint`, `make elab`,
then `make test COVERAGE_DATA=build/coverage/data`, the same suite with the
Verilator benches built with line and branch coverage so that one run serves
both, then `make coverage-report` and `make mutants`, with `make formal`
alongside (one proof at a time). The runner starts the longest tests first,
by the times in `dv/tests/durations.txt`, which
`dv/scripts/record_durations.py` writes from the output of a CI run. Other
targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds of the codec, on the carrier-phase recovery and on both builds of the distribution matcher |
| `make elab` | the synthesis tool's lint: no latch, loop, undriven or multiply driven net, and no warning outside its waiver list |
| `make test` | unit, model and top-level tests on fixed seeds |
| `make coverage` | the Verilator tests alone with line and branch coverage, merged over both sizes, reported for each block apart, and the test plans' cover points; the distribution matcher's figure is reported without a target until its closure |
| `make coverage-report` | the same report from the data of `make test COVERAGE_DATA=...` |
| `make test-dm` | the distribution matcher's tests alone |
| `make formal` | the SymbiYosys proofs (`doc/formal.rst`) |
| `make mutants` | every row of the mutant table against its test, and the equivalence proof of every row listed as proved, with the counts of each block (`dv/mutants/README.rst`) |
| `make model` | the Murphi protocol models (outside CI, needs the Debian package rumur) |
| `make accuracy` | decoder, estimator (standard and shaped), carrier-phase recovery and shaping-gain runs of the models (outside CI, about an hour) |
| `make accuracy-est-frames` | the estimator model on 20,000 single frames at each of 32 points on the edges of the range, with the rate beyond 0.3 dB (outside CI, about 45 CPU minutes on three cores) |
| `make accuracy-dm` | the shaping gain of the distribution matcher alone (outside CI, about 4 to 9 minutes) |
| `make accuracy-cpr-freq` | the carrier-phase recovery's frequency capture on the RTL: 500 runs of the bench from +-5 MHz with a 1 MHz step at 17 dB and 200 kHz, each through `run_cpr.py` with the model's comparison, FAIL today for the slips during pull-in in the known issues (outside CI, about 12 minutes on 8 cores) |
| `make accuracy-cpr-search` | the carrier-phase recovery's per-polarization and joint phase searches compared in the floating-point model (outside CI, about 10 minutes) |
| `make synth` | synthesis of the full-size design at 600 MHz on ASAP7 (outside CI, about 4 minutes) |
| `make synth-cpr` | synthesis of the carrier-phase recovery at 600 MHz on ASAP7 (outside CI, about 3 minutes) |
| `make synth-dm` | synthesis of the distribution matcher at 600 MHz on ASAP7 (outside CI) |
| `make pnr` | synthesis and layout of each unit at LIFT = 32 on ASAP7 at the slow and fast corners, with a check of the reports (outside CI, about 10 minutes) |
| `make unit-paths` | the paths between units from the unit layouts in `build/pnr`, both corners (outside CI, about 3 minutes) |
| `make top-paths` | the same check on a layout of the whole top (`make pnr PNR_UNITS=nyk_fec`, outside CI, about 5 minutes) |
| `make pnr-cpr` | the same for the six units of the carrier-phase recovery (`doc/layout.rst`, outside CI, about 12 minutes) |
| `make equivalence` | equivalence of one routed unit with its RTL (`EQUIV_UNIT`, default `nyk_out`, and `EQUIV_LIST=rtl/nyk_cpr.f` for a unit of the carrier-phase recovery, outside CI) |
| `make gatelevel` | synthesis of the whole top at LIFT = 32 and top-level cases on the netlist in the second simulator from unknown values (outside CI, about 2 minutes) |
| `make gatelevel-cpr` | synthesis of the carrier-phase recovery and `cpr_smoke` on its netlist in the second simulator from unknown values (`CPR_GATE_CASES`, outside CI, under a minute) |

Python 3 with NumPy, Verilator 5, slang, SymbiYosys and the tools named in
`tools/` are needed.

Coverage is counted over the RTL files alone: the testbench, the checkers
and the generated tables are left out, and any excluded line stands in
`dv/coverage/exclusions.txt` with its reason. Verilator counts a line point
for each block of statements and a branch point for each arm of an `if` or
conditional expression.

## Measured results

These are the figures of this release, each from the make target named in
the last column. Figures from `make test` are summed over the top-level runs
of one `make test`.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput at Z = 256, every rate held in turn (8 to 0 and 0 to 8), jumps between 2/3 and 6/7, random rate changes | 16 LLRs a cycle, no frame dropped, eight iterations on every frame | 254 frames over seven tests, every one delivered with eight iterations, none stopped or dropped | `make test` (`top_thru_*`) |
| Release latency at Z = 256, each of the nine rates | L(e) = 2F(e) + 128, identical for every frame of a rate (table below) | exactly L(e) for every frame at every rate | `make test` (`top_thru_down_z256`, `top_thru_up_z256`) |
| Release latency at Z = 32, each of the nine rates | L(e), as at Z = 256 | exactly L(e) for every frame at every rate | `make test` (`release_random_z32` and the other LIFT = 32 runs) |
| Decode slack before R - 200 at Z = 256 | positive, and at least the schedule model's for the same traffic | at least 123 cycles, never below the model's figure for the same frame | `make test` (`top_thru_*`) |
| Decoder schedule slack, eight iterations on every frame (lone, steady, steps, random rate changes) | positive | at least 141 cycles | `make test` (`schedule_budget`) |
| Fixed-point decoder penalty at FER 1e-2, 2/3 | at most 0.2 dB | 0.04 dB | `make accuracy` |
| Fixed-point decoder penalty at FER 1e-2, 4/5 | at most 0.2 dB | 0.02 dB | `make accuracy` |
| Fixed-point decoder penalty at FER 1e-2, 6/7 | at most 0.2 dB | 0.00 dB (curve shallow, about 0.1 dB uncertain) | `make accuracy` |
| Estimator error from one frame, 6 to 16 dB, scale 0.7 to 1.4, after 64 settling frames | within 0.3 dB | missed (known issues): 78 of 640,000 frames beyond 0.3 dB at 32 points on the edges of the range, at worst 68 of 20,000 (3.4e-3) at 16 dB and scale 1.4, with 0.445 dB; the 200-frame grid (11,000 frames) has none beyond 0.25 dB but cannot bound a per-frame rate | `make accuracy-est-frames`, `make accuracy` (grid) |
| Idle-source estimate at Z = 256, 7 to 14 dB, scale 0.7 to 1.4 | within 0.3 dB | worst 0.18 dB over 183 frames | `make test` (`top_idle_*_z256`) |
| Estimator, recommender and our REQUEST at the top level | bit-exact with the model | 3,894 estimates, 5,829 ESTIMATE reads and 4,643 REQUEST fields over 65 top-level runs, no mismatch | `make test` (every `top_`, `fw_` and `release_` test) |
| Our transmitter's rate decisions | the target in force 4 cycles before each frame, a peer request within 16 cycles | 4,144 decisions exact, 111 inside a change's bounds (either target allowed), none wrong | `make test` (every top-level test) |
| Closed rate loop, the far end following our request | every far-end frame delivered on time at its rate | 936 far-end frames matched in Verilator, none lost, and the same tests pass in the second simulator | `make test` (`top_loop_*`, `top_reset_loop`) |
| Release spacing below full size | a close released less than 200 cycles after the last kept frame dropped and counted | 3 such closes dropped and counted exactly as the model predicts, every kept frame delivered | `make test` (`release_misaligned_close`, `release_spaced_*`) |
| Random traffic at Z = 32, 64, 128 and 256 | no mismatch with the model, no hang | the four suite cases pass (638 frames) | `make test` (`release_random_*`) |
| Long random traffic at Z = 32 and 256 | no mismatch with the model, no hang | 12,066 frames over 8.5 M cycles and 8 seeds (31 to 35 at Z = 32, 2,500 frames each, 41 to 43 at Z = 256, 700 frames each), no mismatch, no drop | `dv/scripts/random_case.py` cases run by `dv/scripts/run_top.py`, outside make |
| Setup slack at 600 MHz, slow corner, full size, by the layout estimate | at least 0 ps | missed: -3 ps on a `nyk_sync` path to `col_hard` (known issues), best of two runs (the higher-effort run -34 ps); 493,240 cells, 91,479 registers, 171,715 um2 | `make synth` |
| Worst setup slack after layout, LIFT = 32, slow / fast corner | at least 0 ps | +163.7 ps (`nyk_est`) / +591.0 ps (`nyk_dec`) | `make pnr` |
| Worst hold slack after layout, LIFT = 32, slow / fast corner | at least 0 ps | +50.2 ps (`nyk_out`) / +6.7 ps (`nyk_dec`) | `make pnr` |
| Routing after layout, LIFT = 32 | every net routed, no router DRC violation | every net routed and no violation in all seven units | `make pnr` |
| Cells and area after layout, LIFT = 32 | none set | 246,586 cells, 42,873 um2 over seven units | `make pnr` (`nyk_enc` with the start mark by `make pnr PNR_UNITS=nyk_enc`) |
| Paths between units, from the unit layouts | at least 0 ps setup and hold at both corners | setup +260.4 ps (WC) / +964.0 ps (BC), hold +136.6 ps (WC) / +33.5 ps (BC) | `make unit-paths` |
| Whole top laid out flat at LIFT = 32, as an assembly check | as for the units | pass: setup +110.5 ps (WC) / +615.2 ps (BC), hold +31.0 ps (WC) / +14.4 ps (BC), 253,973 cells, 43,666 um2, every net routed, no DRC violation; paths between units setup +190.8 ps (WC), hold +17.2 ps (BC) | `make pnr PNR_UNITS=nyk_fec`, `make top-paths` |
| Routed units equal to their RTL | every unit | all seven units, register files compared at their pins, `nyk_enc` again with the start mark | `make equivalence` (`EQUIV_UNIT=nyk_enc` for the last) |
| Synthesized netlist at LIFT = 32 in top-level cases, started from unknown values | every trace check passes and every control output is known after reset | on the present RTL `top_smoke_loopback`, `top_reset`, `top_start_mark_restart`, `top_start_mark_random` and `top_framing` pass on the 174,206-cell netlist with every control output known after reset; the other LIFT = 32 cases were last run on the netlist of release 1.1 (all 39 passed, traces identical to the RTL's) | `make gatelevel` (two cases by default, the others through `GATE_CASES`) |
| Line and branch coverage of the RTL, both sizes merged | at least 90% each, every cover point hit | 99.1% of lines (540 of 545), 99.4% of branches (851 of 856), shaped line order and start mark included, no exclusion, every cover point and checker cover property hit | `make test COVERAGE_DATA=...`, `make coverage-report` |
| Proofs | every property proved | 12 proofs, all unbounded (k-induction or PDR) at LIFT = 32: buffer ownership, release order, release time and spacing, decoder scoreboard, write lanes and the last 7 cycles of the drain, the check engine's flag at all nine rates, line frame period, output sideband, register response, reset rules and counters | `make formal` |
| Mutants (30 one-line faults, deliberate test bugs applied to copies) | all killed or proved, at most two waived | 30 rows: 22 killed, 8 proved equivalent (3 of them only where they are read), none waived | `make mutants` |
| Known failures excused only for the checks they list | any other failure of a listed test fails the suite | with deliberate test bugs in a copy of the tree (a model mismatch, an inverted assertion, a simulation and a runner time-out, a crash, an excused check that passes) the listed corner fails the suite each time, and without them it stays a known failure for its acquisition check | `make test` (`runner_known_failure_unit`, `runner_known_failure_planted`, `runner_known_failure_assertion`) |

Release latency at each rate, target and measurement (`make test`):

| e | Code rate | F(e) (cycles) | L(e) (cycles) | Measured at Z = 256 and 32 |
|---|---|---|---|---|
| 0 | 6/7 | 456 | 1,040 | 1,040 |
| 1 | 24/29 | 472 | 1,072 | 1,072 |
| 2 | 4/5 | 488 | 1,104 | 1,104 |
| 3 | 24/31 | 504 | 1,136 | 1,136 |
| 4 | 3/4 | 520 | 1,168 | 1,168 |
| 5 | 8/11 | 536 | 1,200 | 1,200 |
| 6 | 12/17 | 552 | 1,232 | 1,232 |
| 7 | 24/35 | 568 | 1,264 | 1,264 |
| 8 | 2/3 | 584 | 1,296 | 1,296 |

A clean clone ran `.ci/run` with an empty HOME in 49 minutes on 8 cores:
`make lint` 26 s, `make elab` 2 s, `make test` with coverage builds 2,039 s
(468 passed, 0 failed, the two known failures listed for their acquisition
check), `make coverage-report` 8 s and `make mutants` 886 s (85 rows of the
three blocks: 65 killed, 20 proved equivalent, none waived), one after the
other. `make formal` ran alongside, one proof at a time, and all 18 proofs
passed (`check_flag` in 1,292 s). The half hour aimed at is not met (known
issues).

The synthesis figure is an estimate (`doc/timing.rst`). The layout is made
unit by unit at LIFT = 32 (`doc/layout.rst`), because the whole top at that
size has 170,000 cells, far above the 40,000 at which a block is laid out as
one. The whole top is also laid out flat once as a check of the paths
between units. The carrier-phase recovery is laid out unit by unit as well
(`make pnr-cpr`), because it has 87,461 cells after synthesis, and laid out
whole once, which also times the paths between its units.

## Known issues

| Item | Reason |
|---|---|
| No layout at LIFT = 256 | The layout runs at LIFT = 32, as the specification sets. The full-size design is synthesized and timed by `make synth` only. |
| Unit-to-unit timing needs a balanced clock tree | `make unit-paths` counts each unit's times from its own clock insertion delay, as a balanced top-level tree would give. If the clock instead reached every unit's `clk` port at once, hold at the fast corner would miss by up to 37.1 ps (`close_stamp`, `nyk_sync` to `nyk_buf`), because `nyk_buf` and `nyk_dec` have deeper trees than the other units (`syn/check_unit_paths.py build/pnr --clock ports`). The flat layout of the whole top builds one tree and passes. |
| Codec: synthesis margin | `make synth` misses 600 MHz by 3 ps in the layout estimate (release 1.1: +2 ps), on `nyk_sync` logic that has not changed since then, and a higher-effort run missed by 34 ps on a `nyk_csr` counter path. In their own unit runs some border flops of `nyk_dec`, `nyk_buf` and `nyk_sync` are negative (-13.8 ps at worst in release 1.1). |
| Gate-level runs | Zero delay only, without the bound checkers (they bind to RTL internals), with our own register-file models (`syn/macros.rst`), and from unknown values only, because neither a Verilator build of the netlist nor a random two-state start finished in reasonable time. |
| Frames in DECODE | The corner case of a step from 2/3 to 6/7 puts three frames inside their decode windows at once, but DECODE itself never holds more than two, because the oldest frame finishes its eight iterations before the third closes. |
| Late close below full size | At Z below 256 a locked frame closes only when the next burst's header arrives, several hundred cycles after its stamp, so frames can be stopped at R - 200 after about six iterations, and with EARLY_STOP off every frame is. The specification allows it and the rate tests that need eight iterations run at Z = 256. |
| Last frame before the line stops | A frame closes only once the position of the next header has been tested, so the last frame before the line goes quiet is delivered only when the line resumes (or at full size, when 128 more beats have arrived). At Z = 256 the line is valid in every cycle by the specification. |
| Estimator accuracy from one frame | Single estimates beyond 0.3 dB occur at the edges of the range. Of 20,000 frames a point there were 68 at 16 dB and scale 1.4 (3.4e-3, worst 0.445 dB), 7 at 16 dB and 1.2 (3.5e-4, 0.340 dB), 2 at 15 dB and 1.4 (1.0e-4, 0.363 dB) and 1 at 6 dB and 0.7 (5e-5, 0.305 dB) (`make accuracy-est-frames`, `doc/accuracy.rst`). With a high demapper scale at the top of the range most amplitude LLRs clip, so one frame fixes Es/N0 only to about 0.1 dB rms, while the mean error stays within 0.04 dB. The estimator is unchanged. |
| Estimator accuracy in shaped mode | With SHAPE_OFFSET set for the composition the estimate still misses the 0.3 dB target at W = 28, 37 and 46 of 128 (worst single frame 0.60 to 2.26 dB, `make accuracy`, `doc/accuracy.rst`). The offset does not count the header and extension columns sent on the uniform grid, a shaped signal at 16 dB lies above the correction table, and below 9 dB the estimate reads high. |
| Estimator frame-end filter | Legal traffic no longer brings two frame ends within 128 cycles, so the filter that ignores them is driven by the unit bench only (`est_close_ends`). |
| Proof gaps | The decoder's drain after its deadline is proved only for its last 7 cycles, so the buffer proofs still assume `decode_done` by the check slot, which the decoder checker asserts in simulation (29 cycles). Not proved either: the data of the write lanes and the datapaths, the check engine's corrected-bit and sent-bit counts, the stamp given by `nyk_sync`, and the output pipeline after `release_start` (`doc/formal.rst`). |
| Release spacing rule near its limit | The rule is driven only through a receiver that has lost the rate at LIFT = 32 and 64. No test closes a frame near the held frame's release time, which the checks treat as undecidable. |
| CI run time | `.ci/run` takes about 49 minutes on 8 cores, against the half hour aimed at. The suite with coverage builds takes 34 minutes of it, although the longest tests now start first, and the mutant table 15 minutes, because every row builds its own testbench. The largest builds are the full-size codec benches with coverage and the distribution matcher's system bench, which holds two full-size codecs. On a machine with 2 cores it would take several times as long. |
| Codec: layouts after the shaped line order | `nyk_enc` was laid out and proved equivalent again with the start mark. The layouts and equivalence runs of `nyk_sync`, `nyk_buf`, `nyk_est` and `nyk_csr` and `make unit-paths` have not been run again since the shaped line order changed them (`doc/timing.rst`, `doc/layout.rst`). |
| Codec: unit benches in shaped mode | The encoder's and the estimator's unit benches tie the shaping inputs to 0. Shaped mode is checked by the loop bench (`shape_loop_*`) and the top-level cases (`shaped_*`). |
| Distribution matcher: closure | The block's coverage is reported by `make coverage-report` but not yet held to the 90% target, and it has no proofs, no layout, no equivalence run and no netlist run yet. |
| Distribution matcher: synthesis at 600 MHz | `make synth-dm` misses by 82 ps in the layout estimate (73 ps before the start mark and the receive gap rule, 67 ps at best over the attempts; the changed units meet alone, `nyk_dm_frame` +33 ps and `nyk_dm_deframe` +9 ps), on the matcher lane's loop (`d_ratio_reg` to `a_low_reg`), although each lane unit synthesized alone meets (matcher +20 ps, dematcher +6 ps). Two attempts were made in the lanes (the range multiply split over two stages and a carry-select index add) besides higher-effort runs. The input unit's `begin_weight` misses its output budget by 0.26 ps. |
| Distribution matcher: issued marks | The argument behind the proof of mutant M65 shows that the issued marks of `nyk_dm_frame` never change what the unit does at any LIFT the product uses, because the output registers hold at most two beats and a buffer is sent before it is selected for reading again. The marks are therefore redundant logic. This was reasoned from the proof, not proved on its own. They were left in place, because removing them changes the RTL that the block's synthesis and proofs were run on. |
| Distribution matcher: frames closer than the codec's spacing | The receive side relies on the codec's rule that frames end at least 200 cycles apart. Closer frames can overflow the deframer's block queue at LIFT 64 and below, or exceed the four result groups that the output unit tracks, and then results are given to the wrong frames until reset. The halves of a burst split by a short gap count as two frames, so such a burst (which the codec never sends) followed by a whole frame 200 cycles later gave that frame and the next wrong client bits without BAD at LIFT 256 (`doc/dm_architecture.rst`). A burst that stops, as at a codec reset, is safe (`dm_rx_cut`). |
| Distribution matcher: reset alone at W >= 1 | After a reset of the block alone both compositions are 0 until firmware writes them. A client beat waiting across the reset is taken in the first cycle after it, so that frame is matched at W = 0 and leaves the far end flagged, and the rest of a receive burst cut by the reset is taken at W = 0, so the next frame starts a guard and GUARD frames leave flagged. Frames that arrive at W >= 1 while RX_COMPOSITION.W is still 0 are delivered unflagged with wrong client bits, because weights cannot be checked at W = 0. The system cases at W = 37 keep the client from holding a beat across the reset and write GUARD 0 in the first cycle after it (`dm_system_reset_tx_w37_*`, `doc/dm_test_plan.rst`). The specification gives no rule for this. |
| Distribution matcher: guard length | GUARD must cover every frame in flight from end to end. Through the codec at 6/7, with the receiver set 400 cycles after the transmitter, five frames are in flight, which the reset value of 8 covers and 4 does not (`doc/dm_test_plan.rst`). |
| Distribution matcher: transmit lanes | The matcher has 12 lanes instead of the 10 that the average rate needs, because with 10 the second frame after an idle matcher came too late at 6/7 and the codec sent one fill frame. The handover from `nyk_dm_in` to the matcher is combinational. |
| Distribution matcher: suite run time | The block's tests take about 15 minutes on 8 cores alone (about 33 CPU minutes), over the ten minutes aimed at, mostly the system bench, which builds two full-size codecs. |
| Distribution matcher: repeated code | The block's AXI4-Lite handshake is a module of its own (`nyk_dm_axil`), but the codec's and the carrier-phase recovery's register blocks still carry their own copies. The block's testbench repeats the firmware model and trace code of the carrier-phase recovery's testbench, its runner repeats parts of `run_cpr.py`, and the receive unit benches share their stimulus code by copy. |
| Carrier-phase recovery: phase-noise penalty | At 200 kHz the floating-point algorithm needs 1.03 dB over known-phase detection at +5 MHz (0.94 dB at 0 MHz), against at most 1.0 dB (`make accuracy`). About 0.7 dB of it comes from the block's own cycle slips with the window of 17 cycles per polarization, each of which leaves wrong quadrants until the next header. The algorithm is the specification's and was measured once, not tuned. A joint-polarization search in the floating-point model needs 0.45 to 0.49 dB at the same points and slips about fifty times less often (`make accuracy-cpr-search`, `doc/cpr_accuracy.rst`, review cases CPR-06 to CPR-08), but the specification, the bit-exact model and the RTL still carry the per-polarization search. |
| Carrier-phase recovery: spontaneous slips | At Es/N0 = 12.7 dB (BER 2e-2) the top-level cases see a slip in roughly one frame in three to ten, and at 10 dB in about half the frames. Each is corrected at the next header and costs that one frame through the codec (`cpr_cr01_slip_ber`, `cpr_slip_ber`). |
| Carrier-phase recovery: level headroom | At the reset LEVEL of 32 the constellation's corners turned by up to 45 degrees reach 136 and clip in the 8-bit input, which costs 0.19 to 0.35 dB against floating point, so the fixed-point figure is taken at A = 24. The equalizer's gain control should hold A near 24. |
| Carrier-phase recovery: accuracy coverage | The false-correction run covers 10^5 frames with the floating-point model and 2,000 with the bit-exact one, which is too slow for more. The penalty runs cover offsets of 0 and +-5 MHz at rate 8, without level errors, steps or gaps. |
| Carrier-phase recovery: rotator rings | The rotator's delay and lookahead hold their symbols in rings written in place, and its layout closes hold within the flow's own limit. The rings still take a hold buffer for most bits, because the loop through each bit's multiplexer is shorter than the clock uncertainty, and add a multiplexer and an inverter a bit and the read trees. The rotator's layout has 26,095 cells and 3,467 um2, against 22,308 cells and 3,034 um2 with the shift lines and the larger hold repair (`doc/layout.rst`). |
| Carrier-phase recovery: paths between units | Each unit is laid out against the port budgets alone, and no check adds the two halves of the paths between its units. These paths are timed only in the layout of the whole block, which passes. |
| Carrier-phase recovery: synthesis margin | The block misses 600 MHz by 2 ps in the layout estimate of `make synth-cpr`, on the frequency loop of `nyk_cpr_phase` (a 22-bit add and its clamp), which meets by 6.9 ps in its own unit but is timed again with the longer wires of the larger die. The layout of the whole block meets on the same path with 77.3 ps to spare. The synthesis trades any time to spare for area, so its estimate stays within a few picoseconds of zero. Of the paths from tables into multipliers, the oscillator's from its sine table is the worst with ideal clocks before repair (-138 ps), and the rotator's and the phase search's are now split over two stages. |
| Carrier-phase recovery: acquisition during pull-in | With +-5 MHz from reset at 13.7 dB and 200 kHz the first candidate comes only at the fourth or fifth header, while the frequency loop pulls in, so `cpr_corner_200k_plus5` and `cpr_corner_200k_minus5` fail their acquisition check (allowed: two headers) and are listed as known failures for that check alone. Their simulation, the model comparison of every output beat, sideband and register access, and every other target check must pass, or the suite fails (`make test`). At 17 dB and 200 kHz the first valid control word comes in the first frame in all 500 runs of `make accuracy-cpr-freq`, yet only 28 runs acquire at that header and most at the third (the Acquisition row). At 100 kHz `cpr_freq_plus5` and `cpr_freq_minus5_step` acquire at the first or second header. |
| Carrier-phase recovery: slips during pull-in | From +-5 MHz at 17 dB and 200 kHz, 6 of the 28 runs of `make accuracy-cpr-freq` that acquire at the first header lose the first frame with no slip mark. While the frequency loop pulls in, the phase of one or both polarizations falls behind by a whole turn, four quarter turns in the sense of the offset (two turns in one polarization of one run). A whole turn leaves the quadrant right, so the second header has nothing to correct. The frequency capture target counts this as an uncorrected slip and is missed. Frames before acquisition are not judged, and the bench's `cpr_freq_*` cases leave the first frame unjudged. |
| Carrier-phase recovery: register block | `nyk_cpr_csr` repeats the AXI4-Lite handshake logic of the codec's `nyk_csr` instead of sharing one module with it. The codec's register block was left as released, because its proofs and mutant rows point at its lines. The block's testbench likewise repeats parts of the codec's. |
