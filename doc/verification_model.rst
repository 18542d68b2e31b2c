Compression reference model
===========================

The compression reference model predicts the exact compressed stream of a job from its input
bytes and its framing. It is written in SystemVerilog classes (package ``abz_model_pkg`` in
``dv/model/``) from the rules in the Compression document (sections LZ77 match finder, Huffman
tree builder, and Block encoding and framing), without reference to the RTL. The testbenches
compare the engine's output with it byte for byte. zlib, called through DPI-C, independently
inflates every stream, and a stream checker written in SystemVerilog parses each stream and checks
the invariants that the requirements place on every dynamic code.

Model classes
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Function
   * - ``abz_lz_model``
     - Match finder rules: hashing, bank claims, two-way rows, candidates, candidate lengths,
       greedy selection with the one-step lazy rule, continuation reads and the block cut.
       ``run()`` returns the tokens (``abz_lz_tok_t``) and the block ends of a job
   * - ``abz_tree_model``
     - Tree rules: composite-key sort, two-queue merge, depth count, length limit, lengths by
       rank, run-length coding, code-length code, HCLEN trimming and header bits
   * - ``abz_deflate_model``
     - Whole job: symbol counts per block, exact stored, fixed and dynamic sizes, block type
       choice, stored sub-blocks, framing header and trailer and the packed byte stream
   * - ``abz_stream_checker``
     - Independent parser of raw, zlib and gzip streams that inflates them and checks every code
   * - ``abz_bit_writer``, ``abz_checksum``
     - Bit packing (least significant bit first) and CRC-32 and Adler-32

The match finder model keeps the selection state between groups exactly as the rules name it
(cursor, open match, deferred match) and evaluates each group in the order the rules give:
extension of the open match, resolution of a deferred match, then the walk over the group. Hash
rows carry a job number instead of a valid flag, so a row written by an earlier job never
matches. The tree model builds each tree with stored child indices and counts leaf depths by a
walk from the root, which is the alternative that the tree rules allow, so it does not repeat the
hardware's replay.

``abz_deflate_model`` keeps the tokens, the block ends and a summary of every block of its last job
(``blocks``, with the three sizes, the chosen type and the starting bit position), which you can
print when a comparison fails. Its ``encode()`` takes tokens and block ends from elsewhere, so a
unit testbench can check the back end on tokens that it made itself. ``abz_tree_model::block()``
gives everything that the tree builder writes to a code bank for one histogram: the ``code_t``
entries, the header as 64-bit words, ``hdr_bits``, ``fixed_bits`` and ``dyn_bits``.
``abz_lz_model::to_groups()`` turns tokens into the ``lz_group_t`` transfers that the match finder
sends, and ``abz_lz_model::check_tokens()`` checks any token list against the limits of the match
rules (every byte covered once, match lengths and distances, matches inside their block, at most
three starts per group and 16,384 matches per block). The match count of the block cut is the member
``cut_matches`` (16,373), which a testbench lowers together with the match finder's ``CutMatches``
parameter. Set ``abz_lz_model::trace_fd`` to a file descriptor to get one line per group with the
candidate length and distance of every lane.

Stream checker
--------------

``abz_stream_checker::check()`` parses a stream in the given framing and returns the inflated
bytes. A stream fails on the checks that inflate applies (reserved block type, LEN and NLEN,
over-subscribed or incomplete codes, repeat codes, symbols 286 and 287, distance codes 30 and 31,
distances beyond the output, truncation, header, header CRC and trailer). It also fails on these
invariants:

* every literal/length, distance and code-length code with two or more used symbols has a Kraft
  sum of exactly one,
* a literal/length or distance code with one used symbol gives it length 1,
* the code-length code is complete,
* no code length exceeds 15 bits (7 for the code-length code),
* no distance exceeds ``max_distance`` (16,384 by default, the compressor's window).

The checker also reports the bytes consumed and the number of stored, fixed and dynamic blocks.

zlib bridge
-----------

``dv/dpi/abz_zlib_dpi.c`` and package ``abz_zlib_dpi_pkg`` give the testbenches zlib's deflate
and inflate. Link with ``-LDFLAGS -lz`` and put the C file on the simulator's command line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Result
   * - ``abz_zlib_deflate``
     - Compresses at the given level. Returns the output length, or a negative zlib error code
       (``Z_BUF_ERROR`` when the output does not fit in ``dst_cap``)
   * - ``abz_zlib_inflate``
     - Inflates one stream. Returns the output length and sets ``consumed``, or returns a
       negative zlib error code. A stream that ends early and a destination that is too small
       both return ``Z_BUF_ERROR``, and a zlib stream that asks for a preset dictionary returns
       ``Z_DATA_ERROR``
   * - ``abz_zlib_crc32``, ``abz_zlib_adler32``
     - Checksums of the first ``src_len`` bytes
   * - ``deflate_bytes``, ``inflate_bytes``, ``crc32_bytes``, ``adler32_bytes``
     - The same operations on dynamic arrays, sized to the result

Framing 0 is raw deflate, 1 zlib and 2 gzip. The simulator cannot pass a dynamic array or queue
to a DPI open array, so call the imported functions only with fixed-size arrays. Class code
should use the wrappers, which move the bytes through a buffer on the C side 8 bytes a call and
have no size limit.

Corpus
------

``dv/tests/cases/make_corpus.py`` writes the corpus into the folder that you name and lists every
file in ``manifest.txt`` with its size, its cut (``whole``, ``piece4k`` or ``piece64k``), its
class, its CRC-32 and its raw zlib level 1 size. It uses only Python's standard library. You
build it with::

   python3 dv/tests/cases/make_corpus.py build/corpus

The installed files are listed in ``dv/tests/cases/corpus_files.txt`` with the Debian package
that carries each one, and ``dv/tests/cases/packages.txt`` lists those packages for installation.
The script stops with an error if a file is missing or if a package is not in the install list.
You can also install the packages with::

   apt-get install $(python3 dv/tests/cases/make_corpus.py --list-packages)

Each installed file is taken whole, as its first 4 KiB, as a 4 KiB piece from its middle and,
when it is large enough, as its first 64 KiB. The synthetic files come from fixed seeds
(``dv/tests/cases/synth_data.py``, with its own generator so that the data does not depend on
the Python version):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``syn_empty``, ``syn_one_byte``
     - An empty job and a single byte
   * - ``syn_random_4k``, ``syn_random_64k``, ``syn_random_100k``
     - Random bytes, which fall back to stored blocks, including the split at 65,535 bytes
   * - ``syn_runs_64k``
     - Runs of one byte value, mostly short, some up to 400 bytes
   * - ``syn_skewed_32k``
     - A Zipf-like byte distribution in which no 3-byte sequence repeats, so the block holds
       literals only and no distance code
   * - ``syn_short_match_64k``
     - Words of 3 to 6 bytes drawn from 1,500 random words, which give many short matches
   * - ``syn_length_sweep_64k``
     - Copies of every length from 3 to 258 at distances that reach every distance code of the
       16 KiB window
   * - ``syn_dense_matches_128k``
     - 3-byte words from a 16-word dictionary, which give many matches per block
   * - ``syn_token_cut_128k``
     - 4-byte words chosen with the hash rule so that almost every word is a 4-byte match and no
       bank is lost. Its blocks reach 16,373 matches and are cut on the match count before
       64 KiB
   * - ``syn_fibonacci``
     - 22 byte values with Fibonacci counts and the rest once each, which forces the length
       limiter
   * - ``syn_period7_16k``
     - A 7-byte pattern repeated, which uses one distance
   * - ``syn_repeat_64k_128k``
     - 64 KiB of random bytes written twice, a repeat at exactly 65,536 bytes that the 16-bit
       row positions alias to distance 0

The corpus is about 2 MiB. Nothing generated is kept in the repository.

Model testbench
---------------

``dv/unit/model/tb_model.sv`` checks the zlib bridge (round trips in all three framings, a
truncated stream and a destination one byte short must fail), the empty-job streams given in the
framing rules, the tree rule on hand-made counts (a leaf and a merged node of equal weight,
Fibonacci counts over 30 symbols, one used symbol) and the match rule on a run of 32 equal bytes.
It corrupts 400 zlib streams of all levels and framings with bit flips and cuts, and the stream
checker must give the same verdict as zlib on each. A 5 MiB round trip checks that the wrappers
have no size limit.

It then compresses 60 random jobs of 0 to 24,000 bytes, built from noise, runs and copies, and
every corpus file, in raw, zlib and gzip framing in turn. Each stream is inflated with zlib and
compared with the input, and it must pass the stream checker and the token check. Each corpus
file is also compressed with zlib level 1 in the same framing. The test ends with the size ratio
of the model against zlib level 1 and fails if the ratio over the whole files exceeds 1.10. It
also counts the events of the match rules (lost positions, shared rows, candidates from way 1,
row entries exactly 64 KiB old, continuation reads, extension and each way an open match closes,
deferred matches taken, full or replaced, lazy steps and both kinds of block cut) and of the
block rules (stored blocks with and without the split at 65,535 bytes, empty and non-empty fixed
blocks, dynamic blocks with no distance code and with one, and blocks that start inside a byte),
and it fails if one of them never occurs. Pass
the corpus folder with ``+corpus=<folder>``. A missing or unreadable corpus fails the test. The
build takes about 20 seconds and the run about 5.

Results
-------

Measured with the match rules, tree rules and block rules as they stand:

.. list-table::
   :header-rows: 1
   :widths: 20 10 15 15 15 15

   * - Cut
     - Files
     - Source bytes
     - Model bytes
     - zlib level 1 bytes
     - Ratio
   * - Whole files
     - 27
     - 1,632,989
     - 879,823
     - 850,576
     - 1.034
   * - 64 KiB pieces
     - 5
     - 327,680
     - 168,197
     - 160,662
     - 1.047
   * - 4 KiB pieces
     - 24
     - 98,304
     - 43,886
     - 43,045
     - 1.020

By class, the whole files give 0.997 for text, 1.011 for source, 1.058 for binaries and 1.027
for synthetic data. The requirement is at most 1.10 over the corpus. Every model stream inflated
with zlib to its input and passed the checker and the token check. The largest block holds 16,379
matches. With seed 1, 18 codes needed the length limit, and of the 400 corrupted zlib streams
zlib rejected 310 and the stream checker gave the same verdict on all 400. The runs with seeds 1
to 4 passed.

Limits
------

The model predicts the stream of a job that completes without error. A double-bit error in a hash
row may change the output, as the match rules allow, so a test that injects one compares only the
inflated bytes. Matches of 3 bytes are rare in every corpus file, because a candidate is found
through a hash of 4 bytes.
