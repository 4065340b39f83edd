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
``uv_tb_trace_pkg``           Transcript record checks, shared with the traceback unit
                              testbench
``uv_swa_model.cc``           Reference model, called through DPI-C
``uv_swa_model_traceback.cc`` Traceback part of the model: start cell and band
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
end cell, start or end with a gap, or repeat an operation.

For a traced pair the model takes the exact score S and the end cell from the
exact pass, and sets ``LIMIT`` when S reaches 32767. A reverse pass from the end
cell then gives, for every cell, the best alignment that starts with an aligned
pair there and ends with the aligned pair at the end cell. The start is the cell
reaching S of highest column, then highest row. A forward pass from the start,
kept inside the band, decides ``BAND``: it is set when that pass falls short of
S. The passes keep one row at a time, so a pair of 2,000 by 2,000 residues takes
well under a second.

The test ``top_model_check`` compares the model with a plain full-matrix
evaluation of the same recurrences on 300 random jobs of both builds, about a
fifth of them with saturated scores, and rescores two hand-made transcripts. It
then checks the traceback part against an independent evaluation. For 700 tiny
pairs (up to 5 by 5 residues) every alignment from every start cell to the end
cell is enumerated. For 800 small pairs (up to 24 by 24) a forward pass anchored
at each candidate start is run over full matrices. The same anchored pass, kept
inside the band and walked back, gives a transcript that must rescore to S with
no rule broken, and a transcript with one run lengthened must be refused. Band
exits are built from two opposite gaps of 15 to 30 residues around a strong
middle stretch, which puts the edge of the band (16) inside the sweep. The
review examples are checked against hand-worked values: ACGG against ATGG
(match 1, mismatch -1, gap open 5, every gap extend from 0 to 5) must give S = 2,
start (3, 3) and end (4, 4), and AA against A must give S = 1 with start and end
(1, 1). Three W-against-W pairs at +31 per residue give 32,736 without
``LIMIT`` (1,056 residues) and ``LIMIT`` at exactly 32,767 (1,057) and above
(1,058). The check fails if the stimulus misses band exits, tied starts, gapped
transcripts or the limit.

Every test takes its stimulus from ``$urandom`` seeded with a hash of the test
name, so ``protein_search`` always sees the same jobs. The memory's latencies and
stalls come from the simulator seed, which the make targets fix. A cycle watchdog fails a
run that hangs. The last line of a run is ``<test>: N passed, M failed``, where
the counts are individual checks, and a run with a failure ends in ``$fatal``.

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
* With ``TB_SEL`` 1 or 2, ``RECORDS`` also counts the transcript records. The
  hit and list records go through the checks above, and the transcript records
  through the checks of the next section. Every slot from 1 to ``RECORDS`` must
  hold one of the four record types.
* A job that ends with a code leaves it in ``ERR_INFO`` with its queue and
  index, and the failing client for a bus error.
* A register-only completion sets ``Q_STATUS`` (code, halted, index),
  ``IRQ_STATUS.DONE[q]`` and ``HALT[q]`` and the halted bit in ``STATUS``, and
  writes nothing to its ring.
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

=================== =========== ================================================================
Test                Builds      Covers
=================== =========== ================================================================
``search``          both        Three jobs of random sequences (protein 200 to 300 of length 1
                                to 400, nucleotide 40 to 60 of length 1 to 600) with copies of
                                the query for high scores. Protein with random BLOSUM-like
                                matrices and alphabets of 20, 32 and 5 residues, matrix bits
                                7:6 random. Nucleotide forward only, reverse only and both,
                                with run-time match, mismatch and N scores, N residues and
                                reverse complements of the query. Junk in every reserved
                                descriptor and segment field and in the ignored header bits,
                                a zero-byte segment, threshold 0, gap extend equal to gap open
``corners``         both        Length-1 sequences with junk padding, a query of exactly P
                                residues, one very long sequence among short ones, a matrix of
                                only negative scores with threshold 0 (no hit), the best
                                score at several columns, a best of exactly 1023 (protein) or
                                1022 and 1024 (nucleotide), and one far above
``short_run``       nucleotide  2,000 sequences of length 1 on both strands, which must finish
``long_then_short`` both        A sequence of 2,000 residues followed by 2,100 of length 1, then
                                a job of 2,100 length-1 sequences followed by sequences of 2,000
                                and 1,500 residues, each of which must finish. The query has P
                                residues or fewer and the threshold lets some length-1
                                sequences hit. Nucleotide on both strands
``invariants``      both        The same sequences in two jobs, the second in reverse order
                                with other sequences between, must give the same records. A
                                job of scores around 1023 checks SAT against the exact score
``errors``          both        Each descriptor check of the Errors table, including two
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
``abort``           both        Abort of a running job, then another queue's job completes.
                                Abort of pending jobs with an invalid ring among them and a
                                doorbell after the abort. Abort of an idle queue. Aborts near
                                the completion entry write, 34 on a fixed schedule and 40
                                with random latency and stalls
``queues``          both        Two jobs on each queue released together by ``CTRL.ENABLE``
                                complete in priority and ring order. Jobs added while a queue 3
                                job runs go by priority, and clearing the enable lets the
                                running job finish but starts no other
``reset``           both        Reset values and access rules of every register, then a reset
                                of block and memory while a read burst, and in a second round
                                a write burst, is outstanding. An APB read whose setup phase is
                                the first cycle after ``rst_ni`` rises waits for the internal
                                reset and returns the ID. A job then runs correctly
``throughput``      both        A query of P residues against sequences of uniform length 100,
                                400 and 1000 with read latency up to 200 cycles. ``CELLS`` and
                                ``SEQS`` are checked; ``CELLS / BUSY`` is printed only
=================== =========== ================================================================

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

Known failures
--------------

The datapath handles queries of at most P residues, and a longer query ends
with ``BAD_LENGTH`` until strips are built. The tests below are written against
the specification and are expected to fail until then. They are in
``TOP_TESTS_KNOWN_FAIL``, which ``make test`` does not run, and can be run with
``make top_known_fail``.

======================= ===========================================================
Test                    Covers
======================= ===========================================================
``long_query``          Queries of two and three strips with the spill area set, on
                        one and both strands, and ``SPILL_OVERFLOW`` for a spill area
                        that is too small
``throughput_strips``   A query of 2P residues against sequences of length 500, with
                        ``CELLS`` checked and ``CELLS / BUSY`` printed, the figure
                        the specification quotes
======================= ===========================================================

The traceback tests below fail on faults of the engine that are still open.
They are in ``TOP_TESTS_KNOWN_FAIL`` too, so ``make top_known_fail`` runs them.

=================================== =================================================
Target                              Failure
=================================== =================================================
``traceback_protein``,              On every seed the DMA's write side trips its
``traceback_nucleotide``            request-against-last assertion in the run after
                                    a scratch write error or a stop, which ends the
                                    simulation. In the nucleotide build one
                                    band-exit pair gets a transcript that rescores
                                    to 399 against an exact score of 814 (alder).
                                    With ``+skip_errors +skip_stop`` the protein
                                    build passes on alder and cedar. Birch then
                                    trips the walk's ``StepsInside`` assertion on
                                    the long pairs in both builds, and the
                                    nucleotide long pairs give wrong scores on
                                    alder and cedar
``traceback_cycles``                102,947 and 109,060 cycles against 100,000
``top_protein_traceback_abort``,    The engine changes a record while ``rec_valid_o``
``top_nucleotide_traceback_hits``,  waits for ready (its own assertion)
``top_nucleotide_traceback_list``
``top_nucleotide_traceback_errors`` The DMA's write side trips its request-against-
``top_nucleotide_traceback_abort``  last assertion in the job after a scratch write
                                    error or an abort
=================================== =================================================

Traceback tests
---------------

The top-level traceback tests run in both builds with queries of at most P
residues, so they do not depend on strips. Each job sets the scratch registers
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
======================= ===========================================================

The cover points of these tests are at least one saturated traced hit, one
gapped transcript and, in the nucleotide build, one reverse-strand transcript.
The pairs stay far below the 16-bit limit, and the 1000 x 1000 cycle figure
needs a query longer than P, so both are measured in the unit testbench.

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

===================== ==================== =========================
Pair                  Cycles               Scratch write bursts
===================== ==================== =========================
Near-diagonal         102,947              1,084
Two long deletions    109,060              1,191
===================== ==================== =========================

Both figures are from ``make traceback_cycles`` and miss the target. The
transcripts of both pairs are correct.

Not covered yet
---------------

In the unit testbench the phases after the first failing one do not run in a
seed, so the stop, the long pairs and the limit phases have not yet run against
the engine in every seed. The scratch-area rule (8 bytes per residue rounded up to 4 KB) is checked only
with queries of more than 32 residues, where the engine must keep strip
boundaries. A scratch area of 0 with a shorter query is not tested. The
traceback tests at the top level do not reach the 16-bit limit or the 1000 x
1000 figure, because both need queries longer than P.

The performance counters other than ``CELLS`` and ``SEQS``, the 64-bit counter
capture, and an interrupt set and cleared in the same cycle are not checked.
