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
   (256 bit)  ^                  |                      |  K chunk     V chunk, fixed delay
              |                  |                      v               |
              |                  +-----> hh_deq ---> hh_score ---> hh_wgt ---> hh_out
              |                              |                                   |
              +------------------------------+--------------- hh_mrg <-----------+
```

## Features

- Decode with grouped-query heads (group 1 to 8 folded onto 8 rows), prefill
  with causal masks, sliding windows, per-sequence lengths, split-context
  partitions and merge jobs.
- Head dimension 64, 128 or 256. Key-value cache in BF16, FP8 E4M3 or INT8 with
  per-head or per-token scales, in pages of 16, 32 or 64 tokens.
- Two 1024-bit AXI4 read managers for K and V pages (32 outstanding bursts
  each, out-of-order returns), a 256-bit AXI4 manager for everything else, an
  AXI4-Lite register port and a level interrupt.
- Softmax by the FLASH-D sigmoid recurrence over four substreams per row,
  merged at the end of the row. Non-finite inputs poison only their rows.
- Malformed descriptors are rejected at parse, out-of-pool block-table entries
  abort the job before any read to them, and bus errors and the watchdog end
  only their job.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, include files in `rtl/include`, file list `rtl/hh_top.f` |
| `dv/` | testbench, bound checkers, unit testbenches, reference model, tests |
| `doc/` | specification (`interface.rst`, `arithmetic.rst`), `architecture.rst`, `design_review.rst` |
| `sw/` | C register header |
| `syn/` | constraints |
| `model/` | Murphi model of the K/V read protocol |
| `tools/` | commands and notes of the simulator, synthesis, layout and equivalence tools |

## Build and test

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `make lint` (Verilator and slang), `make elab` (elaboration checks for
latches, loops and driver faults) and `make test` (unit and top-level tests on
fixed seeds). `make model` runs the protocol model, outside CI. The tools each
step uses are listed in `tools/README.rst`.

## Measured results

No figure has been measured yet.

## Known issues

See the list below. Each line names a test, a target or a feature and the
reason it is open.
