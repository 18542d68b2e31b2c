Compression
===========

The compressed stream of a job is a function of its input bytes and its
descriptor only. Stalls from memory, backpressure, other queues or the
decompressor freeze the pipeline but never change a decision, so you can
predict every bit of the output from the rules below without reference to the
RTL. The match finder turns the input into literals and matches and cuts it
into blocks, the tree builder turns the counts of each block into its codes and
header, and the encoder chooses the block type, writes the block and wraps the
stream in its framing.

LZ77 match finder
-----------------

The match finder (``abz_lz_match``) reads the source bytes of a compress job and turns them into
literals and matches, eight byte positions a cycle. It hashes every position into one of 16 hash
banks, looks up one candidate per position in a two-way row, compares the candidate against the
input in one of eight copies of a 16 KiB window, extends the current match 16 bytes every second
cycle and chooses the tokens greedily with one step of lazy evaluation. It also decides where each
block ends, because no match may run across a block boundary.

The output is a function of the job's input bytes only. Stalls at the source or at the consumer
freeze the pipeline but change no decision. This section gives the rules that fix every token, so
that you can predict the output of any job without reference to the RTL. The rules are stated at
the granularity of groups.

Groups and positions
~~~~~~~~~~~~~~~~~~~~

A position ``p`` is a byte offset from the start of the job, counted from 0. Group ``g`` holds the
positions ``8g`` to ``8g+7``, and its lane ``i`` is position ``8g+i``. Every group is full except
the last group of the job, which holds the remaining 1 to 8 bytes. An empty job is one group with
no bytes. In the rules below ``n`` is the number of bytes in the job and ``b[p]`` is the byte at
position ``p``.

Dictionary groups
~~~~~~~~~~~~~~~~~

A job may have a preset dictionary of ``D`` bytes, 1 to 16,384. Its bytes reach the match finder
as a stream of their own, ahead of the source (see the interface specification, section Preset
dictionaries). The dictionary is aligned to its end. With ``P = (-D) mod 8`` and
``G = (D + P) / 8``, it fills the ``G`` groups just before group 0, so that dictionary byte ``k``
is at position ``k - D``. The first dictionary group starts with ``P`` pad lanes, positions
``-D-P`` to ``-D-1``, which hold no byte. The last dictionary byte is therefore in lane 7, the data
starts in lane 0 of group 0, and positions run on from the dictionary into the data with no gap.
For example a 13-byte dictionary has three pad lanes and fills groups -2 and -1, and its first
byte is at position -13.

Dictionary groups pass through the match finder at one group a cycle, ahead of the job's data.
Each is written to every window copy and is hashed, looked up and inserted by exactly the rules
below, over the one sequence of dictionary and data bytes. Pad lanes are never hashed, never claim
a bank and are never inserted. The rule that hashes ``p`` only if ``p + 4 <= n`` counts ``n`` in
data bytes, so the last three dictionary positions hash with the first data bytes, and with an
empty source they are not hashed. Positions are stored as ``p mod 65536`` like any other.

Nothing else is done with a dictionary group. It is never selected and never emitted: it gives no
token, no output group, no histogram count, no raw-ring byte, no block-cut byte and no checksum
byte, so everything behind the match finder sees the groups of a job without a dictionary. No
window word is used by a dictionary group. Matches start only at data positions, and a candidate
may lie in the dictionary within the usual distance limit. No candidate ever lies before the
dictionary's first byte, because the rows are emptied at the job's first dictionary group and pad
lanes are never inserted. A dictionary job with an empty source still ends with one empty data
group, as an empty job does.

The match finder has an Adler-32 of its own at its input, fed with dictionary bytes only. Its
result travels with the job, in job order, to the encoder, which writes it as DICTID in a zlib
header (see `Framing`_). Priming takes ``G`` cycles of the front end, which overlap the back end
of the job before it like any front-end work.

Hashing
~~~~~~~

A position ``p`` is hashed only if ``p + 4 <= n``. Positions closer to the end of the job neither
look up nor insert. For a hashed position the four bytes from ``p`` form a 32-bit word ``x``, with
``b[p]`` in the low byte, and the hash is the low 32 bits of a product:

.. code-block:: text

   x    = b[p] | b[p+1] << 8 | b[p+2] << 16 | b[p+3] << 24
   m    = (x * 0x9E3779B1) mod 2^32
   bank = m[31:28]                 4 bits, one of 16 hash banks
   row  = m[27:18]                 10 bits, one of 1,024 rows of the bank
   tag  = m[17:10] ^ b[p+3]        8 bits, stored with the position

Bank access
~~~~~~~~~~~

Each hash bank serves one row a cycle, and the eight positions of a group are hashed in the same
cycle. Within a group the row of a bank is the row of the lowest hashed position that maps to the
bank. A hashed position is *served* if its row equals the row of its bank. Several served positions
can therefore share one row, and a position that maps to a bank already claimed by a lower
position with a different row *loses*. A losing position has no candidate and inserts nothing.

Rows and insertion
~~~~~~~~~~~~~~~~~~

A row holds two ways. Each way holds a position as 16 bits (``p mod 65536``), the 8-bit tag of
that position and a valid flag. Way 0 holds the newer entry.

Every row that at least one served position of group ``g`` uses receives one insert for the group:
the highest served position that uses the row. The new way 0 is that position and its tag, and
the new way 1 is the old way 0 with its valid flag. The old way 1 is dropped. The lower positions
that share the row look it up but are not inserted.

A lookup in group ``g`` sees the rows as left by the inserts of every earlier group of the same
job, and none of the inserts of group ``g`` itself. Positions of the same group are therefore
never candidates for each other.

At the start of a job every row is empty. Rows written by an earlier job are never used. The
row-valid flags are held in flops and are cleared in the cycle in which the first group of a job
looks up its rows. For a job with a dictionary that is its first dictionary group.

Candidates
~~~~~~~~~~

A served position ``p`` with tag ``t`` takes its candidate from the first way, in the order way 0,
way 1, that passes all three tests:

* the way is valid,
* the tag of the way equals ``t``,
* the distance ``d = (p - pos) mod 65536``, where ``pos`` is the 16-bit position in the way, lies
  in 1 to 16,384.

The candidate is then position ``p - d``. If no way passes, the position has no candidate. A way
with a matching tag that fails the distance test does not stop the search, so way 1 is tried
next.

The distance is computed from 16-bit positions because a job can be longer than 64 KiB. A row
entry that is a multiple of 65,536 bytes old gives ``d = 0`` and is never a candidate. An entry
that is more than 65,536 bytes old can give a small distance that points at a different earlier
position, and that position is then the candidate, whatever bytes it holds. The maximum distance is 16,384,
the full window, so a repeat exactly 16,384 bytes back can be found and one 16,385 bytes back
cannot.

The window read port of lane 0 is also used to extend a match (see the continuation below). In a
group where that read is scheduled, lane 0 has no candidate, although it still looks up and
inserts its row.

Candidate length
~~~~~~~~~~~~~~~~

Let ``E(g)`` be the end of the bytes that group ``g`` may compare, exclusive:

* ``E(g) = 8g + 8`` (or ``n`` if smaller) if the block ends after group ``g``,
* otherwise ``E(g) = min(8g + 16, n)``.

The candidate length ``L(p)`` of a position ``p`` in group ``g`` with candidate ``c`` is the
number of leading positions ``k`` with ``b[c+k] = b[p+k]``, counted while ``p + k < E(g)``. It is
at most ``16 - i`` for lane ``i``. A position without a candidate has ``L(p) = 0``. A position
*has a match* if ``L(p) >= 3``.

A match that starts at ``p`` in group ``g`` is *full* if ``L(p) = 8g + 16 - p`` (it reaches the
end of group ``g+1``) and neither group ``g`` nor group ``g+1`` is the last group of its block. A
full match stays open and is extended. Any other match is closed at its candidate length.

Selection
~~~~~~~~~

Selection walks the positions of each group in order with a cursor, the first position that no
token covers yet. Between groups the selection keeps three items of state: the cursor, the open
match (start, distance, length so far and the group of its next continuation) and a deferred
match at the last lane of the previous group. The rule for group ``g`` is:

.. code-block:: text

   # 1. Extend the open match
   if open match M and M.next == g:
       k = leading positions q from 8g with b[q - M.dist] = b[q],
           counted while q < min(E(g), M.start + 258)
       M.len += k
       if k = 16 and M.len < 258 and group g+1 is not the last group of its block:
           M.next = g + 2
       else:
           close M at M.len;  cursor = 8g + k

   # 2. Resolve a deferred match D at position 8g - 1
   if D exists:
       if L(8g) > D.len:
           literal at 8g - 1;  take the match at 8g
       else:
           take D

   # 3. Walk the group
   while no open match and cursor < 8g + 8 and cursor < n:
       p = cursor
       if L(p) < 3:
           literal at p;  cursor = p + 1
       elif p = 8g + 7:
           defer the match at p (D = p, L(p));  stop
       elif L(p+1) > L(p):
           literal at p;  take the match at p + 1
       else:
           take the match at p

Taking a match at ``q`` with length ``L(q)`` sets the cursor to ``q + L(q)``. If the match is full
it becomes the open match with ``next = g + 2``, where ``g`` is the group of ``q``, and it covers
every position up to the end of group ``g+1``. The lazy step looks one position ahead only. When
it prefers ``p + 1``, the match at ``p + 1`` is taken without comparing it with ``p + 2``. The
lazy step at the last lane of a group uses the first lane of the next group, which is why the
match there is deferred to the next group's selection. The lengths compared by the lazy step are
the candidate lengths, which are bounded as given above.

A group that is wholly covered by the open match has no selection of its own. Matches are never
shorter than 3 bytes nor longer than 258 bytes, and their distance is never 0 and never reaches
before the first byte of the job.

Continuation
~~~~~~~~~~~~

The window read for group ``g`` is issued before the selection of group ``g-1`` is known, so the
extension read is scheduled from the state after the selection of group ``g-2``. Lane 0 of group
``g`` reads for the continuation, and has no candidate of its own, if after the selection of
group ``g-2`` either of the following holds:

* a match is open with ``next = g`` (it reaches the end of group ``g-1``),
* a match is deferred at position ``8g - 9`` and is full.

If the deferred match is then replaced by the lazy step, the continuation read of group ``g`` is
not used. One continuation covers 16 bytes, groups ``g`` and ``g+1``, so the open match advances
8 bytes a cycle.

Block cut
~~~~~~~~~

A block ends after group ``g`` if any of the following holds:

* group ``g`` is the last group of the job,
* group ``g`` is the 8,192nd group of the block (64 KiB of input),
* at least 16,373 matches of the block start before position ``8(g-2)``.

The third test looks at matches whose start lies three or more groups back, because that count is
what the hardware knows when it limits the candidate lengths of group ``g``. Groups ``g-2`` to
``g`` add at most nine more matches, so a block never holds more than 16,384 matches. A match
counts from the moment it is taken, whether or not it is still open. A new block starts with the
next group. Candidates may come from earlier blocks of the same job, but no match runs past the
end of its block.

Output
~~~~~~

Each group leaves as one ``lz_group_t`` transfer, in job order, and jobs follow each other with
no gap.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - ``tag``
     - Job tag from the job descriptor
   * - ``bytes``
     - The group's bytes, lane 0 in bits 7:0
   * - ``nbytes``
     - Bytes in the group: 8, fewer in the last group of a job, 0 for an empty job and in an
       error group
   * - ``lit_mask``
     - Bit ``i`` set if lane ``i`` holds a byte that no match covers
   * - ``starts``
     - Up to three matches that start in the group, in lane order from ``starts[0]``, each with
       its lane, length (3 to 258) and distance (1 to 16,384). Unused entries are all zero
   * - ``block_last``
     - Last group of a block
   * - ``job_last``
     - Last group of the job. It is also the last group of a block
   * - ``err``
     - ``ErrNone``, or the error that ends the job (see below)

A match may cover bytes of later groups. The covered bytes are neither literals nor starts. A
group that holds the start of an open match is sent only when that match closes, so the output
lags the input by up to about 45 groups during long matches.

Memories and latency
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Memory
     - Organisation
     - Protection
   * - Window
     - 8 copies (one per lane), each 4 banks of 512 words of 8 bytes and the 8 links of the
       group (14 bits each)
     - SECDED per word of bytes and per link
   * - Hash banks
     - 16 banks of 1,024 rows of 49 bits (two ways and the valid flag of way 1)
     - SECDED per row
   * - Row-valid flags
     - 16 x 1,024 flops
     - none
   * - Output queue
     - 40 groups in a RAM FIFO with a three-group output stage, and 32 pending
       lengths in flops
     - none
   * - History save queue
     - 3 rows of 32 bytes in flops
     - none

Group ``k`` of the window holds the bytes of one group, and its bank is ``k mod 4``, so the three
words that hold 16 bytes from any offset always lie in three different banks. Each job starts at
the window word after the last word of the previous job, and its candidate addresses are taken
relative to that word.

A group leaves about 10 cycles after its last source byte arrives, plus the time that an open
match holds it in the output queue.

Window lanes
~~~~~~~~~~~~

The window (``abz_lz_window``) contains eight instances of ``abz_lz_window_lane``, one per lane.
Each lane holds its own window copy in four banks and compares its candidate with the group and its
successor. The window forms the read address of every lane, with lane 0 taking the continuation
when one is scheduled. It also writes each group into all eight copies, sets the byte limit of
each compare and registers the results. A lane registers its read for the compare stage, and its
result and ECC flags are combinational outputs of that stage, which the window registers.

In a deep job the window starts each lane's walk at the chain start that the table gives, and the
lane runs the walk on its own copy. The read of a step returns the candidate's link with its bytes,
and the lane forms the address of the next step from it in the same cycle, so a walking lane reads
once a cycle. The lane keeps the longest candidate of its walk and gives it as its result. The
window holds the pipeline while any lane walks. Because the walking flags are registered, a deep
group stays in the compare stage for its longest walk plus one cycle, and a group in which no lane
walks passes in one cycle. A link is used, for its ECC events, when the step that read it does not
end the walk by the depth, by a compare that reaches the bound or by an uncorrectable word.

The lane takes ``WindowSize`` from the window and its position in the group as ``Lane`` (0 to 7).

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Port
     - Direction
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and asynchronous reset
   * - ``adv_i``
     - in
     - Pipeline advance. The copy is read and the read is registered only when it is asserted
   * - ``read_valid_i``
     - in
     - The lane has a candidate or a continuation to compare. In a deep job it marks a walk whose
       way 0 tag matches
   * - ``read_addr_i``
     - in
     - Window byte address of the first candidate byte, ``log2(WindowSize)`` bits
   * - ``read_row_next_i``
     - in
     - Bank row after the row of ``read_addr_i``, read by the banks below the first word's bank
   * - ``read_distance_i``
     - in
     - Candidate distance, which also marks the words to take from the pipeline
   * - ``deep_i``
     - in
     - The group read belongs to a deep job
   * - ``walk_i``
     - in
     - The read is the first step of a walk
   * - ``depth_i``
     - in
     - Chain depth ``N`` of the job
   * - ``room_i``
     - in
     - Greatest distance the walk may reach, ``min(16368, p - F)``
   * - ``write_i``
     - in
     - Write the group into the copy
   * - ``write_slot_i``
     - in
     - Window word of the group written
   * - ``write_group_i``
     - in
     - Bytes of the group written, which are also the successor of the compared group
   * - ``write_links_i``
     - in
     - Links of the group written, lane 0 in the low 14 bits
   * - ``inject_i``
     - in
     - Armed ECC injection (``ecc_inj_t``), applied in the bank that is written
   * - ``link_inject_i``
     - in
     - Armed link injection (``ecc_inj_t``), applied to the link of lane 0 in the bank that is
       written
   * - ``compare_group_i``
     - in
     - Bytes of the compared group
   * - ``compare_links_i``
     - in
     - Links of the compared group, taken when a candidate lies in it
   * - ``limit_i``
     - in
     - Bytes that the compare may cover, from the block or job end and the continuation
   * - ``result_o``
     - out
     - Candidate length, distance, window address after the compare and its next bank row
       (``lane_len_t``)
   * - ``corrected_o``, ``uncorrectable_o``
     - out
     - ECC result of a word that holds a compared byte
   * - ``walking_o``
     - out
     - The lane compares a walk step in this cycle and reads the next one
   * - ``link_corrected_o``, ``link_uncorrectable_o``
     - out
     - ECC result of a link that the walk uses
   * - ``save_sel_i``, ``save_row_i``
     - in
     - Read row ``save_row_i`` of all four banks in place of the candidate, on each advance.
       Only lane 0 is given it, and only while no group is in the compare stages
   * - ``save_data_o``, ``save_corrected_o``, ``save_uncorrectable_o``
     - out
     - The four words of the row read, and the ECC flags of each

Streams
~~~~~~~

A job of a stream needs the match finder in two ways (see the interface specification, section
Streams across jobs). A cont job brings the history of the jobs before it as its dictionary, so
it is primed by the rules of `Dictionary groups`_ and nothing in the match finder tells it apart
from a dictionary job. Its history is always in force. A job with ``stream.save`` set (every more
job) leaves its history for the next job: the match finder reads the last bytes of the job from
its window copies and sends them to the write engine on the context port.

The saved history is the last ``hist_len'`` bytes of the job's dictionary and data, with

.. code-block:: text

   hist_len' = min(16376 + k, D + n)

where ``D`` is the dictionary or history length primed, ``n`` the job's source length and ``k``
the number of bytes in the job's last group (``n mod 8``, or 8 when ``n`` is a non-zero multiple
of 8, or 0 when ``n`` is 0). The cap is below 16,384 because the window is written in whole
groups. The last group's empty lanes overwrite the oldest slot, so only its ``k`` bytes and the
2,047 slots before it still hold the stream. A 16,387-byte job, for example, has ``k = 3`` and
saves 16,379 bytes. A job with an empty source saves at most 16,376 bytes, because its empty
last group takes a slot as well.

The save starts once the job's last group has passed selection, when the job's outcome is
known. From the cycle in which that group enters the pipeline, no group of the next job is taken,
whether it is a dictionary group or a data group, and the stages behind the last group run on
empty. The next job's source beats still fill the unpacker's two slots. The save then runs in this
order:

1. The length and the window address of the history are computed (two cycles).
2. One request ``ctx_req_t {tag, ctx_addr, hist_len'}`` is sent on ``ctx_req``.
3. The copy of lane 0 is read one row at a time. A row is four words from the four banks, 32
   bytes, so one row comes back on every pipeline advance while the row queue (three rows) has
   room. The reads may start before the request is taken.
4. The rows are joined into 32-byte beats that start at the history's first byte, full except
   the last, with ``last`` on the final beat. No beat is sent before the request is taken.
5. The Adler-32 of the beats is computed at 32 bytes a cycle as they leave.
6. The length, the Adler-32 and the ECC flag of the save are queued for the job's result, and the
   next job's first group may enter.

A job that failed at the match finder (a source or dictionary read error, or an uncorrectable
window word in a compare) sends a request with length 0 and one beat with no bytes and ``last``,
so every save job gives exactly one request. Its result carries length 0 and Adler-32
0x00000001. The ECC result of a save read counts only for the words that hold saved bytes, as for
a compare. A corrected word pulses ``win_ecc_evt_o.corrected``. An uncorrectable word pulses
``win_ecc_evt_o.uncorrectable``, its bytes are still sent so that the request's length holds, and
the save's result is flagged. The job's result then carries ``ErrEccUncorr`` unless it already
has an error, and because a failed job writes no state block, the next job of the stream is
rejected with CTX by its sequence check.

A save costs about ``ceil((o + hist_len') / 32) + 14`` front-end cycles, where ``o`` (0 to 31) is
the offset of the history's first byte in its window row. A full 16,384-byte save costs 526
cycles over the same job without it, measured with four 4 KiB jobs with 16 KiB histories back to
back. Backpressure on ``ctx`` or at the match finder's output slows the reads and holds the next
job for as long. A job without ``stream.save`` takes no cycle and no token from this section, and
its output and timing are those of the rules above.

The compressor top (``abz_deflate``) completes each job's result with these stream fields:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field of ``done_o``
     - Value
   * - ``crc32``, ``adler32``
     - Running checksums of the stream, started from ``stream.crc32`` and ``stream.adler32`` for a
       cont job and from 0x00000000 and 0x00000001 otherwise
   * - ``stream.total_len``
     - ``stream.total_len`` of a cont job (0 otherwise) plus the job's source bytes
   * - ``stream.hist_len``, ``stream.hist_adler32``
     - The save's length and Adler-32, or 0 and 0x00000001 for a job that does not save
   * - ``stream.ended``, ``stream.bit_count``, ``stream.bits``
     - 0
   * - ``err``
     - ``ErrEccUncorr`` for a save that met an uncorrectable word, when the job has no other
       error

The top also compares the dictionary Adler-32 of a cont job with ``stream.hist_adler32``
(0x00000001 stands for an empty history) and passes the result to the encoder as ``ctx_bad`` in
the job's head. A cont job whose history read failed is never marked, so that its DICT_READ is
not replaced by CTX. No ``job_ready_o`` depends on a field of the job.

Deep match mode
~~~~~~~~~~~~~~~

A compress job with a non-zero ``effort`` (1 to 4) runs the match finder in deep mode. Each
position then follows a hash chain through earlier positions of its row and compares up to a
chain depth of candidates, where the fast mode compares the first passing way of its row. A job
with ``effort`` 0 runs in the fast mode by exactly the rules above. Every rule of the fast mode
that this section does not replace holds in deep mode too: groups, dictionary groups, hashing,
the row contents and inserts, candidate length, selection, continuation, block cut, output and
streams. Deep mode changes only which candidate a position takes, and through it ``L(p)``.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - ``effort``
     - Depth ``N``
     - Use
   * - 0
     - none
     - Fast mode
   * - 1
     - 4
     - Deep mode
   * - 2
     - 8
     - Deep mode
   * - 3
     - 16
     - Deep mode
   * - 4
     - 32
     - Deep mode

**Service.** In deep mode every hashed position is served. Positions of one group that map to one
bank with different rows are served over extra front-end cycles in position order, so no
position loses. The rows, their ways and tags, the row-valid flags and the inserts are those of
`Rows and insertion`_ with every hashed position served. A lookup still sees the rows as left by
the groups before, and positions of one group are never candidates for each other.

**Links.** Every hashed position ``p`` of a deep job, in a dictionary group or a data group, gets a
link ``link(p)``, a distance to the position that was newest in its row before ``p``:

* if lower positions of the same group use the row of ``p``, the highest of them, ``q``, and
  ``link(p) = p - q``;
* otherwise way 0 of the row as left by the groups before, if the row is valid in the job and its
  check passed, and ``link(p) = (p - pos) mod 65536`` with ``pos`` the 16-bit position in way 0;
* otherwise none.

A link whose value is 0 or over 16,368 is none. A position that is not hashed has no link.

**Walk.** A served data position ``p`` in group ``g`` with tag ``t`` walks its chain, unless it is
in lane 0 of a group with a continuation read (see `Continuation`_), in which case it has no
candidate, as in the fast mode. Dictionary positions do not walk. With ``F`` the position of the
first byte (``-D`` for a dictionary or history of ``D`` bytes, otherwise 0) and
``B = E(g) - p`` the lane's bound, the walk is:

.. code-block:: text

   if the row of p is not valid in the job:
       no candidate
   d = (p - pos) mod 65536            # pos, tag0 from way 0 of the row
   best = 0, best_d = none
   for step = 1 to N:
       if d = 0 or d > 16368 or p - d < F:
           stop
       c = p - d
       if step > 1 or tag0 = t:
           len = leading k with b[c+k] = b[p+k], while k < B
           if len > best:
               best = len, best_d = d
           if len = B:
               stop
       if link(c) is none:
           stop
       d = d + link(c)

The candidate of ``p`` is at distance ``best_d`` and ``L(p) = best``. The walk therefore takes
way 0 first and then follows links, way 1 is never used, and only way 0's tag is tested. A way 0
whose tag differs is not compared, but its link is followed and the step counts toward ``N``.
The longest candidate wins and, because ``d`` grows at every step, the nearest one on a tie. A
walk reaches only links written in the job or its dictionary, because it starts from a row that
is valid in the job and each link was written when its position was inserted, so the test
against ``F`` never stops a walk of a job that has no ECC error. It is part of the rule all the
same.

**Window hold.** A walk reads the window over several cycles, so the window must not change under
it. No group after ``g + 1`` is written to the window before the walks of group ``g`` end, and no
group of a job is written before the walks of the job before it end. Group ``g``'s own write
replaces the word of group ``g - 2048``, which is why a deep candidate is at most 16,368 bytes
back. The first 16 bytes of a full 16 KiB dictionary or history are out of reach of a deep job.

**Links in the window.** The link of a position is stored in every window copy, in the word of its
group beside the group's bytes, with SECDED of its own, and it is written in the same cycle as
the bytes. One read of a lane's copy returns the bytes it compares and the link of the candidate
it compares, so a chain step costs one read of one port. The link fields of a fast job are
written as none and never read.

**Rate.** Each lane walks its own position on its own window copy, and all eight lanes step
together, one step a cycle. A group that walks stays in the compare stage for its longest walk
and one cycle more (see `Window lanes`_), and its extra front-end cycles for bank conflicts hold
the pipeline as well. A group that the open match covers wholly has no selection of its own, and
its walks may be skipped where that is known in time (the match finder does not skip them).
Skipping would change the timing and the ECC events of walks only, never the output or the
record. Deep and fast jobs share the match finder in job order.

**ECC in deep mode.** A link is used when the step that read it does not end the walk by the
depth, by a compare that reaches the bound or by an uncorrectable window word. A corrected
link pulses ``hash_ecc_evt_o.corrected``. An uncorrectable link ends its walk after the step that
read it, whose length still counts, and pulses ``hash_ecc_evt_o.uncorrectable``. An uncorrectable
window word in a walk compare ends that walk without a length for that step and pulses
``win_ecc_evt_o.uncorrectable``, and the job does not fail, because whether a skipped walk reads
the word depends on memory timing. Only a continuation compare that meets an uncorrectable word
fails a deep job, as in the fast mode. No link can make a wrong match, because every candidate
passes the distance test and the byte compare. Under an ECC error the output stays correct but
may differ from the rules above. A pulse on ``link_ecc_inj_i`` arms an injection that flips one
bit (``single``) or two bits (``dual``) of the link of lane 0 of the next group written to the
window, in all eight copies.

Errors and ECC
~~~~~~~~~~~~~~

The window copies and hash banks are protected by SECDED. A check result counts only when the
word is used, because a speculative read can return a word that this job never wrote. A hash row
is used when it is valid in the current job and was not written by one of the two groups before
(those inserts are forwarded from flops and bypass the RAM). A window word is used when it holds a
byte that a candidate or continuation compare covers. A group is written to the window in the cycle
in which it reads its candidates, so the bytes of the group being compared and of the group after it
are taken from the pipeline, and no window word is checked for them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Action
   * - Dictionary beat with ``err`` set (``ErrDictRead``)
     - The job's only output group is an error group carrying ``ErrDictRead``. The job's source
       stream that follows is taken and dropped, and no later error of the job replaces the code
   * - Source beat with ``err`` set
     - The bytes of that beat are dropped. The job ends with an error group (no bytes, no tokens,
       ``err`` from the beat, ``block_last`` and ``job_last``). The groups before it hold valid
       tokens of the bytes received before the error
   * - Uncorrectable window word in a continuation compare, or in a candidate compare of a fast
       job
     - The job ends with an error group carrying ``ErrEccUncorr`` in place of the group whose
       compare used the word. The rest of the job's source is read and dropped. An open match is
       closed at the length compared before the error, so every match sent before the error
       group is real
   * - Uncorrectable hash row
     - The row is treated as empty for every position that reads it, its insert writes way 1 as
       empty, and ``hash_ecc_evt_o.uncorrectable`` pulses. The output stays correct but may differ
       from the rules above
   * - Corrected word or row
     - The data is corrected and ``win_ecc_evt_o.corrected`` or ``hash_ecc_evt_o.corrected``
       pulses
   * - Uncorrectable window word in a walk compare, or uncorrectable link, of a deep job
     - The walk ends, the event pulses and the job goes on (see `Deep match mode`_)
   * - Uncorrectable word in a history save
     - The bytes are sent as read, ``win_ecc_evt_o.uncorrectable`` pulses and the save result is
       flagged (see `Streams`_)

An event output pulses for one cycle per group that has at least one event of its kind. A pulse
on ``win_ecc_inj_i`` arms an injection that flips one bit (``single``) or two bits (``dual``) of
the next group written to the window, in all eight copies. A pulse on ``hash_ecc_inj_i`` does the
same for the next row written, in the lowest bank written in that cycle.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Port
     - Direction
     - Function
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - Compress job (``cjob_t``). Only the tag, ``effort``, ``dict.len``, ``stream.save`` and
       ``stream.ctx_addr`` are used, and the source stream gives the length. At most four save jobs
       wait between this port and their save
   * - ``src_valid_i``, ``src_ready_o``, ``src_i``
     - in
     - Bytes (``beat_t``) in job order: the dictionary stream of a job that has one, then its
       source stream, each ending with ``last``
   * - ``grp_valid_o``, ``grp_ready_i``, ``grp_o``
     - out
     - Groups (``lz_group_t``)
   * - ``dict_sum_valid_o``, ``dict_sum_used_o``, ``dict_sum_fail_o``, ``dict_sum_o``
     - out
     - One pulse per job, in job order, three cycles after the job's first data group (or its
       ``ErrDictRead`` error group) enters. ``used`` is set when the job has a dictionary, and
       ``dict_sum_o`` is then the dictionary's Adler-32. ``fail`` is set when the dictionary read
       failed
   * - ``ctx_req_valid_o``, ``ctx_req_ready_i``, ``ctx_req_o``
     - out
     - One history save request (``ctx_req_t``) per save job, in job order
   * - ``ctx_valid_o``, ``ctx_ready_i``, ``ctx_o``
     - out
     - The history bytes of each request (``beat_t``)
   * - ``save_valid_o``, ``save_ready_i``, ``save_o``
     - out
     - One save result (``save_res_t``: length, Adler-32, ECC flag) per save job, in job order,
       from a four-entry queue
   * - ``win_ecc_inj_i``, ``hash_ecc_inj_i``, ``link_ecc_inj_i``
     - in
     - ECC injection requests
   * - ``win_ecc_evt_o``, ``hash_ecc_evt_o``
     - out
     - ECC events

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Function
   * - ``CutMatches``
     - 16,373
     - Match count of the block cut. Only the unit testbench lowers it, to reach that cut with
       short jobs
   * - ``TableBanks``
     - 16
     - Hash banks
   * - ``TableRows``
     - 1,024
     - Rows of each hash bank
   * - ``WindowSize``
     - 16,384
     - Bytes of each window copy, which is also the maximum distance

The product and ``abz_top`` use the defaults, and every rule in this section is stated for them.
You lower the three geometry parameters only to lay the unit out at a reduced size. Each must be a
power of two, ``TableBanks`` and ``TableRows`` at least 2 and ``WindowSize`` at least 64, and
elaboration stops otherwise. A reduced unit keeps its eight lanes, eight window copies of four
banks and its pipeline. The hash then takes ``log2(TableBanks)`` bank bits from the top of ``m``,
``log2(TableRows)`` row bits below them and the 8 tag bits below those, so its tokens differ from
those of the full size.

The match finder takes one group a cycle when the source and the consumer keep up. The last group
of a job needs no drain beyond the pipeline, and the first group of the next job follows it
directly.

Huffman tree builder
--------------------

The tree builder (``abz_huff_tree``) turns the symbol counts of one block into
the dynamic Huffman codes of that block, the header bits that describe them and
the exact sizes of the block when coded with the fixed and with the dynamic
codes. It builds the literal/length tree and the distance tree at the same time,
then the code-length tree, and writes everything into one of the two code banks
of the encoder.

The rules below decide every code length and every header bit. Two
implementations that follow them give identical output, bit for bit, for every
histogram. Two ideas come from the paper "Efficient VLSI Huffman encoder
implementation and its application in high rate serial data encoding" (IEICE
Electronics Express, vol. 14, no. 21): nodes are ordered by a composite key of
weight, merge depth and symbol, which makes every tie deterministic, and code
lengths are found by descending from the root while the merge is replayed, with
no child pointers stored. The length limit, the rules for codes with fewer than
two symbols and everything specific to DEFLATE are added here.

Operation
~~~~~~~~~

A block is taken on ``blk_valid_i``/``blk_ready_o``. The builder then reads the
histogram bank that the token buffer handed over with the block (the builder
has no bank select of its own), one literal/length symbol and one distance
symbol per cycle, every symbol exactly once and in ascending order
(literal/length 0 to 285, distance 0 to 29). The count arrives two cycles after
``hist_rd_en_o``. ``hist_release_o`` pulses once, in the cycle in which the last
count arrives, and from the next cycle the token buffer may reuse that bank.

The counts are taken as they are delivered. The token buffer counts literals,
the length symbols 257 to 285 of matches and one end-of-block symbol (256), so
a literal/length code always has at least one used symbol. A symbol is *used*
when its count is not zero.

The builder runs these steps for each block:

1. Sort the used symbols of each alphabet as their counts arrive.
2. Build both trees with the two-queue merge.
3. Replay each merge from the root to count the leaves at each depth.
4. Limit the counts to 15 bits.
5. Walk both alphabets in symbol order, two symbols a cycle, which gives every
   length, the run-length symbols of the header, the counts of the
   code-length alphabet and the exact block sizes.
6. Build the code-length tree with the same rules and a 7-bit limit.
7. Assemble the header from the buffered run-length symbols.
8. Write the code tables and the header words to the code bank and pulse
   ``cb_done_valid_o``.

Blocks are handled one at a time and in order. A block with ``blk_i.err`` set
goes through the same steps, so the encoder receives it in order and can end the
job. Its tables follow from whatever counts were read.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``abz_huff_tree``
     - Block sequencing, histogram read, fixed size, distance code writes,
       code bank port
   * - ``abz_huff_build``
     - One alphabet: phase sequencing of the merge, replay, canonical setup
       and rank modules (three instances, for 286, 30 and 19 symbols)
   * - ``abz_huff_merge``
     - Sorter, two-queue merge, node queue and the record of each merge step
   * - ``abz_huff_sorter``
     - Insertion sorter that takes one leaf per cycle and gives up two per cycle
   * - ``abz_huff_replay``
     - Replay of the merge record, depth counts, Kraft sum and length limit
   * - ``abz_huff_canon``
     - Length thresholds and first codes, three lengths per cycle
   * - ``abz_huff_rank``
     - Sorted order, rank tables and the rank-to-length lookup
   * - ``abz_huff_pass``
     - Symbol-order pass: literal/length codes, run-length symbols,
       code-length counts, dynamic size
   * - ``abz_huff_hdr``
     - Code-length codes and header words, four run-length symbols per cycle

Two RAMs sit behind the two-port wrapper. One holds the literal/length codes.
The other holds the literal/length and distance counts, a symbol pair per row,
while the block is read and walked, and then the run-length symbols, four per
row, while the header is assembled. Each build keeps its node queue, its merge
record, its leaves in sorted order and its rank table behind the same wrapper.
The node queue is spread over four banks and read ahead of its head, so it
wraps at the end of a whole bank row, where the reads ahead wrap too.
A node or step written in the previous cycle is taken from a register, because
the RAM returns the old word. The sorter cells stay in flops, because every
insert compares the new leaf with all of them.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``blk_valid_i``, ``blk_ready_o``, ``blk_i``
     - in, out, in
     - Block from the token buffer (``blk_info_t``)
   * - ``hist_rd_en_o``
     - out
     - Histogram read strobe
   * - ``hist_rd_ll_sym_o`` [8:0], ``hist_rd_dist_sym_o`` [4:0]
     - out
     - Symbols read with ``hist_rd_en_o``
   * - ``hist_rd_ll_cnt_i``, ``hist_rd_dist_cnt_i`` [16:0]
     - in
     - Counts, two cycles after ``hist_rd_en_o``
   * - ``hist_release_o``
     - out
     - One pulse per block once its histogram bank has been read
   * - ``cb_full_i`` [1:0]
     - in
     - Full flags of the two code banks, held by the encoder
   * - ``cb_wr_valid_o``, ``cb_wr_o``
     - out
     - Code bank write (``cb_wr_t``), one per cycle
   * - ``cb_done_valid_o``, ``cb_done_o``
     - out
     - One-cycle pulse when a bank is complete (``cb_done_t``)

Strobes 0 to 29 of a block read distance symbols 0 to 29 together with
literal/length symbols 0 to 29. On strobes 30 to 285, ``hist_rd_dist_sym_o``
is 31, which names no counter. The token buffer must neither read nor clear
anything for it, and the builder ignores ``hist_rd_dist_cnt_i`` on those
strobes.

Code bank protocol
~~~~~~~~~~~~~~~~~~

Blocks use the banks in turn, bank 0 for the first block after reset, then bank
1, 0, 1 and so on. Before its first write to a bank the builder waits until
that bank's full flag is clear. Only the builder's own ``cb_done_valid_o``
pulse sets a flag, so a flag seen clear stays clear until the builder finishes
that bank. ``cb_full_i`` of the bank is then high from the next cycle until the
encoder has emitted the block. While the builder waits, it takes no new block,
so the token buffer cannot hand over another histogram bank and the front end
stalls once both histogram banks are full.

Every entry of the bank is written exactly once per block, in any order:

.. list-table::
   :header-rows: 1

   * - ``kind``
     - ``addr``
     - ``data``
   * - ``CbLitLen``
     - symbol 0 to 285
     - ``data[18:0]`` is the ``code_t`` of the symbol, upper bits zero
   * - ``CbDist``
     - symbol 0 to 29
     - ``data[18:0]`` is the ``code_t`` of the symbol, upper bits zero
   * - ``CbHeader``
     - word 0 to ``ceil(hdr_bits / 64) - 1``
     - Header bits 64 × ``addr`` onward, first bit sent in bit 0

A ``code_t`` holds the length in ``len`` (0 for an unused symbol) and the code
bit-reversed in ``code``, so that the first bit sent is in bit 0. Bits of the
last header word past ``hdr_bits`` are zero. Unused symbols have ``len`` and
``code`` zero.

``cb_done_o`` carries the bank, a copy of ``blk_i``, ``hdr_bits`` and the two
block sizes defined in `Block sizes`_.

Sorting and the composite key
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every node of a tree has a key of three fields, compared as one unsigned number
with the weight in the most significant bits:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Leaf
     - Merged node
   * - Weight
     - 17 bits
     - Symbol count
     - Sum of the weights of both children
   * - Merge depth
     - 5 bits
     - 0
     - 1 + the larger merge depth of the two children
   * - Symbol
     - 9 bits
     - Symbol number
     - 0

The weights of one block total at most 65,537. A tree of depth d needs a total
weight of at least the Fibonacci number F(d + 2), so no tree is deeper than 22
levels and neither field can overflow.

The used symbols of an alphabet are sorted in ascending key order, which is
ascending count with ties broken by the lower symbol number. The position of a
symbol in this order is its *rank*, from 0 for the smallest key to n − 1, where
n is the number of used symbols. Unused symbols take no part in the sort, the
merge or the limit.

Two-queue merge
~~~~~~~~~~~~~~~

A tree with n ≥ 2 used symbols is built in n − 1 merge steps from two queues.
The leaf queue holds the sorted leaves in rank order. The node queue starts
empty and receives every merged node at its tail. Nodes leave both queues only
from the head.

Each step takes two nodes, one after the other. Each time, the heads of the two
queues are compared by key and the smaller one is taken. If one queue is empty,
the head of the other is taken. Because a leaf has merge depth 0 and a merged
node at least 1, a leaf and a merged node of equal weight always resolve in
favour of the leaf. The two nodes taken form a new node, whose key follows from
the table above, and the new node is appended to the node queue. It can be
taken already by the next step. After n − 1 steps the last node made is the
root.

For each step k (0 to n − 2), the builder records only how many of the two
nodes taken were leaves (0, 1 or 2).

Depths by replay
~~~~~~~~~~~~~~~~

The leaf depths are found by replaying the merge backward from the root. The
root (node n − 2) has depth 0. The steps are visited from k = n − 2 down to 0.
Nodes leave both queues in the same order in which they entered, so visiting
the steps backward meets the children of every node in exactly the reverse
order of the forward merge: the leaves taken by step k are the highest-ranked
leaves not yet placed, and the merged nodes taken by step k are the most
recently made nodes not yet placed. Visiting step k therefore places its leaves
and its merged children one level below node k, and a merged node is always
visited after the step that placed it.

The replay only needs the depth of each merged node as it is visited. Those
depths never decrease along the backward walk, so the builder keeps them as a
count of nodes waiting at the current depth and at the depth below. The result
of the replay is ``bl_count[d]``, the number of leaves at depth d, for d from 1
to 22.

In a reference model you can equally build the tree with stored children and
count the depth of every leaf. The result is the same ``bl_count``.

Length limit
~~~~~~~~~~~~

The depth counts are limited to L = 15 bits for the literal/length and distance
trees and to L = 7 bits for the code-length tree, in three steps:

1. Every leaf deeper than L is moved to depth L:
   ``bl_count[L] += bl_count[d]`` and ``bl_count[d] = 0`` for every d > L.
2. The excess of the Kraft sum over one is computed in units of 2^−L:
   E = Σ ``bl_count[d]`` × 2^(L−d) over d = 1 to L, minus 2^L. E is zero when
   no leaf was moved and positive otherwise.
3. While E > 0, the deepest depth d < L with ``bl_count[d]`` > 0 is found, and
   ``bl_count[d]`` decreases by 1, ``bl_count[d+1]`` increases by 2,
   ``bl_count[L]`` decreases by 1 and E decreases by 1.

Each repetition of step 3 turns a leaf at depth d into a node with two leaves
at depth d + 1 and removes one leaf from depth L. It lowers the Kraft sum by
exactly 2^−L and keeps the number of leaves. The limit therefore ends with a
Kraft sum of exactly one. A depth d < L with a leaf always exists while E > 0,
because n is below 2^L for every alphabet here.

The hardware applies several repetitions in one move where their order is
forced (a split at depth d always leads to splits at d + 1 and so on down to
L − 1, and repetitions at d = L − 1 only move leaves from L − 1 to L), with the
same result as one at a time. Each move takes two cycles, one to find it and
one to apply it.

Code lengths
~~~~~~~~~~~~

Lengths are handed out by rank from the limited counts. The highest rank gets
the shortest length: ranks n − 1 down to n − ``bl_count[1]`` get length 1, the
next ``bl_count[2]`` ranks get length 2, and so on up to L. Without the limit,
this gives every symbol exactly its leaf depth, because leaf depth never
increases with rank in a two-queue tree.

To read a length, the rank of the symbol is looked up and registered, and is
then compared with the limited counts. The length arrives one cycle after the
symbol is presented.
The symbol-order walk, the distance code writes and the code-length codes of the
header present their symbols a cycle ahead and keep their rates.

Codes with fewer than two used symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Lengths
   * - One used symbol (literal/length or distance)
     - That symbol gets length 1. All others are 0
   * - No used distance symbol
     - Every distance length is 0, and HDIST sends one distance length (0)

A single 1-bit code has a Kraft sum of one half. Inflate accepts it for the
literal/length and distance codes, and it accepts a distance code with no
lengths at all as long as no match is sent. The only literal/length code with
one symbol is a block that holds nothing but the end-of-block symbol.

The code-length code always has at least two used symbols, so it is always
complete. The sequence holds the end-of-block length as a length symbol, and
either a zero length or a second, different length is present too, because 257
or more equal non-zero lengths cannot form a complete code. The builder asserts
this.

Canonical codes
~~~~~~~~~~~~~~~

Codes are assigned as DEFLATE defines them: shorter codes first, and within one
length in ascending symbol order, starting from
``next_code[len] = (next_code[len−1] + bl_count[len−1]) << 1``. Each code is
stored bit-reversed in ``code_t``, since DEFLATE sends Huffman codes from their
most significant bit.

Header
~~~~~~

HLIT and HDIST send the lengths up to the highest used symbol, and no fewer
than DEFLATE allows:

* the literal/length count is max(257, highest used literal/length symbol + 1),
  and HLIT is that count minus 257;
* the distance count is max(1, highest used distance symbol + 1), and HDIST is
  that count minus 1.

The literal/length lengths and the distance lengths form one sequence of
HLIT + 257 + HDIST + 1 values, run-length coded as a whole, so a run may cross
from the last literal/length value into the distance values.

Run-length coding
^^^^^^^^^^^^^^^^^

The sequence is split into maximal runs of equal values. Each run of value v
and length r is coded on its own, in sequence order:

* For v = 0: while r ≥ 11, send symbol 18 with count c = min(r, 138) and
  subtract c from r. Then if r ≥ 3, send 17 with count r, and r becomes 0.
  Then send r zero symbols (0).
* For v ≠ 0: send symbol v once and subtract 1 from r. While r ≥ 3, send
  symbol 16 with count c = min(r, 6) and subtract c from r. Then send r more
  symbols v.

A run of non-zero lengths is never continued by 16 across a run boundary,
because a new run always starts with its own value. The extra bits are
count − 3 in 2 bits for 16, count − 3 in 3 bits for 17 and count − 11 in 7 bits
for 18.

For example, a run of 12 lengths of 8 is sent as 8, 16 (6), 16 (5), and a run
of 140 zero lengths as 18 (138), 0, 0.

Code-length code
^^^^^^^^^^^^^^^^

The code-length alphabet (symbols 0 to 18) is counted over the run-length
symbols, one count per symbol sent (a 16 counts once, whatever its repeat
count). Its tree follows every rule above with L = 7. Its lengths are sent in
the DEFLATE order 16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1,
15, trimmed after the last non-zero length in that order but never below four
entries. HCLEN is the number sent minus 4.

Header bit layout
^^^^^^^^^^^^^^^^^

The header held in the bank starts at HLIT. BFINAL and the block type are added
by the encoder. Fields are sent least significant bit first, except Huffman
codes, which are sent from their most significant bit.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - HLIT
     - 5
   * - HDIST
     - 5
   * - HCLEN
     - 4
   * - Code-length lengths, in the order above
     - 3 × (HCLEN + 4)
   * - Run-length symbols, each its code-length code followed by its extra bits
     - Σ (length of its code + 2, 3, 7 or 0 extra bits)

``hdr_bits`` is the total, 14 + 3 × (HCLEN + 4) + the bits of the run-length
symbols. It is never above 2,283 bits, because no run-length symbol costs more
than 7 bits per length it covers.

Block sizes
~~~~~~~~~~~

Both sizes count the 3-bit block header (BFINAL and BTYPE), every literal,
every length with its extra bits, every distance with its extra bits, and the
end-of-block symbol. With f(s) the count of literal/length symbol s, g(d) the
count of distance symbol d, x(s) and y(d) the extra bits of length symbol s and
distance symbol d, and len and dlen the dynamic lengths:

* ``fixed_bits`` = 3 + Σ f(s) × (fixed length of s + x(s)) + Σ g(d) × (5 + y(d))
* ``dyn_bits`` = 3 + ``hdr_bits`` + Σ f(s) × (len(s) + x(s))
  + Σ g(d) × (dlen(d) + y(d))

The fixed lengths are 8 for symbols 0 to 143, 9 for 144 to 255, 7 for 256 to
279 and 8 for 280 to 285. Both sums run over the counts as read from the
histogram. Stored sizes and the choice between block types are the encoder's.

Timing
~~~~~~

The histogram read always takes 286 cycles. The bank port takes one entry per
cycle, and the 286 literal/length entries can only be written once that tree is
done, so even a block that holds only the end-of-block symbol takes about 620
cycles. The distance entries are written while the literal/length tree is still
being built. The merge, the replay and the limit grow with the number of used
symbols. Header words are written as soon as they are ready, and code entries
fill the other cycles.

The requirement for a full alphabet (286 literal/length, 30 distance and up to
19 code-length symbols) is at most 1,500 cycles from ``blk_valid_i`` to
``cb_done_valid_o``, and the design aims at 1,100. The unit testbench measures
these figures with a free code bank:

.. list-table::
   :header-rows: 1

   * - Block
     - Cycles
   * - End-of-block symbol only
     - 617
   * - 286 + 30 symbols, Fibonacci-like counts (both trees limited)
     - 1,100
   * - 286 + 30 symbols, random counts
     - 1,035

Waiting for a full code bank adds to these figures.

Block encoding and framing
--------------------------

The back end of the compressor turns the blocks cut by the match finder into the output
stream. The token buffer keeps every input byte of a block in the raw ring and every match in
the match ring, and counts the symbols. The tree builder turns the counts into a code bank. The
encoder then takes the blocks in order, chooses a block type for each, writes the block with the
codes of its bank, wraps the job's stream in its framing and packs it into 256-bit words. This
section gives the rules that fix every bit of that stream once the tokens and the code banks are
known. The match rules and the tree rules are given in their own sections.

Block type
~~~~~~~~~~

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
~~~~~~~~~~~~~

A stored block is written as sub-blocks of 65,535 bytes in input order, and the last sub-block
carries the rest (1 to 65,535 bytes). Each sub-block consists of BFINAL, BTYPE ``00``, zero bits up
to the next byte boundary, LEN as a 16-bit little-endian number, NLEN (the ones' complement of LEN)
and LEN bytes copied from the input. A 65,536-byte block therefore becomes a sub-block of 65,535
bytes followed by a sub-block of 1 byte.

BFINAL is set only in the last sub-block of the final block. Every other sub-block has BFINAL
clear, including the first sub-block of the final block.

Final block and end of stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The final block is the block that ends the job, and only it has BFINAL set, unless the job has
``more`` (see `Streams`_). After the final block the stream is filled with zero bits up to the next
byte boundary, and the framing trailer follows. A raw stream has no trailer, so it ends with these
fill bits.

Empty input
~~~~~~~~~~~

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
~~~~~~~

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
     - ``68 05`` at effort 0: CM 8, CINFO 6 (a 16 KiB window), FLEVEL 0, no preset dictionary,
       FCHECK 5. Other efforts in the table below
     - Adler-32 of the source, most significant byte first (4 bytes)
   * - zlib with a dictionary
     - ``68 24`` at effort 0: as above with FDICT set and FCHECK 4, then DICTID, the Adler-32 of
       the dictionary, most significant byte first (6 bytes in all)
     - Adler-32 of the source, most significant byte first (4 bytes)
   * - gzip
     - ``1f 8b 08 00 00 00 00 00 04 ff`` at effort 0: CM 8, FLG 0, MTIME 0, XFL 4, OS 255
     - CRC-32 of the source, then the source length modulo 2\ :sup:`32`, each least significant
       byte first (8 bytes)

The compression level fields follow the job's ``effort``, and FCHECK is recomputed:

.. list-table::
   :header-rows: 1
   :widths: 12 12 20 28 12 16

   * - ``effort``
     - FLEVEL
     - zlib header
     - zlib header with a dictionary
     - XFL
     - gzip byte 8
   * - 0
     - 0
     - ``68 05``
     - ``68 24``
     - 4
     - ``04``
   * - 1
     - 1
     - ``68 43``
     - ``68 62``
     - 0
     - ``00``
   * - 2
     - 2
     - ``68 81``
     - ``68 a0``
     - 0
     - ``00``
   * - 3
     - 3
     - ``68 de``
     - ``68 fd``
     - 0
     - ``00``
   * - 4
     - 3
     - ``68 de``
     - ``68 fd``
     - 2
     - ``02``

The gzip header carries no optional fields. A raw stream shows nothing of a dictionary, and gzip
jobs never have one. An empty zlib job with a dictionary gives ``68 24``, DICTID, then
``03 00 00 00 00 01``.

Streams
~~~~~~~

A stream is a sequence of compress jobs whose outputs, laid end to end, form one DEFLATE stream in
the framing of its jobs. You can inflate it whole, as if one job had compressed every byte of the
stream. A job with ``cont`` continues a stream, and a job with ``more`` leaves it open for the next
job. Every job is encoded by the rules above, with its history primed as a dictionary, so its
output depends only on the stream's bytes, its first dictionary and the points where the jobs
begin and end.

The encoder reads the following fields of each job before its first block. They come with the
dictionary sum, in job order.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Use
   * - ``used``, ``adler32``
     - Dictionary and its Adler-32, for the zlib header of a job without ``cont``
   * - ``effort``
     - FLEVEL of a zlib header and XFL of a gzip header (see `Framing`_)
   * - ``cont``
     - The job writes no framing header
   * - ``more``
     - The job ends with a sync flush and writes no trailer
   * - ``ctx_bad``
     - The history primed for a ``cont`` job does not match its context, and the job fails with
       ``ErrCtx``
   * - ``total_len``
     - Number of bytes the stream had before the job (64 bits), 0 for a job without ``cont``

A job with ``cont`` writes no zlib or gzip header, because the first job of the stream wrote it.
It sets no FDICT and writes no DICTID, although its history is primed exactly as a dictionary.
Its first block starts at ``p = 0``, because the job before it ended on a byte boundary.

A job with ``more`` writes its last block with BFINAL clear. If that block is stored, BFINAL is
clear in each of its sub-blocks. The last block is followed by an empty stored block, which is
zlib's sync flush:

* BFINAL 0 and BTYPE ``00`` (three zero bits) at the bit position where the last block ended,
* zero bits up to the next byte boundary,
* the bytes ``00 00 ff ff`` (LEN 0 and NLEN).

The job then ends on a byte boundary with no trailer. The block type of the last block is chosen
exactly as for a job without ``more``, including the fill bits of a stored block at ``p``. The bits
of the sync flush enter no size comparison.

A job without ``more`` ends the stream. Its final block has BFINAL set and is followed by the
trailer of the framing, which covers the whole stream. The running Adler-32 (zlib) and CRC-32
(gzip) are those of the job's result. The gzip ISIZE is (``total_len`` + ``bytes_consumed``)
mod 2\ :sup:`32`.

A job with no source bytes still writes one fixed block of 10 bits that holds only the
end-of-block code, and only BFINAL differs between the cases. Its streams are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job
     - Bytes (hexadecimal)
   * - ``more``, raw
     - ``02 00 00 00 ff ff``
   * - ``more``, zlib
     - ``68 05 02 00 00 00 ff ff``
   * - ``more``, zlib with a dictionary
     - ``68 24``, DICTID, then ``02 00 00 00 ff ff``
   * - ``more``, gzip
     - ``1f 8b 08 00 00 00 00 00 04 ff 02 00 00 00 ff ff``
   * - ``cont`` and ``more``, any framing
     - ``02 00 00 00 ff ff``
   * - ``cont``, raw
     - ``03 00``
   * - ``cont``, zlib
     - ``03 00`` and the running Adler-32, most significant byte first
   * - ``cont``, gzip
     - ``03 00``, the running CRC-32 and ISIZE, each least significant byte first

Note that zlib writes only ``00 00 00 ff ff`` for a sync flush with no new input, because it
writes no empty block ahead of the flush.

A ``cont`` job with ``ctx_bad`` set fails with ``ErrCtx`` (0x16). The encoder decides before the
job's first byte, so the stream of the job is only the error beat (``last`` set, 0 bytes, the
error code), and the result carries ``ErrCtx`` with ``bytes_produced`` 0. The encoder still takes
in every block of the job and frees its ring space and code banks. If the history read failed as
well, the job reports ``ErrDictRead`` instead.

Output words
~~~~~~~~~~~~

The compressed stream of a job leaves the compressor as ``beat_t`` words. Byte ``k`` of the stream
is placed in bits ``8*(k mod 32) + 7`` down to ``8*(k mod 32)`` of beat ``k / 32``, and inside a
byte the first bit of the bitstream is bit 0. Every beat of a job carries 32 bytes except the last,
which has ``last`` set and carries ``((N - 1) mod 32) + 1`` bytes, where ``N`` is the length of the
stream. A successful stream always holds at least 2 bytes, so its last beat is never empty. The
streams of consecutive jobs never share a beat.

Buffering and rates
~~~~~~~~~~~~~~~~~~~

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
     - 2 banks of 8 lane copies of 256 counters, four counters to a RAM word of
       64 words. A count reads its word and writes it back a cycle later, and the
       one counter written in the previous cycle is patched into a word read
       from the same row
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

The parameter ``RawRingRows`` of ``abz_tok_buf`` sets the depth of the raw ring (4,096 rows by
default, a power of two), and the match ring is given twice as many rows. Each ring uses the low
bits of the read address that the encoder sends. A smaller setting is meant only for laying out the
unit alone, because its rings cannot hold two blocks of the full size and a long block would stall.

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
~~~~~~~~~~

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
   * - ``stream.total_len``
     - ``total_len`` + ``bytes_consumed``, the length of the stream up to the end of the job

An empty job reports a CRC-32 of ``00000000`` and an Adler-32 of ``00000001``. In a stream the two
checksums start from the values of the job before, so they cover the stream up to the end of the
job.

Errors
~~~~~~

A job fails on an error in its dictionary or source stream, which the match finder passes on with
its code, on an uncorrectable ECC error in the window, the raw ring or the match ring
(``ErrEccUncorr``), or on a history that does not match its context (``ErrCtx``, see
`Streams`_). The first error of the job is the one reported, and a dictionary error is always the
first, because the dictionary comes ahead of the source and primes nothing behind the match
finder. The one exception is ``ErrCtx``, which is reported over every error but ``ErrDictRead``.
A corrected single-bit error does not fail the job.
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

