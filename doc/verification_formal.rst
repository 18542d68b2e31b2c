Formal verification
===================

The formal checks prove, at small sizes, the properties that random
simulation reaches least reliably: ordering, nothing lost or duplicated,
bounded waiting, and the shape and placement of every AXI write burst. They
run in SymbiYosys on the unchanged RTL. Each property is written twice. The
formal harness of a block states it as an immediate assertion under
``FORMAL``, because the formal front end accepts only that form, and a checker
module states it again as concurrent SVA. The checkers are bound onto the
real modules in a Verilator testbench that drives random traffic, so every
property is also checked in simulation.

Running the checks
------------------

Run ``make formal``. It calls ``dv/formal/run_formal.sh``, which runs every
``.sby`` file in ``dv/formal`` and prints one line per task with its result
and run time. The run fails when a task ends in anything other than PASS,
including an error, a time-out or an undecided proof, and when a tool is
missing. Work directories are placed under ``build/formal``.

The concurrent versions run in the unit test ``formal_sva``
(``make test-formal_sva``). It binds the checkers onto two FIFOs (depth 3 and
4), a skid buffer, two arbiters (4 and 7 requesters), the write engine and the
read engine, runs 20,000 cycles with a reset in mid-traffic, and fails if any
assertion fires or too little traffic got through. The write engine runs all
three clients there, one job at a time each, and a few B responses fail.

The read engine is checked in simulation only. Its checker bounds the bursts
in flight (AR handshake to ``RLAST``) to 16, checks the AR burst shape, and
checks that each source client issues the reads of a plain buffer at rising
addresses, where a new job starts at its request handshake. The testbench
sends one request at a time per client and answers bursts in AR order, with
one R beat in 64 failing.

Method
------

A FIFO or skid buffer is checked with a tracked word. At a free choice of
the solver one pushed word is marked and its value is stored. The harness
counts the words ahead of it and asserts that the word leaves the block with
the stored value exactly when that count reaches zero. Because the marked
word can be any word, this proves that no word is lost, duplicated or
reordered. A separate counter of pushes and pops checks the count output and
the ready and valid flags.

The write engine harness tracks every AW handshake in a queue of address,
length and ID. It checks each W beat against the burst at the head of the
queue (``WLAST``, beat address) and against the destination that the job
named (strobes).

Where a proof is bounded, the depth is the number of clock cycles from reset
that the solver covers. The write engine needs about 8 cycles from a job
request to its first W beat, and a cover task shows that a partly strobed W
beat and a four-beat burst are both reached within the bound.

Environment
-----------

The harnesses constrain their inputs to legal traffic only:

* Reset is asserted in the first cycle and never again.
* Requests, extents and stream beats hold their valid and payload until they
  are taken. Stream beats carry 32 bytes except the last.
* Write engine: only the compressor output client is active, it runs one job
  at a time with a single extent, addresses lie below 1 MiB and lengths below
  4 KiB. B responses come only for bursts whose last W beat has been sent,
  with any response code.

Note that the write engine data path is outside the formal model. ``WDATA``
is left out of the formal hold check, so the solver does not have to carry the
256-bit byte rotation. The concurrent version checks ``WDATA`` as well.

Results
-------

The run times below are wall-clock times of one ``make formal`` run with four
parallel jobs on a shared, heavily loaded machine. The whole run took 150 s
(146 s of CPU time). The three write engine tasks run in parallel and are
nearly all of it, and their depths were chosen to keep the run under five
minutes. Each extra cycle of depth roughly doubles the solver time.

.. list-table::
   :header-rows: 1
   :widths: 16 44 18 10 12

   * - Block
     - Property
     - Proof
     - Result
     - Time
   * - ``abz_fifo`` (depth 3 and 4, 8-bit words)
     - Tracked word leaves intact and in order. Count equals pushes minus
       pops, never exceeds the depth, and sets ``in_ready_o`` and
       ``out_valid_o``
     - Unbounded, abc pdr
     - Proved
     - 3 s, 6 s
   * - ``abz_skid`` (8-bit words)
     - Tracked word leaves intact and in order. At most two words held, a
       slice holding fewer than two accepts, output holds while stalled
     - Unbounded, abc pdr
     - Proved
     - 0 s
   * - ``abz_rr_arb`` (4 and 7 requesters)
     - Grant is one-hot, only to a requester, present whenever a request is,
       and matches ``gnt_idx_o``. A held request is granted after at most N-1
       advances to others
     - Unbounded, abc pdr
     - Proved
     - 1 s, 3 s
   * - ``abz_dma_wr``
     - AW is aligned, INCR, 32-byte beats, at most 4 beats, inside one 128-byte
       block and so never across 4 KiB. W follows its AW, ``WLAST`` is set
       exactly on the last beat. AW and W hold while stalled
     - Bounded, abc bmc3, depth 14
     - Proved to depth 14
     - 119 s
   * - ``abz_dma_wr``
     - Every strobed byte lies inside the destination, and each beat address
       is above the previous one (no byte written twice)
     - Bounded, abc bmc3, depth 11
     - Proved to depth 11
     - 129 s
   * - ``abz_dma_wr``
     - Cover: a partly strobed W beat and a four-beat burst
     - Cover, smtbmc yices, depth 10
     - Reached
     - 134 s

Open result
-----------

A bounded run of the read engine (not part of ``make formal``, because it
takes longer than the whole budget) showed a read issued after a failed
beat. The compressor source asks for 2,048 bytes at 0x154C0. Its first burst
(two beats at 0x154C0) returns SLVERR on the first beat. Two cycles later the
source client is granted its next burst (four beats at 0x15500), which is
placed on AR after the job has ended with ``ErrSrcRead`` and after the next
job has been accepted. The interface specification says that no more reads
are issued for a job after a failed beat. The extra read stays inside the
source buffer, and its data must be dropped. Either the RTL or the
specification must be changed so that the two agree.
