Decompression
=============

The decompressor (``abz_inflate``) turns one raw, zlib or gzip stream per job
into the original bytes. It is built from three units:

* the Huffman decoder (``abz_inf_dec``) parses the framing and the block
  headers, builds the decode tables and turns the bit stream into tokens
  (literal runs, matches and one end record per job);
* the history copier (``abz_inf_copy``) expands the tokens into bytes, eight a
  cycle, from a 32 KiB history, and checks every distance and the destination
  size. Its save unit (``abz_inf_save``) reads the history out at the end of a
  job that continues in a later job;
* the checksum unit (``abz_cksum``) computes the CRC-32 and Adler-32 of the
  output for the trailer check and the completion record.

A token FIFO decouples the decoder from the copier. The output bytes are packed
into 256-bit beats behind the copier. The decompressor handles one job at a
time, in the order the jobs arrive, and always takes its job's whole source
stream, up to the beat marked ``last``, before it starts the next job.

Ports
-----

Every stream is a valid/ready handshake under the stream rule of the interface
specification. All ports are synchronous to ``clk_i`` and ``rst_ni`` is
asynchronous and active low.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - ``djob_t``
     - One job: tag, framing, source length, destination length, dictionary
       (``dict.len`` 0 when the job has none) and stream fields. A job is
       taken only while the decoder is idle and waits in a register when the
       decoder cannot start it at once, so ``job_ready_o`` depends on no field
       of ``job_i``
   * - ``dict_req_valid_o``, ``dict_req_ready_i``, ``dict_req_o``
     - out
     - ``dict_ref_t``
     - One dictionary read for each job with a dictionary, issued when the job
       is taken, in job order
   * - ``dict_valid_i``, ``dict_ready_o``, ``dict_i``
     - in
     - ``beat_t``
     - Dictionary bytes of each request, exactly ``dict.len`` bytes, ending
       with ``last``, whose ``err`` is ``ErrDictRead`` if a beat failed
   * - ``src_valid_i``, ``src_ready_o``, ``src_i``
     - in
     - ``beat_t``
     - Source bytes of each job, exactly ``src_len`` bytes, ending with ``last``
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out
     - ``beat_t``
     - Decompressed bytes in job order, ending with ``last`` (also on error)
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out
     - ``job_done_t``
     - One result per job, in job order. It is issued in the cycle the job's
       last output beat enters the output queue, so it can be presented
       before that beat has been taken
   * - ``hist_ecc_inj_i``
     - in
     - ``ecc_inj_t``
     - Flips one or two code bits of the next history write
   * - ``hist_ecc_evt_o``
     - out
     - ``ecc_evt_t``
     - One-cycle pulse, registered, for each match access or save read whose
       history words were corrected or are uncorrectable (words read but not
       used are not counted)
   * - ``tab_par_inj_i``
     - in
     - ``logic``
     - Arms a parity fault: every entry of the next table build is written
       with the wrong parity. A fixed block reuses the fixed table while it
       is still loaded, so the fault can wait for a later block
   * - ``tab_par_evt_o``
     - out
     - ``logic``
     - One-cycle pulse when a used table entry fails its parity check
   * - ``ctx_req_valid_o``, ``ctx_req_ready_i``, ``ctx_req_o``
     - out
     - ``ctx_req_t``
     - One history save for each job with ``stream.save``, in job order
   * - ``ctx_valid_o``, ``ctx_ready_i``, ``ctx_o``
     - out
     - ``beat_t``
     - Bytes of each save, exactly ``len`` of its request, in 32-byte beats
       that are full except the last, ending with ``last``

The ``last`` output beat of a job carries the job's error code in ``err``
(``ErrNone`` on success). It may carry 0 bytes.

Parameters
----------

The parameters of ``abz_inflate`` set the size of the unit. The engine uses the
defaults, and smaller values are meant for laying out the unit on its own.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``HistBytes``
     - 32768
     - History of the copier in bytes, a power of two. A
       smaller window rejects every distance beyond it with ``ErrDistTooFar``
   * - ``TabLanes``
     - 8
     - Entries written per cycle in the literal/length table build, and the
       number of table banks. A power of two of at least 2
   * - ``SortLanes``
     - 8
     - Symbols placed per cycle in the canonical sort of the table build
   * - ``ClLanes``
     - 4
     - Code-length symbols decoded per cycle, 1 to 4

Fewer lanes lengthen the header parsing and the table build but do not change
any output, error code or byte count.

Framing
-------

The framing comes from the job (``FrameRaw``, ``FrameZlib`` or ``FrameGzip``).
A job with ``FrameRsvd`` completes with ``ErrDescField``, with no output bytes
and 0 bytes consumed.

Raw streams start with the first block header and end with the final block.

zlib streams start with the two header bytes CMF and FLG. The decoder checks,
in this order:

#. ``CMF * 256 + FLG`` is a multiple of 31 (``ErrZlibHeader``);
#. the method in CMF bits 3:0 is 8 (``ErrZlibHeader``);
#. the window size in CMF bits 7:4 is at most 7, which is a window of at most
   32 KiB (``ErrZlibHeader``);
#. FDICT (FLG bit 5) is clear, or the job has a dictionary whose Adler-32
   equals the dictionary identifier DICTID, the four bytes after FLG, most
   significant first. Otherwise ``ErrZlibDict`` is reported after the four
   bytes of DICTID have been read, because zlib's inflate reads them before it
   asks for the dictionary. See `Dictionaries`_.

FLEVEL is not checked. After the final block the decoder skips to the next
byte boundary and reads the Adler-32 of the output, most significant byte
first.

gzip streams start with the ten-byte member header. The decoder checks, in
this order, that the magic bytes are ``1f 8b``, that the method is 8 and that
the reserved flag bits 7:5 are clear, and reports ``ErrGzipHeader`` on the first
that fails. MTIME, XFL and OS are not checked. The optional fields follow in
this order when their flags are set:

.. list-table::
   :header-rows: 1

   * - Flag
     - Field
     - Handling
   * - FTEXT (bit 0)
     - none
     - Ignored
   * - FEXTRA (bit 2)
     - XLEN (2 bytes, little-endian), then XLEN bytes
     - Skipped. Subfields are not checked
   * - FNAME (bit 3)
     - Bytes up to and including a zero byte
     - Skipped
   * - FCOMMENT (bit 4)
     - Bytes up to and including a zero byte
     - Skipped
   * - FHCRC (bit 1)
     - 2 bytes, little-endian
     - Must equal the low 16 bits of the CRC-32 of every header byte before
       it, else ``ErrGzipHcrc``

After the final block the decoder skips to the next byte boundary and reads
the CRC-32 of the output and then ISIZE, the output length modulo 2\ :sup:`32`,
both little-endian. The CRC-32 is checked first (``ErrChecksum``), then ISIZE
(``ErrIsize``). A trailer that the source cuts short fails with
``ErrTruncated``, whatever its CRC-32.

The stream ends at the end of the first gzip member, or after the zlib
trailer or the final block of a raw stream. Any bytes that follow are taken
from the source and discarded without being examined, and bytes consumed
tells you where the stream ended.

Dictionaries
------------

A job with a dictionary (``job_i.dict.len`` of 1 to 32,768) has its dictionary
read through ``dict_req_o`` when the decompressor takes the job, never earlier,
and one job's dictionary at a time. Before the job's first output byte, the
copier writes the whole dictionary into the history, 8 bytes a cycle or more,
and a second Adler-32 unit computes the dictionary's checksum from the same
beats. The load starts only when the previous job's last history write is
done.

The stream decides whether the dictionary is in force, as in zlib. For a raw
stream it always is. For a zlib stream it is in force when FDICT is set and
DICTID equals the dictionary's Adler-32. FDICT with a different DICTID, or with
no dictionary in the job, fails with ``ErrZlibDict``. A zlib stream with FDICT
clear is decoded with an empty history, and its dictionary is loaded but not
used. gzip jobs never have a dictionary.

Dictionary bytes count as history and never as output. The history pointer,
the register of recent bytes and the distance check count them, but they are
not sent on ``out_o``, not counted in bytes produced and not fed to the
output checksums. With the dictionary in force, a distance is too far when it
exceeds the bytes produced so far plus ``dict.len``. In every case it is too
far when it exceeds 32,768.

A dictionary stream that has started is always taken to its last beat. When a
job fails before its dictionary has been loaded (a header error, a source
error), the copier discards the rest of the dictionary before it ends the job,
and the next job's load starts only after that beat. A dictionary beat with
``ErrDictRead`` fails the job with that code, which takes precedence over any
stream or source error of the same job. The job's source is then taken and
discarded as after any error, and no output byte is sent, because the load
ends before the first one.

Streams
-------

One DEFLATE stream can be carried by several jobs in turn. A job with
``stream.cont`` continues the stream of the job before it, and a job with
``stream.more`` leaves it open for the next one. The decompressor keeps nothing
between the two jobs, so you can run other jobs between them. What the next job
needs (the history, the running checksums and length, and the bits left in the
last byte) comes back to it in ``job_i`` from the context that the command
processor loads. A job with neither flag is a whole stream, and all the rules
above apply to it unchanged.

A cont job brings the stream's history as its dictionary, ``hist_len`` bytes
that end with the last byte the stream produced, and the copier loads it as
described in `Dictionaries`_. For a cont job the history is always in force,
whatever the framing. The decoder expects no framing header, because the first
job of the stream has read it, but the framing still decides the trailer. The
output checksums start from ``stream.crc32`` and ``stream.adler32``, and a gzip
trailer's ISIZE is compared with ``stream.total_len`` plus the bytes produced,
modulo 2\ :sup:`32`. A job without cont starts from CRC-32 ``00000000``,
Adler-32 ``00000001`` and length 0, whatever its seed fields hold.

Leftover bits
~~~~~~~~~~~~~

The ``stream.bit_count`` bits of ``stream.bits`` (0 to 7, first bit in bit 0)
are placed in the bit buffer ahead of the first source byte of a cont job. They
are the unread end of the previous job's last byte, so the next byte boundary,
which a stored block or the trailer skips to, lies right after them. They are
not source bytes and are not counted in bytes consumed.

History check
~~~~~~~~~~~~~

At the end of the preload the copier compares the Adler-32 of the history with
``stream.hist_adler32``. A cont job with no history expects ``00000001``. A
mismatch fails the job with ``ErrCtx`` before any output byte, with 0 bytes
consumed and produced. ``ErrDictRead`` takes precedence over ``ErrCtx``, and
``ErrCtx`` over every other code of the job.

A distance is too far when it exceeds ``hist_len`` plus the bytes produced so
far in the job, and in every case when it exceeds 32,768.

End of a job
~~~~~~~~~~~~

A job with more normally ends at a block boundary. Its decoder waits for at
least 8 bits before it reads a block header. When the source ends with fewer
than 8 bits left where a block header would start (after a block, after the
framing header, or at the start of a cont job), the job completes with
``ErrNone`` and bytes consumed equal to ``src_len``. No trailer is read. The 0 to 7 bits left are reported in
``done_o.stream`` for the next job. A more job whose input ends anywhere else
fails with ``ErrTruncated``, as any job does.

A more job that reaches the final block reads and checks the trailer, completes
as a whole stream does (bytes consumed is the length of the stream) and reports
``ended``. A job without more must reach the final block and its trailer.

History save
~~~~~~~~~~~~

A job with ``stream.save`` sends its history once the job's last history write
is done and the jobs before it have their results, and before the next job's
preload starts. The save unit reads the last ``hist_len'`` bytes of the
history, oldest first, 16 bytes a cycle, and computes their Adler-32 at the same
rate. It sends one request ``{tag, addr = stream.ctx_addr, len = hist_len'}``
on ``ctx_req_o`` and then the bytes on ``ctx_o``. The job's result and its last
output beat follow the save, and the next job waits for it, so the write engine
must take the save beats without waiting for the job's output to end.

``hist_len'`` is the history in force plus the bytes produced, at most 32,768.
The history in force is ``hist_len`` for a cont job, ``dict.len`` for a first
job whose dictionary is in force, and 0 otherwise. A zlib stream without FDICT
therefore leaves its dictionary out, and a later job cannot reach into it. A
job that has already failed when the save starts sends ``len`` 0 and one empty
beat with ``last``, so every save job gives exactly one request. A failure found
after the save (``ErrChecksum``, ``ErrIsize``) does not change what was sent.
An uncorrectable history word read by the save fails the job with
``ErrEccUncorr``.

The history is a 32 KiB ring, and the save reads it in order across the wrap.
The last word of the job is usually still partial and is taken from the
copier's assembly register. A full history takes 2,049 read cycles and about 6
more for the request and the pipeline.

Completion values of a stream job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``done_o.stream`` (``stream_end_t``) holds what the next job of the stream needs.
The CRC-32 and Adler-32 of ``done_o`` are the running values of the stream.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``total_len``
     - The length seed of a cont job (else 0) plus the bytes produced
   * - ``hist_len``
     - ``hist_len'`` of the save, 0 for a job without save or one that failed
       before it
   * - ``hist_adler32``
     - Adler-32 of the saved bytes, ``00000001`` when none were saved
   * - ``ended``
     - Set when the job reached the final block
   * - ``bit_count``, ``bits``
     - The bits left at the end of a more job, first bit in bit 0, zero above
       ``bit_count``. Both 0 unless the job ended at a block boundary

Blocks
------

Each block starts with BFINAL and BTYPE. A stored block skips to the next byte
boundary and reads LEN and NLEN, and its LEN bytes are then copied at up to 8
bytes a cycle. A stored block may be empty (LEN 0). Fixed blocks use the code
of the DEFLATE format specification. Their table is built by the first fixed
block and stays loaded for later fixed blocks until a dynamic header replaces
it. A dynamic block carries its own codes.

The header of a dynamic block is read by the header parser (``abz_inf_hdr``)
inside the decoder, which also holds the code lengths. It reads the code-length
code in one cycle and then up to four code-length symbols a cycle. The
symbols are decoded into registers a cycle before they are taken, so the
decode does not drive the consume or the header state in the same cycle. A
decoded symbol whose bits had not all arrived when it was decoded is dropped
and decoded again. The
literal/length decode table has a 10-bit primary part and secondary tables for
longer codes. It is built several
entries a cycle, and its build starts as soon as the last literal/length code
length is known, while the distance code lengths are still being read. A
primary entry holds two literals when both of their codes fit in its 10 bits,
with the length of the first code. When the source ends after the first code
of such a pair but inside the second, the first literal is sent alone before
the job fails.
The design target for header parsing and table build is 300 cycles per
dynamic block. The table build takes about 180 cycles once the last
literal/length code length is known: the code-space limits of every length
(5 cycles), a sort of the symbols into canonical order, 8 a cycle, the 1,024
primary entries, 8 a cycle, and the secondary tables.

In the decode loop the decoder resolves, in one cycle, a literal/length
symbol with its extra bits and, for a length, the distance symbol with its
extra bits. A code longer than 10 bits takes one more cycle. The distance code
is decoded from a small register table at every offset at which it can start,
while the literal/length entry is being read. The table holds the code length
plus extra bits of every rank, so each offset yields the bits that a token
ending there consumes, and the loop holds one table read, a select and one
shift. Each offset gives only the bit count, the code length, the rank and
whether the symbol is usable. The distance value is formed once, in the cycle
after the token leaves the loop, from the window bits held with the token. The
window step and the next table read depend only on the entry kind, the window
fill and the room in the token FIFO. The token checks (parity, truncation,
unused codes) run beside them and only decide whether the token is sent and
where the job stops. A literal or length waits while the token FIFO is full,
and this includes a length whose distance code is unused. Its error is
therefore taken in a cycle in which the window moves by the same bits that
are consumed.

The copier writes up to 8 bytes a cycle into the history and copies matches
from it. The history is held as two banks of 8-byte words (even and odd
words), so that 8 bytes at any offset are read in one access. Each word is
written from a register in the cycle after it is complete, so a copied word
is decoded in one cycle and encoded for its write-back in the next. The
bytes not yet in the history when a read is issued are at most the 23 before
the current output position. A match with a distance of at most 32 takes its
bytes from a register of the 32 most recent output bytes instead, which
covers them, and a distance under 8 replicates the pattern within the cycle.
A longer match is copied 8 bytes a cycle.

The bytes of an item leave the copier one cycle after its history read. The
SECDED-corrected chunk is registered in a two-entry output stage, so the
writer waits only on that stage being full and ``chunk_ready_i`` reaches
neither the history read address nor ``tok_ready_o``. The stage still passes
one chunk a cycle. The history's ECC events are registered in the same way,
so a pulse on ``hist_ecc_evt_o`` comes in the cycle after the read it
counts.

Stream checks
-------------

The decompressor rejects every stream that zlib's inflate rejects. The table
gives the error code (``err_e`` in ``abz_pkg``) for each check, with the
message zlib's inflate gives for the same stream.

.. list-table::
   :header-rows: 1

   * - Check
     - Error code
     - zlib message
   * - Header check, method or window size of a zlib header
     - ``ErrZlibHeader``
     - incorrect header check, unknown compression method, invalid window size
   * - FDICT set in a zlib header
     - ``ErrZlibDict``
     - (``Z_NEED_DICT``)
   * - gzip magic, method or reserved flags
     - ``ErrGzipHeader``
     - incorrect header check, unknown compression method, unknown header
       flags set
   * - gzip header CRC
     - ``ErrGzipHcrc``
     - header crc mismatch
   * - BTYPE 3
     - ``ErrBlockType``
     - invalid block type
   * - LEN is not the complement of NLEN
     - ``ErrStoredLen``
     - invalid stored block lengths
   * - HLIT + 257 above 286 or HDIST + 1 above 30
     - ``ErrTooManySyms``
     - too many length or distance symbols
   * - Code-length code over-subscribed
     - ``ErrClOversub``
     - invalid code lengths set
   * - Code-length code incomplete (one used length included)
     - ``ErrClIncomplete``
     - invalid code lengths set
   * - Code 16 as the first length, or a repeat past HLIT + HDIST lengths
     - ``ErrBadRepeat``
     - invalid bit length repeat
   * - Symbol 256 has length 0
     - ``ErrNoEob``
     - invalid code -- missing end-of-block
   * - Literal/length code over-subscribed
     - ``ErrLitOversub``
     - invalid literal/lengths set
   * - Literal/length code incomplete, other than a single code of length 1
     - ``ErrLitIncomplete``
     - invalid literal/lengths set
   * - Distance code over-subscribed
     - ``ErrDistOversub``
     - invalid distances set
   * - Distance code incomplete, other than a single code of length 1
     - ``ErrDistIncompl``
     - invalid distances set
   * - Symbol 286 or 287 of a fixed block, or an unused code of a single-code
       literal/length set
     - ``ErrLitLenSym``
     - invalid literal/length code
   * - Distance 30 or 31 of a fixed block, or a distance code where the set
       has none or one code
     - ``ErrDistSym``
     - invalid distance code
   * - Distance beyond the bytes produced so far in the job, plus
       ``dict.len`` when a dictionary is in force, or beyond 32,768
     - ``ErrDistTooFar``
     - invalid distance too far back
   * - zlib Adler-32 or gzip CRC-32 trailer mismatch
     - ``ErrChecksum``
     - incorrect data check
   * - gzip ISIZE mismatch
     - ``ErrIsize``
     - incorrect length check
   * - Source ends before the stream does
     - ``ErrTruncated``
     - (``Z_BUF_ERROR`` with all input used)
   * - Output does not fit in ``dst_len`` bytes
     - ``ErrDstOverflow``
     - (``Z_BUF_ERROR`` with the output full)

Two quirks of zlib are followed on purpose. A distance code set with no used
codes is accepted, and the block fails only if it contains a match. A
code-length code with no used lengths is accepted too, in which case every
code-length symbol reads one bit and means length 0, so the block later fails
with ``ErrNoEob`` or ``ErrTruncated``.

Checks are applied in stream order, so the first failing element of the
stream is the one reported. Within a dynamic header the order is that of
zlib: a bad repeat while the lengths are read, then ``ErrNoEob``, then the
literal/length set, then the distance set.

Besides the stream checks, a job can end with:

* the error code of a source beat (``ErrSrcRead``, ``ErrSgRead`` or
  ``ErrSgShort``), if any beat of the job carries one;
* ``ErrEccUncorr`` when a history word used by a match is uncorrectable;
* ``ErrParity`` when a table entry used by the decoder fails its parity
  check.

Completion values
-----------------

``done_o`` holds the tag of the job, the error code, bytes consumed, bytes
produced, and the CRC-32 and Adler-32 of the bytes produced (the values
``abz_cksum`` gives for exactly the bytes sent on ``out_o``, on success and on
error).

On success, bytes consumed is the length of the stream: the framing header,
the blocks up to the byte that holds the last bit of the final block, and the
trailer. Bytes produced is the length of the output. For a stream followed by
other bytes, bytes consumed is less than ``src_len``. These are the values of
``total_in`` and ``total_out`` after zlib's inflate returns ``Z_STREAM_END``.

On error, bytes produced is the number of bytes sent on ``out_o``. Every byte
of every token before the failing element is sent, and nothing after it.
Bytes consumed is the number of source bytes up to and including the byte
that holds the last bit of the failing element, where the element is:

.. list-table::
   :header-rows: 1

   * - Error
     - Failing element
   * - Header and gzip field errors
     - The failing header field (the two zlib header bytes, the gzip magic,
       method or flag byte, the FHCRC field, the zlib dictionary identifier)
   * - ``ErrBlockType``
     - The three header bits of the block
   * - ``ErrStoredLen``
     - NLEN
   * - ``ErrTooManySyms``
     - HCLEN
   * - ``ErrClOversub``, ``ErrClIncomplete``
     - The last code length of the code-length code
   * - ``ErrBadRepeat``
     - The repeat symbol with its extra bits
   * - ``ErrNoEob`` and the set errors
     - The last code-length symbol of the header with its extra bits
   * - ``ErrLitLenSym``
     - The unused literal/length code
   * - ``ErrDistSym``
     - The literal/length code with its extra bits and the unused distance
       code (1 bit in a set with none or one code, 5 bits in a fixed block)
   * - ``ErrDistTooFar``, ``ErrDstOverflow``, ``ErrEccUncorr``
     - The whole token (literal/length code, extra bits, distance code,
       extra bits). A byte of a stored block is a token of its own.
   * - ``ErrParity``
     - The token before the one whose entry failed
   * - ``ErrChecksum``, ``ErrIsize``
     - The whole trailer
   * - ``ErrTruncated``
     - The whole source (``src_len``)
   * - Source beat errors
     - The whole source when it ends before the stream does, else the
       stream as on success

zlib's ``total_in`` after an error can differ from this by a byte, because
zlib pulls whole bytes into its bit buffer before it knows how many bits a
code has, so testbenches compare bytes consumed with zlib exactly only on
success and on truncated input.

Destination overflow
--------------------

The copier counts the bytes of the job. A token whose bytes would run past
``dst_len`` has only the bytes that fit sent, so the job has exactly
``dst_len`` bytes of output, and the job ends with ``ErrDstOverflow``. A stream
whose output is exactly ``dst_len`` bytes long completes without error,
whatever follows its last token (the end-of-block code, the trailer or other
bytes). Nothing is ever sent past ``dst_len``.

After an error
--------------

Once a job has failed, the decoder stops decoding, takes and discards the rest
of the job's source up to the beat marked ``last``, and sends the end record
of the job. The copier ends the output with a ``last`` beat carrying the error
code, and ``done_o`` follows. The copier also takes and discards the rest of
the job's dictionary stream, if one is still arriving. The next job starts with
empty state, so a failed job never affects the next one. The history is not cleared between
jobs. The distance check keeps any job from reading another job's bytes.

Verify streams
--------------

The verify path (``abz_verify``) sits in the top between the command processor,
the compressor, the decompressor and the DMA engines. It copies the compressed
words of every verify job into a verify buffer, admits each verify stream to the
decompressor as a job with the compress job's tag and framing and a ``dst_len``
of its ``src_len``, and steers the decompressor's output and result by the kind
of job that produced them. The inflated words of a verify job are taken and
dropped, so they reach only the checksum unit. A verify stream carries its
compress job's dictionary to the decompressor, which reads it when it takes
the stream, except that a stream whose first word already carries the job's
failure has ``dict.len`` 0 and reads none. The interface specification
(section Verify mode) gives the order and the outcome that you see.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Buffer
     - Depth
     - Holds
   * - Compress jobs
     - 8
     - Tag, framing, ``src_len``, dictionary and verify flag of each compress job, in
       compressor order, until its last output word has left
   * - Verify buffer
     - 8 words
     - Compressed words of verify jobs. When it is full the compressor is held
   * - Verify streams
     - 8
     - Tag, framing, ``src_len`` and dictionary of each verify stream whose first word is
       buffered and which the decompressor has not taken yet
   * - Owners
     - 4 jobs
     - Whether each job in the decompressor is a verify stream, once for its
       output words and once for its result
   * - Parked results
     - 4 jobs
     - The compressor's result of each verify job until its inflate pass ends

A compressor result of a job without verify goes straight to the command
processor. That of a verify job is parked, and when the decompressor's result
for it arrives the two are compared and merged into one result. Because both
sides see verify jobs in compressor order, the head of the parked results always
belongs to the verify stream that the decompressor finishes next.

Checksum unit
-------------

``abz_cksum`` computes CRC-32 (the gzip polynomial, reflected, with initial
value and final inversion of all ones) and Adler-32 over 0 to 8 bytes a cycle.
The compressor uses it on its input and the decompressor on its output.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clear_i``
     - in
     - Starts a new checksum. Bytes given in the same cycle belong to the new
       checksum
   * - ``valid_i``
     - in
     - ``data_i`` holds ``nbytes_i`` bytes
   * - ``data_i[63:0]``
     - in
     - Bytes from ``data_i[7:0]`` up. Bytes at and above ``nbytes_i`` are
       ignored
   * - ``nbytes_i[3:0]``
     - in
     - 0 to 8
   * - ``crc32_o[31:0]``
     - out
     - CRC-32 of every byte since the last clear
   * - ``adler32_o[31:0]``
     - out
     - Adler-32 of every byte since the last clear

Both results are final two cycles after the cycle of the last ``valid_i``, and
a clear shows on the outputs (CRC-32 ``00000000``, Adler-32 ``00000001``) two
cycles after ``clear_i``. After reset the unit is in the cleared state. The
CRC is split into a feed-forward part for the bytes and a fixed advance of the
running value by 0 to 8 zero bytes. Adler-32 sums are kept below 2\ :sup:`17`
by folding 2\ :sup:`16` into 15, and are reduced below 65,521 only at the
output, so no divider is needed.

The two checksums are separate modules, ``abz_crc32`` and ``abz_adler32``, each
with the ports above less the other result and with the same timing.
``abz_cksum`` holds one of each. The frame parser needs only the CRC of the gzip
header, so it holds an ``abz_crc32`` alone.

Unit testbench
--------------

The decompressor has its own testbench (``dv/unit/inflate``), run at the
``abz_inflate`` level. zlib, called through DPI-C, produces the input streams
and is the reference for every verdict and every output byte. For each job the
testbench checks:

* on a stream zlib accepts, the output bytes, bytes consumed and produced, and
  both checksums against zlib;
* on a stream zlib rejects, that the job fails, with the expected error code
  where the stream was written to fail one check, that bytes produced equals
  the bytes sent, and for ``ErrDstOverflow`` that exactly ``dst_len`` bytes of
  zlib's output were sent;
* that every completion carries its own tag, in job order.

The stimulus covers directed streams for every check in the table above,
fixed, stored and dynamic blocks in one stream, codes of every length from 1
to 15 for literals, lengths and distances, code-length repeats, stored blocks
of 0 and 65,535 bytes, distance-1 runs and distances of exactly 32,768, gzip
headers with every optional field, destinations that are exactly right, one
byte short and empty, truncated streams, trailing bytes and a second gzip
member. zlib streams of levels 0 to 9 in all three framings run with random
backpressure on every port, and bit-flipped streams are compared with zlib's
verdict. Injected history ECC errors (single and double), a table parity
fault, source read errors and a reset in the middle of a job with a new job
in the first cycle after reset are checked too. One more job, run after a
reset so that its byte 0 starts a history word, holds its source after 256
bytes of output and arms a single-bit history error there, so the error lands
in bytes 256 to 263. Matches that end exactly at byte 256 then read that word
without using it, and ``hist_ecc_evt_o`` must stay quiet until a last match
uses the word and reports it as corrected. The testbench fails if no two-literal
entry, no secondary table read, no copy from the history RAM or
no copy from the recent-byte register was seen.

Runs of literals are checked exactly against the bit positions of streams the
testbench writes itself. Dynamic blocks of 40 literals, on codes whose literals
pair in many ways, are cut at every byte after the header and must send every
literal whose code is complete. The same blocks run at every ``dst_len`` from 0
to their output length, and so do stored blocks of 40 bytes and of 1 to 8
bytes whose data start at every byte offset from 5 to 13. Bytes consumed must
end with the byte that holds the last bit of the first literal that does not
fit. These jobs run under four source and backpressure settings. The testbench
fails if no cut pair sent its first literal alone, if no cut pair sent nothing,
if no pair overflowed at its first literal, or if a stored run of any length
from 1 to 8 bytes was not overflowed at each of its bytes.

Jobs that start while the previous job's table build is still running check
that a start overrides everything the abandoned build was doing. A header that
fails with a bad repeat right after its literal/length table build starts is
followed by a good stream of short codes behind 0 to 140 empty stored blocks,
so the new build starts during the old build's sort, primary fill or secondary
fill. A stream is also cut at every byte of its header, each cut followed at
once by a good job. Because the decoder never restarts a build in its limit
cycles, nor a distance build that is still running, the testbench also forces
the start inputs of both builds in each of their running states. A fixed block
with an injected parity fault is followed by two good fixed blocks, which must
rebuild the fixed table. The testbench fails if a restart was not seen in every
running state of both builds.

The last batch starves the header parser. Each of its 12 raw streams holds
three to six short dynamic blocks, and every block has random complete codes
of 286 literal/length and 30 distance lengths, sent one code-length symbol
apiece. The source idles for 24 to 48 cycles after each beat, so the parser
often runs out of bits in the middle of the lengths. Because a source beat
other than the last always holds 32 bytes, the bits arrive 64 at a time, not
a few at a time. The testbench fails if no waiting code-length symbol was
dropped and decoded again, or if none was decoded again after a refill.

Stream jobs are checked against the testbench's own model of the context. zlib
makes streams of text and binary data with a sync flush every 4 KiB and every 64
KiB in all three framings, and streams flushed with ``Z_BLOCK`` at levels 0 to
9, whose blocks end inside a byte. zlib's inflate, stopping after every block,
gives the cuts, and the streams are split there into cont and more jobs. The
first job of a zlib or gzip stream then ends right after its header. For each
job the model takes the history from the end of zlib's output (with the first
job's dictionary where it is in force), the seeds from zlib's checksums of the
output so far, and the leftover bits from the byte before the cut. It checks the
output, bytes consumed, the running checksums, every field of ``done_o.stream``,
and every saved byte on ``ctx_o`` against the same model.

The other stream cases are a more job that meets the final block (with and
without bytes after the stream), cuts moved a byte off a block end and a cut in
the middle of a block (``ErrTruncated``, confirmed by zlib on the prefix), a
wrong history Adler-32 (``ErrCtx``, and ``ErrDictRead`` when the history read
fails too), wrong seeds (``ErrChecksum``, ``ErrIsize``), a length seed beyond
2\ :sup:`32`, and a zlib stream without FDICT whose dictionary is not saved, so
that a later distance into it fails with ``ErrDistTooFar`` as zlib fails it.

One to three bits are flipped in one job of a sync-flushed stream, and zlib's
verdict on the stream up to the end of that job (a clean cut, a cut inside a
block, the end of the stream or a damaged stream) decides what the job must
give. An empty job between two cuts must pass the bits and the history on
unchanged. Full histories end anywhere in a history word, so that the save
wraps the ring, and cont jobs with a full history take distances of exactly
32,768.
Single-bit and double-bit errors are injected into a history word that only the
save reads. The first must be corrected and counted, the second must fail the
job with ``ErrEccUncorr``. The save rate is measured on the 64 KiB streams and
must be at least 15.9 bytes a cycle, which is 16 bytes a cycle with the pipeline
fill of each save.

With ``+corpus=<dir>`` it also measures output bytes per cycle on the corpus
(made by the corpus script in ``dv/tests/cases``), compressed by zlib at
level 6 with zlib framing, from job acceptance to completion with no
backpressure.

The testbench has the lane parameters of ``abz_inflate`` as its own
(``TabLanes``, ``SortLanes`` and ``ClLanes``) and passes them on, so you can
build it with ``-G`` options to run the same stimulus on fewer lanes. It always
uses the full window, because its streams carry distances of 32,768.

Measured results
----------------

From the unit testbench (``make test-inflate``, Verilator, seed 1):

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Verdicts matching zlib (directed, zlib-made and bit-flipped streams)
     - 551 of 551
     - every stream
   * - Stream jobs matching the model and zlib
     - 405 of 405, 374 saves of 3,007,988 bytes
     - every job
   * - History save rate, 32 KiB saves with no backpressure
     - 15.97 bytes per cycle
     - 16 once the pipeline is full
   * - Corpus whole files, level 6, bytes per cycle over all bytes
     - 3.65 (26 files)
     - at least 2.5
   * - Corpus whole files, mean of per-file bytes per cycle
     - 4.28
     -
   * - Corpus 64 KiB pieces, bytes per cycle over all bytes
     - 2.73 (5 pieces)
     -
   * - Corpus 4 KiB pieces, bytes per cycle over all bytes
     - 2.37 (24 pieces)
     -
   * - Header parsing and table build per dynamic or fixed block
     - 165 cycles on average, 290 at most (905 blocks)
     - at most 300
   * - Waiting code-length symbols dropped and decoded again
     - 2,770 times, 2,764 of them in the last batch and 123 after a refill
     - at least once after a refill

The corpus figures are the same as before streams were added, cycle for cycle.
The header figures include the many short blocks of the stream tests and the
damaged headers of their bit flips, so they differ from earlier runs. The header figure was 191 on average and 289 at most
before the code-length symbols were registered. The figures below come from the
RTL before that change.
The same testbench built with ``-GTabLanes=2 -GSortLanes=2 -GClLanes=1``
(the make target has no switch for this, so it was built by hand with the flags
of ``make test-inflate``) matched zlib on 273 of 273 streams, and header
parsing and table build took 715 cycles on average and 982 at most.

Binary files are the slowest whole files (2.4 to 2.7 bytes per cycle),
because their literal codes are mostly too long to pair. The 4 KiB pieces
fall below 2.5 because header parsing and table build take a larger share of
a short stream.

Synthesis
---------

The decompressor is timed as part of the whole engine (``make synth``, ASAP7,
slow corner, 3 ns, high-fanout nets buffered). In the run at commit 76618b8 the
decoder ``abz_inf_dec`` has +342.1 ps and the copier ``abz_inf_copy``
+484.4 ps. The worst path of the decoder, which is also the worst of the
engine, runs in the header parse from the pending-symbol valid flag through the
code-length decode into the pending run end. The worst path through the
distance table has +677.7 ps.

Two earlier runs failed. At dec7b5b two paths failed by up to 12.5 ps, from a
history macro through the ECC decoder and the output merge into the CRC-32
input of the checksum unit. The checksum input is now registered in
``abz_inflate`` ahead of the checksum unit. Because the trailer already waited
two spare cycles for the checksum, no cycle was added. At f2a26cd the table
build failed by 119.1 ps from its sort position through the 288-way select of
the lengths and the rank prefix into the sorted-symbol array. The table build
now reads the lengths of each sort step, and forms the step's in-range mask,
a cycle ahead, in the limits cycles for the first step, when the lengths are
already final. The rank prefix alone is left on that path, which has +399.5 ps
at 76618b8, and no cycle was added.

No path of the decode loop is among the ten worst of the whole-engine run. The loop runs from the
window register through the distance bit count of one offset, the select by
the table entry and the window shift to the address of the table macros.

The unit stays above 40,000 cells at its smallest parameters, because most of
its logic does not scale with them. The 20 distance decoders, the length registers
and table build for 288 symbols, the 192-bit window and the two checksum units
are present at every setting.
