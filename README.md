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
| Decompressor, every zlib level 6 stream of the corpus | 3.378 B/cycle over 56 streams (whole files 3.649, 64 KiB pieces 2.722, 4 KiB pieces 2.359) | at least 2.5 | `make perf` (`perf_decompress`) |
| Agreement with zlib on damaged streams | 2,240 of 2,240 | at least 99% | `make test` (`fuzz`, `fuzz_wide`) |
| Verified compress jobs | 3.58 B/cycle over 8 jobs of 64 KiB, 3,041 cycles for a 4 KiB job | reported | `make perf` (`perf_verify`, `perf_latency`) |
| RTL line and branch coverage, all tests | 99.6% and 98.7%, and 22 of 22 cover points | 90% | `make coverage` |
| Mutants killed, proved equivalent or waived | 35 killed, 4 proved equivalent with eqy, 1 waived of 40 | every row killed or proved, at most 2 waived | `make mutants` |

The compressor's output is compared bit for bit with the reference model in the
top-level tests, so the ratio measured on the model holds for the RTL on the
same data.

### Synthesis

The release candidate is commit 7dde25e. Its RTL takes the floorplan's macro
halo in the RAM rule, builds the match finder's window from eight lane modules
and is otherwise that of the earlier runs below. Every layout of the release
table (Layout) is of RTL that is the same at this commit.

`make synth` synthesizes the whole engine hierarchically at 3 ns on ASAP7 and
times it at the slow corner after buffering nets to a fanout of 24. Every RAM
wrapper chooses flops or macros by footprint, and no array of more than 4,096
bits is left in flops (verification document, Synthesis and layout). Slack is
for `clk_i` paths with the port budgets of `syn/constraint.sdc`, and a unit's
slack is that of the worst path ending in it. The cells are counted after
buffering. At the release candidate, Yosys took 52 min at a peak of 5.9 GB and
the timing report 14 min, 11 min of it buffering. No path fails: the worst
setup slack is +362.2 ps at WC, on the header parse's path from the
pending-symbol valid flag into the pending run count, and the worst hold slack
before clock tree synthesis is +1.6 ps at BC.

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
them the arrays that the RAM rule now keeps in flops (below). The earlier runs
follow. The table gives the run at 76618b8 beside the two runs before it. Yosys
took 45 min at a peak of 5.9 GB there, and the timing report 15 min, 10 min of
it buffering.

The RTL of the head differs from 76618b8 in two units, which were synthesized
alone at the head instead of in a new engine run. The history copier registers
its output chunk and its history write-back (`make synth SYN_TOP=abz_inf_copy`
at 2e994fd: 23,325 cells, +878.0 ps). The decoder holds a literal or length
while the token FIFO is full before it takes an unused distance code
(`make synth SYN_TOP=abz_inf_dec` at 6da666b: 217,519 cells, 8 macros,
+227.8 ps, 14 min at 2.7 GB). The decoder's worst path is the header-parse path
of the engine run below, from the pending-symbol valid flag into the pending
run end, and no path of the decode loop is among its ten worst.

| Unit | Cells | Area (um2) | Macros | Slack (ps), b672a3b | Slack (ps), f2a26cd | Slack (ps), 76618b8 |
|---|---:|---:|---:|---:|---:|---:|
| `abz_lz_match` | 276,356 | 143,139 | 387 | +1,101.1 | +1,135.3 | +1,135.3 |
| `abz_tok_buf` | 87,238 | 113,172 | 368 | +1,671.5 | +1,671.5 | +1,671.5 |
| `abz_huff_tree` | 212,450 | 27,748 | 15 | +942.7 | +942.7 | +942.7 |
| `abz_enc` | 93,805 | 21,429 | 40 | +1,345.3 | +1,345.3 | +1,345.3 |
| `abz_deflate` (the four above and the checksum) | 681,227 | 306,927 | 810 | +942.7 | +942.7 | +942.7 |
| `abz_inf_dec` | 214,817 | 26,623 | 8 | +35.9 | -119.1 | +342.1 |
| `abz_inf_copy` | 21,403 | 20,353 | 64 | +456.9 | +484.4 | +484.4 |
| `abz_inflate` (decoder, copier, checksum) | 249,020 | 48,619 | 72 | +35.9 | -119.1 | +342.1 |
| `abz_dma_rd` | 125,101 | 21,770 | 40 | +1,017.4 | +1,017.4 | +861.1 |
| `abz_dma_wr` | 80,646 | 10,391 | 3 | +1,325.8 | +1,325.8 | +1,325.8 |
| `abz_cmd` | 60,357 | 8,422 | 10 | +1,229.0 | +1,282.9 | +1,282.9 |
| `abz_verify` | 21,865 | 2,897 | 0 | +1,396.6 | +1,396.6 | +1,396.6 |
| `abz_integrity` | 1,211 | 160 | 0 | +907.1 | +922.7 | +922.7 |
| `abz_top` | 1,220,616 | 399,308 | 935 | +35.9 | -119.1 | +342.1 |

At 76618b8 every path meets 3 ns, and the worst path of the engine (+342.1 ps)
runs in the header parse, from the pending-symbol valid flag into the pending
run end. The run at f2a26cd failed by 119.1 ps (total -85.7 ns) from the table
build's sort position through the 288-way length select and the rank prefix
into its sorted-symbol array. The table build now reads the lengths of each
sort step a cycle ahead (commit d7ed248), which adds no cycle and takes the
select off that path. The tree builder's node queue fix (3d1c5cc) changes one
compare. The worst path through the decoder's distance table has +677.7 ps.
The worst hold slack before clock tree synthesis is -0.1 ps, at a
register-file macro's write data, which layout repairs after clock tree
synthesis. The first whole-engine run, at dec7b5b, failed by 12.5 ps from the
copier's history read into the decompressor's CRC-32 register, which has been
registered since. An earlier run at a7d6132, with a single-cycle code-length
decode, had -1,199.3 ps on the header parse.

The RAM rule was then changed to count 0.80 um2 a flop bit and a 2 um halo
around each macro (verification document, Synthesis and layout). The two
engines whose arrays sit near the break-even point were run again, before at
dec7b5b and after at 3eebf32, with `SYN_CORES=2`. Neither changes its mapping.
The small differences come from the RAM FIFOs, which now fall back to the flop
FIFO themselves.

| Unit | Cells before | Area before (um2) | Cells after | Area after (um2) | Macros | Slack after (ps) |
|---|---:|---:|---:|---:|---:|---:|
| `abz_dma_wr` | 80,968 | 10,422.8 | 80,948 | 10,420.0 | 3 | +586.8 |
| `abz_dma_rd` | 124,784 | 21,700.4 | 124,600 | 21,678.7 | 40 | +689.0 |

Only the tree builder changes its mapping. In the literal/length build the odd
and even order arrays (9 x 72) move from flops to one `fakeregfile_128x64`
each, and the rank arrays (10 x 143) and node banks (17 x 36) move to fewer,
larger register files, as does the code array of the code pass (38 x 143).
`abz_huff_tree` (218,569 cells) is over the size of a unit run on this machine
and was not run whole. Runs of the wrapper alone (`make synth
SYN_TOP=abz_ram_1r1w SYN_PARAMS="Width <w> Depth <d>"`, at dec7b5b and 3eebf32)
give the change instead. The footprint adds the LEF size and halo of each macro
to the standard cells, because the synthesis area counts a macro at its Liberty
area.

| Array, instances | Cells before, after | Area before, after (um2) | Macros before, after | Footprint before, after (um2) |
|---|---:|---:|---:|---:|
| 9 x 72, 2 | 3,910, 42 | 523.0, 287.5 | 0, 1 | 523.0, 477.0 |
| 10 x 143, 2 | 138, 84 | 528.2, 572.5 | 5, 2 | 1,164.4, 951.6 |
| 17 x 36, 4 | 130, 77 | 221.1, 245.9 | 2, 1 | 475.6, 412.1 |
| 38 x 143, 1 | 398, 275 | 563.2, 596.9 | 5, 2 | 1,199.4, 976.0 |

Over the nine instances this is 8,179 cells and 11 macros fewer, 249.5 um2
less synthesis area and 995 um2 less footprint.

`abz_cksum` (5,011 cells, +485.8 ps), `abz_verify` (22,142 cells, +486.2 ps)
and `abz_inflate` kept their RTL storage and were not run again alone. The
decoder's arrays stay in flops, each with its reason at the array, because they
are read or written at several places per cycle.

The RAM rule now counts the halo that the floorplan keeps around each macro,
10 um at its left and right sides and 2 um at its top and bottom (verification
document, Synthesis and layout). A `fakeregfile_32x46` then costs 542.5 um2
instead of 209.7 um2, and a `fakeregfile_128x64` 1,066.3 um2 instead of
464.7 um2. The arrays in the table below move from macros to flops, which takes
54 of the 935 macros out of the engine. Every other instance keeps its mapping
and its macro kind. The engine was not synthesized again, so the unit table
above still counts these macros, as do the layouts of the distance build, the
completion block, the reduced write engine, the reduced command processor and
the SG walker.

The table gives `make synth SYN_TOP=abz_ram_1r1w SYN_PARAMS="Width <w> Depth
<d>"` with `SYN_CORES=2`, before at 2b4c847 and after at d73f2eb and 15b777d,
which have the same RTL. The track FIFOs were run within their channel (`make
synth SYN_TOP=abz_dma_wr_chan`), because the change builds them as flop FIFOs
instead of through the wrapper. The footprint counts the floorplan's halo in
both columns.

| Array | Shape, instances | Cells before, after | Area before, after (um2) | Macros before, after | Footprint before, after (um2) |
|---|---|---:|---:|---:|---:|
| Literal/length order arrays of the tree builder | 9 x 72, 2 | 42, 3,910 | 287.5, 523.0 | 1, 0 | 1,078.6, 523.0 |
| Literal/length rank arrays of the tree builder | 10 x 143, 2 | 84, 8,488 | 572.5, 1,137.1 | 2, 0 | 2,154.8, 1,137.1 |
| Literal/length node banks of the tree builder | 17 x 36, 4 | 77, 3,746 | 245.9, 498.9 | 1, 0 | 924.1, 498.9 |
| Distance rank array of the tree builder | 10 x 30, 1 | 47, 1,746 | 109.3, 243.7 | 1, 0 | 569.4, 243.7 |
| Datapath result RAMs of the completion block | 104 x 16, 2 | 463, 9,636 | 377.4, 1,299.4 | 3, 0 | 1,757.6, 1,299.4 |
| Job RAM of the completion block | 65 x 16, 1 | 289, 6,082 | 247.9, 818.3 | 2, 0 | 1,168.0, 818.3 |
| Write result RAMs of the completion block | 40 x 16, 2 | 178, 3,759 | 128.9, 507.2 | 1, 0 | 589.0, 507.2 |
| Data buffers of the descriptor and SG list reads | 256 x 8, 5 | 1,120, 11,192 | 782.1, 1,631.9 | 6, 0 | 3,542.4, 1,631.9 |
| Track FIFOs of the write engine, whole channel | 22 x 16, 3 | 25,130, 26,751 | 3,258.7, 3,356.7 | 1, 0 | 3,718.8, 3,356.7 |

Over the 22 instances this adds 127,443 cells and 10,460.6 um2 of synthesis
area, and it saves 17,241.3 um2 of footprint. The synthesis slack of each run
after the change is at least +981.3 ps.

Three arrays lie nearest the break-even point under the new rule. The RAM part
of the read engine's info FIFOs (23 x 30) stays in one `fakeregfile_32x46`,
which the rule counts at 542.5 um2 against 552.0 um2 in flops. Its run gives
103 cells, 117.7 um2 and a 577.8 um2 footprint under both rules. The write
result RAMs of the completion block (40 x 16, in the table) move to flops,
counted at 512.0 um2 against 542.5 um2. The RAM part of the encoder's beat FIFO
(271 x 14) would also move to flops (3,035.2 um2 against 3,254.8 um2 for six
macros), but the flop FIFO that
replaces it would hold 16 x 271 = 4,336 bits, and `make synth
SYN_TOP=abz_enc_pack` with the new halo alone stopped at the flow's memory
check. A RAM FIFO therefore keeps its RAM part in macros wherever its flop form
would hold more than 4,096 bits. `abz_enc_pack` then gives the same figures
before and after (18,592 cells, 2,911.5 um2, 6 macros, +1,361.7 ps).

After the change `make test-top-macro` passed `smoke`, `ecc` and `random`. The
unit tests `prim`, `prim_macro`, `huff_tree`, `lz_match`, `inflate` and
`formal_sva`, the 66 runs of `make test-top`, the 23 tasks of `make formal`,
`make lint` and `make elab` passed too. `make coverage` and `make mutants` were
not run. `make perf` printed the same lines at 2b4c847 and at 15b777d, because
the flop build differs only in the track FIFOs, whose two forms agree in every
cycle. The table of measured results gives the figures of that run.

### Layout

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
which none of these blocks other than the packer and the table contains, and
those two were laid out at or after the RAM rule change.

| Block, parameters | Budgets | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Insertion delay WC, BC (ps) | Commit | Check |
|---|---|---:|---:|---|---|---|---|---|---|
| `abz_integrity`, whole unit | default | 1,568 | 0 | 1,580 of 1,580, 0 | +1,650.6, +1,834.8 | +84.2, +37.6 | 123, 67 | c572e05 | passes |
| `abz_cksum`, whole unit | default | 5,346 | 0 | 5,403 of 5,403, 0 | +424.5, +1,243.6 | +104.2, +46.0 | 115, 75 | e8d7e19 | passes |
| `abz_rr_arb`, `N 7`, arbiter of `abz_dma_rd` | default | 254 | 0 | 263 of 263, 0 | +505.8, +773.0 | +94.2, +81.3 | 50, 25 | bd095d9 | passes |
| `abz_cmd_queue`, block of `abz_cmd` | default | 2,172 | 0 | 2,273 of 2,273, 0 | +757.1, +887.5 | +90.4, +40.8 | 127, 68 | bb8fab3 | passes |
| `abz_lz_select`, block of `abz_lz_match` | engine | 4,790 | 0 | 5,219 of 5,219, 0 | +859.5, +1,574.5 | +81.1, +36.7 | 136, 76 | ed74be6 | passes |
| `abz_lz_hash`, block of `abz_lz_match` | engine | 16,720 | 0 | 16,814 of 16,814, 0 | +1,089.3, +1,713.5 | +86.7, +38.9 | 123, 80 | bae1003 | passes |
| `abz_lz_table`, block of `abz_lz_match`, reduced (`TableRows 128 TableBanks 4`) | engine | 19,298 | 4 | 19,619 of 19,619, 0 | +1,223.9, +1,586.7 | +82.8, +8.3 | 293, 194 | 1ca8442 | passes |
| `abz_lz_unpack`, block of `abz_lz_match` | default | 3,761 | 0 | 4,011 of 4,011, 0 | +1,098.0, +1,579.7 | +87.1, +39.4 | 155, 86 | 4305f70 | passes |
| `abz_huff_hdr`, block of `abz_huff_tree` | default | 7,195 | 0 | 7,337 of 7,337, 0 | +520.3, +779.4 | +83.0, +38.2 | 148, 93 | 71971bd | passes |
| `abz_enc_ctrl` with `abz_enc_fetch`, block of `abz_enc` | engine | 16,806 | 0 | 17,240 of 17,240, 0 | +675.7, +1,660.7 | +52.4, +21.4 | 215, 136 | 3f5ba02 | passes |
| `abz_enc_pack`, block of `abz_enc` | engine | 19,324 | 6 | 19,869 of 19,869, 0 | +791.9, +1,289.0 | +88.2, +22.9 | 283, 186 | 50e146d | passes |
| `abz_inf_src`, block of `abz_inf_dec` | engine | 4,480 | 0 | 4,728 of 4,728, 0 | +1,447.2, +1,711.3 | +103.3, +44.6 | 133, 82 | c35c2c0 | passes |
| `abz_inf_frame`, block of `abz_inf_dec` | engine | 3,160 | 0 | 3,228 of 3,228, 0 | +502.5, +1,621.8 | +97.2, +43.3 | 88, 48 | 1a34074 | passes |
| `abz_inf_dtab`, block of `abz_inf_dec` | engine | 26,183 | 0 | 26,421 of 26,421, 0 | +187.2, +671.9 | +81.6, +37.0 | 160, 104 | 09e30d9 | passes |

The distance table has no layout before this one. Its run took 64 min at a
peak of 9.34 GB on three cores, and the other runs between 3 and 39 min at up
to 7.74 GB.

Not yet laid out under this flow, and so not in the table: the history copier,
the decoder's table build and header parse, the match finder's window lanes
and output queue, the token buffer's history block and rings, the tree
builder's builds and code pass, the encoder's pipeline and tables, the read
engine's channel and list walker, the write engine, the command processor's
completion, dispatch, register and fetch blocks, `abz_verify`, and the own
logic of every unit top. The blocks new to the table with a default budget
(the arbiter, the queue, the unpacker and the tree header) have no budget
section yet, because the sections come from `make synth-budgets` on an engine
run and the run of the release candidate was not taken through it. The window
lane (`abz_lz_window_lane`, 8,596 cells and 32 macros alone at the engine
size) is the window's block for layout, because the window stays over 40,000
cells at its smallest size (compression document, Window lanes).

#### Earlier layouts

These runs timed the ports against an ideal outside clock, before the
insertion-delay model, and most are of older RTL. They are kept as a record
and are not part of the release table.

| Unit, size and parameters | Cells | Macros | Routed nets, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Commit | Check |
|---|---:|---:|---|---|---|---|---|
| `abz_cksum`, full, before the CRC-32 and Adler-32 split | 4,727 | 0 | all, 0 | +408.9, +1,275.5 | +11.3, +46.9 | not recorded | passes |
| `abz_verify`, full | 23,676 | 0 | all, 0 | +203.8, +610.1 | +41.8, +47.6 | 866d1f0 | passes |
| `abz_integrity`, full | 1,567 | 0 | all, 0 | +1,677.7, +1,849.7 | +1.3, +37.5 | 4bfac17 | passes |
| `abz_dma_wr`, reduced (`DecompWrite 0 RecordWrite 0`) | 29,047 | 1 | 29,357 of 29,357, 0 | +393.1, +719.6 | +54.4, +24.6 | dec7b5b | passes |
| `abz_huff_build`, distance build (`Symbols 30 NumRd 3`) | 25,833 | 1 | 25,743 of 25,743, 0 | +693.5, +1,282.3 | +21.0, +15.2 | 2e768ba | passes |
| `abz_cmd_cpl`, block of `abz_cmd`, full | 16,228 | 10 | 17,439 of 17,439, 0 | +165.2, +598.3 | +40.4, +37.1 | 9f1755e | passes |
| `abz_cksum`, full | 5,346 | 0 | 5,404 of 5,404, 0 | +540.5, +1,335.3 | +23.2, +45.5 | dcac9f2 | passes |
| `abz_cmd`, reduced (`Queues 1 Tags 2`) | 30,816 after synthesis | 10 | detailed routing stopped | +635.4 at WC after global routing | none negative after global routing | dcac9f2 | not reached |
| `abz_dma_rd_chan`, block of `abz_dma_rd`, full | 14,427 at floorplan | 5 | not routed | not reached | not reached | dcac9f2 | fails |
| `abz_enc_pack`, block of `abz_enc`, full, sub-block budgets | 18,201 | 6 | 18,741 of 18,741, 0 | +1,029.9, +1,444.1 | +50.0, +15.3 | 8caea1a | passes |
| `abz_inf_copy`, block of `abz_inflate`, full, sub-block budgets | 21,577 in synthesis | 64 | stopped in global routing, congestion | -809.3 at WC after global routing and its repair | not measured | b68e4b7 | fails setup |
| `abz_inf_copy`, output registered, 20% utilization | 33,633 after clock tree synthesis | 64 | stopped after clock tree synthesis | -913.0 at WC after clock tree synthesis and its repair | not measured | 5024645 | fails setup |
| `abz_inf_copy`, output and write-back registered, 20% utilization | 34,246 after global routing | 64 | detailed routing stopped at 20% of its first pass (memory) | -5.5, +832.3 after global routing | +83.8, +6.1 after global routing | 2e994fd | not reached |
| `abz_lz_select`, block of `abz_lz_match`, full, sub-block budgets | 4,518 | 0 | 4,947 of 4,947, 0 | +794.4, +1,589.9 | -9.9, -10.0 | 78ba76a | fails hold |
| `abz_lz_select`, block of `abz_lz_match`, full, sub-block budgets, feedthroughs buffered | 4,519 | 0 | 4,948 of 4,948, 0 | +792.3, +1,592.4 | +2.6, +1.4 | c7927eb | passes |
| `abz_enc_ctrl` with `abz_enc_fetch`, block of `abz_enc`, full, sub-block budgets | 17,954 | 0 | 18,392 of 18,392, 0 | +556.0, +1,730.9 | +23.7, +30.9 | c7927eb | passes |
| `abz_inf_src`, block of `abz_inf_dec`, full, sub-block budgets | 4,685 | 0 | 4,931 of 4,931, 0 | +1,329.4, +1,635.9 | +11.1, +22.1 | c7927eb | passes |
| `abz_inf_frame`, block of `abz_inf_dec`, full, sub-block budgets | 3,160 | 0 | 3,228 of 3,228, 0 | +595.7, +1,655.9 | +17.2, +29.8 | c7927eb | passes |
| `abz_lz_hash`, block of `abz_lz_match`, full, sub-block budgets | 16,714 | 0 | 16,808 of 16,808, 0 | +1,215.5, +1,784.4 | +31.5, +39.3 | c7927eb | passes |
| `abz_dma_rd_chan`, block of `abz_dma_rd`, full, sub-block budgets, 10 um macro halo | 19,133 | 5 | 19,656 of 19,656, 0 | +671.8, +1,293.5 | +80.7, +11.2 | c7927eb | passes |
| `abz_dma_sg_walk`, block of `abz_dma_rd`, full, sub-block budgets | 20,001 | 6 | 20,508 of 20,508, 0 | +701.7, +1,275.6 | +46.7, +20.7 | c7927eb | passes |
| `abz_cmd_dispatch`, block of `abz_cmd`, full, sub-block budgets | 8,825 after synthesis | 0 | not placed, 3,274 port bits for 2,360 pin places | not reached | not reached | c7927eb | fails |
| `abz_cmd_dispatch`, block of `abz_cmd`, full, sub-block budgets, die at 13% utilization | 13,939 | 0 | 16,501 of 16,501, 0 | +814.5, +1,618.6 | +47.8, +23.7 | c7927eb | passes |
| `abz_lz_table`, block of `abz_lz_match`, reduced (`TableRows 128 TableBanks 4`), sub-block budgets | 20,111 | 4 | 20,433 of 20,433, 0 | +1,454.0, +1,771.9 | +72.7, +12.1 | c7927eb | passes |
| `abz_cmd_regs`, block of `abz_cmd`, full, sub-block budgets, die at 20% utilization | 15,332 | 0 | 16,503 of 16,503, 0 | +1,023.4, +1,402.8 | +23.0, +10.1 | c7927eb | passes |
| `abz_tok_hist`, block of `abz_tok_buf`, full, sub-block budgets | 28,664 | 16 | 29,569 of 29,569, 0 | +1,061.3, +1,574.2 | +86.3, +13.6 | c7927eb | passes |
| `abz_inf_hdr`, block of `abz_inf_dec`, reduced (`ClLanes 1`), sub-block budgets | 24,740 | 0 | 24,716 of 24,716, 0 | +591.8, +739.1 | +51.9, +35.2 | c7927eb | passes |

The rows before the write engine were checked before the layout check counted
rows without a tap cell. The rows before c7927eb were floorplanned with a
narrower macro halo than the 10 um of `syn/config.mk` (verification document,
Macros in the floorplan). Commits 2e768ba and 9f1755e have the RTL of dec7b5b,
and 8caea1a and b68e4b7 that of dcac9f2 and f2a26cd. The rows at c7927eb were
laid out with the flow of the head, whose `syn/repair_buffers.tcl` puts a
buffer on every port-to-port feedthrough before the clock tree stage, and with
the port budgets of the engine run at 76618b8. The head changes none of their
RTL.

A unit over 40,000 cells at its default size is laid out at a reduced size. One
that stays over 40,000 cells at its smallest size, or whose reduced layout did
not finish, is laid out as its blocks, each with the port budgets that the
whole-engine timing leaves it (verification document, Sub-block budgets). The
state of each unit after the earlier layouts:

| Unit | Passing | Failing or not finished | Not laid out |
|---|---|---|---|
| `abz_cksum`, `abz_verify`, `abz_integrity` | whole, full size | | |
| `abz_dma_wr` | whole, `DecompWrite 0 RecordWrite 0` | | |
| `abz_dma_rd` | read channel, list walker | | the arbiter (256 cells) |
| `abz_cmd` | completion block (default budget), dispatch block, register block | whole at `Queues 1 Tags 2`, stopped twice in detailed routing for memory (+635.4 ps at WC after global routing) | fetch block (11,002 cells, its layout at 8% utilization was stopped in detailed routing at the end of the session), queues (1,881 each) |
| `abz_lz_match` | selection, hash, table at `TableRows 128 TableBanks 4` | | window (55,972 cells at `WindowSize 2048`, 64 macros), unpacker (3,531), output queue (4,440), own logic (7,025) |
| `abz_tok_buf` | history block | | raw and match rings (160 and 192 macros) |
| `abz_huff_tree` | distance build (`Symbols 30 NumRd 3`) | | literal/length build (23,939 cells at `Symbols 16 NumRd 2`), code-length build, header and code pass |
| `abz_enc` | packer, sequencer with its fetch block | | pipeline (38,749 cells), lane and header tables |
| `abz_inflate` | decoder's bit source and framing parser, header parse at `ClLanes 1` | copier (-5.5 ps at WC after global routing at 2e994fd, detailed routing stopped at 16.2 GB) | decoder's table build (39,772 cells at its smallest valid size), distance table (31,892) and own logic (12,907) |

Cell counts in the last column are from synthesis. The blocks in that column
were not laid out for one of two reasons. The table build has 39,772 cells at
its smallest valid setting, the window 55,972 cells at `WindowSize 2048`, most
of it logic that does not shrink with the window, and the rings hold 160 and
192 macros, two and a half to three times the copier's. The others (the literal/length build, the encoder's pipeline, the distance table
and the command processor's fetch block) were sized or
floorplanned for layout but did not get the memory of the shared machine in
time, because two or three layouts of up to 10.5 GB each held it.

The history copier missed setup by 809.3 ps at b68e4b7 on its path from the
history macros through the SECDED decode to `chunk_o`, and 596 ps of that was
the clock insertion delay that the ideal-clock budgets leave out. The copier
now registers its output chunk (one cycle of latency, same throughput) and
writes each completed history word a cycle later, and it is floorplanned at
20% utilization, because its 64 macros and their halos alone fill the core at
30%. At 2e994fd it routes globally without overflow and misses setup by 5.5 ps
at WC on three macro read addresses, whose paths from `tok_i` carry hold
buffers for the 80 ps minimum input delay against the macros' clock insertion
delay. Its detailed routing rose from 8.3 GB at 10% to 16.2 GB at 20% of the
first pass and was stopped, because the machine could not hold it. That was the
second attempt of this design, so the copier is listed as a miss.

The selection failed hold by 10 ps at 78ba76a on a bare wire from
`out_ctl_i[130]` to `grp_o[173]`, which the flow's hold repair left without a
buffer. It passes since the feedthroughs are buffered. The read channel failed
its first attempt in the clock tree stage on hold buffers in a macro channel
without rows, and passes with the 10 um halo. The command processor at `Queues
1 Tags 2` (30,816 cells, 8,209 hold buffers) was stopped twice by the operating
system in detailed routing, at 11.3 GB, while other jobs ran. Its blocks are
laid out instead. Their dies are sized for their ports in `syn/config.mk`,
because the dispatch block's 3,274 port bits did not fit the pin places of a
die at 30% utilization.

The detailed routing of the dispatch block, the reduced table and the header
parse was started again from their global routes, because the first start of
each was stopped with the session that ran it.

## Known issues

This is the one list of failing tests, missed or unmeasured targets and
features or checks not yet complete. `make test` reports a failing test listed
here as KNOWN and does not fail on it.

| Item | Kind | Status and reason |
|---|---|---|
| Timing at 3 ns | met in synthesis, after layout only for the blocks of the release table | The whole-engine run of the release candidate 7dde25e has +362.2 ps at WC after buffering, with no failing path, and +1.6 ps of hold before clock tree synthesis. These are synthesis figures with ideal clocks |
| Area | design | Storage that stays in flops, each with its reason at the array: the match finder's 16,384 row-valid flags (about 124,000 cells with their clear, because a job start clears them in one cycle), the literal/length sorter of the tree builder (104,702 cells, every insert compares with all cells), the write engine's W FIFOs and the read engine's output FIFOs (about 34,000 and 38,000 cells), the encoder's length and distance code tables and the decoder's sort and length arrays. The W FIFOs stay in flops under the RAM rule (1,382.4 um2 for the six RAM beats in flops against 3,797.2 um2 for seven `fakeregfile_32x46` with the floorplan's halo), and the four-entry output FIFOs would keep all but two entries in flops |
| Layout (`make pnr`) | check not complete, release not made | Under the release flow (clock insertion delay at the ports, RAM rule with the floorplan's halo), 14 blocks of the release candidate 7dde25e pass (Layout, the release table). The other blocks of every unit are not yet laid out under this flow, among them the four that need the machine alone (the history copier, the decoder's table build, the encoder's pipeline and the match finder's window lanes), and four small blocks carry the default budget because their budget sections are not yet derived from the candidate's engine run. The earlier misses stand: the history copier (-5.5 ps at WC after global routing at 2e994fd, detailed routing stopped at 16.2 GB) and the command processor whole at `Queues 1 Tags 2` (stopped twice for memory). Version 1.0 is not made until every block holds |
| Copier layout (`make pnr PNR_TOP=abz_inf_copy`) | not finished | At 2e994fd, with the output chunk and the history write-back registered and 20% utilization, global routing ends without overflow, and `make pnr-report PNR_STAGE=5_1_grt` gives -5.5 and +832.3 ps of setup and +83.8 and +6.1 ps of hold at WC and BC, with the port budgets of the whole-engine timing. Three endpoints fail, at the read address of the macros, on paths from `tok_i` that carry 34 hold buffers for its 80 ps minimum delay against the macros' clock insertion delay. Detailed routing was stopped at 20% of its first pass with 2,683 violations, because its memory had reached 16.2 GB. The earlier runs failed setup on the path from the history read to `chunk_o` (-809.3 ps at b68e4b7, with congestion in global routing) and on the path from the history read to the write-back (-913.0 ps at 5024645), which are both registered now |
| Gate-level checks (`make gate`) | done at 76618b8 | `smoke` and `verify_errors` passed on the whole `abz_top` netlist of the whole-engine run at 76618b8 (1.10 million cells), built hierarchically in 28 blocks of at most 3.30 GB each, and reset from X passed on it in Icarus (compile 335 s at 11.9 GB, run 94 s, 49 output bits known). The gate-level runs were not repeated on the netlist of the release candidate. The record checker of the command processor is not bound in the engine run (verification document, Gate-level checks) |
| CI on 2 cores | measured at 35d5f4a, machine not idle | `.ci/run` on a clean clone of 35d5f4a with an empty HOME, under `taskset -c 0,1`, with every other process pinned to the other six cores, took 3,473 s (lint 24 s, test 1,144 s, elab 84 s, coverage 4 s, formal 234 s, mutants 1,971 s), 58 tests passed. A whole-engine synthesis, a layout and testbench builds ran on the other cores, so the figure for an idle machine is likely lower; an idle machine was not available. Since then the scatter-gather proofs (about 900 s of CPU) and 11 top-level runs (about 700 s of CPU) were added, and no 2-core run was made. Since then seven `fuzz` seeds were added. On eight cores, beside one layout, `.ci/run` on a clean clone of 2f4c564 with an empty HOME took 1,242 s (lint 14 s, test 497 s, elab 53 s, coverage 4 s, formal 158 s, mutants 508 s), 82 tests passed. No 2-core run was made of the release candidate |
| Formal proofs | bounded | Read engine: burst shape to depth 14, in-flight limit to 22, progress to 24, bursts, ends and data to 10 to 12, with two source clients and buffers under 8 KiB. Command processor: one record per job in its reserved slot and in order to depth 27, with two queues and four-entry rings; a parked record written again after `Q_ERR_CLEAR` is not reached at that depth. Write engine: depths 11 and 14, one client and one extent. SG lists of one to three entries, one client at a time: list reads legal, inside their list and, for the compressor destination walk, never of a later job while an earlier one has extents to hand over, to depth 24; destination extents, job ends and `ErrSgShort` and `ErrSgRead` results to depth 14; source stream bytes to depth 20 and stream ends to depth 19, with the list base fixed to four values; source progress to 24. Within these depths a source stream carries bytes of its first non-empty entry only, and no source stream ends on a short list after carrying bytes. Not proved: the decompressor walkers, the order of the list reads of a source walk (its extents stay inside the engine), that a walk stops requesting list bursts once it has the entry that reaches the length, failed data beats of SG jobs, and the bytes of a stream whose list beat failed, which only the simulation checker compares |
| Mutant waivers | check waived | M30 sits in a simulation-only checker of the write engine |
| Compressor, one 64 KiB job alone | reported | 3.66 to 4.44 B/cycle, because filling and draining the pipeline is not hidden for a single job. The target is met over 32 jobs |
| Decompressor, 4 KiB pieces of level-6 streams | reported | 2.359 B/cycle. Decoding at about 3 bytes a token dominates, and header parse and table build take a larger share of a short stream (verification document, the phases of one 4 KiB piece). The average over every level 6 stream meets the target |
| Verified jobs | reported | A verified job runs at the decompressor's rate. Jobs without verify that follow a verify job in the compressor are slowed too, and a decompress job that arrives while a verify stream is being inflated waits for it (16,960 cycles behind a 64 KiB verified job against 1,810 behind a plain one) |
| Reference model | model limit | It predicts only jobs that complete without error. Error jobs are checked against the specification by the scoreboard |
