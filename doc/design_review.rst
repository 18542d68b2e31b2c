Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the architecture. They worked concrete cases through it and
reported the faults they could show. A second reading of the architecture later
added four cases (R2 rows), and a reading of the move of storage into RAM
macros added five (R3 rows). The preset-dictionary feature had a review of its
own, with the same rules, before its design work (DR-13 to DR-19), and so
did streams across jobs (DR-20 to DR-27) and the deep match mode (DR-28 to
DR-33). Every fix below is part of the
design you receive.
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
       phase); reset assertions in the top; ``make synth`` times recovery and
       removal from the synchronizer to every asynchronous clear and preset
       at WC and BC (README, Synthesis)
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
   * - DR-13
     - A zlib job with a 16 KiB dictionary follows a 64 KiB job. Checksums
       taken behind the match finder never see a dictionary byte, so DICTID
       comes out as 0x00000001. Tapping the match finder's input instead mixes
       the next job's dictionary into the previous job's sum while its last
       groups are still in flight.
     - serious
     - The match finder keeps an Adler-32 of its own at its input, fed with
       dictionary bytes only, and passes each job's sum to the encoder in job
       order. The decompressor has a second Adler-32 on its dictionary stream.
     - ``dict_compress`` and ``dict_decompress`` (zlib dictionary jobs right
       behind long jobs without one, every compressed output inflated by zlib
       with its dictionary); ``lz_match`` unit testbench (back-to-back jobs
       with and without dictionaries)
   * - DR-14
     - A 13-byte dictionary ahead of 4 KiB of random data in raw framing. The
       last dictionary bytes share a group with the first data bytes, the
       stored block starts on a raw-ring row that holds five dictionary bytes
       and sends them as data, and raw framing has no check to notice. The
       shared group also needs two Adler-32 sums at once and moves the 64 KiB
       block cut.
     - serious
     - The dictionary is aligned to its end with pad lanes that are neither
       hashed nor inserted, so data always starts in lane 0 of a new group and
       nothing behind the match finder sees a dictionary byte.
     - ``dict_compress`` (dictionary lengths 1 to 9, 16,383 and 16,384 with
       incompressible data, raw and zlib, compared with the reference model
       and inflated by zlib); ``dict_errors`` (gzip with a dictionary rejected
       with ``DESC_FIELD``); ``model`` and ``lz_match`` unit testbenches
   * - DR-15
     - 64 KiB compress jobs on one queue beside 4 KiB decompress jobs with
       32 KiB dictionaries on another. The compressor source and the
       dictionary client each want about 10 bursts of the port's 16, plain
       round-robin gives each about 8, and the compressor falls to about
       6.6 bytes a cycle.
     - serious
     - The compressor source wins read arbitration over the dictionary
       client, which has at most 8 bursts in flight.
     - ``perf_dict_load`` (the compressor's 64 KiB figure beside that
       decompress load, against 7 bytes a cycle); the in-flight bound as an
       assertion and a formal property of the read engine
   * - DR-16
     - A raw decompress job with a 16 KiB dictionary fails at once with
       ``BLOCK_TYPE`` while most of its dictionary is still arriving. The next
       raw job with another dictionary loads the rest of the first one as its
       history, copies wrong bytes and reports ``NONE``. A cancelled verify
       stream whose dictionary read had started does the same.
     - serious
     - A started dictionary stream is always taken to its last beat. The
       copier discards the rest of a failed job's dictionary before it ends
       the job, and the next load starts only after that beat. Only a verify
       stream whose first word already carries its failure skips its read.
     - ``dict_errors`` (header and source errors in raw dictionary jobs, each
       followed by a job with another dictionary); ``dict_verify`` (verify
       streams that fail after their dictionary read started, each followed
       by decompress and verify jobs with other dictionaries); ``inflate``
       unit testbench
   * - DR-17
     - A zlib compress job with a 64-byte dictionary and ``src_len`` 0. Only
       dictionary groups reach the match finder, no group with the job's last
       flag reaches the token buffer, the encoder never writes the final block
       or the trailer, and the job never completes.
     - serious
     - A dictionary job with an empty source ends with one empty data group
       that is the last of its block and of its job.
     - ``dict_compress`` (empty sources with dictionaries, raw and zlib,
       compared with the reference model and with the zlib form of an empty
       job); ``lz_match`` unit testbench
   * - DR-18
     - A decompress job's dictionary fetched at dispatch, as its source is,
       fills the dictionary buffer while a verify stream ahead of it in the
       decompressor's order waits for its own dictionary.
     - minor
     - The dictionary client reads one job's dictionary at a time, in the
       order in which the decompressor takes its jobs and verify streams.
     - ``dict_verify`` (verify jobs with dictionaries between decompress jobs
       with dictionaries, under long memory latency)
   * - DR-19
     - A dictionary read error meets a stream error found in the same job,
       and which code the record carries depends on memory timing.
     - minor
     - ``DICT_READ`` takes precedence over every stream error of its job, and
       the verify outcome table has a row for it.
     - ``dict_errors`` (dictionary beat errors on streams with header, DICTID
       and source errors); ``dict_verify`` (a failed dictionary beat in the
       inflate pass of a verify job)
   * - DR-20
     - A decompress stream uses two context buffers in turn. Job 4 loads the
       first buffer and fails before its save, so the second still holds the
       context of job 2, which passes every other check. Job 5 loads it and
       completes without error and with wrong bytes.
     - serious
     - The state block carries ``seq``, the number of jobs the stream has had,
       and a cont descriptor gives ``stream_seq``, the number it expects. A
       mismatch fails the job with ``CTX``.
     - ``stream_errors`` (a failed job followed by the next job of its stream,
       with one and with two buffers, in both directions)
   * - DR-21
     - A compress job with cont, more and verify loads and saves one buffer.
       The save overwrites the history before the inflate pass of verify reads
       it, so a good job fails with ``CTX`` and the stream cannot resume. A
       new stream that reuses a buffer an earlier job of its queue has still
       to read fails the same way.
     - serious
     - A job with both flags names two contexts that must not overlap
       (``DESC_FIELD`` otherwise), and every job with ``cont`` or ``more`` is
       dispatched only when its queue has no job in flight.
     - ``stream_verify`` (verify on cont and more jobs with full histories
       while the decompressor is busy, and a new stream right behind the last
       job of another on the same buffers)
   * - DR-22
     - A compress more job of 16,387 bytes. Its last group holds three bytes,
       and the group's five empty lanes overwrite window slots that still hold
       bytes 3 to 7 of the job. The save writes those five wrong bytes at the
       start of a 16,384-byte history with a matching Adler-32, the next job
       matches into them, and verify passes on a stream that zlib inflates to
       other bytes.
     - serious
     - When the job's last group holds *k* bytes, the saved history is at most
       16,376 + *k* bytes. The reference model follows the same rule.
     - ``stream_compress`` (more jobs whose lengths leave every *k* from 0 to
       7, with histories at the limit, inflated whole by zlib)
   * - DR-23
     - The stream ratio target was set for every file. A file that repeats at
       distances of 16 to 32 KiB comes out near twice zlib's size with a
       16 KiB window, whatever the design does.
     - serious
     - The ratio is summed over the corpus as for single jobs, and the worst
       file is reported beside it.
     - ``make test-model`` (stream ratio over the corpus)
   * - DR-24
     - The dictionary rules make a non-zero address in bytes 40 to 47 without
       ``dict`` a ``DESC_FIELD``, and keep bytes 52 to 63 reserved, so every
       cont and every more job would fail its descriptor check.
     - minor
     - One table gives what bytes 40 to 63 hold for each flag and which must be
       0.
     - ``stream_errors`` (descriptor checks over every combination of
       ``dict``, ``cont`` and ``more``)
   * - DR-25
     - A zlib decompress job with a 1 KiB dictionary, FDICT clear and ``more``
       saves the unused dictionary as history, and the next job accepts a
       distance into it that zlib rejects.
     - minor
     - The history includes a dictionary only where it is in force.
     - ``stream_errors`` (that stream followed by a cont job with a distance
       into the unused dictionary, against zlib's verdict)
   * - DR-26
     - Compress streams on four queues and 64 KiB jobs on the other four bring
       the plain jobs to about 5.6 bytes a cycle, because priming and saving
       hold the match finder.
     - minor
     - The earlier targets hold beside streams of the other direction, and the
       figures beside streams of the same direction are reported.
     - ``perf_stream`` (both figures)
   * - DR-27
     - A more job writes up to 32,832 bytes at ``ctx_out_addr``, outside its
       destination, which the memory model fails.
     - minor
     - The context is a second destination of the job, bounded by the write
       engine and known to the memory model.
     - ``stream_errors`` (a context save next to guarded memory on both sides)
   * - DR-28
     - Lane 0 of group *g* follows a link to position 8\ *g* - 16,384 at its
       second step, after group *g*'s own write has replaced that window word.
       The compare then checks group *g* against itself and returns at least 8
       bytes at distance 16,384. A walk of a job's last group meets the same
       while the next job writes its first groups. Inflate gives wrong bytes.
     - serious
     - No group after *g* + 1 is written before the walks of group *g* end,
       and no first group of a job before the walks of the job before it end.
       A deep candidate is at most 16,368 bytes back.
     - ``deep_window`` (repeats 16,360 to 16,384 bytes back at every effort,
       data of those periods, full 16 KiB dictionaries and histories);
       ``deep_wrap`` (deep jobs back to back that end with such repeats), each
       job inflated by zlib and compared with the model
   * - DR-29
     - 32 fast 64 KiB jobs beside one 64 KiB job at effort 2 share the match
       finder in dispatch order, and the fast figure falls to about 6.1 bytes
       a cycle (3.5 with a deep job in every round of the queues).
     - serious
     - Beside deep jobs the fast figures are reported and are not targets.
       Every earlier target holds for fast jobs alone and beside decompress
       jobs.
     - ``perf_deep`` (the fast figure beside one and beside four deep jobs,
       reported)
   * - DR-30
     - In a job over 64 KiB, position 70,000 inserts into a row whose way 0
       holds position 1,000. With 16-bit positions its link leads to 66,536,
       while a rule of true distances gives none.
     - serious
     - A link is (*p* - *pos*) mod 65,536 to way 0 of the row, and none when
       that is 0 or over 16,368.
     - ``deep_wrap`` (jobs of 64 KiB plus 1 byte to 200 KiB with repeats
       across the 65,536-byte boundary, among them that case, compared with
       the model)
   * - DR-31
     - A group wholly covered by an open match can skip its walks. A double-bit
       error in a word that only such a walk reads then fails the job or not,
       depending on memory timing.
     - serious
     - An uncorrectable window word met by a walk ends that walk and pulses
       the event without failing the job. Only a continuation compare that
       meets one fails it.
     - ``deep_errors`` (double-bit errors in words and links that only walks
       inside an open match read, and in a word that a continuation reads,
       each under memory latencies of 40, 150 and 400 cycles with the same
       record each time)
   * - DR-32
     - A match is open with next = *g* and its continuation finds 0 bytes. If
       lane 0 also walks in group *g*, position 8\ *g* can get a match where
       the fast rule makes a literal.
     - minor
     - In a group with a continuation read, lane 0 has no candidate and does
       not walk.
     - ``deep_compress`` (matches from every lane that end exactly at a group
       boundary, with a match for lane 0 elsewhere, compared with the model)
   * - DR-33
     - Two positions of one group share a row. A walk may go on by links or
       by way 1, and a linked candidate has no stored tag, so depth and
       candidate differ between two readings of the rule.
     - minor
     - A walk takes way 0 and then links. Way 1 is not used and only way 0's
       tag is tested.
     - ``deep_compress`` (runs, short periods and repeated words at effort 1
       in every framing and at efforts 2 to 4, compared with the model)
