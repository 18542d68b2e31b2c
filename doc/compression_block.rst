Block encoding and framing
==========================

The back end of the compressor turns the blocks cut by the match finder into the output
stream. The token buffer keeps every input byte of a block in the raw ring and every match in
the match ring, and counts the symbols. The tree builder turns the counts into a code bank. The
encoder then takes the blocks in order, chooses a block type for each, writes the block with the
codes of its bank, wraps the job's stream in its framing and packs it into 256-bit words. This
section gives the rules that fix every bit of that stream once the tokens and the code banks are
known. The match rules and the tree rules are given in their own sections.

Block type
----------

When the encoder starts a block it knows the bit position ``p`` of the output, which is the number
of bits already written into the current output byte (0 to 7). The first block of a job starts at
``p = 0``, because every framing header is a whole number of bytes. The encoder computes the exact
size in bits of the block in each of the three block types and writes the smallest. A tie goes to
stored, and a tie between fixed and dynamic goes to fixed.

Let ``L`` be the number of input bytes of the block and ``n`` the number of stored sub-blocks
(``n = 1`` for ``L`` up to 65,535 and ``n = 2`` for a block of 65,536 bytes). The sizes are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Type
     - Size in bits
   * - Stored
     - ``8*L + 40*n - 5 + ((5 - p) mod 8)``
   * - Fixed
     - ``3`` plus the fixed code of every literal, length and distance of the block, their extra
       bits, and the 7-bit end-of-block code
   * - Dynamic
     - ``3`` plus the dynamic header (HLIT onward, as given in the tree rules) plus the dynamic
       code of every literal, length and distance, their extra bits, and the end-of-block code

The stored size counts, for the first sub-block, the 3 header bits, the zero bits up to the next
byte boundary and the 32 bits of LEN and NLEN. Every later sub-block starts on a byte boundary and
costs 40 bits before its data. The fixed and dynamic sizes are the ``fixed_bits`` and ``dyn_bits``
that the tree builder delivers with the code bank. After a stored block the bit position is 0. After
a fixed or dynamic block of ``S`` bits it is ``(p + S) mod 8``.

Stored blocks
-------------

A stored block is written as sub-blocks of 65,535 bytes in input order, and the last sub-block
carries the rest (1 to 65,535 bytes). Each sub-block consists of BFINAL, BTYPE ``00``, zero bits up
to the next byte boundary, LEN as a 16-bit little-endian number, NLEN (the ones' complement of LEN)
and LEN bytes copied from the input. A 65,536-byte block therefore becomes a sub-block of 65,535
bytes followed by a sub-block of 1 byte.

BFINAL is set only in the last sub-block of the final block. Every other sub-block has BFINAL
clear, including the first sub-block of the final block.

Final block and end of stream
-----------------------------

The final block is the block that ends the job, and only it has BFINAL set. After the final block
the stream is filled with zero bits up to the next byte boundary, and the framing trailer follows.
A raw stream has no trailer, so it ends with these fill bits.

Empty input
-----------

A job with no source bytes gives one final block with ``L = 0``. The rule above chooses a fixed
block (10 bits against 40 for stored), which holds only the end-of-block code. The streams are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Framing
     - Bytes of an empty job (hexadecimal)
   * - Raw
     - ``03 00``
   * - zlib
     - ``68 05 03 00 00 00 00 01``
   * - gzip
     - ``1f 8b 08 00 00 00 00 00 04 ff 03 00 00 00 00 00 00 00 00 00``

Framing
-------

The framing is taken from the job. The header is written before the first block and the trailer
after the fill bits of the final block.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Framing
     - Header
     - Trailer
   * - Raw
     - none
     - none
   * - zlib
     - ``68 05``: CM 8, CINFO 6 (a 16 KiB window), FLEVEL 0, no preset dictionary, FCHECK 5
     - Adler-32 of the source, most significant byte first (4 bytes)
   * - gzip
     - ``1f 8b 08 00 00 00 00 00 04 ff``: CM 8, FLG 0, MTIME 0, XFL 4, OS 255
     - CRC-32 of the source, then the source length modulo 2\ :sup:`32`, each least significant
       byte first (8 bytes)

The gzip header carries no optional fields, and the zlib header declares no preset dictionary.

Output words
------------

The compressed stream of a job leaves the compressor as ``beat_t`` words. Byte ``k`` of the stream
is placed in bits ``8*(k mod 32) + 7`` down to ``8*(k mod 32)`` of beat ``k / 32``, and inside a
byte the first bit of the bitstream is bit 0. Every beat of a job carries 32 bytes except the last,
which has ``last`` set and carries ``((N - 1) mod 32) + 1`` bytes, where ``N`` is the length of the
stream. A successful stream always holds at least 2 bytes, so its last beat is never empty. The
streams of consecutive jobs never share a beat.

Buffering and rates
-------------------

The token buffer and the encoder hold the following state. Every block starts on a new row of
both rings, and the short last group of a job takes a whole slot of the raw ring.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Storage
     - Organization
     - Use
   * - Raw ring
     - 4,096 rows of 32 bytes (four groups), SECDED
     - Input bytes of two blocks of up to 64 KiB
   * - Match ring
     - 8,192 rows of four matches, SECDED
     - Start in the block, length and distance of every match of two blocks
   * - Literal counters
     - 2 banks of 8 lane copies of 256 counters
     - Literal counts, cleared as the tree builder reads them
   * - Length and distance counters
     - 2 banks of 29 and 30 flop counters
     - Cleared when the tree builder releases the bank
   * - Code banks
     - 2 banks: a literal table per lane, length and distance codes, header words, sizes
     - Written by the tree builder while the bank is not full

Both rings free their rows as the encoder passes them, so the match finder can run one block
ahead while the tree of the next block is built. After reset the token buffer clears its literal
counters, which takes 256 cycles, and takes no group before that.

A code bank becomes full with the tree builder's completion and is freed 4 cycles after the
encoder has issued the last item of that block, once its last table lookup has passed. Banks are
used in the order 0, 1, 0, 1.

The encoder writes a stored block at 32 bytes a cycle and a fixed or dynamic block at one group
a cycle, skipping the groups that lie wholly inside a match. Each block costs about 6 cycles more,
plus one cycle for every 128 bits of dynamic header. A block of literals without matches is
therefore encoded at just under 8 bytes a cycle.

An ECC injection request on the raw or match ring applies to the next row written to that ring.
The raw ring reports an ECC event each time the encoder reads a row. That is once per row in both
stored and Huffman blocks, except the row in which a stored block is split, which is read twice.
The match ring reports one event for each row of matches read.

Completion
----------

The compressor gives one result per job, in job order, after the last beat of that job has left
the packer.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``tag``
     - Tag of the job
   * - ``err``
     - ``ErrNone``, or the first error of the job
   * - ``bytes_consumed``
     - Number of source bytes of the job
   * - ``bytes_produced``
     - ``N``, the length of the stream including the framing header and trailer
   * - ``crc32``
     - CRC-32 of the source bytes (the gzip checksum), for every framing
   * - ``adler32``
     - Adler-32 of the source bytes (the zlib checksum), for every framing

An empty job reports a CRC-32 of ``00000000`` and an Adler-32 of ``00000001``.

Errors
------

A job fails on an error in its source stream, which the match finder passes on with its code, or
on an uncorrectable ECC error in the window, the raw ring or the match ring (``ErrEccUncorr``).
The first error of the job is the one reported. A corrected single-bit error does not fail the job.
A ring error counts only when the encoder reads the row. The raw ring rows of groups that lie
wholly inside a match are never read, and the match ring rows of a block written as stored are
never read, so an error there leaves the job good.

Once a job has failed, the encoder writes nothing more of its stream. The beats already delivered
stay as they are, and the stream ends with a beat that has ``last`` set, carries 0 bytes and holds
the error code. The encoder still takes in the rest of the job's blocks and frees their ring space
and code banks, so the next job starts normally. In the result of a failed job,
``bytes_produced`` counts the bytes of the full beats delivered before the error beat. The fields
``bytes_consumed``, ``crc32`` and ``adler32`` then cover only the source bytes that reached the
token buffer and are given for diagnosis only, so a testbench must not compare them.
