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

The test ``top_model_check`` compares the model with a plain full-matrix
evaluation of the same recurrences on 300 random jobs of both builds, about a
fifth of them with saturated scores, and rescores two hand-made transcripts.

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
* A job that ends with a code leaves it in ``ERR_INFO`` with its queue and
  index, and the failing client for a bus error.
* A register-only completion sets ``Q_STATUS`` (code, halted, index),
  ``IRQ_STATUS.DONE[q]`` and ``HALT[q]`` and the halted bit in ``STATUS``, and
  writes nothing to its ring.
* At the end of every run, the APB and AXI checkers must have seen no violation.
  APB4 allows ``PREADY`` and ``PSLVERR`` to be high outside the access phase, so
  the checker only prints a note when they are.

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
array             ``uv_array.sv``, ``uv_array_pe.sv``       1       2        ``test_array``
boundary          ``uv_boundary*.sv``                       2       1        ``top_protein_search``
hit_filter        ``uv_hit_filter.sv``                      1       2        ``top_protein_search``
traceback         ``uv_traceback*.sv``, ``uv_tb_pe.sv``     2       1        set when it lands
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
with its reason. At most two rows may be waived. A row that does not build or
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
as a build without it. ``.ci/run`` runs ``make mutants`` after ``make test``
once the table is in the repository. Before that
the step is skipped, and after it a missing or empty table fails.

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

Not covered yet
---------------

Traceback (``TB_SEL`` 1 and 2) has no test. The model has the exact end cell
and the transcript rescoring, but not the anchored reverse pass that finds the
start cell. The cases below wait for the traceback engine:

* The tie rules for the end and start cells. Query ACGG against ATGG with match
  1, mismatch -1 and gap open 5 scores 2 with end cell (4, 4). Alignments from
  (1, 1) and from (3, 3) both score 2, and the start must be (3, 3), the one of
  highest column. Query AA against A scores 1 at rows 1 and 2 of column 1, and
  the end must be row 1.
* A pair whose exact score reaches 32767, the top of the 16-bit range, which
  must set ``LIMIT`` with no start, end or operations.
* A pair of 1000 by 1000 residues, with its traceback time measured against
  100,000 cycles.

The performance counters other than ``CELLS`` and ``SEQS``, the 64-bit counter
capture, and an interrupt set and cleared in the same cycle are not checked.
