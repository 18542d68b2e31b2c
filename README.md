# Abadan-CDE

Abadan-CDE is a DEFLATE compression and decompression offload engine for a storage
controller. Software places 64-byte job descriptors in eight submission rings in
host memory and rings a doorbell. The engine fetches each job, compresses or
decompresses it in raw, zlib or gzip framing, writes the output through a 256-bit
AXI4 manager port and writes exactly one 32-byte completion record per job. The
design is written in SystemVerilog for one 333 MHz clock on ASAP7.

```
 AXI4-Lite --> abz_cmd -- registers, 8 SQ/CQ rings, WRR dispatch, records, irq_o[7:0]
                 | compress job                       | decompress job
                 v                                    v
 source --> abz_lz_match -> abz_tok_buf -> abz_huff_tree -> abz_enc --> output
            (8 lanes,       (raw ring,     (sort, merge,     (header,
             16 hash banks,  match ring,    limit, codes)     packer, framing)
             8 windows)      histograms)
 source --> abz_inf_dec -> abz_inf_copy --> output        abz_cksum on both paths
            (abz_inf_hdr,   (32 KiB history)
             tables)
 abz_dma_rd (descriptors, SG lists, sources)    abz_dma_wr (outputs, records, hard stop)
        '---------------- one 256-bit AXI4 manager port ----------------'
 abz_integrity (ECC counters and injection)     abz_rst_sync (reset release)
```

## Features

- Eight queues with submission and completion rings in host memory, doorbells,
  weighted round-robin dispatch run separately for each datapath, completion
  coalescing by count and time, and a per-queue error state that software clears
  without resetting the engine.
- DMA read and write engines with scatter-gather lists, unaligned starts and ends,
  16 outstanding 128-byte bursts, no burst across 4 KiB, and a hard stop at the end
  of every destination.
- An LZ77 match finder that hashes eight positions a cycle into 16 banks of 1,024
  two-way rows over a 16 KiB window, with one-step lazy selection.
- Hardware dynamic Huffman: sort on a composite key, two-queue merge, depth replay,
  length limiting to 15 bits (7 for the code-length code), canonical codes and the
  run-length coded header, with an exact choice among stored, fixed and dynamic
  blocks.
- A decompressor for the full 32 KiB window with a 10-bit primary decode table,
  the stream checks that zlib's inflate applies, and CRC-32 and Adler-32 trailers.
- A per-job verify mode that inflates the compressor's output in the decompressor
  and compares its CRC-32 before the completion record is written.
- SECDED on the window, hash, raw-ring, match-ring and history memories and parity
  on the decode table, with error injection and counters.

The interface, the bitstream rules and the decompressor's checks are specified in
`doc/`:

| Document | Content |
|---|---|
| `doc/interface.rst`, `doc/interface_axi.rst` | Ports, reset, registers, descriptors, records, error codes, AXI rules |
| `doc/compression.rst` | Match, tree, block and framing rules that fix the compressed stream |
| `doc/decompression.rst` | Framing, stream checks, byte counts |
| `doc/verification.rst` | Reference model, testbench and test list |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |

The C register header is `sw/abz_regs.h`.

## Build and test

You need Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys
with its solvers, eqy, Python 3, ccache and zlib's development files. From a
clone:

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the shipped build
(`rtl/abz_top.f`). `make test` builds the corpus, runs every unit testbench under
`dv/unit/` and every top-level test in `dv/tb/tests.list` with coverage collection,
and prints one line per test and a closing count. `make elab` reads the whole
design into Yosys and fails on a latch, a combinational loop, an undriven or a
multiply driven net. `make coverage` judges the coverage data of that run against
90% of lines and branches and the cover points of the test plan. `make formal`
runs the SymbiYosys proofs in `dv/formal`. `make mutants` applies each deliberate
fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs its test. `.ci/run`
installs the Debian packages the checks use and runs the same command, printing
the time of each target and a closing `tests: N passed, N failed` line.

`make test` also builds the top-level testbench a second time with
`ABZ_ASAP7_MACROS` and the RAM macro models of `rtl/prim/asap7`, and runs
`smoke`, `ecc` and `random` on it (`make test-top-macro`, reported as
`top_macro`), so the macro path that synthesis uses is simulated too. The unit
testbench `dv/unit/prim_macro` checks every wrapper shape in use on the models.

`make synth` (whole engine, or `SYN_TOP=<unit>`), `make pnr PNR_TOP=<unit>` and
`make gate` run the ASAP7 flow in `$FLOW_HOME` and are not part of CI.
`SYN_PARAMS` and `PNR_PARAMS` set parameters of the top module for a reduced
size.

## Measured results

Each figure below was printed by the make target named beside it, on the
testbench's AXI memory model with a 150-cycle latency and no backpressure. The
targets are those of the requirements. Every figure is for the whole engine
(`abz_top` in the top-level testbench) unless the make target is a unit
testbench or a unit synthesis.

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| Compressor, 32 jobs of 64 KiB over 8 queues, doorbell to last record | text 7.53, binary 7.55, literal-heavy 7.24, random 7.81 B/cycle | at least 7 | `make perf` (`perf_compress_*`) |
| Compressor, one 64 KiB job alone | 3.66 to 4.44 B/cycle | reported | `make perf` (`perf_compress_*`) |
| 4 KiB compress job, doorbell to record | text 2,197, full alphabet 2,228, full alphabet with an 8-entry SG source 2,388 cycles | at most 3,000 | `make perf` (`perf_latency`) |
| Tree build, full alphabet (286 + 30 symbols) | 1,100 cycles (Fibonacci-like counts), 1,035 (random counts) | at most 1,500 | `make test-huff_tree` (unit) |
| Compressed size over the corpus against zlib level 1 | 1.033 times | at most 1.10 | `make test-model` (model) |
| Decompressor, every zlib level 6 stream of the corpus | 3.377 B/cycle over 56 streams (whole files 3.648, 64 KiB pieces 2.721, 4 KiB pieces 2.354) | at least 2.5 | `make perf` (`perf_decompress`) |
| Agreement with zlib on damaged streams | 2,240 of 2,240 | at least 99% | `make test` (`fuzz`, `fuzz_wide`) |
| Verified compress jobs | 3.58 B/cycle over 8 jobs of 64 KiB, 3,039 cycles for a 4 KiB job | reported | `make perf` (`perf_verify`, `perf_latency`) |
| RTL line and branch coverage, all tests | 99.4% and 98.6%, and 21 of 21 cover points | 90% | `make coverage` |
| Mutants killed, proved equivalent or waived | 34 killed, 4 proved equivalent with eqy, 2 waived of 40 | every row killed or proved, at most 2 waived | `make mutants` |

The compressor's output is compared bit for bit with the reference model in the
top-level tests, so the ratio measured on the model holds for the RTL on the
same data.

### Synthesis

`make synth` synthesizes the whole engine hierarchically at 3 ns on ASAP7 and
times it at the slow corner after buffering nets to a fanout of 24. Every RAM
wrapper chooses flops or macros by footprint, and no array of more than 4,096
bits is left in flops (verification document, Synthesis and layout). Slack is
for `clk_i` paths with the port budgets of `syn/constraint.sdc`.

| Run | Cells | Area (um2) | Macros | Worst setup slack (ps) | Time, peak memory | Commit |
|---|---:|---:|---:|---:|---|---|
| `make synth` (`abz_top`), before the RAM mapping | 1,733,535 | 456,125 | 857 | -1,199.3 | 2 h 1 min, 6.1 GB | a7d6132 |
| `make synth` (`abz_top`), after the RAM mapping | 1,109,605 before buffering | 384,189 | 946 | not finished | 2 h 4 min, 5.9 GB | c26f0f3 |

The worst paths of that run all start at the decoder's bit window and run
through the code-length decode of the dynamic header into the header state
(4,166 ps of arrival at WC). Earlier runs of the decoder used one code-length
lane, which hides this path. The header parse now registers the decoded
symbols, but that RTL has not been synthesized (known issues).

Before the RAM mapping the units were synthesized one by one (`make synth
SYN_TOP=<unit>`, commit 866d1f0 unless noted). Each unit's own run after the
mapping is listed beside it. The tree builder's "before" figure is from its
own run at commit 4bfac17.

| Unit | Cells before | Area before (um2) | Cells after | Area after (um2) | Macros after | Slack after (ps) | Commit after |
|---|---:|---:|---:|---:|---:|---:|---|
| `abz_cmd` | 76,058 | 9,735 | 60,341 | 8,481 | 10 | +811.3 | a9059fb |
| `abz_dma_wr` | 85,440 (ec72367) | 10,447 | 80,968 | 10,423 | 3 | +493.3 | c8b5ccf |
| `abz_dma_rd` | 176,143 | 25,255 | 124,784 | 21,700 | 40 | +689.0 | a9059fb |
| `abz_enc` | 107,425 | 22,826 | 90,234 | 21,098 | 40 | +896.3 | 79b00ee |
| `abz_huff_tree` | 252,784 (4bfac17) | 30,014 | 218,569 | 27,887 | 26 | +728.8 | 398a574 |
| `abz_lz_match` | 309,367 | 146,533 | 277,365 | 143,366 | 387 | +1,250.4 | 79b00ee |
| `abz_tok_buf` | 421,316 | 155,235 | 91,401 | 113,800 | 368 | +379.4 | 6e83688 |

`abz_cksum` (5,011 cells, +485.8 ps), `abz_verify` (22,142 cells, +486.2 ps)
and `abz_inflate` kept their RTL storage and were not run again alone. The
decoder's arrays stay in flops, each with its reason at the array, because they
are read or written at several places per cycle.

### Layout

Each layout ran `make pnr` at 3 ns with `CORNERS = WC BC`, and the last column
gives the result of `make pnr-check` on it. Cells are the placed cells without
fill and tap cells, macros included. The commit names the tree that was laid
out. A unit too large for one layout run is laid out at a reduced size through
the parameters of its top module, as given in the first column.

| Unit, size and parameters | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Commit | Check |
|---|---:|---:|---|---|---|---|---|
| `abz_cksum`, full | 4,727 | 0 | all, 0 | +408.9, +1,275.5 | +11.3, +46.9 | not recorded | passes |
| `abz_verify`, full | 23,676 | 0 | all, 0 | +203.8, +610.1 | +41.8, +47.6 | 866d1f0 | passes |
| `abz_integrity`, full | 1,567 | 0 | all, 0 | +1,677.7, +1,849.7 | +1.3, +37.5 | 4bfac17 | passes |
| `abz_dma_wr`, reduced (`DecompWrite 0 RecordWrite 0`) | 29,047 | 1 | 29,357 of 29,357, 0 | +393.1, +719.6 | +54.4, +24.6 | dec7b5b | passes |
| `abz_huff_build`, distance build (`Symbols 30 NumRd 3`) | 25,833 | 1 | 25,743 of 25,743, 0 | +693.5, +1,282.3 | +21.0, +15.2 | 2e768ba | passes |
| `abz_cmd_cpl`, block of `abz_cmd`, full | 16,228 | 10 | 17,439 of 17,439, 0 | +165.2, +598.3 | +40.4, +37.1 | 9f1755e | passes |

The rows before the write engine were checked before the layout check counted
rows without a tap cell. The write engine was laid out with a 2 um macro halo
and the distance build with the 6 um side halo of `syn/config.mk` (verification
document, Macros in the floorplan). Commits 2e768ba and 9f1755e have the RTL
of dec7b5b. The completion block of the command processor holds all ten of its
macros and was laid out alone at its full size, with the default port budget of
`syn/constraint.sdc` at its ports, because the command processor stays over
30,000 cells at its smallest size. It carries 3,516 hold buffers at the macro
write pins. The other units have not been laid out (see the known
issues).

## Known issues

This is the one list of failing tests, missed or unmeasured targets and
features or checks not yet complete. `make test` reports a failing test listed
here as KNOWN and does not fail on it.

| Item | Kind | Status and reason |
|---|---|---|
| Whole-engine synthesis (`make synth`) | done, timing not complete | `abz_top` now finishes, hierarchically, in about 2 hours with a peak near 6 GB, before the RAM mapping (a7d6132) and after it (c26f0f3, table above). The timing report of the second run was stopped while it buffered the netlist, so the mapped engine has no slack figure. Neither run has the registered header decode |
| Timing at 3 ns | not shown | The whole-engine run at a7d6132 has -1,199.3 ps at WC (total -1.04 us) on the decoder's header parse: bit window, code-length decode of four lanes, consume and header state. The decoded code-length symbols are now registered before they drive the consume and the state, at one more cycle per dynamic header, but no synthesis of that RTL has finished, so its slack is not known. The unit runs of every other unit meet 3 ns |
| Area | design | Storage that stays in flops, each with its reason at the array: the match finder's 16,384 row-valid flags (about 124,000 cells with their clear, because a job start clears them in one cycle), the literal/length sorter of the tree builder (104,702 cells, every insert compares with all cells), the write engine's W FIFOs and output FIFOs (about 34,000 and 38,000 cells), the encoder's length and distance code tables and the decoder's sort and length arrays. The wrapper rule counts 0.40 um2 a flop bit, while synthesis shows 0.72 to 0.81 with the read mux, and ignores the macro halo, so a few arrays near the break-even point may sit on the wrong side |
| Layout (`make pnr`) | check not complete | Laid out and passing `make pnr-check`: `abz_cksum`, `abz_verify` and `abz_integrity` at full size, the write engine at its reduced size (`DecompWrite 0 RecordWrite 0`) and the tree builder's distance build (`abz_huff_build`, `Symbols 30 NumRd 3`), each with one RAM macro. The command processor's completion block (`abz_cmd_cpl`, ten macros) passes too, as a block with the default port budget. The command processor (31,426 cells at `Queues 1 Tags 2`), the read engine (36,607 cells at its reduced size), the encoder, the literal/length build, the match finder, the decoder and the token buffer have no layout (verification document, Layout results) |
| Gate-level checks (`make gate`) | check not complete | The `abz_top` netlist (1.58 million cells) needs about 20 to 23 GB for its Verilator build and about 16 GB for the Icarus reset check, so neither ran on this 24 GB machine beside other work. Runs of the current flow: `abz_integrity` (smoke, verify_errors and reset from X), `abz_cksum` and `abz_huff_tree` (reset from X), all passed. The nine unit netlists of commit 866d1f0 passed smoke with the earlier flow (verification document, Gate-level checks) |
| CI on 2 cores | aim missed as measured | `.ci/run` on a clean clone of 8b21de1 with an empty HOME, under `taskset -c 0,1`, took 6,613 s (lint 26 s, test 1,483 s, elab 107 s, coverage 8 s, formal 512 s, mutants 4,462 s), against the 100-minute aim and the 120-minute limit. Other jobs (two syntheses, a layout and testbench builds, a load of 13 to 18) were not kept off those two cores, so the figure is high by an unknown share. From CPU times the run needs about 67 minutes on two idle cores, which was not measured |
| Formal proofs | bounded | Read engine: burst shape to depth 14, in-flight limit to 22, progress to 24, bursts, ends and data to 10 to 12, with two source clients and buffers under 8 KiB. Command processor: one record per job in its reserved slot and in order to depth 27, with two queues and four-entry rings; a parked record written again after `Q_ERR_CLEAR` is not reached at that depth. Write engine: depths 11 and 14, one client and one extent. The SG walkers are not in any proof |
| Mutant waivers | check waived | M30 sits in a simulation-only checker of the write engine. M21 changes only whether the history reports a single-bit error in the unused word after a copy that ends at a word boundary, and no test injects an error there |
| Compressor, one 64 KiB job alone | reported | 3.66 to 4.44 B/cycle, because filling and draining the pipeline is not hidden for a single job. The target is met over 32 jobs |
| Decompressor, 4 KiB pieces of level-6 streams | reported | 2.354 B/cycle. Decoding at about 3 bytes a token dominates, and header and table build take 221 of 1,726 cycles. The average over every level 6 stream meets the target |
| Verified jobs | reported | A verified job runs at the decompressor's rate. Jobs without verify that follow a verify job in the compressor are slowed too, and a decompress job that arrives while a verify stream is being inflated waits for it (16,957 cycles behind a 64 KiB verified job against 1,808 behind a plain one) |
| Reference model | model limit | It predicts only jobs that complete without error. Error jobs are checked against the specification by the scoreboard |
