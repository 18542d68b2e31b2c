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
the time of each target.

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
| Decompressor, every zlib level 6 stream of the corpus | 3.38 B/cycle over 56 streams (whole files 3.65, 64 KiB pieces 2.72, 4 KiB pieces 2.36) | at least 2.5 | `make perf` (`perf_decompress`) |
| Agreement with zlib on damaged streams | 2,240 of 2,240 | at least 99% | `make test` (`fuzz`, `fuzz_wide`) |
| Verified compress jobs | 3.58 B/cycle over 8 jobs of 64 KiB, 3,039 cycles for a 4 KiB job | reported | `make perf` (`perf_verify`, `perf_latency`) |
| RTL line and branch coverage, all tests | 99.5% and 98.5%, and 21 of 21 cover points | 90% | `make coverage` |
| Mutants killed, proved equivalent or waived | 34 killed, 4 proved equivalent with eqy, 2 waived of 40 | every row killed or proved, at most 2 waived | `make mutants` |

The compressor's output is compared bit for bit with the reference model in the
top-level tests, so the ratio measured on the model holds for the RTL on the
same data.

### Synthesis

Post-synthesis figures at 3 ns on ASAP7, slow corner, after buffering nets to a
fanout of 24, from `make synth SYN_TOP=<unit>` for each unit alone at its
default size. Slack is for `clk_i` paths with the port budgets of
`syn/constraint.sdc`. The whole engine did not finish synthesis on this machine
(see the known issues), so there is no row for `abz_top`.

| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) | Commit |
|---|---:|---:|---:|---:|---|
| `abz_cksum` | 5,011 | 571 | 0 | +485.8 | 866d1f0 |
| `abz_verify` | 22,142 | 2,875 | 0 | +486.2 | 866d1f0 |
| `abz_cmd` | 76,058 | 9,735 | 0 | +738.7 | 866d1f0 |
| `abz_dma_wr` | 85,440 | 10,447 | 0 | +572.6 | ec72367 |
| `abz_enc` | 107,425 | 22,826 | 34 | +549.8 | 866d1f0 |
| `abz_dma_rd` | 176,143 | 25,255 | 8 | +637.7 | 866d1f0 |
| `abz_huff_tree` | 225,850 | 28,164 | 7 | +578.8 | 866d1f0 |
| `abz_lz_match` | 309,367 | 146,533 | 384 | +990.7 | 866d1f0 |
| `abz_tok_buf` | 421,316 | 155,235 | 352 | +255.7 | 866d1f0 |
| `abz_inflate` | not finished | | | | |

Every worst path above is a port path with the 1,000 ps port budget on one
side. Since 866d1f0 the units have gained size parameters whose defaults keep
the logic, the tree builder registers the rank in its length lookup, and the
decoder forms the distance value a stage after its loop. Those units were not
synthesized again at full size. The tree builder's builds and the decoder at a
reduced size were, with no negative slack, and the reduced-size and block runs
are listed in the verification document (Synthesis results).

### Layout

Each layout ran `make pnr` at 3 ns with `CORNERS = WC BC` and passes
`make pnr-check` where marked.

| Unit and size | Cells | Routed, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Check |
|---|---:|---|---|---|---|
| `abz_cksum`, full | 4,727 | all nets, 0 | +408.9, +1,275.5 | +11.3, +46.9 | passes |
| `abz_verify`, full | 23,676 | all nets, 0 | +203.8, +610.1 | +41.8, +47.6 | passes |
| `abz_huff_build`, distance build (`Symbols 30 NumRd 3`) | 29,301 | not finished | +798.6, +1,390.7 after global routing | +41.3, +36.6 after global routing | not run |

No other unit has been laid out (see the known issues).

## Known issues

This is the one list of failing tests, missed or unmeasured targets and
features or checks not yet complete. `make test` reports a failing test listed
here as KNOWN and does not fail on it.

| Item | Kind | Status and reason |
|---|---|---|
| Whole-engine synthesis (`make synth`) | check not complete | Three runs of `abz_top` were stopped for memory or were still in technology mapping after more than an hour, with a peak above 7.5 GB. The engine is synthesized unit by unit from the same configuration instead. `abz_inflate` at full size was still in technology mapping after two hours, so its timing comes from a reduced size (`HistBytes 4096 TabLanes 2 SortLanes 2 ClLanes 1`, 140,279 cells, +179.7 ps) |
| Timing at 3 ns | partly shown | Every unit synthesized at full size meets 3 ns (table above). The rows are for commit 866d1f0 except the write engine. The full-size `abz_inflate`, and `abz_huff_tree` with its registered lookup, have not been synthesized at their current RTL |
| Area | design | `abz_tok_buf` keeps 57,344 bits of literal counters in flops, because each counter RAM (256 by 14 bits) is under the 4,096-bit macro limit, and tiles its rings over 352 small register-file macros. The match finder spends about 58,000 cells on its row-valid flags and 30,000 on a 40-group output FIFO in flops. `abz_dma_rd` keeps five 8-beat channel buffers in flops (2,048 bits each). A lower macro limit for these arrays, or shared RAMs, is not done |
| Layout (`make pnr`) | check not complete | Three units were laid out, and two of those layouts finished and pass `make pnr-check` (`abz_cksum` and `abz_verify`, full size). The distance build of the tree builder (`abz_huff_build`) was laid out twice. The first run had -200 ps setup at WC after global routing, and the second, with the registered lookup, has +798.6 ps there. The second run was stopped in detailed routing with 8,168 violations after the first pass. The reduced command processor, write engine and read engine were started and stopped when the machine ran short of memory. The match finder, decoder and token buffer stay above 130,000 cells at their smallest parameter settings. The encoder has no setting under 35,000 cells, and the literal/length build has 165,605 cells. No layout with a RAM macro has finished |
| Gate-level checks (`make gate`) | check not complete | Nine unit netlists of commit 866d1f0 (`abz_cksum`, `abz_verify`, `abz_cmd`, `abz_dma_wr`, `abz_enc`, `abz_dma_rd`, `abz_huff_tree`, `abz_lz_match`, `abz_tok_buf`) each passed `smoke` inside the engine with every other unit in RTL. Eight of them left reset from X with every ready, valid and irq output known. `abz_cksum` has no such output, so its reset check fails. `abz_inflate` (no full-size netlist) and `abz_top` have not run. No run has used a `fakeram` macro model, and `smoke` does not exercise the CRC error path |
| CI on 2 cores | aim missed | The last `.ci/run` on a clean clone (commit d41d4e1, this 8-core machine, shared with two layout runs) took 2,752 s: lint 37 s, test 697 s, elab 92 s, coverage 4 s, formal 280 s and mutants 1,634 s. The mutant rows each rebuild the top-level testbench, so on 2 cores the run is estimated at about 2 hours from CPU times, against the 120-minute limit. Not measured under `taskset` |
| Formal proofs | bounded | Read engine: burst shape to depth 14, in-flight limit to 22, progress to 24, bursts, ends and data to 10 to 12, with two source clients and buffers under 8 KiB. Command processor: one record per job in its reserved slot and in order to depth 27, with two queues and four-entry rings; a parked record written again after `Q_ERR_CLEAR` is not reached at that depth. Write engine: depths 11 and 14, one client and one extent. The SG walkers are not in any proof |
| Mutant waivers | check waived | M30 sits in a simulation-only checker of the write engine. M21 changes only whether the history reports a single-bit error in the unused word after a copy that ends at a word boundary, and no test injects an error there |
| Compressor, one 64 KiB job alone | reported | 3.66 to 4.44 B/cycle, because filling and draining the pipeline is not hidden for a single job. The target is met over 32 jobs |
| Decompressor, 4 KiB pieces of level-6 streams | reported | 2.36 B/cycle. Decoding at about 3 bytes a token dominates, and header and table build take 221 of 1,726 cycles. The average over every level 6 stream meets the target |
| Verified jobs | reported | A verified job runs at the decompressor's rate. Jobs without verify that follow a verify job in the compressor are slowed too, and a decompress job that arrives while a verify stream is being inflated waits for it (16,957 cycles behind a 64 KiB verified job against 1,808 behind a plain one) |
| Reference model | model limit | It predicts only jobs that complete without error. Error jobs are checked against the specification by the scoreboard |
