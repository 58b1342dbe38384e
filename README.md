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
              |                  +-----> hh_deq ---> hh_rope ---> hh_score ---> hh_logit ---> hh_wgt ---> hh_out
              |                              |                                                                |
              +------------------------------+-------------------------------------------- hh_mrg <-----------+
```

## Features

- Decode with grouped-query heads (group 1 to 8 folded onto 8 rows), prefill
  with causal masks, sliding windows, per-sequence lengths, split-context
  partition jobs and merge jobs, which may run on another instance.
- Head dimension 64, 128 or 256. Key-value cache in BF16, FP8 E4M3 or INT8 with
  per-head or per-token scales, in pages of 16, 32 or 64 tokens.
- Block-scaled FP4 E2M1 caches, two elements a byte: MX blocks of 32 elements
  with an E8M0 scale and NV blocks of 16 with an E4M3 scale, read from the
  scale arrays through the scale rings, with or without a per-head FP32
  scale. `hh_deq` folds each block scale into its elements exactly, so the
  units behind it see no block, and jobs of the other cache types keep their
  results bit for bit.
- Two 1024-bit AXI4 read managers for K and V pages (32 outstanding bursts
  each, out-of-order and interleaved returns, 64 KB reorder buffers in SRAM
  macros), a 256-bit AXI4 manager for everything else, an AXI4-Lite register
  port and a level interrupt. Inputs are registered at the pins and outputs
  leave registers.
- Softmax by the FLASH-D sigmoid recurrence over four substreams per row,
  merged in place at the end of the row, with piecewise-linear sigmoid and
  log-sigmoid units, a second-order exponential tail and a drop threshold.
- Tree masks for speculative decoding. A prefill or partition job can check a
  tree of up to 64 draft tokens, in which each query attends the committed
  prefix (cut by the window) and the tree tokens that its 64-bit bitmap names.
  The bitmaps are read from a tree-mask table with the queries, and merge
  jobs take several query tokens, so split tree jobs can be merged.
- Rotary position embedding applied to keys as they load. A decode, prefill
  or partition job, tree jobs included, may name a frequency record and have
  the first R = d, d/2 or d/4 elements of every key rotated, as interleaved
  pairs or half pairs, by the key's position (a tree key's depth position).
  `hh_rope` holds a multiplier-free rotator for each pair of a chunk and
  compensates its gain inside the unit. Queries arrive rotated by the host,
  V is not rotated, and jobs without rotation keep their results bit for bit.
- Logit soft-capping and ALiBi bias. A decode, prefill or partition job,
  RoPE, FP4 and tree jobs included, may cap its scores as c · tanh(s / c) and
  add the bias m · (p_k - p_q) of each query head's slope, the cap first.
  Software folds 1/c into the softmax scale, so the engine computes
  CAP · T(u) with no divider, T being the engine's tanh from a generated
  table of quadratic segments. CAP and the slopes come from a logit record
  that each pass reads with its queries.
  `hh_logit` applies both between `hh_score` and `hh_wgt` in 12 cycles, tree
  keys take their depth positions from `hh_rope`, and jobs without these
  bits keep their results and timing bit for bit.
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
| `scripts/` | PWL, RoPE and tanh table generators, mutant script, layout report check |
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
| `make test` | unit and top-level tests of `dv/tests/tests.txt` on every seed of the list, from a random initial state, with every checker bound (CI runs the first seed of each test) |
| `make accuracy` | the model's FP32 result and BF16 output against float64 NumPy and onnxruntime, contexts to 16K |
| `make coverage` | line, branch and cover-point coverage of a test subset from a random initial state (`dv/coverage/README.rst`) |
| `make formal` | SymbiYosys proofs (`formal/README.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` and the equivalence proofs of the rows no test can kill |

`.ci/run` first runs `make tools-check`, which fails if a tool that these
targets call is missing.

These run outside CI. The tools each step uses are listed in
`tools/README.rst`.

| target | what it does |
| --- | --- |
| `make synth` | synthesis of the shipped 8 × 128 engine at the ASAP7 slow corner against `syn/hh_top.sdc`, with flat runs of `hh_out_row`, `hh_score` and `hh_rope`; fails on any missed clock |
| `make synth-unit UNIT=<module>` | synthesis of one module against `syn/unit.sdc` |
| `make gate` | the engine's synthesized netlist from X: reset check and one decode job, bit-exact (`dv/gate/README.rst`) |
| `make pnr` | synthesis, layout and report check at reduced size, and the proofs that the routed netlist equals its RTL: against the synthesized netlist, and that netlist against the RTL unit by unit (`syn/pnr/README.rst`) |
| `make model` | the Murphi protocol models |
| `make soak SOAK_SEEDS=101-140` | the seeded tests of `dv/tests/soak.txt`, top-level and unit, on a range of new seeds, with the checks of `make test` |
| `make perf-pages` | every throughput row of the test list that has a floor, at the page sizes that the list leaves out (`dv/tests/perf_pages.txt`), held to that floor |

## Measured results

### Throughput

Keys per cycle count from the first K or V beat to the last completion's
write response. The figures, and the floors of 0.90, 0.85 and 0.45 that they
are held to, apply to the testbench's memory model and to the stream lengths
of the table. The model draws the latency of each read burst from 200 to 400
cycles once it has taken the AR, and of each write response once it has the
AW and the last W beat. In every cycle each port's model sends at most one
beat, of a due burst (the oldest of its ID whose latency has run out). Half
of the time it stays with the burst of the last beat, and otherwise it picks
any due burst at random, that one included, so the beats of several due
bursts interleave. These runs have no backpressure: RVALID has no gaps, and
ARREADY, AWREADY and WREADY stay high, because no run reaches the model's
limit of 64 read bursts per port. A stream is eight jobs of 4,096 keys, and
a prefill run 256 jobs. Shorter streams land lower (0.766 for a lone job),
and other service orders move the figures (see the known issues).

| set-up | floor | 16-token pages | 32-token pages | 64-token pages | tests (seed) |
| --- | --- | --- | --- | --- | --- |
| decode stream of single-KV-head jobs, d = 128, FP8, G = 8, 4,096 keys | 0.90 | 0.917 | 0.915 | 0.917 | `perf_stream` (30), `perf_stream_p32` (31), `perf_stream_p64` (34) |
| decode, one job over 8 KV heads | 0.90 | 0.931 | 0.924 | 0.921 | `perf_heads` (15), `perf_heads_p32` (16), `perf_heads_p64` (17) |
| decode, lone single-KV-head job | reported | 0.766 |  |  | `perf_lone` (29) |
| decode stream of `perf_stream`, the memory opening every due read burst before any gets its second beat | reported | 0.694 |  |  | `perf_stream_switch` (30) |
| decode with per-token scales, d = 128, FP8, G = 8, stream | 0.90 | 0.922 | 0.919 | 0.922 | `perf_tok_stream` (46) |
| decode with per-token scales, one job over 8 KV heads | 0.90 | 0.924 | 0.924 | 0.924 | `perf_tok_heads` (47) |
| decode with per-token scales, d = 256, FP8, stream | 0.45 | 0.468 | 0.468 | 0.468 | `perf_tok_d256` (48) |
| decode, d = 256, FP8, per-head scales, stream | 0.45 | 0.468 | 0.468 | 0.468 | `perf_d256` (50) |
| decode, d = 128, BF16 cache, stream | 0.45 | 0.467 | 0.467 | 0.467 | `perf_bf16` (49) |
| prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.878 | 0.875 | 0.875 | `perf_prefill` (39) |
| tree masks, 4,096-token prefix and a 64-node tree, G = 1, 8 jobs of 8 nodes | 0.85 | 0.922 | 0.922 | 0.914 | `perf_tree_g1` (79) |
| tree masks, the same tree, G = 8, 64 jobs of 1 node | 0.85 | 0.945 | 0.945 | 0.945 | `perf_tree_g8` (80) |
| tree masks, the set-up of `perf_tree_g1`, BF16 cache | 0.45 | 0.466 | 0.466 | 0.469 | `perf_tree_bf16` (85) |
| tree masks, the set-up of `perf_tree_g1`, FP8, d = 256 | 0.45 | 0.469 | 0.469 | 0.469 | `perf_tree_d256` (86) |
| RoPE decode stream, d = 128, FP8, G = 8, 4,096 keys, every job rotating its keys | 0.90 | 0.922 | 0.922 | 0.922 | `perf_rope_stream` (153) |
| RoPE prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.867 | 0.867 | 0.866 | `perf_rope_prefill` (154) |
| RoPE decode, d = 128, BF16 cache, stream | 0.45 | 0.470 | 0.470 | 0.470 | `perf_rope_bf16` (155) |
| RoPE decode, d = 256, FP8, stream | 0.45 | 0.464 | 0.464 | 0.464 | `perf_rope_d256` (156) |
| RoPE tree jobs, the set-up of `perf_tree_g1` | 0.85 | 0.918 | 0.918 | 0.918 | `perf_rope_tree_g1` (157) |
| FP4 MX decode stream, d = 128, G = 8, 4,096 keys | 0.90 | 0.954 | 0.952 | 0.950 | `fp4_perf_mx_stream` (211) |
| FP4 NV decode stream, d = 128, G = 8, 4,096 keys | 0.90 | 0.950 | 0.954 | 0.950 | `fp4_perf_nv_stream` (212), `fp4_perf_nv_stream_p64` (212) |
| FP4 NV, one job over 8 KV heads | 0.90 | 0.950 | 0.947 | 0.952 | `fp4_perf_nv_heads` (213) |
| FP4 NV decode stream, d = 256 | 0.45 | 0.485 | 0.485 | 0.486 | `fp4_perf_nv_d256` (214), `fp4_perf_nv_d256_p64` (214) |
| FP4 NV prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.892 | 0.892 | 0.891 | `fp4_perf_nv_prefill` (215) |
| soft-cap decode stream, d = 128, FP8, G = 8, 4,096 keys | 0.90 | 0.917 | 0.917 | 0.917 | `perf_softcap_stream` (371) |
| ALiBi decode stream, d = 128, FP8, G = 8, 4,096 keys | 0.90 | 0.916 | 0.916 | 0.916 | `perf_alibi_stream` (372) |
| soft cap and ALiBi, one job over 8 KV heads | 0.90 | 0.914 | 0.914 | 0.914 | `perf_logit_heads` (373) |
| soft-cap prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.868 | 0.867 | 0.867 | `perf_softcap_prefill` (374) |
| ALiBi prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.869 | 0.867 | 0.868 | `perf_alibi_prefill` (375) |
| RoPE and soft-cap prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.861 | 0.863 | 0.859 | `perf_rope_softcap_prefill` (376) |
| soft-cap decode, d = 256, FP8, stream | 0.45 | 0.462 | 0.462 | 0.468 | `perf_softcap_d256` (377) |
| ALiBi tree jobs, the set-up of `perf_tree_g1` | 0.85 | 0.912 | 0.912 | 0.912 | `perf_alibi_tree_g1` (378) |

Every row with a floor runs at 16-, 32- and 64-token pages, and the two
reported rows at 16-token pages. The figures of the tests named in the last
column come from `make test`, on the seed given, which is the first seed of
the test and so runs in CI. The others come from `make perf-pages`, which
runs the row's test with `_p32` or `_p64` appended (for `perf_tok_d256`,
whose test has 64-token pages, `_p16` and `_p32`) on the row's seed. Other
seeds land within about half a percent (`perf_stream` 0.915 and 0.922 on
seeds 31 and 32). K and V bursts hold at most 16 beats, so an FP8 stream
with per-head scales at d = 128 sees the same bursts at every page size, and
the figures of the first two rows differ between columns because their tests
run on different seeds.

### Accuracy, coverage and tests

| item | target | measured | make target |
| --- | --- | --- | --- |
| accuracy of the FP32 result: 1K and 4K sweep, and 16K whole and split over BF16, FP8 and INT8 (per-head and per-token scales), d = 64, 128, 256, spreads 10, 20, 40 | 2^-9 of max abs(V) on 99.9 %, never above 2^-7 | worst 99.9th percentile 3.9e-5, worst element 4.1e-5 | `make accuracy` |
| accuracy, 16K context held just below the exponential tail's edge, S = 4 and 2 | as above | worst element 7.8e-5 (first-order tail before: 6.4e-4) | `make accuracy` |
| accuracy of tree jobs: 4,096-key prefix and a random 64-node tree, BF16, FP8 and INT8, d = 128 and 256, G = 1 and 8, spreads 10 to 40, whole and split | as above | worst 99.9th percentile 3.7e-5, worst element 4.3e-5 | `make accuracy` |
| accuracy of RoPE jobs: 16K keys, G = 8, both pair styles, R = d, d/2 and d/4, d = 64, 128 and 256, BF16, FP8 and INT8 (per-head and per-token scales), spreads 10 to 40, half of them ending at position 2^24 - 2, whole and split | 2^-9 of max abs(V) on 99.9 %, never above 2^-7 | worst 99.9th percentile 4.7e-5, worst element 5.6e-5 | `make accuracy` |
| accuracy of RoPE, the review's RP-3 case just inside the per-pair bound, and outside it | as above inside, reported outside | 5.4e-5 inside, 0.462 outside | `make accuracy` |
| accuracy of FP4 jobs: MX and NV, d = 64, 128 and 256, scale modes 0 and 1 (all 12 combinations), 4K and 16K keys, spreads 10 to 40, block scales 2^-3 to 2^3 across each key, whole and split | 2^-9 of max abs(V) on 99.9 %, never above 2^-7 | worst 99.9th percentile 1.7e-5, worst element 1.7e-5 | `make accuracy` |
| accuracy of FP4, the review's FP-1 case just inside the chunk condition, and outside it | as above inside, reported outside | 2.5e-14 inside, 1.0 outside | `make accuracy` |
| accuracy of soft-cap and ALiBi jobs: 18 contexts to 16K keys, caps 5 to 100, slope sets of 8 to 64 heads, spreads of u to 40, with RoPE, FP4 and trees, whole and split | 2^-9 of max abs(V) on 99.9 %, never above 2^-7 | worst 99.9th percentile 3.5e-5, worst element 4.0e-5 | `make accuracy` |
| the engine's tanh T against float64 tanh, 2^24 inputs over every binade and segment edge | 2^-18 relative | worst 5.1e-7 (2^-20.9) | `make accuracy` |
| accuracy of soft cap, the review's SC-1 case inside the restated domain, and under the old condition | as above inside, reported outside | 1.15e-4 inside, 1.13e-2 outside | `make accuracy` |
| BF16 output against float64 | reported | worst 99.9th percentile 3.0e-3 | `make accuracy` |
| fault recovery, from a faulting job's completion to the next job's, where the next job is a short one queued with it (at most 300 keys over one or two KV heads, no merge) | 2,000 cycles | at most 1,341 | `make test` (`read_errors`, `out_of_pool`, `out_of_pool_busy`, `write_errors`, `dr4_late_bt_error`, `burst_edge_errors`, `tree_read_errors`, `tree_out_of_pool`, `tree_late_errors`, `shared_beat_errors`, `rope_read_errors`, `rope_tree_read_errors`, `rope_late_errors`, `fp4_read_errors`, `fp4_out_of_pool`, `fp4_abort_long_runs`, `logit_read_errors`, `logit_late_errors`) |
| line and branch coverage from a random initial state, and the 200 cover points | 90 % | 99.8 % lines, 99.5 % branches, 200 points hit | `make coverage` |
| formal proofs at small sizes | full proofs, a bounded one states its depth | every proof full (k-induction or PDR), and each cover task reaches its cases | `make formal` |
| mutants | every row killed or proved, at most 2 waived | 81 rows: 61 killed, 18 proved equivalent (M24, M31, M39, M41, M42, M45, M55, M68, M72, M76 and M83 by eqy, M05, M25, M48, M50, M53, M58 and M64 by a miter from reset), 2 waived (M09, M15) | `make mutants` |
| the first seed of every test of the list | no failure | 221 runs passed (106.0 CPU minutes) | `make test SEEDS_PER_TEST=1` |
| every test of the list on every listed seed | no failure | 351 runs passed (139.7 CPU minutes) | `make test` |
| seed soak: every test of `dv/tests/soak.txt`, top-level and unit, on new seed 701, on this RTL (release 1.4: seed 601; release 1.3: 137 tests on seed 501; release 1.2: 109 tests on seed 303; release 1.1: 86 tests on seed 202; release 1.0: 71 tests on seed 201) | no failure | 164 runs passed (50.8 CPU minutes) | `make soak SOAK_SEEDS=701` |

The fault-recovery limit is measured and held for a short next job only,
because a merge or a long decode after a fault needs more than 2,000 cycles on
its own.

### Synthesis, gate level and layout

| item | result | make target |
| --- | --- | --- |
| engine, 8 × 128, ASAP7 slow corner, 3,000 ps | 6,765,713 cells (944,709 registers), area 1,054,796 µm², worst setup slack +5 ps (release 1.4: 6,746,894 cells, +4 ps) | `make synth` |
| `hh_out_row` flat, 3,000 ps | 574,752 cells, worst setup slack +8 ps | `make synth` |
| `hh_score` flat, 3,000 ps | 991,419 cells, worst setup slack +191 ps | `make synth` |
| `hh_rope` flat, 3,000 ps | 544,216 cells, worst setup slack +19 ps | `make synth` |
| synthesized engine from X: control outputs known through reset and 4,352 cycles after | pass | `make gate` |
| synthesized engine: decode job, bit-exact | pass | `make gate` |
| layout at 1 × 32 (whole engine, 76 SRAM macros, 1,040,960 standard cells): nets routed, router DRC | 0 unrouted, 0 violations (release 1.4: 1,057,447 cells) | `make pnr` |
| layout at 1 × 32: worst setup slack WC / BC | +110.3 ps / +666.6 ps (release 1.4: +113.6 / +662.6 ps) | `make pnr` |
| layout at 1 × 32: worst hold slack WC / BC | +68.4 ps / +12.2 ps (release 1.4: +66.3 / +7.3 ps) | `make pnr` |
| layout at 1 × 32: the ports alone, against neighbours clocked from the earliest to the latest clock sink of each corner, worst setup / hold | WC: inputs +518.4 / +68.4 ps, outputs +194.2 / +211.2 ps; BC: inputs +785.7 / +27.0 ps, outputs +659.2 / +36.9 ps | `make pnr` (`make pnr-check`) |
| routed netlist against the synthesized netlist, register by register | equivalent | `make pnr` (`make pnr-equiv-route`) |
| synthesized netlist against the RTL: the eleven units, the reset synchronizer, the 16 lanes of `hh_rope`, the two chunk decoders of `hh_deq` and the top's own logic, each alone | all 31 proofs equivalent | `make pnr` (`make pnr-equiv-units`) |

The engine is too large to synthesize flat on our machine (a flat run went
past 15 GB and was stopped by the kernel), so the engine run keeps
`hh_out_lane` whole and places it 1,024 times. That run does not time paths
across the lane's borders, and `make synth` times them in the flat run of
`hh_out_row`. The flat runs of `hh_score` and `hh_rope` time the two largest
units that the engine's run builds flat as a whole. The synthesis tool trades spare time for area, so its slack is
always near zero and moved by up to about 60 ps between equivalent builds.

The layout places and routes the whole engine at `NUM_ROWS` = 1 and
`DOT_WIDTH` = 32 from one `config.mk` and one SDC (`syn/pnr`). The fetch path,
with its two 1,024-bit read ports and reorder buffers, does not shrink with
the parameters, and 32 lanes is the smallest size at which synthesis keeps
every reorder-buffer macro. Laying out units alone would need port budgets
that the design does not define. The layout's port budgets are the same as
those of synthesis. Once the clock tree is built, each port is timed at each
corner against a neighbour on the same clock distribution, clocked as early
as the engine's earliest clock sink or as late as its latest, whichever is
worse for the check, and the report check times the ports on their own in
that way. Hold keeps 50 ps of uncertainty where setup keeps 100 ps. Hold is
repaired after clock tree synthesis, after global routing and, by a hook of
ours, once more on the extracted wires after detailed routing. The layout's
synthesis keeps the borders of the units, of the pair rotators inside
`hh_rope` and of the chunk decoders inside `hh_deq`, so that each one's
netlist is proved equal to its RTL alone, and the routed netlist is proved
equal to that synthesized netlist. The proofs fail when a unit has no proof
of its own.
`syn/pnr/README.rst` gives the reasons and the figures.

## Known issues

- The layout's hold margin is thin and its hold repair is heavy. BC hold is
  met by 12.2 ps, on a path into a reorder-buffer macro, and the inputs meet
  BC hold by 27.0 ps. WC setup is met by 110.3 ps, inside an output lane's
  multiply-add. Under the former port constraints the path from the input
  `axm_wready` through the load enable of the M port's W slice met it by
  41.5 ps in release 1.2 and by 12.2 ps in an earlier layout of the FP4 RTL,
  so placements move such paths by tens of picoseconds. The clock tree's
  skew is 124.5 ps at WC, and hold takes 227,167 buffers in four repairs,
  about a fifth of the standard cells. The repair after clock tree synthesis
  stops at its buffer limit, and the later repairs finish the work
  (`syn/pnr/README.rst`).
- The layout times the ports against the tree's earliest and latest clock
  sinks, and the SRAM macros' clock pins are among the sinks, so at both
  corners the earliest sink is a scale-ring macro. That is more than a
  neighbour built of flops needs. The flow's constraints take the two sinks
  after clock tree synthesis, and only the hold repair on the routed wires
  and the sign-off report take them again from the routed tree, so the
  setup repair after global routing works on the sinks of the unrouted
  tree. The report check's port figures do not depend on that choice.
- The K and V ports keep a port-mode gate in front of their registers
  (`hh_rd_guard`): ARVALID and RVALID are masked until the port is live and
  RREADY is held high in the quiet interval, one or two gates after the mode
  registers. Moving the gate behind the port registers would delay RREADY of
  the quiet interval by a cycle after reset.
- The throughput margins are small. The rows of one key every two cycles land
  between 0.462 (`perf_softcap_d256`) and 0.470 against their floor of 0.45,
  and the FP4 NV stream at d = 256 at 0.485 and 0.486. The one-key-per-cycle
  rows sit between 0.914 and 0.931 against 0.90 (the FP4 rows between 0.947
  and 0.954), the prefills between 0.859 (`perf_rope_softcap_prefill` with
  64-token pages) and 0.878 against 0.85 (the FP4 NV prefill at 0.891 and
  0.892), and seeds differ by about half a percent. In the stream runs the port moves one beat per cycle while the
  memory model interleaves the beats of its due bursts, and the gate, which
  reads in key order, waits for the oldest burst. At each pass end the gate
  waits for the output array to be released, which takes 139 cycles at
  d = 256.
- A lone single-KV-head decode lands at 0.766 keys per cycle and is reported,
  not held to the 0.90 floor. Its tail holds two write-response latencies
  (outputs, then the completion entry). At the memory model's mean latency
  of 300 cycles even an ideal pipeline would reach only 4,096 / 4,696 = 0.87.
  The floor is measured on streams of jobs and on one job over eight KV heads.
- Synthesis margins are thin. The engine run meets 3,000 ps with 5 ps to
  spare, on a path from `hh_rope`'s pass register into the first stage of a
  pair rotator. The run of release 1.4 met it by 4 ps on a path in the output
  lane's multiply-add, and the run of release 1.2 by 0 ps.
  Equivalent builds have moved by up to 60 ps. At the default effort
  the engine missed by 12 ps on a path in the merge unit's multiply-add after
  the tree-mask work, so the engine is synthesized at a higher effort
  (`tools/README.rst`).
  In `hh_wgt` the loop path from the substream select through the first
  stage of the shared adder meets by 12 ps and missed by 64 ps with an
  equivalent rewrite of that adder.
- The engine is synthesized with `hh_out_lane` kept whole, because a flat run
  went past 15 GB and was stopped. Paths across the lane's borders are timed
  by the flat `hh_out_row` run at the unit budget of `syn/unit.sdc`, not in
  the engine's own run.
- The BF16 output's 99.9th-percentile error is 3.0e-3 of max abs(V) (an
  INT8 tree job with ALiBi at d = 256), and 2.5e-3 without a soft cap or
  ALiBi (INT8, 1,024 keys, spread 40), above 2^-9, from the BF16 rounding
  alone. The FP32 result it is rounded from meets the target, and the output
  is checked to be its exact rounding.
- Accuracy outside the stated domain of the arithmetic note is not held to
  the target. Products that cancel in the aligned window reach an error of
  6.1e-2 of max abs(V) and scores near 2^17 reach 3.8e-3 (`make accuracy`
  reports both), and V scales below 2^-97 are not covered.
- Merge jobs merge one row at a time at M-port rate. They have no throughput
  target.
- Reduced `DOT_WIDTH` builds elaborate, but key assembly is meaningful only at
  128, so reduced sizes are for layout only.
- Two mutants are waived (`Makefile`, `dv/mutants/mutants.tsv`). M15 sets a
  done report's valid flop in reset, which is read only with a busy flag that
  resets to 0. M09 holds one job's end for a cycle while another job's fault
  is reported, and no order, code or result changes.
- The START-wait assertion of the entry gate is rarely stressed in
  simulation: in the fetch unit's bench only `kvf_errors` makes a START wait
  (four waits, the longest 19 cycles against the bound of 51). Its formal
  proof holds.
- `kvf_latency_drop` returns K beats into unread slots only with keys of 64
  bytes, two to a beat. With keys of a whole beat the planner reserves a
  burst's slots only after the gate has reached them, so a fast K beat cannot
  overtake the gate. Its goal is a total over four latency drops (at least 24
  K and 24 V returns), not a minimum per drop.
- In the gate-level runs, 8,076 register bits that synthesis turned into
  constants start known rather than at X (2,901 before the RoPE work).
- CI meets its aim of half an hour on an eight-core machine (29.1 minutes,
  CI below) but not on two cores: its 180 minutes of CPU time would take
  about 90 minutes there (145 CPU minutes took 74 minutes for release 1.3),
  inside CI's limit of 120 minutes but with little room. Most of it is
  `make test` (106 minutes of CPU time) and the mutant runs (26). No test
  was dropped.
- The store of generated cases keys each case on the files that the case
  generator reads today (`dv/model`, `scripts`, `rtl/include` and
  `rtl/common`). A generator that comes to read a file elsewhere needs its
  folder added to the key, or a stale case could be copied.
- Coverage runs a subset of the test list, picked from a run of the whole
  list from a random initial state on the build of the soft-cap and ALiBi
  work. Tests added since (`ring_cons_early`, `ring_cons_rewind` and the two
  `overlap_*_mix` tests) are not in the subset.
- The fault tests that fail a frequency or bitmap burst of a later pass alone
  (`rope_late_errors`, `tree_late_errors`) can show only the completion code
  and the unfaulted jobs, because the interface leaves a faulted job's
  outputs unspecified. That only the chosen pass failed rests on the memory
  model's count of the range's reads.
- `kv_stall_errors` holds RREADY low for long stretches after a read error,
  so its recovery time (about 7,700 cycles) would measure the stalled job,
  not the 2,000-cycle fault-recovery limit. The test neither prints nor
  checks it. The limit is measured by the other fault tests of the results
  table, which bound it (`+max_recovery`).
- `hh_cmd`, `hh_bt`, `hh_kvf_gate`, `hh_out_row` and `hh_wgt_row` declare
  `NUM_ROWS` only because the pass record of `hh_stream.vh`, which they
  include for other records, is sized by it. No logic in them reads it, and
  `hh_top` sets it, so reduced builds are consistent. Splitting the include
  would let them drop it.
- ARID of the K and V ports is unknown from the assertion of reset to the
  first clock edge, and 0 after it, while ARVALID is low. Release 1.0 reset it
  to 0 at once. The port's AR slice is now the common slice `hh_skid`, whose
  payload registers have no reset, like those of the M port.
- The register port's READY outputs are registers, so each is high at most
  every other cycle, and an access presented in the first cycle after reset
  waits one cycle.
- The bound check that no key of a tree pass enters before the pass's
  bitmaps are written (`hh_deq_chk`) skips jobs that are aborted or whose
  query or bitmap read failed, because their keys may reach the gate before
  the abort does.
- Two bound assertions of the tree path take their expected values from the
  design. `a_attend_rule` (`hh_score_chk`) uses each row's stored lower bound
  and bitmap, and `a_fault_code` (`hh_deq_chk`) the unit's own flag for a
  bitmap burst. They check the attend step and the code path, and the values
  themselves are checked only by the bit-exact comparison with the model.
- Mutant M33 (merge jobs given QPOS all ones at parse) is caught by the bound
  assertion `a_merge_job_qpos`, which checks a field of the job record that
  no output shows. Whether an output of `tree_parse_edges` changes with it was
  not checked.
- Loading a tree row's own lower bound at START relies on the row's bitmap
  record being written before the pass's START reaches `hh_score`. The bound
  assertion `a_tree_start_after_bitmaps` (`hh_deq_chk`) checks this, and like
  the key check beside it skips jobs that are aborted or whose query or bitmap
  read failed. The tie between `SCORE_TREE_LAT` and the stages of
  `hh_score_tree` is checked by an assertion in simulation, not at build time.
- The search times of the layout's proofs against the RTL move a great deal
  with the machine's load. The proof of `hh_out` took 150 s in the layout
  run of this tree, 113 s in that of release 1.3 and 2,980 s of its 3,600 s
  budget in that of release 1.2, on a machine loaded several times over, so a busier run could end
  without an answer. The 16 lanes of `hh_rope` and the reset synchronizer
  have no reset input and are proved from any power-up state.
  No gate-level run rotates keys, and the routed netlist has no gate-level
  run.
- Rotated keys are held to the accuracy target only inside the arithmetic
  note's per-pair bound (abs(q_j) times the larger abs element of k_j's pair
  times sc at most 2^4). The case of the design review's RP-3, a BF16 key
  pair of 1.0 and 2^-20 against a query pair of 2^-20 and 2^20, lies outside
  it and errs by 0.462 of max abs(V) (`make accuracy`). The case just inside
  the bound errs by 5.4e-5.
- `hh_rope_tree` proves, on the whole of `hh_rope` at 10-bit phases, that a
  key of a RoPE pass at d = 64 or 128 gets ((PREFIX + c_m - 1) F) mod 2^10
  as a tree key and (p F) mod 2^10 otherwise, for one lane. Passes at d = 256
  and the other lanes are checked in simulation only, by the phase assertion
  of `hh_rope_chk`. The key order that the phase accumulator relies on is an
  assumption of the proof, asserted in every simulation (`a_key_order`) but
  not proved, and the step from the accumulator to p F is taken from the
  proof of `hh_rope_phase` rather than proved in one model. The proof takes
  about 14 minutes of CPU time (18 minutes of wall time), the longest of
  `make formal`, since tree passes with ALiBi also take the long path.
- Every key passes through the lanes of `hh_rope`, so tests without rotation
  already reach every line and branch of the unit. Its line and branch
  figures therefore say little about rotation, and the RoPE cover points of
  `hh_cover_chk` carry that part.
- The throughput floors are held under the testbench's default memory model
  alone, which stays with a burst half of the time. When the memory shares
  its beats evenly among all due bursts (`+rd_switch`), the decode stream of
  `perf_stream` lands at 0.694 to 0.698 keys per cycle on seeds 30 to 32,
  far below the 0.90 floor. Every K/V burst holds at most 16 beats, so the
  page size does not matter (a run of seed 30 with 32- and 64-token pages,
  outside the test lists, also gave 0.694). The gate reads keys in order,
  and each burst holds its reorder-buffer slots from its issue until its
  keys are read, so the oldest burst completes only after about the whole
  buffer has arrived, whatever the burst length. Throughput then follows R /
  (L + R), with R the 512 beats of the buffer and L the mean latency,
  instead of min(1, R / L). The interface does not yet state the return
  order that the throughput targets assume. Bursts that share an ID and
  return in order within it, a larger buffer with more IDs, or keys taken
  out of order across pages would each recover part of the loss, at the cost
  of an interface change, area or the bit-exact order of the accumulation.
  RREADY drops about 200 times on each port in that run, because beats that
  meet a bank conflict wait in the six-entry write queue, which costs about
  0.4 % of the cycles.
- The check that a job presents no read more than 24 cycles after its read
  error, the interface's bound, charges neither per-token and block-scale
  reads nor merge jobs. The longest lag seen is 8 cycles. A block-table read
  error has no bound in cycles: the job may go on reading the pages of the
  entries before the erroring beat, as it does before an entry out of the
  pool. The testbench holds it to that rule, but only on the job's first
  read of the erroring beat and only when no other job in flight reads that
  beat.
- The interface gives no row for a block-table, K/V page, per-token scale or
  block-scale read that meets an output or partial-state write of its own
  job or of a later job, nor for a merge job's partial-state read that meets
  a later job's write. Of the reads whose order is free, only two-beat
  frequency reads are made to mix: `overlap_passes_mix` and
  `overlap_earlier_mix` have the memory model split one such read, one for
  each free row, so that its first beat is old and its second new, and
  memory must match that mix's outcome. The races over a single query,
  scale-table or bitmap beat cannot mix within a burst, and no burst returns
  a new beat before an old one, because the memory model applies a write
  burst whole. K and V read beats are 128 bytes while writes are 32-byte
  beats, so a mix inside a K or V beat is not excluded by the interface.
- The read-out of `hh_out` now wins the merge unit's row-buffer banks over the
  writer, which shortened the pass switch of `perf_rope_d256` from 193 to 139
  cycles. During a read-out the writer gets only the banks that the intake
  leaves free, so a job's last write beat can land about ten cycles later.
- The proofs of mutants M48, M50, M58 and M64 rest on rules about what reads
  a register that the mutant sets in reset. Each rule is a bound assertion
  that runs in every test (`a_depth_read_written`, `a_phase_read_written`,
  `a_step_follows_key`, `a_bank_read_after_start`), not a proof. M50 is
  proved at 12-bit phases and 6-bit positions, and M58's
  proof covers the phase level, with the step to the whole of `hh_rope`
  taken from the unit's structure. Under load one eqy proof (M41) once ran
  past its 600 s time-out before it passed.
- The proof that the scale rings never store a beat over one not yet read,
  and that each slot is read once per reservation (`hh_kvf_ring`, every slot
  of both rings at full size, about half a minute of CPU time), assumes of
  the planner what the proof of `hh_kvf_plan` shows: each run starts at the
  ring pointer and fits the ring. It also relies on the four-deep request
  queue between them keeping order, which the FIFO proof shows at a depth of
  three, not four. A planner fault that takes the V ring's room from the K
  count is found by the proof of `hh_kvf_plan` only at step 77, and writing
  its trace had not ended 6 minutes later, so such a fault fails `make
  formal` at the job's time-out of 900 s, without a trace. The planner's ring
  counts are also checked in simulation (`hh_kvf_scale_chk`).
- The `key` task of the `hh_kvf_gate` proof takes the gate's own residency
  and scale decisions as its definition of a ready key, so a gate that reads
  a key before its V beat 0 is resident passes it. That only resident beats
  are read is asserted in simulation (`a_read_k_resident`,
  `a_read_v_resident`).
- Block-scale runs are cut at every 256-byte boundary, so a run that starts
  inside a 256-byte window can take one burst more than it needs.
- The units that the soft-cap and ALiBi work changed were synthesized alone at
  3,000 ps (`make synth-unit`) and meet it, `hh_logit` by 6 ps (the pass bank
  register's fan-out into the slope multiply), `hh_deq` by 18 ps and
  `hh_rope` by 19 ps. Synthesis trades spare time for area, so these margins
  move between equivalent builds.
- The design review's FP-1 case lies outside the arithmetic note's chunk
  condition: chunk sums of 1.5 · 2^128 and 2^128 saturate before the
  per-head scale, and the FP32 result errs by 1.0 of the largest abs(V)
  (`make accuracy`). The case just inside the condition errs by 2.5e-14.
- `fp4_abort_long_runs` recovers from its faults in 1,334 to 1,686 cycles on
  eight seeds, against the limit of 2,000, because its faults fall on d = 256
  jobs with 1 KB scale runs and latencies of up to 600 cycles.
- Some constants of the FP4 logic are declared more than once: the field
  positions of a scale-run request in `hh_kvf_plan` and `hh_kvf_scale`, and
  the FP8 exponent offset and subnormal exponent in `hh_deq_elem` and
  `hh_deq_chunk`. The definitions file could hold each once.
- The coverage run takes 26 runs, each a test and a seed, picked as the
  cheapest set that reaches every line, branch and cover point of the whole
  list. The set has no slack, so it is to be picked again (`cov_report.py
  --pick`) whenever tests or the RTL change.
- The design review's SC-1 case under the old domain condition (sc at the
  note's bound, CAP = 100) errs by 1.13e-2 of max abs(V) (`make accuracy`).
  Inside the restated domain, where the conditions on sc apply to sc · CAP,
  it errs by 1.15e-4.
- The rule that `hh_deq` writes a logit bank only after the bank's free pulse
  (SC-2) is proved on the whole of `hh_deq` (`hh_deq_logit`). The proof of
  `hh_logit` assumes the rule and proves that each free pulse names a loaded
  pass not yet freed, which the first proof assumes. Both rest on the gate's
  rule that a START enters only after its pass's credit, which is asserted
  in simulation, not proved. The `hh_logit` proof runs at one row with every
  operand tied to zero, so it covers the path, the banks and the free pulse,
  and the values written and the arithmetic are checked in simulation only.
- The SC-2 tests answer the logit-record reads at once, so that a freed bank
  is reused as soon as it can be, but only the cover points and the bound
  checkers show that the hazard window is reached. The cover points of the
  distances and of the bank changes rebuild the bank from the ports, which
  holds because `hh_deq` writes the settings of a pass exactly once, in the
  cycle of its credit (proved by `hh_deq_logit`).
- The top-level check of completion-ring room (`a_cmpl_room`) accepts an
  entry whose slot was free under any CRING_CONS value in force since the
  response of the entry four before it, so an entry written after CONS was
  rewound still passes it. The ports give no bound on the cycles from the
  engine's room test to AWVALID. The room is checked at the entry's issue
  inside the command unit (`a_slot_released`, and the `hh_cmd_cmpl` proof).
- The testbench does not check the per-head scale-table reads (one 32-byte
  beat per pass with keys, once, on ID 2), the watchdog's first charged
  cycle, or K_READ for K and V error beats taken in the same cycle. No test
  reads OUTST_K, OUTST_V or OUTST_M in a cycle next to a port handshake,
  clears an IRQ_STATUS cause in the cycle it is set, or issues a completion
  entry in the first cycle that a CRING_CONS write makes room, so the checks
  of these cycles are not exercised.
- `hh_deq_logit` registers the bank write's data, about 480 flops, although
  registering the enables and the slot index alone would write the same
  values a cycle later.
- The V line of the entry gate grew to 50 stages for the longest V delay, and
  a START now waits at most 51 cycles for it to drain. At a pass end of a job
  without logit it drains about three cycles before the output array is
  released, so a shorter END sequence in `hh_wgt` would let
  the V line, not the release, set the pass switch.
- `hh_logit_path` repeats about 40 lines of `hh_rope_path` (the path choice
  and bank count from every START, and the side pipeline of the long path),
  with its own latency and free pulse. One module with the latency as a
  parameter could serve both, but `hh_rope_path` and its proofs and mutant
  rows were left as they are for this work.
- Mutant M87 turns the step of a loop in `hh_logit_path` around, so the
  loop runs through about 2^32 steps at every clock edge before
  `a_long_latency` of `hh_logit_chk` kills it, about 340 s of CPU time, the
  most of any row. The miter of M53 lists the registers and ports of
  `hh_deq_qload` and has to be written again whenever they change.
- The tanh table is fitted with NumPy's least squares, so a build of NumPy
  with another BLAS could round a coefficient differently, and the
  generator's check of the committed table would then fail, as the PWL
  table generator could.

## Release

Release 1.4 is the tree of the commit that names it (tagged `v1.4`). It adds
logit soft-capping and ALiBi bias, the fourth item of the later work, to
every feature of release 1.3 (block-scaled FP4 caches), release 1.2 (rotary
position embedding on key load), release 1.1 (tree masks for speculative
decoding) and release 1.0. Every check of the release passes on its RTL.
Synthesis of the shipped 8 × 128 engine meets 3.0 ns (`make synth`), the
synthesized netlist leaves reset with its control outputs known and runs a
decode job bit-exactly (`make gate`), and the layout at 1 × 32 routes every
net with no router violation and meets setup and hold at WC and BC, with its
ports timed against the earliest and the latest clock sink of each corner
(`make pnr`). The routed netlist is proved equal to the synthesized netlist,
and that netlist to the RTL unit by unit, `hh_logit`, the lanes of `hh_rope`
and the chunk decoders of `hh_deq` included. The VERSION register reads 1.4
(0x00010004). No known issue is data corruption or a hang. Of the later
work, the backward pass is not built.

This tree adds no feature to release 1.4. It cuts K and V bursts at every
2 KB boundary and banks each scale ring four ways, which holds the
throughput floors at 32- and 64-token pages. Synthesis, the gate-level
runs, the layout with its port checks and every proof of the routed netlist
against the RTL were run on this RTL, with the figures above. The VERSION
register reads 1.4.

Release 1.3 (tagged `v1.3`) added block-scaled FP4 key-value caches to
release 1.2, and release 1.2 (tagged `v1.2`) added rotary position embedding
to release 1.1.

## CI

`.ci/run` installs its packages into a virtual environment, checks the tools
(`make tools-check`) and runs `make ci`, which runs each target in turn and
prints its wall and CPU time. The coverage build and `make formal` need
nothing that the other targets make, so `make ci` starts them at once in the
background beside lint and the test runs, prints their output when they end,
and lets `make coverage` wait for its build. CI runs the first seed of each
test (`CI_SEEDS_PER_TEST=1`), which for the throughput tests is the seed named
in the results table, and each mutant's test on its first seed. `make test`
runs every seed of the list, `make ci CI_SEEDS_PER_TEST=0` does so in CI's
order, and `make soak` runs the seeded tests on new seeds. Each simulation
builds and runs on one thread, because the runner fills the cores with runs.

Every simulation of one top and file set shares one build of the simulator,
and the runs whose cases are written by the model share those cases through a
store keyed on the generator's inputs, so coverage and the mutants copy the
cases that `make test` wrote. The longest runs start first. The coverage
build compiles its evaluation code at -Og, which takes 40 % less compile CPU
than -O1 for runs a fifth longer, and `make coverage` runs the 26 test and
seed runs of `dv/coverage/README.rst`. `make formal` runs each task of a
proof file on its own, longest first.

In a clean clone with an empty HOME, `.ci/run` passed on this tree in 29.1
minutes of wall time and 180 minutes of CPU time on the eight-core machine of
our development, with a proof run of ours beside it for its first ten
minutes (the apt packages were already installed). The one commit after that
run gives the planner's proof tasks a longer time limit.

| target | wall time | CPU time |
| --- | --- | --- |
| `make lint`, `make elab`, `make test-model` | 2.4 minutes | 1.8 minutes |
| `make test` (221 runs) | 16.7 minutes | 106.1 minutes |
| `make accuracy` | 2.0 minutes | 9.1 minutes |
| coverage build, in the background | 3.7 minutes | 6.6 minutes |
| `make coverage` (26 runs) | 1.8 minutes | 7.9 minutes |
| `make formal`, in the background | 19.1 minutes | 23.1 minutes |
| `make mutants` (81 rows, 79 run) | 6.3 minutes | 25.5 minutes |

The soft-cap and ALiBi work nearly doubled the CPU time of `make test` (62.9
minutes for release 1.3) with 45 test rows, among them eight throughput runs,
the three prefills taking about five minutes of CPU time each. Release 1.3
took 25.4 minutes and 130 minutes of CPU time, pinned to six cores, and 74.2
minutes and 145 minutes of CPU time pinned to two. A two-core machine has
not been tried on this tree.
