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
                              and SLVERR or DECERR on address ranges
``uv_axi_checker``            AXI4 protocol assertions, inside the memory
``uv_apb_driver``             APB4 requester and interrupt wait with a timeout, a
                              class on the ``uv_apb_if`` interface
``uv_apb_checker``            APB4 protocol assertions at the block's port
AXI monitor (``uv_tb_top``)   Burst rules of the Ports section, outstanding limits, no
                              response without a burst outstanding (so none survives a
                              reset), quiet outputs in reset, completion entry issued
                              only with no write outstanding, a log of every burst, and a
                              handshake trace between the cycles given by
                              ``+axi_trace_from`` and ``+axi_trace_to``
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
                                  1022 and 1024 (nucleotide), and one far above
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
                                  own codes in ``Q_STATUS`` and ``ERR_INFO``
``abort``             both        Abort of a running job, then another queue's job completes.
                                  Abort of pending jobs with an invalid ring among them and a
                                  doorbell after the abort. Abort of an idle queue. Aborts near
                                  the completion entry write, 34 on a fixed schedule and 40
                                  with random latency and stalls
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
length, so fewer sequences, and the full size runs outside CI:

==================================== ==============================================
Target                               Run
==================================== ==============================================
``top_<build>_throughput_full_100``  2,000 sequences of length 100
``top_<build>_throughput_full_400``  2,000 sequences of length 400
``top_<build>_throughput_full_1000`` 2,000 sequences of length 1,000
``top_<build>_limits``               A query of 8,192 residues against five
                                     sequences, one of 65,535 residues, with the
                                     spill area sized for them (both strands in
                                     the nucleotide build)
==================================== ==============================================

Each prints one line that starts with ``throughput`` and gives the build, the
query, the sequences, ``BUSY``, ``CELLS`` and the figure as a fraction of P. The
long targets run on the ``first`` seed only, with a time limit of 12 hours,
and are not part of ``make test``.

The figures below were measured on the strip design as first merged. The CI
rows are the ``first`` seed of ``top_<build>_throughput_strips``.

======================================== ====== =================
Target                                   Length CELLS / BUSY
======================================== ====== =================
``top_protein_throughput_strips``        100    120.1 (0.938 x P)
\                                        400    120.5 (0.942 x P)
\                                        1,000  119.6 (0.934 x P)
``top_nucleotide_throughput_strips``     100    478.0 (0.934 x P)
\                                        400    480.8 (0.939 x P)
\                                        1,000  480.5 (0.938 x P)
``top_protein_throughput_full_100``      100    127.3 (0.994 x P)
``top_protein_throughput_full_400``      400    127.8 (0.998 x P)
``top_protein_throughput_full_1000``     1,000  127.9 (0.999 x P)
``top_nucleotide_throughput_full_100``   100    506.0 (0.988 x P)
======================================== ====== =================

``top_nucleotide_throughput_full_400``, ``top_nucleotide_throughput_full_1000``
and ``top_nucleotide_limits`` have not been run to the end yet.
``top_protein_limits`` passed with 4,376 checks in 25 minutes.

Traceback tests
---------------

The top-level traceback tests run in both builds. Except for
``traceback_limit``, their queries have at most P residues, so they do not
depend on strips. Each job sets the scratch registers
to exactly the need of its longest traced sequence (8 bytes per residue rounded
up to 4 KB), or one page more, and sizes its ring for the hits, the list and
every transcript.

======================= ===========================================================
Test                    Covers
======================= ===========================================================
``traceback_hits``      The review examples (ACGG against ATGG, AA against A), then
                        two jobs of 40 to 48 sequences with ``TB_SEL`` 1: gapped
                        and substituted copies of the query, some of them saturated,
                        stretches of it and random sequences, a few dozen hits in
                        all. Nucleotide on both strands with reverse complements of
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
======================= ===========================================================

Every traceback test checks each queue's ``Q_DONE`` again 2,000 cycles after its
last completion, and AA against A runs as a job of its own.

The cover points of these tests are at least one saturated traced hit, one
gapped transcript and, in the nucleotide build, one reverse-strand transcript.
``traceback_limit`` reaches the 16-bit limit with a query longer than P. The
1000 x 1000 cycle figure is measured in the unit testbench.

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
stop              ``job_stop_i`` 200 to 3,000 cycles into a traceback, then a new run
long pairs        A query and sequences of up to 2,000 residues
limit             W against W at +31 per residue, 2,000 by 2,000 (seed alder) or
                  1,100 by 1,100, which must set ``LIMIT``, next to a pair of 1,056
                  residues at 32,736
================= ===============================================================

Protein jobs use random alphabets of 1 to 32 residues and either BLOSUM-like
matrices or fully random signed 6-bit ones. Nucleotide jobs use random match,
mismatch and N scores on both strands, with reverse complements of query
stretches. A phase can be left out with ``+skip_<phase>`` to reach later ones.

Traceback cycle figure
~~~~~~~~~~~~~~~~~~~~~~

``make traceback_cycles`` runs one 1000 x 1000 protein pair twice in the unit
testbench: a near-diagonal copy of the query (one residue in ten substituted),
and a copy with two long deletions (120 and 80 residues, on diagonals 0, +120
and +200, all inside the band). Reads have latency of 1 to 200 cycles, writes 1
to 40, with no stalls, and the result writer stand-in is always ready. The
figure counts from the first AR handshake on read ID 6 outside the work list
(the first read of the pair's traceback) to the B response of the last record
write on write ID 2. The target is 100,000 cycles, and the run fails above it.

===================== ====================
Pair                  Cycles
===================== ====================
Near-diagonal         112,224
Two long deletions    119,557
===================== ====================

Both figures are from ``make traceback_cycles`` and miss the target. The
transcripts of both pairs are correct.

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
``status``   Empty, ``waived: <reason>`` or ``equivalent: <eqy file>``
============ ===============================================================

There are 30 mutants, three per unit, half of them in control logic:

================= ========================================= ======= ======== =======================
Unit              Files                                     Control Datapath Default test
================= ========================================= ======= ======== =======================
regs              ``uv_regs.sv``                            2       1        ``top_protein_reset``
cmd               ``uv_cmd.sv``                             1       2        ``top_protein_errors``
dma               ``uv_dma*.sv``                            2       1        ``test_dma``
db_stream         ``uv_db_stream*.sv``                      1       2        ``top_protein_search``
profile           ``uv_profile.sv``                         2       1        ``top_protein_search``
array             ``uv_array.sv``, ``uv_array_pe.sv``       1       2        ``test_array.protein``
boundary          ``uv_boundary*.sv``                       2       1        ``top_protein_search``
hit_filter        ``uv_hit_filter.sv``                      1       2        ``top_protein_search``
traceback         ``uv_traceback*.sv``, ``uv_tb_pe.sv``     2       1        ``traceback_protein``
result_writer     ``uv_result_writer.sv``                   1       2        ``top_protein_search``
================= ========================================= ======= ======== =======================

The shares, tests and hint words live in ``dv/mutants/units.tsv``. The top level
and ``rtl/common`` belong to no unit and get no mutants.

Drawing the lines
~~~~~~~~~~~~~~~~~

``make mutants-draw`` runs ``dv/mutants/draw.py``. For every unit that holds
fewer rows of a class than its share, it lists the unit's candidate lines of that
class and draws the missing number with ``shuf``. The random source is a byte
stream hashed from the seed ``ulva-mutants``, the unit, the class and the unit's
earlier draws, so the same tree always gives the same draw. A second ``shuf``
picks one of the faults that the operators allow on each drawn line. Rows are
only ever appended. A unit without sources in ``rtl/`` or without its default
test (traceback today) keeps its share, and its rows are drawn in the change
that brings both, so they join CI together with the unit's own tests.

A candidate line is an ``if`` or ``case`` condition, an assignment or a
``return`` on which at least one operator applies. Comments, declarations,
module headers, port connections, ``for`` headers, macro calls (so every
assertion), code under ```ifndef SYNTHESIS`` and conditions on parameters alone
are never drawn. A line is control when it is an ``if`` or ``case`` condition or
when its target's name contains a control word (``state``, ``valid``,
``ready``, ``start``, ``done``, ``count``, ``pending``, ``head``, ``tail``,
``err`` and the others listed in ``mutant_lines.py``). Every other line is
datapath.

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

Nothing inside a bit select is changed. The row's test is the unit's default
test, or the test of the first hint word found in the line (for example a line
of ``uv_cmd`` that reads ``abort`` gets ``top_protein_abort``). A line inside a
nucleotide-only generate block gets the nucleotide version of the test. The
test column should be read over before the table is committed, because the table
is committed before any run.

Running them
~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run.py`` on every row, ``make
mutants-<unit>`` on one unit's rows and ``MUTANT_IDS=m03,m07`` on chosen rows.
It refuses a table with changes that are not committed, because the table must
be committed before any run. It then checks that every row's old text is still
at its line and stops with an error if one is not. Every named test then runs on an unchanged copy and must
pass. After that each row is applied to a copy, the test is built and run, and
the outcome is one of these:

============== ================================================================ =====
Outcome        Meaning                                                          Kill
============== ================================================================ =====
``killed``     The run log shows a failed check (``FAIL``), an assertion        yes
               (``%Error``) or the cycle watchdog (``%Fatal``)
``survived``   The test passed                                                  no
``no build``   The mutated copy did not build                                   no
``no verdict`` The run failed with none of those lines, because it hit five     no
               times the unchanged run's time (at least 120 s) or crashed
``timeout``    Build and run took more than 1,200 s                             no
============== ================================================================ =====

The run ends with ``mutants: N killed, M survived`` and fails unless every row
is killed or is a survivor whose status accepts it. A survivor gets a new test
that kills it (its test column then names that test), or an eqy proof
(``equivalent: <file>``, a file in ``dv/mutants/eqy/`` that the runner runs in the
mutant's copy, with the unchanged sources in ``../pristine/rtl``), or a waiver
with its reason. At most two rows may be waived. A survivor that has none of
these yet is marked ``known: <reason>``. Like a test in the known-fail list, it
stays in the table and in the README's known issues, ``make mutants`` lists it
without running it, and ``make mutants-known`` runs only those rows. A row that does not build or
whose line has gone moves to ``dv/mutants/removed.tsv`` with a ``reason``
column, and the next draw gives its unit a new line.

Each parallel slot (``MUTANT_JOBS``, half the cores by default) is a copy of the
repository that is built at the same relative paths, so the generated C++ is the
same text in every slot and ccache shares the objects. The runner also builds
the simulators with ``--output-groups 0``, so that a one-line change recompiles
a few generated files instead of a quarter of the model. On the shared 8-core
machine, with a load of 15 to 30, ``make mutants`` on a trial table took 28 to
62 s for a mutant of a protein top-level test (a full build alone takes about
130 s there when the machine is quiet), 7 to 23 s for a DMA mutant and about
160 s for a nucleotide one. A mutant that hangs the simulation runs to its limit
and took 140 to 320 s. An element mutant of ``test_array`` took 12 to 17
minutes, because the element is most of that model and both builds are
recompiled. The first build of each simulator fills the cache and costs as much
as a build without it.

The table's first 27 rows were drawn once, for every unit but the traceback
engine. The first run of the committed table, on a loaded machine, took 36
minutes on three slots: 20 rows were killed and 7 survived. One survivor
(``m06``, a reset value that is loaded before any use) is waived. Three were then
killed by better tests: ``m04`` by ``top_protein_abort``, ``m19`` by
``top_protein_strips_errors`` and ``m21`` by ``top_protein_strips`` once it
checked the reserved bits of the spill area. ``m01`` and ``m09`` survived those
too and are marked ``known``. ``m11`` left the table for ``removed.tsv`` when
the stream reader's unpack release was split into two precomputed cases, and
``m31`` was drawn in its place. The array rows ``m16`` to ``m18`` run on
``test_array.protein``, which killed all three.

The traceback engine's rows ``m28`` to ``m30`` were drawn once
``traceback_protein`` passed. ``traceback_protein`` kills ``m28`` and ``m29``.
``m30`` changes the reset value of the walk's row register, which is loaded
when a walk starts, and the first start after reset always walks, so it is the
second waived row.

``.ci/run`` runs ``make lint elab``, then ``make test`` with ``make mutants``
beside it. Each seed of a test is its own target (``top_protein_search.first``),
so ``make -j`` spreads long seeds over the cores, and a mutant's test stops at
its first failing seed. The runner checks each model's unchanged copy once and
starts that model's mutants as soon as its check has passed. Rows whose test is
not in ``make test`` wait and run only when chosen with ``MUTANT_IDS``. The
mutant step runs once the table is in the repository. Before that
the step is skipped, and after it a missing or empty table fails.

Known failures
--------------

Tests that fail on their merits are kept out of ``make test`` and listed in
``TOP_TESTS_KNOWN_FAIL``, which ``make top_known_fail`` runs.

``traceback_cycles`` misses its target of 100,000 cycles (see the figure
above), so it is in ``TOP_TESTS_KNOWN_FAIL`` too. Every other test, the
traceback tests of both builds and ``top_<build>_initial_state`` included, is in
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

The performance counters other than ``CELLS`` and ``SEQS``, the 64-bit counter
capture, and an interrupt set and cleared in the same cycle are not checked.
