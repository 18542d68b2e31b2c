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
- Preset dictionaries of up to 16 KiB on compress jobs, primed into the match
  finder, and of up to 32 KiB on decompress jobs, loaded into the history by a
  read client of their own.
- Streams across jobs in both directions: a job can continue the DEFLATE
  stream of the job before it in its queue, through a context buffer in host
  memory that holds the last 16 KiB (compress) or 32 KiB (decompress) of
  history, the running checksums and the decoder's leftover bits. Compress
  jobs end with a sync flush, so a stream compressed in pieces inflates whole.
- A deep match mode chosen per compress job (`effort` 1 to 4), in which the
  match finder follows a hash chain for every position and compares up to 4,
  8, 16 or 32 earlier candidates, for smaller output at a lower rate.
- SECDED on the window, hash, raw-ring, match-ring and history memories and parity
  on the decode table, with error injection and counters.

The interface, the bitstream rules and the decompressor's checks are specified in
`doc/`:

| Document | Content |
|---|---|
| `doc/interface.rst`, `doc/interface_axi.rst` | Ports, reset, registers, descriptors, records, error codes, AXI rules |
| `doc/compression.rst` | Match, tree, block and framing rules that fix the compressed stream |
| `doc/decompression.rst` | Framing, stream checks, byte counts |
| `doc/verification.rst` | Reference model, testbench, test list, synthesis and layout flow, earlier runs |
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
size. `make synth-budgets BUDGET_RUN=<results folder>` derives the port budgets
of the sub-blocks that are laid out apart from their units from the buffered
netlist of a whole-engine run, and `make pnr-latency PNR_TOP=<block>` measures
a block's clock insertion delay for its ports.

`make gate` runs `smoke` and `verify_errors` with the netlist of `make synth` in
place of the RTL (`GATE_TOP=<unit>` for a unit), and releases reset from X on
the netlist in Icarus. The Verilator build is hierarchical: every large module
of the netlist is built into a library by a Verilator run of its own, so that
the memory of a run follows the largest module rather than the whole netlist
(verification document, Gate-level checks).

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
| 4 KiB compress job, doorbell to record | text 2,197, 275 literal/length symbols 2,228 (2,388 with an 8-entry SG source), 285 symbols 2,410 (2,568 with an 8-entry SG source) cycles | at most 3,000 | `make perf` (`perf_latency`, `perf_alphabet`) |
| Tree build, full alphabet (286 + 30 symbols) | 1,100 cycles (Fibonacci-like counts), 1,035 (random counts) | at most 1,500 | `make test-huff_tree` (unit) |
| Compressed size over the corpus against zlib level 1 | 1.033 times | at most 1.10 | `make test-model` (model) |
| Decompressor, every zlib level 6 stream of the corpus | 3.377 B/cycle over 56 streams (whole files 3.648, 64 KiB pieces 2.721, 4 KiB pieces 2.354) at d6719a3, the same 609,848 cycles as the decompressor RTL of 0a612ca on that testbench | at least 2.5 | `make perf` (`perf_decompress`) |
| Agreement with zlib on damaged streams | 4,908 of 4,908, 978 of them with dictionaries, at 4fa0720 | at least 99% | `make test` (`fuzz`, `fuzz_wide`) |
| Verified compress jobs | 3.58 B/cycle over 8 jobs of 64 KiB, 3,041 cycles for a 4 KiB job | reported | `make perf` (`perf_verify`, `perf_latency`) |
| RTL line and branch coverage, all tests | 99.6% and 98.9% (6,625 of 6,653 lines, 2,356 of 2,382 branches), and 69 of 69 cover points of the test plan (86 in the RTL, all hit), at d6719a3 | 90% | `make coverage` |
| Mutants killed, proved equivalent or waived | 57 killed, 9 proved equivalent with eqy (M68 and M70 at a reduced table size, verification document, Mutants), 2 waived of 68, at d6719a3 | every row killed or proved, at most 2 waived | `make mutants` |

The compressor's output is compared bit for bit with the reference model in the
top-level tests, so the ratio measured on the model holds for the RTL on the
same data. `make perf` printed every figure of its rows again at c80c23b, and
`make test-model` its ratio at 1767ca7, both with the RTL of the release
candidate. The `perf_*` tests of `make test` at d6719a3 printed the same
figures, the decompressor's as given in its row. A soak of the top-level tests on seeds 6000 to 6060 (1,949 runs,
built at 7ca5280 with the same RTL) and `make test-top-macro` passed.

### Preset dictionaries

The `make perf` figures are from `make test` at b05a9e2 and were the same in
`make test-top` at 0f70912, where every dictionary test passed. The RTL matched
the model bit for bit on all 76 dictionary streams of `dict_compress`, so the
model's ratio holds for the RTL on the same data.

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| Compressed size against zlib level 1 with the same dictionary, 301 pieces of 4 KiB with the 16 KiB before each as dictionary | 1.0319 times | at most 1.10 | `make test-model` (model), at 0f70912 |
| Compressor, 32 jobs of 64 KiB beside 4 KiB decompress jobs with 32 KiB dictionaries | 7.52 B/cycle | at least 7 | `make perf` (`perf_dict_load`) |
| Those decompress jobs, in the same time | 0.544 B/cycle (37 jobs) | reported | `make perf` (`perf_dict_load`) |
| 4 KiB compress job, doorbell to record, 4 KiB and 16 KiB dictionary | 2,689 and 4,235 cycles | reported | `make perf` (`perf_dict_latency`) |
| 4 KiB decompress job, doorbell to record, 4 KiB and 16 KiB dictionary | 2,022 and 3,936 cycles | reported | `make perf` (`perf_dict_latency`) |
| 32 compress jobs of 4 KiB over 8 queues, 4 KiB and 16 KiB dictionaries | 3.34 and 1.57 B/cycle | reported | `make perf` (`perf_dict_latency`) |
| 32 decompress jobs of 4 KiB over 8 queues, 4 KiB and 16 KiB dictionaries | 2.42 and 1.13 B/cycle | reported | `make perf` (`perf_dict_latency`) |

### Streams across jobs

The figures are from `make test` at 7ae2d3d, where every stream test passed.
The RTL matched the model bit for bit on every compress stream job of the
stream tests, and zlib inflated every compress stream whole, so the model's
ratio holds for the RTL on the same data. A history is full at 16,384 bytes
for compression and 32,768 bytes for decompression.

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| Compressed size against zlib level 1 with `Z_SYNC_FLUSH` at the same points, each corpus file as one stream of 4 KiB jobs | 1.0298 times over 27 files (worst file `syn_runs_64k` 1.496) | at most 1.10 | `make test-model` (model) |
| Decompression of the corpus's zlib level 6 streams made with `Z_SYNC_FLUSH` every 4 KiB and every 64 KiB, split there | every file produced (407 and 37 jobs) | every file | `make test-model` (model), `make test` (`stream_decompress`) |
| Compressor, 32 jobs of 64 KiB on queues 0 to 3 beside a decompress stream of 4 KiB jobs | 7.53 B/cycle | at least 7 | `make perf` (`perf_stream_load`) |
| 4 KiB cont and more job with a full history, doorbell to record | compress 4,670, decompress 9,389 cycles | reported | `make perf` (`perf_stream`) |
| Load of a full history (cont job less plain job) | compress 2,199, decompress 4,890 cycles | reported | `make perf` (`perf_stream`) |
| Save of a full history (cont and more job less cont job) | compress 268, decompress 2,680 cycles | reported | `make perf` (`perf_stream`) |
| One stream of 16 jobs of 4 KiB | compress 0.953, decompress 0.563 B/cycle | reported | `make perf` (`perf_stream`) |
| One stream of 4 jobs of 64 KiB | compress 3.474, decompress 3.322 B/cycle | reported | `make perf` (`perf_stream`) |
| Plain jobs beside streams of their own direction | compress 6.83 B/cycle (64 KiB jobs), decompress 1.99 B/cycle (4 KiB jobs) | reported | `make perf` (`perf_stream_load`) |

A stream job runs one job at a time in its queue, because it is dispatched only
when its queue is idle, so a stream of short jobs is bound by its latency.
The compressor's save mostly overlaps the back end of the job, while the
copier's save of 32 KiB at 16 bytes a cycle follows the job's last output
byte.

The stream tests, `random`, `fuzz` and `fuzz_wide` were also run on 258 seeds
outside the test list (52001 to 61003), each on the top-level build of `make
test-top` at 29e2061 or with its later testbench fixes, some of them with 12 or
60 streams mixed in. Every run passed after three testbench faults were fixed,
and no run showed an RTL fault.

### Deep match mode

A compress job with `effort` 1 to 4 follows hash chains to a depth of 4, 8, 16
or 32 candidates (compression specification, Deep match mode). The RTL matched
the model bit for bit on every deep job of the `lz_match` unit testbench (304
jobs) and of the top-level deep tests, and zlib inflated every deep output, so
the model's ratio holds for the RTL on the same data. The fast figures above
are unchanged at effort 0: `make test-top` printed the same `perf_*` figures on
the deep RTL.

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| Compressed size over the corpus against zlib with a 16 KiB window (windowBits 14), levels 1, 6 and 9 | effort 0: 1.0283, 1.0696, 1.0784; effort 1: 0.9845, 1.0241, 1.0325; effort 2: 0.9815, 1.0210, 1.0293; effort 3: 0.9790, 1.0184, 1.0267; effort 4: 0.9779, 1.0172, 1.0255 times | effort 4 at most 1.05 times level 6, effort 1 smaller than effort 0 | `make test-model` (model) |
| Worst file against zlib level 6 | `syn_runs_64k`, 1.971 at effort 0 to 1.510 at effort 4 | reported | `make test-model` (model) |
| Compressor at effort 2, 32 jobs of 64 KiB over 8 queues | text 1.078, source 1.099, binary 1.243, synthetic 1.514 B/cycle, at 4f2f9e8 | at least 1 on each class | `make perf-deep` (`perf_deep_<class>`) |
| Compressor, 4 jobs of 64 KiB at efforts 1 to 4 | text 1.614, 1.041, 0.682, 0.470; source 1.642, 1.042, 0.661, 0.439; binary 1.747, 1.185, 0.810, 0.558; synthetic 2.267, 2.147, 2.010, 1.841 B/cycle | reported | `make perf-deep PERF_ARGS="+PERF_JOBS=4 +PERF_ALL_EFFORTS"` |
| 4 KiB text job, doorbell to record, efforts 0 to 4 | 2,201, 4,006, 5,155, 6,104 and 6,437 cycles | at most 3,000 at effort 0 | `make test` (`perf_deep`) |
| Fast jobs, 32 of 64 KiB, beside one and beside four effort-2 jobs of 64 KiB | 6.005 and 3.739 B/cycle | reported | `make test` (`perf_deep`) |
| Match finder synthesis, `make synth SYN_TOP=abz_lz_match` | 458,353 cells, 236,006.5 um2, 643 macros, +822.3 ps at WC, against 310,312 cells, 387 macros and +1,192.8 ps in the engine run of ef8e3c7 | 3 ns | `make synth SYN_TOP=abz_lz_match` |

The four-job figures at every effort and the `perf_deep` figures were
measured on the deep RTL before its last formatting commit (a6e1b85, and
`perf_deep` again at 93ba100 with the same figures), running the tests of the
make target named with the plusargs given, and the ratio figures on the model
of the same tree. A
walking group stays in the compare stage for its longest walk and one cycle
more, and a group whose lanes share a bank with different rows holds the
pipeline one cycle per extra pass and one more, so the rate falls with the
depth on data with long chains. The walk loop, from the RAM's row select
through the link correction and the subtract to the next read address,
arrives at 1,800.6 ps with +1,149.4 ps of slack in the unit synthesis. Each
window copy holds 232 bits a word (the bytes and eight links with their check
bits), so the window's macros grew from 256 to 512.

### Synthesis

`make synth` synthesizes the whole engine hierarchically at 3 ns on ASAP7 and
times it at the slow corner after buffering nets to a fanout of 24. Every RAM
wrapper chooses flops or macros by footprint, and no array of more than 4,096
bits is left in flops (verification document, Synthesis and layout). Slack is
for `clk_i` paths with the port budgets of `syn/constraint.sdc`, and a unit's
slack is that of the worst path ending in it. The cells are counted after
buffering. The reset release is timed on the same buffered netlist, with
recovery and removal checks from the reset synchronizer's output flop to every
asynchronous clear and preset at both corners.

The current RTL was synthesized at 1e6bc5b, whose RTL is that of d6719a3 and
of the head. Yosys took 70 min at a peak of 7.3 GB and the timing report 21
min, 14 min of it buffering, beside layouts and a CI run. No path fails: the
worst setup slack is +218.1 ps at WC, on the literal/length table build's sort
from a lane's code length through the rank chain of the eight lanes into the
sorted symbol array, and the worst hold slack before clock tree synthesis is
+1.6 ps at BC, at a write enable of the token buffer's literal count RAM. The
same sort path had +332.6 ps in the run of 0a612ca below, and the decompressor
changes since then do not touch it, so the difference is one of technology
mapping.

| Unit | Cells | Area (um2) | Macros | Slack (ps), 1e6bc5b |
|---|---:|---:|---:|---:|
| `abz_lz_match` | 458,195 | 236,027.2 | 643 | +893.7 |
| `abz_tok_buf` | 87,043 | 113,131.4 | 368 | +1,604.8 |
| `abz_huff_tree` | 252,775 | 30,453.9 | 4 | +1,123.8 |
| `abz_enc` | 98,425 | 22,112.6 | 40 | +1,236.7 |
| `abz_deflate` (the four above and the checksum) | 937,005 | 407,074.8 | 1,055 | +893.7 |
| `abz_inf_dec` | 215,998 | 26,928.1 | 8 | +218.1 |
| `abz_inf_copy` | 41,900 | 22,874.0 | 64 | +1,294.3 |
| `abz_inflate` (decoder, copier, checksum) | 280,150 | 52,700.8 | 72 | +218.1 |
| `abz_dma_rd` | 185,399 | 28,068.1 | 16 | +912.1 |
| `abz_dma_wr` | 143,776 | 17,804.7 | 0 | +945.0 |
| `abz_cmd` | 112,952 | 15,327.5 | 10 | +917.2 |
| `abz_verify` | 47,673 | 6,416.8 | 0 | +1,506.0 |
| `abz_integrity` | 1,201 | 159.2 | 0 | +1,493.9 |
| `abz_top` | 1,708,477 | 527,591.7 | 1,153 | +218.1 |

The reset reaches 54,354 flops. Every check is met at both corners, so the
released reset reaches every flop within the cycle. The reset arrives at its
latest flop 377.4 ps after the clock edge at WC and at its earliest 156.2 ps
after it at BC.

| Check (`make synth`, 1e6bc5b) | Slack at WC (ps) | Slack at BC (ps) | Worst endpoint |
|---|---:|---:|---|
| Recovery | +2,641.5 | +2,822.9 | `cq_head_q[0]` of queue 0 at both corners |
| Removal | +275.6 | +138.2 | `resv_phase_o` of queue 2 at WC, `verify_tag_q[3]` of `abz_verify` at BC |

The deep match mode is in this run and in the run of 0a612ca, the RTL before
the decompressor changes, which gave +326.8 ps of setup (on the header parse's
path from the pending-symbol valid flag), +1.6 ps of hold, recovery +2,659.1
and +2,833.3 ps and removal +255.5 and +126.3 ps at WC and BC, with 1,706,359
cells and 1,153 macros. The port budgets of the blocks laid out apart come
from the run of 1e6bc5b (Layout).

#### Earlier runs

The release commit is ef8e3c7. Its RTL is the stream RTL of d8ce89f with cover
points and simulation-only checks added, and the preprocessed text of each of
the twelve changed files is the same at both commits under `SYNTHESIS`. Yosys
took 55 min at a peak of 6.5 GB and the timing report 31 min, 22 min of it
buffering, beside layouts and simulations. No path failed: the worst setup
slack was +333.0 ps at WC, on the header parse's path from the pending-symbol
valid flag into the pending run count, and the worst hold slack before clock
tree synthesis +1.6 ps at BC, at a write enable of the token buffer's literal
count RAM. The reset release was not timed in that report.

| Unit | Cells | Area (um2) | Macros | Slack (ps), ef8e3c7 |
|---|---:|---:|---:|---:|
| `abz_lz_match` | 310,312 | 147,201.7 | 387 | +1,192.8 |
| `abz_tok_buf` | 87,215 | 113,156.5 | 368 | +1,581.8 |
| `abz_huff_tree` | 251,370 | 30,420.7 | 4 | +1,156.9 |
| `abz_enc` | 98,076 | 22,076.8 | 40 | +1,272.5 |
| `abz_deflate` (the four above and the checksum) | 786,486 | 318,113.1 | 799 | +1,156.9 |
| `abz_inf_dec` | 215,888 | 26,867.4 | 8 | +333.0 |
| `abz_inf_copy` | 41,492 | 22,842.9 | 64 | +1,258.4 |
| `abz_inflate` (decoder, copier, checksum) | 279,234 | 52,566.2 | 72 | +333.0 |
| `abz_dma_rd` | 185,397 | 28,067.7 | 16 | +912.1 |
| `abz_dma_wr` | 143,791 | 17,809.8 | 0 | +949.2 |
| `abz_cmd` | 112,094 | 15,234.0 | 10 | +800.9 |
| `abz_verify` | 47,671 | 6,416.7 | 0 | +1,553.5 |
| `abz_integrity` | 1,212 | 159.9 | 0 | +1,534.6 |
| `abz_top` | 1,556,208 | 438,406.8 | 897 | +333.0 |

Every figure of the table is the same as in the run of the stream RTL at
d8ce89f below. The layouts of ef8e3c7 (Layout) took their port budgets from
this run.

The earlier release candidate was commit 7dde25e. Its RTL takes the
floorplan's macro halo in the RAM rule, builds the match finder's window from
eight lane modules and is otherwise that of the earlier runs (verification
document, Earlier runs). Yosys took 52 min at a peak of 5.9 GB and the timing
report 14 min, 11 min of it buffering. No path failed: the worst setup slack
was +362.2 ps at WC, on the same header-parse path, and the worst hold slack
before clock tree synthesis +1.6 ps at BC.

| Unit | Cells | Area (um2) | Macros | Slack (ps), 7dde25e |
|---|---:|---:|---:|---:|
| `abz_lz_match` | 278,818 | 143,388.8 | 387 | +1,201.6 |
| `abz_tok_buf` | 87,188 | 113,159.9 | 368 | +1,574.0 |
| `abz_huff_tree` | 250,516 | 30,162.4 | 4 | +1,144.8 |
| `abz_enc` | 95,172 | 21,553.4 | 40 | +1,336.3 |
| `abz_deflate` (the four above and the checksum) | 723,178 | 309,717.8 | 799 | +1,144.8 |
| `abz_inf_dec` | 216,825 | 26,796.9 | 8 | +362.2 |
| `abz_inf_copy` | 23,185 | 20,611.6 | 64 | +1,326.4 |
| `abz_inflate` (decoder, copier, checksum) | 253,478 | 49,131.0 | 72 | +362.2 |
| `abz_dma_rd` | 175,938 | 26,042.0 | 10 | +955.3 |
| `abz_dma_wr` | 85,431 | 10,682.9 | 0 | +1,365.2 |
| `abz_cmd` | 91,206 | 11,589.9 | 0 | +1,057.8 |
| `abz_verify` | 21,863 | 2,896.5 | 0 | +1,565.4 |
| `abz_integrity` | 1,211 | 159.7 | 0 | +1,523.4 |
| `abz_top` | 1,354,005 | 410,445.6 | 881 | +362.2 |

The engine has 133,389 cells more and 54 macros fewer than at 76618b8, most of
them the arrays that the RAM rule now keeps in flops. The whole-engine runs
before 7dde25e, among them the one at 76618b8, the unit runs
that followed it and the two changes of the RAM rule are given in the
verification document (Earlier runs).

The preset-dictionary RTL was synthesized the same way at d88a5d4. Yosys took
46 min at a peak of 6.0 GB and the timing report 16 min. No path failed: the
worst setup slack was +341.2 ps at WC, on the same header-parse path as before,
and the worst hold slack before clock tree synthesis +1.6 ps at BC. The units
whose RTL changed:

| Unit | Cells, 7dde25e | Cells, d88a5d4 | Macros, d88a5d4 | Slack (ps), d88a5d4 |
|---|---:|---:|---:|---:|
| `abz_lz_match` | 278,818 | 284,430 | 387 | +1,135.8 |
| `abz_enc` | 95,172 | 93,879 | 40 | +1,055.3 |
| `abz_inf_dec` | 216,825 | 216,231 | 8 | +341.2 |
| `abz_inf_copy` | 23,185 | 27,651 | 64 | +1,293.6 |
| `abz_dma_rd` | 175,938 | 189,703 | 16 | +955.0 |
| `abz_cmd` | 91,206 | 96,951 | 0 | +1,092.3 |
| `abz_verify` | 21,863 | 28,640 | 0 | +1,556.7 |
| `abz_top` | 1,354,005 | 1,394,747 | 887 | +341.2 |

The stream RTL was synthesized the same way at d8ce89f. Yosys took 120 min at a
peak of 6.2 GB and the timing report 26 min, on a machine that ran layouts and
simulations beside it. The worst setup and hold slack were those of the release
commit. The
write engine grew most, by its two context clients, one for the save of each
datapath, each with a write channel of its own. The units whose RTL changed:

| Unit | Cells, d88a5d4 | Cells, d8ce89f | Macros, d8ce89f | Slack (ps), d8ce89f |
|---|---:|---:|---:|---:|
| `abz_lz_match` | 284,430 | 310,312 | 387 | +1,192.8 |
| `abz_enc` | 93,879 | 98,076 | 40 | +1,272.5 |
| `abz_inf_dec` | 216,231 | 215,888 | 8 | +333.0 |
| `abz_inf_copy` | 27,651 | 41,492 | 64 | +1,258.4 |
| `abz_dma_rd` | 189,703 | 185,397 | 16 | +912.1 |
| `abz_dma_wr` | 85,431 | 143,791 | 0 | +949.2 |
| `abz_cmd` | 96,951 | 112,094 | 10 | +800.9 |
| `abz_verify` | 28,640 | 47,671 | 0 | +1,553.5 |
| `abz_top` | 1,394,747 | 1,556,208 | 897 | +333.0 |

### Layout

The layout table gives the layouts of the current RTL under the block sections
of the engine run of 1e6bc5b, which give every block's `rst_ni` its budget
from the engine's reset tree. Each block ran `make pnr` at 3 ns with `CORNERS
= WC BC` on its own copy of the tree, and the last column gives the result of
`make pnr-check` on it. The ports of a block carry the budgets of its port
groups in `syn/constraint.sdc` (verification document, Sub-block budgets), and
a block with the default budget of a unit leaves a third of the cycle on each
side. The ports are timed against a virtual clock at the block's own clock
insertion delay, one figure at WC and one at BC. The sign-off times recovery
and removal at every asynchronous clear and preset too, and the table gives
the removal slack at the reset pins (recovery has more than 1,700 ps at every
block). Cells are the placed cells without fill and tap cells, macros
included. Time and peak are those of the flow, as `make pnr-check` reports
them.

The blocks outside the decompressor were laid out at 9431797, whose RTL is
that of the head and whose sections came from the engine run of 0a612ca, the
same RTL outside the decompressor. The run of 1e6bc5b moved some figures by a
few tens of ps (the hash's `rst_ni`, for example, from 340 and 100 ps to 370
and 130 ps), so `make pnr-report` timed each finished layout again under the
sections of 1e6bc5b and its own routed line, and the table gives that
sign-off. The three blocks of the decompressor were laid out at 3e964b2 under
the sections of 1e6bc5b. Each flow ran under the line the block had in
`syn/constraint.sdc`, and `make pnr-latency LATENCY_STAGE=6_final` then
measured the routed line on the finished layout, which `syn/constraint.sdc`
now holds. The decompressor changes leave these three blocks as they were: for
each, Yosys (`read_slang`, then `proc`) elaborates the block with its packages
into the same design at 0a612ca and at the head.

| Block, parameters | Budgets | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Reset removal WC, BC (ps) | Insertion delay WC, BC (ps) | Commit | Time, peak | Check |
|---|---|---:|---:|---|---|---|---|---|---|---|---|
| `abz_rr_arb`, `N 8`, arbiter of `abz_dma_rd` | engine | 267 | 0 | 277 of 277, 0 | +808.7, +1,102.4 | +145.3, +79.8 | +145.3, +144.5 | 49, 24 | 9431797 | 2.9 min, 1.21 GB | passes |
| `abz_ram_1r1w`, `Width 64 Depth 128`, one header word table of `abz_enc` | engine | 493 | 1 | 631 of 631, 0 | +1,680.4, +1,710.5 | +73.0, +43.1 | +146.2, +147.6 | 98, 56 | 9431797 | 3.5 min, 1.84 GB | passes |
| `abz_ram_1r1w`, `Width 19 Depth 512`, one lane's literal table of `abz_enc` | engine | 805 | 4 | 917 of 917, 0 | +2,073.9, +2,271.7 | +88.7, +28.8 | +171.2, +157.1 | 115, 71 | 9431797 | 5.5 min, 3.61 GB | passes |
| `abz_integrity`, whole unit | engine | 1,574 | 0 | 1,585 of 1,585, 0 | +1,364.7, +1,551.8 | +74.2, +38.3 | +130.7, +117.8 | 119, 61 | 9431797 | 3.0 min, 1.65 GB | passes |
| `abz_cmd_queue`, block of `abz_cmd` | engine | 2,231 | 0 | 2,334 of 2,334, 0 | +1,140.8, +1,270.2 | +74.4, +37.0 | +143.0, +136.8 | 121, 60 | 9431797 | 4.9 min, 1.92 GB | passes |
| `abz_inf_frame`, block of `abz_inf_dec` | engine | 3,535 | 0 | 3,597 of 3,597, 0 | +578.0, +1,665.9 | +100.4, +44.2 | +140.7, +131.5 | 122, 61 | 3e964b2 | 9.4 min, 2.04 GB | passes |
| `abz_inf_src`, block of `abz_inf_dec` | engine | 4,480 | 0 | 4,728 of 4,728, 0 | +1,443.7, +1,654.1 | +97.6, +43.4 | +119.9, +113.9 | 118, 66 | 3e964b2 | 14.1 min, 2.38 GB | passes |
| `abz_lz_select`, block of `abz_lz_match` | engine | 4,845 | 0 | 5,276 of 5,276, 0 | +588.1, +1,350.3 | +76.7, +37.4 | +124.5, +117.7 | 135, 69 | 9431797 | 8.8 min, 2.59 GB | passes |
| `abz_cksum`, whole unit | default | 6,052 | 0 | 6,173 of 6,173, 0 | +374.1, +1,243.7 | +105.7, +47.5 | +106.5, +100.8 | 108, 64 | 9431797 | 16.1 min, 2.82 GB | passes |
| `abz_lz_outq`, block of `abz_lz_match` | default | 6,196 | 3 | 6,500 of 6,500, 0 | +951.7, +1,492.7 | +104.7, +20.0 | +148.6, +121.1 | 176, 103 | 9431797 | 22.5 min, 3.27 GB | passes |
| `abz_lz_unpack`, block of `abz_lz_match` | engine | 7,194 | 0 | 7,450 of 7,450, 0 | +987.0, +1,162.0 | +67.8, +30.2 | +120.5, +114.0 | 138, 79 | 9431797 | 22.3 min, 3.73 GB | passes |
| `abz_huff_hdr`, block of `abz_huff_tree` | engine | 7,274 | 0 | 7,417 of 7,417, 0 | +1,587.6, +2,000.2 | +74.0, +36.8 | +135.2, +120.7 | 126, 71 | 9431797 | 22.4 min, 3.17 GB | passes |
| `abz_lz_save_sum`, checksum block of `abz_lz_save` in `abz_lz_match` | engine | 10,469 | 0 | 10,716 of 10,716, 0 | +1,144.0, +1,519.7 | +79.5, +35.2 | +126.0, +122.1 | 122, 68 | 9431797 | 20.6 min, 4.13 GB | passes |
| `abz_inf_save`, history save block of `abz_inf_copy` | engine | 13,682 | 0 | 13,906 of 13,906, 0 | +859.9, +1,493.4 | +82.4, +37.7 | +132.7, +123.1 | 171, 97 | 3e964b2 | 27.1 min, 5.07 GB | passes |
| `abz_cmd_fetch`, block of `abz_cmd`, pins on four layers | engine | 21,969 | 0 | 22,761 of 22,761, 0 | +1,173.8, +1,259.6 | +84.1, +37.9 | +147.7, +130.6 | 224, 131 | 9431797 | 44.8 min, 8.95 GB | passes |

The unpacker, the integrity unit and the fetch block carry the deep match
mode's changes, which the layouts of ef8e3c7 below did not have.

#### Layouts of the release commit ef8e3c7

The table below gives the layouts of the release commit ef8e3c7, under the
sections of its own engine run, which gave `rst_ni` the default budget. Each ran
`make pnr` at 3 ns with `CORNERS = WC BC` on its own copy of the tree named in
the table, whose RTL is that of ef8e3c7, and the last column gives the result
of `make pnr-check` on it. The ports of a block carry the budgets of its port
groups in `syn/constraint.sdc`, which `make synth-budgets` derived from the
engine run named in the Budgets column (verification document, Sub-block
budgets). A block with the default budget of a unit leaves a third of the
cycle on each side. The ports are timed against a virtual clock at the
block's own clock insertion delay, one figure at WC and one at BC.

The flow of each block ran under the line it had in `syn/constraint.sdc` (the
routed line of an earlier layout, a clock tree stage figure, or none), and
`make pnr-latency LATENCY_STAGE=6_final` then measured the routed line on the
finished layout. `make pnr-report` timed the layout again under that line, and
the table gives that sign-off. A block that missed hold under its routed line
runs once more with that line as its flow figure. Cells are the placed cells
without fill and tap cells, macros included. Time and peak are those of the
flow, as `make pnr-check` reports them.

The sections of the engine run of ef8e3c7 (commit 3cded39) came after the
first layouts of this table, which were then timed again under them with `make
pnr-report` and checked with `make pnr-check`. A row with a commit before
ef8e3c7 was laid out at f335484 or on the stream RTL at ca5d940, and it stands
for the release because its block and its budgets are the same at ef8e3c7. For
each of these blocks, the text of each of its module files after the
preprocessor with `SYNTHESIS` defined is the same at both commits, and Yosys
(`read_slang`, then `proc`) elaborates the block with its packages into the
same design at both. The match finder's hash and selection are not among them,
although their files did not change, because `lz_ctl_t` gained a bit for the
history save and their control ports grew with it. The output queue keeps the
default budget, and the save checksum block and the history save block have
the same sections in the engine runs of d8ce89f and ef8e3c7.

| Block, parameters | Budgets | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Insertion delay WC, BC (ps) | Commit | Time, peak | Check |
|---|---|---:|---:|---|---|---|---|---|---|---|
| `abz_cmd_queue`, block of `abz_cmd` | engine, ef8e3c7 | 2,231 | 0 | 2,333 of 2,333, 0 | +908.8, +1,045.0 | +73.2, +37.0 | 126, 66 | ef8e3c7 | 9.6 min, 1.75 GB | passes |
| `abz_lz_outq`, block of `abz_lz_match` | default | 6,468 | 3 | 6,775 of 6,775, 0 | +985.4, +1,541.5 | +104.3, +18.4 | 188, 108 | a935023 | 21.4 min, 3.40 GB | passes |
| `abz_lz_save_sum`, checksum block of `abz_lz_save` in `abz_lz_match` | engine, d8ce89f | 10,468 | 0 | 10,714 of 10,714, 0 | +1,258.1, +1,632.4 | +81.4, +36.5 | 125, 69 | ca5d940 | 18.9 min, 4.12 GB | passes |
| `abz_inf_save`, history save block of `abz_inf_copy` | engine, d8ce89f | 13,812 | 0 | 14,038 of 14,038, 0 | +806.5, +1,524.2 | +82.2, +37.7 | 164, 93 | ca5d940 | 24.3 min, 5.02 GB | passes |
| `abz_inf_frame`, block of `abz_inf_dec` | engine, ef8e3c7 | 3,531 | 0 | 3,594 of 3,594, 0 | +610.4, +1,714.9 | +99.1, +43.7 | 118, 54 | ef8e3c7 | 18.3 min, 3.52 GB | passes |
| `abz_lz_unpack`, block of `abz_lz_match` | engine, ef8e3c7 | 6,913 | 0 | 7,166 of 7,166, 0 | +1,465.3, +1,722.2 | +61.2, +26.0 | 135, 76 | de4bd4c | 48.4 min, 3.11 GB | passes |
| `abz_cksum`, whole unit | default | 6,052 | 0 | 6,173 of 6,173, 0 | +367.3, +1,241.3 | +105.9, +46.0 | 107, 63 | c89a145 | 39.7 min, 2.75 GB | passes |
| `abz_lz_select`, block of `abz_lz_match` | engine, ef8e3c7 | 4,842 | 0 | 5,272 of 5,272, 0 | +866.6, +1,589.5 | +80.7, +37.3 | 137, 70 | 84bf2c4 | 17.5 min, 2.21 GB | passes |
| `abz_rr_arb`, `N 8`, arbiter of `abz_dma_rd` | engine, ef8e3c7 | 267 | 0 | 277 of 277, 0 | +808.7, +1,102.4 | +95.3, +79.8 | 49, 24 | f2c969c | 4.9 min, 1.17 GB | passes |
| `abz_integrity`, whole unit | engine, ef8e3c7 | 1,566 | 0 | 1,578 of 1,578, 0 | +1,437.4, +1,621.2 | +72.0, +37.4 | 116, 60 | d84e6a6 | 6.0 min, 1.41 GB | passes |
| `abz_ram_1r1w`, `Width 19 Depth 512`, one lane's literal table of `abz_enc` | engine, ef8e3c7 | 805 | 4 | 917 of 917, 0 | +1,978.6, +1,987.2 | +84.0, +30.6 | 116, 72 | d84e6a6 | 6.0 min, 3.29 GB | passes |
| `abz_cmd_fetch`, block of `abz_cmd`, pins on four layers | engine, ef8e3c7 | 23,625 | 0 | 24,421 of 24,421, 0 | +1,168.1, +1,257.8 | +83.2, +38.1 | 222, 131 | 07526ec | 61.8 min, 9.02 GB | passes |
| `abz_huff_hdr`, block of `abz_huff_tree` | engine, ef8e3c7 | 7,274 | 0 | 7,419 of 7,419, 0 | +1,519.1, +1,768.8 | +75.4, +37.5 | 128, 72 | 0ec472b | 23.6 min, 3.11 GB | passes |
| `abz_ram_1r1w`, `Width 64 Depth 128`, one header word table of `abz_enc` | engine, ef8e3c7 | 493 | 1 | 631 of 631, 0 | +1,809.8, +1,840.2 | +72.9, +41.5 | 98, 56 | daf7eb4 | 4.9 min, 1.73 GB | passes |
| `abz_inf_src`, block of `abz_inf_dec` | engine, ef8e3c7 | 4,482 | 0 | 4,728 of 4,728, 0 | +1,464.0, +1,752.3 | +102.5, +45.0 | 117, 66 | 7d2435f | 16.0 min, 2.37 GB | passes |

The fetch block places its pins on M6 and M7 as well as on M4 and M5, and its
die is sized at 24% utilization instead of 8% (verification document, Running
the flow). Its flow ran under the budget sections of f335484 and its earlier
routed line, and the finished layout was timed again under the sections of
ef8e3c7 and its own routed line.

#### Layouts of f335484 not yet repeated

The blocks below changed for streams after f335484, or their budget sections
changed with the engine run of ef8e3c7. Their layouts of f335484 are kept until
their layouts of ef8e3c7 are in the release table.

| Block, parameters | Budgets | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Insertion delay WC, BC (ps) | Commit | Time, peak | Check |
|---|---|---:|---:|---|---|---|---|---|---|---|
| `abz_lz_hash`, block of `abz_lz_match` | engine, f335484 | 16,797 | 0 | 16,894 of 16,894, 0 | +1,153.5, +1,762.7 | +82.7, +37.1 | 113, 69 | aa55175 | 38.2 min, 6.46 GB | passes |
| `abz_enc_ctrl` with `abz_enc_fetch`, block of `abz_enc` | engine, f335484 | 16,896 | 0 | 17,356 of 17,356, 0 | +699.8, +1,731.4 | +68.5, +30.6 | 180, 102 | 3bdebdf | 74.7 min, 7.20 GB | passes |
| `abz_enc_pack`, block of `abz_enc` | engine, f335484 | 18,523 | 6 | 19,069 of 19,069, 0 | +1,004.3, +1,455.0 | +88.2, +23.2 | 224, 131 | a935023 | 57.8 min, 6.86 GB | passes |
| `abz_huff_pass`, block of `abz_huff_tree` | engine, f335484 | 10,211 | 4 | 10,652 of 10,652, 0 | +708.5, +1,621.5 | +72.3, +15.4 | 187, 112 | a935023 | 26.2 min, 4.36 GB | passes |

The other new blocks of the stream RTL have no layout yet: the save block
`abz_lz_save` with its checksum block (24,794 cells in the engine run of
d8ce89f), the context client `abz_dma_wr_ctx` (about 25,000 cells) and the
state load block `abz_cmd_load`, which is set to 24% utilization with pins on
four layers like the fetch block. The engine run of ef8e3c7 flattens the context client into `abz_dma_wr`, so it has no ports in
the netlist. Its section in `syn/constraint.sdc` takes the figures of its
kept write channel at every port but `req_i`, which takes those of the write
engine's `cctx_req_i` and `dctx_req_i`, because the client's ports are wired
straight to these. This needs no run of its own, where keeping the client apart
would take another synthesis (verification document, Sub-block budgets). The
output queue `abz_lz_outq`, the tree builder's three builds and the token
buffer's rings are flattened too, have logic of their own at their ports and
have no section yet.

#### Layouts of the earlier candidate

The layouts below are of the earlier release candidate 7dde25e and its
preset-dictionary successors, under clock tree stage lines and the budgets of
earlier engine runs. A row stays here until its block is laid out at the
release commit. The paragraphs below describe the runs of the earlier
candidate, those of blocks whose rows have since moved to the release table
included.

Each layout ran `make pnr` at 3 ns with `CORNERS = WC BC` under the
`syn/config.mk` and `syn/constraint.sdc` of the tree named in the table, and
the last column gives the result of `make pnr-check` on it. The ports of every
block are timed against a virtual clock at the block's own clock insertion
delay, one figure at WC and one at BC, which `make pnr-latency` measured after
the block's clock tree stage and which its line in `syn/constraint.sdc` records
(verification document, Sub-block budgets). The sign-off figures time each
corner with its own figure. A block whose port groups have a budget section in
`syn/constraint.sdc` carries the budgets of the whole-engine timing (engine);
the others keep the default budget of a unit, a third of the cycle on each side
(default). Cells are the placed cells without fill and tap cells, macros
included. The RTL of every block below is the same at the release candidate
7dde25e. The trees differ from it only in the RAM rule and the window lanes,
which none of the first fourteen blocks other than the packer and the table
contains, and those two were laid out at or after the RAM rule change.

The blocks from the output queue on ran the flow once with a provisional figure
(290 and 190 ps for a block with macros, 190 and 120 ps for the command
blocks), and `make pnr-latency` then measured their line on that layout's
clock tree stage. `make pnr-report` timed the finished layout again under the
line, and the table gives that sign-off. The output queue and the code pass ran
a second time with a hold repair margin of 20 ps (`HOLD_MARGIN_<module>` in
`syn/config.mk`), because their first layouts missed hold at a macro write
address by 4.5 and 0.01 ps, and the code pass's second run took its first
line as its flow figure.

| Block, parameters | Budgets | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Insertion delay WC, BC (ps) | Commit | Check |
|---|---|---:|---:|---|---|---|---|---|---|
| `abz_lz_table`, block of `abz_lz_match`, reduced (`TableRows 128 TableBanks 4`) | engine | 19,298 | 4 | 19,619 of 19,619, 0 | +1,223.9, +1,586.7 | +82.8, +8.3 | 293, 194 | 1ca8442 | passes |
| `abz_inf_dtab`, block of `abz_inf_dec` | engine | 26,183 | 0 | 26,421 of 26,421, 0 | +187.2, +671.9 | +81.6, +37.0 | 160, 104 | 09e30d9 | passes |
| `abz_tok_hist`, history block of `abz_tok_buf` | engine | 26,678 | 16 | 27,586 of 27,586, 0 | +1,152.8, +1,507.8 | +77.9, +16.9 | 387, 266 | 7c5d995 | passes |
| `abz_lz_window_lane`, one lane of the window of `abz_lz_match` | default | 13,732 | 32 | 15,012 of 15,012, 0 | -55.0, +429.8 | -12.0, -55.6 | 510, 372 | 27e96e0 | fails |
| `abz_cmd_cpl`, block of `abz_cmd` | engine | 41,543 | 0 | 42,131 of 42,131, 0 | +593.9, +1,210.8 | -9.1, -52.1 | 356, 246 | 84cc615 | fails |

The token buffer's history block was laid out later, on RTL that is the same
at 7dde25e and at the head. Its first run, with the provisional figure, missed
output hold at BC by 29.0 ps at 34 endpoints under its measured line. The
second run took that line as its flow figure and passes, in 43 min at a peak
of 11.3 GB. The decoder's distance table had no layout before this flow. Its run took
64 min at a peak of 9.34 GB on three cores, and the other runs of the first fourteen
between 3 and 39 min at up to 7.74 GB. The window lane peaked at 16.45 GB in
detailed routing, and the completion block took 58 min at 15.10 GB.

Three blocks fail. The window lane misses setup by 55.0 ps on its combinational
path from `write_group_i` to `result_o`, the compare of the incoming group,
because the default budget leaves a feedthrough 1,000 ps and the lane has no
budget section of its own (the path has +12.5 ps in the lane's synthesis with
the same budget, and it lies inside the window in the engine). It needed 20%
utilization, because its 32 macros with their halos fill the core at 30%. The
window lane and the completion and fetch blocks miss output hold under their
lines, by 55.6, 52.1 and 45.3 ps at BC. They ran the flow with a lower
provisional figure, and under it their hold was +39.1, +36.4 and +37.3 ps.
Their lines are the clock tree stage's figure, which lies 97 to 187 ps above
their routed clock arrival at WC (verification document, Sub-block budgets),
so a second run with the line as its flow figure adds hold buffers on their
outputs for a clock that the routed tree does not have. The second run of the
fetch block was stopped in detailed routing for time. The completion block
now holds its RAMs in flops and is over 40,000 cells.

Not yet laid out under this flow, and so not in the table: the history copier,
the decoder's table build and header parse, the token buffer's history block
and rings, the tree builder's literal/length, distance and code-length builds,
the encoder's pipeline, the read engine's channel, source block and list
walker, the write engine, the command processor's dispatch and register
blocks, `abz_verify`, and the own logic of every unit top. Their cell counts
in the release candidate's engine run were not kept. The blocks with a default
budget have no budget section yet, because the sections come from `make
synth-budgets` on an engine run and the run of the release candidate was not
taken through it. The window lane (8,596 cells and 32 macros in synthesis at
the engine size) is the window's block for layout, because the window stays
over 40,000 cells at its smallest size (compression document, Window lanes).

#### Earlier layouts

The layouts made before the insertion-delay model, which timed the ports
against an ideal outside clock, are given in the verification document
(Earlier runs), with the state of each unit after them and the reasons some
blocks were laid out again.

## Known issues

This is the one list of failing tests, missed or unmeasured targets and
features or checks not yet complete. `make test` reports a failing test listed
here as KNOWN and does not fail on it.

| Item | Kind | Status and reason |
|---|---|---|
| Timing at 3 ns | met in synthesis, after layout only for the blocks of the layout table | The whole-engine run of 1e6bc5b (`make synth`) has +218.1 ps at WC after buffering, with no failing path, +1.6 ps of hold before clock tree synthesis, and recovery and removal met at both corners at every asynchronous clear and preset (worst +138.2 ps of removal at BC) (Synthesis). These are synthesis figures with ideal clocks. The reset tree across the engine is laid out by no layout, because the engine is laid out block by block, and each block's layout times only its own part under its `rst_ni` budget |
| Area | design | Storage that stays in flops, each with its reason at the array: the match finder's 16,384 row-valid flags (about 124,000 cells with their clear, because a job start clears them in one cycle), the literal/length sorter of the tree builder (104,702 cells, every insert compares with all cells), the write engine's W FIFOs and the read engine's output FIFOs (about 34,000 and 38,000 cells), the encoder's length and distance code tables and the decoder's sort and length arrays. The W FIFOs stay in flops under the RAM rule (1,382.4 um2 for the six RAM beats in flops against 3,797.2 um2 for seven `fakeregfile_32x46` with the floorplan's halo), and the four-entry output FIFOs would keep all but two entries in flops. The cell counts are of runs before dec7b5b and were not measured again at the release candidate |
| Layout (`make pnr`) | check not complete, release not made | The layout table (Layout) holds 15 blocks of the current RTL, the blocks of the release table of ef8e3c7, each timed under its budget section from the engine run of 1e6bc5b, with `rst_ni` budgeted, or the default budget, and under its routed insertion-delay line, and each passes `make pnr-check` with recovery and removal met at its reset pins. The blocks with sections that were laid out at f335484 or before keep those rows, timed under sections without a reset budget: the match finder's hash, the encoder's sequencer and packer, which changed for streams, and the code pass. Five blocks keep their rows of the earlier candidate: the completion block and the window lane, which fail there (-52.1 and -55.6 ps of hold at BC, and -55.0 ps of setup on the window lane's compare feedthrough), and the reduced match table, the decoder's distance table and the token buffer's history block, which pass there under clock tree stage lines. The completion block is over 40,000 cells, and neither of its parameters reduces it, because its tag RAMs are sized by the package's tag count. The window lane peaked at 16.45 GB, more than a layout may reserve while synthesis or gate-level runs share the machine. Never laid out under this flow: the history copier (Copier layout), the save block, the context client and the state load block of the stream RTL, the decoder's table build and header parse, the token buffer's rings, the tree builder's three builds, the encoder's pipeline, the read engine's channel, packer and list walker, the write engine and its channel, the command processor's dispatch and register blocks, `abz_verify` and the own logic of every unit top. The command processor whole at `Queues 1 Tags 2` was stopped twice for memory. Version 1.0 is not made |
| Copier layout (`make pnr PNR_TOP=abz_inf_copy`) | not finished | Not yet laid out under the release flow. With its history save block it has 41,492 cells in the engine run of d8ce89f, over 40,000, and its last layout was stopped at 16.2 GB, more than a layout may reserve on the shared machine, so it needs a reduced size (`HistBytes`) or a layout without the save block, which is laid out alone. Its best run, at 2e994fd under the earlier flow with ideal clocks, with the output chunk and the history write-back registered and 20% utilization, routed globally without overflow, and `make pnr-report PNR_STAGE=5_1_grt` gave -5.5 ps of setup at WC. Three endpoints fail, at the read address of the macros, on paths from `tok_i` that carry 34 hold buffers for its 80 ps minimum delay against the macros' clock insertion delay. Detailed routing was stopped at 20% of its first pass with 2,683 violations, because its memory had reached 16.2 GB. The full figures of that run and the earlier runs at b68e4b7 and 5024645 are given in the verification document (Earlier runs) |
| Own logic of the unit tops | not laid out | No layout covers the logic of a unit top outside its blocks. `make synth-budgets` on the engine run of 1e6bc5b gives the worst setup path at WC that ends in it (verification document, Sub-block budgets): `abz_inf_dec` +649.6 ps (window to the table read address), `abz_dma_wr` +945.0 ps (from `m_axi_awready_i` into the order FIFO), `abz_dma_rd` +1,287.3 ps, `abz_inf_copy` +1,294.3 ps, `abz_huff_tree` +1,420.7 ps (in the literal/length build's sorter, as the three builds have no layout yet), `abz_enc` +1,496.2 ps, `abz_verify` +1,506.0 ps, `abz_integrity` +1,493.9 ps, `abz_tok_buf` +1,604.8 ps (at the match ring's macro, as the rings have no layout yet), `abz_deflate` +1,679.6 ps, `abz_inflate` +1,728.0 ps, `abz_lz_match` +2,076.3 ps (a window lane's walking flag into the slot register) and `abz_top` +2,862.9 ps (reset synchronizer). `abz_cmd` is flattened into `abz_top`, and its one own register outside its blocks has +2,253.1 ps. The copier, `abz_verify` and `abz_integrity` are each laid out as one block, so their own logic belongs to that layout |
| Gate-level checks (`make gate`) | done at ef8e3c7 | `smoke` and `verify_errors` passed on the whole `abz_top` netlist of the release commit ef8e3c7 (1.41 million cells before buffering), built hierarchically in 39 blocks of at most 3.31 GB each, one at a time (39 min in all, runs 54 s and 656 s). Reset from X passed on it in Icarus (compile 486 s at 15.00 GB, run 177 s, 49 output bits known). The record checker of the command processor is not bound at gate level, because synthesis flattens `abz_cmd` into `abz_top` and the bind names the module `abz_cmd`. A bind written for the netlist's top has not been tried (verification document, Gate-level checks) |
| CI on 2 cores | not measured on an idle machine | The last two-core figure is 9,089 s on a clean clone of ef8e3c7 pinned to two idle cores of another machine of this kind (lint 19, test 2,632, elab 105, coverage 14, formal 1,661, mutants 4,647 s), over the 60 minutes that two cores must take. Since then `make test` runs every build and run from one queue (`dv/scripts/run_tests.py`), the testbench is no longer instrumented for coverage, four more unit models compile without optimization, and the formal tasks start in order of measured CPU time, while the deep match mode and the decompressor cases added tests, ten mutant rows and a proof. No run on two idle cores was made of this tree. `.ci/run` on a clean clone of d6719a3 with an empty HOME, pinned to six cores (`taskset -c 2-7`) beside a whole-engine synthesis and layouts, passed in 3,547 s: lint 16 s, test 967 s (114 of 114 runs), elab 64 s, coverage 6 s, formal 424 s and mutants 2,061 s. A runner that takes the mutant baseline from `make test` and builds mutants with its flags was tried earlier and not taken: it used about 180 CPU-s a row over 27 rows on the loaded machine, where the runner in use comes to about 155 on two cores, so no gain was shown |
| Formal proofs | bounded | Read engine: burst shape to depth 14, in-flight limit to 22, progress to 24, bursts, ends and data to 10 to 12, with two source clients and buffers under 8 KiB. The dictionary tasks repeat these proofs except progress with the decompressor's dictionary client in place of its source client and dictionaries ahead of compressor source jobs, and prove the client's limit of 8 bursts in flight to depth 22. Command processor: one record per job in its reserved slot and in order to depth 27, with two queues and four-entry rings; a parked record written again after `Q_ERR_CLEAR` is not reached at that depth. On a cut of the command processor (queues, load, dispatch and completion, 4 tags), the stream rule and one record or discard per job, oldest first, at its reserved slot and with its `job_id`, are proved without a bound. Write engine: depths 11 and 14, one client and one extent. SG lists of one to three entries, one client at a time: list reads legal, inside their list and, for the compressor destination walk, never of a later job while an earlier one has extents to hand over, to depth 24; destination extents, job ends and `ErrSgShort` and `ErrSgRead` results to depth 14; source stream bytes to depth 20 and stream ends to depth 19, with the list base fixed to four values; source progress to 24. Within these depths a source stream carries bytes of its first non-empty entry only, and no source stream ends on a short list after carrying bytes. Not proved: the decompressor walkers, the order of the list reads of a source walk (its extents stay inside the engine), that a walk stops requesting list bursts once it has the entry that reaches the length, failed data beats of SG jobs, and the bytes of a stream whose list beat failed, which only the simulation checker compares |
| Mutant waivers | check waived | M30 sits in a simulation-only checker of the write engine. M50 changes the room check of the dictionary-sum queue in `abz_deflate`, which cannot bind in the engine (at most 15 jobs in flight against 16 entries, checked by `DictNeverHolds_A` in every simulation); no test can reach it and a proof of the module alone cannot show it |
| Compressor, one 64 KiB job alone | reported | 3.66 to 4.44 B/cycle, because filling and draining the pipeline is not hidden for a single job. The target is met over 32 jobs |
| Decompressor, 4 KiB pieces of level-6 streams | reported | 2.354 B/cycle. Decoding at about 3 bytes a token dominates, and header parse and table build take a larger share of a short stream (verification document, the phases of one 4 KiB piece). The average over every level 6 stream meets the target |
| Verified jobs | reported | A verified job runs at the decompressor's rate. Jobs without verify that follow a verify job in the compressor are slowed too, and a decompress job that arrives while a verify stream is being inflated waits for it (16,960 cycles behind a 64 KiB verified job against 1,810 behind a plain one) |
| Reference model | model limit | It predicts only jobs that complete without error. Error jobs are checked against the specification by the scoreboard |
| Preset dictionaries, layout | check not complete, version 1.1 not made | The release commit ef8e3c7 contains the dictionary RTL, and the blocks of the release table (Layout) were laid out on it, among them the fetch block, the read arbiter, the unpacker, the selection and the framing parser. The kept layouts of f335484 of `abz_lz_hash` and `abz_enc_ctrl` are of RTL without dictionaries, and the read engine, the window lanes, the copier and the verify path have no layout at ef8e3c7. Version 1.1 is not made, because version 1.0 is not made and these layouts are missing |
| Preset dictionaries, checks | not complete | The command processor's formal harness sends no descriptor with a dictionary, so only the simulations check the dictionary decode. The dictionary client is outside the read engine's progress proof, because by design it waits while the compressor source has work. The decompressor and the match finder have no formal harness. Ten mutant rows were drawn over the dictionary lines (M41 to M50) and run in `.ci/run` at 4fa0720: seven killed, M45 and M47 proved equivalent, M50 waived (Mutant waivers) |
| Streams across jobs, layout | check not complete, version 1.1 not made | Laid out at ef8e3c7 (Layout): the command processor's queue and fetch blocks, the match finder's unpacker and selection, the checksum unit, the decoder's framing parser, and the save checksum block and history save block. Not laid out: the command processor's state load and completion blocks, the write engine and its context client, the match finder's save block and window lanes, the compressor top, the encoder's control block and packer, the copier and the verify path |
| Streams across jobs, checks | not complete | The stream rule (no job with `cont` or `more` dispatched while a job of its queue is in flight), the rule that a state block is read only for an idle queue, and one record or discard per job in order are proved without a bound by k-induction (`cmd_flight.sby`), with failed transfers, disables and two queues. That proof runs on a cut of the command processor with 4 of its 16 tags, in which the register file and the descriptor fetch are replaced by the harness, and of a record it checks only `job_id` and `qid`. A run with 16 tags was stopped after 15 minutes without a result. The whole block is checked for the stream rule only to depth 34 on queue 1 (`cmd_stream.sby`), with no failed transfers and no disable. The write engine's context proofs check one save at a time on the compressor's client, to depths 14 and 19. The match finder's and copier's saves have no formal harness and are checked by their unit testbenches and the top-level tests. The 43 cover points of the stream RTL in the test plan were each hit by the stream tests and four unit testbenches. No top-level test checks these specified behaviours: a loaded state block dropped and read again when its queue is disabled before dispatch (the window is too short to reach from the host), and the limits of one state block read in flight and one loaded block for each direction. An uncorrectable ECC error in a history save is tested at the top level for compression only (`ecc`), and for decompression in the unit testbench |
| Deep match mode, synthesis and layout | check not complete, version 1.1 not made | Only the match finder was synthesized with the deep RTL (`make synth SYN_TOP=abz_lz_match`: 458,353 cells, 643 macros, +822.3 ps at WC, worst path the compare into `len_o`), and `make synth SYN_TOP=abz_lz_table SYN_PARAMS="TableRows 128 TableBanks 4"` (38,613 cells, +1,210.8 ps, with two hold paths of -78.9 and -58.9 ps before layout). The whole-engine runs of 0a612ca and 1e6bc5b contain the deep RTL (Synthesis), and the match finder's worst path there is +815.8 and +893.7 ps. Of the blocks it changed, the unpacker, the integrity unit and the fetch block are laid out on the deep RTL (Layout). Not laid out on it: the window and its lanes (each lane's word is now 232 bits, and its macros doubled, where the lane's layout at the earlier candidate already failed), the hash, the table, the encoder's control block, `abz_deflate` and the command processor's dispatch block |
| Deep match mode, checks | not complete | `lz_walk.sby` proves on one window lane at the full window size that a walk stays within its depth, that every compared step and every result is 1 to 16,368 bytes back and that a walk holds the pipeline, to depth 72 only: abc pdr and k-induction did not close. The proof frees the lane's RAM data and assumes how the window drives the lane (depth 4 to 32, room at most 16,368, no advance while a lane walks); the window and top keep these rules by assertions in simulation only. Walks of a group that the open match covers are not skipped. The table's unit testbench injects single-bit row errors only. `CAP` still reports six protected memories, because the links count in memory 1. The deep mode's 13 RTL cover points are hit in every run but are not yet in the test plan's list |
| Deep throughput tests | run outside CI | The four `perf_deep_<class>` tests take about two million cycles and four to five minutes of CPU each, so `make perf-deep` runs them and `make test` does not. `make test` runs `perf_deep` (the 4 KiB latencies and the fast jobs beside deep ones) |
| Deep match mode, rate | reported | A group that walks stays in the compare stage for its longest walk and one cycle more, because the walking flags are registered to keep the stop decision off the advance net. A group whose rows need K passes of the table (K of 2 or more) holds the pipeline for K cycles. Effort 4 on text runs at about 0.47 B/cycle |
| Streams of short jobs | reported | A stream job is dispatched only when its queue is idle, so one stream of 4 KiB jobs runs one job at a time: 0.953 B/cycle compressing and 0.563 B/cycle decompressing with full histories. Plain jobs beside compress streams on other queues run at 6.83 B/cycle, below the 7 B/cycle of plain jobs alone, because priming and saving hold the match finder (a figure the specification reports, not a target) |
