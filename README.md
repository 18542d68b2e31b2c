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

Post-synthesis figures at 3 ns on ASAP7, slow corner, from `make synth
SYN_TOP=<unit>` for each unit alone. Slack is for `clk_i` paths with the port
budgets of `syn/constraint.sdc`. The whole engine has not finished synthesis on
this machine (see the known issues), so there is no row for `abz_top`.

| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) | RTL |
|---|---:|---:|---:|---:|---|
| `abz_cksum` | 4,643 | 582 | 0 | +617 | current |
| `abz_verify` | 21,105 | 2,835 | 0 | +537 | current |
| `abz_cmd` | 70,183 | 9,436 | 0 | +827 | current |
| `abz_dma_wr` | 79,758 | 10,218 | 0 | +50 | current |
| `abz_enc` | 98,398 | 21,987 | 34 | +593 | current |
| `abz_dma_rd` | 162,570 | 24,124 | 8 | +657 | current |
| `abz_lz_match` | 261,305 | 139,808 | 384 | -7,570 unbuffered, +990 with high-fanout nets buffered | before the full-window and flag-timing changes |
| `abz_tok_buf` | 373,395 | 146,787 | 352 | -11,917 unbuffered | before the pointer register |
| `abz_huff_tree` | not finished | | | | |
| `abz_inflate` | not finished | | | | |

### Layout

`make pnr PNR_TOP=abz_cksum` routed every net with no DRC violation, with setup
slack +409 ps (WC) and +1,276 ps (BC) and hold slack +11 ps (WC) and +47 ps (BC),
and passes `make pnr-check`. No other unit has a finished layout.

## Known issues

This is the one list of failing tests, missed or unmeasured targets and
features or checks not yet complete. `make test` reports a failing test listed
here as KNOWN and does not fail on it.

| Item | Kind | Status and reason |
|---|---|---|
| Whole-engine synthesis (`make synth`) | check not complete | Two runs of `abz_top` were stopped by the operating system for memory while other builds shared the machine, the first after 34 minutes in technology mapping at 7.5 GB. The units were synthesized alone instead, and `abz_huff_tree` and `abz_inflate` did not finish either (killed for memory, or still in ABC after an hour) |
| Timing at 3 ns | not shown | Every unit with a result meets 3 ns except `abz_lz_match` and `abz_tok_buf`, whose failing paths are single gates driving a RAM write bus or a job-start clear into hundreds of loads before buffering. With those nets buffered (the timing report now does this first) the match finder had +990 ps. The match finder's window, row-flag and forwarding changes, the token buffer's pointer register, the tree builder's RAM and limiter changes and the decoder's loop changes were made for timing but have not been synthesized. The decoder loop (design review DR-09) has no timing result |
| Area | design | `abz_tok_buf` tiles its 128 KiB raw ring and its match ring over 352 small 1R1W register-file macros and keeps 57,344 bits of literal counters in flops, because each counter RAM is under the 4,096-bit macro limit. `abz_dma_rd` (162,570 cells) and `abz_dma_wr` keep their per-client buffers and W FIFOs in flops for the same reason. Moving them to single-port macros, or sharing RAMs between clients, is not done |
| Layout (`make pnr`) | check not complete | Only `abz_cksum` is laid out. The distance build of the tree builder (`abz_huff_build`, 25,878 cells) reached global routing with -200 ps setup at WC on `rd_sym_i` to `rd_len_o`, a combinational path through the block that the port budgets give 1,000 ps, and was stopped in detailed routing. The match finder, the decoder and the read engine have no top parameter that sets a reduced size, so they cannot be laid out unit by unit yet. No layout with a RAM macro has finished |
| Gate-level checks (`make gate`) | check not complete | Started from X in Icarus, the `abz_dma_rd` netlist left reset with every ready and valid known. The `smoke` test on the netlist of the whole engine has not run, because that netlist does not exist yet |
| CI on 2 cores | aim missed | In the last `.ci/run` on this 8-core machine (a synthesis run shared it at low priority), lint took 38 s, test 871 s, elab 122 s, coverage 5 s and formal 402 s. The last complete mutant run took 3,352 s on a more heavily shared machine. The mutant rows each rebuild the top-level testbench, so on 2 cores the run is estimated at about 2 hours from CPU times, against the 120-minute limit. Not measured under `taskset` |
| Formal proofs | bounded | Read engine: burst shape to depth 14, in-flight limit to 22, progress to 24, bursts, ends and data to 10 to 12, with two source clients and buffers under 8 KiB. Command processor: one record per job in its reserved slot and in order to depth 27, with two queues and four-entry rings; a parked record written again after `Q_ERR_CLEAR` is not reached at that depth. Write engine: depths 11 and 14, one client and one extent. The SG walkers are not in any proof |
| Mutant waivers | check waived | M30 sits in a simulation-only checker of the write engine. M21 changes only whether the history reports a single-bit error in the unused word after a copy that ends at a word boundary, and no test injects an error there |
| Compressor, one 64 KiB job alone | reported | 3.66 to 4.44 B/cycle, because filling and draining the pipeline is not hidden for a single job. The target is met over 32 jobs |
| Decompressor, 4 KiB pieces of level-6 streams | reported | 2.36 B/cycle. Decoding at about 3 bytes a token dominates, and header and table build take 221 of 1,726 cycles. The average over every level 6 stream meets the target |
| Verified jobs | reported | A verified job runs at the decompressor's rate. Jobs without verify that follow a verify job in the compressor are slowed too, and a decompress job that arrives while a verify stream is being inflated waits for it (16,957 cycles behind a 64 KiB verified job against 1,808 behind a plain one) |
| Reference model | model limit | It predicts only jobs that complete without error. Error jobs are checked against the specification by the scoreboard |
