Huffman tree builder
====================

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
---------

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
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``abz_huff_tree``
     - Block sequencing, histogram read, fixed size, distance code writes,
       code bank port
   * - ``abz_huff_build``
     - One alphabet: sort, merge, replay, limit and the rank-to-length lookup
       (three instances, for 286, 30 and 19 symbols)
   * - ``abz_huff_sorter``
     - Insertion sorter that takes one leaf per cycle and gives up two per cycle
   * - ``abz_huff_pass``
     - Symbol-order pass: literal/length codes, run-length symbols,
       code-length counts, dynamic size
   * - ``abz_huff_hdr``
     - Code-length codes and header words, four run-length symbols per cycle

The literal/length counts and codes are held in RAMs behind the two-port
wrapper. The sorter cells, ranks, merge records and run-length symbols are
flops, because they are read or written at several places per cycle.

Ports
-----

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
------------------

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
-----------------------------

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
---------------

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
----------------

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
------------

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

The hardware applies several repetitions per cycle where their order is forced
(a split at depth d always leads to splits at d + 1 and so on down to L − 1,
and repetitions at d = L − 1 only move leaves from L − 1 to L), with the same
result as one at a time.

Code lengths
------------

Lengths are handed out by rank from the limited counts. The highest rank gets
the shortest length: ranks n − 1 down to n − ``bl_count[1]`` get length 1, the
next ``bl_count[2]`` ranks get length 2, and so on up to L. Without the limit,
this gives every symbol exactly its leaf depth, because leaf depth never
increases with rank in a two-queue tree.

Codes with fewer than two used symbols
--------------------------------------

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
---------------

Codes are assigned as DEFLATE defines them: shorter codes first, and within one
length in ascending symbol order, starting from
``next_code[len] = (next_code[len−1] + bl_count[len−1]) << 1``. Each code is
stored bit-reversed in ``code_t``, since DEFLATE sends Huffman codes from their
most significant bit.

Header
------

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
~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~

The code-length alphabet (symbols 0 to 18) is counted over the run-length
symbols, one count per symbol sent (a 16 counts once, whatever its repeat
count). Its tree follows every rule above with L = 7. Its lengths are sent in
the DEFLATE order 16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1,
15, trimmed after the last non-zero length in that order but never below four
entries. HCLEN is the number sent minus 4.

Header bit layout
~~~~~~~~~~~~~~~~~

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
-----------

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
------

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
     - 1,063
   * - 286 + 30 symbols, random counts
     - 1,035

Waiting for a full code bank adds to these figures.
