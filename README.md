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
            (tables)        (32 KiB history)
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
with its solvers, Python 3 and zlib's development files. From a clone:

```
make lint test elab coverage formal mutants
```

`make formal` runs the SymbiYosys proofs in `dv/formal`. `make lint` runs Verilator `-Wall` and slang on the shipped build (`rtl/abz_top.f`).
`make test` builds the corpus, runs every unit testbench under `dv/unit/` and every
top-level test in `dv/tb/tests.list`, and prints one line per test and a closing
count. `make elab` reads the whole design into Yosys and fails on a latch, a
combinational loop, an undriven or a multiply driven net. `.ci/run` installs the
Debian packages the checks use and runs the same command.

## Measured results

Each figure below was printed by the make target named beside it, on the
testbench's AXI memory model with a 150-cycle latency and no backpressure. The
targets are those of the requirements.

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| Compressor, 32 jobs of 64 KiB over 8 queues, doorbell to last record | text 7.53, binary 7.55, literal-heavy 7.24, random 7.81 B/cycle | at least 7 | `make perf` (`perf_compress_*`) |
| Compressor, one 64 KiB job alone | 3.66 to 4.44 B/cycle | reported | `make perf` (`perf_compress_*`) |
| 4 KiB compress job, doorbell to record | text 2,197, full alphabet 2,228, full alphabet with an 8-entry SG source 2,388 cycles | at most 3,000 | `make perf` (`perf_latency`) |
| Tree build, full alphabet (286 + 30 symbols) | 1,063 cycles | at most 1,500 | `make test-huff_tree` |
| Compressed size over the corpus against zlib level 1 | 1.034 times | at most 1.10 | `make test-model` |
| Decompressor, zlib level 6 streams of whole corpus files | 3.65 B/cycle | at least 2.5 | `make perf` (`perf_decompress`) |
| Decompressor, 64 KiB and 4 KiB pieces | 2.72 and 2.36 B/cycle | reported | `make perf` (`perf_decompress`) |
| Agreement with zlib on damaged streams | 240 of 240 | at least 99% | `make test` (`fuzz`) |
| RTL line and branch coverage, all tests | 99.2% and 97.7% | 90% | `make coverage` |

The compressor's output is compared bit for bit with the reference model in the
top-level tests, so the ratio measured on the model holds for the RTL on the
same data. `make synth` runs the ASAP7 synthesis flow. Post-synthesis setup
slack at 3 ns, slow corner, was +58 ps for `abz_dma_wr` and +827 ps for
`abz_cmd` (`make synth SYN_TOP=<unit>`). The other units have not finished
synthesis yet.

## Known issues

This is the one list of failing tests, missed or unmeasured targets and
features or checks not yet complete. `make test` reports a failing test listed
here as KNOWN and does not fail on it.

| Item | Kind | Status and reason |
|---|---|---|
| Full-design synthesis and timing (`make synth`) | check not complete | The flow, constraints and macro mapping are in `syn/`, but only `abz_dma_wr` (+58 ps) and `abz_cmd` (+827 ps) finished synthesis at 3 ns. `abz_lz_match`, `abz_huff_tree`, `abz_inf_dec`, `abz_dma_rd`, `abz_enc`, `abz_tok_buf` and `abz_inf_copy` have no timing result yet. Paths at risk: the match finder's one-cycle clear of 16K row-valid flops and its selection-to-continuation address, the decoder loop, and the tree builder's merge loop |
| Place and route (`make pnr`) and the gate-level test from X | not built | No target yet. `abz_huff_tree` (about 117k cells for the literal/length build), `abz_dma_wr` (80k) and `abz_cmd` (70k) are over 40k cells and need reduced sizes or a split for layout |
| Mutants (`make mutants`) | check not complete, not in CI | The table of 30 deliberate faults (`dv/mutants/mutants.tsv`) was committed before the run. All 30 ran: 22 killed and 8 survived. M03 and M18 (read-error abort and write drop in the DMA engines) survive their listed test `sg`, which injects no errors. M12, M21 and M25 change only ECC or parity event reporting, which no test counts exactly. M24, M28 and M30 look equivalent (a bound where both arms give 8, and two loops one index past the end) but are not yet proved with eqy |
| Coverage (`make coverage`) | check not in CI | Lines 99.2% and branches 97.7% over every test, but the cover points `ExtentsSkipped_C`, `WalkStopped_C` and `ListShort_C` in the DMA list walk were never hit, so the run fails |
| Formal proof of the read engine and of one record per job | check not complete | The read-engine harness found that a source client can still request bursts for a few cycles after a failed beat (the interface specification now says so). Its bounded run takes longer than the formal budget and is not in `make formal`. The command processor's record ownership has concurrent assertions only |
| Write engine proofs | bounded | Burst shape to depth 14 and strobes inside the destination to depth 11, one job of one client with a single extent |
| Compressor, one 64 KiB job alone | reported | 3.66 to 4.44 B/cycle, because filling and draining the pipeline is not hidden for a single job. The target is met over 32 jobs |
| Decompressor, 4 KiB pieces of level-6 streams | reported | 2.36 B/cycle. Header and table build take a larger share of a short stream. The target is met on whole files |
| Verified jobs | reported | A verified job runs at the decompressor's rate (3.58 B/cycle over 8 jobs of 64 KiB, 3,039 cycles for a 4 KiB job, `make perf`). Jobs without verify that follow a verify job in the compressor are slowed too, and a decompress job that arrives while a verify stream is being inflated waits for it (16,957 cycles behind a 64 KiB verified job against 1,808 behind a plain one) |
| Match distance | specification | The longest distance is 16,368 bytes, not 16,384, because the window copy is written two groups ahead |
| Reference model | model limit | It predicts only jobs that complete without error. Error jobs are checked against the specification by the scoreboard |
| RAM wrappers with macros | design | Under `ABZ_ASAP7_MACROS` the read-hold flag has no reset, because the wrappers have no reset port |
