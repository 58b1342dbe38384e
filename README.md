# Hollyhock-ATTN

Hollyhock-ATTN is a paged-KV attention engine for large-language-model
inference. It streams the key-value cache of one sequence past eight query
rows, one key per cycle at head dimension 128, and keeps for every row a
FLASH-D state (score, log-weight, output) that needs no running maximum and no
divider. The RTL is Verilog-2005, the testbench SystemVerilog, and the
reference model Python.

```
                 AXI4-Lite, irq
                      |
   M port <------> hh_cmd ---> hh_seq ---> hh_bt ---> hh_kvf <---- K port, V port
   (256 bit)  ^        (hh_mport)                       |  K chunk     V chunk, fixed delay
              |                  |                      v               |
              |                  +-----> hh_deq ---> hh_score ---> hh_wgt ---> hh_out
              |                              |                                   |
              +------------------------------+--------------- hh_mrg <-----------+
```

## Features

- Decode with grouped-query heads (group 1 to 8 folded onto 8 rows), prefill
  with causal masks, sliding windows, per-sequence lengths, split-context
  partition jobs and merge jobs, which may run on another instance.
- Head dimension 64, 128 or 256. Key-value cache in BF16, FP8 E4M3 or INT8 with
  per-head or per-token scales, in pages of 16, 32 or 64 tokens.
- Two 1024-bit AXI4 read managers for K and V pages (32 outstanding bursts
  each, out-of-order and interleaved returns, 64 KB reorder buffers in SRAM
  macros), a 256-bit AXI4 manager for everything else, an AXI4-Lite register
  port and a level interrupt.
- Softmax by the FLASH-D sigmoid recurrence over four substreams per row,
  merged in place at the end of the row, with piecewise-linear sigmoid and
  log-sigmoid units, a second-order exponential tail and a drop threshold.
- Non-finite inputs poison only their rows. Malformed descriptors are rejected
  at parse, out-of-pool block-table entries abort the job before any read to
  them, and bus errors and the watchdog end only their job.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, include files in `rtl/include`, file list `rtl/hh_top.f` |
| `dv/` | testbench, bound checkers, unit testbenches, reference model, tests, coverage, gate-level runs (`dv/gate`), mutants |
| `doc/` | specification (`interface.rst`, `arithmetic.rst`), `architecture.rst`, `kvf_protocol.rst`, `design_review.rst` |
| `formal/` | proof harnesses |
| `model/` | Murphi models of the K/V read protocol and of reorder-buffer slot reuse |
| `sw/` | C register header |
| `syn/` | constraints of synthesis and layout, layout settings (`syn/pnr`) |
| `scripts/` | PWL table generator, mutant script, layout report check |
| `tools/` | commands and notes of the simulator, synthesis, layout and equivalence tools |

## Build and test

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs these targets, each of which fails on any failure:

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | elaboration that refuses latches, combinational loops, undriven and multiply driven nets |
| `make test-model` | self-checks of the reference model |
| `make test` | unit and top-level tests of `dv/tests/tests.txt` on fixed seeds, from a random initial state, with every checker bound |
| `make accuracy` | the model's FP32 result and BF16 output against float64 NumPy and onnxruntime, contexts to 16K |
| `make coverage` | line, branch and cover-point coverage of a test subset from a random initial state (`dv/coverage/README.rst`) |
| `make formal` | SymbiYosys proofs (`formal/README.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` and the equivalence proofs of the rows no test can kill |

These run outside CI. The tools each step uses are listed in
`tools/README.rst`.

| target | what it does |
| --- | --- |
| `make synth` | synthesis of the shipped 8 × 128 engine at the ASAP7 slow corner against `syn/hh_top.sdc`, with flat runs of `hh_out_row` and `hh_score`; fails on any missed clock |
| `make synth-unit UNIT=<module>` | synthesis of one module against `syn/unit.sdc` |
| `make gate` | the engine's synthesized netlist from X: reset check and one decode job, bit-exact (`dv/gate/README.rst`) |
| `make pnr` | synthesis, layout and report check at reduced size, and the equivalence proof of the routed netlist (`syn/pnr/README.rst`) |
| `make model` | the Murphi protocol models |

## Measured results

| item | target | measured | make target |
| --- | --- | --- | --- |
| decode, stream of single-KV-head jobs, d = 128, FP8, G = 8, 4,096 keys, latency 200 to 400, reordering | 0.90 keys per cycle | 0.921 | `make test` (`perf_stream`, seed 30) |
| decode, one job over 8 KV heads | 0.90 | 0.923 | `make test` (`perf_heads`, seed 15) |
| decode, lone single-KV-head job | reported | 0.792 | `make test` (`perf_lone`, seed 29) |
| decode with per-token scales, d = 128, FP8, G = 8, stream | 0.90 | 0.902 | `make test` (`perf_tok_stream`, seed 46) |
| decode with per-token scales, one job over 8 KV heads | 0.90 | 0.919 | `make test` (`perf_tok_heads`, seed 47) |
| decode with per-token scales, d = 256, FP8, 64-token pages, stream | 0.45 | 0.449 (known issue) | `make test` (`perf_tok_d256`, seed 48) |
| decode, d = 256, FP8, per-head scales, stream | 0.45 | 0.453 | `make test` (`perf_d256`, seed 50) |
| decode, d = 128, BF16 cache, stream | 0.45 | 0.458 | `make test` (`perf_bf16`, seed 49) |
| prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.860 | `make test` (`perf_prefill`, seed 39) |
| accuracy of the FP32 result: 1K and 4K sweep, and 16K whole and split over BF16, FP8 and INT8 (per-head and per-token scales), d = 64, 128, 256, spreads 10, 20, 40 | 2^-9 of max abs(V) on 99.9 %, never above 2^-7 | worst 99.9th percentile 3.9e-5, worst element 4.1e-5 | `make accuracy` |
| accuracy, 16K context held just below the exponential tail's edge, S = 4 and 2 | as above | worst element 7.8e-5 (first-order tail before: 6.4e-4) | `make accuracy` |
| BF16 output against float64 | reported | worst 99.9th percentile 2.5e-3 | `make accuracy` |
| fault recovery, next job after a faulting job's completion | 2,000 cycles | at most 1,269 | `make test` (`read_errors`, `out_of_pool`, `dr4_late_bt_error`) |
| line and branch coverage from a random initial state, and the 61 cover points | 90 % | 99.4 % lines, 98.6 % branches, 61 points hit | `make coverage` |
| mutants | every row killed or proved, at most 2 waived | 30 rows: 24 killed, 2 proved equivalent by eqy (M24, M31), 2 waived (M09, M15), 2 survive (known issue) | `make mutants` |

Keys per cycle count from the first K or V beat to the last completion's
write response, without RVALID gaps. The throughput figures are those of the
seeds named. Other seeds land within about half a percent, which is also the
margin of the stream figures over their floors.

### Synthesis, gate level and layout

| item | result | make target |
| --- | --- | --- |
| engine, 8 × 128, ASAP7 slow corner, 3,000 ps | 6,081,137 cells (813,461 registers), area 933,636 µm², worst setup slack +3 ps | `make synth` |
| `hh_out_row` flat, 3,000 ps | 574,752 cells, worst setup slack +8 ps | `make synth` |
| `hh_score` flat, 3,000 ps | 783,341 cells, worst setup slack +2 ps | `make synth` |
| synthesized engine from X: control outputs known through reset and 4,352 cycles after | pass | `make gate` |
| synthesized engine: decode job, bit-exact | pass | `make gate` |
| layout at 1 × 32 (whole engine, 70 SRAM macros): nets routed, router DRC | 0 unrouted, 0 violations | `make pnr` |
| layout at 1 × 32: worst setup slack WC / BC | -219.0 ps / +503.2 ps (known issue) | `make pnr` |
| layout at 1 × 32: worst hold slack WC / BC | -328.2 ps / -246.0 ps (known issue) | `make pnr` |
| routed netlist against its RTL | not proved (known issue) | `make pnr` |

The engine is too large to synthesize flat in 24 GB, so the engine run keeps
`hh_out_lane` whole and places it 1,024 times. That run does not time paths
across the lane's borders, and `make synth` times them in the flat run of
`hh_out_row`. The synthesis tool trades spare time for area, so its slack is
always near zero and moved by up to about 60 ps between equivalent builds.

The layout places and routes the whole engine at `NUM_ROWS` = 1 and
`DOT_WIDTH` = 32 from one `config.mk` and one SDC (`syn/pnr`). The fetch path,
with its two 1,024-bit read ports and reorder buffers, does not shrink with
the parameters, and 32 lanes is the smallest size at which synthesis keeps
every reorder-buffer macro. Laying out units alone would need port budgets
that the design does not define. `syn/pnr/README.rst` gives the figures.

## Known issues

- Layout (`make pnr`) misses timing. Hold fails by 328.2 ps at WC and 246.0
  ps at BC, from `axm_rvalid` to `u_mport.r_valid_s1`: inputs held 50 ps past
  the ideal clock edge meet a clock tree of 0.50 to 0.65 ns, the 100 ps
  uncertainty applies to hold on every path, and the hold repair stops at its
  buffer limit. Setup fails by 219.0 ps at WC on an input padded for that hold.
  Before the hold repair the worst setup paths were the outputs `axv_rready`,
  `axk_rready` and `axm_arvalid` (-98.8 ps), which logic drives after the
  registers. Closing this needs those outputs registered and a decision on how
  the port budgets see the clock tree. Two runs were made.
- The routed netlist is not proved equal to its RTL. A run whose job did not
  name the reset ended with no answer after 33 minutes. With the reset named,
  the routed `hh_cmd` alone is proved in seconds, and the run of the whole
  engine was not taken to its end.
- Throughput margins are thin. The streams sit near 90.5 % of one key per
  cycle, or of one key every two cycles, against floors of 90 %, and seeds
  differ by about half a percent. `perf_tok_d256` (d = 256, FP8, per-token
  scales) lands at 0.449 against 0.45 on its seed and is listed in
  `dv/tests/known_issues.txt`. In the stream runs the port moves one beat per
  cycle and the memory model, which serves due bursts in random order, then
  delays some bursts past 500 cycles. About 1.7 % more is lost at each pass
  end, where the gate waits for the output array to be released.
- Synthesis margins are thin. The engine run meets 3,000 ps by 3 ps and the
  flat `hh_score` run by 2 ps, where equivalent builds moved by up to 60 ps. In
  `hh_wgt` the loop path from the substream select through the first stage of
  the shared adder meets by 12 ps and missed by 64 ps with an equivalent
  rewrite of that adder.
- The engine is synthesized with `hh_out_lane` kept whole, because a flat run
  needs more than 16 GB. Paths across the lane's borders are timed by the
  flat `hh_out_row` run at the unit budget of `syn/unit.sdc`, not in the
  engine's own run.
- BF16 rounding alone: the BF16 output's 99.9th-percentile error is 2.5e-3 of
  max abs(V) (INT8, 1,024 keys, spread 40), above 2^-9. The FP32 result it is
  rounded from meets the target, and the output is checked to be its exact
  rounding.
- Accuracy outside the stated domain of the arithmetic note: products that
  cancel in the aligned window (error 6.1e-2 of max abs(V)), scores near 2^17
  (3.8e-3) and V scales below 2^-97. `make accuracy` reports the first two.
- A lone single-KV-head decode lands at 0.79 keys per cycle, because its tail
  holds two write-response latencies (outputs, then the completion).
- Merge jobs merge one row at a time at M-port rate. They have no throughput
  target.
- Reduced `DOT_WIDTH` builds elaborate, but key assembly is meaningful only at
  128, so reduced sizes are for layout only.
- The watchdog charges a job until hh_mrg reports it done, not until its
  completion entry's write response.
- Two mutants survive (`dv/mutants/mutants.tsv`). M05 (the descriptor capture
  register also written on idle cycles and on a burst's second beat) and M25
  (the reset value of a read-out field that its consumer reads only with its
  valid) look equivalent but are not proved. For M25, eqy finds a difference
  only from a start state that no reset has reached. M09 is waived: it moves
  a faulting job's end one cycle earlier, which no test can see.
- The early hand-back of reorder-buffer spans is proved bounded (12 cycles at
  8 slots), not in full, because the full proof did not converge in ten
  minutes. The slot-reuse protocol model and the bound checkers cover it
  beyond that depth.
- In `kvf_latency_drop` only V beats return into slots whose earlier beat is
  still unread, never K beats. The START-wait assertion of the entry gate is
  rarely stressed in simulation. Its formal proof holds.
- In the gate-level runs, 2,868 register bits that synthesis turned into
  constants start known rather than at X.
- Coverage runs a subset of the test list. The whole list was last measured
  from the zero state, on an earlier build.
- `.ci/run` takes 37 minutes on eight cores against an aim of half an hour,
  and about 76 minutes of CPU time on two. The coverage runs use four
  processes whatever the machine has.

## Release

This is not a release. Synthesis at full size meets 3.0 ns and the gate-level
runs pass, but the layout misses setup and hold, the routed netlist has no
equivalence proof, and `perf_tok_d256` is below its floor (see the known
issues). No known issue is data corruption, a hang or a missing feature.

## CI

`.ci/run` installs its packages into a virtual environment and runs `make
ci`. In a clean clone with an empty HOME on an eight-core machine it passed in
37 minutes of wall time and 152 minutes of CPU time: lint, elaboration and the
model's self-checks took about 2 minutes, `make test` (122 runs) 11,
`make accuracy` 2, `make coverage` 17 with its Verilator build, `make formal`
2 and `make mutants` 7. On a two-core machine the CPU time alone comes to
about 76 minutes. That run has not been made.
