LZ77 match finder
=================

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
--------------------

A position ``p`` is a byte offset from the start of the job, counted from 0. Group ``g`` holds the
positions ``8g`` to ``8g+7``, and its lane ``i`` is position ``8g+i``. Every group is full except
the last group of the job, which holds the remaining 1 to 8 bytes. An empty job is one group with
no bytes. In the rules below ``n`` is the number of bytes in the job and ``b[p]`` is the byte at
position ``p``.

Hashing
-------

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
-----------

Each hash bank serves one row a cycle, and the eight positions of a group are hashed in the same
cycle. Within a group the row of a bank is the row of the lowest hashed position that maps to the
bank. A hashed position is *served* if its row equals the row of its bank. Several served positions
can therefore share one row, and a position that maps to a bank already claimed by a lower
position with a different row *loses*. A losing position has no candidate and inserts nothing.

Rows and insertion
------------------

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
looks up its rows.

Candidates
----------

A served position ``p`` with tag ``t`` takes its candidate from the first way, in the order way 0,
way 1, that passes all three tests:

* the way is valid,
* the tag of the way equals ``t``,
* the distance ``d = (p - pos) mod 65536``, where ``pos`` is the 16-bit position in the way, lies
  in 1 to 16,368.

The candidate is then position ``p - d``. If no way passes, the position has no candidate. A way
with a matching tag that fails the distance test does not stop the search, so way 1 is tried
next.

The distance is computed from 16-bit positions because a job can be longer than 64 KiB. A row
entry that is a multiple of 65,536 bytes old gives ``d = 0`` and is never a candidate. An entry
that is more than 65,536 bytes old can give a small distance that points at a different earlier
position, and that position is then the candidate, whatever bytes it holds. The maximum distance
is 16,368 rather than 16,384 because the window copies are written up to 16 bytes ahead of the
positions they are read for.

The window read port of lane 0 is also used to extend a match (see the continuation below). In a
group where that read is scheduled, lane 0 has no candidate, although it still looks up and
inserts its row.

Candidate length
----------------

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
---------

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
------------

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
---------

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
------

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
       its lane, length (3 to 258) and distance (1 to 16,368). Unused entries are all zero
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
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Memory
     - Organisation
     - Protection
   * - Window
     - 8 copies (one per lane), each 4 banks of 512 words of 8 bytes
     - SECDED per word
   * - Hash banks
     - 16 banks of 1,024 rows of 49 bits (two ways and the valid flag of way 1)
     - SECDED per row
   * - Row-valid flags
     - 16 x 1,024 flops
     - none
   * - Output queue
     - 40 groups and 32 pending lengths, in flops
     - none

Group ``k`` of the window holds the bytes of one group, and its bank is ``k mod 4``, so the three
words that hold 16 bytes from any offset always lie in three different banks. Each job starts at
the window word after the last word of the previous job, and its candidate addresses are taken
relative to that word.

A group leaves about 10 cycles after its last source byte arrives, plus the time that an open
match holds it in the output queue.

Errors and ECC
--------------

The window copies and hash banks are protected by SECDED. A check result counts only when the
word is used, because a speculative read can return a word that this job never wrote. A hash row
is used when it is valid in the current job and was not written by one of the two groups before
(those inserts are forwarded from flops and bypass the RAM). A window word is used when it holds a
byte that a candidate or continuation compare covers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Action
   * - Source beat with ``err`` set
     - The bytes of that beat are dropped. The job ends with an error group (no bytes, no tokens,
       ``err`` from the beat, ``block_last`` and ``job_last``). The groups before it hold valid
       tokens of the bytes received before the error
   * - Uncorrectable window word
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

An event output pulses for one cycle per group that has at least one event of its kind. A pulse
on ``win_ecc_inj_i`` arms an injection that flips one bit (``single``) or two bits (``dual``) of
the next group written to the window, in all eight copies. A pulse on ``hash_ecc_inj_i`` does the
same for the next row written, in the lowest bank written in that cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Port
     - Direction
     - Function
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - Compress job (``cjob_t``). Only the tag is used; the source stream gives the length
   * - ``src_valid_i``, ``src_ready_o``, ``src_i``
     - in
     - Source bytes (``beat_t``), one stream per job in job order
   * - ``grp_valid_o``, ``grp_ready_i``, ``grp_o``
     - out
     - Groups (``lz_group_t``)
   * - ``win_ecc_inj_i``, ``hash_ecc_inj_i``
     - in
     - ECC injection requests
   * - ``win_ecc_evt_o``, ``hash_ecc_evt_o``
     - out
     - ECC events

The parameter ``CutMatches`` (16,373) is the match count of the block cut. Only the unit
testbench lowers it, to reach that cut with short jobs.

The match finder takes one group a cycle when the source and the consumer keep up. The last group
of a job needs no drain beyond the pipeline, and the first group of the next job follows it
directly.
