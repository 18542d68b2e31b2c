Verification
============

The engine is verified in Verilator by a class-based SystemVerilog testbench at
the top level and by unit testbenches for the hardest units (match finder, tree
builder, decompressor, read engine). Expected values come from a transaction-level reference
model written from the specification and from zlib, called through DPI-C,
never from the design. ``make test`` runs every unit testbench and every test
in ``dv/tb/tests.list`` and prints a closing count.

Compression reference model
---------------------------

The compression reference model predicts the exact compressed stream of a job from its input
bytes and its framing. It is written in SystemVerilog classes (package ``abz_model_pkg`` in
``dv/model/``) from the rules in the Compression document (sections LZ77 match finder, Huffman
tree builder, and Block encoding and framing), without reference to the RTL. The testbenches
compare the engine's output with it byte for byte. zlib, called through DPI-C, independently
inflates every stream, and a stream checker written in SystemVerilog parses each stream and checks
the invariants that the requirements place on every dynamic code.

Model classes
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Function
   * - ``abz_lz_model``
     - Match finder rules: hashing, bank claims, two-way rows, candidates, candidate lengths,
       greedy selection with the one-step lazy rule, continuation reads and the block cut, and
       the links and chain walks of the deep match mode. ``run()`` returns the tokens
       (``abz_lz_tok_t``) and the block ends of a job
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

A job can carry a preset dictionary. ``abz_deflate_model.compress()``, ``encode()``,
``abz_lz_model::run()`` and ``abz_lz_model::check_tokens()`` take it as a last argument
(``dict``, empty by default), so a call without it behaves as before. The match finder model
places the dictionary ahead of the data as groups with negative indices, hashes its positions like
those of the data, and lets a match reach back into it as far as the 16,384-byte window allows.
The token check then accepts a distance over the bytes covered plus the dictionary. In zlib
framing the header becomes ``68 24`` followed by DICTID, which the model keeps in
``dict_adler32``. A dictionary of more than 16,384 bytes, or one given with gzip framing, is a
``DESC_FIELD`` job, and the model raises ``$error`` on it but still writes a stream. The trace
writes each dictionary group as ``G <negative group> dictionary`` without lane values.

Deep match mode
~~~~~~~~~~~~~~~

``abz_lz_model::run()`` and ``abz_deflate_model.compress()`` take the job's ``effort`` as their
last argument, and ``compress_stream()`` takes it after the seeds. The default of 0 runs the fast
rules and gives the same tokens and streams as before the deep mode was added. An effort of 1 to 4
runs the deep mode with a chain depth of 4, 8, 16 or 32. For each group, dictionary groups
included, the model works in this order:

1. It hashes the positions that the fast rules hash and serves every one of them.
2. It gives each hashed position its link, to the highest lower position of the group on the
   same row or else to way 0 of the row as the earlier groups left it. A value of 0 or over
   16,368 is stored as none.
3. It walks the chain of every data position except lane 0 of a group with a continuation read,
   with the rows as the earlier groups left them.
4. It inserts the highest position of every row that the group uses.

The links are kept for every position of the job, as the window keeps them beside the bytes.
Distances and links are taken from 16-bit positions, so a job over 64 KiB aliases as the
hardware does. The walk tests way 0's tag at the first step only, ends on a distance of 0, over
16,368 or before the job's first byte, keeps the longest length and, on a tie, the nearer
candidate. Way 1 is never read. ``walk_steps`` gives the sum over the job's data groups of the
longest walk of each group, which is the number of walk steps that the rate rule charges when
no walk is skipped.

The zlib header takes FLEVEL from the effort (3 for efforts 3 and 4) and FCHECK is computed
again, and the gzip header takes XFL (4 at effort 0, 2 at effort 4, 0 otherwise). An effort over
4 is a ``DESC_FIELD`` job, and the model raises ``$error`` on it and runs it as effort 4. The deep
rule events are counted in ``events`` under names that begin with ``deep``.

Stream checker
~~~~~~~~~~~~~~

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
For the last stream it keeps the bit position of every structure it parsed (``marks``: framing
header end, block header, stored LEN, stored data, dynamic header, dynamic codes, block end,
trailer and stream end), the number of matches at each distance (``distance_count()``) and, for
every code it checked, the used symbols, the longest length and the Kraft sum in units of 2^-15
(``code_notes``).

``check(stream, framing, out, dict)`` also takes a preset dictionary. It is in force for a raw
stream, and for a zlib stream only when FDICT is set, in which case DICTID must equal the
dictionary's Adler-32. A zlib stream with FDICT and no dictionary fails on its header. While the
dictionary is in force, a distance may reach back over the bytes produced plus the dictionary,
and ``max_distance`` still applies. The dictionary is not part of the returned bytes.

Streams across jobs
~~~~~~~~~~~~~~~~~~~

The model predicts every job of a stream from the job's own inputs and the context it loads,
so a test can predict a job from a context that it planted as easily as from the previous job.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Function
   * - ``abz_ctx``
     - A context: the state block as ``ctx_state_t`` and the history bytes. ``seal()`` fills
       ``hist_len``, ``hist_adler32`` and the block CRC. ``to_area()`` and ``from_area()``
       convert to and from the 32,832 bytes of a buffer. ``load_check()`` applies the state
       block checks of a cont job, and ``diff()`` names the first field or history byte that
       differs from another context
   * - ``abz_stream_job``
     - One job: its descriptor fields (cont, more, ``stream_seq``, ``effort``, source, the first
       job's dictionary, ``dst_len``, the context it loads) and what the engine must give (error code,
       output, record counts and running checksums, the history in force, the context it saves)
   * - ``abz_stream_model``
     - The running state of one stream. ``next()`` predicts the next job and advances when the
       job succeeds, so a failed job can be given again. ``predict()`` predicts a job from any
       context without advancing. Both give a compress job the member ``effort``, which a
       test can change between jobs

A cont job whose state block fails a check is predicted as CTX without entering a datapath, and
one whose history does not give ``hist_adler32`` as CTX in the datapath. The model also predicts
DESC_FIELD for the descriptor rules it can see: a dictionary on a cont job, on a gzip job or
over the limit of the direction. The address rules are left to the test.

A compress job comes from ``abz_deflate_model.compress_stream()``. A cont job is primed with the
history exactly as a dictionary and writes no header. A more job clears BFINAL on its last block
and follows it with an empty stored block (three zero bits, the fill bits and ``00 00 FF FF``),
with no trailer. The job without more sets BFINAL and writes the trailer over the whole stream
from the seeds: the running Adler-32 for zlib, and the running CRC-32 and the total length
modulo 2\ :sup:`32` for gzip. An empty more job gives an empty fixed block with BFINAL clear and
then the empty stored block (``02 00 00 00 FF FF`` in raw framing). The saved history is the last
``hist_len'`` bytes of the history and the source, where ``hist_len'`` is the lesser of
``hist_len + src_len`` and ``min(16384, 16376 + k)``, and ``k`` is the byte count of the job's
last group (0 for an empty job, 8 for a full group).

zlib is the reference for a decompress job. The first job of a stream is inflated by
``abz_zlib_pieces`` in its framing and with its dictionary, and a cont job by
``inflate_from_context`` with its history and leftover bits. The model then checks the trailer of a
cont job that meets BFINAL against the running checksums (CHECKSUM, and ISIZE against the total
length for gzip). Both calls stop after every block and after the framing header with ``Z_BLOCK``,
and each stop gives the bit position of a block end (bit 7 and the low three bits of ``data_type``).
A more job succeeds when its input ends at most 7 bits after the last block end, even if those bits
already hold the header of the next block. Those bits are the leftover bits, taken from the top of
the job's last byte. A more job that meets BFINAL saves a context marked ended, with no leftover
bits. Any other end of the input is TRUNCATED, and data that zlib rejects is predicted as an error
without a named code. The saved history is the last ``min(32768, in_force + bytes_produced)`` bytes
of the history in force and the output. The history in force is the loaded history of a cont job,
and the dictionary of a first job only in raw framing or when a zlib header sets FDICT.

A more job with empty input completes at once. A cont job then keeps the leftover bits it loaded,
and a raw first job saves none. A zlib or gzip first job with empty input is TRUNCATED.

zlib bridge
~~~~~~~~~~~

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
   * - ``abz_zlib_dict_clear``, ``abz_zlib_dict_put8``
     - Clear the staged preset dictionary, or append up to 8 bytes of a word to it
   * - ``abz_zlib_stage_deflate_dict``, ``abz_zlib_stage_inflate_dict``
     - Deflate or inflate the staged input with the staged dictionary, through
       ``deflateSetDictionary`` and ``inflateSetDictionary``
   * - ``deflate_bytes_dict``, ``inflate_bytes_dict``
     - The same on dynamic arrays, with the dictionary as an argument. An empty
       dictionary calls ``deflate_bytes`` or ``inflate_bytes``
   * - ``deflate_sync``
     - Deflates behind an optional dictionary with ``Z_SYNC_FLUSH`` after each given input
       offset and ``Z_FINISH`` at the end, and returns the output offset just after each flush
   * - ``abz_zlib_pieces``
     - One ``z_stream`` in a framing, with an optional preset dictionary, fed piece by piece
       with ``feed()``. Up to 16 can be open at once, and ``close()`` frees one
   * - ``inflate_from_context``
     - Raw inflate that starts just after a block end, with the given history as its window and
       0 to 7 leftover bits ahead of the first byte (``inflatePrime``). It stops at the end of the
       final block and leaves the trailer to the caller

Framing 0 is raw deflate, 1 zlib and 2 gzip. The simulator cannot pass a dynamic array or queue
to a DPI open array, so call the imported functions only with fixed-size arrays. Class code
should use the wrappers, which move the bytes through a buffer on the C side 8 bytes a call and
have no size limit.

The deflate side sets the dictionary before the first call, and zlib refuses one with gzip
framing (``ZlibStreamError``). The inflate side sets it before the first call for a raw stream,
and for a zlib stream when inflate stops at DICTID. It returns ``ZlibNeedDict`` (2) when a zlib
stream sets FDICT and no dictionary is staged, and ``ZlibDataError`` when the dictionary does not
match DICTID. Only callers of the C function see ``ZlibNeedDict``, because ``inflate_bytes_dict``
with an empty dictionary is ``inflate_bytes``, which gives ``ZlibDataError`` for such a stream.
``consumed`` is counted from the input pointer, because zlib's ``total_in`` leaves out the 6
header bytes when inflate returns for a dictionary.

Corpus
~~~~~~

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
~~~~~~~~~~~~~~~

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

Jobs with preset dictionaries run after the corpus, so the rule events above are counted on jobs
without one. The testbench first checks the dictionary calls of the zlib bridge. The directed
cases then run in raw and zlib framing:

* dictionaries of 1 to 9, 13, 16,383 and 16,384 bytes, each with 4 KiB of noise and with 3,000
  bytes that start with the dictionary's tail and copy pieces of it,
* an empty source with each of those dictionaries, whose stream must be exactly ``03 00`` (raw)
  or ``68 24``, DICTID and ``03 00 00 00 00 01`` (zlib),
* data that repeats the dictionary at distance 16,384, where all but at most 64 bytes must be
  covered by matches at that distance, and at 16,385, where no match may occur.

40 random jobs follow, with dictionaries of 1 to 16,384 bytes and 0 to 140,000 bytes of data
whose copies may start in the dictionary, so some jobs cross the 64 KiB block cut. Every
dictionary job is checked for its zlib header and DICTID, the token limits with distances into
the dictionary, zlib inflation with the same dictionary and the stream checker with it. Its
count of hashed positions must be D + n - 3 for a dictionary of D bytes and n bytes of data
(0 when that is not positive), which shows that no pad lane is hashed. 300 raw and zlib streams
made with dictionaries of 1 to 32,768 bytes are damaged by bit flips and cuts, and the stream
checker must give zlib's verdict on each.

The dictionary ratio is measured on every whole corpus file of at least 20,480 bytes. Each full
4 KiB piece from offset 16,384 on is compressed with the 16,384 bytes before it as its
dictionary, by the model and by zlib level 1 (``deflate_bytes_dict``), in raw and zlib framing in
turn. Nothing is sampled. The ``piece4k`` and ``piece64k`` files are left out, because they
repeat bytes of the whole files. The test fails if the model's total over zlib's exceeds 1.10.

The deep cases run after the streams, so every line before them stays as it was. Each deep job
is compressed at its effort and must pass the token check with its dictionary, a distance limit
of 16,368 in the token check and in the stream checker, zlib inflation and a check of its header
against the framing table. It must hash D + n - 3 positions and lose none. The tokens are also
checked against the chain rule restated over lists: every hashed position is appended to the list
of its row, and the chain of a position is the list from the newest position of an earlier group
on. Each match must have the length and distance of the best of the first ``N`` entries of that
list, each literal must have a best length under 3 or under that of a match right behind it, and
a match taken at the cursor must not be shorter than the one at the next position. This
restatement does not use ways or links, and it skips the few positions whose list has a gap over
64 KiB that the 16-bit positions turn into a usable distance. The cases are:

* empty jobs at every effort in each framing, with and without a dictionary, which must give
  exactly the header of the framing table, ``03 00`` and the trailer,
* 16 random jobs at each effort of up to 24,000 bytes of noise, runs, alternating pairs,
  records with a common 6-byte prefix and copies, a third of them behind dictionaries of up to
  16,384 bytes,
* dictionaries of 1 to 9, 13, 16,383 and 16,384 bytes at each effort, with data that copies them,
* repeats at every distance from 16,360 to 16,384 at each effort, which must be matched to all
  but 64 bytes up to 16,368 and never beyond, and the same from a full dictionary,
* groups whose lanes share a row (runs and groups made of two words of one row) or a bank with
  different rows (alternating pairs), with at least 1,000 links within a group and 1,000 bank
  conflicts in each job,
* jobs of 65,537 to 204,800 bytes, a third behind 16 KiB dictionaries, with copies across the
  65,536 boundary from 5,000, 16,368, 16,369, 65,536, 65,636 and 81,904 bytes back and 4 KiB of
  noise repeated exactly 64 KiB later,
* two-job streams in each framing, whose second job is primed with the first one's history, and
  which zlib must inflate whole.

Every deep rule event must occur: links within a group, from way 0, over 16,368 and 64 KiB old,
bank conflicts, lane 0 taken by a continuation, a way 0 tag that differs, a longer candidate
further back, a tie kept at the nearer candidate, and each way a walk ends (no start, distance,
full compare, no link, depth). Five bugs were planted in copies of the model and run
against the deep cases. A tie taken at the farther candidate, a walk one step too deep, links
within a group left out and a distance limit of 16,376 each failed 300 to 420 checks. Skipping
the tag test at the first step was caught only by the missing tag event, because a way 0 with a
different tag holds a different word and rarely shares three bytes with the position.

The deep figures are taken on the whole corpus files in zlib framing. Each file is compressed at
every effort and by zlib at windowBits 14 (the 16 KiB window) at levels 1, 6 and 9, through a
DPI file of the testbench (``dv/unit/model/tb_model_zlib.c``) that also inflates each zlib
stream again. The test fails if effort 4 exceeds 1.05 times zlib level 6, or if effort 1 is not
smaller than effort 0.

Results
~~~~~~~

``make test-model`` at the release candidate gives:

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
     - 878,685
     - 850,576
     - 1.033
   * - 64 KiB pieces
     - 5
     - 327,680
     - 168,200
     - 160,662
     - 1.047
   * - 4 KiB pieces
     - 24
     - 98,304
     - 43,886
     - 43,045
     - 1.020

By class, the whole files give 0.997 for text, 1.011 for source, 1.058 for binaries and 1.025
for synthetic data. The requirement is at most 1.10 over the corpus. Every model stream inflated
with zlib to its input and passed the checker and the token check. The largest block holds 16,379
matches. With seed 1, 18 codes needed the length limit, and of the 400 corrupted zlib streams
zlib rejected 310 and the stream checker gave the same verdict on all 400. The runs with seeds 1
to 4 passed.

With dictionaries, ``make test-model`` gives the same figures at 8925400, b05a9e2 and 0f70912:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Check
     - Result
     - Target
   * - Model against zlib level 1, 301 pieces of 4 KiB with 16 KiB dictionaries
     - 1.0319 (687,108 against 665,854 bytes)
     - At most 1.10
   * - zlib inflation of every model stream with its dictionary
     - 301 pieces, 76 directed and 40 random jobs
     - Every stream
   * - Checker verdicts against zlib, damaged streams with dictionaries
     - 0 of 300 differ (175 rejected by zlib)
     - None differ

The weakest files are ``syn_runs_64k`` (1.426) and ``syn_short_match_64k`` (1.209). The run log
of the jobs and corpus without dictionaries is the same line for line as at 935b742, apart
from the lines that the dictionary cases add. The whole run takes about 28 s.

Streams run last, so every line before them stays as it was. The testbench first checks the
zlib bridge on streams with sync flushes. Each of them must inflate whole, and piece by piece
at its flushes, where every piece but the last must end on a block boundary with no leftover
bits. It then compresses 30,000 bytes with the block cut lowered to 40 matches and cuts the
stream after every block end that falls inside a byte. Each piece must report the leftover bits
of its last byte, and a restart from the history and those bits with ``inflate_from_context``
must give the rest of the file. The state block checks must reject a context with any one of
11 fields spoilt, and a compress context with leftover bits. Empty more jobs must give exactly
the bytes given above in each framing.

The decompress model is then checked on the same cuts, job by job, and on streams made by zlib
in each framing. A more job that ends inside the empty stored block of a flush, and a job without
more that ends at a flush, must be TRUNCATED. A destination one byte short must give
DST_OVERFLOW. A spoilt trailer must give CHECKSUM or, for a gzip length, ISIZE. A wrong
``stream_seq`` must give CTX without entering the datapath, and a spoilt history CTX in the
datapath. A more job that meets BFINAL must save an ended context that the next job rejects, and
an empty cont more job must keep its leftover bits. A zlib first job with a dictionary and FDICT
clear must save only its own output, so that a later distance into the dictionary is rejected as
zlib rejects it.

30 random compress streams of 1 to 7 jobs follow, in the three framings and half of them with a
dictionary. Nine of them fill the window in their first job, and their second job leaves each
value of ``k`` from 0 to 8. For every job the testbench checks the token limits with the history
as the dictionary, a saved history equal to the tail of the stream so far, the ``seq``, total
length and CRC of the state block, and the empty stored block at the end of a more job. Each
job's output also goes through the decompress model as a stream job of its own, which must give
back the source and the same running checksums. zlib must then inflate the whole stream.

The acceptance figure is taken on the whole corpus files. Each file is compressed as one stream
of 4 KiB jobs, in raw, zlib and gzip framing in turn, and zlib level 1 compresses the same file
with ``Z_SYNC_FLUSH`` at the same points. zlib must inflate every model stream whole, and the test
fails if the model's total over zlib's exceeds 1.10. Each file is then compressed by zlib level 6
with sync flushes every 4 KiB and every 64 KiB, split at the flushes, and run through the
decompress model, which must give back the file.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Check
     - Result
     - Target
   * - Model against zlib level 1 with sync flushes, 27 files as streams of 4 KiB jobs
     - 1.0298 (883,726 against 858,172 bytes)
     - At most 1.10
   * - Worst file
     - ``syn_runs_64k`` at 1.496
     - Reported
   * - Model streams inflated whole by zlib
     - 27 corpus files, 30 random streams
     - Every stream
   * - zlib level 6 streams through the decompress model
     - 27 files in 407 jobs (4 KiB), 37 jobs (64 KiB)
     - Every file
   * - Block ends inside a byte, followed through the leftover bits
     - 25 of 32 cuts
     - At least one

The next weakest file is ``syn_short_match_64k`` at 1.221. Both are also the weakest with
dictionaries.

The deep mode over the 27 whole corpus files (1,632,989 bytes) gives, with ``make test-model``
at 13cf57c and seed 1:

.. list-table::
   :header-rows: 1
   :widths: 14 14 12 12 12 12 24

   * - Effort
     - Model bytes
     - Against zlib level 1
     - Against zlib level 6
     - Against zlib level 9
     - Walk steps per group
     - Worst file against zlib level 6
   * - 0
     - 878,673
     - 1.0283
     - 1.0696
     - 1.0784
     - none
     - ``syn_runs_64k`` at 1.971
   * - 1
     - 841,273
     - 0.9845
     - 1.0241
     - 1.0325
     - 3.09
     - ``syn_runs_64k`` at 1.582
   * - 2
     - 838,703
     - 0.9815
     - 1.0210
     - 1.0293
     - 5.03
     - ``syn_runs_64k`` at 1.525
   * - 3
     - 836,580
     - 0.9790
     - 1.0184
     - 1.0267
     - 8.19
     - ``syn_runs_64k`` at 1.510
   * - 4
     - 835,604
     - 0.9779
     - 1.0172
     - 1.0255
     - 12.88
     - ``syn_runs_64k`` at 1.510

zlib at windowBits 14 gives 854,504, 821,477 and 814,821 bytes at levels 1, 6 and 9. Both
targets are met: effort 4 is 1.0172 times zlib level 6 (at most 1.05), and effort 1 is 0.9574
times effort 0. After ``syn_runs_64k``, the weakest files at effort 4 are
``syn_length_sweep_64k`` (1.059) and ``source_debconf_ConfModule_pm`` (1.055). The walk steps are
the model's ``walk_steps`` over the data groups of the files. The deep cases checked 2,758,845
tokens against the restated chain rule and skipped 13,763 for aliasing. The deep cases and the
corpus figures add about 52 s of CPU time, and the whole run took 68 s of CPU time.

Limits
~~~~~~

The model predicts the stream of a job that completes without error. A double-bit error in a hash
row may change the output, as the match rules allow, so a test that injects one compares only the
inflated bytes. The same holds for a double-bit error in a link or in a window word that a walk
compares in a deep job. Matches of 3 bytes are rare in every corpus file, because a candidate is found
through a hash of 4 bytes.

Top-level testbench
-------------------

The top-level testbench drives ``abz_top`` through its two ports only, the
AXI4-Lite register port and the 256-bit AXI4 manager port, in the way host
software and host memory would. It is written from the interface
specification and does not look inside the engine. Expected values come from
zlib, called through DPI-C, and from the compression reference model, never
from the design.

Structure
~~~~~~~~~

The testbench is a set of plain SystemVerilog classes in one package
(``abz_tb_pkg``), run in Verilator. ``tb_top`` holds the clock, the reset, the
engine and three interface bundles, and hands them to the environment.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Role
   * - ``tb_top``
     - 333 MHz clock (3 ns), ``rst_ni``, ``abz_top``, a cycle counter, the
       reset output checks and the cycle watchdog. Reads ``+TEST`` and ``+SEED``
   * - ``abz_env``
     - Builds the components from the seed, asserts and releases reset, and
       performs the first access after each reset and the quiesce sequence
   * - ``abz_mem_model``
     - Host memory and the AXI4 subordinate side of the manager port
   * - ``abz_axil_agent``
     - Register reads and writes on the AXI4-Lite port. One read and one
       write can be in progress at the same time
   * - ``abz_host``
     - Host software: rings, descriptors, SG lists, doorbells, record
       collection by polling or on interrupts
   * - ``abz_scoreboard``
     - Checks every completion record and the output behind it
   * - ``abz_test`` and its subclasses
     - One class per test, selected by ``+TEST``

Every random choice comes from a generator seeded by ``+SEED``, so a run is
repeated exactly by its test name and seed. Verilator's own random initial
state is set by ``+verilator+rand+reset+2``, and every assertion in the design
and the testbench is enabled.

Clock, reset and watchdog
^^^^^^^^^^^^^^^^^^^^^^^^^

``rst_ni`` is asserted at a random point inside a clock period, held for a few
cycles and released at another random point, never on a clock edge. At time
zero it is driven high and then low within the first clock period, because
flops that start from a random value are reset by that falling edge and not
otherwise until the first clock edge. While
``rst_ni`` is low, and until the second rising edge at which it is sampled
high, ``tb_top`` checks at every falling edge that no AXI valid or ready output
and no interrupt is high. In the first cycle after reset the register port's
ready outputs must still be low. The check skips a falling edge at time zero,
which the clock gives when its random initial value is 1, because ``rst_ni``
has not been asserted then.

The assertion macros in ``rtl/include/abz_assert.svh`` hold every check of a
module off until that module has seen its first reset, because its registers
hold random values before then. A module that uses them places
``ABZ_ASSERT_RESET_SEEN`` once after the include. The flag it declares is set
when ``rst_ni`` falls or is low at a rising clock edge. ``ABZ_ASSERT_ALWAYS``
checks during reset too, but also only after the first one. Synthesis, ``make
elab`` and the formal flow read the RTL with ``SYNTHESIS`` defined, where every
macro expands to nothing. The unit test ``prim`` runs two FIFO pairs with RAM
depths of 33 and 98 whose reset is held high from time zero for 40 cycles, so
a check that fires on the random state before the first reset fails the test.

The watchdog fails a test that runs past ``+MAX_CYCLES`` clock cycles
(3,000,000 by default). The host also fails a test when no completion record
arrives for 400,000 cycles while jobs are outstanding, and lists the jobs it
still waits for.

Memory model
^^^^^^^^^^^^

Host memory is sparse, stored in 32-byte lines. Memory that was never written
reads as a pattern of its address.

Each AR or AW request is answered after a fixed latency, 150 cycles by default,
with any number of requests in flight. Every channel has its own probability
of ready or valid in a cycle, so AR, AW and W see random ready backpressure and
R and B see random gaps. R beats of different IDs are interleaved when
interleaving is on, and beats of one ID always return in request order.

The model checks every rule of the AXI4 manager port section of the interface
specification that it can see:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Fails when
   * - Burst shape
     - ``AxSIZE`` is not 5, ``AxBURST`` is not INCR, ``AxADDR`` is not a multiple
       of 32, more than 4 beats, or a burst leaves its 128-byte block or its
       4 KiB page
   * - IDs
     - An ID outside ``rd_id_e`` or ``wr_id_e``
   * - Write data
     - A W beat before its AW handshake, or ``WLAST`` not on exactly the last beat
   * - Reads in flight
     - More than 16 read bursts outstanding
   * - Ready rules
     - ``RREADY`` or ``BREADY`` low while a beat or response is offered, once the
       engine has been out of reset for 8 cycles
   * - Handshakes
     - Valid dropped or payload changed before ready, or X on a valid channel
       (concurrent assertions in the bundle)
   * - Reads
     - A read beat that holds no byte of an SQ ring, a source buffer, an SG
       list or a dictionary
   * - Dictionary reads
     - A dictionary beat read with an ID that no job of that buffer uses, more
       than 8 dictionary client bursts in flight, or a burst of the dictionary
       client into another dictionary before the current one has been read to
       its end (a dictionary with a failed beat may stop early)
   * - Writes
     - A strobed byte outside every buffer the test allows, or inside a buffer
       of another write client (compressor output in a decompress destination
       or in a CQ, for example), or inside a guard region. This ends the test at once
   * - Context saves
     - A history burst whose AW comes after the state block's, a state block AW while
       a history burst of the same context waits for its B response, or a record AW
       to the job's CQ while the state block waits for its B response

A test allows the destination bytes of each job it submits, up to the
descriptor's ``dst_len`` (for an SG destination, the entries up to that
length), and the CQ ring of each queue. A job's destination is allowed from
submission until its record has been read.

The context buffer of a more job is a second destination for the same time
(``allow_ctx()``). Its state block accepts only the record client (ID 2), and
its history area only the context client of the job's direction (ID 3 for the
compressor, 4 for the decompressor). Two jobs can name one buffer while both
are allowed, because software uses two buffers in turn. A context burst
therefore belongs to the oldest job naming the buffer whose record has not yet
been written to its queue's CQ, which is the job in flight, since a stream job
runs alone in its queue. A context write after that record ends the test. The
model counts the state block and history bytes of each save and keeps the
lowest history address written. A cont job may read the state block and,
through its direction's dictionary client, the history area of the buffer it
loads. ``guard()`` names memory that no client may write, such as the bytes on
both sides of a context buffer.

A test can inject SLVERR or DECERR on the first read beat, or on the response
of the first write burst, that touches a chosen address range. A write beat
that draws the injected error is not stored, so a failed record write leaves
its CQ slot unchanged. The model can be reset together with the engine,
which drops every request in flight, or left running while the engine is reset
alone.

A test can also hold back every read beat of an address range (``hold_lo`` to
``hold_hi``). Beats of other IDs keep flowing, and ``hold_reached()`` tells the
test when the engine waits for a held beat. ``deep_errors`` uses it to arm an
injection at a known byte of a job's source.

Host driver
^^^^^^^^^^^

The host brings up each queue as the interface specification describes:
rings at addresses above 4 GiB, a zeroed CQ, the ring registers, weight and
coalescing settings, then ``Q_CTRL.ENABLE`` and finally ``CTRL.ENABLE``. It
writes descriptors into consecutive SQ slots and rings ``Q_SQ_TAIL``, keeping
at most SQ size minus one jobs pending.

Buffers are plain or SG lists. An SG list of a test has the number of entries
the test asks for, with random lengths, some entries of length 0, pieces and the
list itself at random byte offsets, and sometimes unused entries after the one
that reaches the length.

Each queue has a collector. A polling queue reads its next CQ slot every few
cycles and takes every record whose phase bit matches the expected phase. A
queue with interrupts enabled waits for its ``irq_o`` bit, clears
``Q_INT_STATUS.CQ`` and then reads the ring. Either way the collector matches
each record to the oldest pending job of the queue, because records of a queue
are written in dispatch order, and writes ``Q_CQ_HEAD`` after each batch.

Streams
^^^^^^^

A stream is driven by ``abz_stream``, which plays the part of software. It
owns two context buffers, each 64-byte aligned with 256 bytes of memory on
either side that no client may read or write, and filled with noise so that a
buffer that was never saved fails every state block check. The first job of a
stream has ``more`` alone and saves into the first buffer. Each later job loads
the buffer that the last good job saved and saves into the other one, with
``stream_seq`` set to the number of good jobs before it. A job that fails
leaves the plan where it was, so the next job given is the failed one again.
You can submit every job of a stream at once, because the engine dispatches a
stream job only when its queue has nothing in flight.

When a job is submitted, the scoreboard's ``allow_stream`` opens the context of
a more job in the memory model as a second destination, and the buffer of a
cont job as a readable state block and history.

The expected result of every stream job comes from ``abz_stream_model`` in the
reference model, which keeps the stream's context and predicts each job's
record, output and saved context. A test that damages a context or points a
job at the wrong buffer asks for the prediction from the bytes that the buffer
holds at submission (``add_from_memory``). After a reset, ``rollback`` returns
a stream to its last job with a record, and the test submits the rest again.
Take the records that are already in the CQ before you roll back, because a
job behind the last record you saw may already have written the other buffer.

Scoreboard
^^^^^^^^^^

Every job must get exactly one record. The scoreboard checks ``job_id``,
``opcode``, ``qid``, ``sq_head`` and the reserved fields, then the error code
against the test's expectation: success, one named code, any error, success
or one named code, or zlib's verdict on the stream. A job that expects an
error fails if it succeeds. Success or one named code is used only where the
test's row below allows a job to pass.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Job
     - Checks on success
   * - Compress
     - ``bytes_consumed`` is ``src_len``. The output inflates with zlib back to
       the source, using all ``bytes_produced`` bytes. It passes the stream
       checker of the reference model (Kraft sums and length limits of every
       dynamic code, distances within the window). It equals the reference
       model's ``abz_deflate_model`` stream bit for bit. CRC-32 and Adler-32 are
       those of the source
   * - Decompress
     - The output equals zlib's, ``bytes_consumed`` equals the bytes zlib
       consumed, and the checksums are those of the output

A job with a preset dictionary is checked the same way with that dictionary:
zlib inflates the output or the source through ``inflate_bytes_dict``, and the
model and the stream checker are given it too. A decompress job that fails
with ``DICT_READ`` must have written no output byte, and ``DICT_READ`` on a
job without a dictionary is an error. The ``bytes_consumed`` of a
``DICT_READ`` record is not checked, because the specification does not fix
it. At the end of a test the scoreboard prints how many dictionary jobs it
checked, how many it inflated with zlib and how many it compared with the
model.

A compress job carries its ``effort`` in the descriptor, and the scoreboard asks
the model for the stream at that effort, in streams too. zlib inflates every
deep output like any other. The scoreboard also checks the second byte of a zlib
header and the XFL byte of a gzip header against the effort table of the
compression specification (section Framing), independently of the model. At the
end of a test it prints how many deep jobs it checked, inflated and compared
with the model.

The memory model counts the bytes that each job writes into its destination.
A job that succeeds must have written exactly ``bytes_produced`` bytes, an
overflow exactly ``dst_len`` bytes, and a job that does not run (no-operation
or invalid descriptor) none. For a failed job, ``bytes_produced`` must not
exceed ``dst_len``, an overflow must report exactly ``dst_len``, and an
invalid descriptor or a no-operation job must report zero counts and
checksums.

At the end of every test that injects no ECC or parity error, the test reads
the six ``ECC_COUNT`` registers, and each must read exactly 0.

A job of a stream is checked against the prediction of the stream model, which
the test gives with ``expect_stream()`` before it submits the job. The
expected error code comes from the prediction unless the test sets it later.
On success the record must carry the model's counts and running checksums, the
output must equal the model's byte for byte, and for a more job the context
buffer must hold exactly the predicted state block and history. The save must
have written 64 state block bytes and exactly ``hist_len'`` history bytes,
from ``ctx_out_addr + 32832 - hist_len'`` on. After the last job of a compress
stream whose first job it saw, the scoreboard joins the outputs, and zlib and
the stream checker must take the whole stream. A failed stream job must have
written no state block, unless it failed with DST_WRITE on the response to
that state block write. A job failing CTX must have written no output. A job
whose state block failed its checks must have written nothing at all, and its
record must have zero counts and checksums. A cont job that fails with DICT_READ after an injected
error on a beat of its state block must have written nothing. A stream job
without a prediction fails.

A test that damages streams on purpose counts a disagreement with zlib's
verdict as a miss instead of an error, and prints it. An output that differs
from zlib's while both accept the stream is an error in every test.

The stream driver hands each stream job to the scoreboard with the model's
prediction (``expect_stream``), so the record, the output and the saved context
are checked there, and a ``fuzz`` piece is judged by the verdict that the model
takes from zlib. The driver adds two checks of its own. A job that fails must
leave the state block at ``ctx_out_addr`` as it was, unless the write of that
state block itself drew the error. After every successful
compress more job, the stream so far, closed with an empty final block and the
trailer, must inflate with zlib to the data so far and pass the stream checker
(up to 200,000 bytes of data, because the cost grows with the square of the
length). Once a job of a stream ends otherwise than predicted, the first of
these checks is dropped for the rest of that stream, so that one fault is
reported once. At the end of a test the testbench prints how many streams,
stream jobs and contexts it checked.

When the testbench is built without the reference model (define
``ABZ_TB_NO_MODEL``), each compress job counts as a comparison not run and the
test fails with that reason.

Running a test
~~~~~~~~~~~~~~

The file list ``dv/tb/files.f`` pulls in the engine's own file list and then
names the zlib bridge, the reference model and the testbench. Build and run
from the repository root::

   verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -f dv/tb/files.f --top-module tb_top -Mdir build/tb -LDFLAGS -lz
   build/tb/Vtb_top +verilator+rand+reset+2 +TEST=smoke +SEED=1

The corpus tests need the corpus built first (``make corpus``).

``dv/tb/tests.list`` gives the test name and seed of every run in the
regression, one per line. A run ends with ``TEST PASSED`` or ``TEST FAILED``.

Macro path
~~~~~~~~~~

In synthesis the RAM wrappers build their arrays from the PDK's macros, and in
every other build from flops. Two builds in ``make test`` run the macro path
with the simulation models in ``rtl/prim/asap7``, which return the old word on
a read of the address being written and X in a cycle without a read. The unit
testbench ``dv/unit/prim_macro`` checks every wrapper kind and every tiling
shape that the engine uses against a behavioural reference and against a flop
twin of the same instance, with same-address reads and writes, idle and
write-only cycles and back-to-back reads. It also fails if an instance does not
map to the kind that the wrapper rule gives. The top-level testbench is built a
second time with ``+define+ABZ_ASAP7_MACROS`` and the models (``make
test-top-macro``) and runs ``smoke`` (seed 1), ``ecc`` (seed 16) and ``random``
(seed 18), reported as ``top_macro`` in the summary. The build fails if a model
file is missing.

On the macro path each two-port wrapper keeps a simulation-only copy of its
flop path and asserts in every cycle after a read that the macro output matches
it, so the read-during-write contract that the match window and the literal
counters rely on is checked wherever the engine runs.

A two-port wrapper keeps its last read word until the next read. An instance
that takes the word only in the cycle after its read can clear ``HoldData``,
which leaves out the hold register of the macro path and the read enable of
the flop path. Simulation then drives ``rd_data_o`` to X in every other cycle,
and the instance asserts that it uses the word only in that cycle. The literal
counters of the token buffer (16 RAMs of 64 x 56 bits) are built this way.

.. list-table:: Plusargs
   :header-rows: 1
   :widths: 24 76

   * - Plusarg
     - Use
   * - ``+TEST=<name>``
     - Test to run (``smoke`` by default)
   * - ``+SEED=<n>``
     - Seed of every random choice (1 by default)
   * - ``+MAX_CYCLES=<n>``
     - Watchdog limit
   * - ``+CORPUS=<dir>``
     - Corpus folder with its ``manifest.txt`` (``build/corpus`` by default,
       ``+corpus=<dir>`` is read too)
   * - ``+CORPUS_MAX=<n>``, ``+CORPUS_FILE=<name>``
     - Limit on the jobs of the ``corpus`` test, or the one corpus file it uses
   * - ``+FUZZ_COUNT=<n>``
     - Number of damaged streams in the ``fuzz`` test (240 by default) or in
       one slice of ``fuzz_wide`` (250 by default)
   * - ``+RANDOM_JOBS=<n>``
     - Number of jobs of ``random`` (40 by default) or ``random_long`` (400 by
       default)
   * - ``+DUMP_DIR=<dir>``
     - Write the source and the uncompressed data of every failing job into
       the folder, for a repeat in a unit testbench. A compress job whose
       stream differs from the reference model also has the engine's and the
       model's streams written (``job<n>_out.bin``, ``job<n>_model.bin``)
   * - ``+REPLAY=<file>``, ``+REPLAY_FRAMING=<n>``
     - Input file and framing (0 raw, 1 zlib by default, 2 gzip) of the
       ``replay`` test, which compresses that file as one job on an idle
       engine, so that a job dumped from a longer test can be run alone. The
       test is not in the regression
   * - ``+FUZZ_ONLY=<i>``, ``+FUZZ_FROM=<i>``, ``+FUZZ_SERIAL``
     - Run only damaged stream *i* and print it in hex, start at stream *i*, or
       run the streams one at a time, to pin a failure to its stream
       (``fuzz_wide`` reads ``+FUZZ_ONLY`` only)
   * - ``+STREAM_MIX=<n>``
     - Number of streams mixed into ``random`` (3 by default) or of split
       streams in ``fuzz`` (12 by default) and in each slice of ``fuzz_wide``
       (10 by default). 0 runs those tests as they were before streams
   * - ``+PERF_JOBS=<n>``
     - Number of 64 KiB jobs in a compressor throughput test (32 by default)
   * - ``+CUT_STREAMS=<n>``, ``+GOOD_ONLY``
     - Number of streams that ``header_cuts`` cuts at every byte (16 by
       default), or leave its failing jobs out, so that you can see the good
       jobs pass on their own
   * - ``+PERF_EFFORT=<n>``, ``+PERF_ALL_EFFORTS``
     - The one effort that a ``perf_deep_<class>`` test measures (2 by
       default), or every effort from 1 to 4. Every effort over 32 jobs takes up
       to 11 million cycles a class, so give ``+MAX_CYCLES`` with it

Tests
~~~~~

Functional tests draw a memory latency of 40 to 200 cycles, a ready and valid
probability of 60 to 100% on every channel, and whether R beats interleave.
Performance tests use a 150-cycle latency without backpressure. Every test
starts with a register read and a doorbell raised in the first cycle after
reset. The doorbell goes to a disabled queue and must leave ``Q_SQ_TAIL`` at 0.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``smoke``
     - Compress and decompress in raw, zlib and gzip framing, and a
       no-operation job
   * - ``sizes``
     - Jobs of 0, 1, 7, 4,096, 65,536 and 102,400 bytes in both directions
   * - ``queues``
     - All eight queues with random weights, mixed compress and decompress
       jobs of several data classes, half the queues on interrupts with
       coalescing
   * - ``random``
     - 40 jobs (``+RANDOM_JOBS``) of random direction, framing, zlib level,
       data class and size up to 100 KiB, with random SG lists on either side,
       verify on some compress jobs, over all eight queues with random weights
       and completion modes and small rings. About 37% of the compress and
       decompress jobs without gzip framing get a preset dictionary (1 to
       16,384 bytes for compress and 1 to 32,768 for decompress, the largest
       in 15% of them), from a generator of its own so that the data of a seed
       stays as it was. A decompress job then gets a new stream made with that
       dictionary. Three streams of two to five jobs follow, from another
       generator of their own, in random direction, framing and queue, with
       their jobs spread among the others in order. About 30% of the compress
       jobs run at an effort of 1 to 4, and each job of a compress stream at
       one with a chance of 40%. The effort is a new draw from a third
       generator of its own, so a seed keeps its jobs and only their effort
       is new
   * - ``ring_wrap``
     - SQ and CQ rings of 2 to 8 slots wrapped many times, the phase bit, and
       ``Q_CQ_TAIL`` and ``Q_SQ_HEAD`` against the host's view
   * - ``cq_full``
     - A CQ with one usable slot that the host does not release. Its queue
       writes one record and holds its next job prefetched while another
       queue finishes, then continues once ``Q_CQ_HEAD`` is written
   * - ``sg``
     - SG lists of 8 to 40 entries with unaligned pieces on source and
       destination, compress and decompress jobs at the same time
   * - ``axi_errors``
     - SLVERR and DECERR on a source beat (the SLVERR on the third beat of a
       128-byte block, which the memory model must see inside a burst), an SG
       list beat and an output write response, each failing only its own job with ``SRC_READ``,
       ``SG_READ`` or ``DST_WRITE`` while another queue keeps working. The
       failing queues then run good jobs. For every failed source read,
       including an early beat of a 40 KiB plain or SG source, the test counts
       the bursts requested in that source after the failed beat is
       transferred and fails if there are more than 20
   * - ``bad_desc``
     - Invalid opcode, framing 3, reserved bits set, an SG flag with a count
       of 0, verify on a decompress job, and the dictionary cases (a
       dictionary on a no-operation job, of length 0, of 16,385 bytes on a
       compress and 32,769 on a decompress job, an address or a length
       without the flag, a dictionary with gzip, and opcode 0x03 with a
       dictionary of length 0, which must give ``DESC_OPCODE``), each
       completing with ``DESC_OPCODE`` or ``DESC_FIELD`` between good jobs of
       the same queue
   * - ``dst_exact``
     - Destinations of exactly the output size, which succeed, and one byte
       short, which fail with ``DST_OVERFLOW`` after writing every byte that
       fits, in both directions
   * - ``fail_then_good``
     - A decompress job that fails in its dynamic header after its
       literal/length code lengths, cut there (``TRUNCATED``) or with a repeat
       that runs past the last distance length (``BAD_REPEAT``), followed by a
       good stream that must decode as zlib decodes it. The test sets a 1-cycle
       memory latency without backpressure and runs each pair alone. A 14-byte
       raw header cut 2 bits before its end, followed by 400 bytes of level-6
       text, runs first after reset, then at latencies of 1
       to 150 cycles and eight source alignments. Built headers with literal
       codes of 1 to 3 bits are followed, in all three framings, by built
       streams whose literal/length lengths end up to about 12 cycles later,
       by zlib text and by verify jobs. A good stream of the failing header's
       own code runs ahead of each pair, so that a table build which keeps
       state of the failed job decodes that job's literals
   * - ``cut_literal``
     - Streams that end just after a complete literal code: a gzip stream
       (41 bytes, cut 5 bits after a 3-bit literal), blocks of 2- to
       7-bit literals in all three framings cut at every byte of their data,
       and a stored block cut at every byte at latencies of 1 and 150 cycles.
       Each must fail with ``TRUNCATED`` and ``bytes_consumed`` equal to
       ``src_len`` after sending every literal whose code is complete, which
       is the output that zlib's inflate gives before it reports the cut
   * - ``overflow_runs``
     - Runs of literals at every ``dst_len`` from 0 to their length: a
       block of 4-bit literals (literal *k* ends at bit 184 + 4\ *k*),
       a 40-byte stored block in all three framings at latencies of 1 to 150
       cycles and several source alignments, and blocks of 2- to 7-bit
       literals. Short of the length, a job must fail with ``DST_OVERFLOW``,
       write exactly ``dst_len`` bytes and nothing past them, and end
       ``bytes_consumed`` with the byte that holds the last bit of the literal
       that does not fit. At the length it must complete as zlib does
   * - ``long_short``
     - A 64 KiB compress job followed by six 4 KiB jobs, each against the
       reference model
   * - ``corpus``
     - Corpus files decompressed from zlib streams at levels 1, 6 and 9 and
       compressed
   * - ``fuzz``
     - 240 damaged streams made from fixed seeds (1 to 3 flipped bits or a
       truncation). The engine must agree with zlib's accept-or-reject verdict
       on at least 99% of them, and each miss is printed. A hang or a write
       outside a destination fails the test. Seeds 7000, 7010, 7016, 7055,
       7057 and 7062 (and ``fuzz_wide`` seed 7037) came from a run of 608 new
       test and simulator seeds (simulator seeds 2 to 639), in which the
       decoder's window check fired. A length whose distance code is unused
       met a full token FIFO, and its bits left the window count without the
       window moving. They pass since the decoder waits for room first, and
       stay in the list. The simulator seed changed no result in that run.
       60 more streams follow from a generator of their own, so the first
       240 stay as they were. Each is made by zlib with a preset dictionary
       of 1 to 20,000 bytes (32,768 in 20%) that shares pieces with the data,
       and is then cut or flipped, or given a dictionary with one byte
       changed or cut short. 12 decompress streams with two to four pieces
       follow, made by zlib with a sync flush at each piece boundary. One
       piece has bits flipped, or is cut short, or one boundary is moved a
       byte before or after its flush. Every job of these streams is judged
       by zlib fed the same pieces. 12 compress jobs of 1 to 6,000 bytes at
       efforts 1 to 4 are spread among the streams, from a generator of their
       own, and checked against the model
   * - ``reset_traffic``
     - Reset in mid-traffic with the memory model reset too, twice, each time
       followed by bring-up and a round of jobs that must pass
   * - ``reset_quiesce``
     - ``CTRL.ENABLE`` cleared with jobs in flight, ``STATUS.QUIESCENT`` awaited,
       then a reset of the engine alone while the memory model keeps running.
       The memory model must be idle at quiescence
   * - ``ecc``
     - One injection at a time through ``ECC_INJECT`` into each protected
       memory, with jobs of the other datapath running on another queue. A
       single-bit error must be corrected and leave the output exact. A
       double-bit error in the window, raw ring, match ring or history, or a
       parity error in the decode table, may fail the job only with
       ``ECC_UNCORR`` or ``PARITY`` and must then be counted in
       ``ECC_COUNT``. Both hash cases compress text behind a random first
       group. The injection lands in the row of the lowest bank that group 0
       writes, and the four bytes of the lane that claims it recur in the
       same lane of group 500, amid random bytes. Group 500 therefore reads
       that row from the RAM, the error must be counted (as corrected or as
       uncorrectable), and the only match there depends on the row. A
       corrected row is used as corrected, so a single-bit error must leave
       the stream equal to the model's. A double-bit error must leave the job
       correct, and its output is not compared with the reference model,
       because an uncorrectable row is read as empty and may change the
       matches. On seeds 16 and 1061 the double-bit case gives a stream that
       differs from the model's (checked once with the comparison enabled in
       a copy of the test), which shows that the contents of that row reach
       the stream. Whether a single-bit error left uncorrected would change
       the stream depends on the bit that is flipped.
       After every injection the counters of the other five memories must be
       unchanged, a double-bit error must not count as corrected, and the
       ``CORRECTED`` field of the decode table must stay 0. Four cases count
       exactly: the first raw-ring row of a stored block below 65,535 bytes
       and the first match-ring row of a Huffman block are each read once, so
       a single-bit error there adds exactly 1 to ``CORRECTED`` and a
       double-bit error adds exactly 1 to ``UNCORRECTABLE`` and fails the job
       with ``ECC_UNCORR``. The reference model confirms the block type first.
       The other memories count per use, and the number of uses is not fixed
       by the specification. Two more cases arm the history while a
       decompress job copies its first 200 bytes again 3,200 bytes later, so
       the first history word is read back by a match. A double-bit error
       must fail that job with ``ECC_UNCORR`` and a single-bit error must be
       counted as corrected, while queue 0 compresses. The last two cases arm
       the window before the first job of a compress stream, a more job of
       one group, so that only its history save reads the word. A double-bit
       error must fail that job with ``ECC_UNCORR``, count as uncorrectable
       and leave its state block unchanged, and the job then runs again. A
       single-bit error must be counted as corrected. Queue 0 decompresses
       meanwhile, and each stream ends with a cont job
   * - ``queue_errors``
     - DECERR on a descriptor read, SLVERR on a record write and a
       ``Q_SQ_TAIL`` beyond the SQ size, on three queues while a fourth keeps
       working. Each queue must report its cause and slot in ``Q_ERR_CAUSE``
       and ``Q_ERR_INFO``, set ``Q_STATUS.ERROR``, ``Q_INT_STATUS.ERR`` and its
       ``STATUS.Q_ERROR`` bit, and write no further record. After
       ``Q_ERR_CLEAR`` the failed descriptor is read again, the parked records
       are written in order and every job completes
   * - ``queue_disable``
     - A queue disabled with a 64 KiB job in flight. Records written plus
       ``Q_DISCARD`` must equal the jobs dispatched, ``BUSY`` must clear, the
       other queue finishes, and the queue works again after a fresh bring-up
   * - ``verify_mix``
     - Verify jobs of 1 byte to 128 KiB in all three framings, with plain and SG
       buffers and four data classes, on queues 0 to 3, beside decompress jobs
       on queues 4 to 7 and a plain compress job. Every job must pass and every
       compressed output is inflated by zlib
   * - ``verify_errors``
     - A verify job with SLVERR on its first source beat, one with a
       destination one byte short and one with a double-bit window error, each
       with decompress jobs queued behind it on another queue. The first two
       must complete with their own error (``SRC_READ`` or ``DST_OVERFLOW``).
       The window job may pass, because an error counts only when its word is
       used, but it may fail only with ``ECC_UNCORR`` and only with an
       uncorrectable error counted, and a counted error must fail it. The
       decompress jobs and a later verify job must pass
   * - ``match_distance``
     - A 16,833-byte job with two repeats exactly 16,384 bytes back (one at
       lane 0, one at lane 5) and one 16,385 bytes back, separated by zeros,
       in raw and zlib framing. The model must take matches at 16,384 and
       none beyond, and the engine's stream must equal the model's. The test
       prints how often the engine's output uses distances 16,384 and 16,385
   * - ``fibonacci``
     - A job whose first block (cut at 64 KiB) uses all 286 literal/length
       symbols with Fibonacci-like counts. The end-of-block symbol and the
       match of 3 bytes (which only lane 5 of the last group of a cut block
       allows) are used once, length codes 285 down to 279 are used 2, 3, 5,
       8, 13, 21 and 34 times (lengths in the middle of each code's range),
       and this chain hangs below about 30 matches of each shorter length
       code and about 150 random literals of each value.
       The data is built from fixed seeds and taken only when the model's
       block is dynamic, holds all 286 symbols and has a tree deeper than 15
       levels. The test prints the symbol counts and the tree depth before
       the limit, and for each engine stream (zlib and raw) the used
       symbols, longest length and Kraft sum of every code that the stream
       checker checked. The first literal/length code must have 286 symbols,
       a longest code of 15 bits and a Kraft sum of exactly 1
   * - ``sg_walk``
     - SG walks cut short: SLVERR and DECERR on the third and fourth piece of
       64-entry source lists, a bad zlib header and a reserved block type
       behind 64 and 48-entry source lists, a stream followed by 2,000 spare
       bytes, destination lists with 5 and 7 leading empty entries, and lists
       shorter than the buffer (source 500 and 9 bytes short, destination 1
       byte short of a roomy ``dst_len`` and 3,000 bytes short), each failing
       with ``SG_SHORT``. Good SG jobs follow on all four queues
   * - ``random_long``
     - 400 jobs (``+RANDOM_JOBS``) in the manner of ``random``, up to 32 KiB
       with a few of 100 KiB, with 50 to 85% ready and valid on every
       channel. About 6% of the jobs draw SLVERR or DECERR on their source, an
       SG list or their output and must fail with ``SRC_READ``, ``SG_READ`` or
       ``DST_WRITE``. A single-bit injection into a random memory other than
       the decode table is armed every 16 jobs. Every other job must pass
       against zlib and the model, and every ``UNCORRECTABLE`` field must read
       0 at the end. Seeds 1003 to 1040 (and ``random`` seeds 1015 and 1040)
       came from a run of new seeds, in which one compress job each got a code
       that was not a Huffman code of its counts. The tree builder's node queue
       wrapped short of its banks there. They pass since that fix and stay in
       the list. Jobs get dictionaries as in ``random``, and one in ten of the
       dictionary jobs without another planned error draws SLVERR or DECERR
       on a dictionary beat and must fail with ``DICT_READ``. A second run of
       new seeds on the fixed tree builder passed
       all 221 runs: ``random_long`` seeds 1061 to 1131, ``random`` 1061 to
       1130, and ``fuzz``, ``sg``, ``verify_mix`` and ``long_short`` 1061 to
       1080, each run as ``build/top/Vtb_top +verilator+rand+reset+2
       +verilator+seed+<n> +TEST=<test> +SEED=<n>`` on a build with the flags
       of ``make test-top``, two at a time, in 54 minutes
   * - ``fuzz_wide``
     - 250 damaged streams per seed, from a fixed generator for each seed
       (seeds 1 to 8 give 2,000 streams), over raw, zlib and gzip framing and
       zlib levels 0 to 9. The damage rotates over eight kinds: random bit
       flips, a random cut, a cut at a structure boundary found by the stream
       checker (at its byte or the next, taking every boundary in turn), a flip
       or cut inside a dynamic header, a flip of stored LEN or NLEN or a new
       LEN with a matching NLEN, trailer flips and cuts, framing header flips,
       and BFINAL or BTYPE flips. One destination in ten is one byte short.
       Each slice must agree with zlib on at least 99% and prints every miss
       and a count per damage kind. 62 streams made with dictionaries follow
       in each slice, from a generator of their own, in raw and zlib framing
       at levels 0 to 9, with dictionaries of up to 32,768 bytes. Their
       damage rotates over flips, cuts, the zlib header with DICTID, the
       trailer, a dictionary changed or shortened, FDICT without a
       dictionary, a zlib stream without FDICT given a dictionary, the
       dynamic header, a block header and a cut at a structure boundary. The
       stream checker must accept every undamaged stream with its dictionary. 10 split
       streams follow in each slice, made and damaged as in ``fuzz``. 10 deep
       compress jobs per slice are spread among them, as in ``fuzz``
   * - ``verify_compare``
     - The testbench forces the decompressor's CRC-32 to a wrong value while
       two verify jobs (raw and zlib) run alone. Both must complete with
       ``VERIFY``. The same jobs then pass beside decompress jobs once the force
       is released
   * - ``record_parked``
     - Five jobs on queue 0 with SLVERR on the record write of slot 1 and a
       150-cycle memory. Two no-operation jobs behind the failing job are
       dispatched, and so complete, before the error response arrives, which
       the test confirms from ``Q_SQ_HEAD``. Queue 0 must report
       ``CQE_WRITE`` for slot 1 with ``BUSY`` set and leave slots 2 to 4
       unwritten while queue 1 finishes. After ``Q_ERR_CLEAR`` the failed
       record and the parked ones are written in order, and the queue runs
       two more jobs
   * - ``quiesce_mid_job``
     - A 24,000-byte compress job, plain and then verified, whose
       ``CTRL.ENABLE`` is cleared once its last source beat has been read and
       before any output is written. When ``STATUS.QUIESCENT`` first reads 1
       the job's record must be in memory and the memory model idle, and no
       AXI beat may follow for 3,000 cycles. The engine is then reset alone
       and brought up again
   * - ``reset_first_group``
     - A 4 KiB compress job right after reset, with a 4-cycle memory and the
       descriptor written before the engine is enabled, so that the first
       source read comes 85 cycles after the reset release, well inside the
       256 cycles in which the token buffer clears its literal counters. The
       test fails if that read comes more than 150 cycles after the release.
       It runs after power-on and after two resets at a random phase, each
       job against the model
   * - ``match_wrap``
     - A 105,536-byte job whose last 40,000 bytes repeat its first bytes
       exactly 65,536 bytes back, in raw and zlib framing. The model must meet
       hash rows whose entry lies exactly 65,536 bytes back (a 16-bit
       difference of 0), and the engine's stream must equal the model's
   * - ``bank_wait``
     - A literal-heavy job of 64 KiB plus 4 KiB, so that its short second
       block takes the other code bank, followed by six 4 KiB jobs on another
       queue, every output against the model. The long job's last output
       write must come at least 3,000 cycles after the first short job's last
       source beat, which leaves the tree of that job waiting for a code bank
   * - ``dict_compress``
     - Compress jobs with preset dictionaries, each against the model and
       inflated by zlib with its dictionary. zlib jobs with dictionaries
       directly behind long jobs without one, so that DICTID must come from
       the right job. Dictionaries of 1 to 9, 13, 16,383 and 16,384 bytes in
       raw and zlib framing on random data, and the short ones with data that
       repeats the dictionary. Empty sources with dictionaries of 1 to 16,384
       bytes, where a zlib job must write exactly ``68 24``, DICTID,
       ``03 00 00 00 00 01``. Jobs with and without dictionaries back to back,
       with SG sources and destinations, dictionaries at every offset of a
       beat and one 8 KiB dictionary buffer named by four jobs. Eight zlib
       dictionary jobs of random data through destination lists of 160 short
       pieces, so that each job's header waits for room in the output queue
   * - ``dict_decompress``
     - Decompress jobs with preset dictionaries against zlib. zlib jobs with
       dictionaries behind long jobs without one, dictionaries of 1 to 9,
       16,383, 16,384, 32,767 and 32,768 bytes in raw and zlib framing, and
       hand-made fixed-code streams whose distance reaches exactly the
       dictionary's first byte, which must pass, and the same with the
       dictionary one byte shorter, which must fail with ``DIST_TOO_FAR``.
       Matches that start in the dictionary and run on into the output. zlib
       streams without FDICT given a dictionary, which must decode with an
       empty history, and one whose distance would reach into that
       dictionary, which must fail with ``DIST_TOO_FAR``. Jobs with and without
       dictionaries back to back with SG buffers
   * - ``dict_errors``
     - One descriptor for each ``DESC_FIELD`` case of a dictionary (gzip on
       both directions and with verify, the flag on a no-operation job,
       16,385 and 32,768 bytes on a compress job, 32,769 on a decompress job,
       length 0, address or length without the flag, and bytes 52, 57 and 63
       set), each followed by a good dictionary job, and the longest
       dictionary of each direction. FDICT with a dictionary wrong in its last
       byte, with another 32 KiB dictionary, one byte short and with none, each
       ``ZLIB_DICT``. Header errors and a failed first source beat in jobs with
       dictionaries of 2,000 to 32,768 bytes, each followed by a job with another
       dictionary, and the dictionary client must have read each dictionary
       whole. SLVERR and DECERR on the first, middle or last beat of
       dictionaries of decompress jobs with a header error, a wrong dictionary,
       a source error, a good zlib stream without FDICT and a good raw stream,
       and of compress jobs (one with a 13-byte dictionary and an SG source,
       one with a source error too), each ``DICT_READ`` and followed by a good
       dictionary job. The test counts the injected errors that were reached
   * - ``dict_verify``
     - Verify jobs with dictionaries of 1 to 16,384 bytes between decompress
       jobs with dictionaries of 4 KiB to 32 KiB, on four queues with a memory
       latency of 300 to 600 cycles, so that dictionary reads of different
       jobs overlap, and verify jobs with empty sources. A failed beat of the
       dictionary in the inflate pass (dictionary client) must fail the verify
       job with ``DICT_READ``, and the jobs behind it must pass
   * - ``dict_verify_cancel``
     - Verify jobs with dictionaries whose stream fails after its dictionary
       read started: a destination one byte short, SLVERR at source byte
       67,000 and DECERR on the first source beat, each followed by a
       decompress job and a verify job with other dictionaries. A stream that
       started must have had its whole dictionary read by the dictionary
       client, and the test prints the dictionary client bursts of the job
       whose first source beat failed, which may skip its dictionary
   * - ``dict_reset``
     - Reset of the engine and the memory model while a decompress job's
       dictionary is being loaded, then while a compress job's dictionary is
       being read, each with eight dictionary jobs outstanding, followed by a
       bring-up and eight dictionary jobs that must pass
   * - ``stream_compress``
     - Compress streams in raw, zlib and gzip framing. A first job of 17,000
       bytes (16,387 in zlib framing) fills the window, and jobs whose last
       8-byte group holds 1 to 7 bytes, an empty job and a 4 KiB job follow,
       each saving a history at its limit. Streams whose first job has a
       dictionary of 5, 1,000 and 16,384 bytes (the last with an empty first
       job) in raw and zlib framing, and streams of empty and of 1 to 9-byte
       jobs. Every output is compared with the model bit for bit, every
       context with the model's, and every stream is inflated whole by zlib
       after each of its jobs
   * - ``stream_decompress``
     - zlib level 6 streams of text made with a sync flush every 4 KiB of
       input in all three framings (with a 32 KiB dictionary in raw and zlib
       framing) and every 64 KiB in zlib framing, decompressed as one job per
       piece. Raw and zlib
       streams without flushes cut just after each block end, so that the next
       job starts with the leftover bits. A more job of the zlib header alone.
       A more job that meets the final block, which must save an ended
       context, and a cont job behind it, which must fail with ``CTX``. Empty
       more jobs as the first job of a raw stream and between two jobs cut
       inside a byte, which must pass the leftover bits on unchanged
   * - ``stream_errors``
     - In both directions: every ``CTX`` cause of the state block (magic,
       version, CRC, direction, framing, ``seq``, ``hist_len`` over the
       limit, ``ended``, ``bit_count``) and a history byte changed, each
       followed by the job again on a restored context. SLVERR and DECERR on
       the state block and on the history (``DICT_READ``), and write errors on
       the history and on the state block (``DST_WRITE``, state block
       unwritten), each followed by the job again. A job that fails before its
       save followed by the next job given from the buffer the failed job
       should have written and from the one it read, which must fail with
       ``CTX``, and then both jobs again. Every ``DESC_FIELD`` case of bytes
       40 to 63 over the eight combinations of ``dict``, ``cont`` and
       ``more``, flags on a no-operation job, zero, misaligned and overlapping
       contexts. Contexts back to back between the destinations of two jobs of
       other queues, saved with full histories. A more job cut inside a block
       and a last job that ends at a flush (``TRUNCATED``). A zlib stream
       without FDICT given a 1 KiB dictionary, whose next job reaches into the
       dictionary (``DIST_TOO_FAR``) or to the first byte produced (passes).
       Every other compress stream of the ``CTX`` cases is verified. A
       ``total_len`` forged past 32 bits, which must carry into the saved
       context and leave a gzip ISIZE modulo 2\ :sup:`32`. A save job with a
       100-byte destination (``DST_OVERFLOW``), one whose first output write
       fails (``DST_WRITE``) and one with a spoilt history and a failed source
       beat (``CTX``), each leaving its state block unwritten. A cont and more
       job with a spoilt history after a first job of 4,000 to 12,000 bytes,
       whose first block also has a reserved block type or a distance past the
       history. It must fail with ``CTX``, with bytes consumed and produced of
       0, no output and its save buffer untouched, and the same piece on the
       restored history must then fail with ``BLOCK_TYPE`` or
       ``DIST_TOO_FAR``. A cont job with and without ``more`` that reaches a
       trailer with one bit flipped in the zlib Adler-32, the gzip CRC-32 or
       ISIZE (``CHECKSUM``, ``ISIZE``). It must write its whole output, count
       its whole source and leave its state block unwritten, and the history
       area of a more job must hold either its old bytes or exactly the new
       history. A job from that buffer must then fail with ``CTX``, and the
       job with its right trailer must pass
   * - ``stream_verify``
     - Verified compress streams in each framing on queues 0 to 2, whose
       first job fills the window so that the two middle jobs load and save
       full histories, while decompress jobs keep queues 4 to 7 busy. Streams started on the buffers of a
       verified stream right behind its last job in the same queue, one
       compress and one decompress
   * - ``stream_reset``
     - Two streams of ten jobs in each direction. A quiesce with no stream job
       in flight and one with jobs in flight, each followed by a reset of the
       engine alone, then a reset of the engine and the memory model in
       mid-traffic. After each, every stream resumes from its last context and
       all streams must reach their ends
   * - ``stream_queue``
     - A cont and more job of 60,000 bytes in each direction, stopped in its
       queue after its first source read by an SQ doorbell error that is then
       cleared, by the same error followed by a disable, or by a disable alone.
       The history must be saved while the state block and the record wait.
       After the clear both are written, and after a disable neither is,
       ``Q_DISCARD`` reads 1, and the job runs again from the context before it
   * - ``deep_compress``
     - Compress jobs at efforts 1 to 4, each against the model and inflated by
       zlib, as in the two tests below. A 4 KiB piece of each corpus class
       (text, source, binary and synthetic, cut from the whole files of the
       class joined end to end) at every effort in raw, zlib and gzip framing,
       and in raw and zlib framing behind a dictionary taken from the bytes
       before the piece (16,384 bytes in a quarter of them), with a fast job of
       each class among them. Matches from every lane that end exactly at a
       group boundary, among them full matches whose continuation finds nothing
       while the next group matches elsewhere, at every effort. Runs, short
       periods and repeated words with 3% of the bytes changed, so that many
       positions of one group share a row, at effort 1 in every framing and at
       efforts 2 to 4
   * - ``deep_window``
     - Repeats at every distance from 16,360 to 16,384 bytes, each at another
       lane and some only 4 to 7 bytes long, at every effort, and data whose
       period is 16,360, 16,368, 16,369, 16,376 or 16,384 bytes. Dictionaries
       of 16,384, 16,383 and 16,376 bytes whose bytes the data repeats at those
       distances. A compress stream of each corpus class, in raw, zlib, gzip
       and raw framing, whose first job of 17,000 bytes fills the window, whose
       second job repeats the history at those distances and whose effort
       changes from job to job (one job at effort 0), and raw and zlib streams
       behind a 16 KiB dictionary
   * - ``deep_wrap``
     - Deep and fast jobs in turn on queue 0, deep jobs back to back on queues
       1 to 3 and fast jobs on queue 4, the deep ones of 17,500 to 20,000 bytes
       and ending with repeats at the edge of the window. Jobs of 65,537,
       70,008 and 165,536 to 270,336 bytes of zeros with marker bytes that
       recur 16,368, 65,536, 69,000, 81,536, 81,904, 81,905 and 131,172 bytes
       later, at efforts 1 to 3, and a text job of 85,536 to 95,536 bytes at
       effort 2 with copies from 65,536 to 81,936 bytes back
   * - ``deep_verify``
     - Verify jobs at every effort in each framing (1 to 40,000 bytes of five
       data classes), and in raw and zlib framing with dictionaries of up to
       16,384 bytes. Verified compress streams in each framing, the raw and
       zlib ones behind a dictionary, whose effort changes from job to job
       with a job at effort 0 in the middle. Decompress jobs on queue 7 keep
       the inflate passes waiting. Every job must pass against the model and
       zlib
   * - ``deep_errors``
     - Every ``DESC_FIELD`` case of the effort, each followed by a good deep
       job: efforts 5, 6 and 7 on compress jobs, 5 with verify and 6 with a
       dictionary, efforts 1, 4 and 7 on decompress jobs and 1 and 7 on
       no-operation jobs, and opcode 0x03 at effort 5, which must give
       ``DESC_OPCODE``. Then injections into the window words and links that
       deep walks read, in a 7,680-byte job of three parts 2,560 bytes apart:
       random bytes R1, a copy R2 with lane 4 of every group changed, and
       either R1 again or R1 with lane 7 of every group changed. The memory
       model holds the source at a chosen byte, and the test arms
       ``ECC_INJECT`` while the match finder waits, so that the injection
       lands in a group after that byte. With the changed third part no match
       is full and every walk runs, and its lane 0 positions walk to R2 and on
       through R2's links to R1. A single-bit error in an R2 link or word must
       be counted as corrected and leave the stream equal to the model's. A
       double-bit error there must be counted as uncorrectable and leave the
       job good. With R1 again in the third part, the R2 word or link is read
       only by walks of groups inside an open match. A double-bit error there
       must leave the job good whatever the walks skip, and its count is
       printed. A double-bit error in an R1 word that the continuation of the
       third part reads must fail the job with ``ECC_UNCORR`` and be counted.
       Each case runs at memory latencies of 40, 150 and 400 cycles and must
       give the same record and the same stream each time, and the counters of
       the other memories must not move
   * - ``header_cuts``
     - Failed decompress jobs, each followed at once on queue 0 by a good
       job whose output, ``bytes_consumed`` and checksums must equal zlib's.
       The test writes its own raw, zlib and gzip streams. The first dynamic
       header of each has literal/length and distance codes of 1 to 15 bits,
       always with some of 1 to 3 bits, and fixed, dynamic and stored blocks
       come before and after it. Sixteen of them are cut at every byte from
       the first byte of the stream to 4 bytes into the data of that header
       (``TRUNCATED``), so half of them are also cut through a fixed block.
       Other headers fail in the code-length code (``CL_OVERSUB``,
       ``CL_INCOMPLETE``), with ``BAD_REPEAT`` in the literal/length lengths
       or in the distance lengths, after the last length (``NO_EOB``,
       ``LIT_OVERSUB``, ``LIT_INCOMPLETE``, ``DIST_OVERSUB``,
       ``DIST_INCOMPLETE``) or on the first match (``DIST_TOO_FAR``), six of
       each. Sixty headers have one bit flipped in the code-length code or the
       lengths and are judged by zlib. The good jobs are in turn dynamic
       streams with short codes, zlib streams, fixed blocks and stored blocks.
       There is no backpressure, the memory latency is drawn from 1 to 96
       cycles for each round of about 12 pairs, and every buffer starts at a
       random offset in its 128-byte block. Twenty-four verify jobs follow
       failures that end while the table build still runs, and they must
       pass. Half of them are queued behind the failure on queue 0. For the
       other half the memory model holds the failed job's source until the
       verify job on queue 1 has written its first word, so its stream waits
       in the decompressor when the failure ends. The first pair is a 14-byte
       header cut 2 bits before its end followed by 400 bytes of zlib level 6
       text, at latency 1 with both sources aligned to 128 bytes. For each
       good job that goes wrong the test prints the last failed job in front
       of it, and for a failed verify job whether zlib inflates what it wrote

A run of new seeds on the RTL of 2b4c847 passed all 1,371 runs: the 27
functional tests from ``smoke`` to ``match_wrap`` in the order of the test list
(without ``corpus``, ``fuzz_wide`` and ``random_long``) at seeds 2000 to 2039,
``random_long`` at 3000 to 3039 and 3100 to 3139, ``random`` at 4000 to 4039,
``fuzz_wide`` at the even seeds 100 to 138, ``bank_wait`` and ``perf_alphabet``
at 2100 to 2139, every performance test and ``corpus`` at one more seed and
four performance tests at ten more, and 23 entries of the test list with
simulator seeds 5000 to 5022. Each ran as ``Vtb_top +verilator+rand+reset+2
+verilator+seed+<n> +TEST=<test> +SEED=<n>`` on a build with the flags of
``make test-top``, two or three at a time, with the simulator seed equal to the
test seed except in the last group. The RTL of c22da8f was not run on new seeds.

Corner cases
^^^^^^^^^^^^

The corner cases that the requirements name are covered by these tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Corner case
     - Tests
   * - All 286 literal/length symbols with Fibonacci-like counts, which
       forces the length limiter
     - ``fibonacci`` at the top level. In the unit testbenches, the Fibonacci
       case of ``huff_tree`` (all 286 and 30 symbols, a chain of 60 times
       F(5) to F(12)) and Fibonacci counts over 30 symbols in ``model``
   * - A block that uses no distance codes, or only one
     - ``corpus`` compresses ``syn_skewed_32k`` (literals only) and
       ``syn_period7_16k`` (one distance) against the model and decompresses
       their zlib streams. The ``model`` testbench fails if neither kind of
       dynamic block occurs, ``huff_tree`` builds both from hand-made counts
       and ``inflate`` decodes a single distance code and a block without one
   * - Incompressible data falling back to stored blocks at the 65,535-byte
       boundary
     - ``corpus`` (``syn_random_64k``, a 65,536-byte stored block written as
       65,535 and 1, and ``syn_random_100k``) and ``sizes`` (102,400 random
       bytes) against the model. The ``model`` testbench fails if no stored
       block is split
   * - A destination buffer one byte short
     - ``dst_exact`` (compress and decompress, plain and SG destinations),
       ``verify_errors`` (a verify job), ``sg_walk`` (a destination list one
       byte short of ``dst_len``) and ``fuzz_wide`` (one destination in ten)
   * - A double-bit ECC error in the history, or an SLVERR mid-burst, while
       another queue is busy
     - ``ecc`` (a double-bit error in a history word that a decompress job
       on queue 1 reads back, while queue 0 compresses, and an injection under
       the inflate pass of a verify job),
       ``axi_errors`` (SLVERR on a source beat that the memory model confirms
       is inside a burst while queue 0 runs six jobs) and ``random_long``

Performance tests
^^^^^^^^^^^^^^^^^

Each performance test prints one ``PERF`` line per figure with its
conditions. Time runs from the cycle of the first ``Q_SQ_TAIL`` handshake to
the cycle in which the last record's data reaches memory. A figure with a
target fails the test when it misses it. Figures marked as reported have no
target of their own.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Figure
     - Target
   * - ``perf_compress_text``, ``_binary``, ``_literal``, ``_random``
     - Compressor input bytes per cycle over 32 jobs of 64 KiB spread over the
       eight queues, and for one 64 KiB job alone (reported)
     - At least 7
   * - ``perf_latency``
     - Cycles from doorbell to record for a 4 KiB job with plain buffers, a
       4 KiB full-alphabet job with plain buffers and with an 8-entry SG
       source, and the same with verify (reported). Also a 64 KiB compress job
       alone and the latency of a 4 KiB decompress job sent 11,000 cycles
       after it, in its encode phase, each plain and verified (reported)
     - At most 3,000
   * - ``perf_decompress``
     - Decompressor output bytes per cycle over every zlib level 6 stream of
       the corpus (whole files, 4 KiB and 64 KiB pieces), as the sum of their
       output bytes over the sum of the cycles of the three cuts. Each cut is
       submitted at once over the eight queues and reported on its own line
     - At least 2.5
   * - ``perf_verify``
     - Compressor input bytes per cycle over 8 jobs of 64 KiB of text, one per
       queue, without and with verify (both reported)
     - None
   * - ``perf_alphabet``
     - Cycles from doorbell to record for a 4 KiB job whose block uses 285
       literal/length symbols, with plain buffers and with an 8-entry SG
       source. A 3-byte match occurs only at the end of a block that is cut
       inside a job, so a 4 KiB job can use at most 285 symbols. The data is
       drawn again until the model confirms the count. The full-alphabet data
       of ``perf_latency`` uses 275
     - At most 3,000
   * - ``perf_dict_load``
     - Compressor input bytes per cycle over 32 jobs of 64 KiB of text on
       queues 0 to 3, while queues 4 to 7 each keep two 4 KiB zlib decompress
       jobs with 32 KiB dictionaries queued. Also the output bytes per cycle of
       the decompress jobs that completed in the same time (reported), and the
       most dictionary client bursts in flight
     - At least 7
   * - ``perf_dict_latency``
     - Cycles from doorbell to record for one 4 KiB zlib compress and one
       decompress job with a 4 KiB and with a 16 KiB dictionary, and the bytes
       per cycle of 32 such jobs over the eight queues, from the first doorbell
       to the last record (all reported)
     - None
   * - ``perf_stream``
     - In each direction: cycles of a 4 KiB cont and more job with a full
       history, the load cost (a cont job less a plain job of the same data)
       and the save cost (a cont and more job less a cont job), and the bytes
       per cycle of one stream of 16 jobs of 4 KiB and of 4 jobs of 64 KiB
       (all reported)
     - None
   * - ``perf_stream_load``
     - Plain jobs on queues 0 to 3 (8 compress jobs of 64 KiB, 16 decompress
       jobs of 4 KiB) beside streams of 4 KiB jobs of their own direction on
       queues 4 to 7 (reported). The compressor's input bytes per cycle over
       32 jobs of 64 KiB on queues 0 to 3 beside a decompress stream of 4 KiB
       jobs on queue 4. The figures are split from ``perf_stream`` to keep
       each run short
     - At least 7 for the last figure
   * - ``perf_deep_text``, ``_source``, ``_binary``, ``_synthetic``
     - Compressor input bytes per cycle over 32 jobs of 64 KiB at effort 2,
       spread over the eight queues, and at efforts 1, 3 and 4 with
       ``+PERF_ALL_EFFORTS`` (reported). The jobs are cut from the whole
       corpus files of the class joined end to end
     - At least 1 at effort 2
   * - ``perf_deep``
     - Cycles from doorbell to record of a 4 KiB text job at each effort, and
       the fast jobs' input bytes per cycle over 32 jobs of 64 KiB of text
       beside one 64 KiB job at effort 2 and beside four, one in each round of
       the eight queues (reported)
     - At most 3,000 at effort 0, the others reported

The deep mode figures below were measured on the RTL of a6e1b85 with the
model of 13cf57c and this testbench, by ``make test-top`` with ``perf_deep``
alone and by the ``Vtb_top`` that it builds, run with the plusargs given. Each
throughput job is cut from the whole corpus files of its class joined end to
end, so the four-job figures cover only the first 256 KiB of a class.
``perf_deep`` printed the same figures again on the RTL of 93ba100.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Figure (test)
     - Measured
     - Target
   * - Compressor, 32 jobs of 64 KiB at effort 2, text, source, binary and
       synthetic (``perf_deep_<class>``)
     - 1.079, 1.099, 1.244 and 1.514 B/cycle (1,943,505, 1,907,495, 1,685,598
       and 1,385,315 cycles)
     - At least 1
   * - Compressor, 4 jobs of 64 KiB at efforts 1 to 4, text
       (``perf_deep_text +PERF_JOBS=4 +PERF_ALL_EFFORTS``)
     - 1.614, 1.041, 0.682 and 0.470 B/cycle
     - Reported
   * - The same, source
     - 1.642, 1.042, 0.661 and 0.439 B/cycle
     - Reported
   * - The same, binary
     - 1.747, 1.185, 0.810 and 0.558 B/cycle
     - Reported
   * - The same, synthetic
     - 2.267, 2.147, 2.010 and 1.841 B/cycle
     - Reported
   * - 4 KiB text job at efforts 0 to 4, doorbell to record (``perf_deep``)
     - 2,201, 4,006, 5,155, 6,104 and 6,437 cycles
     - At most 3,000 at effort 0
   * - Fast jobs, 32 of 64 KiB, beside one and beside four 64 KiB jobs at
       effort 2 (``perf_deep``)
     - 6.005 and 3.739 B/cycle (349,212 and 560,916 cycles)
     - Reported

The ``perf_deep_<class>`` tests are listed in ``dv/tb/perf_deep.list`` and run by
``make perf-deep``, not by ``make test``, because each takes about two million
cycles and four to five minutes of CPU time. They measure effort 2 only. With
``+PERF_ALL_EFFORTS`` and 32 jobs a class takes up to 11 million cycles, which
is past the default watchdog and about half an hour of CPU time in this build.
The figures at efforts 1, 3 and 4 are therefore given for four jobs, with
``make perf-deep PERF_ARGS="+PERF_JOBS=4 +PERF_ALL_EFFORTS"``.

The dictionary figures below come from ``make test`` at b05a9e2, and ``make
test-top`` on the same tests gave the same figures at 0f70912 (``make perf``
runs them too). Each job's data is text that copies pieces of its dictionary.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure (test)
     - Measured
     - Target
   * - Compressor, 32 jobs of 64 KiB beside 32 KiB-dictionary decompress jobs
       (``perf_dict_load``)
     - 7.523 B/cycle (278,780 cycles)
     - At least 7
   * - Decompress jobs completed in the same time (``perf_dict_load``)
     - 0.544 B/cycle (37 jobs of 4 KiB)
     - Reported
   * - 4 KiB compress job, 4 KiB and 16 KiB dictionary (``perf_dict_latency``)
     - 2,689 and 4,235 cycles
     - Reported
   * - 4 KiB decompress job, 4 KiB and 16 KiB dictionary
       (``perf_dict_latency``)
     - 2,022 and 3,936 cycles
     - Reported
   * - 32 compress jobs of 4 KiB, 4 KiB and 16 KiB dictionaries
       (``perf_dict_latency``)
     - 3.342 and 1.568 B/cycle (39,221 and 83,590 cycles)
     - Reported
   * - 32 decompress jobs of 4 KiB, 4 KiB and 16 KiB dictionaries
       (``perf_dict_latency``)
     - 2.415 and 1.134 B/cycle (54,264 and 115,562 cycles)
     - Reported

In ``perf_dict_load`` the dictionary client held at most 8 bursts in flight.
The two compress latencies differ by 1,546 cycles, close to the 1,536
priming cycles that 12 KiB more of dictionary take at 8 bytes a cycle
(interface specification, Preset dictionaries). The two decompress latencies
differ by 1,914 cycles, about 6.4 bytes a cycle for the same 12 KiB, which is
the dictionary client's rate with a 150-cycle memory.

In the run at b05a9e2 every dictionary test passed except ``dict_errors``,
which failed on its own stimulus. Its read-error section gave three compress
jobs a 20,000-byte dictionary and expected success, and the engine answered
``DESC_FIELD``, as the specification requires for a compress dictionary over
16,384 bytes. The test now uses at most 16,384 bytes there. At 0f70912 ``make
test-top`` passed all eight dictionary tests, ``dict_errors`` and
``dict_verify_cancel`` among them. The scoreboard compared 76 dictionary
streams of ``dict_compress`` (72 at b05a9e2) and 66 of ``perf_dict_latency``
with the model bit for bit, with no difference. The 30 entries of the test
list for ``random``, ``random_long``, ``fuzz`` and ``fuzz_wide``, which now
carry dictionary jobs, passed at b05a9e2 and again at 0f70912 (``make
test-top``). In the second run no verdict differed from zlib's among the 2,100
``fuzz`` and 2,808 ``fuzz_wide`` streams, 420 and 558 of them made with
dictionaries. On the RTL of b05a9e2 with the testbench of e2cff00, built
without coverage, the dictionary tests also passed with seeds 101 to 127,
``random`` with 201 to 204, ``random_long`` with 301 to 303, ``fuzz_wide``
with slices 9 and 10 and ``fuzz`` with seed 13.

Decompressor cycles of a 4 KiB job
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The decompressor testbench counts the cycles of every corpus job, from job
acceptance to completion, by the state of the decoder. It runs one job at a
time with no backpressure and offers the source as soon as the job. The table
gives the mean over the 24 pieces of 4 KiB in the corpus, compressed by zlib
at level 6 with zlib framing, as printed by ``make test-inflate`` (seed 1) with
the history copier's registered output. A piece takes 1,728 cycles, which is
2.37 output bytes per cycle.

.. list-table::
   :header-rows: 1
   :widths: 56 22 22

   * - Phase
     - Cycles per job
     - Share
   * - Job acceptance, framing header and block header
     - 5
     - 0.3%
   * - Dynamic header
     - 49
     - 2.8%
   * - Table build after the header
     - 173
     - 10.0%
   * - Decode, one token a cycle
     - 1,336
     - 77.3%
   * - Decode, secondary table reads
     - 9
     - 0.5%
   * - Decode, token FIFO full while the copier expands a long match
     - 140
     - 8.1%
   * - End of block, trailer, source drain, copier and completion
     - 16
     - 0.9%

A piece yields about three output bytes per token, because a short stream
finds few long matches, so the decode rate sets most of the job. Header
parsing and table build take 13% of a piece against 2% of a whole file.

At the top level, ``perf_decompress`` (``make perf``) submits the same pieces
over the eight queues with a 150-cycle memory and measures 2.36 bytes per
cycle, 1,736 cycles a piece. Descriptor fetch, source latency and the record
write add only 8 cycles a job on average, because they overlap the job before.

The next job cannot start its header or table build much earlier than it does.
The decoder takes the next job in the cycle after it has sent the end record
of the current one, so the copier drains the current job while the next
header is read. What remains after the last token of a job is the trailer,
the source drain and the completion, about 16 cycles, which is under 1% of a
piece. A shorter table build would pay more. Filling 16 primary entries a
cycle instead of 8 would save 64 cycles a block (about 4% of a piece), but it
needs twice the table write ports and was not made.

Unit testbenches
----------------

Each folder under ``dv/unit`` holds one unit testbench, which ``make
test-<folder>`` builds and runs and ``make test`` runs with the others. The
``model``, ``formal_sva`` and ``prim_macro`` testbenches are described with
the reference model, the formal checks and the macro path. This section gives
the read engine's testbench, the preset-dictionary and deep mode cases of the
match finder, the preset-dictionary cases of the decompressor, and the checksum
and encoder testbenches.

Read engine
~~~~~~~~~~~

``dv/unit/dma_rd`` runs ``abz_dma_rd`` with its compressor source and the
decompressor's dictionary client in use, and binds the read engine checker
(``abz_dma_rd_sva``) onto it. Memory bytes are made from the address and the
read ID, with SG lists written over them, and bursts are answered in AR order
after their latency, at most one beat a cycle. Every source and dictionary
stream is compared byte for byte with the buffer it names. A dictionary stream
that meets a failed beat must end with ``DICT_READ``, and a source stream with
its own read error code.

The test runs three phases. Two random phases send jobs to both clients, first
without and then with failed beats: compressor source jobs with dictionaries
of every length class up to 16,384 bytes on two jobs in three, plain and SG
sources and empty ones, and dictionary client jobs of up to 32,768 bytes. The
rate phase sends six 64 KiB compressor source jobs, every other one behind a
16 KiB dictionary, to a consumer that takes 8 bytes a cycle, with a 150-cycle
memory, while the dictionary client always has a 32 KiB read to make. The
dictionary client is then timed alone. The test fails if the compressor source
is starved in any cycle of the rate phase, if the dictionary client never
reaches 8 bursts in flight or exceeds that count, or if no dictionary lost
arbitration to the compressor source, no dictionary failed or no source was
delivered after a failed dictionary.

Match finder
~~~~~~~~~~~~

``dv/unit/lz_match`` compares the match finder with ``abz_lz_model::run()``
group by group, and its dictionary jobs are given the same dictionary. The
dictionary cases are:

* dictionaries of 1 to 9, 13, 40, 4,096, 16,383 and 16,384 bytes, so every
  pad count occurs, with data that repeats them. The test fails if no match
  reaches into a dictionary,
* a repeat of the dictionary 16,384 bytes back, which must be matched, and
  16,385 bytes back, which must not,
* empty sources behind each of those dictionaries, and jobs with and without
  dictionaries back to back, some of whose dictionaries end in an empty beat,
* dictionary read errors alone, on a 5-byte dictionary and with a source error
  behind, each ``DICT_READ`` with no data, source errors after a dictionary,
  and a good job after them,
* a double-bit error injected into a window word written by a dictionary
  group, which must raise no ECC event, because dictionary groups compare no
  window word,
* four back-to-back 4 KiB jobs with 16 KiB dictionaries, timed.

The deep cases run last. Each sets the job's ``effort`` and is compared with
``abz_lz_model::run()`` at that effort group by group, and every match must
lie within 16,368 bytes. The cases are:

* jobs at every effort, back to back under 20% stalls: text, a repeated 64-byte
  pattern, zeros, a few bytes, dictionaries of 13, 4,096 and 16,384 bytes, and
  an empty source behind a 100-byte dictionary,
* 16 jobs that alternate between the fast mode and the four efforts, a third
  of them behind dictionaries,
* repeats 16,360, 16,368, 16,369 and 16,384 bytes back, and 16,361, 16,368,
  16,369 and 16,385 bytes back into a full dictionary, which must be matched
  up to 16,368 and never beyond,
* copies that end on group boundaries (the test fails if no deep match ends
  on one), and groups whose lanes share a row or a bank,
* a job of 74,536 bytes with copies from 65,536 and 16,000 bytes back,
* link injection held over 32 groups, single-bit (compared with the model,
  and a corrected event must occur) and double-bit (an uncorrectable event
  must occur and the job must not fail),
* window injection held over 32 groups, single-bit on text (compared with the
  model) and double-bit on data in which no nine bytes occur twice, so that
  no match is full and only walks read the words (an uncorrectable event must
  occur and the job must not fail),
* a double-bit window error under a run of equal bytes, which a continuation
  compare reads, so the job must end with ``ErrEccUncorr``, and a good job
  behind it.

A job with a double-bit error is checked only for its round trip, because the
match rules allow its output to differ. The deep cases may take 1,500,000
cycles on top of the watchdog limit of the other sections, and each list of
jobs prints its cycles beside the walk steps that the model gives for it.

Decompressor
~~~~~~~~~~~~

``dv/unit/inflate`` takes its expected results for dictionary jobs from zlib,
through a DPI file of its own (``dv/unit/inflate/tb_inflate_dict.c``), which
counts ``bytes_consumed`` from the input pointer as the zlib bridge does. The
dictionary cases are:

* zlib and raw streams made with dictionaries of 1, 8, 9, 4,096 and 32,768
  bytes,
* distances that reach exactly the dictionary's first byte and one byte past
  it, in raw framing and in a zlib stream with FDICT,
* FDICT with a dictionary wrong in one byte, with one of the wrong length and
  with none, each ``ZLIB_DICT``,
* zlib streams without FDICT given a dictionary, decoded correctly and with a
  distance too far for the empty history,
* 24 back-to-back jobs that alternate with and without dictionaries,
* the same dictionary jobs again with 30% stalls and a dictionary stream that
  starts 60 cycles after its request,
* 8 pairs of a failed raw job (BTYPE 3) followed by a job with another 16 KiB
  dictionary, and 8 such pairs with a zlib header error, the dictionary stream
  starting at once or 300 cycles late,
* ``DICT_READ`` alone, with BTYPE 3, with a wrong dictionary, with a truncated
  stream and with a source error, each followed by a good job, and a source
  error after a good dictionary,
* 40 damaged streams with dictionaries, whose verdicts must match zlib's.

The testbench also counts the dictionary requests against the dictionary
jobs, in take order and with no stream left open, the preload rate while a
beat is waiting, and the dictionary beats discarded for failed jobs.

Checksum unit
~~~~~~~~~~~~~

``dv/unit/cksum`` runs ``abz_cksum`` against zlib's ``crc32()`` and
``adler32()`` called with a start value, through a DPI file of its own
(``dv/unit/cksum/tb_cksum.c``). Words carry 0 to 8 bytes with noise above
``nbytes_i``, and idle cycles fall between them. The cases are:

* empty jobs and a 1,000-byte job from the plain start values ``00000000``
  and ``00000001``, with ``clear_i`` alone and with the first word,
* 400 jobs of up to 300 bytes from random start values, whose Adler-32 halves
  are below 65,521 and often 0 or 65,520,
* 5,000 bytes of ``ff`` from a CRC-32 of ``ffffffff`` and an Adler-32 of
  ``fff0fff0``,
* 20 streams of 8,000 bytes cut into 1 to 6 jobs, each job started from the
  unit's result for the job before, against zlib over the whole stream.

The sums must also hold still while the unit is idle.

Encoder
~~~~~~~

``dv/unit/enc`` runs the token buffer, the tree builder and the encoder as the
compressor connects them, with the testbench in place of the match finder.
Groups carry literals only and blocks are cut at 64 KiB, so zlib can inflate
every job without a match finder. The testbench gives each job its head and
its summary, whose running checksums come from zlib over the stream so far,
and stalls the output in 25% of the cycles. Every result is checked against
the rules of the compression specification, section Streams: the sync flush
at the end of a ``more`` job, the zlib or gzip trailer with ISIZE over the
stream, the exact bytes of every empty job, ``stream.total_len``, and no byte
for a failed job. Every plain job and every stream is then inflated by zlib, a
stream as a whole. The cases are:

* plain jobs, empty and of 5,000 bytes, in each framing,
* streams in each framing with jobs of up to 70,000 bytes that give dynamic,
  fixed and stored blocks, ten short jobs of 1 to 40 bytes, empty jobs at the
  start, in the middle and at the end, and a stream of one job,
* zlib streams whose first job has a 1,000-byte dictionary, one of them empty,
* ``CTX`` on a ``cont`` job of two blocks, with a history read error
  (``DICT_READ`` is reported) and with a source error (``CTX`` is reported),
  each followed by a plain job,
* gzip jobs whose stream length passes 2\ :sup:`32`, one of them empty.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Figure
     - Result
     - Make target
   * - Read engine: compressor source, six 64 KiB jobs at 8 bytes a cycle
       beside 32 KiB dictionary reads
     - 8.00 B/cycle, no starved cycle
     - ``make test-dma_rd``
   * - Read engine: dictionary client alone, 150-cycle memory
     - 6.44 B/cycle
     - ``make test-dma_rd``
   * - Read engine: streams checked
     - 1,342 source and 416 dictionary streams, 408 failed beats, 235
       dictionaries failed, 131 sources delivered after a failed dictionary
     - ``make test-dma_rd``
   * - Match finder: four 4 KiB jobs with 16 KiB dictionaries
     - 10,256 cycles, 2,564 a job (2,048 priming and 512 data groups)
     - ``make test-lz_match``
   * - Decompressor: verdicts against zlib
     - 551 of 551 match
     - ``make test-inflate``
   * - Decompressor: dictionary requests
     - 172 for 172 dictionary jobs, in take order, none left open
     - ``make test-inflate``
   * - Decompressor: preload rate with a beat waiting
     - 8.00 B/cycle (354,960 bytes in 44,387 cycles)
     - ``make test-inflate``
   * - Decompressor: dictionary beats discarded for failed jobs
     - 8,192
     - ``make test-inflate``

Every figure above was printed at 0f70912, with seed 1, and the read engine's
and the match finder's are the same in the run of ``make test`` at b05a9e2.
That run matched 511 of 511 decompressor verdicts, before the 40 damaged
streams with dictionaries were added. With the compressor source's priority
over the dictionary client removed in a copy of the RTL, the read engine's
rate phase gave 6.94 B/cycle with 10,107 starved cycles and failed. The match
finder passed with seeds 2 to 11 too. Jobs without a dictionary gave the same
groups in the match finder as before the change (75,465, 75,473 and 75,467
groups for seeds 1 to 3, compared with a script outside the make targets), and
the same decompressor log cycle for cycle in builds without coverage
instrumentation. With coverage
instrumentation, as ``make test-inflate`` builds it, one long-header job of
the last group takes 8 cycles more than before, which follows from the order
of the random draws in that build and not from the RTL.

Formal verification
-------------------

The formal checks prove, at small sizes, the properties that random
simulation reaches least reliably: ordering, nothing lost or duplicated,
bounded waiting, the shape of every AXI burst and the placement of every
completion record. They run in SymbiYosys on the unchanged RTL. Each property
is written twice. The formal harness of a block states it as an immediate
assertion under ``FORMAL``, because the formal front end accepts only that
form, and a checker module states it again as concurrent SVA. The checkers are
bound onto the real modules in Verilator testbenches, so every property is
also checked in simulation.

Running the checks
~~~~~~~~~~~~~~~~~~

Run ``make formal``. It calls ``dv/formal/run_formal.sh``, which runs every
``.sby`` file in ``dv/formal`` and prints one line per task with its result
and run time. The run fails when a task ends in anything other than PASS,
including an error, a time-out (1,800 s per task, ``FORMAL_TIMEOUT``) or an
undecided proof, and when a tool is missing. The tasks of all files share one
queue, longest first, and ``FORMAL_JOBS`` of them run at once (one per core by
default). Work directories are placed under ``build/formal``.

The concurrent versions run in two places:

* The unit test ``formal_sva`` (``make test-formal_sva``) binds the checkers
  onto two FIFOs (depth 3 and 4), a skid buffer, two arbiters (4 and 7
  requesters), the write engine and the read engine. It runs 20,000 cycles with
  a reset in mid-traffic and fails if any assertion fires or too little traffic
  got through. The write engine runs all three clients there, one job at a time
  each, and a few B responses fail. The read engine runs the descriptor and both
  source clients on plain buffers. The memory model fills every byte with a
  value made from its address and the reading ID, so the checker can compare
  each delivered byte with the byte it stands for. The read engine also runs
  the decompressor's dictionary client, and every other compressor source job
  carries a dictionary, which the checker follows ahead of its source stream.
  R beats fail only after the mid-traffic reset, one in 64. A client's checks
  stop at its first failed beat
  and start again at the next reset, because a failed job may read ahead of its
  stream. A second read engine runs SG jobs on the compressor source and the
  compressor destination walk, up to two open at a time on each, with lists of
  one to three entries. A quarter of the entries have length 0 and the others
  up to 200 bytes at any alignment, and a quarter of the jobs ask for up to 40
  bytes more than their entries hold. The SG checker (``abz_dma_rd_sg_sva``)
  follows both clients through every job, and the plain-buffer checks bound
  onto that engine stop at a client's first SG job. After the mid-traffic
  reset one list beat in 16 fails, and data beats never fail. A run of
  ``make test-formal_sva`` completed 432 SG streams and 519 SG walks, 78 of
  them on short lists and 88 on failed list beats. The test fails with fewer
  than 50 of each kind of job or with no short or failed list.
* The top-level testbench compiles ``abz_cmd_sva`` and its bind file, so the
  completion record checks run in every top-level test. The checker learns the
  rings from the register writes, takes each job's ``job_id`` from its
  descriptor read and prints the number of records it compared when the test
  ends. The tests ``queue_errors`` (seed 17) and ``queue_disable`` (seed 15)
  passed with it and compared 15 and 5 records after their last reset.
  ``ring_wrap`` and ``axi_errors`` passed with an earlier version that
  required the queue to be enabled in the cycle of the record request itself.

Method
~~~~~~

A FIFO or skid buffer is checked with a tracked word. At a free choice of
the solver one pushed word is marked and its value is stored. The harness
counts the words ahead of it and asserts that the word leaves the block with
the stored value exactly when that count reaches zero. Because the marked
word can be any word, this proves that no word is lost, duplicated or
reordered. A separate counter of pushes and pops checks the count output and
the ready and valid flags.

The write engine harness tracks every AW handshake in a queue of address,
length and ID. It checks each W beat against the burst at the head of the
queue (``WLAST``, beat address) and against the destination that the job
named (strobes).

The read engine harness keeps the open jobs of each source client and walks a
cursor through each job's buffer. Every AR handshake of the client must start
at the cursor's beat and end where the buffer or the 128-byte block ends,
whichever comes first, so the bursts of a job are in order, complete and as
long as the block allows. The stream of a job must carry exactly the job's
length, in full beats except the last. A memory model answers the bursts of
each ID in AR order, with ``RLAST`` on the last beat. In the data proof it fills each byte
with a mark made from the byte address and the ID, and the harness compares
every delivered byte with the mark of the buffer byte at that stream offset.
This shows that each byte reaches its own client, once and in order, across
the byte rotation of unaligned buffers. The mark is one bit per byte, which
keeps the 256-bit data path small in the model. The simulation checker uses a
full byte.

The dictionary tasks (``dma_rd_dict.sby``) run the same harness with the
decompressor's dictionary client (ID 7) in place of the decompressor source,
and give compressor source jobs a free dictionary. The tracker follows such a
request as two jobs, the dictionary and then the source, so the burst order,
job end and data proofs cover the dictionary client and a source stream behind
its dictionary. Their flight task checks the client's own limit of 8 bursts
from AR handshake to ``RLAST``, and their shape task allows only ``ErrNone``
and ``ErrDictRead`` on a dictionary stream with failed beats. In a copy of the
RTL with the limit of 8 removed, the flight proof failed at step 12.

The limit of 16 reads in flight is checked in its own task, in which the
memory model withholds every R beat. Reads then pile up until a limit stops
them, and with two source clients of 2 KiB buffers the limit of 16 is the
first one met.

Progress is counted in cycles in which a client with an open job neither took
a request nor delivered a beat, leaving out cycles in which it waited on its
environment: its consumer not ready, AR not ready, or no R beat while a burst
is in flight. The count must stay below 16 in the formal proof, where the
compressor source runs alone, and below 100 in simulation, where the reads of
the other clients can be served first (up to 16 bursts of 4 beats).

The scatter-gather harness drives SG jobs into one client of the read engine
at a time, either the compressor source, whose stream it checks, or the
compressor destination walk, whose extents leave the engine at its ports.
Memory holds two sets of three entries, one for even and one for odd jobs,
placed one after another from a free base address of any byte alignment. Every
other byte of a list beat, the reserved bytes of each entry included, is a free
value in every cycle. A job names one to three consecutive entries of its set,
so its list can start at any entry, and its list lies in an address region
given by its job number modulo 8. Entry addresses, entry lengths and job
lengths are free, which covers entries of length 0, entries that start and end
anywhere in a beat, lists that end before the job's length and a length that
ends inside an entry.

The SG tracker keeps the entries of each open job and maps every stream offset
to the entry and the address it falls in, skipping entries of length 0. Each
stream byte must equal the mark of that address, and each extent must start at
the next such address and stay inside its entry. A job must end at its length
without error, at the sum of its entries with ``ErrSgShort`` when they fall
short, or with ``ErrSgRead`` when a failed list beat held part of an entry
that the walk needs (every entry up to the one that reaches the length). A
failed beat that holds only later entries must leave the result unchanged.
Every beat but the last must be full.

Each list read is checked in the cycle it is first presented. It must carry
only beats that hold bytes of its own job's list, and it must not belong to a
job that has not been requested yet. For the destination walk it must also not
belong to a later job while an earlier one still has extents to hand over. A
read of an older job may be presented after that job has ended, because an AR
request that waits for the channel cannot be withdrawn. Such a read is accepted
without a check once the job has left the tracker.

SG progress counts the cycles in which a walk with an open job neither took a
request, presented or received a read, nor delivered a beat or an extent,
leaving out the same environment stalls as above. It counts reads as moves,
because the first stream beat of a job comes more than 16 cycles after the
request (list read, entry parse, data read and packing). Only reads of the
walk's own IDs count. The count must stay below 16 in the formal proof and
below 100 in simulation, where the reads of the other SG client can be served
first.

The command processor harness programs the registers through the AXI4-Lite
port, answers descriptor reads with descriptors whose ``job_id`` names the
queue and the job's position in that queue since it was enabled, and models
the datapaths and the write engine as in-order responders with free timing
and free errors. It keeps, per queue, the index of the next record owed. A
record request must address the CQ slot of that index, a record must carry
that job's ``job_id``, ``qid``, ``sq_head`` and phase, and the index advances
only on a successful write. A failed record write therefore has to be written
again to the same slot with the same contents. A new record request is allowed
only while its queue is enabled, not in its error state and has no other
record outstanding. Because every dispatched job owns the next index, no job
gets two records and none is skipped.

The dispatch proof (``cmd_flight.sby``) cuts the command processor down to two
queue blocks, the load block, the dispatch block with its schedulers and the
completion block with four tags (``Tags 4``). The register file and the
descriptor fetch are left out, and the harness drives their outputs itself and
answers the state block reads. It counts a job as in flight from its dispatch
until the write response of its record without error, or until the completion
block discards its record. It keeps, per tag, the queue of the job, its place
in the queue's dispatch order, its flags and the record or state block writes
it has asked for. Its checks are written in the harness only. In simulation
the concurrent checker ``abz_cmd_sva`` states the stream rule, the state block
rule and the record checks on the whole block. The checks are:

* A job with ``cont`` or ``more`` is dispatched only while no job of its
  queue is in flight, and it reaches its datapath in the next cycle with its
  flags, as the only job of its queue in flight.
* A state block is read only for a queue with no job in flight, at that
  queue's context address and one read at a time.
* Dispatch takes a tag that is not in flight and names a present queue.
* One record or state block write is open at a time on the record port. A
  record is requested only for the oldest job in flight of its queue, once
  until its write fails, with no other record of the queue outstanding, and
  at the CQ slot that the job's place since the last enable gives. The
  record carries that job's ``job_id`` and ``qid``. A state block is
  requested only for a save job that is not local, once, before its record,
  at its queue's save address.
* A job leaves flight exactly once, on a written record or a discard, always
  the oldest of its queue, and never both in one cycle.

The prove task is unbounded. For k-induction every check must follow from any
run of states that satisfy all checks, so the harness states as assertions,
proved with the others, how its view ties to the RTL. A tag in flight is in
use in the tag table with the same queue, local and save flags and the slot
that its place implies, and its tag table word holds its ``job_id`` and, for a
save job, its save address. Each queue's order FIFO holds the queue's tags in
flight in dispatch order and counts them, and its CQ reservation equals the
number of jobs it dispatched since it was last enabled. The record stage holds
at most one write, for the oldest job of its queue and complete, with the tag
table's record and state block flags set as the harness expects and the word
it read for the job. Each queue owes at most one write response, and a result
that a unit owes belongs to a job in flight of that unit's direction that has
not had it yet. While the load block reads for a queue, that queue's head is
an unloaded cont job without a descriptor error, no descriptor read of the
queue is pending, the queue has no job in flight, and it stays enabled with
its head or stays disabled. With these, induction closes at depth 2. The same
proof with eight tags (``-G Tags=8``) passed in 243 s of CPU time, and one
with 16 tags was stopped after 15 minutes without a result, so the task uses
four tags. A cover task shows that the harness reaches the cases the checks
are about.

Four copies of the RTL, each with one fault, were run against the same harness
as a bounded check to depth 14, and each failed. A queue block that dispatches
a stream job without waiting for its queue to be idle failed the stream check
at step 8. A completion block that also drops a job after a failed record
write failed the tag check at step 11. A load block that reads the state block
of a cont head whose queue cannot dispatch it failed the state block check at
step 9. A completion block that flips a bit of the ``job_id`` in the record of
a save job whose context write failed broke the record check at step 11.

Where a proof is bounded, the depth is the number of clock cycles from reset
that the solver covers. The depths are small, so the simulation checkers carry
most of the weight for long traffic:

* Write engine: a job needs about 8 cycles from its request to its first W
  beat, and a cover task shows that a partly strobed W beat and a four-beat
  burst are both reached within the bound.
* Read engine: the first AR handshake can come 4 cycles after reset. A trace
  of the data proof delivered its first data beat at cycle 11, so the job-end
  and data proofs at depth 12 see only the first beats of a job, and the burst
  order proof at depth 10 sees the first few bursts. No cover run shows that
  16 bursts in flight are reached within depth 22. In the dictionary tasks,
  the cover run at depth 22 reaches 8 dictionary bursts in flight, a failed
  dictionary and a source stream that follows its dictionary.
* Read engine with SG lists: a list read can be presented 5 cycles after
  reset. The cover run of a destination walk (depth 14) reaches the end of a
  job with bytes from two entries at cycle 12, the same on a short list at
  cycle 13, a failed-list end at cycle 11 and a list read of a second job at
  cycle 5 (after a first job of length 0). The extent proof at depth 14
  therefore sees the extents of the first job or two only. A source stream
  needs longer, because its data is read only after its list. Its cover run
  (depth 20) reaches a list read of a second job at cycle 6, a failed-list end
  at cycle 14 and an end without error that carries bytes at cycle 19. No
  stream that carries bytes and then ends on a short list is reached within
  depth 20, and no stream beat that carries bytes of a second entry either. A
  cover of such a beat, run during development to depth 22 with the list base
  fixed at 0x37 and no failed beats, was not reached by cycle 20 (cycle 21 did
  not finish). The data proof therefore checks the bytes of the first entry
  that is not empty, after any empty entries before it, and the order of the
  later entries is checked by the extent proof and in simulation.
* Command processor: the first record write ends 25 cycles after reset at the
  earliest, because the registers must be written first. Depth 27 reaches the
  first record of a queue and a disable in the same cycle as a record is
  chosen (see `Same-cycle disable`_), but not a parked record written again after
  ``Q_ERR_CLEAR``. A separate run of the same harness to depth 34, outside
  ``make formal``, also passed (544 s), but no cover run shows that it reaches
  a written-again record. Parked records, disables and record write errors
  are checked by the concurrent version in the top-level tests.
* Command processor cut: its prove task is unbounded. Its cover run (depth 22)
  reaches a failed descriptor read of an enabled queue at cycle 4, a cont job
  that completes without a datapath on a failed load at cycle 5, a discard at
  cycle 6, a stream job dispatched while the other queue has a job in flight
  at cycle 7, two jobs of one queue in flight at cycle 9, a stream job that
  follows a retired job of its queue at cycle 11, a failed record written
  again after ``Q_ERR_CLEAR`` at cycle 15, a cont job that fails with
  ``DICT_READ`` on a failed state block read at cycle 19 and a cont job that
  enters its datapath after its state block passed at cycle 20.

Environment
~~~~~~~~~~~

The harnesses constrain their inputs to legal traffic only:

* Reset is asserted in the first cycle and never again.
* Requests, extents and stream beats hold their valid and payload until they
  are taken. Stream beats carry 32 bytes except the last.
* Write engine: only the compressor output client is active, it runs one job
  at a time with a single extent, addresses lie below 1 MiB and lengths below
  4 KiB. B responses come only for bursts whose last W beat has been sent,
  with any response code.
* Read engine: only the two source clients are used, with plain buffers below
  8 KiB, so buffers can cross a 4 KiB line. Each client has at most two jobs
  open. Lengths are below 256 bytes, or below 4 KiB in the shape and
  in-flight proofs. Only the shape proof has failed R beats. The progress
  proof runs the compressor source alone. R beats come only for bursts in
  flight on their own ID, in AR order per ID, with any interleaving of the
  two IDs.
* Read engine with dictionaries: as above, with the dictionary client in
  place of the decompressor source, so the two are never present together.
  Only the shape and cover tasks have failed R beats.
* Read engine with SG lists: the engine is built without the descriptor fetch
  and the decompressor clients (``SqeRead 0``, ``DecompRead 0``, and
  ``DstWalks 0`` in the source proofs). Only the compressor source or only the
  compressor destination walk is used, with at most two jobs open. Entry
  addresses are below 256, entry lengths below 32 and job lengths below 128.
  List beats may fail in every proof but the data and progress proofs, and
  data beats never fail. The data and end proofs fix the list base to one of
  four values (0x00, 0x09, 0x37 and 0x6c), so that lists start aligned, inside
  a beat and across a 128-byte block, because with a free base the solver time
  grows too fast for their depth.
* Command processor: the full-size block (8 queues, 16 tags) runs with queues
  0 and 1 only, both with four-entry rings. The harness writes only these
  registers: ``CTRL``, and per queue ``Q_CTRL``, ``Q_SQ_SIZE`` and
  ``Q_CQ_SIZE`` (always 2), the SQ and CQ bases (queue 0 at 0, queue 1 at
  0x1000, written together), ``Q_SQ_TAIL``, ``Q_CQ_HEAD`` and
  ``Q_ERR_CLEAR``. Descriptors are no-operation, compress, decompress or
  invalid, and a descriptor read, a datapath result, an output write or a
  record write may fail.
* Command processor cut: two queues with four-entry rings, CQ bases 0 and
  0x1000, and free weights. Register writes reach either queue one a cycle:
  enable and disable, SQ and CQ doorbells from 0 to 7 (so also outside the
  ring), ``Q_INT_STATUS`` and ``Q_ERR_CLEAR``. ``CTRL.ENABLE`` is free. A
  wanted descriptor read can start at any time, one queue at a time, and ends
  once, with or without an error. A read without an error leaves a head of any
  opcode (no-operation, compress, decompress or invalid), with or without a
  field error and with any of ``cont`` and ``more``, whose wait flag is
  ``cont`` or ``more`` as the fetch block sets it. A head's ``job_id`` names
  its queue and the number of jobs the queue dispatched before it. A cont head
  names its queue's context and ``stream_seq`` 1, and a more head its queue's
  save address. A state block read returns two beats, and any beat may fail
  and then ends the read. The block is the valid block of either direction
  with ``seq`` 1, or that block with one bit changed. Datapath results, output
  write results and context write results come in any order, only for jobs
  their unit has taken, and each may fail. Record and state block writes take
  their beats only after their request, and their responses come after the
  last beat, in any order, and may fail. Every ready input is free.

Note that the write engine data path is outside its formal model. ``WDATA``
is left out of the formal hold check, so the solver does not have to carry the
256-bit byte rotation. The concurrent version checks ``WDATA`` as well.

The read engine and command processor models are simplified by Yosys before
the solver runs (``flatten``, ``opt -full``, ``memory_map``). This removes
the memory bits that the reduced environment never writes with a varying
value, and it gives them the value they are written with instead of a free
start value. A read of such a bit before its first write would therefore go
unnoticed in these proofs.

The dispatch proof also splits every multi-bit cell into single bits
(``splitcells``) and removes the bits that no check reads, such as the data
fields of the held requests and of the tag table. This changes no result,
because a removed bit has no path to a check, and it cut the CPU time of the
prove task under yices from 328 s to 150 s. The prove task runs bitwuzla,
which needed 35 s for the same model.

Results
~~~~~~~

The times below are wall-clock times of one ``make formal`` run with two
parallel jobs (``FORMAL_JOBS=2``), on a machine shared with other work whose
load average stayed between about 10 and 16 (6 cores) during the run. The
whole run of 23 tasks took 746 s, most of it in the read engine tasks. On an
idle machine it takes less. The depths were chosen from this and earlier runs,
and each extra cycle of depth roughly doubles the solver time. The SG data
proof is the longest task. A second run of the same files took 632 s in all
and 175 s for that task.

.. list-table::
   :header-rows: 1
   :widths: 16 44 18 10 12

   * - Block
     - Property
     - Proof
     - Result
     - Time
   * - ``abz_fifo`` (depth 3 and 4, 8-bit words)
     - Tracked word leaves intact and in order. Count equals pushes minus
       pops, never exceeds the depth, and sets ``in_ready_o`` and
       ``out_valid_o``
     - Unbounded, abc pdr
     - Proved
     - 1 s, 3 s
   * - ``abz_skid`` (8-bit words)
     - Tracked word leaves intact and in order. At most two words held, a
       slice holding fewer than two accepts, output holds while stalled
     - Unbounded, abc pdr
     - Proved
     - 0 s
   * - ``abz_rr_arb`` (4 and 7 requesters)
     - Grant is one-hot, only to a requester, present whenever a request is,
       and matches ``gnt_idx_o``. A held request is granted after at most N-1
       advances to others
     - Unbounded, abc pdr
     - Proved
     - 0 s, 2 s
   * - ``abz_dma_wr``
     - AW is aligned, INCR, 32-byte beats, at most 4 beats, inside one 128-byte
       block and so never across 4 KiB. W follows its AW, ``WLAST`` is set
       exactly on the last beat. AW and W hold while stalled
     - Bounded, abc bmc3, depth 14
     - Proved to depth 14
     - 37 s
   * - ``abz_dma_wr``
     - Every strobed byte lies inside the destination, and each beat address
       is above the previous one (no byte written twice)
     - Bounded, abc bmc3, depth 11
     - Proved to depth 11
     - 34 s
   * - ``abz_dma_wr``
     - Cover: a partly strobed W beat and a four-beat burst
     - Cover, smtbmc yices, depth 10
     - Reached
     - 35 s
   * - ``abz_dma_rd`` (two source clients, lengths below 4 KiB, failed beats)
     - AR is aligned, INCR, 32-byte beats, at most 4 beats, inside one
       128-byte block and so never across 4 KiB, and carries the ID of a
       client in use. AR holds while stalled
     - Bounded, abc bmc3, depth 14
     - Proved to depth 14
     - 35 s
   * - ``abz_dma_rd`` (as above, R withheld)
     - At most 16 bursts in flight from AR handshake to ``RLAST``
     - Bounded, abc bmc3, depth 22
     - Proved to depth 22
     - 44 s
   * - ``abz_dma_rd`` (compressor source alone, lengths below 256 bytes)
     - A client with an open job takes a request or delivers a beat within
       16 cycles in which its environment does not stall it
     - Bounded, abc bmc3, depth 24
     - Proved to depth 24
     - 62 s
   * - ``abz_dma_rd`` (two source clients, lengths below 256 bytes)
     - Each AR of a client starts at the next beat of its oldest unread job
       and ends at the end of the block or of the buffer
     - Bounded, abc bmc3, depth 10
     - Proved to depth 10
     - 88 s
   * - ``abz_dma_rd`` (as above)
     - Each delivered beat belongs to an open job, carries no error, is full
       unless last, and the last beat ends the job at exactly its length
     - Bounded, abc bmc3, depth 12
     - Proved to depth 12
     - 45 s
   * - ``abz_dma_rd`` (as above)
     - Every delivered byte equals the mark of the buffer byte at its stream
       offset, read with the client's own ID
     - Bounded, abc bmc3, depth 12
     - Proved to depth 12
     - 96 s
   * - ``abz_dma_rd`` (SG, compressor destination walk alone, failed list
       beats)
     - Every list read is aligned, INCR, 32-byte beats, at most 4 beats and
       inside one 128-byte block, carries only beats of its own job's list and
       never belongs to a later job while an earlier one still has extents to
       hand over
     - Bounded, abc bmc3, depth 24
     - Proved to depth 24
     - 103 s
   * - ``abz_dma_rd`` (as above)
     - Each extent starts at the next list byte, skipping entries of length 0,
       and stays inside its entry and the job's length. The last extent ends
       the job at its length without error, at the sum of its entries with
       ``ErrSgShort``, or with ``ErrSgRead`` after a failed beat that held an
       entry the walk needs
     - Bounded, abc bmc3, depth 14
     - Proved to depth 14
     - 165 s
   * - ``abz_dma_rd`` (as above)
     - Cover: ends with bytes from two entries, without error and on a short
       list, an end on a failed list beat and a list read of a second job
     - Cover, smtbmc yices, depth 14
     - Reached
     - 46 s
   * - ``abz_dma_rd`` (SG, compressor source alone, failed list beats)
     - Every list read is aligned, INCR, 32-byte beats, at most 4 beats and
       inside one 128-byte block, and carries only beats of its own job's list
     - Bounded, abc bmc3, depth 24
     - Proved to depth 24
     - 110 s
   * - ``abz_dma_rd`` (SG, compressor source alone, four list bases, no
       failed beats)
     - Every delivered byte equals the mark of the memory byte that its stream
       offset names in the list, with entries of length 0 skipped
     - Bounded, abc bmc3, depth 20
     - Proved to depth 20
     - 220 s
   * - ``abz_dma_rd`` (SG, compressor source alone, four list bases, failed
       list beats)
     - Each delivered beat belongs to an open job and is full unless last. The
       last beat ends the job at its length without error, at the sum of its
       entries with ``ErrSgShort``, or with ``ErrSgRead`` after a failed beat
       that held an entry the walk needs
     - Bounded, abc bmc3, depth 19
     - Proved to depth 19
     - 102 s
   * - ``abz_dma_rd`` (SG, compressor source alone, no failed beats)
     - A walk with an open job takes a request, presents or receives a read or
       delivers a beat within 16 cycles in which its environment does not
       stall it
     - Bounded, abc bmc3, depth 24
     - Proved to depth 24
     - 102 s
   * - ``abz_dma_rd`` (SG, compressor source alone, failed list beats)
     - Cover: an end that carries bytes without error, an end on a failed list
       beat and a list read of a second job
     - Cover, smtbmc yices, depth 20
     - Reached
     - 49 s
   * - ``abz_dma_rd`` (dictionary client in place of the decompressor
       source, compressor source jobs with dictionaries, lengths below 256
       bytes)
     - Each AR of a client starts at the next beat of its oldest unread job,
       a dictionary counting as a job ahead of its source, and ends at the
       end of the block or of the buffer
     - Bounded, abc bmc3, depth 10
     - Proved to depth 10
     - 79 s
   * - ``abz_dma_rd`` (as above)
     - Each delivered beat belongs to an open job, is full unless last, and
       the last beat ends the job at exactly its length
     - Bounded, abc bmc3, depth 12
     - Proved to depth 12
     - 60 s
   * - ``abz_dma_rd`` (as above)
     - Every delivered byte, dictionary bytes included, equals the mark of
       the buffer byte at its stream offset, read with the client's own ID
     - Bounded, abc bmc3, depth 12
     - Proved to depth 12
     - 150 s
   * - ``abz_dma_rd`` (as above, R withheld)
     - At most 8 dictionary client bursts in flight from AR handshake to
       ``RLAST``
     - Bounded, abc bmc3, depth 22
     - Proved to depth 22
     - 53 s
   * - ``abz_dma_rd`` (as above, lengths below 4 KiB, failed beats)
     - Burst shape as for the two source clients, and a dictionary stream
       carries only ``ErrNone`` or ``ErrDictRead``
     - Bounded, abc bmc3, depth 14
     - Proved to depth 14
     - 38 s
   * - ``abz_dma_rd`` (as above)
     - Cover: 8 dictionary bursts in flight, a failed dictionary and a source
       stream behind its dictionary
     - Cover, smtbmc yices, depth 22
     - Reached
     - 35 s
   * - ``abz_cmd`` (full size, queues 0 and 1 with four-entry rings)
     - A record request addresses the CQ slot of the next record its queue
       owes, only while the queue is enabled, not in its error state and
       without another record outstanding. The record carries that job's
       ``job_id``, ``qid``, ``sq_head`` and phase. Records advance only on a
       successful write
     - Bounded, abc bmc3, depth 27
     - Proved to depth 27
     - 92 s
   * - ``abz_cmd_queue``, ``abz_cmd_load``, ``abz_cmd_dispatch`` and
       ``abz_cmd_cpl`` (two queues with four-entry rings, four tags, failed
       transfers, disables)
     - A job with ``cont`` or ``more`` is dispatched only while no job of its
       queue is in flight and enters its datapath alone in its queue. A state
       block is read only for a queue with no job in flight. Each job
       leaves flight once, on a written record or a discard, oldest first.
       Records are requested for the oldest job only, once until a write
       fails, at the slot reserved for it, and carry its ``job_id`` and
       ``qid``. State blocks go only to the save address of save jobs, before
       their record
     - Unbounded, smtbmc bitwuzla, k-induction at depth 2
     - Proved
     - 56 s
   * - As above
     - Cover: the nine cases listed under the depths above
     - Cover, smtbmc yices, depth 22
     - Reached
     - 53 s
   * - ``abz_lz_window_lane`` (full window size, lane 3, RAM read data free)
     - A walk takes at most its depth of steps, walk cycles and compares. Every
       walk step lies 1 to ``room`` bytes back, every deep compare and every
       deep result of non-zero length 1 to 16,368 bytes back. A walk holds the
       advance and the window write, and its depth, room and mode stay fixed
     - Bounded, abc bmc3, depth 72
     - Proved to depth 72
     - 8 s

The two rows of the command processor cut were timed by
``dv/formal/run_formal.sh``, the script of ``make formal``, with
``FORMAL_JOBS=1`` on a copy of the tree whose ``dv/formal`` held only
``cmd_flight.sby``, while other work kept the load average near 16. The run
took 111 s, and the tasks took 44 s and 43 s of CPU time.

The six dictionary rows were timed in a run of ``make formal`` at 11ba42d
with four parallel jobs on a busy machine, in which all 29 tasks passed in
487 s. ``make formal`` at bb0bf32 (three parallel jobs) passed all tasks in
722 s, the dictionary tasks in 49 to 224 s each.

The dictionary client is outside the progress proof, because it may wait as
long as the compressor source has work. The simulation checker's progress
bound for it counts only cycles in which the compressor source has no open
job, and the checker stops following a client that opens more than two jobs
at once. The command processor's harness sends no descriptor with a
dictionary, so the dictionary checks of the descriptor are covered by the
``bad_desc`` and ``dict_errors`` simulations only. The decompressor has no
formal harness, and of the match finder only one window lane has.

The window lane proof (``lz_walk.sby``) runs the lane at the product's window
size of 16 KiB, so the distance, link, room and step widths are those of the
product. Only the lane's four RAMs are cut, and their read data is free in
every cycle, which covers any window contents and any link. The harness drives
the lane as the window does: the depth is 4, 8, 16 or 32, ``room_i`` is at
most 16,368, a walk starts 1 to ``room_i`` bytes back, a deep continuation
lies 1 to 16,368 bytes back, and the advance is held while the lane walks, as
the match finder top holds it on ``walk_busy_o``. These drive rules of the
window and the top are not proved here. Depth 72 covers two walks of depth 32
after reset. An unbounded proof did not close. abc pdr ran 8 minutes on the
lane, and on the whole window, without a result, and k-induction at depth 40
(smtbmc yices) failed its induction step, so the proof is bounded. The time was
measured by ``dv/formal/run_formal.sh`` with ``FORMAL_JOBS=1`` on a copy of the
tree whose ``dv/formal`` held only ``lz_walk.sby`` (8 s of CPU time). The
concurrent version (``abz_lz_walk_sva``) is bound onto a lane of window size
256 in ``make test-formal_sva``, which draws random walks with links of up to
40 bytes. The test fails with fewer than 200 walk steps past the first.

Same-cycle disable
~~~~~~~~~~~~~~~~~~

The bounded run of ``abz_cmd`` found that a record chosen in the cycle in which
``Q_CTRL.ENABLE`` is cleared is still written, and that its request reaches the
write engine one cycle after the write response of the disable. The interface
specification (Disabling a queue) now states this outcome, and both checkers
accept it because they take the enable from the cycle of the request or the one
before.

Coverage
--------

Coverage is measured in Verilator over the whole regression: every unit testbench under
``dv/unit/`` and every top-level test in ``dv/tb/tests.list``, each with its listed seed. The
testbenches are built with the options of ``make test`` and two more, ``--coverage-line`` and
``--coverage-user``. Each run writes its own data file. The files are merged with
``verilator_coverage`` and scored per RTL unit, which is one folder under ``rtl/`` (for example
``rtl/inflate/``). Code under ``dv/`` is not instrumented (``dv/coverage/rtl_only.vlt``), so it
adds no counters to the simulations and no points to the data.

The target is 90% of the lines and 90% of the branches of every unit, with every cover point
in the RTL hit at least once. A unit below the target is reported as missed, with its gaps
named below. Nothing is excluded to reach the figure.

Running coverage
~~~~~~~~~~~~~~~~

``make test`` builds every testbench with ``--coverage-line`` and ``--coverage-user`` and
leaves one data file per run in ``build/coverage/data``. ``make coverage`` then merges and
judges that data with ``dv/coverage/run_coverage.sh``, and runs ``make test`` first if the data
is missing or older than a simulation source. The script prints the table per unit, the
exclusions it applied and every cover point that was never hit. It exits non-zero if a run
left no data file, if an exclusion cannot be resolved, if a unit misses 90% of its lines or
branches, or if a cover point of the RTL or of the test plan (``dv/coverage/cover_points.txt``)
is not hit. The report files (``summary.txt``, ``gaps.txt``, ``cover_points.txt``,
``excluded.txt``, ``merged.dat`` and ``coverage.info``) are placed in
``build/coverage/report``.

Line and branch figures
~~~~~~~~~~~~~~~~~~~~~~~

Verilator places a line point on every block of procedural code and a branch point on every
arm of an ``if``, a ``case`` and a ``?:`` operator, also in continuous assignments. Each point
records the source lines it spans. An ``if`` without an ``else`` still has two arms, and each
``case`` item, ``default`` included, is one arm.

The two figures are separated as follows.

* A line is counted when a line or branch point spans it, and it is hit when any of those
  points was hit. Declarations, instantiations and continuous assignments without a ``?:``
  carry no point and are not counted, so the line total of a unit is far below its file length.
  ``rtl/top/`` and ``rtl/pkg/`` contain no such code and do not appear in the table.
* A branch is one arm, identified by file, line, column and kind (``if``, ``else``, ``case``
  item, ``cond_then``, ``cond_else``). It is hit when its own point was hit.

Points of one source line in several instances or parameter sets are added together, so a
line or an arm counts as hit when any instance reached it. Note that the lcov file that
``verilator_coverage --write-info`` writes repeats each branch arm on every line it spans, once
per parameter set. Its branch totals are therefore not used.

Combinational blocks are evaluated once before reset, while the state registers still hold
their random initial values. A ``default`` arm of a complete ``case`` on a state register can
count as hit in this way. Such hits are left in the figures.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as the file, the exact
source text of the excluded line and the reason, separated by ``|``. A line that ends in
``begin`` excludes its whole block. The script finds the text when it starts and fails if the
text is missing or occurs more than once in the file, so an exclusion cannot slide onto
another line when the file is edited. Only code that no input can reach may be excluded, and
each entry must be checked again when its file changes.

.. list-table:: Current exclusions
   :header-rows: 1
   :widths: 30 25 45

   * - File
     - Excluded code
     - Reason
   * - ``rtl/enc/abz_enc_ctrl.sv``
     - ``default`` arm of the next-state ``case``
     - The state register is reset and only loaded from ``state_d``, which takes the fourteen
       listed states
   * - ``rtl/huff_tree/abz_huff_hdr.sv``
     - ``default`` arm of the next-state ``case``
     - The same, with six listed states
   * - ``rtl/dma/abz_dma_sg_walk.sv``
     - ``default`` arm of the next-state ``case``
     - The two-bit state register is reset and only loaded with the three listed states
   * - ``rtl/dma/abz_dma_wr_chan.sv``
     - ``default`` arm of the next-state ``case``
     - The four listed states use every encoding of the two-bit state register

Results
~~~~~~~

The figures below come from ``make coverage`` at commit ef93ea8, which ran the whole regression
first, over the 76 runs of the regression (seven unit testbenches, 66 top-level runs and
three runs of the macro build), all of which passed. The macro models under ``rtl/prim/asap7``
are not scored.

.. list-table:: Line and branch coverage per unit
   :header-rows: 1
   :widths: 16 22 22 10

   * - Unit
     - Lines
     - Branches
     - Verdict
   * - cksum
     - 81 / 82 (98.8%)
     - 35 / 38 (92.1%)
     - met
   * - cmd
     - 583 / 603 (96.7%)
     - 185 / 192 (96.4%)
     - met
   * - deflate
     - 18 / 18 (100.0%)
     - 6 / 6 (100.0%)
     - met
   * - dma
     - 652 / 652 (100.0%)
     - 228 / 232 (98.3%)
     - met
   * - enc
     - 633 / 635 (99.7%)
     - 191 / 192 (99.5%)
     - met
   * - huff_tree
     - 922 / 922 (100.0%)
     - 338 / 340 (99.4%)
     - met
   * - inflate
     - 1385 / 1385 (100.0%)
     - 452 / 458 (98.7%)
     - met
   * - integrity
     - 18 / 18 (100.0%)
     - 10 / 10 (100.0%)
     - met
   * - lz_match
     - 577 / 577 (100.0%)
     - 214 / 214 (100.0%)
     - met
   * - prim
     - 176 / 176 (100.0%)
     - 105 / 106 (99.1%)
     - met
   * - tok_buf
     - 261 / 261 (100.0%)
     - 74 / 74 (100.0%)
     - met
   * - top
     - 53 / 53 (100.0%)
     - 28 / 28 (100.0%)
     - met
   * - total
     - 5359 / 5382 (99.6%)
     - 1866 / 1890 (98.7%)
     -

``gaps.txt`` names every line and arm that was not hit. The largest gaps are in the command
processor (read-back of some per-queue registers, unmapped addresses, queue weight 0) and in
the decoder (input starvation inside a few header fields).

Cover points
~~~~~~~~~~~~

In the run at e38fcb5 the RTL contained 21 cover points, and the test plan listed the same 21.
``ListShort_C`` in ``abz_dma_sg_walk`` was not hit, because it requires the walk to reach
the end of a short list with no extent pending, and in every short list of the regression
the last extent was still waiting for its consumer. ``sg_walk`` now also gives a source and a
destination list of one 100-byte extent followed by 200 empty entries, and each of its two
seeds then hit ``ListShort_C`` twice (``make test-top`` on ``sg_walk`` alone, with coverage
data). The other 20 points were hit in the full run, among them ``ExtentsSkipped_C`` (12)
and ``WalkStopped_C`` (6).

``HdrRedecode_C`` in ``abz_inf_hdr`` was added later, so the test plan now lists 22 points, and
the run at 35d5f4a hit all 22 (the RTL holds 25, three of them outside the plan). The new point
counts the cycles in which the header parser drops waiting code-length symbols whose bits had
not all arrived. ``make test-inflate`` hits it 2,891 times, 2,837 of them in the batch of long
dynamic headers from a bursty source.

The test plan now lists 26 points. Four of them belong to preset dictionaries:

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Module
     - Cover point
     - Event
   * - ``abz_lz_unpack``
     - ``DictPadLanes_C``
     - The first dictionary group of a job leaves with pad lanes, because the
       dictionary's length is not a multiple of 8
   * - ``abz_lz_select``
     - ``MatchIntoDict_C``
     - A match is pushed whose distance reaches into the dictionary
   * - ``abz_inf_copy``
     - ``DictDiscarded_C``
     - A dictionary beat waits during a preload whose job's end token is
       already at the head of the token FIFO, so the beat is dropped unwritten
   * - ``abz_dma_rd``
     - ``DictLostArbitration_C``
     - The dictionary client requests the read port in a cycle in which the
       compressor source is granted it

``abz_dma_rd`` also holds ``DictFlightFull_C`` (8 dictionary bursts in flight), which the plan
does not list. Whether the four new points are hit over the whole regression has not been
measured yet.

Stream cover points
^^^^^^^^^^^^^^^^^^^

The test plan lists 43 points in the stream RTL, which brings it to 69. Four of them were
already in the RTL (``SaveOffset_C``, ``SyncAfterStored_C``, ``SyncCrossesByte_C`` and
``CtxSkipsBlock_C``) and 39 were added with commit 68f6816. A point for one ``CTX`` cause of a
state block counts only in a load in which that check is the only one to fail, because a field
that is damaged without a new CRC would otherwise be caught by the CRC check alone. The signals
that these points need are declared under ``ifndef SYNTHESIS``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 40 22

   * - Module
     - Cover point
     - Event
     - Hit by
   * - ``abz_cmd_queue``
     - ``StreamJobHeld_C``
     - A cont or more job at the head of its queue could be dispatched but for the jobs the
       queue has in flight
     - Every stream test
   * - ``abz_cmd_load``
     - ``CtxMagic_C``, ``CtxVersion_C``, ``CtxCrc_C``, ``CtxDirection_C``, ``CtxFraming_C``,
       ``CtxSeq_C``, ``CtxHistLen_C``, ``CtxEnded_C``
     - A state block fails on that check alone: magic, version, CRC, direction, framing,
       ``seq``, ``hist_len`` over the limit of the direction, and the ended flag
     - ``stream_errors``, and ``stream_decompress`` for ``CtxEnded_C``
   * - ``abz_cmd_load``
     - ``CtxBitCount_C``
     - A decompress state block fails on a ``bit_count`` over 7 alone
     - ``stream_errors``
   * - ``abz_cmd_load``
     - ``CtxCompressBits_C``
     - A compress state block fails on a ``bit_count`` other than 0 alone
     - ``stream_errors``
   * - ``abz_cmd_load``
     - ``LoadFullWindow_C``
     - A compress state block passes with a 16,384-byte history
     - ``stream_compress``, ``stream_verify``, ``perf_stream``
   * - ``abz_cmd_load``
     - ``LoadFullHistory_C``
     - A decompress state block passes with a 32,768-byte history
     - ``stream_decompress``, ``stream_errors``, ``perf_stream``, ``perf_stream_load``
   * - ``abz_cmd_load``
     - ``LoadReadFailed_C``
     - The read of a state block fails, which gives ``DICT_READ``
     - ``stream_errors``
   * - ``abz_cmd_cpl``
     - ``StateWriteFailed_C``
     - The write of a state block gets an error response
     - ``stream_errors``
   * - ``abz_dma_wr_ctx``
     - ``HistWriteFailed_C``
     - A history save completes with a write error
     - ``stream_errors``
   * - ``abz_lz_match``
     - ``SaveHoldsNextJob_C``
     - A group of the next job waits while a compress save has the window
     - Every stream test but ``stream_decompress`` and ``perf_stream``, unit testbench
       ``lz_match``
   * - ``abz_lz_save``
     - ``SaveOffset_C``
     - A save runs over more than one row from a history that does not start on a row
     - ``stream_compress``, ``stream_errors``, ``stream_verify``, ``stream_reset``,
       ``lz_match``
   * - ``abz_lz_save``
     - ``SaveCapOpenGroup_C``
     - A save is cut to 16,376 + *k* bytes with *k* from 0 to 7
     - ``stream_compress``, ``stream_errors``, ``stream_verify``, ``stream_reset``,
       ``lz_match``
   * - ``abz_lz_save``
     - ``SaveCapFullGroup_C``
     - A save is cut to 16,384 bytes after a full last group
     - ``stream_compress``, ``stream_verify``, ``perf_stream``, ``lz_match``
   * - ``abz_lz_save``
     - ``SaveCapFromHistory_C``
     - A job shorter than the window reaches the cap with the history it loaded
     - ``stream_compress``, ``stream_verify``, ``stream_reset``, ``perf_stream``,
       ``lz_match``
   * - ``abz_lz_save``
     - ``SaveFailedJob_C``
     - A failed more job sizes its save to 0 bytes
     - ``stream_errors``, ``lz_match``
   * - ``abz_lz_save_sum``
     - ``SumShortBeat_C``
     - The last beat of a saved history holds fewer than 32 bytes
     - ``stream_compress``, ``stream_errors``, ``stream_verify``, ``stream_reset``,
       ``lz_match``
   * - ``abz_lz_save_sum``
     - ``SumEmptySave_C``
     - A save of 0 bytes passes its one empty beat
     - ``stream_compress``, ``stream_errors``, ``lz_match``
   * - ``abz_deflate``
     - ``ContHistoryBad_C``
     - The primed history of a compress cont job differs from its state block (``CTX``)
     - ``stream_errors``
   * - ``abz_deflate``
     - ``ContHistoryReadFailed_C``
     - The history read of a compress cont job fails, so the compare is left out
       (``DICT_READ``)
     - ``stream_errors``
   * - ``abz_enc_ctrl``
     - ``ContSkipsHeader_C``
     - A zlib or gzip cont job starts its output without a framing header
     - Every stream test but ``stream_decompress`` and ``perf_stream_load``, unit testbench
       ``enc``
   * - ``abz_enc_ctrl``
     - ``ContTrailer_C``
     - The last job of a stream writes its trailer
     - Every stream test but ``stream_decompress`` and ``perf_stream_load``, ``enc``
   * - ``abz_enc_ctrl``
     - ``SyncAfterStored_C``
     - The sync block of a more job follows a stored block
     - ``enc``
   * - ``abz_enc_ctrl``
     - ``SyncCrossesByte_C``
     - The 3-bit header of the sync block crosses a byte boundary
     - Every stream test but ``stream_decompress``, ``enc``
   * - ``abz_enc_ctrl``
     - ``CtxSkipsBlock_C``
     - A compress cont job whose history failed its check skips a block that is not its last
     - ``enc``
   * - ``abz_inf_dec``
     - ``DecOpenLeftover_C``
     - A more job ends before a block header with 1 to 7 bits left
     - ``stream_decompress``, unit testbench ``inflate``
   * - ``abz_inf_dec``
     - ``DecOpenOnByte_C``
     - A more job ends on a byte boundary after a block
     - Every stream test but ``stream_compress``, ``inflate``
   * - ``abz_inf_dec``
     - ``DecOpenAfterHeader_C``
     - A more job ends before its first block header
     - ``stream_decompress``, ``stream_errors``, ``inflate``
   * - ``abz_inf_dec``
     - ``DecMoreEnded_C``
     - A more job meets the final block, so its context is marked ended
     - ``stream_decompress``, ``stream_errors``, ``inflate``
   * - ``abz_inf_dec``
     - ``DecMoreTruncated_C``
     - The input of a more job ends inside a block (``TRUNCATED``)
     - ``stream_errors``, ``inflate``
   * - ``abz_inf_dec``
     - ``DecContLeadBits_C``
     - A cont job starts with 1 to 7 leftover bits
     - ``stream_decompress``, ``inflate``
   * - ``abz_inf_copy``
     - ``ContHistoryBad_C``
     - The history of a decompress cont job differs from its state block (``CTX``)
     - ``stream_errors``, ``inflate``
   * - ``abz_inf_copy``
     - ``SaveHoldsNextJob_C``
     - Tokens of the next job wait behind a job end that waits for its save
     - ``stream_decompress``, ``stream_errors``, ``stream_reset``, ``perf_stream_load``,
       ``inflate``
   * - ``abz_inf_copy``
     - ``SaveFailedJob_C``
     - A failed more job starts a save of 0 bytes
     - ``stream_errors``, ``inflate``
   * - ``abz_inf_save``
     - ``SaveFullHistory_C``
     - A save of the whole 32,768-byte history
     - ``stream_decompress``, ``stream_errors``, ``perf_stream``, ``perf_stream_load``,
       ``inflate``
   * - ``abz_inf_save``
     - ``SaveWraps_C``
     - A save of the whole history whose extent crosses the end of the history RAM
     - ``stream_decompress``, ``stream_errors``, ``perf_stream``, ``perf_stream_load``,
       ``inflate``
   * - ``abz_inf_save``
     - ``SaveEmpty_C``
     - A save of 0 bytes sends its one empty beat
     - ``stream_decompress``, ``stream_errors``, ``inflate``

The hits come from the seven stream entries of ``dv/tb/tests.list`` (``make test-top`` with
``TOP_TESTS`` naming them) and the unit testbenches ``lz_match``, ``enc``, ``inflate`` and
``dma_wr``, run at 68f6816. ``dv/coverage/run_coverage.sh`` on their data found every one of the
43 points hit. The RTL now holds 73 points, four of them outside the plan. You can rerun the
check the same way, but note that the script then also reports the runs that left no data and
the points outside streams that those runs do not reach (eight in this run), so it exits
non-zero. ``make coverage`` over the whole regression has not been run with these points.

Not measured
~~~~~~~~~~~~

Toggle and expression coverage are not collected. Coverage of the formal testbenches under
``dv/formal/`` is not merged, and the gate-level run is not measured.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 68 deliberate one-line faults, each a test bug applied to a
copy of the tree and never a switch in the design. The first 30 rows were drawn once by
``dv/mutants/draw_mutants.py`` with ``shuf`` over the RTL lines that carry an operator, half of
them in control logic. Ten rows were added by the same script over the command processor,
the token buffer, the checksum unit, the verify path and the integrity manager, two per unit.
Each draw was committed before any of its rows ran. Each row names the file, the line, the old
and the new text and the test that must fail. Later draws only add rows, and a row leaves the
table only if it does not build or its line is gone. A row whose line has moved is applied at
the one place its old text occurs, and four rows follow their line into a new form with the
same operator change: M10, M14 and M37 into retimed code, M22 into the hash line as the
match finder's size parameters rewrote it, and M40 into the injection loop whose bound the deep
match mode renamed from ``NumMemIds`` to ``NumInjIds``. M12 (the hash table's uncorrectable
event) and M14 (its forwarding from the group two ahead) left the table when the deep match mode
rewrote those lines of ``abz_lz_table`` for its passes, and the line numbers of the other rows
were moved to the lines that now hold their old text. The stream RTL left the old text of M26, M30 and M33
in more than one place in its file, so that fallback no longer applies to them, and their line
numbers were moved to the lines that now hold them. Draws after the first 40 rows pass over
simulation-only code (``ifndef SYNTHESIS`` blocks and assertion and cover statements). The rows
drawn before that rule, M26 and M30 among them, stay.

Rows M41 to M50 cover the preset-dictionary feature. They were drawn by the same script with
``--since 935b742``, which keeps only the lines added or changed since the commit before the
feature, over the match finder, the compressor top, the encoder, the decompressor, the read
engine, the command processor and the verify path, at least one row each. ``--test`` named the
catching test of each unit for that draw: the ``lz_match``, ``inflate`` and ``dma_rd`` unit
testbenches, and ``dict_compress``, ``dict_errors`` and ``dict_verify`` at the top. M41 lets the
encoder issue a zlib header with its DICTID while the output queue is full. It survived
``dict_compress`` until that test gained zlib dictionary jobs writing incompressible data through
destination lists of 160 short pieces, which fill the output queue at the next job's header.
``IssueOnlyWithRoom_A`` in the encoder then fails.

Rows M51 to M61 cover streams across jobs. They were drawn by the same script with ``--since
f335484`` over the lines that the stream feature added or changed, in the checksum unit, the
compressor top, the encoder, the decompressor, the match finder, the write engine and the
command processor. M51 turned the checksum unit's seed load into a comparison, which does not
build, and was removed. The table gives the catching test of each other row and its outcome.
M52 lets a double-bit error in a saved window word fail only a compress job that already has
an error. It survived ``stream_compress``, which injects no ECC error. ``ecc`` now compresses a
more job of one group, so that only the history save reads the window word that takes the
injection, and that job must end with ``ECC_UNCORR``, which kills M52. M56 leaves the
decompressor's history save waiting. The ``inflate`` unit testbench caught it only through its
watchdog at 20,000,000 cycles, 3,479 s into the run and close to the time-out of 3,600 s, so the
row names ``stream_decompress``, which fails once no record has arrived for 400,000 cycles.

.. list-table:: Rows over streams across jobs
   :header-rows: 1
   :widths: 8 16 46 16 14

   * - Row
     - Module
     - Fault
     - Test
     - Outcome
   * - M52
     - ``abz_deflate``
     - An uncorrectable saved window word fails only a job that already has an error
     - ``top:ecc``
     - killed
   * - M53
     - ``abz_deflate``
     - The save result is taken whenever the job in front saves, even before its record is taken
     - ``top:stream_compress``
     - killed
   * - M54
     - ``abz_enc_ctrl``
     - A job starts when either its bank is full or its stream entry is present
     - ``unit:enc``
     - killed
   * - M55
     - ``abz_inf_copy``
     - The DICTID is compared when the stream sets no FDICT, and after the job has failed
     - ``unit:inflate``
     - killed
   * - M56
     - ``abz_inf_copy``
     - The history save waits for a history write in flight instead of for none
     - ``top:stream_decompress``
     - killed
   * - M57
     - ``abz_lz_save``
     - A save counts the job as failed only when an earlier group and the last group both failed
     - ``unit:lz_match``
     - killed
   * - M58
     - ``abz_dma_wr``
     - The absent compressor context client asks to drop its bursts
     - ``unit:dma_wr``
     - proved equivalent
   * - M59
     - ``abz_cmd``
     - ``STATUS.QUIESCENT`` is set whenever AXI is idle
     - ``top:stream_errors``
     - killed
   * - M60
     - ``abz_deflate``
     - The history check of a cont job fails when the Adler-32 values match
     - ``top:stream_compress``
     - killed
   * - M61
     - ``abz_enc_ctrl``
     - A zlib or gzip header is written at the start of every job, cont jobs and raw framing
       included
     - ``unit:enc``
     - killed

Rows M62 to M71 cover the deep match mode. They were drawn by the same script with ``--since
ef8e3c7`` over the lines that the mode added or changed, with the ``lz_match`` unit testbench as
the catching test of the match finder and deep top-level tests or the ``enc`` unit testbench for
the other units. All ten fell in the match finder, five in control logic. M62 keeps a walk going
after a compare that reaches its lane's bound, which changes no token, only the cycles of a walk
and whether its link counts as used. It survived until the ``lz_match`` testbench gained the
link-use cases, which inject an error into a link that only such a step reads and expect no
event. M63 marks every valid window read as corrected. The ``lz_match`` testbench does not count
corrected bytes words of clean jobs, so the row names ``ecc``, whose counter checks catch it.
``MUTANT_ONLY="M62 M63 M64 M65 M66 M67 M68 M69 M70 M71" make mutants`` on the first draw killed
seven rows. After the link-use cases and the change of M63's test, M62 and M63 were killed, and
the two equivalence files of M68 and M70 were each run on their kept mutant copies, where they
passed in about 300 s of CPU time.

.. list-table:: Rows over the deep match mode
   :header-rows: 1
   :widths: 8 20 44 16 12

   * - Row
     - Module
     - Fault
     - Test
     - Outcome
   * - M62
     - ``abz_lz_window_lane``
     - A compare never counts as reaching the lane's bound
     - ``unit:lz_match``
     - killed
   * - M63
     - ``abz_lz_window_lane``
     - Every valid read reports a corrected bytes word
     - ``top:ecc``
     - killed
   * - M64
     - ``abz_lz_window_lane``
     - Every valid walk step replaces the best candidate, longer or not
     - ``unit:lz_match``
     - killed
   * - M65
     - ``abz_lz_hash``
     - Every lane of a deep group takes the pass of each lower lane
     - ``unit:lz_match``
     - killed
   * - M66
     - ``abz_lz_hash``
     - A group is taken as deep when its effort is 0
     - ``unit:lz_match``
     - killed
   * - M67
     - ``abz_lz_table``
     - An insert is written in every pass but its own
     - ``unit:lz_match``
     - killed
   * - M68
     - ``abz_lz_table``
     - The merge of a pass's inserts runs one lane past the last
     - ``unit:lz_match``
     - proved equivalent
   * - M69
     - ``abz_lz_table``
     - The inserts of a bank are merged by AND
     - ``unit:lz_match``
     - killed
   * - M70
     - ``abz_lz_table``
     - The bank loop of each insert runs one bank past the last
     - ``unit:lz_match``
     - proved equivalent
   * - M71
     - ``abz_lz_table``
     - An inserted position is its group's position ANDed with its lane
     - ``unit:lz_match``
     - killed

A row names the cheapest test that kills it. M05, M07 and M18 moved from top-level tests to the
``formal_sva`` unit testbench, and M21 and M38 from ``smoke`` to the decompressor unit
testbench, each after it was shown killed there. Rows whose fault no unit testbench catches
keep their top-level test.

``make mutants`` first runs each listed test on the unchanged tree, then applies each row to a
copy under ``build/mutants`` and runs its test, stopping the test at its first failing check.
Builds of the top-level testbench compile without C++ optimization, one file per unit, through
ccache, so a mutant build recompiles only the files that its fault changes. Rows run one per
core (``MUTANT_PARALLEL``). A build error, a wall-clock time-out or a test stopped by a signal from outside (hang-up, interrupt, kill or terminate) is not a kill. A row whose test passes is then
given to its equivalence proof in ``dv/mutants/eqy``, if it has one. The run fails if a row
survives without a proof or a waiver in ``dv/mutants/waivers.tsv`` (at most two, each with its
reason), or if a row did not run.

.. list-table:: Rows that are not killed by their test
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Outcome
     - Reason
   * - M24, M28, M33, M40
     - proved equivalent
     - ``eqy`` proves the mutant equal to the unchanged unit: a bound where both arms give 8,
       two loops one index past the end, and an Adler-32 reduction compare whose equal case
       cannot occur
   * - M68, M70
     - proved equivalent
     - Two loops of the table's insert merge one index past the end. ``eqy`` proves them with the
       table at 2 banks of 4 rows, because at the full size the row-valid flags were not proved
       within the runner's 1,800 s, and the loop bounds follow the same parameters at every size.
       M68's extra lane reads array elements that do not exist, and its proof sets such undefined
       bits to 0 on both sides, as the simulation reads them. Without that the proof fails on two
       partitions of the write data, because the solver may choose the undefined bits freely
   * - M45, M47, M58
     - proved equivalent
     - M45 is in the read engine's branch for a build without the decompressor, and M58 in the
       write engine's branch for a build without the compressor context client, which the engine
       does not elaborate. Their proofs use the engine's parameters. With ``CtxWrite`` set to 0,
       where the M58 line is elaborated, ``eqy`` did not prove the internal partitions
       ``grant_drop`` and ``aw_drop``. M47 changes the default of the copier's discard flag,
       which every cycle that uses the flag assigns again
   * - M50
     - waived
     - The room check of the dictionary-sum queue in ``abz_deflate`` never binds in the engine,
       because at most 15 jobs can lie between the match finder and the encoder and the queue
       holds 16. ``DictNeverHolds_A`` checks this in every simulation. A proof of the module
       alone cannot show it, because the bound comes from the units around the queue
   * - M30
     - waived
     - The line is in a simulation-only checker of the write engine, and the extra loop pass
       writes an array element that does not exist

The last full ``make mutants`` (commit 657f78e, in ``.ci/run`` on two cores of a machine that
ran layouts beside it) killed 51 rows, proved 7 equivalent and waived 2, in 3,266 s. No row
survived or failed to run. The run at 4fa0720 took 716 s on eight idle cores.

Rows M52 to M61 were first run on their own at 29e2061 with ``MUTANT_ONLY="M52 M53 M54 M55 M56
M57 M58 M59 M60 M61" make mutants MUTANT_PARALLEL=2``. Eight were killed, M58 was proved
equivalent and M52 survived ``stream_compress``, in 4,338 s, most of it M56 in the ``inflate``
unit testbench. After M52 was pointed at ``ecc`` and M56 at ``stream_decompress`` (f356ca6),
``MUTANT_ONLY="M52 M56" make mutants MUTANT_PARALLEL=2`` killed both in 655 s.

Continuous integration
----------------------

``.ci/run`` installs the packages that the checks use and runs ``make lint test elab coverage
formal mutants`` in one make call, so the targets run one after another. The whole run must
take at most 60 minutes on two cores.

``make test`` puts every build and every run of the regression on one queue
(``dv/scripts/run_tests.py``), and ``TEST_SLOTS`` jobs run at once (``JOBS`` by default, one per
core). When a slot is free, the ready job with the most work behind it starts. A build counts
its own time and the time of its runs, so the builds start ahead of the runs and each
testbench is built once. The times are read from ``dv/scripts/run_times.txt``. A job that is
not listed there counts as 120 s for a build and 60 s for a run, so a new long test should be
added to the file. A build compiles with one job while other jobs run, and with every slot
when nothing else is ready. ``make test-top``, ``make test-top-macro``, ``make test-unit``,
``make test-<folder>`` and ``make perf`` use the same queue, and each run leaves its verdict in
``build/results``.

The simulations compile through ccache in ``build/ccache`` when it is installed. The smallest
build then starts first, so that the Verilator runtime is in the cache before the larger builds
need it. The C++ of a
testbench is joined into two files (``--output-groups 2``), except in the inflate testbench,
whose stimulus file must stay on its own to be compiled without optimization. The unit
testbenches other than ``inflate`` and ``model`` compile their model at -O0, because their
build takes far longer than their run. The Verilator runtime keeps -Os, so that ccache shares it
between the builds.

Synthesis and layout
--------------------

The design is synthesized and laid out with the stock OpenROAD flow on the ASAP7
PDK. One configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every run. ``clk_i`` has a period of 3,000 ps.
Timing is checked at two corners, WC (slow, SS libraries) and BC (fast, FF
libraries). Each RAM wrapper instance chooses between flops and the PDK's
fakeram and fakeregfile macros. It uses macros when the cheapest tiling of one
macro kind takes less area than its flops, or when the array holds more than
4,096 bits. The rule is kept in ``abz_ram_pkg`` and applies in every build,
with or without the macros. Its two figures are measured:

* A flop bit costs 0.80 um2 with its share of the write enable, read mux and
  read register. ``make synth SYN_TOP=abz_ram_1r1w SYN_PARAMS="Width 256
  Depth 8 FlopsOnly 1"`` gave 11,192 cells and 1,631.9 um2 (0.797 um2 a bit),
  and ``SYN_PARAMS="Width 64 Depth 64 FlopsOnly 1"`` gave 23,567 cells and
  3,271.9 um2 (0.799 um2 a bit). The shapes 288 x 6 and 46 x 32 gave 0.800
  and 0.783 um2 a bit.
* A macro costs its LEF size grown by the halo that the floorplan keeps around
  it (Macros in the floorplan). ``MACRO_PLACE_HALO`` of ``syn/config.mk`` sets
  that halo to 10 um at the left and right sides, one of which carries the pin
  column, and to 2 um at the top and bottom. A ``fakeregfile_32x46`` thus takes
  26.08 x 20.80 um instead of 6.08 x 16.80 um. ``make lint`` fails when
  ``MacroHaloX`` and ``MacroHaloY`` of ``abz_ram_pkg`` (in 0.01 um) differ from
  ``MACRO_PLACE_HALO``.

An instance that sets ``FlopsOnly`` stays in flops and carries its reason in a
comment, and so does every other array of storage left in flops. A RAM FIFO
(``abz_fifo_ram``) holds its first three entries in flops and the rest in a
two-port wrapper. Where the rule would keep that RAM part in flops, the RAM
FIFO is built as the flop FIFO (``abz_fifo``) instead, which behaves the same
at its ports in every cycle, so no instance chooses between the two by depth.
This fallback is not taken when the flop FIFO would hold more than 4,096 bits.
The RAM part then stays in macros (``MacrosOnly`` of the two-port wrapper),
as in the encoder's beat FIFO (16 x 271 bits).
The flow refuses an array of more than 4,096 bits in flops
(``SYNTH_MEMORY_MAX_BITS``). Synthesis is hierarchical (``SYNTH_HIERARCHICAL``): every module larger than
1,000 NAND2 equivalents is kept apart, so technology mapping runs on each
module alone and one run gives the figures of every unit.

Every port other than ``clk_i`` has its own minimum and maximum delay. At the
ports of a unit the default leaves a third of the cycle to the logic outside the
block:

.. list-table::
   :header-rows: 1

   * - Ports
     - Minimum (ps)
     - Maximum (ps)
   * - Inputs
     - 100
     - 1,000
   * - Outputs
     - 50
     - 1,000

At the top, ``test_mode_i`` is held at 0 and paths from ``rst_ni`` are cut,
because ``rst_ni`` reaches only the asynchronous clear of the reset
synchronizer.
A sub-block laid out apart from its unit has budgets of its own (Sub-block
budgets below).

Running the flow
~~~~~~~~~~~~~~~~

``make synth`` synthesizes ``abz_top``, or a single unit with
``SYN_TOP=<unit>``, and times the netlist at both corners. It ends by printing
a table of cells, area, macros and worst setup slack (WC) for each unit and
for the whole run, which names the command and the commit it came from, and
the table of the reset release described below. Build
files are placed under ``build/syn``. ``SYN_PARAMS="Name value ..."``
overrides parameters of the synthesized top module, as ``PNR_PARAMS`` does for
a layout.

The timing report first prints the worst slack of the netlist as it leaves
Yosys. Nets are not buffered at that point, so a single gate that drives a
RAM write bus or a job-start clear into hundreds of loads gives a large
negative figure there. The report then buffers every net to a fanout of 24
with ``repair_design``, as placement would, and the table and paths that
follow are timed after that step.

The reset release is timed on the same buffered netlist, with the reset nets
buffered like every other net. Each asynchronous clear or preset of a flop has
a recovery check and a removal check against ``clk_i``, and the report gives
the worst slack of each check at WC and at BC, with its startpoint, its
endpoint and the number of endpoints timed, and then the four worst paths in
detail. In the engine these paths start at the output flop of the reset
synchronizer, because paths from ``rst_ni`` are cut at the top. The report
fails when a check finds no endpoint or when its worst slack cannot be read.

``make pnr PNR_TOP=<unit>`` takes one unit through the whole flow to a routed
and filled layout, with ``PNR_CORES`` threads (3 by default). The engine is
far larger than a layout run on one machine can take, so it is laid out unit
by unit. A unit of more than about 30,000 cells is laid out at a reduced size
by overriding a parameter of its top module, for example::

   make pnr PNR_TOP=abz_huff_build PNR_PARAMS="Symbols 30 NumRd 3"

Each size gets its own folder under ``build/pnr``. After the flow,
``syn/report_signoff.tcl`` times the layout with the extracted parasitics and
writes ``7_signoff.rpt``, and ``syn/check_pnr.py`` reads that report and the
router's log. The check fails on a missing report or section and passes only
when all of the following hold:

* every signal net with two or more pins is routed,
* the router ends with no DRC violation,
* setup and hold slack are not negative at WC and at BC,
* recovery and removal slack at every asynchronous clear and preset are not
  negative at WC and at BC (a block without such flops reports none),
* every port except ``clk_i`` has a minimum and a maximum delay in the written
  constraints,
* every row segment holds at least one tap cell.

It also prints the placed cells, the flow's run time and its peak memory. Run
one layout at a time on a shared machine. Detailed routing with three threads
needed 3.6 GB for a unit of 4,700 cells and 10.2 GB for one of 29,000 cells,
and it takes about an hour for 30,000 cells.

The fetch, state load and dispatch blocks of the command processor are bound
by their pins rather than their cells (5,926, 4,561 and 6,059 port bits at
ef8e3c7). The pin placer puts a pin on every second track of the edge, and on
M4 and M5 alone the fetch block would need a die below 8% utilization, where its
earlier detailed routing passed 11 GB. ``syn/config.mk`` therefore places the
pins of these blocks on M6 and M7 as well (``PIN_LAYERS_<module>``), which nearly
doubles the pin places of an edge. The fetch block's die then has 9,604 places
at 15% utilization (133 um square) and 7,600 at 24% (106 um square), and the
fetch and state load blocks are laid out at 24%.

Macros in the floorplan
~~~~~~~~~~~~~~~~~~~~~~~

Every fakeram and fakeregfile macro of the platform has its signal pins in one
column on M4 along one side edge, on every second M4 track, and its VDD and VSS
pins are M4 rails across the macro. The macro placer turns each macro so that
its pin edge faces the core, and the pins land on the M4 routing tracks in every
orientation. The platform's macro power grid connects M4 to M5, and the M5
stripes of the core grid cross every macro, so each power rail of a macro gets
a via from every M5 stripe above it (eleven vias per net on a
``fakeregfile_32x46``, one for each rail). The power grid check of the placed write engine found
every VDD and VSS shape connected.

The macro placer keeps 10 um free beside each macro and 2 um above and below
it (``MACRO_PLACE_HALO = 10 2``), and the rows stop 6 um from a macro's side
(``MACRO_ROWS_HALO_X = 6``). Two macros side by side therefore have a 20 um
channel between them, with 6 um in front of each side left to the pin routes
and 8 um of rows in the middle. With a 2 um halo, the macro placer put two
macros of the command processor's completion block 4 um apart with their pin
edges facing, so 300 pins shared a channel with about 80 M5 tracks. The side
halo was then 6 um, with rows stopping at the halo, which left the 12 um
channels without rows. That failed in the first layout of the read channel
(``abz_dma_rd_chan``), where the macro placer turned all four
``fakeregfile_64x64`` the same way, so one column faced the back of the next
across a channel that the core edge closed at its top. The nearest rows for the
drivers and hold buffers of that column lay below the channel or behind the
next macro, and detailed placement in the clock tree stage could not legalize
78 hold buffers that global placement had put at the top of the channel. The tap insertion of the platform uses its tap cell as
the end cap too, so every row segment gets a tap cell at each end. In the
floorplans checked so far the shortest segment beside a macro was 10 um long and
had two, and ``make pnr-check`` fails on any segment without one.

The Liberty files of the macros ask 50 ps of hold at the write pins in both
corners. A write pin driven straight from a flop misses that by up to 41 ps,
so the clock tree stage puts a chain of hold buffers in front of every such
pin. The completion block of the command processor, laid out when it still had
ten macros, needed 3,516 hold buffers for 902 endpoints, beyond the stock limit
of 20% of the instances, where the run stopped. Under the RAM rule its RAMs are
in flops, and it has no macro. ``syn/repair_buffers.tcl`` raises that limit
to 50% for the repair at the clock tree and global routing stages. Before the
clock tree stage, the same script puts a buffer on every net that joins an
input port straight to an output port, because the flow leaves such a net
without a cell and its hold repair cannot be relied on to buffer it.

Sub-block budgets
~~~~~~~~~~~~~~~~~

A unit that stays over 40,000 cells at its smallest size is laid out as its
sub-blocks. The default budget applies at the ports of a unit, but the ports of
a sub-block are wires inside the engine, so ``syn/constraint.sdc`` gives each
port group of a laid-out sub-block the budget that the whole-engine timing
leaves it, under the design name of the sub-block. Ports that no cell of the
block reads keep the default. The budgets come from the buffered netlist of
a whole-engine run, which ``make synth-report`` keeps::

   make synth-budgets BUDGET_RUN=<results folder of the engine run>

``BUDGET_BLOCKS`` lists the sub-blocks as pairs of key and instance path
(``abz_inf_copy u_inflate/u_copy``, for example). The key is the module,
followed by the parameters that the instance sets to values other than their
defaults, joined by commas (``abz_rr_arb,N=8``). Instances with the same key
share one section, which takes the largest maximum and the smallest minimum
delay of every port group over them, so a single layout serves them all. The
section is written under the module and parameters as ``PNR_PARAMS`` gives them
(``{abz_rr_arb N 8}``). ``syn/constraint.sdc`` takes the section of the design
at its parameters first and then the section of its module alone, as it does
for the insertion delay. For each pair the target cuts
the module and the modules kept inside it out of the hierarchical netlist, and
``syn/budget_ports.tcl`` (OpenSTA) lists the cell pins on every port bit. The
engine netlist is then loaded once, and ``syn/report_budgets.tcl`` follows each
port bit across the boundary, through any repair buffer inside the block, and
reports each port group in the log ``budgets.log``:

* An input's maximum delay is the latest arrival at WC, and its minimum delay
  the earliest arrival at BC, at the pin outside the block that drives the
  port. ``rst_ni`` is budgeted in the same way from the synchronized reset, so
  the block's own layout times its recovery and removal checks against the
  engine's reset tree.
* An output's maximum delay is 3,000 ps less the earliest setup required time
  at WC, and its minimum delay is the negated latest hold required time of
  either corner, at the pins outside the block that the port drives.

Each delay is rounded to 10 ps on the side that leaves the block less time. A
negative minimum output delay is a hold requirement at the port, which the
layout's hold repair has to meet. The figures are those of synthesis, with
ideal clocks and before placement, and the worst bit sets the figure of its
whole group.

The registers beyond the ports of a block sit on the same balanced clock tree
as the block's own registers, so the port delays refer to a virtual clock,
``vclk_i``, whose source latency is the block's own clock insertion delay.
Against an ideal outside clock, the clock tree stage would meet each input's
minimum delay by adding hold buffers for the whole insertion delay. The
insertion delay is the mean rising clock arrival over the block's register
and macro clock pins after its clock tree stage, one figure at WC and one at
BC. You measure it with a layout run that stops after that stage::

   make pnr-latency PNR_TOP=<block> PNR_PARAMS="<parameters>"

The target prints the line to add to the insertion table of
``syn/constraint.sdc``, which records the commit it was measured at. A later
``make pnr`` starts again from synthesis, because the constraints are then newer
than its netlist. During the flow, OpenSTA takes the WC figure for setup and the
BC figure for hold, because an SDC latency cannot differ by corner, and
``clk_i`` carries the same figures as ideal latency until the flow propagates
it. Input hold at WC and input setup at BC are thus timed against the other
corner's figure, which is pessimistic by the difference of the two figures, so
the hold repair of the flow adds buffers on short input paths that the WC
figure would not need. Output hold at WC and output setup at BC are optimistic
by the same difference during the flow. The sign-off report (``make pnr`` and
``make pnr-report``) therefore times each corner again with that corner's own
figure for both checks, under the constraint file of the tree it runs in. Units laid out at their ports with the default budget
use the same model. A design without a line in the table, such as the whole
engine in ``make synth``, keeps both clocks ideal. The budget figures are those
of the whole-engine timing and do not depend on the insertion delay.

The clock tree stage estimates the clock nets from placement, and that figure
is later than the clock arrival of the routed layout. You measure the routed
arrival of a finished layout on its extracted parasitics with the same target,
which then runs no flow::

   make pnr-latency PNR_TOP=<block> PNR_PARAMS="<parameters>" LATENCY_STAGE=6_final

The routed arrival is the earlier one on every block measured both ways. The
finished completion block gives the clock tree stage's figure again when its
clock nets are estimated from placement, so the difference lies in that
estimate and not in the tree. The fetch block's routed figure is of its first
layout, the others of the layout in the README's table:

.. list-table::
   :header-rows: 1

   * - Block
     - Clock tree stage, WC and BC (ps)
     - Routed, WC and BC (ps)
   * - ``abz_lz_window_lane``
     - 510, 372
     - 323, 207
   * - ``abz_cmd_cpl``
     - 356, 246
     - 249, 151
   * - ``abz_cmd_fetch``
     - 330, 228
     - 233, 141
   * - ``abz_huff_pass``
     - 238, 163
     - 186, 111
   * - ``abz_lz_outq``
     - 232, 149
     - 188, 107

The insertion table keeps the figure of the clock tree stage for every block,
so the virtual clock of a block is late by this difference. Input setup and
output hold are pessimistic by it, and input hold and output setup optimistic.
The window lane and the completion block fail output hold under their lines
for that reason (README, Layout).

The budgets below came from an earlier engine run, at b672a3b, and show how
the figures read. The run took
4 min 29 s at a peak of 5.8 GB, 3 min 19 s of it to load and time the engine.
The later changes to the decompressor's checksum input register and table-build
sort lie outside these boundaries. The registered checksum input can only
shorten the paths from the copier's ``chunk_o``, so its figure below is the
tighter one.

.. list-table::
   :header-rows: 1

   * - Block
     - Port
     - Bits timed
     - Maximum (ps)
     - Minimum (ps)
     - Worst pin outside the block (bit)
   * - ``abz_enc_pack``
     - ``beat_o``
     - 271
     - 1,220
     - 20
     - ``u_verify/gain110324/A`` (``beat_o[9]``)
   * -
     - ``beat_ready_i``
     - 1
     - 1,190
     - 90
     - ``u_verify/_14433_/Y``
   * -
     - ``beat_valid_o``
     - 1
     - 1,090
     - 40
     - ``gain70934/A``
   * -
     - ``done_count_o``
     - 3
     - 1,130
     - 50
     - ``u_deflate/u_enc/_19742_/A`` (``done_count_o[2]``)
   * -
     - ``done_o``
     - 140
     - 730
     - -10
     - ``u_verify/gain59744/A`` (``done_o[137]``)
   * -
     - ``done_ready_i``
     - 1
     - 830
     - 70
     - ``u_verify/_14430_/Y``
   * -
     - ``done_valid_o``
     - 1
     - 540
     - 20
     - ``u_verify/_07233_/A``
   * -
     - ``flush_i``
     - 108
     - 410
     - 70
     - ``u_deflate/u_enc/_12829_/Y`` (``flush_i[73]``)
   * -
     - ``flush_ready_o``
     - 1
     - 240
     - -10
     - ``u_deflate/u_enc/gain56111/A``
   * -
     - ``flush_valid_i``
     - 0 of 1
     - 1,000 (default)
     - 100 (default)
     - no cell in the block reads it
   * -
     - ``in_i``
     - 269 of 273
     - 140
     - 40
     - ``u_deflate/u_enc/gain120902/Y`` (``in_i[270]``)
   * -
     - ``in_valid_i``
     - 1
     - 120
     - 40
     - ``u_deflate/u_enc/u_pipe/_66152_/Y``
   * -
     - ``out_count_o``
     - 5
     - 1,230
     - 80
     - ``u_deflate/u_enc/_19758_/B`` (``out_count_o[2]``)
   * - ``abz_inf_copy``
     - ``chunk_o``
     - 179
     - 1,410
     - 0
     - ``u_inflate/gain6727/A`` (``chunk_o[111]``)
   * -
     - ``chunk_ready_i``
     - 1
     - 1,800
     - 60
     - ``u_inflate/_10302_/Y``
   * -
     - ``chunk_valid_o``
     - 1
     - 480
     - 50
     - ``u_inflate/_05193_/C``
   * -
     - ``hist_ecc_evt_o``
     - 2
     - 260
     - 0
     - ``u_integrity/gain2029/A`` (``hist_ecc_evt_o[1]``)
   * -
     - ``hist_ecc_inj_i``
     - 2
     - 110
     - 40
     - ``u_integrity/_1857_/Y`` (``hist_ecc_inj_i[0]``)
   * -
     - ``tok_i``
     - 113
     - 470
     - 80
     - ``u_inflate/u_dec/_11778_/Y`` (``tok_i[90]``)
   * -
     - ``tok_ready_o``
     - 1
     - 200
     - 10
     - ``u_inflate/u_dec/_11717_/A``
   * -
     - ``tok_valid_i``
     - 1
     - 220
     - 60
     - ``u_inflate/u_dec/_11714_/Y``
   * - ``abz_lz_hash``
     - ``adv_i``
     - 1
     - 550
     - 120
     - ``u_deflate/u_lz_match/gain46666/Y``
   * -
     - ``bank_req_o``
     - 352
     - 300
     - -20
     - ``u_deflate/u_lz_match/u_table/_127391_/B`` (``bank_req_o[261]``)
   * -
     - ``hash_ctl_i``
     - 78 of 136
     - 130
     - 40
     - ``u_deflate/u_lz_match/_06509_/Y`` (``hash_ctl_i[56]``)
   * -
     - ``lane_req_o``
     - 104
     - 810
     - 0
     - ``u_deflate/u_lz_match/gain37933/A`` (``lane_req_o[90]``)
   * -
     - ``next_ctl_i``
     - 28 of 136
     - 130
     - 40
     - ``u_deflate/u_lz_match/_06647_/Y`` (``next_ctl_i[69]``)
   * - ``abz_lz_select``
     - ``adv_i``
     - 1
     - 550
     - 120
     - ``u_deflate/u_lz_match/gain46666/Y``
   * -
     - ``cmp_ctl_i``
     - 3 of 136
     - 120
     - 40
     - ``u_deflate/u_lz_match/_05514_/Y`` (``cmp_ctl_i[134]``)
   * -
     - ``cmp_cut_o``
     - 1
     - 910
     - 130
     - ``u_deflate/u_lz_match/u_window/_28219_/A``
   * -
     - ``cont_i``
     - 1
     - 110
     - 40
     - ``u_deflate/u_lz_match/u_window/_27073_/Y``
   * -
     - ``cont_o``
     - 48
     - 680
     - 0
     - ``u_deflate/u_lz_match/u_window/_27452_/A`` (``cont_o[47]``)
   * -
     - ``ecc_err_i``
     - 1
     - 110
     - 40
     - ``u_deflate/u_lz_match/u_window/_27074_/Y``
   * -
     - ``grp_o``
     - 174
     - 440
     - -50
     - ``u_deflate/u_lz_match/gain37866/A`` (``grp_o[91]``)
   * -
     - ``grp_push_o``
     - 1
     - 390
     - 20
     - ``u_deflate/u_lz_match/u_outq.u_grp_fifo/_2457_/A``
   * -
     - ``len_i``
     - 344
     - 130
     - 40
     - ``u_deflate/u_lz_match/u_window/_27257_/Y`` (``len_i[82]``)
   * -
     - ``len_o``
     - 9
     - 180
     - 20
     - ``u_deflate/u_lz_match/gain28837/A`` (``len_o[1]``)
   * -
     - ``len_push_o``
     - 1
     - 320
     - 30
     - ``u_deflate/u_lz_match/_06721_/A``
   * -
     - ``out_ctl_i``
     - 74 of 136
     - 130
     - 40
     - ``u_deflate/u_lz_match/_05493_/Y`` (``out_ctl_i[135]``)
   * -
     - ``sel_ctl_i``
     - 17 of 136
     - 130
     - 40
     - ``u_deflate/u_lz_match/_05504_/Y`` (``sel_ctl_i[135]``)

A path from an input to an output of a sub-block gets what the two budgets leave
of the cycle. These paths are combinational in the RTL:

.. list-table::
   :header-rows: 1

   * - Block
     - From
     - To
     - Left of 3,000 ps
   * - ``abz_enc_pack``
     - ``in_i``, ``in_valid_i``
     - ``flush_ready_o``
     - 2,620
   * - ``abz_inf_copy``
     - ``tok_i``, ``tok_valid_i``
     - ``tok_ready_o``
     - 2,330
   * - ``abz_lz_select``
     - ``cmp_ctl_i``
     - ``cmp_cut_o``
     - 1,970
   * - ``abz_lz_select``
     - ``sel_ctl_i``, ``len_i``, ``cont_i``, ``ecc_err_i``
     - ``cont_o``, ``len_o``, ``len_push_o``, ``grp_o``
     - 2,190 or more
   * - ``abz_lz_select``
     - ``adv_i``
     - ``grp_push_o``
     - 2,060

``abz_lz_hash`` registers its inputs before any logic that reaches an output,
so it has no such path. The copier had paths from ``chunk_ready_i`` to
``tok_ready_o`` and ``hist_ecc_evt_o`` (1,000 and 940 ps left) until its
output stage was registered, and ``chunk_ready_i`` now ends at that stage.
In ``abz_lz_select`` the tag of ``grp_o`` is that of
``out_ctl_i``, passed through. The minimum output delay of -50 ps at ``grp_o``
comes from the 50 ps hold time of the write pins of the group FIFO's register
files. The tag and the bits driven straight from a flop of the selection arrive
earlier than that at BC (-8.7 ps hold slack before layout), so the layout has
to add delay on them.

Every section of ``syn/constraint.sdc`` comes from the engine run of 1e6bc5b,
the RTL of the decompressor changes. On it, ``make synth-budgets`` took 19 min,
12.9 min of it its report. The section of the context client keeps the figures
of the engine run of ef8e3c7 at every port but ``rst_ni``, which takes the worst
figure of the write channels. The README's layouts of ef8e3c7 took the
sections of that run, which gave ``rst_ni`` no budget. The sections are given
only in ``syn/constraint.sdc``, each with the pin outside the block that sets
it. The target prints each section in ``budgets.log``, and it was copied from
there. The section lists the block's combinational paths with their delay in
synthesis against the time their budgets leave. ``syn/budget_ports.tcl`` times
these paths on the block's netlist with zero port delays. The tightest are in
the code-length decode of the header parse, from ``bits_i`` to ``count_o``
(1,856 of 2,280 ps), and in the decoder's distance table, from ``window_i`` to
``step_o`` (1,172 of 1,580 ps). The window lane's compare feedthrough, from
``write_group_i`` to ``result_o``, has 920 of 2,610 ps in lane 0 and at most
1,035 of 2,610 ps in the other lanes, each of which has a section of its own
under its ``Lane`` parameter. A port that meets only the engine's own ports or
a constant (the register interface of ``abz_cmd_regs``, the AXI ports of
``abz_dma_wr``) keeps the default budget.

The engine run flattens some modules into their parents
(``SYNTH_MINIMUM_KEEP_SIZE``), and such a block has no ports in the netlist. The
context client ``abz_dma_wr_ctx`` is a thin wrapper around its write channel,
which the run keeps. Its ports other than ``req_i`` are wired straight to that
channel, and ``req_i`` is driven straight by ``cctx_req_i`` and ``dctx_req_i``
of the write engine. Its section is therefore put together from the figures
that ``budgets.log`` gives for the two channels at
``u_dma_wr/g_cctx.u_cctx.u_chan`` and ``u_dma_wr/g_dctx.u_dctx.u_chan`` and for
those two groups of ``abz_dma_wr``, which costs no run of its own. The checksum
unit ``abz_cksum`` is flattened in the same way and is wired straight to its
CRC-32 and Adler-32 blocks. ``BUDGET_BLOCKS`` now lists those blocks, so that
its section can be put together the same way, but the report of the release
commit was made before they were listed, and ``abz_cksum`` has no section yet.
Three kinds of block have logic of their own at their ports and no section: the
match finder's output queue ``abz_lz_outq``, the tree builder's three builds
``abz_huff_build`` and the ECC RAM wrappers ``abz_ram_1r1w_ecc`` (the token
buffer's rings among them). Such a block gets its section only from a run that
keeps it apart, for example a synthesis of its unit with ``SYNTH_KEEP_MODULES``
naming it.

``BUDGET_UNITS`` lists the unit tops, and the target also prints the worst
setup path at WC that ends in the own logic of each, outside every block of
``BUDGET_BLOCKS``, the units below it and the flattened blocks of
``BUDGET_FLAT``. A path is placed by its endpoint, a register whose name keeps
its instance path even where its module was flattened.
The target looks up the pins of a macro with the brackets of its bus index left
unescaped, because such a pin (``wdata_in[25]``) was not found otherwise. None
of the four blocks in the table above has a macro pin at its boundary.

Synthesis results
~~~~~~~~~~~~~~~~~

The README gives the cells, area, macros and slack of every unit in the
whole-engine run of the release commit ef8e3c7 and of the earlier candidate
7dde25e, and Earlier runs those of the runs before them. The timing report keeps its buffered netlist, so ``make
synth-report SYN_REUSE=1`` prints it again in about 5 min.

Blocks and reduced sizes were synthesized with ``SYN_PARAMS`` at the commits
given, to size the layouts:

.. list-table::
   :header-rows: 1

   * - Top and parameters
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Commit
   * - ``abz_huff_build``, ``Symbols 30 NumRd 3`` (distance build)
     - 29,301
     - 0
     - +981.2
     - 8ab28e1
   * - ``abz_huff_build``, ``Symbols 286 NumRd 2`` (literal/length build)
     - 165,605
     - 0
     - +775.5
     - 7713191
   * - ``abz_cmd``, ``Queues 2 Tags 4``
     - 28,131
     - 0
     - +1,023.5
     - 6b8c57d
   * - ``abz_dma_wr``, ``DecompWrite 0 RecordWrite 0``
     - 30,922
     - 0
     - +654.0
     - bb86cff
   * - ``abz_dma_rd``, ``SqeRead 0 DecompRead 0 DstWalks 0 ListDepth 4 SrcInfoDepth 4``
     - 37,690
     - 4
     - +684.7
     - 6ae81ea
   * - ``abz_enc_pipe``
     - 38,749
     - 0
     - +1,270.6
     - c3bcc7b
   * - ``abz_enc_pack``, ``OutDepth 8``
     - 23,320
     - 0
     - +683.0
     - c3bcc7b
   * - ``abz_lz_match``, ``TableBanks 4 TableRows 128 WindowSize 64``
     - 130,995
     - 4
     - +992.5
     - 0b79e09
   * - ``abz_inflate``, ``HistBytes 4096 TabLanes 2 SortLanes 2 ClLanes 1``
     - 140,279
     - 16
     - +180
     - 8c86e72
   * - ``abz_tok_buf``, ``RawRingRows 64``
     - 361,896
     - 8
     - +294.2
     - 7713191
   * - ``abz_dma_sg_walk``, ``ListDepth 4``
     - 21,603
     - 0
     - +691.6
     - dcac9f2
   * - ``abz_dma_sg_walk``, full (``ListDepth 8``)
     - 17,678
     - 6
     - +691.6
     - dcac9f2
   * - ``abz_dma_rd_chan``, full (``DataDepth 64 InfoDepth 32``)
     - 15,245
     - 5
     - +1,244.4
     - dcac9f2
   * - ``abz_huff_build``, ``Symbols 32 NumRd 2``
     - 33,550
     - 0
     - +1,150.7
     - dcac9f2
   * - ``abz_huff_build``, ``Symbols 24 NumRd 2``
     - 28,022
     - 0
     - +1,180.5
     - c7927eb
   * - ``abz_huff_build``, ``Symbols 20 NumRd 2``
     - 26,212
     - 0
     - +1,172.2
     - c7927eb
   * - ``abz_huff_build``, ``Symbols 18 NumRd 2``
     - 25,280
     - 0
     - +1,189.7
     - c7927eb
   * - ``abz_huff_build``, ``Symbols 16 NumRd 2``
     - 23,939
     - 0
     - +1,209.1
     - c7927eb
   * - ``abz_enc_ctrl``, full, default budget
     - 17,818
     - 0
     - +610.5
     - c7927eb
   * - ``abz_enc_pipe``, full, sub-block budgets
     - 38,749
     - 0
     - +1,395.3
     - c7927eb
   * - ``abz_enc_pack``, full (``OutDepth 16``), default budget
     - 18,592
     - 6
     - +695.1
     - dcac9f2
   * - ``abz_enc_pack``, full, sub-block budgets
     - 18,592
     - 6
     - +1,361.7
     - 6a340ae
   * - ``abz_inf_copy``, sub-block budgets
     - 21,577
     - 64
     - +186.8
     - 6a340ae
   * - ``abz_inf_copy``, sub-block budgets, registered output and write-back
     - 23,325
     - 64
     - +878.0
     - 2e994fd
   * - ``abz_lz_hash``, sub-block budgets
     - 18,631
     - 0
     - +1,261.6
     - 6a340ae
   * - ``abz_lz_select``, sub-block budgets
     - 3,800
     - 0
     - +1,083.2
     - 6a340ae
   * - ``abz_inf_hdr``, ``ClLanes 1``, default budget
     - 24,787
     - 0
     - +523.6
     - c7927eb
   * - ``abz_inf_tab``, ``FillLanes 2 SortLanes 2``, default budget
     - 47,948
     - 8
     - +386.4
     - c7927eb
   * - ``abz_inf_tab``, ``FillLanes 2 SortLanes 1``, default budget
     - 39,772
     - 8
     - +276.0
     - c7927eb

The read engine always keeps the compressor source, which is one list walker
(``abz_dma_sg_walk``) and one read channel (``abz_dma_rd_chan``), so no setting
of its top parameters brings it under about 33,000 cells. A list walker of
depth 4 holds its list buffer in flops and is larger than the walker of depth 8,
whose buffer goes to macros. The packer and the four-beat output FIFO take
about 4,500 and 5,400 cells in every read channel at any depth. The
literal/length build at 32 symbols is still over 30,000 cells. Below that it
shrinks by about 500 cells a symbol, and its arrays stay in flops
at every size tried. Two read ports need an even symbol count, so 16 symbols
(23,939 cells) is the largest literal/length build under 25,000 cells. The
encoder's sequencer ``abz_enc_ctrl`` includes its fetch block
``abz_enc_fetch``.

The packer keeps six ``fakeregfile`` macros for its beat FIFO at its full
output depth of 16, as at ``OutDepth 8``, because the RAM part of either depth
fits in the 32 rows of one macro column. With the default budget its worst path
runs from ``in_i`` to ``flush_ready_o``. Commit 6a340ae has the RTL of dcac9f2.
Its worst paths with the sub-block budgets are ``beat_ready_i`` into the beat
FIFO (packer), the history read into ``chunk_o`` (copier), ``hash_ctl_i`` into
the lane requests (hash) and ``len_i`` into ``cont_o`` (selection). The worst
hold slack before layout is -8.7 ps in the selection and positive in the other
three.

The copier now registers its output chunk and the history write-back. With
the output registered alone (5024645, 22,965 cells, +889.9 ps), its worst path
ran from the history read through the SECDED decode, the byte merge and the
SECDED encode into the write data of the history macros, which failed by
913.0 ps after clock tree synthesis in layout. At 2e994fd the worst path runs
from ``chunk_ready_i``, whose budget gives it 1,800 ps, into the load enable
of the output stage. The worst hold slack is +30.1 ps, at the write data of a
macro.

The reduced sizes of the match finder, the decoder and the token buffer stay
far above what a layout run can take, because most of their logic does not
scale with the parameters. In the match finder these are the eight window
copies with their SECDED decoders, the eight compare lanes, the 40-group output
FIFO and about 58,000 cells of row-valid flags. In the token buffer they are
the 57,344 bits of literal counters in 16 ``fakeregfile_64x64``, one for each
bank and lane, whose number does not follow the ring depth. Commit
0b79e09 differs from the shipped match finder only in the form of the hash
multiply, which was taken back because it gave the same cell count.

Layout results
~~~~~~~~~~~~~~

The layouts below came before the release candidate and timed the ports
against an ideal outside clock. The README gives the layouts of the release
candidate, and Earlier runs sums up these runs with the state of each unit
after them. Each row comes from one ``make pnr`` run with the command shown.
Slack is in picoseconds at 3,000 ps. Cells are the placed cells without fill
and tap cells.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Cells
     - Routed, DRC
     - Setup WC, BC
     - Hold WC, BC
     - Run time, peak memory
   * - ``abz_cksum``, full (``make pnr PNR_TOP=abz_cksum``), before the CRC-32 and Adler-32 split
     - 4,727
     - all nets, 0
     - +408.9, +1,275.5
     - +11.3, +46.9
     - 61 min, 3.6 GB
   * - ``abz_verify``, full (``make pnr PNR_TOP=abz_verify``), commit 866d1f0
     - 23,676
     - all nets, 0
     - +203.8, +610.1
     - +41.8, +47.6
     - 117 min, 8.1 GB
   * - ``abz_integrity``, full (``make pnr PNR_TOP=abz_integrity PNR_CORES=2``), commit 4bfac17
     - 1,567
     - all nets, 0
     - +1,677.7, +1,849.7
     - +1.3, +37.5
     - 13 min, 1.3 GB
   * - ``abz_dma_wr``, reduced (``PNR_PARAMS="DecompWrite 0 RecordWrite 0"``), commit dec7b5b
     - 29,047 with one macro
     - 29,357 of 29,357 nets, 0
     - +393.1, +719.6
     - +54.4, +24.6
     - 98 min, 10.0 GB
   * - ``abz_huff_build``, distance build (``PNR_PARAMS="Symbols 30 NumRd 3"``), commit 2e768ba
     - 25,833 with one macro
     - 25,743 of 25,743 nets, 0
     - +693.5, +1,282.3
     - +21.0, +15.2
     - 67 min, 8.7 GB
   * - ``abz_cmd_cpl``, block of ``abz_cmd``, full (``make pnr PNR_TOP=abz_cmd_cpl``), commit 9f1755e
     - 16,228 with ten macros
     - 17,439 of 17,439 nets, 0
     - +165.2, +598.3
     - +40.4, +37.1
     - 37 min, 5.5 GB
   * - ``abz_cksum``, full (``make pnr PNR_TOP=abz_cksum``), commit dcac9f2
     - 5,346
     - 5,404 of 5,404 nets, 0
     - +540.5, +1,335.3
     - +23.2, +45.5
     - 23 min, 2.8 GB
   * - ``abz_cmd``, reduced (``PNR_PARAMS="Queues 1 Tags 2"``), commit dcac9f2
     - 30,816 with ten macros, after synthesis
     - detailed routing stopped in its second pass
     - +635.4 at WC after global routing
     - no violation after global routing
     - 60 min until stopped, 11.3 GB
   * - ``abz_dma_rd_chan``, block of ``abz_dma_rd``, full (``make pnr PNR_TOP=abz_dma_rd_chan``), commit dcac9f2
     - 14,427 with five macros, at the floorplan
     - not routed, stopped in the clock tree stage
     - not reached
     - not reached
     - 7 min, 0.7 GB
   * - ``abz_enc_pack``, block of ``abz_enc``, full, sub-block budgets (``make pnr PNR_TOP=abz_enc_pack``), commit 8caea1a
     - 18,201 with six macros
     - 18,741 of 18,741 nets, 0
     - +1,029.9, +1,444.1
     - +50.0, +15.3
     - 50 min, 7.0 GB
   * - ``abz_inf_copy``, block of ``abz_inflate``, full, sub-block budgets (``make pnr PNR_TOP=abz_inf_copy``), commit b68e4b7
     - 21,577 in synthesis, with 64 macros, before 3,571 hold buffers
     - stopped in global routing with congestion
     - -809.3 at WC after global routing and its repair
     - not measured
     - 37 min to the stop, 1.6 GB
   * - ``abz_inf_copy``, output registered, 20% utilization (``make pnr PNR_TOP=abz_inf_copy PNR_CORES=2``), commit 5024645
     - 33,633 and 64 macros after clock tree synthesis, 2,881 of them hold buffers
     - stopped after clock tree synthesis
     - -913.0 at WC after clock tree synthesis and its repair
     - not measured
     - 16 min to the stop, 1.2 GB in the stages that finished
   * - ``abz_inf_copy``, output and write-back registered, 20% utilization (``make pnr PNR_TOP=abz_inf_copy PNR_CORES=2``), commit 2e994fd
     - 34,246 and 64 macros after global routing, 3,590 of them hold buffers
     - global routing without overflow, detailed routing stopped at 20% of its first pass with 2,683 violations
     - -5.5, +832.3 after global routing
     - +83.8, +6.1 after global routing
     - 29 min to the stop, 16.8 GB
   * - ``abz_lz_select``, block of ``abz_lz_match``, full, sub-block budgets (``make pnr PNR_TOP=abz_lz_select PNR_CORES=1``), commit 78ba76a
     - 4,518
     - 4,947 of 4,947 nets, 0
     - +794.4, +1,589.9
     - -9.9, -10.0 (fails)
     - 21 min, 1.8 GB
   * - ``abz_lz_select``, block of ``abz_lz_match``, full, sub-block budgets, feedthroughs buffered (``make pnr PNR_TOP=abz_lz_select PNR_CORES=2``), commit c7927eb
     - 4,519
     - 4,948 of 4,948 nets, 0
     - +792.3, +1,592.4
     - +2.6, +1.4
     - 17 min, 2.0 GB
   * - ``abz_enc_ctrl`` with ``abz_enc_fetch``, block of ``abz_enc``, full, sub-block budgets (``make pnr PNR_TOP=abz_enc_ctrl PNR_CORES=2``), commit c7927eb
     - 17,954
     - 18,392 of 18,392 nets, 0
     - +556.0, +1,730.9
     - +23.7, +30.9
     - 44 min, 6.0 GB
   * - ``abz_inf_src``, block of ``abz_inf_dec``, full, sub-block budgets (``make pnr PNR_TOP=abz_inf_src PNR_CORES=2``), commit c7927eb
     - 4,685
     - 4,931 of 4,931 nets, 0
     - +1,329.4, +1,635.9
     - +11.1, +22.1
     - 13 min, 2.3 GB
   * - ``abz_inf_frame``, block of ``abz_inf_dec``, full, sub-block budgets (``make pnr PNR_TOP=abz_inf_frame PNR_CORES=2``), commit c7927eb
     - 3,160
     - 3,228 of 3,228 nets, 0
     - +595.7, +1,655.9
     - +17.2, +29.8
     - 9 min, 1.9 GB
   * - ``abz_lz_hash``, block of ``abz_lz_match``, full, sub-block budgets (``make pnr PNR_TOP=abz_lz_hash PNR_CORES=2``), commit c7927eb
     - 16,714
     - 16,808 of 16,808 nets, 0
     - +1,215.5, +1,784.4
     - +31.5, +39.3
     - 41 min, 5.7 GB
   * - ``abz_dma_rd_chan``, block of ``abz_dma_rd``, full, sub-block budgets (``make pnr PNR_TOP=abz_dma_rd_chan PNR_CORES=2``), commit c7927eb
     - 19,133 with five macros
     - 19,656 of 19,656 nets, 0
     - +671.8, +1,293.5
     - +80.7, +11.2
     - 39 min, 6.6 GB
   * - ``abz_dma_sg_walk``, block of ``abz_dma_rd``, full, sub-block budgets (``make pnr PNR_TOP=abz_dma_sg_walk PNR_CORES=2``), commit c7927eb
     - 20,001 with six macros
     - 20,508 of 20,508 nets, 0
     - +701.7, +1,275.6
     - +46.7, +20.7
     - 36 min, 6.6 GB
   * - ``abz_cmd_dispatch``, block of ``abz_cmd``, full, sub-block budgets (``make pnr PNR_TOP=abz_cmd_dispatch PNR_CORES=2``), commit c7927eb
     - 8,825 after synthesis, no macro
     - not placed, stopped at pin placement
     - not reached
     - not reached
     - 1 min, 0.4 GB
   * - ``abz_cmd_dispatch``, second attempt, die at 13% utilization, commit c7927eb
     - 13,939, no macro
     - 16,501 of 16,501 nets, 0
     - +814.5, +1,618.6
     - +47.8, +23.7
     - 28.8 min, 5.8 GB
   * - ``abz_lz_table``, block of ``abz_lz_match``, reduced (``PNR_PARAMS="TableRows 128 TableBanks 4"``), sub-block budgets, commit c7927eb
     - 20,111 with four macros
     - 20,433 of 20,433 nets, 0
     - +1,454.0, +1,771.9
     - +72.7, +12.1
     - 35.0 min, 7.0 GB
   * - ``abz_cmd_regs``, block of ``abz_cmd``, full, sub-block budgets, die at 20% utilization, commit c7927eb
     - 15,332, no macro
     - 16,503 of 16,503 nets, 0
     - +1,023.4, +1,402.8
     - +23.0, +10.1
     - 23.6 min, 5.7 GB
   * - ``abz_tok_hist``, block of ``abz_tok_buf``, full, sub-block budgets (``make pnr PNR_TOP=abz_tok_hist PNR_CORES=2``), commit c7927eb
     - 28,664 with 16 macros
     - 29,569 of 29,569 nets, 0
     - +1,061.3, +1,574.2
     - +86.3, +13.6
     - 57 min, 10.5 GB
   * - ``abz_inf_hdr``, block of ``abz_inf_dec``, reduced (``PNR_PARAMS="ClLanes 1"``), sub-block budgets, commit c7927eb
     - 24,740, no macro
     - 24,716 of 24,716 nets, 0
     - +591.8, +739.1
     - +51.9, +35.2
     - 42.8 min, 7.7 GB

Every layout in the table that finished passes ``make pnr-check``. The
command processor at ``Queues 1 Tags 2``, the first layouts of the read
channel and the dispatch block, and the history copier did not finish (below). The selection finished at 78ba76a with 10 ps of negative hold at
both corners and passes at c7927eb (below). The first three were
checked before the check counted rows without a tap cell. The detailed routing
of ``abz_verify`` was started a second time from the global routes, because the first run was stopped by the
operating system when other jobs ran the machine out of memory. The run time is
the sum of the stages that finished. For the runs at dcac9f2 it is the wall
time of ``make pnr`` under ``/usr/bin/time -v``, and the peak memory is the
largest resident size of one process, which the flow runs one at a time. The
checksum unit was laid out again at dcac9f2 because it had been split into the
``abz_crc32`` and ``abz_adler32`` modules since its first layout.

The write engine and the distance build each hold one ``fakeregfile_32x46``
(the track FIFO of the compressor channel, and the rank table of the third
read port). In both, the macro placer put the macro in a corner of the core
with its pin edge facing the cells. The write engine was laid out before the
side halo was widened to 6 um, so its macro had the 2 um halo. Commit 2e768ba
differs from dec7b5b only in the layout configuration and checks.

The detailed router's violation counts after each pass show the same pattern in
both runs. The first pass leaves several thousand violations, most of them on
M2 (end-of-line keep-out, spacing and shorts between the standard cells' pin
wires) and a few percent on M4, V4 and M5, the layers of the macro pins and
the vias above them. The later passes repair them:

.. list-table::
   :header-rows: 1

   * - Layout
     - Violations after each pass
     - Of the first pass, on M2
     - Of the first pass, on M4, V4 and M5
     - Detailed routing time
   * - ``abz_dma_wr``, reduced
     - 6,697, 679, 415, 2, 2, 0
     - 5,016
     - 170
     - 51 min
   * - ``abz_huff_build``, distance build
     - 7,902, 1,070, 786, 4, 0
     - 6,006
     - 292
     - 45 min

The router wrote no per-violation report until its fifth pass, so the places
of the first-pass violations were not read. Both runs had no global routing
overflow.

The completion block was routed with a report after every pass
(``DETAILED_ROUTE_ARGS="-droute_end_iter 64 -verbose 1 -drc_report_iter_step
1"``). Its passes left 3,474, 461, 221, 5, 1 and 0 violations in 23 min. Of the 461
after the second pass, 432 lie more than 3 um from any macro and 3 inside the channels. The densest
place is the first 6 um of rows in front of the pin edges of the right-hand
macro column, with 129, where the cells that drive and receive the pins end
their rows.

The encoder's packer was laid out at its full size with the budgets of Sub-block
budgets, from ``syn/constraint.sdc`` at commit 8caea1a, whose RTL is that of
dcac9f2 and f2a26cd. Its six ``fakeregfile_32x46`` macros hold the RAM part of the beat
FIFO. The clock tree stage inserted 1,285 hold buffers for 968 endpoints. The
router's passes left 6,269, 977, 775, 10 and 0 violations in 32 min, and global
routing ended with no overflow. The peak of 7.0 GB was reached in detailed routing.

The encoder's sequencer ``abz_enc_ctrl`` was laid out at its full size, with
its fetch block inside it, and with the budgets from the engine run at 76618b8
(Sub-block budgets). Synthesis in the layout flow gave 16,232 cells, 12,213 of
them in the fetch block, and no macros. The clock tree stage inserted 2,139 hold
buffers for 411 endpoints. Global routing ended with no overflow and no setup or
hold violation, and the router's passes left 6,312, 1,208, 997, 16 and 0
violations in 34 min, where the peak of 6.0 GB was reached. The worst setup
path at WC stays inside the block, from the token count register into the fetch
block's FIFO (``tokens[2]`` to ``u_fetch/fifo_ext[281]``). The worst hold path
runs from ``match_rd_data_i[95]`` into the fetch block's read data register.

The copier fails setup. Its layout from commit b68e4b7 (the RTL of dcac9f2)
had -894.1 ps at WC after clock tree synthesis and -875.1 ps on 350 endpoints
after global routing, and the repair of that stage left -809.3 ps on 128
endpoints. The clock tree and global routing stages added 3,533 and 38 hold
buffers. The first global route had no overflow, but the incremental route after
that repair ended with congestion (GRT-0116), which stopped the run after
37 min at a peak of 1.6 GB, before detailed routing. The router wrote no
congestion report, so the congested places were not read.
The worst path runs from a history macro through the SECDED decode and the byte
merge to ``chunk_o``, whose budget requires it by 1,590 ps:

.. list-table::
   :header-rows: 1

   * - Part of the path (after clock tree synthesis, WC)
     - Delay (ps)
   * - Clock insertion delay to the macro
     - 596
   * - Macro clock to read data
     - 218
   * - Wire from the macro's read pin
     - 216
   * - Read mux of the macros, SECDED decode, byte merge, output buffers
     - 1,454
   * - Arrival at ``chunk_o``
     - 2,484

The budgets were measured with ideal clocks, and an output delay refers to the
clock edge at the port. The block's own clock insertion delay therefore counts
against every output path and in favour of every input path, where in the
engine the flops outside would see a similar delay. Without the 596 ps the path
would still miss by about 300 ps, on wire and placement delay that the
synthesis figure (+186.8 ps) does not hold.

The copier's output has since been registered, and it was laid out twice more
with the same budgets. The 64 macros take 68,246 um2 with the 10 um side halo,
more than the core at 30% utilization, so ``syn/config.mk`` gives the copier
20% (a core of 101,231 um2 in a die 320 um square). The first of these runs, at
5024645 with the output registered alone, failed by 913.0 ps at WC after the
repair of the clock tree stage, with 2,426 endpoints failing at the write
data of the history macros. That path ran from the history read through the
SECDED decode, the byte merge and the SECDED encode of the write-back to all
64 macros. It was stopped there, and the write-back was registered too.

The run at 2e994fd met setup after clock tree synthesis (+8.9 ps). Global
routing had no overflow, and its repair took the 58 endpoints that failed
then, at the read address of the macros, to +1.6 ps. ``make pnr-report PNR_STAGE=5_1_grt`` then gives
-5.5 and +832.3 ps of setup and +83.8 and +6.1 ps of hold at WC and BC, with
every row tapped. Three endpoints fail setup at WC, all at the read address
of the macros, and the worst path starts at ``tok_i``. The minimum input
delay of ``tok_i`` (80 ps) against the clock insertion delay of the macros
(480 to 630 ps) made the hold repair put 34 buffers on that path, which take
most of its setup margin. The run was stopped in detailed routing, because
the router's memory rose from 8.3 GB at 10% to 16.2 GB at 20% of its first
pass, which would have run the shared machine out of memory. The router writes no per-violation report in its
first pass, so the places of the 2,683 violations were not read.

The selection failed hold at 78ba76a on one path only, from ``out_ctl_i[130]``
to ``grp_o[173]``, a bit of the tag that ``grp_o`` passes through. The input
arrives 40 ps after the clock and the output must hold until 50 ps after it,
so the path needs 10 ps of delay. Synthesis had put a buffer on each of the four
feedthroughs (``out_ctl_i[127:130]`` to ``grp_o[170:173]``), but
``remove_buffers`` in timing-driven global placement takes them out and
``buffer_ports`` leaves a net between two ports alone. The four nets thus
reached the clock tree stage without a cell. Its hold repair put a buffer on
three of them and stopped on the fourth with ``RSZ-0066``, and the log gives no
reason. Because both ends are ports, the clock insertion delay does not enter
this path, and the budgets were left as they are. ``syn/repair_buffers.tcl``
now puts a ``BUFx2_ASAP7_75t_R`` on every such net before clock tree synthesis.
At c7927eb the clock tree stage found 225 hold endpoints, added 288 buffers and
left none failing, and global routing found none.

The decoder ``abz_inf_dec`` is laid out as its blocks, each with the budgets
that the engine run at 76618b8 leaves it (Sub-block budgets). The blocks were
laid out at c7927eb with the budgets of ``syn/constraint.sdc`` added after it,
which leave the RTL as it is. The bit source ``abz_inf_src`` and the framing
parser ``abz_inf_frame`` hold no macro and pass at their full size. In the bit
source the clock tree stage found 209 hold endpoints and added 206 buffers, and
in the framing parser it found none. The router's passes left 1,299, 169, 96
and 0 violations in the bit source and 656, 61, 50 and 0 in the framing parser.

The match finder's hash was laid out at its full size with its budgets. It had
17,021 cells after synthesis and no macro. Neither repair stage found a hold
violation, and the router's passes left 5,191, 762, 702, 22, 2 and 0
violations in 31 min.

The match finder's table is about 146,000 cells at its defaults (16 banks of
1,024 rows), most of it the row-valid flags in flops, so it is laid out at a
reduced size. ``make synth SYN_TOP=abz_lz_table`` gave these figures at the
RTL of c7927eb:

.. list-table::
   :header-rows: 1

   * - ``SYN_PARAMS``
     - Cells
     - Macros
     - Setup WC (ps)
   * - ``TableRows 256 TableBanks 4``
     - 20,823
     - 8 ``fakeregfile_128x64``
     - +952.4
   * - ``TableRows 128 TableBanks 4``
     - 17,141
     - 4 ``fakeregfile_128x64``
     - +1,755.7
   * - ``TableRows 256 TableBanks 2``
     - 12,480
     - 4 ``fakeregfile_128x64``
     - +1,693.5

The layout uses ``TableRows 128 TableBanks 4``, which keeps four banks with one
macro each and needs less memory in layout than the larger setting. Its ports
carry the budgets of the full-size table. Its layout (``make pnr PNR_TOP=abz_lz_table
PNR_PARAMS="TableRows 128 TableBanks 4"``) waited about an hour for memory
while other layouts ran on the machine, and passes. Its detailed routing was
started again from the global routes after the first start was stopped, and its
passes left 4,877, 518, 321, 22 and 0 violations.

The token buffer is laid out as its history block ``abz_tok_hist``, with its
budgets from the same engine run. It holds the literal counters in 16
``fakeregfile_64x64``, one for each bank and lane. The clock tree stage found
2,368 hold endpoints and added 2,525 buffers, and global routing left no
overflow and no hold violation. The router's passes left 7,138, 787, 510, 14,
2, 1, 1 and 0 violations in 45 min, and the peak of 10.5 GB was reached in
detailed routing.

The token buffer's two rings are not laid out alone. Each is a SECDED wrapper
over a two-port RAM, and the Yosys statistics of the engine run at 76618b8
(before buffering) count these cells and macros:

.. list-table::
   :header-rows: 1

   * - Ring
     - RAM cells
     - SECDED encoder and decoder cells
     - Macros
   * - Raw ring (``u_raw_ring``)
     - 16,349
     - 783 and 1,195
     - 160 ``fakeregfile_128x64``
   * - Match ring (``u_match_ring``)
     - 19,619
     - 487 and 751
     - 192 ``fakeregfile_128x64``

The cells of each RAM are mostly the write enables and read multiplexers of its
macros. The rings have 2.5 and 3 times the 64 macros of the history copier,
whose layout stopped in global routing with congestion. The rest of the token
buffer is 4,280 cells of its own and the history block.

The decoder's three other blocks are larger. The header parse ``abz_inf_hdr``
has 67,010 cells in the engine run (before buffering) and 24,787 after buffering
with one code-length lane
(``make synth SYN_TOP=abz_inf_hdr SYN_PARAMS="ClLanes 1"``). One lane is within
the range of ``ClLanes`` (1 to 4), and the decompressor's unit testbench has
been run with it. Its layout
(``make pnr PNR_TOP=abz_inf_hdr PNR_PARAMS="ClLanes 1" PNR_CORES=2``) passes.
Its clock tree stage found 246 hold endpoints and added 531 buffers, and
global routing left no overflow and no hold violation. Its detailed routing was
started again from the global routes after the first start was stopped in its
fourth pass, and the passes of the second start left 7,008, 919, 670, 19, 1, 1
and 0 violations.

The literal/length table build ``abz_inf_tab`` has 77,095 cells in the engine
run and stays above 25,000 cells at every valid size, so it is not laid out.
Its fill lanes must be a power of two of at least 2. With two fill lanes and two
sort lanes, a setting the unit testbench has been run with, it has 47,948 cells after
buffering and 8 macros, and with one sort lane 39,772. Of its own 3,798 flops at
two sort lanes, 2,592 are the sorted-symbol array (288 symbols of 9 bits), whose
size the lanes do not change.

The distance table ``abz_inf_dtab`` has no size parameter and 31,892 cells in
the engine run. Its layout needs about 12,600 MB, and it was not laid out, for
lack of time on the shared machine.

The distance build of the tree builder is the instance that ``abz_huff_tree``
itself uses, so it is laid out at its own size. Its first layout had -200 ps
setup at WC after global routing, on the combinational path from ``rd_sym_i``
through the code length lookup to ``rd_len_o``, which the port budgets give
1,000 ps. The lookup now registers the symbol's rank. Three earlier layouts of
it (the last at 8b21de1) were stopped in detailed routing for lack of time.

The command processor at ``Queues 1 Tags 2`` had 30,816 cells and ten macros
after synthesis at dcac9f2. Its layout placed 8,209 hold buffers at the clock
tree stage for 1,684 endpoints, and global routing left no overflow, no hold
violation and +635.4 ps of setup slack at WC. The first pass of detailed
routing left 9,539 violations in 14 min at 10.8 GB. In the second pass the
operating system stopped the router at 11.3 GB, because other jobs had taken
the rest of the machine's memory. The run had taken 60 min until then, and
the command processor has no whole layout. Its blocks are laid out instead
(above).

The read engine keeps the compressor source at every parameter setting, and
that source alone is about 33,000 cells (Synthesis results). Its two blocks
are therefore laid out alone, each at its full size with the default port
budget. The read channel (``make pnr PNR_TOP=abz_dma_rd_chan``, 14,427 cells
with four ``fakeregfile_64x64`` and one ``fakeregfile_32x46`` at the
floorplan) stopped in the clock tree stage after 7 min at 0.7 GB. Hold repair
added 3,824 buffers for 500 endpoints at the write pins of the four macros,
and detailed placement could not legalize 78 of them, because the macros
were placed with a channel without rows in front of one pin column (Macros in
the floorplan).

The second layout of the read channel passes. It was made at c7927eb with the
10 um halo and the port budgets of ``u_dma_rd.u_csrc.u_data`` from the engine
run at 76618b8. Synthesis gave 14,429 cells. The macro placer put the four
``fakeregfile_64x64`` in two columns of two, 20 um apart and all in the same
orientation, and the ``fakeregfile_32x46`` of the info FIFO below the left
column. The clock tree stage found 712 hold endpoints and added 4,098 buffers,
which detailed placement legalized, and global routing left no overflow and no
hold violation. The router's passes left 4,777, 734, 408, 6, 1, 1 and 0
violations in 30 min, which is also where the run reached its peak of 6.6 GB.
The hold slack at BC (+11.2 ps) is the smallest figure of the run.

The list walker passes at its full size (``ListDepth 8``) with the budgets of
``u_dma_rd.u_csrc.u_walk``, at c7927eb. Synthesis gave 16,552 cells. Its six
``fakeregfile_32x46`` hold the list buffer and were placed in two columns of
three at the left and right edges of the core. The clock tree stage found 650
hold endpoints and added 3,744 buffers, and global routing left no overflow
and no hold violation. The router's passes left 4,353, 469, 327, 13 and 0
violations in 26 min, at the peak of 6.6 GB.

The command processor is laid out as its blocks, each at full size with the
budgets of its instance in the engine run at 76618b8, and not whole again. The
first layout of the dispatch block (``abz_cmd_dispatch``) stopped after 1 min at
pin placement (``PPL-0024``). At 30% utilization its die is 58.1 um wide, and
its 232.4 um of edge give 2,360 pin places for 3,274 port bits. The fetch block
(4,156 port bits) and the register block (2,717) could run short in the same
way, so ``syn/config.mk`` sets the utilization of these three blocks to 13%, 8%
and 20%. That gives the dispatch block a die of about 87 um and about 3,500 pin
places. The figures of the other two were chosen from their cell counts, with
some margin, because they have not been synthesized alone. The second layout of the dispatch block and the layout of the register block
pass (table above). The layout of the fetch block at 8% utilization was started
last, peaked at 11 GB in its first routing pass (3,897 violations) and was
stopped there.

Blocks without a layout, with their figures from synthesis:

* The command processor's fetch block (11,002 cells in the engine run) and its
  queues (1,881 cells each). The completion block
  ``abz_cmd_cpl`` held all ten macros of the command processor in 11,024 cells
  in the engine run and was laid out alone with the default port budget (table
  above). Under the RAM rule its RAMs are in flops, and it has no macro. Its
  run time is the sum of the stages of two runs, because the first stopped at
  the hold buffer limit.
* The encoder's pipeline ``abz_enc_pipe``, 38,749 cells with its budgets at
  c7927eb, as at c3bcc7b. A run of that size is expected to peak near 15 GB,
  which the shared machine did not have free beside the other layouts in time.
  The packer and the sequencer are laid out (table above).
* The literal/length build of the tree builder: 165,605 cells, 33,550 at 32
  symbols (``Symbols 32 NumRd 2``, commit dcac9f2) and 23,939 at 16 symbols
  (commit c7927eb). Its layout at 16 symbols (``make pnr PNR_TOP=abz_huff_build
  PNR_PARAMS="Symbols 16 NumRd 2" PNR_CORES=2``) waited for memory on the
  shared machine and was not started. It would keep the default port budget,
  as the distance build does, because it is not a module of its own in the
  engine netlist.
* The match finder's window ``abz_lz_window``, whose eight lanes are instances
  of ``abz_lz_window_lane``, each with one window copy and its compare. The
  window has 57,228 cells and 64 ``fakeregfile_64x64`` at ``WindowSize 2048``
  (``make synth SYN_TOP=abz_lz_window SYN_PARAMS="WindowSize 2048"``, commit
  ef93ea8), against 55,972 at c7927eb, where the lanes were part of the
  window's own logic. Of the 50,553 cells before buffering, 3,346 are the
  window's own address, limit and result logic, 26,471 the compare logic of
  the eight lanes, 10,592 the 32 SECDED decoders and 10,144 the 32 RAM
  wrappers. At its smallest valid size (``SYN_PARAMS="WindowSize 64"``) the
  window has 77,399 cells, because every copy stays in flops. Synthesis merged
  the identical flops of the eight copies into one set while they were in one
  module, which gave 60,492 cells on the RTL of 2b4c847. At the engine's size
  (no ``SYN_PARAMS``) it has 79,313 cells and 256 ``fakeregfile_128x64``,
  against 75,349 at 2b4c847. The worst setup slack at WC after buffering is
  +1,136.0 ps at ``WindowSize 2048`` and at ``WindowSize 64`` and +1,125.7 ps
  at the engine's size (+1,132.3, +1,131.9 and +1,109.2 ps at 2b4c847). A lane
  alone (``make synth SYN_TOP=abz_lz_window_lane``, lane 0) has 8,596 cells
  and 32 macros at the engine's size and 9,223 cells at ``WindowSize 64``, so
  the lane, not the window, is the block to lay out. Its result is
  combinational from its compare-stage register, and its ports have no budget
  of their own yet. With the default budgets its worst setup slack is +12.5 ps
  at the engine's size and +371.3 ps at ``WindowSize 64``, on the path from
  ``write_group_i`` to ``result_o``. No lane was laid out.
* The decoder's table build and distance table, and the token buffer's rings
  (above).

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gate`` checks a netlist written by ``make synth``. ``GATE_TOP`` names the
synthesized module, ``abz_top`` (the default) or one unit, and ``GATE_NETLIST``
gives the netlist if it is not the one under ``build/syn``. ``GATE_TESTS``
lists the checks, by default ``smoke:1 verify_errors:22 reset_x``: top-level
tests by name and seed, and the reset check. Each check prints its own PASS or
FAIL, and the target fails if any check fails or cannot run. Work files are
placed under ``build/gate/<top>``. For example::

   make gate JOBS=2 GATE_TOP=abz_verify \
     GATE_NETLIST=<work>/syn/results/asap7/abadan_cde/abz_verify/1_2_yosys.v

The top-level tests run in Verilator with the netlist in place of the unit's
RTL. Verilator cannot read the PDK's cell models, so ``dv/gate/netlist.tcl``
writes a model of every logic cell as one expression from its Liberty function
and the flops and latches as Liberty gives them, and ``dv/gate/inline_cells.py``
replaces each cell instance with its logic. A netlist that uses a cell without
a Liberty function (a clock gate, for example) is refused. The RAM macros run
on the models in ``rtl/prim/asap7``. The sources are those of
``rtl/abz_top.f`` without the file that defines the unit, so every instance of
the unit runs as the netlist, and for ``abz_top`` only the packages are kept. The testbench is
used unchanged, except that a test which forces a signal inside a swapped
instance is failed by name (``verify_compare`` forces the decompressor's CRC-32
through ``crc_corrupt``). ``smoke`` and ``verify_errors`` force nothing, so
``verify_errors`` runs the CRC error path of the verify jobs on the netlist.

The Verilator build is hierarchical by default (``GATE_HIER=1``), so that its
memory follows the largest block instead of the whole netlist.
``dv/gate/split_blocks.py`` reads the module tree of the netlist and takes each
module right below the top as a block. A module of more than
``GATE_BLOCK_MAX`` cells (300,000) is split into the modules below it, unless
most of its cells are its own, and a module of fewer than ``GATE_BLOCK_MIN``
cells (2,000) is left to the testbench build, as are the own cells of a split
module. The script writes every module to a file of its own under a plain name
that starts with ``gate_``, so that no netlist module clashes with an RTL
module, and lists the blocks as ``hier_block`` lines in
``build/gate/<top>/blocks.vlt``. Each block is then built into a library by a
Verilator run of its own with ``--hierarchical``, ``GATE_HIER_JOBS`` runs at a
time (2 by default). The top of such a run is a holder module that instantiates
the block, because Verilator builds only a block below its top into a library.
The testbench build takes the wrapper and library of every block, the netlist
modules that are not in a block and the RTL of the rest of the engine. A block
whose modules have not changed since an earlier run keeps its library.

A single ``--hierarchical`` run of the testbench does not work here, for two
reasons. Verilator gives every block run all the source files of the build, so
each block run would read the whole netlist, and it refuses to build a block
library where a delay is left, which the testbench package brings into every
block run. As for any hierarchy block of Verilator, the wrapper of a block
evaluates its combinational and its clocked outputs apart. ``GATE_HIER=0``
builds flat, with a unit flattened by Yosys, under ``build/gate/<top>_flat``.

``GATE_PATH`` takes one unit out of a larger netlist by its instance path, for
example ``GATE_TOP=abz_verify GATE_PATH=abz_top.u_verify`` with the
whole-engine netlist as ``GATE_NETLIST``. The module of that instance replaces
the unit's RTL and the rest of the engine stays RTL. The reset check cannot run
on such a module and fails. ``make gate GATE_TOP=abz_verify
GATE_PATH=abz_top.u_verify JOBS=4 GATE_TESTS="smoke:1 verify_errors:22"`` on
the whole-engine netlist of commit dec7b5b (20,437 cells, one block of 10,646)
passed both tests, in 4 s and 44 s.

The reset check starts the netlist from X in Icarus Verilog with the PDK's own
cell models (``*_RVT_TT_*.v`` and ``empty.v``) and the RAM models.
``dv/gate/make_reset_tb.py`` writes the testbench from the netlist's ports and
a rule per top. It holds ``rst_ni`` low for 8 cycles with the clock running
and every other input at 0, then checks at every falling edge for 64 cycles:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Top
     - Outputs checked
   * - ``abz_top``
     - Every ready, valid and ``irq_o`` bit is 0 during reset and known after
       it. The AXI valids and ``irq_o`` stay 0 after reset.
   * - ``abz_cksum``
     - ``crc32_o`` reads 00000000 and ``adler32_o`` reads 00000001, the
       cleared state of the checksum unit
   * - ``abz_integrity``
     - The error counters read 0 and ``inj_o`` is known
   * - Other units
     - Every ready and valid output is known

A top that has no output its reset defines fails the check as "cannot run".

``dv/gate/run_limited.py`` runs every step with a time limit
(``GATE_BUILD_TIMEOUT``, 14,400 s, and ``GATE_RUN_TIMEOUT``, 3,600 s) and stops
it when free memory falls below ``GATE_MEM_FLOOR_MB`` (2,048 MB). It writes the
wall time and peak memory of each step to ``build/gate/<top>/usage.txt``.

A flat Verilator build needs about 15 KB for each cell of the netlist (a test
build of 113,000 cells took 1.66 GB) and Icarus about 10 KB, so a flat build of
the whole engine does not fit on a 24 GB machine beside other work. The
hierarchical build of the whole-engine netlist of commit dec7b5b (1,110,340
cells: 1,109,394 standard cells in 75 types, 113,589 of them flops or latches,
and 946 RAM macros, in 330 modules) was run by::

   make gate GATE_NETLIST=<work>/syn/results/asap7/abadan_cde/abz_top/1_2_yosys.v \
     JOBS=2 GATE_HIER_JOBS=2 GATE_BLOCK_MAX=200000 GATE_TESTS="smoke:1 verify_errors:22"

with ``GATE_MEM_FLOOR_MB=4096`` in the environment. It made 26 blocks of 3,525 to 198,416 cells
and left 36,146 cells to the testbench build. Three blocks are over 100,000
cells, and each of them took at most 3.30 GB:

.. list-table:: Blocks of the whole-engine netlist
   :header-rows: 1

   * - Block
     - Cells
     - Time (s)
     - Peak (GB)
     - Largest process (GB)
   * - ``u_deflate.u_huff_tree``
     - 198,416
     - 273
     - 3.01
     - 1.59
   * - ``u_inflate.u_dec``
     - 198,182
     - 253
     - 3.00
     - 1.57
   * - ``u_deflate.u_lz_match.u_table``
     - 146,413
     - 229
     - 3.30
     - 1.88
   * - ``u_deflate.u_enc``
     - 86,131
     - 129
     - 1.49
     - 0.79
   * - ``u_dma_wr``
     - 75,465
     - 123
     - 1.19
     - 0.67
   * - ``u_deflate.u_tok_buf``
     - 71,037
     - 100
     - 1.33
     - 0.69
   * - ``u_deflate.u_lz_match.u_window``
     - 65,244
     - 98
     - 1.05
     - 0.59
   * - 19 blocks of 3,525 to 20,437 cells
     - 233,306
     - 16 to 34 each
     - 0.50 at most
     - 0.29

The tree builder's block was built by an earlier start of the same command
with one block at a time, and the run above kept its library. The rewrite of
the cells took 24 s and the split 22 s. The testbench build took 177 s and
1.16 GB (largest process 0.51 GB). Both tests passed on the netlist, with no
RTL left but the packages: ``smoke:1`` in 52 s (13 us simulated) and
``verify_errors:22`` in 687 s (155 us simulated, 16 jobs checked), each at
0.10 GB. The record checker was not bound, because the netlist has no module
``abz_cmd``. Reset from X ran on the same netlist in Icarus, alone on the
machine apart from a two-core CI run: the compile took 450 s at a peak of
12.0 GB and the run 149 s at 4.4 GB (``make gate GATE_TESTS=reset_x``). After
reset every one of the 49 ready, valid and ``irq_o`` bits of the ports was
known, and the check passed.

The same command ran on the netlist of the whole-engine run at 76618b8
(1,100,746 cells in 343 modules, 935 RAM macros), with ``GATE_MEM_FLOOR_MB=3072``,
beside that run's timing report and other jobs. It made 28 blocks of 2,485 to
196,066 cells and left 36,462 cells to the testbench build. The three largest
blocks, the decoder, the tree builder and the match finder's table, took 240,
240 and 200 s at a peak of at most 3.30 GB, and the testbench build 118 s and
1.08 GB. ``smoke:1`` passed in 38 s (7 jobs checked) and ``verify_errors:22``
in 396 s (16 jobs checked). Reset from X in Icarus on that netlist passed, with
its 49 output bits known: the compile took 335 s at 11.9 GB and the run 94 s
at 4.4 GB, and a Verilator build of the unit testbenches ran beside it. The
record checker of the command processor is not bound in this run either.

The netlist of the release commit ef8e3c7 (1,412,957 standard cells in 78
types, 164,123 of them flops or latches, and 897 RAM macros, in 362 modules)
was run by the same command with ``GATE_HIER_JOBS=1``, so that the block builds
stayed within a 4 GB reservation beside layouts. A first start was stopped by
the memory floor while a budget report of the same engine ran beside it, and
only its block of the decoder was kept. The split made 39 blocks of 2,255 to
196,653 cells and left 56,026 cells to the testbench build. The largest blocks,
the decoder, the match finder's table and the read engine, took 231, 203 and
163 s at a peak of at most 3.31 GB, and the testbench build 207 s and 1.49 GB.
The whole run took 39 min. ``smoke:1`` passed in 54 s (7 jobs checked) and
``verify_errors:22`` in 656 s (16 jobs checked). The build printed that
``abz_cmd_sva`` is not bound: synthesis flattens ``abz_cmd`` into ``abz_top``,
so the netlist has no module for the bind to name. Some of the signals that the
checker reads are still nets of the netlist's top (``u_cmd.dispatch``, the
internal dispatch bus, for example), so a bind written for that top might reach
them, but no such bind exists and it was not tried. Reset from X in Icarus on this netlist passed, with its 49
output bits known after reset (``make gate GATE_TESTS=reset_x``, in a work
folder of its own). The compile took 486 s at a peak of 15.00 GB, above the
12 GB of the earlier runs, and the run 177 s at 5.49 GB, beside one layout.

.. list-table:: Gate-level runs of the current flow
   :header-rows: 1

   * - Netlist
     - Checks
     - Result, time, peak memory
   * - ``abz_top``, commit ef8e3c7 (1,413,854 cells, 362 modules, 897
       macros), hierarchical, 39 blocks
     - ``smoke:1``, ``verify_errors:22``, ``reset_x``
     - Passed. Blocks at most 231 s and 3.31 GB each, one at a time.
       Testbench build 207 s and 1.49 GB, runs 54 s and 656 s. Icarus
       compile 486 s at 15.00 GB, run 177 s
   * - ``abz_top``, commit 76618b8 (1,100,746 cells, 343 modules, 935
       macros), hierarchical, 28 blocks
     - ``smoke:1``, ``verify_errors:22``, ``reset_x``
     - Passed. Blocks at most 240 s and 3.30 GB each, two at a time.
       Testbench build 118 s and 1.08 GB, runs 38 s and 396 s. Icarus
       compile 335 s at 11.9 GB, run 94 s
   * - ``abz_top``, commit dec7b5b (1,110,340 cells, 330 modules, 946
       macros), hierarchical, 26 blocks
     - ``smoke:1``, ``verify_errors:22``
     - Passed. Blocks at most 273 s and 3.30 GB each, two at a time.
       Testbench build 177 s and 1.16 GB, runs 52 s and 687 s
   * - ``abz_integrity``, full size, commit 4bfac17 (1,134 cells)
     - ``smoke:1``, ``verify_errors:22``, ``reset_x``
     - Passed. Build 238 s and 1.56 GB, runs 5 s and 49 s
   * - ``abz_cksum``, commit 4bfac17 (4,643 cells, one module)
     - ``reset_x``
     - Passed, 64 bits, 1 s a step. Expecting 0 from ``adler32_o`` makes it fail
   * - ``abz_huff_tree``, commit 398a574 (230,880 cells, 11 modules, 7 macros)
     - ``reset_x``
     - Passed. Icarus build 37 s and 2.33 GB, run 39 s and 0.85 GB
   * - ``abz_dma_wr``, commit dec7b5b (75,189 cells, 14 modules, 3 macros),
       hierarchical, three blocks of about 23,500 cells
     - ``smoke:1``, ``verify_errors:22``, ``reset_x``
     - Passed. Blocks 55 to 61 s and at most 0.50 GB each, two at a time.
       Testbench build 305 s and 1.63 GB (largest process 0.45 GB), runs 6 s
       and 49 s
   * - ``abz_dma_wr``, commit dec7b5b, hierarchical with
       ``GATE_BLOCK_MAX=20000``, three FIFO blocks of 11,311 cells and
       41,256 cells in the testbench build
     - ``smoke:1``, ``verify_errors:22``
     - Passed. Blocks 32 to 36 s and at most 0.46 GB each. Testbench build
       276 s and 1.84 GB (largest process 0.57 GB), runs 5 s and 52 s
   * - ``abz_dma_wr``, commit dec7b5b, flat (``GATE_HIER=0``)
     - ``smoke:1``, ``verify_errors:22``, ``reset_x``
     - Passed. Build 430 s and 2.18 GB (largest process 0.84 GB), runs 4 s
       and 45 s

The ``abz_integrity`` run used the flow as it was before the cell rewrite,
which was checked against Icarus with the PDK models on that netlist over
20,000 random cycles with no mismatch. The first and the last ``abz_dma_wr``
runs were made by ``make gate GATE_TOP=abz_dma_wr JOBS=4`` with and without
``GATE_HIER=0``, at the same time on a shared machine. Their peak memory is the sum over every
process of a step, C++ compiles included. In a unit run the testbench build
also holds the RTL of the rest of the engine, which is most of its memory.

Earlier runs
~~~~~~~~~~~~

The README gives the synthesis and layout figures of the release candidate,
commit 7dde25e. The runs below came before it and are kept as a record. Each
part names the flow and the commits of its runs. Synthesis results and Layout
results give the block syntheses of the same period and the command, run time
and peak memory of each layout.

Whole-engine synthesis
^^^^^^^^^^^^^^^^^^^^^^

Until hierarchical synthesis was used, the whole-engine runs ran out of memory
or time, and the units were synthesized one by one. ``make synth`` of
``abz_top`` then ran at commits dec7b5b, b672a3b, f2a26cd and 76618b8 on a
machine shared with other work, with ideal clocks and the port budgets of
``syn/constraint.sdc``. The run at dec7b5b used the RAM rule before its first
change (RAM rule changes), and the other three the rule of 3eebf32. Yosys took
45 to 73 min at a peak of 5.9 to 6.0 GB for about 1.10 million cells, and the
timing report 15 to 29 min, most of it buffering. At 76618b8 Yosys took 45 min
at a peak of 5.9 GB, and the timing report 15 min, 10 min of it buffering.

The table gives the cells, area and macros of the run at 76618b8 and the worst
setup slack of each unit in the last three runs:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps), b672a3b
     - Slack (ps), f2a26cd
     - Slack (ps), 76618b8
   * - ``abz_lz_match``
     - 276,356
     - 143,139
     - 387
     - +1,101.1
     - +1,135.3
     - +1,135.3
   * - ``abz_tok_buf``
     - 87,238
     - 113,172
     - 368
     - +1,671.5
     - +1,671.5
     - +1,671.5
   * - ``abz_huff_tree``
     - 212,450
     - 27,748
     - 15
     - +942.7
     - +942.7
     - +942.7
   * - ``abz_enc``
     - 93,805
     - 21,429
     - 40
     - +1,345.3
     - +1,345.3
     - +1,345.3
   * - ``abz_deflate`` (the four above and the checksum)
     - 681,227
     - 306,927
     - 810
     - +942.7
     - +942.7
     - +942.7
   * - ``abz_inf_dec``
     - 214,817
     - 26,623
     - 8
     - +35.9
     - -119.1
     - +342.1
   * - ``abz_inf_copy``
     - 21,403
     - 20,353
     - 64
     - +456.9
     - +484.4
     - +484.4
   * - ``abz_inflate`` (decoder, copier, checksum)
     - 249,020
     - 48,619
     - 72
     - +35.9
     - -119.1
     - +342.1
   * - ``abz_dma_rd``
     - 125,101
     - 21,770
     - 40
     - +1,017.4
     - +1,017.4
     - +861.1
   * - ``abz_dma_wr``
     - 80,646
     - 10,391
     - 3
     - +1,325.8
     - +1,325.8
     - +1,325.8
   * - ``abz_cmd``
     - 60,357
     - 8,422
     - 10
     - +1,229.0
     - +1,282.9
     - +1,282.9
   * - ``abz_verify``
     - 21,865
     - 2,897
     - 0
     - +1,396.6
     - +1,396.6
     - +1,396.6
   * - ``abz_integrity``
     - 1,211
     - 160
     - 0
     - +907.1
     - +922.7
     - +922.7
   * - ``abz_top``
     - 1,220,616
     - 399,308
     - 935
     - +35.9
     - -119.1
     - +342.1

At dec7b5b the engine failed by 12.5 ps on two paths from the copier's history
read into the decompressor's CRC-32 register, which has been registered since.
At b672a3b every path met 3 ns, with +35.9 ps on the table build's sort. At
f2a26cd the same sort path failed by 119.1 ps (total -85.7 ns over its
endpoints), after a change that formed only the in-range mask of each sort
step a cycle ahead. The path ran from the table build's sort position through
the 288-way length select and the rank prefix into its sorted-symbol array.
From commit d7ed248 the table build reads the lengths of each sort step a
cycle ahead too, which adds no cycle and takes the select off that path. The
tree builder's node queue fix (3d1c5cc) changes one compare.

At 76618b8 every path meets 3 ns. The worst path of the engine (+342.1 ps)
runs in the header parse, from the pending-symbol valid flag into the pending
run end. The worst path into the sorted-symbol array has +399.5 ps, and the
worst path through the decoder's distance table +677.7 ps. The header parse
meets timing in all four runs. An earlier run at a7d6132, with a single-cycle
code-length decode, had -1,199.3 ps on the header parse. The worst hold slack
of the run at 76618b8 before clock tree synthesis is -0.1 ps, at a
register-file macro's write data, which layout repairs after clock tree
synthesis.

After 76618b8 the RTL changed in two units, which were synthesized alone with
the same flow instead of in a new engine run. The history copier registers its
output chunk and its history write-back (``make synth SYN_TOP=abz_inf_copy``
at 2e994fd: 23,325 cells, +878.0 ps). The decoder holds a literal or length
while the token FIFO is full before it takes an unused distance code
(``make synth SYN_TOP=abz_inf_dec`` at 6da666b: 217,519 cells, 8 macros,
+227.8 ps, 14 min at 2.7 GB). The decoder's worst path is the header-parse
path of the engine run at 76618b8, from the pending-symbol valid flag into the
pending run end, and no path of the decode loop is among its ten worst.

RAM rule changes
^^^^^^^^^^^^^^^^

The RAM rule (Synthesis and layout) was changed twice before the release
candidate. At 3eebf32 it was changed to count 0.80 um2 a flop bit and a 2 um
halo around each macro. The two engines whose arrays sit near the break-even
point were run again, before at dec7b5b and after at 3eebf32, with
``SYN_CORES=2``. Neither changes its mapping. The small differences come from
the RAM FIFOs, which now fall back to the flop FIFO themselves.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Area before (um2)
     - Cells after
     - Area after (um2)
     - Macros
     - Slack after (ps)
   * - ``abz_dma_wr``
     - 80,968
     - 10,422.8
     - 80,948
     - 10,420.0
     - 3
     - +586.8
   * - ``abz_dma_rd``
     - 124,784
     - 21,700.4
     - 124,600
     - 21,678.7
     - 40
     - +689.0

Only the tree builder changes its mapping. In the literal/length build the odd
and even order arrays (9 x 72) move from flops to one ``fakeregfile_128x64``
each, and the rank arrays (10 x 143) and node banks (17 x 36) move to fewer,
larger register files, as does the code array of the code pass (38 x 143).
``abz_huff_tree`` (218,569 cells) is over the size of a unit run on this
machine and was not run whole. Runs of the wrapper alone (``make synth
SYN_TOP=abz_ram_1r1w SYN_PARAMS="Width <w> Depth <d>"``, at dec7b5b and
3eebf32) give the change instead. The footprint adds the LEF size and halo of
each macro to the standard cells, because the synthesis area counts a macro at
its Liberty area.

.. list-table::
   :header-rows: 1

   * - Array, instances
     - Cells before, after
     - Area before, after (um2)
     - Macros before, after
     - Footprint before, after (um2)
   * - 9 x 72, 2
     - 3,910, 42
     - 523.0, 287.5
     - 0, 1
     - 523.0, 477.0
   * - 10 x 143, 2
     - 138, 84
     - 528.2, 572.5
     - 5, 2
     - 1,164.4, 951.6
   * - 17 x 36, 4
     - 130, 77
     - 221.1, 245.9
     - 2, 1
     - 475.6, 412.1
   * - 38 x 143, 1
     - 398, 275
     - 563.2, 596.9
     - 5, 2
     - 1,199.4, 976.0

Over the nine instances this is 8,179 cells and 11 macros fewer, 249.5 um2
less synthesis area and 995 um2 less footprint.

``abz_cksum`` (5,011 cells, +485.8 ps), ``abz_verify`` (22,142 cells,
+486.2 ps) and ``abz_inflate`` kept their RTL storage under the rule of
3eebf32 and were not run again alone. The decoder's arrays stay in flops, each
with its reason at the array, because they are read or written at several
places per cycle.

At d73f2eb the RAM rule was changed to count the halo that the floorplan keeps
around each macro, 10 um at its left and right sides and 2 um at its top and
bottom. A ``fakeregfile_32x46`` then costs 542.5 um2 instead of 209.7 um2, and
a ``fakeregfile_128x64`` 1,066.3 um2 instead of 464.7 um2. The arrays in the
table below move from macros to flops, which takes 54 of the 935 macros out of
the engine. Every other instance keeps its mapping and its macro kind. The
engine was not synthesized again before the release candidate, so the table of
the run at 76618b8 above still counts these macros, as do the layouts of the
distance build, the completion block, the reduced write engine, the reduced
command processor and the SG walker (Layouts with ideal clocks).

The table gives ``make synth SYN_TOP=abz_ram_1r1w SYN_PARAMS="Width <w>
Depth <d>"`` with ``SYN_CORES=2``, before at 2b4c847 and after at d73f2eb and
15b777d, which have the same RTL. The track FIFOs were run within their
channel (``make synth SYN_TOP=abz_dma_wr_chan``), because the change builds
them as flop FIFOs instead of through the wrapper. The footprint counts the
floorplan's halo in both columns.

.. list-table::
   :header-rows: 1

   * - Array
     - Shape, instances
     - Cells before, after
     - Area before, after (um2)
     - Macros before, after
     - Footprint before, after (um2)
   * - Literal/length order arrays of the tree builder
     - 9 x 72, 2
     - 42, 3,910
     - 287.5, 523.0
     - 1, 0
     - 1,078.6, 523.0
   * - Literal/length rank arrays of the tree builder
     - 10 x 143, 2
     - 84, 8,488
     - 572.5, 1,137.1
     - 2, 0
     - 2,154.8, 1,137.1
   * - Literal/length node banks of the tree builder
     - 17 x 36, 4
     - 77, 3,746
     - 245.9, 498.9
     - 1, 0
     - 924.1, 498.9
   * - Distance rank array of the tree builder
     - 10 x 30, 1
     - 47, 1,746
     - 109.3, 243.7
     - 1, 0
     - 569.4, 243.7
   * - Datapath result RAMs of the completion block
     - 104 x 16, 2
     - 463, 9,636
     - 377.4, 1,299.4
     - 3, 0
     - 1,757.6, 1,299.4
   * - Job RAM of the completion block
     - 65 x 16, 1
     - 289, 6,082
     - 247.9, 818.3
     - 2, 0
     - 1,168.0, 818.3
   * - Write result RAMs of the completion block
     - 40 x 16, 2
     - 178, 3,759
     - 128.9, 507.2
     - 1, 0
     - 589.0, 507.2
   * - Data buffers of the descriptor and SG list reads
     - 256 x 8, 5
     - 1,120, 11,192
     - 782.1, 1,631.9
     - 6, 0
     - 3,542.4, 1,631.9
   * - Track FIFOs of the write engine, whole channel
     - 22 x 16, 3
     - 25,130, 26,751
     - 3,258.7, 3,356.7
     - 1, 0
     - 3,718.8, 3,356.7

Over the 22 instances this adds 127,443 cells and 10,460.6 um2 of synthesis
area, and it saves 17,241.3 um2 of footprint. The synthesis slack of each run
after the change is at least +981.3 ps.

Three arrays lie nearest the break-even point under the rule of d73f2eb. The
RAM part of the read engine's info FIFOs (23 x 30) stays in one
``fakeregfile_32x46``, which the rule counts at 542.5 um2 against 552.0 um2 in
flops. Its run gives 103 cells, 117.7 um2 and a 577.8 um2 footprint under both
rules. The write result RAMs of the completion block (40 x 16, in the table)
move to flops, counted at 512.0 um2 against 542.5 um2. The RAM part of the
encoder's beat FIFO (271 x 14) would also move to flops (3,035.2 um2 against
3,254.8 um2 for six macros), but the flop FIFO that replaces it would hold
16 x 271 = 4,336 bits, and ``make synth SYN_TOP=abz_enc_pack`` with the new
halo alone stopped at the flow's memory check. A RAM FIFO therefore keeps its
RAM part in macros wherever its flop form would hold more than 4,096 bits.
``abz_enc_pack`` then gives the same figures before and after (18,592 cells,
2,911.5 um2, 6 macros, +1,361.7 ps).

After the change ``make test-top-macro`` passed ``smoke``, ``ecc`` and
``random``. The unit tests ``prim``, ``prim_macro``, ``huff_tree``,
``lz_match``, ``inflate`` and ``formal_sva``, the 66 runs of ``make
test-top``, the 23 tasks of ``make formal``, ``make lint`` and ``make elab``
passed too. ``make coverage`` and ``make mutants`` were not run. ``make perf``
printed the same lines at 2b4c847 and at 15b777d, because the flop build
differs only in the track FIFOs, whose two forms agree in every cycle. The
README's table of measured results gives the figures of that run.

Layouts with ideal clocks
^^^^^^^^^^^^^^^^^^^^^^^^^

These layouts timed the ports against an ideal outside clock, before the
insertion-delay model of Sub-block budgets, and most are of RTL older than the
release candidate. They are not part of the README's release table. Each ran
``make pnr`` at 3 ns with ``CORNERS = WC BC`` under the ``syn/config.mk`` and
``syn/constraint.sdc`` of the commit in the table, and the last column gives
the result of ``make pnr-check``. Layout results gives the command, run time
and peak memory of each.

.. list-table::
   :header-rows: 1

   * - Unit, size and parameters
     - Cells
     - Macros
     - Routed nets, DRC
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Commit
     - Check
   * - ``abz_cksum``, full, before the CRC-32 and Adler-32 split
     - 4,727
     - 0
     - all, 0
     - +408.9, +1,275.5
     - +11.3, +46.9
     - not recorded
     - passes
   * - ``abz_verify``, full
     - 23,676
     - 0
     - all, 0
     - +203.8, +610.1
     - +41.8, +47.6
     - 866d1f0
     - passes
   * - ``abz_integrity``, full
     - 1,567
     - 0
     - all, 0
     - +1,677.7, +1,849.7
     - +1.3, +37.5
     - 4bfac17
     - passes
   * - ``abz_dma_wr``, reduced (``DecompWrite 0 RecordWrite 0``)
     - 29,047
     - 1
     - 29,357 of 29,357, 0
     - +393.1, +719.6
     - +54.4, +24.6
     - dec7b5b
     - passes
   * - ``abz_huff_build``, distance build (``Symbols 30 NumRd 3``)
     - 25,833
     - 1
     - 25,743 of 25,743, 0
     - +693.5, +1,282.3
     - +21.0, +15.2
     - 2e768ba
     - passes
   * - ``abz_cmd_cpl``, block of ``abz_cmd``, full
     - 16,228
     - 10
     - 17,439 of 17,439, 0
     - +165.2, +598.3
     - +40.4, +37.1
     - 9f1755e
     - passes
   * - ``abz_cksum``, full
     - 5,346
     - 0
     - 5,404 of 5,404, 0
     - +540.5, +1,335.3
     - +23.2, +45.5
     - dcac9f2
     - passes
   * - ``abz_cmd``, reduced (``Queues 1 Tags 2``)
     - 30,816 after synthesis
     - 10
     - detailed routing stopped
     - +635.4 at WC after global routing
     - none negative after global routing
     - dcac9f2
     - not reached
   * - ``abz_dma_rd_chan``, block of ``abz_dma_rd``, full
     - 14,427 at floorplan
     - 5
     - not routed
     - not reached
     - not reached
     - dcac9f2
     - fails
   * - ``abz_enc_pack``, block of ``abz_enc``, full, sub-block budgets
     - 18,201
     - 6
     - 18,741 of 18,741, 0
     - +1,029.9, +1,444.1
     - +50.0, +15.3
     - 8caea1a
     - passes
   * - ``abz_inf_copy``, block of ``abz_inflate``, full, sub-block budgets
     - 21,577 in synthesis
     - 64
     - stopped in global routing, congestion
     - -809.3 at WC after global routing and its repair
     - not measured
     - b68e4b7
     - fails setup
   * - ``abz_inf_copy``, output registered, 20% utilization
     - 33,633 after clock tree synthesis
     - 64
     - stopped after clock tree synthesis
     - -913.0 at WC after clock tree synthesis and its repair
     - not measured
     - 5024645
     - fails setup
   * - ``abz_inf_copy``, output and write-back registered, 20% utilization
     - 34,246 after global routing
     - 64
     - detailed routing stopped at 20% of its first pass (memory)
     - -5.5, +832.3 after global routing
     - +83.8, +6.1 after global routing
     - 2e994fd
     - not reached
   * - ``abz_lz_select``, block of ``abz_lz_match``, full, sub-block budgets
     - 4,518
     - 0
     - 4,947 of 4,947, 0
     - +794.4, +1,589.9
     - -9.9, -10.0
     - 78ba76a
     - fails hold
   * - ``abz_lz_select``, block of ``abz_lz_match``, full, sub-block budgets, feedthroughs buffered
     - 4,519
     - 0
     - 4,948 of 4,948, 0
     - +792.3, +1,592.4
     - +2.6, +1.4
     - c7927eb
     - passes
   * - ``abz_enc_ctrl`` with ``abz_enc_fetch``, block of ``abz_enc``, full, sub-block budgets
     - 17,954
     - 0
     - 18,392 of 18,392, 0
     - +556.0, +1,730.9
     - +23.7, +30.9
     - c7927eb
     - passes
   * - ``abz_inf_src``, block of ``abz_inf_dec``, full, sub-block budgets
     - 4,685
     - 0
     - 4,931 of 4,931, 0
     - +1,329.4, +1,635.9
     - +11.1, +22.1
     - c7927eb
     - passes
   * - ``abz_inf_frame``, block of ``abz_inf_dec``, full, sub-block budgets
     - 3,160
     - 0
     - 3,228 of 3,228, 0
     - +595.7, +1,655.9
     - +17.2, +29.8
     - c7927eb
     - passes
   * - ``abz_lz_hash``, block of ``abz_lz_match``, full, sub-block budgets
     - 16,714
     - 0
     - 16,808 of 16,808, 0
     - +1,215.5, +1,784.4
     - +31.5, +39.3
     - c7927eb
     - passes
   * - ``abz_dma_rd_chan``, block of ``abz_dma_rd``, full, sub-block budgets, 10 um macro halo
     - 19,133
     - 5
     - 19,656 of 19,656, 0
     - +671.8, +1,293.5
     - +80.7, +11.2
     - c7927eb
     - passes
   * - ``abz_dma_sg_walk``, block of ``abz_dma_rd``, full, sub-block budgets
     - 20,001
     - 6
     - 20,508 of 20,508, 0
     - +701.7, +1,275.6
     - +46.7, +20.7
     - c7927eb
     - passes
   * - ``abz_cmd_dispatch``, block of ``abz_cmd``, full, sub-block budgets
     - 8,825 after synthesis
     - 0
     - not placed, 3,274 port bits for 2,360 pin places
     - not reached
     - not reached
     - c7927eb
     - fails
   * - ``abz_cmd_dispatch``, block of ``abz_cmd``, full, sub-block budgets, die at 13% utilization
     - 13,939
     - 0
     - 16,501 of 16,501, 0
     - +814.5, +1,618.6
     - +47.8, +23.7
     - c7927eb
     - passes
   * - ``abz_lz_table``, block of ``abz_lz_match``, reduced (``TableRows 128 TableBanks 4``), sub-block budgets
     - 20,111
     - 4
     - 20,433 of 20,433, 0
     - +1,454.0, +1,771.9
     - +72.7, +12.1
     - c7927eb
     - passes
   * - ``abz_cmd_regs``, block of ``abz_cmd``, full, sub-block budgets, die at 20% utilization
     - 15,332
     - 0
     - 16,503 of 16,503, 0
     - +1,023.4, +1,402.8
     - +23.0, +10.1
     - c7927eb
     - passes
   * - ``abz_tok_hist``, block of ``abz_tok_buf``, full, sub-block budgets
     - 28,664
     - 16
     - 29,569 of 29,569, 0
     - +1,061.3, +1,574.2
     - +86.3, +13.6
     - c7927eb
     - passes
   * - ``abz_inf_hdr``, block of ``abz_inf_dec``, reduced (``ClLanes 1``), sub-block budgets
     - 24,740
     - 0
     - 24,716 of 24,716, 0
     - +591.8, +739.1
     - +51.9, +35.2
     - c7927eb
     - passes

The rows before the write engine were checked before the layout check counted
rows without a tap cell. The rows before c7927eb were floorplanned with a
narrower macro halo than the 10 um of ``syn/config.mk`` (Macros in the
floorplan). Commits 2e768ba and 9f1755e have the RTL of dec7b5b, and 8caea1a
and b68e4b7 that of dcac9f2 and f2a26cd. The rows at c7927eb were laid out
with the flow of that commit, whose ``syn/repair_buffers.tcl`` puts a buffer on
every port-to-port feedthrough before the clock tree stage, and with the port
budgets of the engine run at 76618b8. The later RTL changes of the ideal-clock
flow, in the copier and in the decoder's own logic, touch none of these
blocks.

State of the units after these layouts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A unit over 40,000 cells at its default size is laid out at a reduced size.
One that stays over 40,000 cells at its smallest size, or whose reduced layout
did not finish, is laid out as its blocks, each with the port budgets that the
whole-engine timing leaves it (Sub-block budgets). The table gives the state
of each unit after the layouts with ideal clocks, before the insertion-delay
model:

.. list-table::
   :header-rows: 1

   * - Unit
     - Passing
     - Failing or not finished
     - Not laid out
   * - ``abz_cksum``, ``abz_verify``, ``abz_integrity``
     - whole, full size
     -
     -
   * - ``abz_dma_wr``
     - whole, ``DecompWrite 0 RecordWrite 0``
     -
     -
   * - ``abz_dma_rd``
     - read channel, list walker
     -
     - the arbiter (256 cells)
   * - ``abz_cmd``
     - completion block (default budget), dispatch block, register block
     - whole at ``Queues 1 Tags 2``, stopped twice in detailed routing for memory (+635.4 ps at WC after global routing)
     - fetch block (11,002 cells, its layout at 8% utilization was stopped in detailed routing), queues (1,881 each)
   * - ``abz_lz_match``
     - selection, hash, table at ``TableRows 128 TableBanks 4``
     -
     - window (55,972 cells at ``WindowSize 2048``, 64 macros), unpacker (3,531), output queue (4,440), own logic (7,025)
   * - ``abz_tok_buf``
     - history block
     -
     - raw and match rings (160 and 192 macros)
   * - ``abz_huff_tree``
     - distance build (``Symbols 30 NumRd 3``)
     -
     - literal/length build (23,939 cells at ``Symbols 16 NumRd 2``), code-length build, header and code pass
   * - ``abz_enc``
     - packer, sequencer with its fetch block
     -
     - pipeline (38,749 cells), lane and header tables
   * - ``abz_inflate``
     - decoder's bit source and framing parser, header parse at ``ClLanes 1``
     - copier (-5.5 ps at WC after global routing at 2e994fd, detailed routing stopped at 16.2 GB)
     - decoder's table build (39,772 cells at its smallest valid size), distance table (31,892) and own logic (12,907)

Cell counts in the last column are from synthesis. The blocks in that column
were not laid out for one of two reasons. The table build has 39,772 cells at
its smallest valid setting, the window 55,972 cells at ``WindowSize 2048``,
most of it logic that does not shrink with the window, and the rings hold 160
and 192 macros, two and a half to three times the copier's. The others (the
literal/length build, the encoder's pipeline, the distance table and the
command processor's fetch block) were sized or floorplanned for layout but did
not get the memory of the shared machine in time, because two or three
layouts of up to 10.5 GB each held it.

Several blocks were laid out more than once. The history copier missed setup
by 809.3 ps at b68e4b7 on its path from the history macros through the SECDED
decode to ``chunk_o``, and 596 ps of that was the clock insertion delay that
the ideal-clock budgets leave out. The copier was then changed to register its
output chunk (one cycle of latency, same throughput) and to write each
completed history word a cycle later, and it is floorplanned at 20%
utilization, because its 64 macros and their halos alone fill the core at
30%. At 2e994fd it routes globally without overflow and misses setup by 5.5 ps
at WC on three macro read addresses, whose paths from ``tok_i`` carry hold
buffers for the 80 ps minimum input delay against the macros' clock insertion
delay. Its detailed routing rose from 8.3 GB at 10% to 16.2 GB at 20% of the
first pass and was stopped, because the machine could not hold it. That was
the second attempt of this design, so the copier is listed as a miss.

The selection failed hold by 10 ps at 78ba76a on a bare wire from
``out_ctl_i[130]`` to ``grp_o[173]``, which the flow's hold repair left
without a buffer. It passes at c7927eb, where the feedthroughs are buffered.
The read channel failed its first attempt in the clock tree stage on hold
buffers in a macro channel without rows, and passes with the 10 um halo. The
command processor at ``Queues 1 Tags 2`` (30,816 cells, 8,209 hold buffers)
was stopped twice by the operating system in detailed routing, at 11.3 GB,
while other jobs ran. Its blocks are laid out instead. Their dies are sized
for their ports in ``syn/config.mk``, because the dispatch block's 3,274 port
bits did not fit the pin places of a die at 30% utilization.

The detailed routing of the dispatch block, the reduced table and the header
parse was started again from their global routes, because the first start of
each was stopped before it finished.

Gate-level runs of unit netlists
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The table lists the runs of ``make gate JOBS=2 GATE_TOP=<unit>
GATE_NETLIST=<netlist>`` on the netlists of ``make synth SYN_TOP=<unit>`` at
commit 866d1f0, whose RTL also makes up the rest of the engine. Build is the
wall-clock time of the Verilator build of the smoke test on a shared machine,
and Cells counts every instance in the netlist, RAM macros included.
``smoke`` simulates 13.4 us (about 4,470 cycles) in every run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Build (s)
     - ``smoke``
     - Reset from X
   * - ``abz_cksum``
     - 4,643
     - 369
     - Passed in 5 s
     - Failed, because the unit has no ready, valid or irq output
   * - ``abz_verify``
     - 21,105
     - 320
     - Passed in 4 s
     - Passed, 14 bits
   * - ``abz_cmd``
     - 70,183
     - 468
     - Passed in 6 s
     - Passed, 28 bits
   * - ``abz_dma_wr``
     - 79,758
     - 441
     - Passed in 4 s
     - Passed, 16 bits
   * - ``abz_enc``
     - 98,432
     - 454
     - Passed in 14 s
     - Passed, 3 bits
   * - ``abz_huff_tree``
     - 200,920
     - 724
     - Passed in 19 s
     - Passed, 3 bits
   * - ``abz_lz_match``
     - 276,239
     - 883
     - Passed in 16 s
     - Passed, 3 bits
   * - ``abz_dma_rd``
     - 162,779
     - 400
     - Passed in 13 s
     - Passed, 12 bits
   * - ``abz_tok_buf``
     - 374,168
     - 726
     - Passed in 16 s
     - Passed, 3 bits

The ``abz_dma_rd`` and ``abz_tok_buf`` netlists (commit 866d1f0) were run later
than the others, with the rest of the engine in the RTL of commit 7272bf7,
which differs from 866d1f0 in size parameters and timing changes of other
units.
They used the earlier flow, which flattened the cells with Yosys, ran
``smoke`` alone and checked only ready, valid and ``irq_o`` outputs after reset,
so the reset check of ``abz_cksum`` had nothing to check. ``abz_inflate`` was not
run, because its full-size synthesis had not finished then.
