Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the architecture. They worked concrete cases through it and
reported the faults they could show. A second reading of the architecture later
added four cases (R2 rows), and a reading of the move of storage into RAM
macros added five (R3 rows). Every fix below is part of the design you receive.
The last column names the test or run that covers the case. A test name is a
top-level test selected with ``+TEST`` unless it names a unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A long job is still being encoded when two short jobs finish matching.
       The tree of the first short job fills the free code bank, the tree of
       the second overwrites it, and the first short job is emitted with the
       wrong codes.
     - serious
     - Two code banks, each with its own tables, header, sizes and full flag.
       The tree builder writes only a bank whose flag is clear and otherwise
       waits, holding its histogram bank and so the front end.
     - ``bank_wait`` (a job of a 64 KiB and a 4 KiB block followed by six
       4 KiB jobs, so that the next job's tree waits while both banks are
       full, every output compared with the reference model);
       ``long_short`` (one 64 KiB job followed by six 4 KiB jobs);
       ``huff_tree`` unit testbench (a bank held full); bank-flag assertions
       in the tree builder and the encoder
   * - DR-02
     - A verify job fails on its first source beat. Nothing ends its verify
       stream, the decompressor waits for it forever, and every later
       decompress job hangs.
     - serious
     - Every verify stream ends with an end marker that carries the job tag and
       whether the job is still good. The marker is the compressor's last word
       of the job, which it emits for every job and which carries the job's
       error, while the tag travels beside the stream. The decompressor
       discards up to the marker and the job completes with its own error and
       no compare. The write engine keeps draining a failed job's output.
     - ``verify_errors`` (SLVERR on the first source beat, destination one
       byte short and a double-bit window error, each on a verify job with
       decompress jobs queued behind it); ordering and ownership assertions in
       the verify path
   * - DR-03
     - All scatter-gather list reads share one client. A decompress job's
       destination entries queue behind its own unread source entries and the
       job deadlocks.
     - serious
     - One list walker per buffer a job can name, each with its own AXI ID and
       buffer, and a read issued only when the buffer can take the burst.
     - ``sg`` (lists of 8 to 40 entries on both sides of concurrent compress and
       decompress jobs)
   * - DR-04
     - A completion record write returns SLVERR after a later job of the same
       queue has completed. The failed record is lost and software's phase
       scan stops at that slot.
     - serious
     - The queue enters its error state, the failed record and the later ones
       are parked in the engine, the cause names the slot, and clearing the
       error writes them in order. Disabling the queue discards them and
       reports the count.
     - ``queue_errors`` (SLVERR on a record write, cleared with
       ``Q_ERR_CLEAR``); ``record_parked`` (the record of slot 1 fails after
       two no-operation jobs behind it have completed, slots 2 to 4 stay
       unwritten until the clear and are then written in order)
   * - DR-05
     - The engine is reset alone with reads outstanding while the interconnect
       keeps running. A stale read beat is taken as a new descriptor.
     - serious
     - A reset of the engine alone is allowed only when it is quiescent. A
       reset in mid-traffic must reset the interconnect too.
     - ``reset_traffic``, ``reset_quiesce``, each followed by a register
       access and a doorbell in the first cycle after reset
   * - DR-06
     - Verify runs every job through the one-token-a-cycle decoder, so verified
       jobs miss the throughput and latency targets and a decompress job
       queued behind a long verify job idles for thousands of cycles.
     - serious
     - A verify stream joins the decompressor's order only when its first
       output word is in the verify buffer, and the decompressor takes verify
       streams and decompress jobs in the order in which they became ready.
       The targets apply to jobs without verify, and verified figures are
       reported beside them.
     - ``verify_mix`` (verify jobs of eight sizes and all framings beside
       decompress jobs on other queues); ``perf_verify`` (8 jobs of 64 KiB
       with and without verify); ``perf_latency`` (4 KiB verified latency)
   * - DR-07
     - Tree passes run one after another take about 1,400 cycles for a full
       alphabet, so a full-alphabet 4 KiB job exceeds 3,000 cycles, and the
       header cannot be assembled before the code-length code is known.
     - serious
     - Both trees built at once, ranks kept from the sort, replay and the
       symbol-order pass two symbols a cycle, and the header assembled after
       the code-length tree from a symbol buffer.
     - ``huff_tree`` unit testbench (1,100 cycles for a full alphabet);
       ``perf_alphabet`` (4 KiB jobs with 285 literal/length symbols, the
       most a 4 KiB job can use, with plain buffers and an 8-entry SG
       source); ``perf_latency`` (4 KiB jobs with 275 symbols)
   * - DR-08
     - One 64 KiB job runs at about 3.6 bytes a cycle because filling and
       draining the pipeline costs about 10,000 cycles.
     - serious
     - The compressor figure is measured over 32 jobs of 64 KiB spread over
       the eight queues, and a single job's figure is reported beside it.
     - ``perf_compress_text``, ``_binary``, ``_literal``, ``_random``
   * - DR-09
     - A decode loop with a table read, a shift, a 15-way canonical compare,
       a second add and the next address takes about 3.4 ns.
     - serious
     - The distance is decoded at every offset it can start at while the table
       read is in flight, leaving the RAM, one add, a select and a shift in
       the loop.
     - Synthesis timing of the decoder at 3 ns and full size: ``make synth``
       of the whole engine at 76618b8 (+342.1 ps, the decoder's worst path
       in the header parse and none of the decode loop among its ten worst)
       and ``make synth SYN_TOP=abz_inf_dec`` at 6da666b (+227.8 ps). The
       decoder's own files have not changed since 6da666b, and the later RAM
       rule change kept the mapping of its arrays. An earlier run at a
       reduced size (``make synth SYN_TOP=abz_inflate SYN_PARAMS="HistBytes
       4096 TabLanes 2 SortLanes 2 ClLanes 1"``) gave +179.7 ps
   * - DR-10
     - At one token a cycle with 650 header and table cycles a block, 4 KiB
       level-6 streams decode at under 2.5 bytes a cycle.
     - serious
     - Two literals per primary entry, two code-length symbols a cycle, table
       build several entries a cycle overlapped with the distance lengths,
       header plus table at most 300 cycles.
     - ``perf_decompress``; ``inflate`` unit testbench rate report
   * - DR-11
     - A 16-byte candidate read at an arbitrary offset spans two rows of a
       window copy in 15 of 16 cases.
     - minor
     - Each window copy is banked so one access returns 16 bytes from any
       offset.
     - ``lz_match`` unit testbench (candidates at every offset modulo 32)
   * - DR-12
     - Bank conflicts leave about one position in five without a lookup, which
       may push the ratio past 1.10 times zlib level 1.
     - minor
     - The ratio is measured with the reference model on the corpus before the
       match rules are final, and the rules change, not the target, on a miss.
     - ``model`` unit testbench (1.033 times zlib level 1 over the corpus)
   * - R2-1
     - Software disables a queue with a job still in the compressor, frees its
       buffers and rings and enables it again. The job then writes into freed
       memory and its record lands in the new ring.
     - serious
     - Disabling drops the prefetched descriptor, lets dispatched jobs drain
       and discards and counts their records. A per-queue busy bit stays set
       until then, and software must wait for it before reusing buffers or
       changing the rings.
     - ``queue_disable``
   * - R2-2
     - The quiescent bit reports no AXI transaction outstanding in the middle
       of a job (between its last read and its first write), so a permitted
       reset cuts a later write burst or loses the job.
     - serious
     - The bit is set only when the enable is clear, no dispatched job or
       record write remains, no AXI transaction is outstanding and none can
       start.
     - ``reset_quiesce``; ``quiesce_mid_job`` (``CTRL.ENABLE`` cleared
       between a compress job's last source beat and its first output write,
       plain and verified, and the job's record must be in memory when
       ``QUIESCENT`` first reads 1, with no AXI beat after it)
   * - R2-3
     - Job-relative hash positions are 16 bits. In a job over 64 KiB a stale
       entry 65,536 bytes back gives a candidate at distance 0, which has no
       code.
     - serious
     - Candidate distance is the 16-bit difference and 0 is never a candidate,
       in both the RTL and the reference model.
     - ``lz_match`` unit testbench (repeat at exactly 65,536 bytes in a
       105,536-byte job); ``match_wrap`` (the same job at the top level, in
       raw and zlib framing, where the model meets row entries exactly 65,536
       bytes back); ``sizes`` (100 KiB jobs)
   * - R2-4
     - The asynchronous reset is released without a synchronizer, so flops
       can leave reset in different cycles and start in an illegal state.
     - serious
     - A reset synchronizer with asynchronous assertion, synchronous release
       and a scan bypass sits behind a wrapper in the top. Every ready and
       valid output stays low until its release, and the first cycle after
       reset is counted from it.
     - ``reset_traffic`` (first-cycle access after a release at a random
       phase); reset assertions in the top
   * - R3-1
     - The first group after reset reaches the literal counters before their
       256-cycle clear has ended, so a count starts from a random value and
       can wrap.
     - serious
     - No change. The token buffer takes no group until the clear has ended,
       as before the counters moved into RAM, and an assertion checks that no
       counter request arrives during the clear.
     - ``reset_first_group`` (a compress job whose first source read comes
       within 150 cycles of the reset release, three times); ``reset_traffic``
       (first-cycle access after reset); the ``NoRequestInInit_A``
       assertion of the counters
   * - R3-2
     - A count reads a counter RAM word in the cycle that the previous count of
       the same row writes it back. The RAM returns the old word, so one of
       the two counts is lost.
     - serious
     - The counter written back in that cycle is patched into the word read.
       Only that one counter can be stale, because the write lands before any
       later read.
     - ``sizes``, ``fibonacci`` and ``random`` (same-row and same-counter
       cover points hit); a simulation-only copy of the counters that checks
       every patched word
   * - R3-3
     - A symbol used in one block and unused in the next keeps its old rank in
       the tree builder's rank table, gets a length, and the code set becomes
       over-subscribed.
     - serious
     - No change. Every symbol's entry is written as the counts are loaded,
       used or not, so no entry survives from an earlier block.
     - ``huff_tree`` unit testbench (random alphabets block after block, a
       single distance code after a full one, every symbol used once); Kraft
       checks in the scoreboard
   * - R3-4
     - A job's output write fails with SLVERR and its datapath then reports
       the job good. With one record word per writer, a record built from the
       last writer alone reports the job as good.
     - serious
     - No change. The record takes the datapath's error if it has one and the
       write client's error otherwise, and its byte counts from each writer's
       own word.
     - ``axi_errors`` (an output write answered with SLVERR while the
       datapath reports the job good)
   * - R3-5
     - The registered "literal/length lengths known" flag starts the table
       build a cycle later, so every dynamic block takes one more cycle.
     - minor
     - The table build now takes its first limit step in its start cycle,
       which gives the cycle back.
     - ``inflate`` unit testbench (header and table cycles of the dynamic
       blocks reported, and a failure if no table start meets the last length
       write or one comes before it); ``perf_decompress`` (cycles reported)
