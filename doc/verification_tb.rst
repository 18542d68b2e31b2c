Top-level testbench
===================

The top-level testbench drives ``abz_top`` through its two ports only, the
AXI4-Lite register port and the 256-bit AXI4 manager port, in the way host
software and host memory would. It is written from the interface
specification and does not look inside the engine. Expected values come from
zlib, called through DPI-C, and from the compression reference model, never
from the design.

Structure
---------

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
~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` is asserted at a random point inside a clock period, held for a few
cycles and released at another random point, never on a clock edge. At time
zero it is driven high and then low within the first clock period, because
flops that start from a random value are reset by that falling edge and not
otherwise until the first clock edge. While
``rst_ni`` is low, and until the second rising edge at which it is sampled
high, ``tb_top`` checks at every falling edge that no AXI valid or ready output
and no interrupt is high. In the first cycle after reset the register port's
ready outputs must still be low.

The watchdog fails a test that runs past ``+MAX_CYCLES`` clock cycles
(3,000,000 by default). The host also fails a test when no completion record
arrives for 400,000 cycles while jobs are outstanding, and lists the jobs it
still waits for.

Memory model
~~~~~~~~~~~~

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
     - A read beat that holds no byte of an SQ ring, a source buffer or an SG
       list
   * - Writes
     - A strobed byte outside every buffer the test allows, or inside a buffer
       of another write client (compressor output in a decompress destination
       or in a CQ, for example). This ends the test at once

A test allows the destination bytes of each job it submits, up to the
descriptor's ``dst_len`` (for an SG destination, the entries up to that
length), and the CQ ring of each queue. A job's destination is allowed from
submission until its record has been read.

A test can inject SLVERR or DECERR on the first read beat, or on the response
of the first write burst, that touches a chosen address range. A write beat
that draws the injected error is not stored, so a failed record write leaves
its CQ slot unchanged. The model can be reset together with the engine,
which drops every request in flight, or left running while the engine is reset
alone.

Host driver
~~~~~~~~~~~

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

Scoreboard
~~~~~~~~~~

Every job must get exactly one record. The scoreboard checks ``job_id``,
``opcode``, ``qid``, ``sq_head`` and the reserved fields, then the error code
against the test's expectation: success, one named code, any error, or
zlib's verdict on the stream.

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

The memory model counts the bytes that each job writes into its destination.
A job that succeeds must have written exactly ``bytes_produced`` bytes, an
overflow exactly ``dst_len`` bytes, and a job that does not run (no-operation
or invalid descriptor) none. For a failed job, ``bytes_produced`` must not
exceed ``dst_len``, an overflow must report exactly ``dst_len``, and an
invalid descriptor or a no-operation job must report zero counts and
checksums.

A test that damages streams on purpose counts a disagreement with zlib's
verdict as a miss instead of an error, and prints it. An output that differs
from zlib's while both accept the stream is an error in every test.

When the testbench is built without the reference model (define
``ABZ_TB_NO_MODEL``), each compress job counts as a comparison not run and the
test fails with that reason.

Running a test
--------------

The file list ``dv/tb/files.f`` pulls in the engine's own file list and then
names the zlib bridge, the reference model and the testbench. Build and run
from the repository root::

   verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -f dv/tb/files.f --top-module tb_top -Mdir build/tb -LDFLAGS -lz
   build/tb/Vtb_top +verilator+rand+reset+2 +TEST=smoke +SEED=1

The corpus tests need the corpus built first (``make corpus``).

``dv/tb/tests.list`` gives the test name and seed of every run in the
regression, one per line. A run ends with ``TEST PASSED`` or ``TEST FAILED``.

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
     - Number of damaged streams in the ``fuzz`` test (240 by default)
   * - ``+DUMP_DIR=<dir>``
     - Write the source and the uncompressed data of every failing job into
       the folder, for a repeat in a unit testbench
   * - ``+FUZZ_ONLY=<i>``, ``+FUZZ_FROM=<i>``, ``+FUZZ_SERIAL``
     - Run only damaged stream *i* and print it in hex, start at stream *i*, or
       run the streams one at a time, to pin a failure to its stream
   * - ``+PERF_JOBS=<n>``
     - Number of 64 KiB jobs in a compressor throughput test (32 by default)

Tests
-----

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
       and completion modes and small rings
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
     - SLVERR and DECERR on a source beat, an SG list beat and an output
       write response, each failing only its own job with ``SRC_READ``,
       ``SG_READ`` or ``DST_WRITE`` while another queue keeps working. The
       failing queues then run good jobs
   * - ``bad_desc``
     - Invalid opcode, framing 3, reserved bits set, an SG flag with a count
       of 0 and verify on a decompress job, each completing with
       ``DESC_OPCODE`` or ``DESC_FIELD`` between good jobs of the same queue
   * - ``dst_exact``
     - Destinations of exactly the output size, which succeed, and one byte
       short, which fail with ``DST_OVERFLOW`` after writing every byte that
       fits, in both directions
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
       outside a destination fails the test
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
       ``ECC_COUNT``. A double-bit error in a hash row must leave the job
       correct, and its output is not compared with the reference model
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

Performance tests
~~~~~~~~~~~~~~~~~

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
     - Decompressor output bytes per cycle on zlib level 6 streams of the whole
       corpus files, and of their 4 KiB and 64 KiB pieces (reported)
     - At least 2.5
