Abadan-CDE interface
====================

Abadan-CDE is driven from host memory. You place 64-byte job descriptors in a
submission queue (SQ), write the new SQ tail to a doorbell register, and the engine
fetches each job, runs it through the compressor or the decompressor, writes its
output and then writes exactly one 32-byte completion record to the queue's
completion queue (CQ). There are eight queues, each with its own pair of rings,
registers and interrupt line. All registers sit in a 4 KiB space behind a 32-bit
AXI4-Lite port, and all memory traffic uses one 256-bit AXI4 manager port.

Every value in this document is little-endian. Byte 0 of a structure is the byte
at its lowest address and sits in bits 7:0 of the field tables below.

Ports
-----

The block has one clock and one reset. Every input is sampled and every output is
driven on the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 333 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``test_mode_i``
     - in
     - 1
     - Scan mode. When high, ``rst_ni`` drives the internal reset directly and the
       reset synchronizer is bypassed. Tie low in normal operation
   * - ``s_axil_awvalid_i``
     - in
     - 1
     - Register write address valid
   * - ``s_axil_awready_o``
     - out
     - 1
     - Register write address ready
   * - ``s_axil_awaddr_i``
     - in
     - 12
     - Register byte address
   * - ``s_axil_wvalid_i``
     - in
     - 1
     - Register write data valid
   * - ``s_axil_wready_o``
     - out
     - 1
     - Register write data ready
   * - ``s_axil_wdata_i``
     - in
     - 32
     - Register write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - Register write byte strobes
   * - ``s_axil_bvalid_o``
     - out
     - 1
     - Register write response valid
   * - ``s_axil_bready_i``
     - in
     - 1
     - Register write response ready
   * - ``s_axil_bresp_o``
     - out
     - 2
     - Register write response (OKAY or SLVERR)
   * - ``s_axil_arvalid_i``
     - in
     - 1
     - Register read address valid
   * - ``s_axil_arready_o``
     - out
     - 1
     - Register read address ready
   * - ``s_axil_araddr_i``
     - in
     - 12
     - Register byte address
   * - ``s_axil_rvalid_o``
     - out
     - 1
     - Register read data valid
   * - ``s_axil_rready_i``
     - in
     - 1
     - Register read data ready
   * - ``s_axil_rdata_o``
     - out
     - 32
     - Register read data
   * - ``s_axil_rresp_o``
     - out
     - 2
     - Register read response (always OKAY)
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``m_axi_awid_o``
     - out
     - 4
     - Write ID
   * - ``m_axi_awaddr_o``
     - out
     - 64
     - Write address
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Burst length minus one (at most 3)
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 5 (32-byte beats)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``m_axi_wdata_o``
     - out
     - 256
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - Write byte strobes
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1, 1
     - Write response handshake
   * - ``m_axi_bid_i``
     - in
     - 4
     - Write response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1, 1
     - Read address handshake
   * - ``m_axi_arid_o``
     - out
     - 4
     - Read ID
   * - ``m_axi_araddr_o``
     - out
     - 64
     - Read address
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Burst length minus one (at most 3)
   * - ``m_axi_arsize_o``
     - out
     - 3
     - Always 5 (32-byte beats)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always INCR
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1, 1
     - Read data handshake
   * - ``m_axi_rid_i``
     - in
     - 4
     - Read data ID
   * - ``m_axi_rdata_i``
     - in
     - 256
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst
   * - ``irq_o``
     - out
     - 8
     - Interrupt per queue, level, active high (bit *q* for queue *q*)

Reset
-----

``rst_ni`` asserts the internal reset at once, without a clock. Its release is
synchronized inside the block by a two-flop synchronizer, so the internal reset is
released on the second rising edge of ``clk_i`` at which ``rst_ni`` is sampled high.
When ``test_mode_i`` is high the synchronizer is bypassed and the internal reset
follows ``rst_ni``.

The *first cycle after reset* is the clock cycle that begins at the edge releasing
the internal reset. The following hold:

* While the internal reset is asserted, every ready and valid output of both AXI
  ports is low and ``irq_o`` is zero. No transfer is accepted on either port.
* In the first cycle after reset, the ready outputs of the register port and
  ``RREADY`` and ``BREADY`` of the AXI manager port are still low. They rise at
  the next edge. A register access whose valid is raised in the
  first cycle after reset is therefore accepted one cycle later and completes
  normally.
* After reset every register holds its reset value, the engine is disabled and
  every queue is disabled, so the engine issues no AXI transaction until you enable
  it. A doorbell written right after reset is accepted on the port and ignored,
  because doorbells of a disabled queue have no effect.
* Reset returns all control state to idle and abandons any AXI transaction in
  flight. RAM contents are not reset. Host memory is not touched, so the rings keep
  their contents, but the engine restarts every ring at index 0 with phase 1 when
  the queue is next enabled.

After a reset the engine cannot tell a late response to an abandoned transaction
from a new one. Two uses of reset are therefore allowed:

* **Reset with the interconnect.** You may reset the engine at any time, in
  mid-traffic, provided the interconnect and memory subsystem in front of the AXI
  manager port are reset at the same time, so that no response of an earlier
  transaction reaches the engine afterwards. Jobs in flight are lost and get no
  record.
* **Reset of the engine alone.** You may reset the engine while its interconnect
  keeps running only when it is quiescent. Use this sequence:

  1. Clear ``CTRL.ENABLE``. The engine fetches and dispatches no more jobs.
  2. Clear or disable every queue that is in its error state, because a record
     parked by a queue error holds the engine busy.
  3. Poll ``STATUS.QUIESCENT`` until it reads 1.
  4. Assert ``rst_ni`` for at least one clock period, then release it.

``STATUS.QUIESCENT`` reads 1 only when ``CTRL.ENABLE`` is clear, no dispatched job
remains (a job counts until its record has been written or discarded), no record
write is pending, no descriptor fetch is outstanding, and the AXI manager port has
no transaction outstanding and no request pending that could start one. Once it
reads 1 it stays 1 until you set ``CTRL.ENABLE`` again.

Operation
---------

Queue setup
~~~~~~~~~~~

To bring up queue *q*:

1. Allocate an SQ of 2\ :sup:`s` descriptors aligned to 64 bytes and a CQ of
   2\ :sup:`c` records aligned to 32 bytes, with 1 ≤ *s*, *c* ≤ 16. Zero the CQ.
2. Write ``Q_SQ_BASE_LO``/``HI``, ``Q_CQ_BASE_LO``/``HI``, ``Q_SQ_SIZE`` (*s*) and
   ``Q_CQ_SIZE`` (*c*). Optionally set ``Q_WEIGHT``, ``Q_COAL_COUNT``,
   ``Q_COAL_TIME`` and ``Q_INT_MASK``.
3. Write 1 to ``Q_CTRL.ENABLE``. The queue starts with SQ head, SQ tail, CQ head and
   CQ tail at 0 and the CQ phase at 1.
4. Set ``CTRL.ENABLE`` once, for the whole engine.

Submitting jobs
~~~~~~~~~~~~~~~

Write descriptors into consecutive SQ slots, starting at the slot that the last
tail you wrote points to (slot 0 after enable), then write the index of the slot
after the last new descriptor to ``Q_SQ_TAIL``. The SQ is empty when the tail equals the engine's SQ head, so a ring
of *N* slots holds at most *N* − 1 descriptors. You must not overwrite a slot until
the engine has consumed it. ``Q_SQ_HEAD`` and the ``sq_head`` field of each record
tell you which slots are free again.

The engine keeps the descriptor at the head of every queue fetched ahead
(prefetched), so it knows the job's type before it schedules it. It reads one
descriptor per queue at a time, in SQ order, and no descriptor is read twice except
after a descriptor read error (see `Queue error state`_).

Scheduling
~~~~~~~~~~

A prefetched job is dispatched when its datapath can take it, its queue has a free
CQ slot and fewer than 8 jobs in flight, and one of the engine's 16 job tags is
free. Dispatching a job consumes its SQ slot (the SQ head advances by one) and
reserves the next CQ slot for its record.

Two weighted round-robin schedulers run independently, one for compress jobs and
one for decompress jobs. A queue whose head job is waiting for one datapath never
holds up the other datapath, but jobs of one queue are always dispatched in SQ
order, so a queue's later jobs wait behind its head job whatever their type. Each
scheduler keeps a current queue and a count of the jobs it has given that queue in
its turn:

* When the scheduler can dispatch and the current queue has a dispatchable head job
  of the scheduler's type and its count is below ``Q_WEIGHT``, that queue is
  dispatched and its count increases.
* Otherwise the turn passes to the next queue in ascending order (wrapping from 7
  to 0) that has a dispatchable head job of this type. That job is dispatched and
  the count starts at 1.

A turn ends as soon as its queue has no dispatchable job at a dispatch decision,
even if its weight is not used up. Because each queue holds one prefetched
descriptor, a turn longer than one job needs the queue's next descriptor to arrive
before the scheduler's next dispatch. Weights therefore shape the order while the
datapath limits dispatch, and have little effect while descriptor fetch does. A ``Q_WEIGHT`` of 0 acts as 1. Jobs that need no
datapath (no-operation and invalid descriptors) are dispatched by a plain
round-robin among queues and do not take part in either weighted schedule. At most
one job of any kind is dispatched per clock cycle.

The compressor takes its next job while it is still finishing the previous one, so
several compress jobs can be in flight. At most 16 jobs are in flight across the
engine and at most 8 of one queue. A job holds its tag from dispatch until its
record has been written or discarded, so a queue in its error state keeps the tags
of its parked records. The limit of 8 per queue leaves tags for the other queues
in that case.

Completion records
~~~~~~~~~~~~~~~~~~

A record is written only after the datapath has reported the job done and every
write of the job's output has received its write response. Records of one queue are
written strictly in dispatch order, one at a time, each to the CQ slot reserved for
it. A record that is complete waits in the engine while an earlier record of the same
queue is outstanding. Records of different queues are written independently.

The phase bit of a record is 1 on the first pass through the CQ after the queue is
enabled and flips each time the CQ tail wraps to slot 0. You detect a new record by
its phase bit. After you have processed records, write the index of the slot after
the last one processed to ``Q_CQ_HEAD``. A CQ of *N* slots holds at most *N* − 1
records not yet released, counting records written and records reserved by
dispatched jobs. When it is full, the queue's head job stays prefetched and is not
dispatched. Neither datapath stalls, and other queues continue.

Verify mode
~~~~~~~~~~~

When you set ``flags.verify`` on a compress job, the engine inflates the job's
compressed output in its own decompressor before it completes the job. The
compressed words are written to the destination as usual and are also copied,
with the job's framing, into a verify buffer of 8 words (256 bytes). The
decompressor takes the copy as a stream of the job's framing with a destination
length equal to ``src_len``, and its output goes only to its checksum unit, so a
verify job writes nothing beyond its own compressed output. The record of a verify
job is written only after this inflate pass has ended and its result has been
compared with the compressor's:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - ``err`` in the record
   * - The compressor reported an error (for example ``SRC_READ`` or
       ``ECC_UNCORR``)
     - That error. No compare is made
   * - A beat of the job's dictionary failed in the inflate pass
     - ``DICT_READ``
   * - The inflate pass found a stream error, or an ECC or parity error in the
       decompressor's memories
     - The decompressor's code (0x30 to 0x44, ``ECC_UNCORR`` or ``PARITY``)
   * - The inflated CRC-32 differs from the ``crc32`` of the job's input, or the
       inflated length differs from ``bytes_consumed``
     - ``VERIFY``
   * - The compare passed and a write of the output failed or overflowed
     - The write engine's code (``DST_WRITE`` or ``DST_OVERFLOW``)
   * - All of the above passed
     - ``NONE``

The other fields of the record are the compressor's, exactly as for a compress job
without verify. Every verify stream ends with the compressor's last word for the
job, which carries the job's error if it failed. A job that fails in the
compressor therefore still sends a stream, which the decompressor reads to its end
and discards, and the job completes with its own error. A verify job that fails on
its first source beat sends a stream of that one word.

A verify stream joins the decompressor's order when its first word is in the
verify buffer, not when the job is dispatched. The decompressor takes verify
streams and decompress jobs in the order in which they became ready. When a verify
stream and a decompress job become ready in the same cycle, the decompress job goes
first. Verify streams are taken in the order of their compress jobs. A decompress
job therefore waits at most for the verify streams that were ready before it,
never for a verify job that has not produced output yet.

While the verify buffer is full the compressor is held, so a verified job runs at
the decompressor's rate. The output words of a later job without verify wait only
behind the verify job's own words, and the decompressor never holds the write of
output that is not verified. The throughput and latency targets of the engine
apply to jobs without verify. Verified figures are measured and reported beside
them.

A verify job with a dictionary is inflated with that dictionary. Its inflate
pass reads the dictionary again, through the decompressor's own dictionary
client, when the decompressor takes the verify stream. A verify stream whose
first word already carries the job's failure skips this read. Every other
verify stream reads its whole dictionary, whatever its last word says.

Match effort
~~~~~~~~~~~~

A compress job chooses how hard the match finder looks for matches with the
``effort`` field of its descriptor. At 0 the match finder runs its fast mode
and takes 8 bytes a cycle. At 1 to 4 it follows a hash chain for every
position, comparing up to 4, 8, 16 or 32 earlier candidates, which gives
smaller output at a lower rate. The compression specification (section Deep
match mode) gives the rules that fix the output at every effort. The effort
combines with verify, dictionaries and streams, and the jobs of one stream
may use different efforts. A zlib or gzip header records the effort in its
FLEVEL or XFL field (compression specification, section Framing). Deep and
fast jobs share the one match finder in the order they are dispatched, so a
deep job slows the fast jobs queued behind it.

Preset dictionaries
~~~~~~~~~~~~~~~~~~~

A preset dictionary is a block of bytes that both ends of a stream know
beforehand. Matches refer to it as if it came just before the job's first
byte, which helps small jobs whose data resembles known content. You give a
job a dictionary by setting ``flags.dict`` and placing the dictionary in one
flat buffer of ``dict_len`` bytes at ``dict_addr``. The buffer can have any
byte alignment and is never an SG list. A compress job takes a dictionary of
1 to 16,384 bytes (the compressor's window), and a decompress job one of 1 to
32,768 bytes (the decompressor's history). gzip has no dictionary, and a job
with ``dict`` set and gzip framing is rejected with ``DESC_FIELD``.

The engine only reads the dictionary. It is not written to the destination
and not counted in the record (see `Completion record`_).

A compress job reads its dictionary through the compressor's source client,
as one more extent ahead of the source, and primes the match finder with it.
The compression specification (section Dictionary groups) gives the rules
that fix its output. A zlib stream declares the dictionary: its header is
``68 24`` (FDICT set, FCHECK recomputed) followed by DICTID, the Adler-32 of
the dictionary, most significant byte first. The trailer is the Adler-32 of
the data alone. A raw stream carries no sign of its dictionary, so you must
give the same dictionary to whatever inflates it.

A decompress job reads its dictionary when the decompressor takes the job,
through a read client of its own, and loads it into the history before the
job's first output byte. The dictionary's own Adler-32 is computed as it is
loaded. Whether the dictionary is then used follows the stream, as in zlib's
inflate:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stream
     - Outcome
   * - Raw
     - The dictionary is used
   * - zlib with FDICT set and DICTID equal to the dictionary's Adler-32
     - The dictionary is used
   * - zlib with FDICT set and any other DICTID
     - ``ZLIB_DICT``
   * - zlib with FDICT set and no dictionary in the descriptor
     - ``ZLIB_DICT``
   * - zlib with FDICT clear and a dictionary in the descriptor
     - The dictionary is read but not used. The stream is decoded with an
       empty history

While a dictionary is used, a distance may reach back past the job's first
output byte into the dictionary. It is too far (``DIST_TOO_FAR``) when it
exceeds the bytes produced so far plus ``dict_len``, and in every case when
it exceeds 32,768.

An SLVERR or DECERR on any beat of a dictionary fails the job with
``DICT_READ``. The job's other reads drain as after a source error, and it
gets its one record. ``DICT_READ`` takes precedence over every other error
that the datapath finds in the same job, stream errors included, so the
record does not depend on memory timing. A decompress job that fails with
``DICT_READ`` writes no output, because its dictionary is loaded completely
before its first output byte.

A dictionary costs time. Priming takes ``ceil(dict_len / 8)`` cycles of the
compressor's front end, so a 4 KiB job with a 16 KiB dictionary spends 2,560
front-end cycles where it spent 512. The priming of one job overlaps the back
end of the job before it. A decompress job's dictionary is loaded as fast as
its read client delivers it, because the copier writes 8 bytes a cycle or more
into the history. The load starts when the previous job's last history write
is done. The client has at most 8 bursts (1 KiB) in flight, which delivers
about 6.4 bytes a cycle at a memory latency of 150 cycles, and it always loses
read arbitration to the compressor's source, so a load runs at about 5 bytes a
cycle while the compressor streams. Jobs without a dictionary are not
slowed by dictionary jobs of the other direction beyond that shared port.

Streams across jobs
~~~~~~~~~~~~~~~~~~~

A stream is a sequence of jobs of one direction in one queue whose data forms
one DEFLATE stream, so that each job can match against, or copy from, the bytes
of the jobs before it. A host write that arrives in pieces can then be
compressed piece by piece with the ratio of the whole, and a long compressed
file can be read back in pieces. The engine keeps nothing between the jobs of a
stream. What one job leaves for the next is written to a context buffer in host
memory and read back by the next job, so streams interleave freely with other
jobs and with each other, and a reset needs nothing new.

You mark the jobs of a stream with two flags. ``flags.more`` says that the
stream goes on after the job, so the job saves its context at ``ctx_out_addr``.
``flags.cont`` says that the job continues a stream, so it loads the context at
``ctx_in_addr`` that the job before it saved. The first job of a stream has
``more`` alone, a middle job both flags and the last job ``cont`` alone. A job
with neither flag is a whole stream, as before. ``stream_seq`` of a cont job is
the number of jobs of the stream before it, so the second job of a stream has
``stream_seq`` 1.

The descriptor bytes 40 to 63 serve the flags as follows. A field that the
table leaves empty for a job's flags must be 0.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Bytes
     - ``dict``
     - ``cont``
     - ``more``
     - none of them
   * - 40 to 47
     - ``dict_addr``
     - ``ctx_in_addr``
     -
     - 0
   * - 48 to 51
     - ``dict_len``
     -
     -
     - 0
   * - 52 to 59
     -
     -
     - ``ctx_out_addr``
     - 0
   * - 60 to 63
     -
     - ``stream_seq``
     -
     - 0

``dict`` and ``cont`` exclude each other, because the history of a cont job
takes the place of a dictionary. A stream's first job can have a dictionary,
which then counts as history. Context addresses are 64-byte aligned and not 0.
A job with both flags loads one buffer and saves to another, and the two must
not overlap. You therefore use two buffers in turn, and a job that fails can
be run again from the context before it. ``cont`` and ``more`` can be set with
every framing and on jobs with ``verify``.

Context buffer
^^^^^^^^^^^^^^

A context is 32,832 bytes: a 64-byte state block followed by a 32 KiB history
area. The history is the last ``hist_len`` bytes of the stream's uncompressed
data so far, placed at the end of the area, so it starts at
context + 64 + 32,768 − ``hist_len``. Bytes of the area in front of it are not
written. The state block is little endian (``ctx_state_t`` in ``abz_pkg``,
``struct abz_ctx_state`` in the register header):

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bytes
     - Field
     - Content
   * - 0 to 3
     - ``magic``
     - 0x435A4241 (the bytes ``ABZC``)
   * - 4
     - ``version``
     - 1
   * - 5
     - ``direction``
     - Opcode of the stream's jobs, 0x01 compress or 0x02 decompress
   * - 6
     - ``framing``
     - Framing of the stream's jobs
   * - 7
     - ``flags``
     - Bit 0 ``ended``: the stream's final block and trailer have been
       decompressed. Bits 7:1 are 0
   * - 8 to 11
     - ``seq``
     - Number of jobs of the stream so far, ``stream_seq`` + 1 of the job that
       saved the context
   * - 12 to 15
     - ``hist_len``
     - Length of the history, at most 16,384 for a compress stream and 32,768
       for a decompress stream
   * - 16 to 19
     - ``crc32``
     - CRC-32 of the stream's uncompressed data so far
   * - 20 to 23
     - ``adler32``
     - Adler-32 of the stream's uncompressed data so far
   * - 24 to 31
     - ``total_len``
     - Number of uncompressed bytes of the stream so far
   * - 32 to 35
     - ``hist_adler32``
     - Adler-32 of the ``hist_len`` history bytes (1 when ``hist_len`` is 0)
   * - 36
     - ``bit_count``
     - Decompress only: 0 to 7 input bits after the last block that the job
       did not consume. 0 for compress
   * - 37
     - ``bits``
     - Those bits, the first in bit 0, zero above ``bit_count``
   * - 38 to 59
     - ``reserved``
     - 0
   * - 60 to 63
     - ``crc``
     - CRC-32 of bytes 0 to 59

The history of a compress stream includes a first job's dictionary. That of a
decompress stream includes it only where the dictionary is in force (see
`Preset dictionaries`_), so a zlib stream without FDICT leaves it out and a
later job cannot reach into bytes that zlib would not use.

Dispatch and load
^^^^^^^^^^^^^^^^^

A job with ``cont`` or ``more`` is dispatched only when its queue has no job
in flight, that is, when every earlier job of the queue has its record
written or discarded. This holds for such a descriptor even when it fails its
descriptor checks. A context written by the job before is therefore in memory
before the next job reads it. Only that queue waits. The weighted round-robin
passes it over, and other queues and the other datapath go on. The jobs of one
stream must be in one queue.

When a cont job is the head of its queue and could be dispatched apart from
its load, the engine reads its state block with one 64-byte read through the
descriptor client (``RdIdSqe``), ahead of any descriptor read, and checks it.
At most one state block read is in flight, and one loaded state block is held
for each direction until its job is dispatched. A loaded block is dropped when
its job stops being dispatchable (the queue is disabled or enters its error
state, or ``CTRL.ENABLE`` is cleared) and is read again when the job can be
dispatched again, so one job can read its state block more than once. The job fails with ``CTX`` (0x16) without entering a
datapath, like a descriptor error, when any of these holds:

* ``magic``, ``version`` or ``crc`` is wrong,
* ``direction`` differs from the job's opcode or ``framing`` from its framing,
* ``seq`` differs from ``stream_seq``,
* ``hist_len`` exceeds the limit of the direction,
* ``ended`` is set,
* ``bit_count`` exceeds 7, or is not 0 on a compress stream.

The load does not check the bits of ``bits`` above ``bit_count``, the
``reserved`` bytes or bits 7:1 of ``flags``. It ignores them in a block whose
``crc`` is right, and a job starts with only its ``bit_count`` leftover bits.

The sequence check rejects a context left behind by an earlier job of the
stream when a later one failed before its save. An SLVERR or DECERR on the
state block fails the job with ``DICT_READ``, also without a datapath. Neither
puts the queue in its error state.

A job that passes enters its datapath as a job whose dictionary is the history
(``hist_len`` bytes at context + 64 + 32,768 − ``hist_len``), read and loaded
exactly as a preset dictionary is. For a cont job the history is always in
force, whatever the framing. The job also starts its checksums and byte count
from the state block, and a decompress job starts with the leftover bits ahead
of its first source byte. A ``hist_len`` of 0 reads no history. The Adler-32 of
the history bytes, which both datapaths compute for dictionaries, is compared
with ``hist_adler32`` before the job's first output byte. A mismatch fails the
job with ``CTX``, and it writes no output.

Compress streams
^^^^^^^^^^^^^^^^

A cont job writes no framing header, because the first job of the stream wrote
it, and never sets FDICT. A more job ends its last block with BFINAL clear and
follows it with an empty stored block, as zlib's ``Z_SYNC_FLUSH`` does, so its
output ends on a byte boundary. It writes no trailer. The job without ``more``
writes BFINAL and the trailer over the whole stream, with gzip's ISIZE taken
from the stream's total length. The compression specification (section
Streams) gives the exact bits. The output is still a function of the stream's
bytes, its dictionary and the job boundaries, so a stream compressed in pieces
inflates in one pass of zlib's inflate.

Decompress streams
^^^^^^^^^^^^^^^^^^

A cont job expects no framing header. A more job must end within 7 bits after
the end of a block, or right after the framing header. There it completes
without error with ``bytes_consumed`` equal to ``src_len``, and the bits it did
not consume go into the context. Input that ends anywhere else fails with
``TRUNCATED``, as before. A more job that meets the final block checks the
trailer, completes normally and saves a context with ``ended`` set, which a
later cont job rejects. A job without ``more`` must reach the final block and
its trailer, as before. Zlib streams that were made with ``Z_SYNC_FLUSH`` and
are split at the flush points can be decompressed in pieces this way. The
decompression specification (section Streams) gives the rules in full.

Save
^^^^

After a more job's last input, the unit that holds the history writes it into
the context through a context client of the write engine of its own
direction. The compressor's match finder reads its window, the decompressor's
copier its history, each at 16 bytes a cycle or more, and each holds its next
job until the read is done. The saved length is

* ``hist_len'`` = min(16,376 + *k*, 16,384, ``hist_len`` + ``src_len``) for a
  compress job, where *k* is the number of bytes in the job's last 8-byte group
  (``src_len`` mod 8, or 8 when that is 0 and ``src_len`` is not, or 0 for an
  empty job), because the empty lanes of that group overwrite the oldest
  window slots,
* ``hist_len'`` = min(32,768, ``hist_len`` + ``bytes_produced``) for a
  decompress job,

where ``hist_len`` is the history the job loaded, or for a first job its
dictionary length where the dictionary is in force, else 0. The state block is
written last, with one 64-byte write through the record client, after every
history write of the job has its response. The record is written only after
the state block's response. The engine writes nothing outside the 32,832 bytes
at ``ctx_out_addr`` for the context. An SLVERR or DECERR on a history write
fails the job with ``DST_WRITE`` and the state block is not written, so the
next job's history check rejects a history that was partly overwritten. An
SLVERR or DECERR on the state block's own write also fails the job with
``DST_WRITE``. What the state block then holds depends on the memory (the old
block, the new one, or a mix that fails its CRC), so you must not continue a
stream from a job that failed. A job that fails for any other reason writes no
state block. Its history may already be in the context when it fails, because
a decompress more job that reaches the final block can save it before its
trailer is checked, so the history area then holds either its old bytes or the
new history. The record of a save job carries the first of these that applies:
the datapath's code, the output write code, ``DST_WRITE`` for the history,
``DST_WRITE`` for the state block. The state block shares its
record's fate in the queue. It is held with the record while the queue is in
its error state and written just before it after ``Q_ERR_CLEAR``, and it is
not written when the queue is disabled before it was chosen for writing.

Verify on streams
^^^^^^^^^^^^^^^^^

The inflate pass of a verify job that is part of a stream loads the same
history, with the same Adler-32 check, expects no header for a cont job and a
block boundary at the end for a more job, and compares its running CRC-32,
started from the same value, with the compressor's. It saves no context.

Rules for you
^^^^^^^^^^^^^

Two uses of a context are undefined, and the engine does not detect them:
naming one context in jobs of two queues at once, and reusing a buffer (as a
source, destination or context) before the record of every job that names it
has been written. Within one queue the dispatch rule already gives that
order for stream jobs, so a job with ``cont`` or ``more`` may name the
contexts of earlier jobs of its own queue without waiting for their records,
for example to start a new stream in the buffers of the one before it. The record of a stream job carries the stream's running
CRC-32 and Adler-32 up to the end of the job, as zlib reports them, and the
job's own byte counts.

Streams cost time. A cont job loads its history as a dictionary of
``hist_len`` bytes. A save reads the history at 16 bytes a cycle or more and
holds the datapath's next job meanwhile. The figures are given in the README
(``perf_stream``). Jobs without the flags are slowed by streams of the other
direction only through the shared port.

Interrupts and coalescing
~~~~~~~~~~~~~~~~~~~~~~~~~

``irq_o[q]`` is high while any bit of ``Q_INT_STATUS`` is set whose ``Q_INT_MASK``
bit is clear. ``Q_INT_STATUS.CQ`` is set when records of the queue whose write
responses have returned are not yet covered by an interrupt, and either of these
holds:

* their number has reached ``Q_COAL_COUNT`` (a value of 0 acts as 1), or
* ``Q_COAL_TIME`` is non-zero and that many clock cycles have passed since the
  response of the first of them.

Setting ``Q_INT_STATUS.CQ`` covers every record counted so far and restarts both
counts. The status bit is set, and ``irq_o`` rises, at the third clock edge after
the edge that completes the write response which meets the count, or
``Q_COAL_TIME`` edges after that for the first uncovered record when the time
limit is met first. Record write responses are counted one every two cycles, so
a response that follows others of other queues in consecutive cycles is raised
one cycle later for each of them. The status bit is set no earlier than the cycle
after the write response of the last record it covers, so a record is always
visible in memory when its interrupt is seen. With the reset values (count 1,
time 0) every record raises the interrupt. ``Q_INT_STATUS.ERR`` is set when the queue enters its error state. You
clear status bits by writing 1 to them.

Queue error state
~~~~~~~~~~~~~~~~~

A queue enters its error state on any of the faults in the table below. It then
fetches and dispatches no more jobs, writes none of its records, sets
``Q_INT_STATUS.ERR`` and reports the cause in ``Q_ERR_CAUSE`` and ``Q_ERR_INFO``.
Jobs that it has already dispatched run to completion, and their records are kept
(parked) in the engine in order. Other queues are not affected. Only the first cause
is reported until the error is cleared.

.. list-table::
   :header-rows: 1
   :widths: 8 22 40 30

   * - Cause
     - Name
     - Fault
     - ``Q_ERR_INFO``
   * - 1
     - ``SQE_READ``
     - SLVERR or DECERR on a beat of a descriptor read
     - SQ slot of the descriptor
   * - 2
     - ``CQE_WRITE``
     - SLVERR or DECERR on the write response of a record
     - CQ slot of the record
   * - 3
     - ``RING_CONFIG``
     - ``Q_CTRL.ENABLE`` written with 1 while a ring size is outside 1 to 16, the
       SQ base is not a multiple of 64 or the CQ base is not a multiple of 32
     - 0
   * - 4
     - ``SQ_DOORBELL``
     - ``Q_SQ_TAIL`` written with a value not below the SQ size
     - value written
   * - 5
     - ``CQ_DOORBELL``
     - ``Q_CQ_HEAD`` written with a value not below the CQ size, or one that would
       release a slot past the record currently being written (a record counts as
       written once its write has been issued, because you may see it in memory
       before the engine has its write response)
     - value written

A doorbell write that causes an error is otherwise ignored, so the tail or head
keeps its old value.

To leave the error state without resetting the engine, write 1 to
``Q_ERR_CLEAR``. The cause reads 0 again, the parked records are written in order
starting with the oldest (after a ``CQE_WRITE`` error, that is the failed record,
which goes to the same slot with the same contents), and the queue resumes
fetching at its SQ head. After an ``SQE_READ`` error the failed descriptor is read
again. A ``RING_CONFIG`` error cannot be cleared this way, because ring registers
cannot change while the queue is enabled. You leave it by disabling the queue.

Disabling a queue
~~~~~~~~~~~~~~~~~

Writing 0 to ``Q_CTRL.ENABLE`` stops the queue at once:

* its prefetched descriptor is dropped, and a descriptor read in flight is
  discarded when its data returns,
* its dispatched jobs run to completion, but their records are not written,
* its parked records are not written.

Each record dropped this way adds one to ``Q_DISCARD``. A record whose write had
already been issued before the disable is written normally, unless its write fails,
in which case it is counted in ``Q_DISCARD`` and no error state is entered. A
record that the command processor chooses in the cycle in which the ``Q_CTRL``
write takes effect counts as issued, so it is written too. Its write request can
reach the AXI port several cycles after the ``Q_CTRL`` write response, but records
of a queue are written one at a time, so at most one record of the queue is
written after that response.
``Q_STATUS.BUSY`` stays set until no job, descriptor read or record write of the
queue remains. Only then may you reuse the queue's buffers or rings, change its
ring registers or enable it again. Enabling clears ``Q_DISCARD``, ``Q_ERR_CAUSE``
and ``Q_ERR_INFO``.

Registers
---------

Every register is 32 bits wide at a 4-byte aligned offset. Address bits 1:0 are
ignored. A write must have all four byte strobes set. A write with any strobe
clear is ignored and answered with SLVERR. Reads of reserved offsets and reserved
bits return 0, and writes to them are ignored with an OKAY response. Read
responses are always OKAY.

Access types: RO read-only, RW read-write, W1C write 1 to clear, WO write-only
(reads return 0).

Engine registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 8 14 40

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x4142_5A01
     - Engine identity ("ABZ" in ASCII in bits 31:8, revision 1 in bits 7:0)
   * - 0x004
     - ``CAP``
     - 31:0
     - RO
     - 0x0610_1008
     - Capabilities: bits 7:0 number of queues (8), bits 15:8 number of job tags
       (16), bits 23:16 largest ring size log2 (16), bits 27:24 number of
       protected memories (6)
   * - 0x008
     - ``CTRL``
     - 0
     - RW
     - 0
     - ``ENABLE``. While clear, no descriptor is fetched and no job is dispatched.
       Jobs in flight complete and their records are written
   * - 0x00C
     - ``STATUS``
     - 0
     - RO
     - 1
     - ``QUIESCENT`` (see `Reset`_)
   * -
     -
     - 1
     - RO
     - 1
     - ``AXI_IDLE``. The AXI manager port has nothing outstanding or pending
   * -
     -
     - 15:8
     - RO
     - 0
     - ``Q_BUSY``. Copy of ``Q_STATUS.BUSY`` of queues 7 to 0
   * -
     -
     - 23:16
     - RO
     - 0
     - ``Q_ERROR``. Queue *q* is in its error state
   * - 0x010
     - ``IRQ``
     - 7:0
     - RO
     - 0
     - Current level of ``irq_o``
   * - 0x020
     - ``ECC_INJECT``
     - 2:0
     - WO
     - 0
     - ``MEM``. Memory to inject into (table below). Value 7 is ignored
   * -
     -
     - 8
     - WO
     - 0
     - ``DOUBLE``. 0 flips one bit, 1 flips two bits
   * - 0x040 + 4\ *m*
     - ``ECC_COUNT[m]``
     - 15:0
     - RO
     - 0
     - ``CORRECTED``. Single-bit errors corrected in memory *m* (0 to 5). Errors
       in the links (*m* = 6) count in ``ECC_COUNT[1]``
   * -
     -
     - 31:16
     - RO
     - 0
     - ``UNCORRECTABLE``. Double-bit ECC errors, or parity errors for the decode
       table, detected in memory *m*

A write to ``ECC_INJECT`` arms one injection for the named memory: the next word
written into that memory is stored with one or two bits flipped. Writing again
before that word is written re-arms it with the new setting. An error counts once
for each read that uses the word it affects, at most once per memory and cycle,
so a word that is used again counts again. The counters saturate at 0xFFFF and
are cleared only by reset.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - *m*
     - Memory
     - Protection
   * - 0
     - Match finder window
     - SECDED
   * - 1
     - Match finder hash banks
     - SECDED. An uncorrectable error drops the candidate and does not fail the job
   * - 2
     - Token buffer raw ring
     - SECDED
   * - 3
     - Token buffer match ring
     - SECDED
   * - 4
     - Decompressor history
     - SECDED
   * - 5
     - Decompressor decode table
     - Parity. ``CORRECTED`` stays 0. ``DOUBLE`` is ignored and one bit is flipped
   * - 6
     - Match finder links, the link of lane 0 of the next group written to the
       window
     - SECDED. Read only by deep jobs. An uncorrectable error ends the walk and
       does not fail the job. Counted in ``ECC_COUNT[1]``

Queue registers
~~~~~~~~~~~~~~~

Queue *q* (0 to 7) has its registers at 0x100 + 0x80 × *q* plus the offset below.
Offsets 0x58 to 0x7C of each block are reserved.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 8 10 44

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x00
     - ``Q_CTRL``
     - 0
     - RW
     - 0
     - ``ENABLE``. Writing 1 while the queue is disabled and not busy enables it
       (see `Queue setup`_). Writing 1 while ``BUSY`` is set and the queue is
       disabled is ignored with SLVERR. Writing 0 disables it (see `Disabling a
       queue`_)
   * - 0x04
     - ``Q_STATUS``
     - 0
     - RO
     - 0
     - ``ENABLED``. Copy of ``Q_CTRL.ENABLE``
   * -
     -
     - 1
     - RO
     - 0
     - ``BUSY``. A dispatched job, a parked record, a descriptor read or a record
       write of this queue remains
   * -
     -
     - 2
     - RO
     - 0
     - ``ERROR``. The queue is in its error state
   * -
     -
     - 3
     - RO
     - 0
     - ``HEAD_VALID``. A prefetched descriptor is held
   * - 0x08
     - ``Q_SQ_BASE_LO``
     - 31:0
     - RW
     - 0
     - SQ base address, bits 31:0
   * - 0x0C
     - ``Q_SQ_BASE_HI``
     - 31:0
     - RW
     - 0
     - SQ base address, bits 63:32
   * - 0x10
     - ``Q_CQ_BASE_LO``
     - 31:0
     - RW
     - 0
     - CQ base address, bits 31:0
   * - 0x14
     - ``Q_CQ_BASE_HI``
     - 31:0
     - RW
     - 0
     - CQ base address, bits 63:32
   * - 0x18
     - ``Q_SQ_SIZE``
     - 4:0
     - RW
     - 0
     - SQ size as log2 of the number of slots, 1 to 16
   * - 0x1C
     - ``Q_CQ_SIZE``
     - 4:0
     - RW
     - 0
     - CQ size as log2 of the number of slots, 1 to 16
   * - 0x20
     - ``Q_WEIGHT``
     - 7:0
     - RW
     - 1
     - Jobs per scheduler turn
   * - 0x24
     - ``Q_COAL_COUNT``
     - 7:0
     - RW
     - 1
     - Records per interrupt
   * - 0x28
     - ``Q_COAL_TIME``
     - 15:0
     - RW
     - 0
     - Clock cycles from the first uncovered record to the interrupt, 0 for none
   * - 0x30
     - ``Q_SQ_TAIL``
     - 15:0
     - RW
     - 0
     - SQ tail doorbell. Reads return the last tail accepted
   * - 0x34
     - ``Q_CQ_HEAD``
     - 15:0
     - RW
     - 0
     - CQ head doorbell. Reads return the last head accepted
   * - 0x38
     - ``Q_SQ_HEAD``
     - 15:0
     - RO
     - 0
     - Next SQ slot to dispatch. Slots before it are free
   * - 0x3C
     - ``Q_CQ_TAIL``
     - 15:0
     - RO
     - 0
     - Next CQ slot to be written (records before it have their write response)
   * -
     -
     - 31
     - RO
     - 1
     - Phase that the record in that slot will carry
   * - 0x40
     - ``Q_INT_STATUS``
     - 0
     - W1C
     - 0
     - ``CQ``. Coalesced completion interrupt
   * -
     -
     - 1
     - W1C
     - 0
     - ``ERR``. The queue entered its error state
   * - 0x44
     - ``Q_INT_MASK``
     - 1:0
     - RW
     - 0
     - A set bit keeps the matching ``Q_INT_STATUS`` bit off ``irq_o[q]``
   * - 0x48
     - ``Q_ERR_CAUSE``
     - 3:0
     - RO
     - 0
     - Error cause (see `Queue error state`_), 0 when not in error
   * - 0x4C
     - ``Q_ERR_INFO``
     - 31:0
     - RO
     - 0
     - Slot or rejected doorbell value belonging to the cause
   * - 0x50
     - ``Q_ERR_CLEAR``
     - 0
     - WO
     - 0
     - Writing 1 clears the error state
   * - 0x54
     - ``Q_DISCARD``
     - 15:0
     - RO
     - 0
     - Records discarded since the queue was last enabled (saturates at 0xFFFF)

``Q_SQ_BASE_LO``, ``Q_SQ_BASE_HI``, ``Q_CQ_BASE_LO``, ``Q_CQ_BASE_HI``,
``Q_SQ_SIZE`` and ``Q_CQ_SIZE`` can be written only while the queue is disabled and
not busy. A write at any other time is ignored and answered with SLVERR.
``Q_WEIGHT``, ``Q_COAL_COUNT``, ``Q_COAL_TIME`` and ``Q_INT_MASK`` can be written at
any time and take effect at the next clock. Doorbell writes to a disabled queue are
ignored with an OKAY response. While the queue is in its error state, doorbell
writes are still checked and accepted, but nothing is fetched until the error is
cleared.

Job descriptor
--------------

A descriptor is 64 bytes, read from SQ base + 64 × slot.

.. list-table::
   :header-rows: 1
   :widths: 12 12 18 58

   * - Bytes
     - Bits
     - Field
     - Description
   * - 0
     - 7:0
     - ``opcode``
     - 0x00 no-operation, 0x01 compress, 0x02 decompress
   * - 1
     - 8
     - ``flags.src_sg``
     - Source is a scatter-gather list
   * -
     - 9
     - ``flags.dst_sg``
     - Destination is a scatter-gather list
   * -
     - 10
     - ``flags.verify``
     - Inflate the compressed output and compare its CRC-32 before the record is
       written (compress only). See `Verify mode`_
   * -
     - 11
     - ``flags.dict``
     - The job has a preset dictionary at ``dict_addr``. See `Preset dictionaries`_
   * -
     - 12
     - ``flags.cont``
     - The job continues a stream and loads its context. See `Streams across
       jobs`_
   * -
     - 13
     - ``flags.more``
     - The stream goes on after the job, which saves its context
   * -
     - 15:14
     - ``flags.reserved``
     - Must be 0
   * - 2
     - 17:16
     - ``framing``
     - 0 raw, 1 zlib, 2 gzip. 3 is invalid
   * - 2
     - 20:18
     - ``effort``
     - Match effort of a compress job: 0 the fast mode, 1 to 4 the deep mode with
       chain depths of 4, 8, 16 and 32. Must be 0 on other jobs. See `Match effort`_
   * - 2 to 3
     - 31:21
     - ``reserved_ctl``
     - Must be 0
   * - 4 to 7
     - 63:32
     - ``job_id``
     - Copied into the record
   * - 8 to 15
     - 127:64
     - ``src_addr``
     - Source buffer address, or address of the source SG list
   * - 16 to 19
     - 159:128
     - ``src_len``
     - Source length in bytes
   * - 20 to 21
     - 175:160
     - ``src_sg_count``
     - Number of source SG entries (used when ``src_sg`` is set)
   * - 22 to 23
     - 191:176
     - ``reserved_src``
     - Must be 0
   * - 24 to 31
     - 255:192
     - ``dst_addr``
     - Destination buffer address, or address of the destination SG list
   * - 32 to 35
     - 287:256
     - ``dst_len``
     - Destination length in bytes. Nothing is written past it
   * - 36 to 37
     - 303:288
     - ``dst_sg_count``
     - Number of destination SG entries (used when ``dst_sg`` is set)
   * - 38 to 39
     - 319:304
     - ``reserved_dst``
     - Must be 0
   * - 40 to 47
     - 383:320
     - ``dict_addr`` or ``ctx_in_addr``
     - Dictionary buffer address when ``dict`` is set, context to load when
       ``cont`` is set, else must be 0
   * - 48 to 51
     - 415:384
     - ``dict_len``
     - Dictionary length in bytes: 1 to 16,384 for a compress job, 1 to 32,768
       for a decompress job (used when ``dict`` is set, else must be 0)
   * - 52 to 59
     - 479:416
     - ``ctx_out_addr``
     - Context to save when ``more`` is set, else must be 0
   * - 60 to 63
     - 511:480
     - ``stream_seq``
     - Number of jobs of the stream before this one when ``cont`` is set, else
       must be 0

Addresses and lengths may have any byte alignment. A compress job of
``src_len`` 0 is valid and produces the framing of an empty stream. A no-operation
job reads and writes nothing and completes with error code 0. The count fields are
ignored when the matching SG flag is clear.

Scatter-gather entry
--------------------

An SG list is an array of 16-byte entries, ``src_sg_count`` or ``dst_sg_count``
long, starting at ``src_addr`` or ``dst_addr``. How the list is walked, and what
happens when it is shorter than the job's length, is given in `AXI4 manager port`_.

.. list-table::
   :header-rows: 1
   :widths: 12 12 18 58

   * - Bytes
     - Bits
     - Field
     - Description
   * - 0 to 7
     - 63:0
     - ``addr``
     - Start address of the piece
   * - 8 to 11
     - 95:64
     - ``len``
     - Length of the piece in bytes
   * - 12 to 15
     - 127:96
     - ``reserved``
     - Ignored

Completion record
-----------------

A record is 32 bytes, written as one aligned beat to CQ base + 32 × slot.

.. list-table::
   :header-rows: 1
   :widths: 12 12 18 58

   * - Bytes
     - Bits
     - Field
     - Description
   * - 0 to 3
     - 31:0
     - ``job_id``
     - From the descriptor
   * - 4
     - 39:32
     - ``err``
     - Error code (see `Error codes`_), 0 on success
   * - 5
     - 47:40
     - ``opcode``
     - Opcode byte of the descriptor, as read
   * - 6
     - 55:48
     - ``qid``
     - Queue number, 0 to 7
   * - 7
     - 63:56
     - ``reserved_st``
     - 0
   * - 8 to 11
     - 95:64
     - ``bytes_consumed``
     - Source bytes consumed
   * - 12 to 15
     - 127:96
     - ``bytes_produced``
     - Bytes written to the destination
   * - 16 to 19
     - 159:128
     - ``crc32``
     - CRC-32 of the uncompressed data
   * - 20 to 23
     - 191:160
     - ``adler32``
     - Adler-32 of the uncompressed data
   * - 24 to 25
     - 207:192
     - ``sq_head``
     - SQ slot after this job's descriptor, (slot + 1) mod SQ size
   * - 26 to 27
     - 223:208
     - ``reserved_mid``
     - 0
   * - 28 to 31
     - 254:224
     - ``reserved_hi``
     - 0
   * - 31
     - 255
     - ``phase``
     - Phase bit

The fields hold these values:

* For a compress job that succeeds, ``bytes_consumed`` equals ``src_len``,
  ``bytes_produced`` is the length of the compressed stream including its framing,
  and the checksums are those of the source.
* For a decompress job that succeeds, ``bytes_consumed`` is the length of the
  compressed stream up to and including its trailer, ``bytes_produced`` is the
  length of the decompressed data, and the checksums are those of the
  decompressed data. The bytes of the source after the end of the stream are read
  but not counted.
* For ``DST_OVERFLOW`` (0x13), ``bytes_produced`` equals ``dst_len``.
* A dictionary is never counted. For a job with a dictionary,
  ``bytes_consumed`` counts source bytes only, and ``bytes_produced`` and the
  checksums cover the job's data alone, as for a job without one.
* For a job of a stream, ``crc32`` and ``adler32`` are those of the stream's
  uncompressed data up to the end of the job, and the byte counts are the
  job's own. A more decompress job that ends after a block has
  ``bytes_consumed`` equal to ``src_len``.
* For a no-operation job, an invalid descriptor, or a ``CTX`` or
  ``DICT_READ`` failure of a state block, ``bytes_consumed``,
  ``bytes_produced``, ``crc32`` and ``adler32`` are 0.
* For a decompress job that fails in the decompressor, they are the values that
  the decompression specification gives (section Completion values). For other
  errors, ``bytes_consumed``, ``bytes_produced`` and the checksums tell you how
  far the job got, and you must not rely on their values.

Error codes
-----------

A job that fails still gets exactly one record. The datapath and the write engine
each report at most one error for a job. When both report one, the record carries
the datapath's code.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Reported when
   * - 0x00
     - ``NONE``
     - The job succeeded
   * - 0x01
     - ``DESC_OPCODE``
     - The opcode is not 0x00, 0x01 or 0x02. The job does not run
   * - 0x02
     - ``DESC_FIELD``
     - ``framing`` is 3, any reserved field of the descriptor is non-zero, an SG
       flag is set with a count of 0, or ``verify`` is set on a job that is not a
       compress job. For dictionaries: ``dict`` is set on a no-operation job or
       with gzip framing, ``dict_len`` is 0 or over the limit of the job's
       direction, or ``dict_addr`` or ``dict_len`` is non-zero with ``dict``
       clear. For streams: ``cont`` or ``more`` is set on a no-operation job,
       ``cont`` is set with ``dict``, a context address is 0 or not a multiple
       of 64, the two contexts of a job with both flags overlap, or a field of
       bytes 40 to 63 is non-zero where the job's flags leave it unused (see
       `Streams across jobs`_). For the match effort: ``effort`` is 5 to 7, or
       non-zero on a decompress or no-operation job. The job does not run.
       ``DESC_OPCODE`` takes precedence
   * - 0x10
     - ``SRC_READ``
     - SLVERR or DECERR on a beat of source data
   * - 0x11
     - ``SG_READ``
     - SLVERR or DECERR on a beat of an SG list
   * - 0x12
     - ``DST_WRITE``
     - SLVERR or DECERR on the write response of the job's output
   * - 0x13
     - ``DST_OVERFLOW``
     - The output does not fit in the destination. Every byte that fits is
       written, and nothing past ``dst_len``
   * - 0x14
     - ``SG_SHORT``
     - An SG list ends before the job's length is reached
   * - 0x15
     - ``DICT_READ``
     - SLVERR or DECERR on a beat of the job's dictionary. It takes precedence
       over every other code of the datapath for the job, stream errors
       included. See `Preset dictionaries`_
   * - 0x16
     - ``CTX``
     - A cont job's state block fails its checks, or its history bytes do not
       match the state block's ``hist_adler32``. It takes precedence over every
       other code of the datapath except ``DICT_READ``, which also covers
       SLVERR or DECERR on the state block or the history. See `Streams across
       jobs`_
   * - 0x20
     - ``ECC_UNCORR``
     - A double-bit ECC error in a word used from the window, the raw ring, the
       match ring or the history
   * - 0x21
     - ``PARITY``
     - A parity error in a word used from the decode table
   * - 0x22
     - ``VERIFY``
     - The CRC-32 of the inflated output of a verify job differs from that of its
       source, or its length differs from ``src_len``. See `Verify mode`_
   * - 0x30 to 0x44
     - stream checks
     - A decompress job, or the inflate pass of a verify job, found a stream
       error. The decompression specification gives the rule for each code:
       0x30 ``BLOCK_TYPE``, 0x31 ``STORED_LEN``, 0x32 ``TOO_MANY_SYMS``,
       0x33 ``CL_OVERSUB``, 0x34 ``CL_INCOMPLETE``, 0x35 ``BAD_REPEAT``,
       0x36 ``NO_EOB``, 0x37 ``LIT_OVERSUB``, 0x38 ``LIT_INCOMPLETE``,
       0x39 ``DIST_OVERSUB``, 0x3A ``DIST_INCOMPLETE``, 0x3B ``LITLEN_SYM``,
       0x3C ``DIST_SYM``, 0x3D ``DIST_TOO_FAR``, 0x3E ``TRUNCATED``,
       0x3F ``ZLIB_HEADER``, 0x40 ``ZLIB_DICT``, 0x41 ``GZIP_HEADER``,
       0x42 ``GZIP_HCRC``, 0x43 ``CHECKSUM``, 0x44 ``ISIZE``

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one queue or
resource. Where it says that the order is free, a test must accept either outcome.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - ``Q_SQ_TAIL`` written while a descriptor of the queue is being fetched
     - The fetch in flight is not affected. The new tail is used for the next
       fetch, which starts after the current one has returned and its job has been
       dispatched. No doorbell is lost
   * - ``Q_SQ_TAIL`` written in the same cycle as a fetch decision
     - The decision uses the old tail. Whether the new descriptor is fetched in
       this round or the next is free, and it is fetched exactly once
   * - CQ full
     - The head job stays prefetched and is not dispatched. Neither datapath
       stalls and other queues continue. Writing ``Q_CQ_HEAD`` frees slots and
       dispatch resumes
   * - A compress job and a later decompress job of one queue finish in either
       order
     - The records are written in dispatch order. If the later job finishes first,
       its record waits in the engine until the earlier record's write response has
       returned. The interrupt for the later record never precedes the earlier
       record
   * - Jobs of different queues finish at the same time
     - The order of their record writes is free
   * - A verify stream and a decompress job become ready for the decompressor in
       the same cycle
     - The decompress job is taken first. See `Verify mode`_
   * - A decompress job or verify stream with a dictionary is taken while the
       dictionary of the job before it is still being read
     - Its dictionary read starts only after the last beat of the earlier
       dictionary, and its load only after the earlier job's last history
       write. Dictionaries are read one job at a time, in the order in which
       the decompressor takes its jobs, never at dispatch
   * - A decompress job fails (for example ``BLOCK_TYPE``) while its
       dictionary is still being read
     - The rest of its dictionary is read and discarded before the job ends.
       The next job's dictionary is never mixed with it
   * - The compressor source and the dictionary client request a read in the
       same cycle
     - The compressor source wins. See `AXI4 manager port`_
   * - A verify job fails in the compressor while decompress jobs are queued
     - Its stream ends with the failed word, the decompressor discards it and
       takes the decompress jobs in their order. The verify job's record carries
       its own error
   * - A job with ``cont`` or ``more`` is the head of a queue that has jobs in
       flight
     - It waits until every earlier job of the queue has its record written.
       Other queues and the other datapath are dispatched meanwhile
   * - A cont job loads the context that the job before it in the queue saved
     - The state block is read only after that job's record, so it is the new
       one. The record of the saving job follows its state block's response
   * - Two jobs of different queues name the same context, or a context is
       reused before the records of the jobs that name it
     - Undefined. See `Streams across jobs`_
   * - A stream job fails in the middle of a stream
     - It writes no state block. The next job of the stream, run with the
       context before it, fails with ``CTX`` on its ``seq`` check unless you
       run the failed job again first
   * - ``Q_CTRL.ENABLE`` cleared with jobs in flight
     - See `Disabling a queue`_. The jobs run to completion, their output is
       written, their records are discarded and counted, and ``BUSY`` clears when
       the last of them has finished
   * - ``Q_CTRL.ENABLE`` cleared while a record write of the queue is outstanding
     - That record is written. If its write fails it is counted in ``Q_DISCARD``
       instead and no error is raised
   * - ``Q_ERR_CLEAR`` written with jobs in flight
     - The parked records are written in order, later completions follow in order,
       and fetching resumes
   * - A second fault while the queue is in its error state
     - The first cause and info are kept. A rejected doorbell is ignored
   * - Ring register written while the queue is enabled or busy
     - Ignored, answered with SLVERR
   * - ``Q_WEIGHT``, ``Q_COAL_COUNT`` or ``Q_COAL_TIME`` written while the queue is
       enabled
     - Takes effect at the next clock. A coalescing threshold lowered below the
       number of uncovered records raises the interrupt at once
   * - ``Q_INT_STATUS.CQ`` cleared in the same cycle as it is set again
     - The bit stays set
   * - ``CTRL.ENABLE`` cleared with descriptors fetched and jobs in flight
     - Prefetched descriptors are kept and dispatched when the engine is enabled
       again. Jobs in flight complete and their records are written
   * - ``rst_ni`` asserted in mid-traffic
     - See `Reset`_. Allowed only with the interconnect reset too. Every queue and
       register returns to its reset value and jobs in flight get no record
   * - Quiesce, then reset of the engine alone
     - See `Reset`_. Every job dispatched before ``CTRL.ENABLE`` was cleared has its
       record written before ``QUIESCENT`` reads 1

.. include:: interface_axi.rst
