Ulva-SWA top-level test plan
============================

The top-level testbench runs the whole block as software would. It writes jobs
into memory, rings doorbells over APB, waits for the interrupt and then reads
back every completion and record. Each record is compared with a reference
model that was written from the interface specification alone, without looking
at the RTL. Unit testbenches are described elsewhere.

Testbench
---------

============================= =========================================================
Part                          Role
============================= =========================================================
``uv_tb_top``                 Instantiates ``uv_swa_top`` with parameter ``Build``, the
                              AXI memory, the APB requester and the checkers, and runs
                              the test named by ``+test=``
``uv_axi_mem``                AXI4 memory with sparse storage, backdoor access, random
                              latency (reads up to 200 cycles, writes up to 40),
                              reordering between IDs, backpressure on every channel
                              and SLVERR or DECERR on address ranges, or on the k-th
                              read burst that touches a set of ranges
``uv_axi_checker``            AXI4 protocol assertions, inside the memory
``uv_apb_driver``             APB4 requester and interrupt wait with a timeout, a
                              class on the ``uv_apb_if`` interface
``uv_apb_checker``            APB4 protocol assertions at the block's port
AXI monitor (``uv_tb_top``)   Burst rules of the Ports section, outstanding limits, no
                              response without a burst outstanding (so none survives a
                              reset), quiet outputs in reset, completion entry issued
                              only with no write outstanding, a log of every burst with
                              the cycle of a read's last beat, the reads outstanding when
                              each completion entry is offered, and a handshake trace
                              between the cycles given by ``+axi_trace_from`` and
                              ``+axi_trace_to``
``uv_tb_pkg``                 Jobs, memory images, descriptor encoding, record checks
``uv_swa_model.cc``           Reference model, called through DPI-C
============================= =========================================================

The model scores every sequence and strand twice. The clamped pass follows the
recurrences of the Scores section with the clamp at 1023 inside the loop and
gives the reported score, the ``SAT`` flag and the end column (lowest column
holding the maximum, 0 when every H is 0). The exact pass has no clamp and gives
the true score, so a test can check that ``SAT`` is set exactly when the true
score reaches 1023 and that every lower score is exact. The exact pass also
returns the end cell of the traceback rules (lowest column, then lowest row).
From the results the model forms the hits (score at least ``THRESHOLD`` and
above 0) and the top-64 list (higher score, lower database index, lower end
column, forward strand first). A transcript rescoring function recomputes the
score of a run list and reports runs that leave the matrix or the band, miss the
end cell, start or end with a gap, or repeat an operation, ready for the
traceback tests.

The model scores the whole query in one pass and knows nothing of strips, so
a strip fault in the block cannot be mirrored by the model. For the strip tests
it also reads out one row of the same clamped pass: H and F of every column in
row r, and the best H over rows 1 to r with its lowest column. That is what the
spill area must hold after a strip that ends at row r.

The test ``top_model_check`` compares the model with a plain full-matrix
evaluation of the same recurrences on 300 random jobs of both builds, about a
fifth of them with saturated scores, and rescores two hand-made transcripts. It
also runs every result again in strips of a random number of rows, each strip
starting from the 10-bit H and F of the row above and merging its own best by
higher score, then lower column. The strips must give the model's score and end
column, and the last boundary must equal the model's row read-out.

Every make target runs its test under three named seeds, ``first``, ``second``
and ``third``. The stimulus comes from ``$urandom`` seeded with a hash of the
test name and the seed name (``+seed_name=``). In Verilator that call reseeds
the one generator that the memory model draws from as well, so the memory's
latencies and stalls also follow the seed name. The simulator seed is 1 in
every run and only sets the random initial state of the flops. A failing seed
does not stop the other two, and each run has its own log, for example
``build/results/top_protein_search/protein_search_second.log``. One run is
repeated with

.. code-block:: text

   build/top_protein/Vuv_tb_top +verilator+seed+1 +test=protein_search +seed_name=second

A cycle watchdog fails a run that hangs. The last line of a run is
``<test>: N passed, M failed``, where the counts are individual checks, and a
run with a failure ends in ``$fatal``.

Checks on every job
-------------------

* The completion entry has type 0x80 and the expected code, queue, tag and
  descriptor index, and its reserved bits are 0.
* With code 0, ``HITS`` equals the model's hit count and ``RECORDS`` the hits
  plus the list entries. Every hit record matches a model hit, and no hit
  appears twice. The list records carry ranks 0 to n - 1 once each, in the
  model's order. Every field (strand, ``SAT``, score, index, end column, length,
  header address, tag, rank) and every reserved bit is compared.
* With another code, ``RECORDS`` and ``HITS`` are 0.
* The AXI log shows two beats for slot 0 and for each slot from 1 to
  ``RECORDS``, and no write past ``RECORDS``.
* ``Q_DONE`` of the queue reaches exactly the number of jobs submitted,
  ``IRQ_STATUS.DONE[q]`` was set and ``SQ_HEAD`` equals the tail.
* A job that ends with a code leaves it in ``ERR_INFO`` with its queue and
  index, and the failing client for a bus error.
* A register-only completion sets ``Q_STATUS`` (code, halted, index),
  ``IRQ_STATUS.DONE[q]`` and ``HALT[q]`` and the halted bit in ``STATUS``, and
  writes nothing to its ring.
* In the strip tests every job that completes normally has ``CELLS`` equal to
  the strands times the database residues times ``QLEN``, and ``SEQS`` equal
  to the results. Its spill writes (AWID 0) and refill reads (ARID 5) fall
  inside the spill area, and a job of one strip issues neither. After a job of
  S strips, every column of every region holds H and F of row (S - 1) x P of
  the model, the rest of the last column beat is 0, and the last 16 bytes of
  the region hold the model's best over rows 1 to (S - 1) x P with its end
  column. Regions of a reverse-only job are not read, because the
  specification places them only for the forward strand and for both strands.
  A job that ends with ``SPILL_OVERFLOW`` writes nothing outside the area
  either.
* At the end of every run, the APB and AXI checkers must have seen no violation.
  APB4 allows ``PREADY`` and ``PSLVERR`` to be high outside the access phase, so
  the checker only prints a note when they are.

Transcript checks
-----------------

A transcript may be any alignment that meets the rules, so the design's runs are
never compared with the model's. Each traced pair (every hit with ``TB_SEL`` 1,
every list entry with ``TB_SEL`` 2) must have exactly one transcript header, and
no other pair may have one. In the header, ``SCORE``, ``BAND``, ``LIMIT``, the
start and end cells and ``TAG`` must equal the model's, and the reserved bits
must be 0. With ``BAND`` or ``LIMIT`` set, ``OPS`` must be 0 and no operation
record may follow. Otherwise the runs are pushed to the model, which rescores
them and must find S with no rule broken: inside the matrix and the band, from
the start cell to the end cell, starting and ending with an aligned pair, and no
two adjacent runs of one operation except a split run of 16,383.

An operation record carries no database index, so the testbench gives each one,
in slot order, to the oldest header still short of its ceil(``OPS``/15) records.
A design that interleaved the operation records of two transcripts would fail
this check even though the specification does not forbid it in so many words.
Every operation record must hold 15 runs except the last of its transcript, and
its unused run fields must be 0.

Tests
-----

Every test below runs in both builds unless the table says otherwise. The make
target is ``top_<build>_<test>``, for example ``top_nucleotide_search``.

===================== =========== ================================================================
Test                  Builds      Covers
===================== =========== ================================================================
``search``            both        Three jobs of random sequences (protein 200 to 300 of length 1
                                  to 400, nucleotide 40 to 60 of length 1 to 600) with copies of
                                  the query for high scores. Protein with random BLOSUM-like
                                  matrices and alphabets of 20, 32 and 5 residues, matrix bits
                                  7:6 random. Nucleotide forward only, reverse only and both,
                                  with run-time match, mismatch and N scores, N residues and
                                  reverse complements of the query. Junk in every reserved
                                  descriptor and segment field and in the ignored header bits,
                                  a zero-byte segment, threshold 0, gap extend equal to gap open
``corners``           both        Length-1 sequences with junk padding, a query of exactly P
                                  residues, one very long sequence among short ones, a matrix of
                                  only negative scores with threshold 0 (no hit), the best
                                  score at several columns, a best of exactly 1023 (protein) or
                                  1022 and 1024 (nucleotide), one far above, and a query of one
                                  residue
``short_run``         nucleotide  2,000 sequences of length 1 on both strands, which must finish
``long_then_short``   both        A sequence of 2,000 residues followed by 2,100 of length 1, then
                                  a job of 2,100 length-1 sequences followed by sequences of 2,000
                                  and 1,500 residues, each of which must finish. The query has P
                                  residues or fewer and the threshold lets some length-1
                                  sequences hit. Nucleotide on both strands
``invariants``        both        The same sequences in two jobs, the second in reverse order
                                  with other sequences between, must give the same records. A
                                  job of scores around 1023 checks SAT against the exact score
``errors``            both        Each descriptor check of the Errors table, including two
                                  failing checks at once (the first in table order wins), bad
                                  segment address and size, sequence length 0, a record past its
                                  segment, invalid residues in the query and the database,
                                  SLVERR and DECERR on residues, headers, segment list, query
                                  and record writes, ring overflow and a ring that is exactly
                                  full. Register-only completions for ring size 0, a misaligned
                                  ring, a ring past 2^48, SLVERR on the descriptor read and on
                                  the completion write. After each the next job of the halted
                                  queue waits while another queue runs, and runs after
                                  ``RESUME``. Two register-only completions in a row keep their
                                  own codes in ``Q_STATUS`` and ``ERR_INFO``. A packed
                                  descriptor of 2 good queries with ``QLEN`` 0 runs, and
                                  packed descriptors of 0 queries (also with ``QLEN`` 0) and 9
                                  queries and one with a misaligned query table end with
                                  ``BAD_DESCRIPTOR`` at once, each code taken from the model's
                                  packed job
``abort``             both        Abort of a running job, then another queue's job completes.
                                  Abort of pending jobs with an invalid ring among them and a
                                  doorbell after the abort. Abort of an idle queue. Aborts near
                                  the completion entry write, 34 on a fixed schedule and 40
                                  with random latency and stalls
``abort_hit_records`` both        Aborts while the hit filter hands hit and list records to
                                  the result writer, in a job of 40 sequences, most of them
                                  stretches of the query, with at least 20 hits and
                                  ``TB_SEL`` 0. The trials are planned every 2 cycles from 16
                                  to 40 cycles before the completion entry write of the
                                  undisturbed run, and 10 each spread over the rest of the
                                  list record writes and over the hit record writes of the
                                  pass (see Aborts among the records). At least 10 aborts
                                  must fall between two list record writes of the
                                  undisturbed run and 5 between two hit record writes, and a
                                  job on the aborted queue then runs normally
``queues``            both        Two jobs on each queue released together by ``CTRL.ENABLE``
                                  complete in priority and ring order. Jobs added while a queue 3
                                  job runs go by priority, and clearing the enable lets the
                                  running job finish but starts no other
``reset``             both        Reset values and access rules of every register, then a reset
                                  of block and memory while a read burst, and in a second round
                                  a write burst, is outstanding. An APB read whose setup phase is
                                  the first cycle after ``rst_ni`` rises waits for the internal
                                  reset and returns the ID. A job then runs correctly
``throughput``        both        A query of P residues against sequences of uniform length 100,
                                  400 and 1000 with read latency up to 200 cycles. ``CELLS`` and
                                  ``SEQS`` are checked; ``CELLS / BUSY`` is printed only
``long_query``        both        Queries of two and three strips with the spill area set, on one
                                  and both strands, and ``SPILL_OVERFLOW`` for a spill area that
                                  is too small
``throughput_strips`` both        The throughput target on fewer sequences, see Throughput
``throughput_both``   nucleotide  The throughput target with both strands scored, see Throughput
``strips``            both        Queries of P, P + 1, 2P, 2P + 1 and 3P + 5 residues against 16
                                  or 17 (nucleotide 8 or 9) sequences of 1 to 3,000 residues
                                  with copies of the query, every channel under random latency,
                                  reordering and
                                  backpressure, and in the nucleotide build both strands for the
                                  P + 1 and 2P + 1 queries. Nucleotide only: both strands with a
                                  P + 1 query against query copies and reverse complements, no
                                  sequence its own reverse complement. Ties across strips:
                                  strip 0 reaches the best score at a later column than strip 1
                                  (or strip 2 of a three-strip query), so the end column is the
                                  later strip's, and the other way round. Sequences of 500 to
                                  2,000 residues between runs of 10 to 40 sequences of 1 to 3
                                  residues. A spill area that the regions fill exactly, on both
                                  strands in the nucleotide build
``strips_errors``     both        A query of P with ``SPILL_SIZE`` 0 completes. ``SPILL_OVERFLOW``
                                  for an area 4 KB short, for no area, and in the nucleotide
                                  build for an area that holds one strand's regions but not both
                                  in halves. SLVERR and DECERR on the spill write and on the
                                  refill read of a column and of the best record (the last 16
                                  bytes of a region), and on every spill write under heavy AW and
                                  W backpressure, with client 8 or 5 in ``ERR_INFO``. Aborts of a
                                  three-strip job in strip 0, strip 1 and strip 2, and one while
                                  a spill burst is held up by write backpressure. After each
                                  failure a job on another queue must complete correctly, and
                                  ``Q_DONE`` must not move again
``bus_error_clients`` both        SLVERR, then DECERR, on the first burst of each client's ID
                                  in a job of its own: descriptor, profile, header, stream A
                                  and B, refill and traceback reads, spill, scratch and record
                                  writes. Each job must end with ``BUS_ERROR`` and the client in
                                  ``ERR_INFO`` (any stream client for residues). A descriptor
                                  read error completes through the registers only. The test
                                  fails when no burst took the error
``completion_codes``  both        Every completion code on every queue, one short job each:
                                  ``TB_SEL`` 3, ``QLEN`` 0, an invalid database residue, an
                                  error on the first profile read, a query of two strips with
                                  no spill area, a ring one slot short, and an abort written
                                  right after the doorbell
``address_carry``     both        The query, the residues of one sequence and the result ring
                                  each straddle a 64 MB boundary of the address space (slot 0
                                  below it, the records above). Then a query of two strips
                                  with a spill area whose first region straddles such a
                                  boundary, and with a region across 256 KB from the area's
                                  base, reached by a database of more than 256 KB of regions
                                  (protein) or by the reverse half of an area of 504 KB
                                  (nucleotide). Every record, ``CELLS``, ``SEQS`` and the
                                  spilled rows are checked against the model
===================== =========== ================================================================

The strip tests give the spill area 4 MB unless the test sizes it. A strip is
seen from the AXI log, where strip 0 begins with its first spill write and
strip s with the s-th refill of the first column of the first region. An abort
goes in 0 to a third of the job's residues in cycles after that, and the test
fails if the abort landed in another strip or within the commit window.

Throughput
----------

The throughput target is 0.92 x P cell updates per cycle (``CELLS / BUSY``) for
a 2P-residue query against 2,000 sequences of one length, at lengths 100, 400
and 1,000, with read latency random up to 200 cycles. The memory reorders
between IDs but holds no channel back in these runs. ``throughput_strips`` in
CI checks the target on 20,000 (nucleotide 36,000) database residues per
length, so fewer sequences, and the full size runs outside CI.

``throughput_both`` runs the same jobs in the nucleotide build with both strands
scored, and the figure is ``CELLS / BUSY`` over both strands. The reduced runs
take 18,000 residues per length, so the array sees as many residues as in
``throughput_strips``. One sequence in eight holds a copy of four fifths of its
length from the query, every other copy reverse complemented, and the threshold
is the copy's length. The test fails unless the model gives a hit on each
strand, and every record is checked against the model with its strand.
``SEQS`` must be twice the number of sequences.

============================================= ==============================================
Target                                        Run
============================================= ==============================================
``top_<build>_throughput_full_100``           2,000 sequences of length 100
``top_<build>_throughput_full_400``           2,000 sequences of length 400
``top_<build>_throughput_full_1000``          2,000 sequences of length 1,000
``top_nucleotide_throughput_both_full_<n>``   The same on both strands, for length n of
                                              100, 400 and 1,000
``top_<build>_limits``                        A query of 8,192 residues against five
                                              sequences, one of 65,535 residues, with the
                                              spill area sized for them (both strands in
                                              the nucleotide build)
``top_protein_usecase``                       The protein search use case of the
                                              requirements: a 300-residue query against
                                              3,000 sequences of 50 to 600 residues in one
                                              segment, threshold 300
``top_protein_usecase_traceback``             The same job with its top-64 list traced
============================================= ==============================================

Each throughput target prints one line that starts with ``throughput`` and
gives the build, the query, the sequences, ``BUSY``, ``CELLS`` and the figure as
a fraction of P. The long targets run on the ``first`` seed only, with a time
limit of 12 hours, and are not part of ``make test``.

In the use case job about one sequence in ten holds a copy of the query or of a
stretch of it, with up to 30% substitutions and a few short gaps, and one in a
hundred a copy of the whole query that saturates. Random sequences score up to
about 280 with the job's matrix, so the threshold passes a few hundred hits.
The test fails unless the model gives 100 to 1,000 hits, a full list and a
saturated score. The memory has random latency and backpressure on every
channel, as in the CI tests. The test then checks every hit record once, the
list records by rank, the completion entry, ``CELLS``, ``SEQS`` and the last
spill of every sequence against the model. A sequence below the threshold gets no record, so
its score is checked only up to the spilled row 256, through the spill's best
record. The traced run also checks the 64 transcripts against the traceback
model.

The figures below are the ``first`` seed of ``top_<build>_throughput_strips``
and of the full runs, on this design.

===================================== ====== ================= =================
Target                                Length Protein           Nucleotide
===================================== ====== ================= =================
``top_<build>_throughput_strips``     100    120.4 (0.941 x P) 478.5 (0.935 x P)
\                                     400    120.6 (0.942 x P) 481.6 (0.941 x P)
\                                     1,000  119.6 (0.934 x P) 480.9 (0.939 x P)
``top_<build>_throughput_full_100``   100    127.3 (0.994 x P) 505.7 (0.988 x P)
``top_<build>_throughput_full_400``   400    127.8 (0.998 x P) 510.4 (0.997 x P)
``top_<build>_throughput_full_1000``  1,000  127.9 (0.999 x P) 511.3 (0.999 x P)
===================================== ====== ================= =================

The nucleotide build with both strands scored gave these figures on the
``first`` seed. The full run at length 1,000 was not run on this design.

=========================================== ====== =================
Target                                      Length Nucleotide
=========================================== ====== =================
``top_nucleotide_throughput_both``          100    477.8 (0.933 x P)
\                                           400    482.3 (0.942 x P)
\                                           1,000  482.2 (0.942 x P)
``top_nucleotide_throughput_both_full_100`` 100    508.7 (0.994 x P)
``top_nucleotide_throughput_both_full_400`` 400    511.2 (0.998 x P)
=========================================== ====== =================

Both ``top_<build>_limits`` runs pass:

=========================== ====== ========== ==========
Target                      Result Checks     Run time
=========================== ====== ========== ==========
``top_protein_limits``      passed 4,381      12 minutes
``top_nucleotide_limits``   passed 1,233      15 minutes
=========================== ====== ========== ==========

On this design ``top_protein_usecase`` passed with 14,277 checks on 278 hits
(146 of them saturated) in 2,926,225 cycles, 99.8 cell updates per cycle
against the 100 that three strips of a 300-residue query allow, and took 4
minutes 32 seconds.
``top_protein_usecase_traceback`` passed with 16,172 checks in 3,736,201 cycles
and 5 minutes 6 seconds.

Traceback tests
---------------

The top-level traceback tests run in both builds. Except for
``traceback_limit``, their queries have at most P residues, so they do not
depend on strips. Each job sets the scratch registers
to exactly the need of its largest traced pair (B + C x R of the interface
specification, Scratch area, from the model), or one page more, and sizes its
ring for the hits, the list and every transcript.

======================= ===========================================================
Test                    Covers
======================= ===========================================================
``traceback_hits``      The review examples (ACGG against ATGG, AA against A), then
                        two jobs of 40 to 48 sequences with ``TB_SEL`` 1: gapped
                        and substituted copies of the query, some of them saturated,
                        stretches of it and random sequences, a few dozen hits in
                        all. Each job also holds a copy of the whole query built
                        to saturate (with its reverse complement in the nucleotide
                        build, whose query is lengthened until it can reach 1,023).
                        Nucleotide on both strands with reverse complements of
                        the query. The ``TB`` counter must be above 0 afterwards
``traceback_list``      ``TB_SEL`` 2 on a full list (more than 64 hits, 64 traced)
``traceback_errors``    SLVERR on the read-back of the result ring (read ID 6,
                        ``ERR_INFO`` client 6), SLVERR on scratch writes (write ID 1,
                        client 9), DECERR on scratch reads (client 6), and a scratch
                        area one page short (``SPILL_OVERFLOW``). After each, a traced
                        job on the same queue completes normally
``traceback_abort``     Abort once the engine has read its work list, then a traced
                        job on another queue. Both queues' ``Q_DONE`` must be exact
                        2,000 cycles after the completions
``traceback_band``      One query against sequences with deletions of 16 to 28
                        residues, with and without a later matching insertion, so
                        some alignments leave the band and one lies on its edge
``traceback_limit``     W against W at +31, a 1,100-residue query (several strips)
                        against pairs of 1,100 (``LIMIT``) and 1,056 (32,736)
``traceback_then_``     A traced job, then a search job on another queue with its
``search``              own query of P residues (protein) and its own matrix or
                        nucleotide scores, checked against the model. In the first
                        round the search waits in its queue while the traceback
                        runs, in the second it is submitted after the completion
``traceback_abort_``    Abort 200 to 2,000 cycles after the work list read, with a
``search``              search job on another queue submitted just before the abort.
                        The aborted job must end with ``ABORTED``, no valid records
                        and ``ERR_INFO`` naming it, the search must match the model,
                        and a traced job on the aborted queue then runs normally
``traceback_abort_``    Aborts while the traceback engine hands transcript records
``records``             to the result writer, in a ``TB_SEL`` 1 job of three hits,
                        so three pairs are traced. The trials are planned every 2
                        cycles from 16 to 80 cycles before the completion entry
                        write of the undisturbed run, where the last operation
                        records go out, and 10 spread over the rest of the
                        transcript record writes (see Aborts among the records).
                        The nucleotide build, whose trials take about 7,000
                        cycles, stops the close trials at 40 cycles and spreads
                        3. At least 10 aborts must fall between two transcript
                        record writes of the undisturbed run, and a traced job on
                        the aborted queue then runs normally
``traceback_bus_``      SLVERR, then DECERR, on one of the next four reads of ID 6,
``error``               injected 100 to 1,500 cycles after the work list read. The
                        job must end with ``BUS_ERROR`` and ``ERR_INFO`` client 6,
                        and a search on another queue must then match the model
``traceback_band_``     Every read at the memory's longest latency (200 cycles).
``latency``             Copies of the whole query give banded passes over several
                        strips of 32 rows, and copies with a deletion and a later
                        insertion of 20 to 28 residues leave the band
``write_order``         Traced pairs that use the scratch area while write
                        responses take up to 1,500 cycles, then a second job of
                        eight long pairs (five in the nucleotide build) with write
                        responses of 1 to 4,000 cycles, returned out of order
                        between IDs. Fails unless a write response overtook an
                        older one of another ID
``traceback_many``      ``TB_SEL`` 1 on one job of several hundred hits, the size
                        of the review's every-hit case, with a query of 48 to 64
                        residues. Short sequences are added in groups of 20 until
                        the model gives at least 320 hits. They are gapped and
                        substituted copies of the query, stretches of it and
                        random sequences, on both strands in the nucleotide
                        build. The ``HITS`` counter must equal the model's count,
                        and a small traced job on another queue then runs
``traceback_staircase`` Four pairs built on the edges of the staircase band: a
                        path through a cell of the window that lies outside the
                        old diagonal band (traced), one column past the window's
                        right edge (``BAND``), just inside its left edge (traced)
                        and one column before it (``BAND``). Each pair is checked
                        by the test's own band search and by the model first
``traceback_``          Two pairs of 128 to 160 rows with 1,000 to 1,300 deleted
``checkpoints``         residues (3 to 6 windows, 2 to 5 checkpoints), with the
                        scratch area exactly at the need and one page over. The
                        checkpoint slots must be written and read, and nothing
                        may be written outside the job's areas
``traceback_``          Abort while a checkpoint write burst is open, then while a
``checkpoint_abort``    checkpoint read is in flight, with slow responses. The job
                        ends with ``ABORTED``, no valid records and ``ERR_INFO``
                        naming it, and a traced job on another queue follows
``traceback_``          SLVERR, then DECERR, on a write or a read of a checkpoint
``checkpoint_write_``   slot (SCR + B + c x R). The job ends with ``BUS_ERROR``
``errors`` and          and ``ERR_INFO`` client 9 or 6, and a traced job on
``..._read_errors``     another queue follows
``traceback_scratch_``  A 64-row pair of two windows and one checkpoint, with the
``need``                scratch area one page short of B + R (``SPILL_OVERFLOW``,
                        nothing written outside the area or into the slot), then
                        exactly at it (traced)
``traceback_long_``     About 1,100 rows of alternating single insertions and
``transcript``          deletions, 541 to 601 runs, read latency of 1 to 200
                        cycles. The transcript must have more than 512 runs
======================= ===========================================================

Every traceback test checks each queue's ``Q_DONE`` again 2,000 cycles after its
last completion, and AA against A runs as a job of its own.

The cover points of these tests are at least one saturated traced hit, one
gapped transcript and, in the nucleotide build, one reverse-strand transcript.
``traceback_band_latency`` also needs a traced pair of more than 64 rows that
stays inside the band, and a pair that leaves it. ``traceback_abort_search`` and
``traceback_bus_error`` fail when the job completed before the abort or the
injection, or when the engine made no read that took the injected error.

A protein traceback that borrows the substitution rows of array elements 0 to
31 must leave none of them behind. The searches after a traceback therefore use
a query of P residues and a matrix drawn afresh, so a row left over from the
traceback changes scores that the model checks.
``traceback_limit`` reaches the 16-bit limit with a query longer than P. The
1000 x 1000 cycle figure is measured in the unit testbench.

DMA unit testbench
------------------

``test_dma`` (``dv/dma``) drives every client port of ``uv_dma`` from the bench
against the AXI memory model, whose read area holds a known pattern per beat
address. Each read beat is checked against the pattern of the address the
bench expects, with its error and last flags. The phases run random traffic
with reordering, latency up to 200 cycles, backpressure and injected errors, a
client that stops taking data, held write responses, a reset with bursts in
flight, full write staging and the streaming rates of the stream and refill
clients. In the random phases streams A and B ask for half of their bursts
highest address first, and the bench expects those beats from the burst's last
address down.

The two ``reverse_sequences`` phases read 200 sequences on each of streams A
and B backward, the way a reverse-strand reader does, at latency up to 200
cycles with errors and at latency up to 3 cycles without stalls. A quarter of
the sequences are one beat long and a quarter straddle a 4 KB boundary, and
the rest are 1 to 48 beats. The bench splits each sequence from its last beat
down into bursts of random size, cut at the page start, and expects its beats
in descending address order whatever the split. The phase fails unless
one-beat, straddling and multi-burst sequences all came up.
``stream_down_throughput`` checks the 1/8 beat per cycle of four-beat
descending bursts against 200 cycles of read latency, as ``stream_throughput``
does for ascending ones.

Traceback unit testbench
------------------------

``tb_traceback`` (``dv/traceback``) drives ``uv_traceback`` alone, with
``uv_dma`` and the AXI memory model behind its read client (ID 6) and write
client (ID 1). A stand-in for the result writer takes records with ready high
70 % of the time, places them in the next ring slot and writes them through
write client 2, and ``rec_idle_i`` is low while any of those writes, or the
pass's own (modelled as a random delay of up to 300 cycles after ``start_i``),
is outstanding. The work list (hit and list records of the model's results, in
random order) is written into the ring only when ``rec_idle_i`` rises, so a
read-back that does not wait for it reads poison. The matrix row appears one
cycle after ``lut_valid_o`` and junk is driven in every other cycle. The memory
has read latency up to 200 cycles, write latency up to 40 and backpressure on
every channel.

Besides the transcript checks, the testbench checks that every request is
16-byte aligned, stays in a 4 KB page and falls inside the work list, the
query, a sequence record or the scratch area, that requests and records hold
still until accepted, that scratch write beats mark their last beat, that
``idle_o`` is never high with a burst outstanding, that ``done_o`` pulses once
per run with no record waiting, and that no request is accepted more than two
cycles after ``job_stop_i``.

Each build has its own make target, ``traceback_protein`` and
``traceback_nucleotide``, which run three named seeds (alder, birch, cedar) of
the following phases:

================= ===============================================================
Phase             Covers
================= ===============================================================
ties              The review examples with any gap extend from 0 to 5, against
                  hand-worked starts and ends
small pairs       ``TB_SEL`` 1, a query of 1 to 40 residues, 12 sequences
medium pairs      ``TB_SEL`` 2, a query of up to 400 residues, six sequences of up
                  to 700
negative scores   Every score negative: no hit, an empty work list and a prompt
                  ``done_o``
band exits        Six pairs with a deletion of 16 to 120 residues and, in every
                  other one, a matching insertion later, so some alignments leave
                  the band and one lies on its edge
errors            SLVERR or DECERR on the work list, the query, a traced sequence,
                  scratch reads and scratch writes, each on a query of 96 to 256
                  residues, and a scratch area one page short
                  (``SPILL_OVERFLOW``). After each, ``job_stop_i`` and a clean idle
scratch need      A 64 x 1,114 pair of two windows and one checkpoint, with the
                  scratch area one page short of B + C x R (``SPILL_OVERFLOW``
                  before the banded pass writes anything) and exactly at it
stop              ``job_stop_i`` 200 to 3,000 cycles into a traceback, then a new run
built pairs       Gap costs 10 and 1 and fixed scores: a pair whose best path
                  leaves the band, a pair that needs a deletion inside the band,
                  a pair of 670 residues that uses the scratch area and, in the
                  nucleotide build, a hit on the reverse strand. The model must
                  find each case before the run, or the run fails
many runs         A 1000 x 1000 pair whose every best alignment has 799 runs.
                  The header's ``OPS`` and every operation record are checked
long pairs        A query and sequences of up to 2,000 residues
limit             W against W at +31 per residue, 2,000 by 2,000 (seed alder) or
                  1,100 by 1,100, which must set ``LIMIT``, next to a pair of 1,056
                  residues at 32,736
================= ===============================================================

The test sequence draws from a random stream of its own. It saves the stream
before every wait and reseeds from it afterwards, and it makes every draw of a
run before the run starts, so a change in the engine's timing, or a coverage
build that orders a cycle's draws differently, leaves the stimulus of a seed
unchanged. Each run prints a digest of its stimulus. The memory model and the
row and record stand-ins draw from xorshift generators of their own, seeded
from the seed name, so a seed also runs the same memory timing in every
build. A plain and a coverage build of the protein bench gave the same logs
for ``traceback_protein.alder``, ``.birch`` and ``.cedar``, apart from the run
times. Each run's cycle limit is three times an estimate from the
engine's cycle rules that allows the most walks the pair can need, plus 10,000
cycles per traced pair, and a run also fails when the engine is busy with no
AXI handshake for 100,000 cycles.

``traceback_wide_band`` runs one protein pair kept as a file
(``dv/tests/cases/traceback_wide_band.txt``): a query of 752 residues whose best
alignment runs corner to corner over 1,795 columns, so its band is 1,071
diagonals wide. Its 24 strips take 28,008 direction words, 14 windows with 13
checkpoints, and its transcript has more than 512 runs.

Protein jobs use random alphabets of 1 to 32 residues and either BLOSUM-like
matrices or fully random signed 6-bit ones. Nucleotide jobs use random match,
mismatch and N scores on both strands, with reverse complements of query
stretches. A phase can be left out with ``+skip_<phase>`` to reach later ones.

Traceback cycle figure
~~~~~~~~~~~~~~~~~~~~~~

``make traceback_cycles`` runs four 1000 x 1000 protein pairs in the unit
testbench: a near-diagonal copy of the query (one residue in ten substituted),
a copy with two long deletions (120 and 80 residues, on diagonals 0, +120 and
+200, all inside the band), the widest band a 1000 x 1000 pair can have (an
alignment from (501, 1) to (1000, 1000)), and a pair built so that every best
alignment has 799 runs. It runs them twice, once with every read at 200
cycles and write responses 1 to 200 cycles after the last beat
(``+read_latency=200``), and once with reads at 1 to 200 cycles and writes at
1 to 40. Neither run has stalls, and the result writer stand-in is always
ready. The figure counts from the first AR handshake on read ID 6 outside the
work list (the first read of the pair's traceback) to the B response of the
last record write on write ID 2. The target is 100,000 cycles, and a run fails
when any pair is above it.

===================== ============== ==============
Pair                  Reads at 200   Random reads
===================== ============== ==============
Near-diagonal         87,005         86,390
Two long deletions    87,673         86,927
Widest band           97,612         96,597
799 runs              87,759         87,092
===================== ============== ==============

The figures are from ``make traceback_cycles``, which prints the breakdown by
phase and runs in ``make test``. The transcripts of all four pairs are correct.

``make traceback_windows`` runs bands of many direction windows: a pair of
800 x 2,250 whose strips are narrower than a window (20 windows), one of
300 x 4,300 whose strips are wider (21 windows), and two pairs of 1,596 x 1,596
whose paths run on the band's edge across checkpoint strips. The testbench
logs the first banded run's direction words from the RAM's write port and
compares every rerun write with the first run's word for the same band cells,
and it bounds each rerun by its window, its first strip, 100 cycles per strip
switch, one read latency and the checkpoint row. ``make traceback_longest``
(outside CI) runs a pair from (1, 1) to (8,192, 65,535) against the
specification's bound of about 3 x 10^8 cycles, or a smaller pair given by
``LONGEST_ROWS`` and ``LONGEST_COLS`` against that bound scaled by its area.
On this design the full pair passed with 4,481,785 checks in 69,956,616
cycles, 294 reruns taking 17,409,372 of them against their bound of
21,861,616, in 69 minutes of simulation and 3.8 GB. The pair of 4,096 x 32,768
passed in 17,518,889 cycles against its scaled bound of 75,040,034. A planted
run longer than 16,383 is built as runs of 16,383 and the rest, as a
transcript must carry it.

Packed tests
------------

A packed job runs up to eight short queries against one database in one
array pass, and each query's hits, list and transcripts must equal those of the
same query run alone. The model runs a packed job as one search per query table
entry, each with its own threshold and list, and tags every result with its
query index. The bench builds the query table and the queries in memory, puts
junk in the descriptor's ``QLEN`` and ``THRESHOLD`` (which a packed job
ignores), and matches records by query, database index, strand, type and rank.
A packed job runs in one strip, so the tests give it a spill area of 0 bytes
and fail on any spill write or refill read. Each job that completes normally
must have ``CELLS`` equal to the strands times the database residues times the
summed query lengths, and ``SEQS`` equal to the strands times the sequences
times ``QCOUNT``. The descriptor bit, the table
fields and the record field of the query index are named constants at the top
of ``uv_tb_pkg``.

Several tests also run queries of a packed job again on their own. The bench
builds the unpacked job from the table entry (``QUERY`` = ``ADDR``, ``QLEN`` =
``LEN`` and the entry's threshold) with the same sequences in the same order,
compares the two models result by result and list entry by list entry, runs
the unpacked job on the block, and then compares the hit and list records of
that query in the packed ring with those of the unpacked ring. Only ``QUERY``
and the sequence address may differ, and each job's own ring check has
already compared the address with its layout.

G is the group size P/8 (16 protein, 64 nucleotide).

============================ =========== ========================================================
Test                         Builds      Covers
============================ =========== ========================================================
``packed_full``              both        Two jobs of eight queries of exactly G residues, each
                                         with its own threshold, against copies of every query
                                         whole and in part, each query followed by the next one
                                         in table order, and random sequences. Junk in the
                                         reserved bits of the descriptor and of the table entries
                                         in the first job, and every query of it run alone. The
                                         second job's table starts 1 to 7 entries before a 4 KB
                                         page
``packed_lengths``           both        Queries of 1, G - 1, G, G + 1 and 2G residues and one
                                         more to fill the eighth group, in that order and
                                         shuffled. Every query of the shuffled job run alone
``packed_single``            both        One query of P residues, which takes all eight groups,
                                         then the same query run alone
``packed_group_end``         both        Every residue scores d against itself, so each query's
                                         best cell is in its last row. Copies are followed by
                                         residue 0, by the query again and by the next query.
                                         The first job (d = 8 protein, 3 nucleotide) has queries
                                         of G, 2G, G - 1 and G + 1 residues below 1023. In the
                                         saturated jobs a query of G residues at d = 16 and one
                                         of 2G at d = 8 (nucleotide), or of 3G whose rows score
                                         22 or 21 and total 1,022 over all rows but the last
                                         (protein), first reach 1023 in their last row. Every
                                         query whose length is a multiple of G runs alone
``packed_short_run``         both        500 (nucleotide, both strands) or 600 length-1
                                         sequences with junk padding, packed with eight queries
                                         of G, unpacked, and packed with five queries of 1 to G,
                                         with AW and W ready low 60% of the time and B held back
                                         50%. Every pair scores at least 1 and every threshold is
                                         1, so each result is a hit record that the ring check
                                         sees exactly once. The progress watchdog (100,000
                                         cycles with no AXI handshake) guards every job
``packed_ties``              both        Each query copied twice into one sequence, one sequence
                                         repeated five times, and two identical queries. Then a
                                         job with 85 identical copies of query 0 (and of its twin,
                                         query 3) and of query 2, so that each of these lists
                                         keeps 64 of more than 64 tied results, and query 0 run
                                         alone
``packed_strands``           nucleotide  Both strands and the reverse strand alone, with reverse
                                         complements of every query
``packed_traceback_hits``    both        ``TB_SEL`` 1 on gapped copies of every query, two jobs
``packed_traceback_list``    both        ``TB_SEL`` 2 with a full list in at least one query
``packed_traceback_errors``  both        SLVERR on the whole table (``TB_SEL`` 1) and DECERR on
                                         one entry (``TB_SEL`` 2), set once the pass reads
                                         residues, after the profile loader has read the table,
                                         so that only the engine's read fails (``BUS_ERROR``,
                                         client 6). Then a scratch area one page short of a pair
                                         whose sequence has 700 residues before its copy
                                         (``SPILL_OVERFLOW``), and a good traced packed job
``packed_mixed``             both        A packed job, a three-strip unpacked job with its spill
                                         checks, a traced unpacked job, and a packed job again
``packed_errors``            both        A good packed job first, then ``QLEN`` 0 and 8193
                                         ignored, ``QCOUNT`` 0, 9 and 15 and a table 8 bytes off
                                         (``BAD_DESCRIPTOR``), an entry ``ADDR`` 8 bytes off
                                         (``BAD_DESCRIPTOR``) and its order against a length of
                                         0 in an earlier or a later entry, a length of 0, nine
                                         groups and a query of P + 1 (``BAD_LENGTH``), an
                                         invalid residue in query 5 and in the last residue of
                                         query 7 (``INVALID_RESIDUE``), a ring that holds each
                                         query's records but not all of them
                                         (``RING_OVERFLOW``), then a packed and an unpacked job
``packed_abort``             both        Abort once the pass reads residues, a packed job on
                                         another queue, and a packed job on the aborted queue
``packed_bus_error``         both        SLVERR on the whole table read, DECERR on entry 5
                                         alone, SLVERR and DECERR on the residues of queries 0
                                         and 6, and DECERR on one entry below the last, set at
                                         the loader's first residue read, so that only a later
                                         read of that entry fails. Each must give
                                         ``BUS_ERROR`` with the profile client in
                                         ``ERR_INFO``, as a query read does
``packed_reset``             both        Four resets of block and memory, two once the pass
                                         reads residues, one with a table read outstanding and
                                         one with a residue read outstanding. After each, a read
                                         of ``ID`` or a write of ``SCR_HI`` in turn whose setup
                                         phase is the first cycle after ``rst_ni`` rises. Each
                                         must take exactly two wait states, then the reset
                                         values and a packed job
``packed_load_bus_error``    both        SLVERR or DECERR on the k-th read burst that touches
                                         the query table, for every k, then on the k-th that
                                         touches any query's residues. The reads are counted by
                                         address in a clean run of the same job (four to eight
                                         queries of one or two groups, the table across a 4 KB
                                         page on some seeds). Each faulted run must give
                                         ``BUS_ERROR`` with the profile client, or complete
                                         normally if the job made fewer reads there. After each,
                                         the packed job runs clean and an unpacked job follows
``packed_load_abort``        both        Six aborts of packed jobs of 40 sequences while their
                                         table or residue reads are outstanding, after a number
                                         of load cycles drawn below those of a clean job of the
                                         same query lengths. The read latency maximum is drawn
                                         from 20 to 200 cycles per round, and the next clean
                                         packed job runs on the aborted queue
``packed_throughput``        both        The reduced throughput run (see Packed throughput)
============================ =========== ========================================================

Each test expects the completion code that the model gives for its table and
queries, and fails if that is not the code the test means to provoke.
The load tests count reads by address rather than by ID or order, because the
loader may read the table and the residues more than once and in an order the
specification leaves open. In every clean job of these tests each table entry
must have come back from a read before the first residue read is issued
(Interface specification, Packed jobs). After each bus error and abort, the
completion entry must be offered with no read outstanding, the job must write
nothing outside its ring, and ``STATUS`` must show the block idle (Interface
specification, Errors). The
model has no bus, ring or scratch, so for ``BUS_ERROR``, ``RING_OVERFLOW`` and
``SPILL_OVERFLOW`` the test checks the model's figures that make the case
(records per query against the ring, scratch need above one page).

The tests fail when their stimulus misses its purpose:

* ``packed_full`` and ``packed_lengths``: every query has a hit, and the
  second ``packed_full`` job has profile reads on both pages of its table.
* ``packed_group_end``: every query has a hit whose end cell (exact pass) is in
  its last row, and each query of the saturating length a saturated one there.
* ``packed_short_run``: every result of each job is a hit, and the progress
  watchdog is on.
* ``packed_ties``: a hit whose best score is at more than one column, hits for
  the pair of identical queries, and more tied results than 64 in each of
  queries 0, 2 and 3 of the second job.
* ``packed_strands``: reverse-strand hits in every query.
* ``packed_bus_error``: a read of the faulted entry after its fault was set.
* ``packed_traceback_hits``: hits in every query and a gapped transcript.
* ``packed_traceback_list``: a query with a full list.
* ``packed_traceback_errors``: a profile read of the table before the fault is
  set, a list in the faulted query, and a scratch need above one page.
* ``packed_abort``, ``packed_reset`` and ``packed_traceback_errors``: a residue
  read of the pass before the abort, the reset or the fault.
* ``packed_reset``: a table read, then a residue read, outstanding at the
  resets in the load.
* ``packed_load_bus_error``: at least one table read and one residue read in
  the clean run, and at least one faulted run of each part that took its error.
* ``packed_load_abort``: at least one abort with a load read outstanding, and
  every abort at least 16 cycles before the completion entry.

Packed cover points
~~~~~~~~~~~~~~~~~~~

The top testbench sees the block from its ports, so it cannot count the events
inside the packed datapath. Each is reached by the construction of the test
named in the table, and a few are also counted by the coverage report (see
below).

=============================================== ==============================================
Event                                           Reached by
=============================================== ==============================================
Exit tap of every group pushes results          ``packed_full`` (a query ends in every group)
Tap of a query that ends inside its last group  ``packed_lengths``, ``packed_group_end``
Entry gate of every group 1 to 7                ``packed_full``, ``packed_short_run``
Tap at a query's last row with that row active  ``packed_group_end`` (G and 2G, and 3G in
                                                the protein build)
Side store entry retires before the sequence's  ``packed_short_run`` (five queries),
last column leaves the array                    ``packed_ties``, ``packed_mixed``
Full side store gives idle slots                ``packed_short_run``
Tap FIFO full, advance held by tap room         ``packed_short_run``, ``packed_throughput``
                                                at threshold 1
Every per-query heap full                       ``packed_short_run``, ``packed_throughput`` at
                                                threshold 1
Full heap with ties at its last entry           ``packed_ties``
Drain of eight lists                            ``packed_full``, ``packed_short_run``
Table read burst cut at a 4 KB page             ``packed_full`` (second job)
``BAD_DESCRIPTOR`` (``QCOUNT``, table, entry)   ``packed_errors``
``BAD_LENGTH`` (``LEN`` 0, groups, P + 1)       ``packed_errors``
``INVALID_RESIDUE`` in a query                  ``packed_errors``
``RING_OVERFLOW`` over all queries              ``packed_errors``
``BUS_ERROR`` client 1 (table, residues)        ``packed_bus_error``
``BUS_ERROR`` on every table and residue read   ``packed_load_bus_error``
``BUS_ERROR`` client 6 (engine's table read)    ``packed_traceback_errors``
``SPILL_OVERFLOW`` of a packed pair             ``packed_traceback_errors``
``ABORTED`` in the pass                         ``packed_abort``
``ABORTED`` with a load read outstanding        ``packed_load_abort``
Reset in the pass and in the load               ``packed_reset``
=============================================== ==============================================

The coverage report counts four of these, three of them only in part, from the
cover properties of the RTL and its branch arms. Verilator gives the exit taps
of groups 0 to 6 one shared point per property (``g_tap[*]``) and the tap of
group 7 a point of its own, because only the last tap is built without the
merge of its last row. So no event of a single group below 7 can be read from
the data.

=============================================== ==============================================
Event                                           Counted by
=============================================== ==============================================
Exit tap of every group pushes results          ``PushOnFirst`` and ``PushOnIdle`` of
                                                ``uv_array_tap``, group 7 alone and groups 0
                                                to 6 together
Tap FIFO full, advance held by tap room         ``FifoFull`` of ``uv_array_tap`` (the tap's
                                                room is low while its FIFO is full)
Every per-query heap full                       ``FullDrain`` of ``uv_hit_filter`` counts the
                                                drain of a full list and ``LaterQueryHit`` a
                                                hit of a query other than 0, over all queries
``BUS_ERROR`` client 6 (engine's table read)    The ``entry_failed`` arm of ``uv_traceback``
                                                that goes to ``StError``, taken only when the
                                                read of the pair's table entry fails
=============================================== ==============================================

The others stay uncounted. The page cut of a profile read, the completion codes
and the stops are shared with unpacked jobs, so their branch arms and the
``cg_completion`` bins do not tell a packed job apart.

Packed throughput
~~~~~~~~~~~~~~~~~

``packed_throughput`` runs eight queries of exactly G residues against
sequences of one length (100, 400 and 1,000), each length once with a typical
threshold (about a third to a half of a full copy's score) and once with
threshold 1, where nearly every result is a hit. Every 16th sequence holds a
copy of one query, so the typical threshold gives hits too. Read and write
latency are random up to 200 cycles with no stalls. The figure is ``CELLS /
BUSY`` over the summed query lengths, over the whole job with the list drain,
and must be at least 0.92. ``CELLS``, ``SEQS`` and ``HITS`` must also match the
model. Each run prints a line that starts with ``throughput packed``. In ``make
top_known_fail`` the test uses 20,000 (nucleotide 36,000) residues per length.

The full runs, outside CI, use 2,000 sequences and run both thresholds in one
simulation:

===================================================== ======================================
Target                                                Runs
===================================================== ======================================
``top_<build>_packed_throughput_full_<len>``          One strand, ``<len>`` 100, 400 or 1000
``top_nucleotide_packed_throughput_both_full_<len>``  Both strands, with reverse complements
                                                      in every other copy
===================================================== ======================================

The README gives their figures under Measured results.

Result writer unit testbench
----------------------------

``dv/result_writer/tb_result_writer.sv`` drives ``uv_result_writer`` behind
the real DMA and the AXI memory, in the role of the hit filter, the traceback
engine and the command processor. It logs when each record is offered and
taken, every flush and every AW, and after each job a reference of its own
predicts the bursts from that log. Plain records bound for consecutive slots
share a burst unless eight records, a 4 KB page end, the ring end, a quiet gap
of 16 cycles or more, a flush, a reservation or a header fill lies between
them, and a header fill is a burst of one record. The AWs must match that list
exactly, in order, followed by the completion entry, which must be issued with
no ring write outstanding. The bench also checks every slot's contents, the
completion entry's fields, and that no burst crosses a 4 KB page.

=============== ================================================================
Phase           Covers
=============== ================================================================
full bursts     20 records back to back split as 8, 8 and 4, with write latency
                of 20 to 200 cycles
page cut        A ring whose slot 5 starts a page, so 12 records split as 4 and 8
ring end        A ring of 7 slots, whose run of 6 records goes out at once, and a
                ring of 4 slots, whose fourth record overflows
                (``RING_OVERFLOW`` and a completion with no records)
page ring end   A ring of 9 slots starting 3 slots before a page, whose 8 records
                go out as 2 at the page end and 6 from the page to the ring's
                last slot, and a ring of 6 slots whose last slot ends at a page,
                whose 5 records go out as one burst (jobs ``page_ring_end`` and
                ``ring_end_at_page``)
idle flush      Gaps of 15 cycles keep a run open, gaps of 16 close it, and a
                lone record goes out within 26 cycles
pass end        A flush issues the open run within 8 cycles, and records after
                it form a new run
reserved slots  A reservation ends the run before it, operation records run
                behind it, and each header fills its slot as a burst of its own
write error     SLVERR on one slot of a run: one ``BUS_ERROR`` report, job stop
                and a completion with no records
job stop        A stop with a run open issues the run, then ``ABORTED``
random          40 jobs with ring bases just below a page end, rings of 8 to 90
                slots, random gaps, flushes and transcripts, and random write
                latency and stalls
=============== ================================================================

``make test_result_writer`` runs two named seeds (heron, plover), and ``make
test`` includes it.

Hit filter unit testbench
-------------------------

``dv/hit_filter/tb_hit_filter.sv`` drives ``uv_hit_filter`` in the role of the
boundary manager, the profile loader and the command processor, and takes its
records with random ``rec_ready`` backpressure. Each job gets random per-query
thresholds (0 and 1023 among them), handed over in random order and often back
to back, and results of every query for one or both strands of each sequence.
Scores lie in a narrow range, a reverse strand often repeats its forward score
and end column, and the order is shuffled within windows of 13 results, so ties
on score, on end column and on strand all reach the heaps. An unpacked job
also gets stray threshold pulses, which it must ignore in favour of the
descriptor's threshold.

The bench's reference takes the results in the order the filter accepted them.
It expects a hit record for every hit in that order, and then for each query in
index order that query's hits sorted by the list order of the interface
specification (Hits and the top-64 list), cut to 64 and written worst first
with their ranks. Every record is compared whole with the one the filter wrote.
``list_done`` must come once, after the last record, the hit event must pulse
once per hit, and the filter must be idle after the list.

=============== ================================================================
Phase           Covers
=============== ================================================================
unpacked        One query, 300 sequences, threshold from the descriptor
packed full     Eight queries of 150 sequences, about 135 hits each, so most
                heaps fill and replace their roots, with 60% ``rec_ready``
packed one      A packed job of one query
packed sparse   Five queries with thresholds up to 200 and scores up to 30, so
                most lists are empty or hold only saturated hits
stopped         A job stopped partway, then a job that must find empty heaps
random          40 jobs, three quarters packed with 1 to 8 queries, of up to
                260 sequences, with random gaps, backpressure and occasional
                stopped jobs ahead of them
=============== ================================================================

``make test_hit_filter`` runs two named seeds (dulse, wrack), and ``make test``
includes it.

Cover points
------------

The tests count the model's results over their jobs and fail when the stimulus
missed its purpose:

* ``search``: at least one hit, a full top-64 list with more hits than 64, a
  saturated score, and in the nucleotide build a reverse-strand hit.
* ``corners``: a best score held by more than one column, a saturated score, a
  true score above 1400, and a true score of exactly 1023 (protein) or 1022
  (nucleotide).
* ``invariants``: both saturated and unsaturated hits around 1023.
* ``abort``: on the fixed schedule, every planned distance of the sweep, and a
  run that keeps the schedule of the undisturbed run whenever its results are
  kept.
* ``reset``: a read burst and a write burst outstanding when reset is asserted.
* ``strips``: a tie across strips in each direction, and in the nucleotide
  build a sequence whose two strands score differently.
* ``strips_errors``: every abort in the strip it was planned for.

The abort sweep measures, for every trial, the distance in cycles from the
cycle in which the abort's APB write completes to the first cycle of
``AWVALID`` of the job's completion entry write. A distance of 16 or more must
give ``ABORTED``, and a distance of 0 or less must leave the code and records as
the model predicts. In between either outcome is accepted. In every trial the
completion entry must match the outcome (``ABORTED`` with no records, or every
record checked), be written exactly once, and raise ``Q_DONE`` by exactly one.

The first round uses one job with fixed read and write latencies, no stalls and
no reordering, so every run follows the schedule of an undisturbed run of the
same job. The undisturbed run gives the cycle of the completion write after the
doorbell, and each trial then plans its abort 48, 40, 32 and 24 down to -6
cycles before that cycle. An abort that the block ignores keeps the undisturbed
schedule, so its distance is the planned one and the first check catches it. An
abort that is honoured ends the job early, and the measured distance is then
shorter than planned. The second round runs fresh jobs with random latency and
stalls and writes the abort 0 to 39 cycles after the last record write has been
issued. The test prints how many trials of each round fell in each range.

Aborts among the records
~~~~~~~~~~~~~~~~~~~~~~~~

``abort_hit_records`` and ``traceback_abort_records`` abort a job while its
records wait at the result writer. Reads and writes take 3 cycles, and
``AWREADY`` is low in 10 percent of cycles, ``WREADY`` in 30 percent and B in
30 percent of the cycles where a response is due, so records queue up behind
the writes. The memory draws its timing from a generator of its
own, which we reseed before every doorbell, so a rerun of the same job follows
the undisturbed run cycle for cycle until the abort. The first run after the
set-up has a schedule of its own, so the job runs undisturbed twice, both runs
checked against the model, and the second gives the cycle of every record write
and of the completion entry write. Each trial reruns the job with the abort
planned a given number of cycles before that completion write.

Every trial must keep the undisturbed run's writes up to the cycle before the
abort takes effect, so its planned distance holds, and a planned or measured
distance of 16 or more must give ``ABORTED``. The job must complete exactly
once, with no valid records and ``ERR_INFO`` naming it, and must write nothing
outside its ring and the scratch area and no slot twice. Every eighth trial
rings a short job on another queue right after the abort, which must then
complete as the model predicts. The test prints how many trials it ran, how
many were aborted and how many fell between two record writes of each kind.

Formal proofs
-------------

``make formal`` proves the common FIFOs, the arbiter, the clock gate, the DMA's
outstanding limits, the command processor's queue selection and abort capture,
and the 32-bit performance counters with SymbiYosys. Yosys reads the RTL through
``read_slang`` with ``SYNTHESIS`` defined, because sby takes only immediate
assertions and the RTL's concurrent ones stay with Verilator. Each proof is a
harness in ``formal/`` that instantiates the unit by its ports, drives every
input freely under the assumptions listed below, and states the properties as
immediate assertions on a model kept at the ports. Each target
(``formal_fifo``, ``formal_dma`` and so on) runs every task of its ``.sby``
file and records one result per task in ``build/results/formal_<name>``. A task
passes only when sby reports ``PASS``. A counterexample or an unreached cover
prints ``FAIL``, and an error, an undecided proof or a time-out
(``FORMAL_TIMEOUT``, 3,600 s) prints ``undecided``. Both fail the target.

The DMA, the command processor and the register block load registers through
``uv_clock_gate``, whose behavioural model is a latch and an AND gate. We run
their proofs, and the clock gate's own, in sby's multiclock mode, where Yosys
turns every latch and flop into logic on the solver step, so a gated flop
changes only on a rising edge of its gated clock, exactly as in silicon. The
harnesses instantiate ``uv_formal_clock``, which assumes that the clock
toggles on every solver step, so one clock cycle is two steps. It is a Verilog
file read with ``read_verilog -formal``, because ``read_slang`` has no global
clock, and ``read_slang`` sees an empty declaration of it as a black box. A
simpler model that passes the clock through would let every gated flop load on
every cycle, which is not the design. ``formal_clock_gate`` proves that a flop
behind the gate always equals a flop with the same enable, and the same proof
fails with the enable tied high.

Every proof but the packed collector's round-robin check (``formal_collect``,
bounded at 16 steps) is unbounded, either by ABC's PDR or by k-induction in
smtbmc. PDR needs nothing but the properties. Where PDR did not finish in an
hour on the loaded machine, we prove the same properties by k-induction and add
lemmas that tie the port model to the unit's own counters. Those lemmas name
internal signals and are marked as such in the harness. Induction depths below
are in solver steps, so 8-induction in a multiclock proof spans four clock
cycles. The DMA and command processor proofs also run a bounded check (40 and
60 steps), so a broken design gives a trace rather than an undecided induction,
and the counter proof's induction depth of 20 steps does the same for a counter
that stops counting. Every proof has cover points, and an unreached one fails.

====================== ============================================================== ==============
Target                 Properties                                                     Method
====================== ============================================================== ==============
``formal_clock_gate``  ``uv_clock_gate``: a flop on the gated clock always holds      4-induction
                       the value of a flop on the free clock loaded when the enable
                       or the test enable is asserted
``formal_fifo``        ``uv_fifo`` at depths 1, 3, 4 and 8 and ``uv_fifo_ram`` at 2,  PDR
                       5 and 8: the count and ready follow the pushes and pops, no
                       pop from empty, an arbitrary pushed entry leaves in order with
                       its data, and the RAM FIFO shows an entry within two cycles
                       and keeps one entry per cycle flowing
``formal_arbiter``     ``uv_arbiter`` with 2 to 5 and 7 requesters: at most one       PDR
                       grant, only to a requester, a grant whenever there is a
                       request, and a waiting requester is passed over by fewer than
                       N taken grants
``formal_dma``         ``uv_dma``: at most 16 read and 8 write bursts outstanding at  8-induction,
                       the AXI port, R and B always ready, AR and AW held with their  20-induction
                       fields until ready, no W beat before its AW, WLAST exactly on  for the W
                       beat AWLEN + 1 of each burst in AW order, and never 8 cycles   stream
                       in a row without W valid while a burst owes beats
``formal_cmd``         ``uv_cmd``: a job starts only from idle, on the                8-induction
                       lowest-numbered queue that is pending, enabled and not halted,
                       the running queue never changes before the job ends, each job
                       ends once at its queue's head, and a job that does not end
                       through the registers only ends ``ABORTED`` exactly when an
                       abort of its queue came before its commit point or captured a
                       tail beyond its index
``formal_regs``        ``uv_regs``: every access waits exactly one cycle, ``PRDATA``  20-induction
                       and ``PSLVERR`` are 0 while ``PREADY`` is low, and a read of
                       any 32-bit counter sampled after two quiet cycles returns the
                       number of its events since reset or the last ``PERF_CTRL``
                       clear
``formal_collect``     ``uv_boundary_collect`` with ``uv_boundary_store``, 3 taps     3-induction,
                       and a 4-entry side store and 2 taps and 2 entries: every       16-step
                       (query, sequence, strand) result leaves at most once, in       bounded check
                       order, with its score and column, neither the result FIFO nor  for the
                       the harness's model of the three-entry tap FIFO overflows, and round robin
                       the side store's counts follow its pushes and retirements.
                       That every waiting tap is served is checked for 16 steps
====================== ============================================================== ==============

The memory side of the DMA is free under the AXI rules that the properties need:
RLAST only for an outstanding read, and B only after the last W beat of its
burst. The limit proofs allow any B or RLAST for an outstanding burst, which
covers error responses and reordering between IDs. The clients are free apart
from holding a request or data beat with its length until ready, so a client
that stops pushing or stops taking data is included. The exceptions are the
command processor (read client 0) and the traceback engine (read client 6),
which read the landing RAM directly and hold ``rd_data_ready_i`` high, so the
harness holds those two readies high and leaves the others free. The command processor's
memory returns the four descriptor beats only after the request. Its register
inputs follow the register block: a ring reset comes only after an idle cycle of
its queue and clears the tail a cycle later, ``SQ_SIZE`` changes only with a
ring reset, a tail stays below the size, and a doorbell never moves the tail
onto the head, because a ring holds at most N - 1 jobs. Units never report
``ABORTED`` themselves. The register proof drives APB by its setup and access
phases, holding the access until ``PREADY``, and checks one counter, chosen
freely and held for the run.

Before the collector's proof was added, on the shared machine under a load of
about 20, every one of the 28 tasks of that time passed. The W stream's
20-induction took 1.5 to 2.5 minutes, the DMA's cover and bounded tasks 1.5 to
3 minutes, the command processor's bounded check 4 minutes and every other
task under half a minute. A whole ``make formal`` took 15 minutes. The CI run
in the README passed all 32 tasks.

Faults planted on copies of the RTL made their targets fail. On the current
design, a W engine that also ends a burst after its third beat left the W
stream's 20-induction undecided, because ten cycles are too few to reach such a
burst, and the bounded check then gave a counterexample at step 25. A command
processor that forgets a pending abort range gave a counterexample at step 5
against the lemma that ties the port model's abort range to the unit's pending
flag. A clock gate with its enable tied high failed
``formal_clock_gate``. A FIFO that writes at the read pointer, a round-robin
mask that never moves and the counter clear of ``m01`` gave counterexamples
when they were tried against the design before the clock gates came in, and
have not been tried again since.

Mutants
-------

We check the tests themselves by planting faults in the RTL. A mutant is one RTL
line changed by one operator from a fixed list. It is applied to a copy of
``rtl/`` in the build folder and run against one named test, which must then
fail. These are deliberate test bugs and never reach the product sources. Every
mutant is a row of ``dv/mutants/mutants.tsv``:

============ ===============================================================
Column       Content
============ ===============================================================
``id``       ``m01``, ``m02`` and so on, never reused
``unit``     Unit of the architecture
``class``    ``control`` or ``datapath``
``file``     File in ``rtl/``
``line``     Line number
``operator`` Operator that made the fault
``old``      The line as it reads in the sources, without indentation
``new``      The line with the fault
``test``     Make target that must fail
``status``   Empty, ``waived: <reason>``, ``equivalent: <file>`` or
             ``known: <reason>``
============ ===============================================================

The table was drawn as 30 mutants, three per unit, half of them in control
logic, and now holds 69 rows (see Moved, added and removed rows below).
``m30``, ``m31``, ``m37`` and ``m41`` are proved equivalent (Equivalence
proofs below), and ``m49`` and ``m70`` are waived. The last CI run of ``make
mutants`` killed the other 63. ``m49`` sets the walk's late run-count flag on a flush
instead of clearing it, which changes the count only if a walk starts in the
cycle right after the flush. The engine never does that, because a flush ends
the job and the next walk follows the passes of a new job, and no test can
reach it from the engine's ports. ``m70`` marks every pass end of the sweep as
a rerun that stopped short, so a pass that ends at its last strip no longer
waits for its read streams to go idle before it reports done. By then every
stream has read exactly the strips of the pass and its last beats have been
taken by the chain, so the wait changes nothing. A check added to a copy of
the sweep, which flagged any normal pass end with a stream still busy, never
fired in ``traceback_protein`` and ``traceback_nucleotide`` (three seeds
each), ``traceback_windows`` and ``traceback_cycles``. This is an argument and
a probe, not a proof, because the sweep with its streams is too large for the
miters below.
The unit shares of the first draw were:

================= ========================================= ======= ======== =======================
Unit              Files                                     Control Datapath Default test
================= ========================================= ======= ======== =======================
regs              ``uv_regs.sv``                            2       1        ``top_protein_reset``
cmd               ``uv_cmd.sv``                             1       2        ``top_protein_errors``
dma               ``uv_dma*.sv``                            2       1        ``test_dma``
db_stream         ``uv_db_stream*.sv``                      1       2        ``top_protein_search``
profile           ``uv_profile.sv``                         2       1        ``top_protein_search``
array             ``uv_array.sv``, ``uv_array_pe.sv``       1       2        ``test_array``
boundary          ``uv_boundary*.sv``                       2       1        ``top_protein_search``
hit_filter        ``uv_hit_filter.sv``                      1       2        ``top_protein_search``
traceback         ``uv_traceback*.sv``, ``uv_tb_pe.sv``     2       1        ``traceback_protein``
result_writer     ``uv_result_writer.sv``                   1       2        ``top_protein_search``
================= ========================================= ======= ======== =======================

The shares, tests and hint words live in ``dv/mutants/units.tsv``. The top level
and ``rtl/common`` belong to no unit and get no mutants.

Drawing the lines
~~~~~~~~~~~~~~~~~

The rows were drawn at random from each unit's candidate lines, with a seeded
draw so that the same tree gave the same rows. A candidate line is an ``if`` or
``case`` condition, an assignment or a ``return`` on which at least one
operator applies. Comments, declarations, port connections, macro calls (so
every assertion) and code under ```ifndef SYNTHESIS`` were never drawn. A line
is control when it is a condition or when its target's name is a control word
(``state``, ``valid``, ``ready``, ``count``, ``pending`` and the like), and
datapath otherwise.

New RTL gets new rows, drawn by ``make mutants-draw`` and appended with the next
free ids. The draw takes the files in ``MUTANT_FILES``, keeps only the lines
changed since ``MUTANT_SINCE`` when it is set (a file can also name its lines,
as in ``uv_regs.sv:260-290``), and draws ``MUTANT_COUNT`` rows per unit (two by
default), half of them on control lines when the unit has enough. Lines that
already carry a row are skipped. The fault on a line is drawn from every
operator that applies to it. The seed is a name given in ``MUTANT_SEED``, so
the same tree, files and seed give the same rows, and the draw writes it into
the table as a comment above its rows, with the revision and the files. The
rows ``m36`` to ``m41`` were drawn with the seed ``ulva-mutants-changed-lines``
on the lines changed since revision ``5dc80ff``, which added the rows before
them. The files were ``uv_regs.sv``, ``uv_hit_filter.sv`` and every
``uv_traceback*.sv`` but ``uv_traceback_array.sv``. The DMA, stream, command,
result writer, traceback element and traceback array files were being changed
at the time and get their rows once those changes are in. The hit filter had no
changed control line, so both its rows are datapath rows. The rows ``m42``
to ``m49`` were drawn with the seed ``packed-spec-and-burst-lines`` on the
lines changed since revision ``5e6359d`` in the command processor, the
traceback element and array, the walk, the result writer, the DMA read side
and the stream reader. The command processor's changed lines gave no row.
``m43`` (the reverse strand's residue index) acts only on a reverse strand, so
its test is ``top_nucleotide_search`` instead of the unit's default. The rows
``m50`` to ``m61`` were drawn with the seed ``packed-query-units`` on the
lines changed since revision ``e51c650`` in the units that run packed jobs,
two per unit and one of each two in control logic. Their tests were chosen
before the first run from the tests that run packed jobs through those lines,
because the units' default tests run unpacked jobs only. The rows ``m62`` to
``m68`` were drawn in the same way on the lines of later changes to the packed
units (the tap's registered room, the loader's overlapped entry reads and the
area cuts of the side store, collector, hit filter and table read), with the
seed and lines of each draw in the table's comments. The rows ``m69`` and
``m70`` were drawn with the seed ``traceback-read-ahead`` on the lines of the
traceback streams' read-ahead and the sweep's early end of a rerun. A file of
its own is drawn on later in the same way, for example
``make mutants-draw MUTANT_SEED=<name> MUTANT_SINCE=<revision>
MUTANT_FILES=uv_dma_rd.sv``, and the new rows are committed and then run with
``MUTANT_IDS``.

============== ===============================================================
Operator       Fault
============== ===============================================================
``eq``         ``==`` and ``!=`` swapped
``logic``      ``&&`` and ``||`` swapped
``bitwise``    Binary ``&`` and ``|`` swapped
``arith``      Binary ``+`` and ``-`` swapped
``relational`` ``<`` becomes ``<=``, ``<=`` becomes ``<``, and the same for ``>``
``condition``  ``if (c)`` becomes ``if (!(c))``, ``c ? a : b`` becomes ``!(c) ? a : b``
``const_bit``  ``1'b0`` and ``1'b1`` swapped
``const_fill`` ``'0`` and ``'1`` swapped
``drop_term``  ``a + b`` becomes ``a``, and ``a - b`` too
``off_by_one`` A decimal constant on a line with a compare goes up by one
``negation``   A ``!`` or ``~`` removed
============== ===============================================================

When a line is rewritten, its row follows the job to the line that now does it,
with the same fault. ``make mutants-follow`` maps every row's line through ``git
diff`` of its file since the table was last committed, or takes the only line
of the file that reads the same. A row that git cannot follow and whose text
appears on several lines is reported as not found and is never moved to the
nearest copy. Only a row that does not build, or whose logic has left the
design, moves to ``dv/mutants/removed.tsv`` with its reason.

Running them
~~~~~~~~~~~~

``make mutants`` runs every row, ``make mutants-<unit>`` one unit's rows and
``MUTANT_IDS="m03 m07"`` chosen rows. The runner refuses a table with
uncommitted changes. It finds each row's line by its old text, copies the
repository once as a pristine copy and once per slot, and applies each row to
the ``rtl/`` of a slot. The outcome of a row is one of these:

============== ================================================================ =====
Outcome        Meaning                                                          Kill
============== ================================================================ =====
``killed``     A failed run whose log shows a failed check (``FAIL``), an       yes
               assertion (``%Error``) or the cycle watchdog (``%Fatal``)
``survived``   The test passed                                                  no
``no build``   The mutated copy did not build                                   no
``no verdict`` The run failed with none of those lines                          no
``timeout``    The build, or a seed, reached its wall-clock limit               no
============== ================================================================ =====

Every test of the table must first pass on the unchanged sources. In CI the
baselines are the seeds of ``make test`` itself, taken as they end
(``MUTANT_BASELINE``). The runner reads from make's database how many runs each
test has and which simulators it needs. A test that make test does not run
(``formal_regs``), or whose seeds are older than the sources, gets a baseline
run of its own. A row builds its simulator as soon as make test has started
the row's test, so the unchanged objects are already in the compiler cache,
and it runs its test once the baseline has passed. A seed of a mutant may take
twenty times the longest seed of its baseline, and at least 120 s. The factor
is that large because a fault that slows the block runs on until the cycle
watchdog ends it, and the watchdog's 2,000,000 cycles are 15 times the 134,000
of ``top_protein_search.first``. A mutant's test stops at its first failing
seed.

The run ends with ``mutants: N killed, M survived`` and fails unless every row
is killed or is a survivor whose status accepts it: ``equivalent: <file>``
once its miter passes (Equivalence proofs below), or ``waived: <reason>`` for
at most two rows. A survivor with neither is listed with ``known: <reason>``
in the table and in the README, Known issues, and ``make mutants-known``
runs only those rows.

The slots build at the same relative paths as CI's own builds and share one
compiler cache, so a row recompiles only the generated files its fault
changes. Four rows (``m25``, ``m29``, ``m33`` and ``m34``) change a class
header of their model, which every generated file includes, so they recompile
the whole model. All makes of the runner take their jobs from the job server
of the make that started it, or else from one with a job per core.

A hung mutant is ended by the top-level testbench's progress watchdog. While
the block is busy, a run fails when no AXI handshake, APB write or interrupt
edge happens for 100,000 cycles (``+progress_cycles`` changes it). APB reads are
left out, because the host polls ``Q_DONE`` while it waits. Each run prints its
longest quiet stretch.

Moved, added and removed rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some rows were killed only after their test was improved, and they run that
test: ``m04`` by ``top_protein_abort``, ``m19`` by
``top_protein_strips_errors``, ``m21`` by the reserved-bit check of
``top_protein_strips``, ``m01`` by the counter proof ``formal_regs`` and
``m09`` by the ``write_staging`` phase of ``test_dma``. ``m16``, ``m17`` and
``m18`` run ``test_array.protein``, which kills all three without building the
nucleotide array. After the traceback and area redesigns, ``m31`` to ``m35``
were drawn for rows thought gone. Four of those rows (``m05``, ``m11``,
``m13`` and ``m21``) had only moved and are back with their own faults, and
the rows drawn in their place stay. ``m06`` stays in ``removed.tsv``, because
the running job's descriptor index now comes from the active queue, and no
line sets the reset value that it changed.

Of the rows drawn on the changed lines, ``top_protein_search`` kills ``m36``
(the rank given to hit records instead of list records), ``traceback_protein``
kills ``m40`` (the boundary writes' base flag cleared while the base is valid
and kept through a flush) and ``top_protein_reset`` kills ``m39`` (unused queue
register bits read as ones). ``m38`` turns a tail write
into an OR with the old tail. It survived the first run, because the test
wrote ``SQ_TAIL`` only once after each reset. ``check_register_rules`` in
``top_protein_reset`` now writes two doorbells in a row and two byte-strobed
values (byte 0 alone, byte 1 alone) and reads each back, and that kills it.
``m37`` and ``m41`` are proved equivalent below.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A survivor whose fault can never reach a port is proved equivalent by a tool.
The runner runs the proof in the mutant's copy once its test has passed, and
counts the row only when the proof passes. The sby file in
``dv/mutants/equiv/`` is a miter, run by ``make mutant_equiv_<id>``.
That target copies the unit's file, applies the row to its line the way the
runner does, renames the module with the row id and writes it to the build
folder. The harness instantiates the unchanged unit and the copy with every
input shared, holds both in reset for the first cycle (later resets are free)
and asserts that every output is equal in every cycle. Flops and latches without
reset are assumed equal in the first solver step only, because the mutant is the
same flops with one reset value changed. The target fails unless every task of
the sby file reports PASS. The runner sets ``MUTANT_EQUIV_RTL`` to its pristine
copy, because the slot's own ``rtl/`` holds the mutant while the proof runs.

The miters close by k-induction in smtbmc. As lemmas we assert that every
other register, latch and FIFO entry of the unit is equal in both copies, and
that the mutated register is equal except in the state in which it is reloaded
before anything reads it:

======= ================================= ============================= ==========
Row     Lemma on the mutated register     Induction                     Time
======= ================================= ============================= ==========
``m30`` ``row_q`` equal, or the walk idle 4 steps (2 cycles, multiclock 5 s
                                          for the record's clock gate)
``m31`` ``parse_left_q`` equal, or        4 steps (2 cycles, multiclock 5 to 6 s
        ``live_q`` low                    for the clock gates), protein per build
                                          and nucleotide builds
``m37`` ``x_q``, ``child_q``, the heap    4 steps (2 cycles, multiclock 8 to 13 s
        RAM entry at a free address and   for the clock gates)
        the RAM's read data equal but for
        the saturation flag (the read
        data only after a read)
``m41`` ``ckpts_q`` equal once the strip  4 steps (2 cycles)            under 1 s
        walk has taken a start since
        reset
======= ================================= ============================= ==========

The times are what sby reported for three runs of the ``m30`` and ``m31``
targets, four of the ``m37`` target and two of the ``m41`` target, one core per
task on the loaded machine. The ``m30`` miter leaves the latch of the operation
record's clock gate free in the first step, which only widens the states it
covers.
We use lemmas because a miter of the whole db_stream walk without them was
still undecided after 30 minutes of PDR.

The ``m41`` fault is the reset value of the strip walk's checkpoint count
(``uv_traceback_seek.sv``), and that register drives ``ckpts_o`` directly. Its
miter therefore asserts ``ckpts_o`` equal only once the walk has taken a start
since reset, and every other output in every cycle. Every start clears the
count in both copies. The engine reads ``ckpts_o`` only into the start
checkpoint of a rerun's sweep pass, while a rerun is busy, and the sweep takes
it only at its start (``slot_offset_q`` in ``uv_traceback_sweep.sv``). That
start follows the walk's done, so the walk has been started by then. This last
step is read from the RTL and is not part of the proof.

The hit filter's heap RAM has 512 entries, and a lemma on each of them makes
the ``m37`` model too large. With the RAM mapped to flops, yosys alone took 14
minutes and 12 GB to build it, and with the RAM kept as an array the induction
was still undecided when the 900 s time-out stopped it. The miter therefore
keeps both RAMs as arrays and asserts the lemma on one entry, whose address
the solver picks freely in the first step (``equiv_any_const``). A read of any
other address is assumed to return data that is equal but for the flag. This
still proves the lemma for every entry. If the copies ever differ, take the
first cycle in which they do. Every entry was equal but for the flag before
that cycle, so every read so far returned equal data, and the run with the
probe on the entry that differs (on any entry, if the difference is not in
the RAM) meets every assumption and fails an assertion. The proof rules out
such a run.

We checked that each miter can fail on planted differences. These are
deliberate test bugs, applied to the mutant's copy in the build folder and
never to ``rtl/``. ``make mutant_equiv_<id> MUTANT_EQUIV_PLANT=<patch>``
applies the patch to that copy, works in ``build/mutant_equiv/planted/`` and
must fail. CI never sets the variable. The first six patches are kept in
``dv/mutants/equiv/planted/``, and the other three were scratch copies. All
nine were run on the current miters:

============================ ======= ===================================== =============================================
Patch                        Row     Planted fault                         Result
============================ ======= ===================================== =============================================
``m31_flush_parse_left``     ``m31`` The same fault on the second clear of Lemma failed at step 3 from reset in both
                                     ``parse_left_q``, which every start   builds, after 1 s each
                                     and stop takes
``m41_start_ckpts``          ``m41`` The same fault on the clear of        Checkpoint count assertion failed at step 3
                                     ``ckpts_q`` at a walk start           from reset, after under 1 s
``m37_saturated_flag``       ``m37`` The record's saturation flag taken    Port assertion failed from reset, after
                                     from the stored entry instead of      under 1 s
                                     from the score
``m37_read_flag``            ``m37`` The up walk's compare also tests the  Lemma on ``move_q`` failed in the induction
                                     flag of the entry read back           after 10 s. A 24-step bounded check failed
                                                                           it at step 11 from reset
``m37_heap_entry``           ``m37`` Heap RAM entry 300 written inverted   Entry lemma failed in the induction, with
                                                                           the probe on entry 300, after 7 s
``m30_start_row``            ``m30`` The same fault on the load of         Lemma failed at step 3 from reset, after
                                     ``row_q`` at a walk start             2 s. A 20-step bounded check failed the port
                                                                           assertion at step 9
Not kept                     ``m30`` An idle output that shows ``row_q``   Port assertion failed from reset
Not kept                     ``m30`` A row loaded one short at a walk      Lemma failed at step 3 from reset
                                     start
Not kept                     ``m30`` The closed run inverted as it shifts  A 30-step bounded check failed the record's
                                     into the record                       lemma and the port assertion at step 15
============================ ======= ===================================== =============================================

The last one shows that the record's gated clock does tick in the miter. A
copy of the ``m31`` row with its line set to the second clear alone also ran
through the runner's ``prove_equivalent``, which reported that sby did not
prove it equivalent.

Continuous integration
----------------------

``.ci/run`` starts ``make lint elab`` and ``make formal`` at once at a lower
priority (``nice -n 5``), because they need no simulator, and then ``make test
COVERAGE=1`` and ``make mutants COVERAGE=1`` side by side on one job server
with a job per core, and ``make coverage-report`` once make test has ended.
The mutants build with the coverage points too, so that their copies find make
test's objects in the cache, and their data is never merged. make test builds each simulator as its tests need it. Each seed of a test
is its own target (``top_protein_search.first``), and the longest seeds start
first, so ``make -j`` spreads them over the cores. The builds run at the
relative paths of the mutant runner's copies and into one compiler cache
(``build/ccache``), so each copy takes its unchanged objects from the cache.

Each generated C++ file is compiled on its own (``--output-groups 0``), and
each compiler takes a slot of the job server, so one model spreads over every
core while no more compilers run than there are slots (each takes up to 0.6
GB). Run-once code (constructors, the initial settle, and any function of more
than 20,000 lines) is compiled without optimization. The traceback bench's
initial block is such a function of about 128,000 lines, which took g++ over
ten minutes at -O1 and 42 s without optimization, at a cost of about a third
more run time for its seeds. The rest is compiled at -O1.

The script prints the time of each part. Its figures are in the README,
Measured results.

Coverage
--------

With ``COVERAGE=1`` every simulator is built with Verilator's line, branch and
covergroup points (``--coverage-line --coverage-user``), and each run writes
its data beside its log. CI runs ``make test COVERAGE=1`` and then ``make
coverage-report``, which merges the data of every run of the tests of ``make
test`` with ``verilator_coverage`` and checks it, so the coverage comes from
the same runs as the test results. The model check is not a simulation and is
left out. A simulator is built again when the setting changes, because a plain
one would pass and leave no data.

``make coverage`` does both in a build folder of its own (``build/coverage``).
``COVERAGE_TESTS`` narrows the list, for example
``make coverage COVERAGE_TESTS="top_protein_search.first test_dma"``. The report
gives the lines and branch arms of each RTL file, merged over both builds, and
the hits of every covergroup bin. Annotated sources are written beside it.

The coverage points change no outcome. ``top_protein_search.first`` and
``top_protein_traceback_hits.first`` gave the same checks and end time in a
plain and a coverage build, and ran 17% and 26% longer with the points (16.9 s
against 14.4 s, and 25.5 s against 20.3 s). The protein top-level simulator
took 168 s to build with them against 135 s without, at three jobs and with an
empty cache.

The report also lists the hits of every cover property of the RTL.

The run fails when a test run fails or leaves no data, when an RTL file of
either build has no data, when a file is below 90% of its lines or of its
branch arms, and when a covergroup bin or a cover property is not hit. A line is excluded, or a bin
waived, only in ``dv/coverage/exclusions.tsv`` with its reason. An exclusion
that no longer matches a line of its file fails the run too.

The covergroups are in the top-level testbench. Records and completion entries
are sampled on the AXI port when their write gets an OKAY response, so only
what the block wrote counts.

====================== ========================================= ==============================
Covergroup             Bins                                      Sampled on
====================== ========================================= ==============================
``cg_completion``      Queue x completion code (4 x 8)           Completion entries, and
                                                                 register-only completions when
                                                                 the test reads ``Q_STATUS``
``cg_result``          Strand x ``SAT``                          Hit and list records
``cg_sequence_length`` 1, 2 to P - 1, P, P + 1, P + 2 to 65,534, Sequences of jobs whose
                       65,535                                    results matched the model
``cg_query_length``    1, 2 to P - 1, P, P + 1, P + 2 to 2P,     Queries of the same jobs
                       2P + 1, 2P + 2 to 8,191, 8,192
``cg_best_cell``       Best score at one column, or tied         Hits of the same jobs
``cg_traceback``       Transcript, ``BAND``, ``LIMIT``, error,   Transcript headers, and the
                       aborted                                   completion of a job whose
                                                                 engine made a read
``cg_memory``          Ready low on AR, AW and W, ready low on   Every cycle, and the first beat
                       R and B from the block, a read burst      of each read burst or write
                       overtaking an older one of another ID, a  response
                       read beat between two beats of another
                       burst, a write response overtaking
``cg_bus_error``       Client x SLVERR or DECERR, read clients   R beats and B responses
                       by ARID, write clients by AWID
====================== ========================================= ==============================

``make -j4 coverage`` ran to the end on a clean clone of this design in 59
minutes, beside two layout runs and other simulations. All 233 runs of the
tests of ``make test`` passed. The testbenches have changed since in two ways
that no run of ``make test`` takes: the traceback bench splits a planted run
longer than 16,383, and the top-level bench has the use case test.

Every RTL file is at 90% or more of its lines and of its branch
arms, and every bin that is not waived is hit. In CI, over the 346 runs of
``make test`` built with coverage (``make test COVERAGE=1 coverage-report``),
the lowest are the traceback top module at 96.0% of lines and 97.4% of branch
arms and the result writer at 97.7% of lines (README, Measured results). In
the earlier ``make coverage`` run above most files were at 100%, and these
were not:

============================== ================ ================
Unit                           Lines            Branch arms
============================== ================ ================
``uv_boundary_refill.sv``      66/67            38/38
``uv_cmd.sv``                  131/132          68/68
``uv_db_stream_reader.sv``     96/97            58/58
``uv_hit_filter.sv``           87/88            54/54
``uv_result_writer.sv``        29/31 (93.5%)    48/50 (96.0%)
``uv_traceback.sv``            87/91 (95.6%)    70/72 (97.2%)
``uv_traceback_sweep.sv``      59/60            72/72
``uv_traceback_walk.sv``       68/69            38/38
============================== ================ ================

Nine of the 16 points not hit are the default arms of state machines whose
every state is named. Two are branches of the result writer that would need
the DMA to take a record's first beat in the cycle it is offered, or to hold
back its second beat, and no run did either. Five are in the traceback
engine. Its branch for a best score of 0 after the forward pass (two lines)
cannot be reached, because only hits are traced and a hit scores above 0. The
other three are its stop state while the flush is low, a transcript header
that must wait for the one before it to be written, and the end of a job that
must wait for its last header or for the sweep and walk to go idle.
``address_carry`` places the query, the residues of a sequence and the result
ring across 64 MB boundaries and a spill region across a 256 KB one, so the
stream reader's carry of its first residue address into the upper half of the
address is hit.

The lines that the DMA files miss are all in the constant functions that size
and place the landing and staging regions (17 in ``uv_dma_rd.sv``, 7 in
``uv_dma_wr.sv``), which run only at elaboration and are excluded with that
reason. ``make coverage`` writes every missed line and branch arm with its
source text to ``missed.txt`` beside the report, and fails when a chosen test
left no run.

Four bins are waived: ready held low by the block on R and on B, a query of
8,192 residues and a sequence of 65,535. The specification asks only that
``RREADY`` and ``BREADY`` be low in reset and that every beat and response be
taken, and the DMA holds both high after reset (its assertions ``RReadyHigh``
and ``BReadyHigh``). The two longest lengths run only in
``top_<build>_limits``, which is outside ``make test``. A write response
overtaking an older one is hit by ``top_<build>_write_order``, which fails if
no write response overtook an older one.

Known failures
--------------

Tests that fail on their merits are kept out of ``make test`` and listed in
``TOP_TESTS_KNOWN_FAIL``, which ``make top_known_fail`` runs.

The list holds ``packed_throughput`` of both builds, the reduced packed
throughput run. It checks 0.92 cell updates per cycle per active row on jobs
of about 20,000 (protein) and 36,000 (nucleotide) residues per query, where
the costs of a pass that do not grow with the database weigh more. The
README gives its figures over 30 seeds and the jobs that meet the target
(Measured results and Known issues). Every other test, ``traceback_cycles``,
``top_<build>_initial_state`` and ``top_<build>_write_order`` included, is in
``make test``.

``top_<build>_initial_state`` runs ``queues`` from the random initial states of
simulator seeds 3, 5 and 9. Simulators reset an asynchronous flop only on an
edge of its reset, and a flop whose clock is gated off during reset would keep
its random value when the synchronized reset started low. The reset
synchronizer's simulation model therefore holds its output high until it has
seen the input reset low, which gives every such flop a falling edge.

Not covered yet
---------------

The scratch-area rule (8 bytes per residue rounded up to 4 KB) is checked only
with queries of more than 32 residues, where the engine must keep strip
boundaries. A scratch area of 0 with a shorter query is not tested. The
1000 x 1000 cycle figure is measured in the unit testbench only.

The 64-bit counters other than ``CELLS``, their high-word capture, and an
interrupt set and cleared in the same cycle are not checked. ``formal_regs``
proves the 32-bit counters against their event inputs, but at the top level
only the events of ``SEQS`` are checked.
