Design review
=============

The plan was reviewed twice before design work, by reviewers who had no part in
it and who worked concrete cases through it. Every fault that a reviewer could
show is listed below with the fix that is now in the design or the
specification, and with the test or run that covers it.

Make targets are named as in the Makefile. Top-level tests are named
``top_<build>_<test>`` and described in ``test_plan.rst``.

First review
------------

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Covered by
===== ======== ================================ ================================ ==================================
DR-1  critical Nucleotide build, both strands,  Spill region keyed by sequence   ``top_nucleotide_strips`` (both
               a query of P+1 residues. The two position and strand, best        strands, queries of P+1 and 2P+1,
               strands of one sequence spill to record carried per strand, and   no sequence its own reverse
               the same region and strip 1      the overflow check counts both   complement, each strand's spill
               refills one strand from the                                       region checked word by word) and
               other's boundary                                                  ``top_nucleotide_long_query``
DR-2  critical Abort or SLVERR on a spill write Flush mode: on a job stop the    ``top_<build>_strips_errors``
               while AW/W backpressure holds    array advances every cycle, its  (SLVERR and DECERR on spill
               the spill buffer full. The       outputs are discarded, unissued  writes, refill columns and best
               array cannot drain and every     bursts are dropped and issued    records under AW/W backpressure,
               queue hangs                      ones complete                    aborts in strips 0 to 2 and during
                                                                                 a spill burst held by 90%
                                                                                 backpressure, each followed by
                                                                                 another queue's job) and
                                                                                 ``top_<build>_abort``
DR-3  critical Every-hit traceback with about   The traceback engine reads its   ``top_<build>_traceback_hits`` and
               200 hits. Requests queue on chip work list back from the result   ``top_<build>_traceback_list``
               while tracebacks wait for the    ring after the pass              (about 95 traced pairs in the
               pass, the queue fills and the                                     protein build, both strands in the
               array stops for good                                              nucleotide build, and a full list)
DR-4  critical A saturated 1000 x 1000 protein  Traceback element on a skewed    ``make traceback_cycles``: 112,224
               hit takes about 130,000 cycles   single-stream schedule, 32 cells cycles near-diagonal and 119,557
               before the banded pass, over the per cycle, about 80,000 cycles   with long gaps. Open, the target
               100,000 target                   in all                           is missed (known issues)
DR-5  major    The array reports the end column Every traced pair gets the exact ``top_model_check`` (model against
               only, but the reverse pass needs forward pass, which gives the    full matrices), and the start and
               the end row                      end cell                         end cells of every transcript
                                                                                 header in
                                                                                 ``top_protein_traceback_*`` and
                                                                                 the traceback unit bench
DR-6  major    The completion write of a job is Issuing the completion write is  ``top_<build>_abort`` (abort at 34
               issued and an abort arrives      the commit point, with a         fixed and 40 random delays around
               before its B. The job completes  specified window before AWVALID  the completion write), every
               a second time                                                     test's exactly-once check
DR-7  major    2,000 W against 2,000 W scores   The engine saturates at its      Phase "limit" of the traceback unit
               62,000, and 16-bit rescoring     16-bit limit and flags the pair  bench (``traceback_<build>``),
               wraps                                                             ``top_<build>_traceback_limit`` and
                                                                                 ``top_model_check`` for the model
DR-8  major    Ring size 0, or SLVERR on the    Ring fields are checked first,   ``top_<build>_errors``
               descriptor fetch: the error      and such a job completes through
               completion goes to a ring that   its queue registers only
               does not exist
DR-9  major    Gap open 1, extend 10: a run of  Gap extend above gap open is a   ``top_<build>_errors``
               two insertions rescores to 29    bad descriptor
               while the search found 38
DR-10 major    The nucleotide element counted   Element squeezed and measured    ``make element_area``. The figure
               with x1 cells is about 62 um^2   early, target kept               is in the README and misses the
               before placement, against 60                                      target (known issues)
               after
DR-11 major    The protein array is about       Macros from about 1 kbit,        ``make area-<build>`` before
               17,400 um^2, so everything else  single-stream traceback element, placement: 46.6% protein and 62.5%
               must stay under 9,400 um^2       every unit budgeted              nucleotide, missed because the
                                                                                 traceback engine is about twice its
                                                                                 budget (known issues). ``make pnr``
                                                                                 not run
DR-12 minor    Strip 0 reaches 50 at column 80  Each strip tracks from zero and  ``top_<build>_strips`` (ties from
               and strip 1 reaches 50 at column then merges by higher score,     strip 0 to strip 1 and to strip 2,
               20. A strictly-greater update    then lower column                in both directions) and
               seeded with the carried record                                    ``top_model_check`` (every result
               keeps column 80                                                   split into strips and merged)
DR-13 minor    Stream identity taken from clock Stream identity follows the      ``test_array`` (random stalls of
               parity: a one-cycle stall swaps  advance count                    odd and even length), and random
               A and B                                                           backpressure in every top test
DR-14 minor    At length 100, 16 outstanding    Throughput is measured with read ``top_<build>_throughput_strips``
               reads cover only about 300       latency random up to 200 cycles  (2P query, lengths 100, 400 and
               cycles of latency                                                 1,000, reduced) and
                                                                                 ``top_<build>_throughput_full_<n>``
                                                                                 (2,000 sequences), latency up to
                                                                                 200 cycles
DR-15 minor    Step two as three compare-       Element i+1 merges H of element  ``make element_area`` (four-element
               selects in series, up to 2.3 ns  i into the column maximum in its chain: +438.5 ps protein, +425.2 ps
                                                step one                         nucleotide) and ``make
                                                                                 timing-<build>`` (array +258.7 ps
                                                                                 protein, +264.0 ps nucleotide)
===== ======== ================================ ================================ ==================================

Second review
-------------

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Covered by
===== ======== ================================ ================================ ==================================
R2-1  major    2,000 nucleotide sequences of    A stream whose side store is     ``top_nucleotide_short_run``,
               length 1. The per-sequence side  full, or that has nothing to
               store fills, the next slot is    send, gets idle slots at its     ``top_<build>_long_then_short``
               never ready and the array hangs  sequence boundary while the      (one long sequence, then 2,100
                                                other stream continues           of length 1, and the reverse)
R2-2  major    Reset in the middle of a write   The specification makes the      ``top_protein_reset`` (joint reset
               burst with the memory side not   block's reset the reset of its   during an outstanding read burst
               reset: the memory takes the next AXI port, so the memory side     and during a write burst)
               job's data for the old burst     must be reset with it
R2-3  major    Two register-only completions on A register-only completion halts ``top_<build>_errors`` (two in a
               one queue in quick succession:   its queue until software writes  row on one queue)
               the first code is overwritten    ``RESUME``, and ``Q_STATUS``
               before the host reads it         keeps the code and descriptor
                                                index
R2-4  minor    Threshold 50 and scores 80, 40   Only hits enter the top-64 list, ``top_<build>_corners`` (all-
               and 0: the plan does not say     and a score of 0 is never a hit  negative matrix with threshold 0)
               whether the list takes non-hits,
               and a zero score has no end cell
               to trace from
R2-5  minor    Query ACGG against ATGG: two     End cell of lowest column, then  ``top_model_check`` (hand-worked
               starts score the same, and AA    lowest row. Start of highest     cells), ``top_protein_traceback_hits``
               against A has two end rows       column, then highest row         and the "ties" phase of the
                                                                                 traceback unit bench
===== ======== ================================ ================================ ==================================
