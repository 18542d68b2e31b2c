AXI4 manager port
=================

The engine reaches host memory through one 256-bit AXI4 manager port. The read
engine (``abz_dma_rd``) drives the AR and R channels and the write engine
(``abz_dma_wr``) drives AW, W and B. Both engines serve several clients, and
each client owns one AXI ID, its own data buffer and its own queue, so a client
that stalls never holds up another. Every transfer is a byte stream between a
buffer in host memory and one unit of the engine.

Clients and IDs
---------------

Each client uses exactly one ID, given below by the ``rd_id_e`` and
``wr_id_e`` values of the shared package. No other ID values are issued.

.. list-table:: Read clients
   :header-rows: 1

   * - ID
     - Name
     - Reads
   * - 0
     - ``RdIdSqe``
     - Job descriptors (64 bytes from a submission ring slot)
   * - 1
     - ``RdIdCompSrc``
     - Compressor source data, and the dictionary of a compress job ahead of it
   * - 2
     - ``RdIdDecompSrc``
     - Decompressor source data
   * - 3
     - ``RdIdCompSrcSg``
     - SG list of a compressor source
   * - 4
     - ``RdIdCompDstSg``
     - SG list of a compressor destination
   * - 5
     - ``RdIdDecSrcSg``
     - SG list of a decompressor source
   * - 6
     - ``RdIdDecDstSg``
     - SG list of a decompressor destination
   * - 7
     - ``RdIdDecDict``
     - Dictionary of a decompress job or of the inflate pass of a verify job

.. list-table:: Write clients
   :header-rows: 1

   * - ID
     - Name
     - Writes
   * - 0
     - ``WrIdCompOut``
     - Compressor output
   * - 1
     - ``WrIdDecompOut``
     - Decompressor output
   * - 2
     - ``WrIdRecord``
     - Completion records (32 bytes to a completion ring slot) and context
       state blocks (64 bytes at ``ctx_out_addr``)
   * - 3
     - ``WrIdCompCtx``
     - History of a compress more job, into its context
   * - 4
     - ``WrIdDecompCtx``
     - History of a decompress more job, into its context

Bursts
------

Every read and write burst has the same shape:

* ``AxBURST`` is INCR (``2'b01``) and ``AxSIZE`` is 5, so every beat is a full
  32-byte beat.
* ``AxADDR`` is a multiple of 32. An unaligned start or end is handled by
  reading whole beats and by write strobes, never by an unaligned address.
* ``AxLEN`` is 0 to 3, so a burst carries at most 128 bytes.
* A burst never leaves the aligned 128-byte block that contains its first
  beat. It therefore never crosses a 4 KiB boundary, and a buffer that starts
  inside a 128-byte block gets a shorter first burst.

A burst covers only beats that hold at least one byte of the buffer being
transferred. Reads may return bytes outside the buffer inside those beats,
and the engine drops them. Writes never strobe a byte outside the buffer.

Reads
-----

At most 16 read bursts are in flight across all read clients. A burst is in
flight from its AR handshake until its beat with ``RLAST``. A client issues a
read only when its own data buffer has room for the whole burst, so
``RREADY`` is high in every cycle after the first cycle after reset, and R is
never backpressured.
R beats of one ID must come back in the order of their AR requests, as AXI
requires. Beats of different IDs may be interleaved in any way. The engine
expects ``RLAST`` on exactly the beat that ends the burst.

Arbitration between read clients that are ready to issue is round-robin, with
one exception: the decompressor's dictionary client is granted only in a cycle
in which the compressor source client does not request. The dictionary client
also has at most 8 bursts in flight, so the compressor source keeps what it
needs for 8 bytes a cycle. The reads of one client are issued in the order of
its byte stream. Reads of different clients have no defined order among
themselves.

The compressor source client reads the dictionary of a compress job as one
more extent ahead of the job's source, and delivers it to the compressor as a
stream of its own, packed from byte 0 and ending with a ``last`` beat, before
the source stream. The dictionary client reads one dictionary at a time, in
the order of its requests, and delivers each in the same form.

.. list-table:: Data buffer per read client
   :header-rows: 1

   * - Client
     - Buffer
   * - Descriptor fetch
     - 8 beats (256 bytes)
   * - Compressor source, decompressor source
     - 64 beats (2 KiB)
   * - Decompressor dictionary
     - 32 beats (1 KiB)
   * - Each SG list walker
     - 8 beats (256 bytes)

Writes
------

Each write client assembles a whole burst before it requests the AW channel,
and the W beats of a burst are sent only after its AW handshake. W bursts
follow the order of their AW handshakes and are never interleaved, and
``WLAST`` is set on the last beat of each burst. ``BREADY`` is high in every
cycle after the first cycle after reset, and B responses of one ID must come back in the order of
their AW requests.

``WSTRB`` marks exactly the bytes of the output that fall in the beat. The
first beat of an unaligned start and the last beat of an unaligned end are
partly strobed, and a beat may be partly strobed at both ends when a short
output or a short SG entry lies inside one beat. Unstrobed byte lanes carry
unspecified data.

Each write client has at most 16 bursts awaiting their B response. The writes
of one client are issued in the order of its byte stream. Writes of
different clients have no defined order among themselves, and arbitration
between them is round-robin.

Byte streams
------------

Inside the engine, every transfer is a byte stream of 32-byte beats. Stream
byte *k* sits in beat *k* / 32 at lane *k* mod 32 (``data[8j+7:8j]`` holds
lane *j*). Every beat is full except the last beat of a job, which can carry
0 to 32 bytes and has ``last`` set.

For a read, the first stream byte is the byte at the buffer's start address,
wherever that falls in a memory beat. The read engine shifts each memory beat
so that the bytes of the buffer are packed into the stream with no gaps. For
an SG buffer, the bytes of each entry follow those of the previous entry
directly, whatever the alignment of either entry. A buffer of length 0 gives
one last beat with 0 bytes and no read.

For a write, stream byte *k* goes to destination offset *k*, and the write
engine shifts the stream into place for each destination address in the same
way.

Scatter-gather lists
--------------------

A job names its source and its destination either as one contiguous buffer
(address and length) or as an SG list. For a list, the descriptor gives the
list address, the number of entries (``sg_count``) and the buffer length.
The list is ``sg_count`` entries of 16 bytes (``sg_entry_t``) placed one after
another from the list address, which may have any byte alignment.

.. list-table:: SG entry
   :header-rows: 1

   * - Bytes
     - Field
     - Use
   * - 0 to 7
     - ``addr``
     - Start of this piece of the buffer, any byte alignment
   * - 8 to 11
     - ``len``
     - Bytes in this piece
   * - 12 to 15
     - ``reserved``
     - Ignored

The walk takes the entries in list order. An entry with ``len`` 0 is skipped.
Each other entry adds its bytes to the buffer until the entries reach the
buffer length given in the descriptor, and the entry that reaches it is used
only up to that length. The entries after it are ignored, whatever their
lengths. The descriptor's length is therefore the one that counts, and the
list must cover it.

The walk reads the list in bursts and may read ahead of the entries it
needs, but it reads only beats that hold some of the ``16 * sg_count`` bytes
of the list.
Once it has the entry that reaches the length, it requests no further list
bursts and drops the data of those already in flight. A buffer of length 0
reads no list at all.

A list whose non-zero entries add up to less than the buffer length fails
the job with ``ErrSgShort``. For a source, the bytes of every entry in the
list are delivered first. For a destination, the output is written into the
entries the list has and the job fails when the walk runs out. A destination
list that is too short fails the job even if the output would have fitted
in the entries given, because the walk of a destination always runs to the
buffer length. A job that uses an SG list with ``sg_count`` of 0 is rejected
as an invalid descriptor and never reaches the DMA engines.

The walks of the four lists a job can name (compressor source and
destination, decompressor source and destination) each have their own walker,
ID and buffer. A walker reads the list of the next job only after it has
handed over every piece of the current job.

Destination end
---------------

The destination has a hard stop at its length. When the output of a job is
longer than the destination, the write engine writes every byte that fits,
up to and including the last byte of the destination, and writes nothing
past it. The job then fails with ``ErrDstOverflow``, and the rest of its
output is taken and discarded so that the compressor or decompressor can
finish the job. An output of exactly the destination length is not an
overflow. The decompressor also stops at the destination length on its own.

Context end
-----------

A context is a second destination of a more job. Its history client writes
exactly the ``hist_len'`` bytes that end at ``ctx_out_addr`` + 32,832, with
the burst rules above, and the record client writes the 64-byte state block
at ``ctx_out_addr``. Nothing else is written inside the context, and nothing
of the job's context is written outside those 32,832 bytes. A history write
that fails (SLVERR or DECERR) fails the job with ``ErrDstWrite``. The client
then takes and discards the rest of the history, and the state block is not
written.

Errors
------

A response of SLVERR or DECERR fails only the job that issued the request.
OKAY and EXOKAY are both treated as success. Other jobs, including later jobs
of the same client, are not affected.

.. list-table:: Error handling
   :header-rows: 1

   * - Failing response
     - Code
     - What follows
   * - Any R beat of a source read
     - ``ErrSrcRead``
     - The source stream ends with a last beat carrying the code. Reads
       already in flight are drained and dropped. The failed beat takes a few
       cycles to reach the stream packer, so further bursts of the job can
       still be requested in that time. They stay inside the source buffer and
       their data is dropped. No read is issued for the job after that. At
       most 20 bursts of the job are requested after the failed beat is
       transferred, because only the data ahead of it in the client's 2 KiB
       buffer can drain first
   * - Any R beat of a dictionary read
     - ``ErrDictRead``
     - The dictionary stream ends with a last beat carrying the code, and its
       reads in flight are drained as for a source read. On the compressor
       source client the job's source stream still follows the dictionary
       stream and ends with its own last beat. Whether its bytes are read
       first or the stream is cut short as after a source error is free, and
       the compressor drops them either way
   * - Any R beat of a descriptor read
     - ``ErrSrcRead``
     - As for a source read, and the command processor puts the queue in its
       error state
   * - An R beat of an SG list that holds part of an entry the walk needs
     - ``ErrSgRead``
     - The walk ends. A source stream ends with a last beat carrying the code.
       A destination accepts no more writes. A list burst of the job that was
       already being requested on AR when the beat arrived is still issued,
       because AXI does not allow a request to be withdrawn, and its data is
       dropped
   * - Any B response of an output write
     - ``ErrDstWrite``
     - No more bursts are issued for the job, and the rest of its output is
       taken and discarded. The walk of an SG destination still runs to the
       buffer length
   * - Any B response of a record write
     - ``ErrDstWrite``
     - Reported to the command processor, which puts the queue in its error
       state

When a source read fails, the last beat of the stream also carries every
stream byte that came from memory beats before the failed beat and did not
fill a whole stream beat. No byte from the failed beat or a later one is
delivered. A failed list beat that holds only entries after the one that
reaches the buffer length is dropped without an error.

The bursts of a failed job whose AW handshake came before the failed response
still send all their W beats, as AXI requires. Only bursts that have not yet
been requested on AW are dropped.

The write engine reports one result per job (``wr_done_t``) to the command
processor, in the job order of each client, once every write of the job has
its B response. ``bytes_written`` is the number of bytes strobed in the bursts
issued for the job. The error field is ``ErrDstWrite`` if any B response of the
job failed. Otherwise it is the first of ``ErrSgRead``, ``ErrSgShort`` and
``ErrDstOverflow`` met while writing, or ``ErrNone``. An error that the
producer carries in its output stream is not repeated here, because the
datapath reports it in its own result.

Idle status
-----------

The engine's quiescent status bit uses two idle signals from the DMA engines.

.. list-table:: Idle signals
   :header-rows: 1

   * - Signal
     - High when
   * - ``rd_idle_o``
     - No AR request is waiting, every accepted read burst has had its ``RLAST``
       beat, and no read client or walker holds a request, including one that is
       still draining after an error
   * - ``wr_idle_o``
     - No AW request or W beat is waiting, every accepted write burst has had its
       B response, and no write client holds a job or a result not yet handed to
       the command processor

Both signals are high after reset. A walker or a failed job can still drain
reads after the job's completion record has been written, so the quiescent
bit can rise some cycles after the last record. Wait for the bit, not only for
the last record, before you reset the engine alone.
