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
  log-sigmoid units, an exponential tail and a drop threshold.
- Non-finite inputs poison only their rows. Malformed descriptors are rejected
  at parse, out-of-pool block-table entries abort the job before any read to
  them, and bus errors and the watchdog end only their job.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, include files in `rtl/include`, file list `rtl/hh_top.f` |
| `dv/` | testbench, bound checkers, unit testbenches, reference model, tests, coverage |
| `doc/` | specification (`interface.rst`, `arithmetic.rst`), `architecture.rst`, `kvf_protocol.rst`, `design_review.rst` |
| `formal/` | proof harnesses |
| `model/` | Murphi model of the K/V read protocol |
| `sw/` | C register header |
| `syn/` | constraints |
| `scripts/` | PWL table generator, mutant script |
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
| `make accuracy` | the model's FP32 result and BF16 output against float64 NumPy and onnxruntime |
| `make coverage` | line, branch and cover-point coverage of a test subset (`dv/coverage/README.rst`) |
| `make formal` | SymbiYosys proofs (`formal/README.rst`) |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv` |

Outside CI, `make model` runs the protocol model and `make synth-unit
UNIT=<module>` synthesizes one module at the slow corner. The tools each step
uses are listed in `tools/README.rst`.

## Measured results

| item | target | measured | make target |
| --- | --- | --- | --- |
| decode, stream of single-KV-head jobs, d = 128, FP8, G = 8, 4,096 keys, latency 200 to 400, reordering | 0.90 keys per cycle | 0.914 | `make test` (`perf_stream`, seed 30) |
| decode, one job over 8 KV heads | 0.90 | 0.924 | `make test` (`perf_heads`, seed 15) |
| decode, lone single-KV-head job | reported | 0.79 | `make test` (`perf_lone`, seed 29) |
| prefill, 2,048-token causal, G = 1, 256 jobs | 0.85 | 0.864 | `make test` (`perf_prefill`, seed 39) |
| accuracy of the FP32 result, 1K and 4K keys, spreads 10 and 40, whole and split | 2^-9 of max abs(V) on 99.9 %, never above 2^-7 | worst 99.9th percentile 3.9e-5, worst element 5.2e-5 | `make accuracy` |
| BF16 output against float64 | reported | worst 99.9th percentile 2.5e-3 | `make accuracy` |
| fault recovery, next job after a faulting job's completion | 2,000 cycles | at most 1,291 | `make test` (`read_errors`, `out_of_pool`, `dr4_late_bt_error`) |
| line and branch coverage, and the 61 cover points of the test plan | 90 % | 99.2 % lines, 97.9 % branches, 61 points hit | `make coverage` |
| mutants killed | 30, at most 2 waived | 23 killed, 2 waived as equivalent, 5 survive (known issue) | `make mutants` |

Keys per cycle count from the first K or V beat to the last completion's
write response, without RVALID gaps. The throughput figures are those of the
seeds named; other seeds land within about half a percent.

Synthesis at the ASAP7 slow corner (`make synth-unit`, an estimate of the
layout) meets 3.0 ns for hh_cmd, hh_mport, hh_seq, hh_bt, hh_kvf, hh_deq,
hh_wgt, one hh_score row, one hh_out row and hh_mrg. The whole hh_score
misses, see below. The whole engine has not been synthesized or laid out.

## Known issues

- Timing: `make synth-unit UNIT=hh_score` misses 3.0 ns by about 122 ps at
  760,000 cells, in the first stage of the shared FP32 multiplier, although a
  single row meets with margin. `make synth` and `make pnr` of the whole engine,
  the equivalence check of the routed netlist and the gate-level test have not
  been run.
- BF16 rounding alone: the BF16 output's 99.9th-percentile error is 2.5e-3 of
  max abs(V) (INT8, 1,024 keys, spread 40), above 2^-9. The FP32 result it is
  rounded from meets the target, and the output is checked to be its exact
  rounding.
- Accuracy outside the stated domain of the arithmetic note: products that
  cancel in the aligned window (error 2^-4.0), scores near 2^17 (2^-8.0) and V
  scales below 2^-97. `make accuracy` reports the first two.
- The exponential tail uses w = e^x. Its bias gives 1.06e-3 of max abs(V) on a
  flat context whose V steps along the keys, inside the target. The corrected
  weight e^x (1 - e^x) is not built.
- Per-token scales cost throughput: 0.41 keys per cycle at d = 256, FP8,
  64-token pages (`dr6_token_scales`), because the scale reads share the M
  port.
- A lone single-KV-head decode lands at 0.79 keys per cycle, because its tail
  holds two write-response latencies (outputs, then the completion).
- Merge jobs merge one row at a time at M-port rate. They have no throughput
  target.
- Reduced `DOT_WIDTH` builds elaborate, but key assembly is meaningful only at
  128, so reduced sizes are for layout only.
- "Each page is read once per job" is checked only on tests whose jobs share
  no page (`+single_read`). The 16-bit ring index wrap is not tested.
- Coverage runs start from the zero state, because under Verilator the reset
  checker stops `reg_access` seed 2 at the first clock edge from a random
  state. The simulator's own runs start from a random state.
- The watchdog charges a job until hh_mrg reports it done, not until its
  completion entry's write response.
- The reorder-space reservation of hh_kvf is not proved formally, and the
  Murphi model leaves out the early slot hand-back.
- Five mutants survive (`dv/mutants/mutants.tsv`). M05 (descriptor capture
  register written on an idle cycle), M25 (reset value of a read-out field
  qualified by its valid) and M31 (`<` for `<=` in a minimum) look equivalent
  but are not proved. M09 (a job end leaving hh_kvf in the cycle of its own
  fault report) and M11 (a tag's fault-sent flag not cleared at its job's
  done report, which loses a second fault on that tag only if it comes before
  any other job completes) need a test.
