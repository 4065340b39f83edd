Design review
=============

The plan was reviewed twice before design work, by reviewers who had no part in
it and who worked concrete cases through it. The traceback engine was reviewed
again after each of its two revisions. Every fault that a reviewer could show is
listed below with the fix that is now in the design or the specification, and
with the test or run that checks it.

Make targets are named as in the Makefile. Top-level tests are named
``top_<build>_<test>``, where ``<build>`` stands for both builds, and are
described in the test plan, Tests. Measured figures are given once, in the
README, Measured results, so the runs that produce them are only named
here. Where a part of a fault is not checked yet, the row says so and gives the
reason.

First review
------------

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Checked by
===== ======== ================================ ================================ ==================================
DR-1  critical Nucleotide build, both strands,  Spill region keyed by sequence   ``top_nucleotide_strips``: queries
               a query of P+1 residues. The two position and strand, best        of P+1 and 2P+1 on both strands,
               strands of one sequence spill to record carried per strand, and   and a job of P+1 on both strands
               the same region and strip 1      the overflow check counts both   whose sequences are checked not to
               refills one strand from the                                       be their own reverse complement.
               other's boundary                                                  After each job, every strand's
                                                                                 spill region is compared word by
                                                                                 word with the model's row.
                                                                                 ``top_nucleotide_long_query`` runs
                                                                                 three strips on both strands
DR-2  critical Abort or SLVERR on a spill write Flush mode: on a job stop the    ``top_<build>_strips_errors``:
               while AW/W backpressure holds    array advances every cycle, its  SLVERR or DECERR on one spill
               the spill buffer full. The       outputs are discarded, unissued  write and one refill read, of a
               array cannot drain and every     bursts are dropped and issued    column and of a best record, every
               queue hangs                      ones complete                    spill write failing while AW and W
                                                                                 are held off 85% of the time, and
                                                                                 aborts in strips 0, 1 and 2 and
                                                                                 during a spill burst held by 90%
                                                                                 backpressure. A job on another
                                                                                 queue must complete after each.
                                                                                 ``top_<build>_abort`` aborts a
                                                                                 running job
DR-3  critical Every-hit traceback with about   The traceback engine reads its   ``top_<build>_traceback_many``
               200 hits. Requests queue on chip work list back from the result   (``TB_SEL`` 1) traces every hit of
               while tracebacks wait for the    ring after the pass              one job of short sequences, at
               pass, the queue fills and the                                     least 320 (322 to 337 over the
               array stops for good                                              three seeds of both builds), under
                                                                                 random memory latency, reordering
                                                                                 and backpressure. A traced job on
                                                                                 another queue must then complete.
                                                                                 ``top_<build>_traceback_hits`` and
                                                                                 ``top_<build>_traceback_list``
                                                                                 (64 traced) trace fewer, longer
                                                                                 pairs
DR-4  critical A saturated 1000 x 1000 protein  Traceback element on a skewed    ``make traceback_cycles``, in
               hit takes about 130,000 cycles   single-stream schedule, 32 cells ``make test``, fails above 100,000
               before the banded pass, over the per cycle, about 80,000 cycles   cycles for any of four 1000 x 1000
               100,000 target                   in all                           pairs, among them a saturated one
                                                                                 near the diagonal and one with
                                                                                 long gaps. It counts from the
                                                                                 first sequence read to the last
                                                                                 record's B response. The work list
                                                                                 read before it is printed but not
                                                                                 counted
DR-5  major    The array reports the end column Every traced pair gets the exact ``top_model_check`` compares the
               only, but the reverse pass needs forward pass, which gives the    traceback model with full matrices
               the end row                      end cell                         and, for tiny pairs, with every
                                                                                 alignment. The top-level traceback
                                                                                 tests (``top_<build>_traceback_*``)
                                                                                 and ``traceback_<build>`` compare
                                                                                 the score, start and end cells of
                                                                                 every transcript header with the
                                                                                 model, for saturated and
                                                                                 unsaturated pairs
DR-6  major    The completion write of a job is Issuing the completion write is  ``top_<build>_abort``: on a fixed
               issued and an abort arrives      the commit point, with a         schedule, aborts planned at every
               before its B. The job completes  specified window before AWVALID  cycle from 24 cycles before to 6
               a second time                                                     cycles after AWVALID of the
                                                                                 completion write, and at 32, 40
                                                                                 and 48 before. With random latency,
                                                                                 40 aborts 0 to 39 cycles after the
                                                                                 last record write is issued. Each
                                                                                 checks the code against the window
                                                                                 and ``Q_DONE`` again 200 cycles
                                                                                 later. Jobs rung in after an abort
                                                                                 must run normally
DR-7  major    2,000 W against 2,000 W scores   The engine saturates at its      The "limit" phase of
               62,000, and 16-bit rescoring     16-bit limit and flags the pair  ``traceback_<build>`` (2,000 x
               wraps                                                             2,000 for seed ``alder``),
                                                                                 ``top_<build>_traceback_limit``
                                                                                 (1,100 at the limit, 1,056 just
                                                                                 below it) and ``top_model_check``
                                                                                 for the model at 1,056 and 1,057
DR-8  major    Ring size 0, or SLVERR on the    Ring fields are checked first,   ``top_<build>_errors``: ring size
               descriptor fetch: the error      and such a job completes through 0, a misaligned ring, a ring end
               completion goes to a ring that   its queue registers only         past 2^48 and SLVERR on the
               does not exist                                                    descriptor read, each checked in
                                                                                 ``Q_STATUS``, ``IRQ_STATUS`` and
                                                                                 ``STATUS``, with no write into the
                                                                                 ring (for ring size 0, no write
                                                                                 where its slot 0 would be)
DR-9  major    Gap open 1, extend 10: a run of  Gap extend above gap open is a   ``top_<build>_errors``
               two insertions rescores to 29    bad descriptor                   (``GAP_EXT`` one above
               while the search found 38                                         ``GAP_OPEN`` ends with
                                                                                 ``BAD_DESCRIPTOR``)
DR-10 major    The nucleotide element counted   Element squeezed and measured    ``make element_area`` gives the
               with x1 cells is about 62 um^2   early, target kept               element's area before placement,
               before placement, against 60                                      and ``make place-nucleotide``
               after                                                             after placement (55.38 um^2). The
                                                                                 report fails on a negative setup
                                                                                 slack, and the area passes
DR-11 major    The protein array is about       Macros from about 1 kbit,        ``make area-protein`` fails when
               17,400 um^2, so everything else  single-stream traceback element, the array share before placement
               must stay under 9,400 um^2       every unit budgeted              is below 65%, and it fails today
                                                                                 (62.1%). ``make place-protein``
                                                                                 measures the placed share (60.35%,
                                                                                 failing)
DR-12 minor    Strip 0 reaches 50 at column 80  Each strip tracks from zero and  ``top_<build>_strips``: ties
               and strip 1 reaches 50 at column then merges by higher score,     between strip 0 and strip 1 and
               20. A strictly-greater update    then lower column                between strip 0 and strip 2, with
               seeded with the carried record                                    the later strip at the earlier
               keeps column 80                                                   column and the other way round.
                                                                                 ``top_model_check`` runs results
                                                                                 again in strips and merges them
DR-13 minor    Stream identity taken from clock Stream identity follows the      ``test_array`` (random stalls of
               parity: a one-cycle stall swaps  advance count                    odd and even length, counted), and
               A and B                                                           the memory's random backpressure
                                                                                 in the top-level tests
DR-14 minor    At length 100, 16 outstanding    Throughput is measured with read ``top_<build>_throughput_strips``
               reads cover only about 300       latency random up to 200 cycles  fails below 0.92 x P (2P query,
               cycles of latency                                                 lengths 100, 400 and 1,000,
                                                                                 reduced sets), and
                                                                                 ``top_<build>_throughput_full_<n>``
                                                                                 runs 2,000 sequences outside CI,
                                                                                 both with read latency random up
                                                                                 to 200 cycles
DR-15 minor    Step two as three compare-       Element i+1 merges H of element  ``make element_area`` (slack of a
               selects in series, up to 2.3 ns  i into the column maximum in its chain of four elements per build)
                                                step one                         and ``make timing-<build>``, where
                                                                                 every path of both synthesized
                                                                                 builds passes at the slow corner
                                                                                 before placement
===== ======== ================================ ================================ ==================================

Second review
-------------

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Checked by
===== ======== ================================ ================================ ==================================
R2-1  major    2,000 nucleotide sequences of    A stream whose side store is     ``top_nucleotide_short_run``
               length 1. The per-sequence side  full, or that has nothing to     (2,000 of length 1 on both
               store fills, the next slot is    send, gets idle slots at its     strands) and
               never ready and the array hangs  sequence boundary while the      ``top_<build>_long_then_short``
                                                other stream continues           (one long sequence, then 2,100 of
                                                                                 length 1, and the reverse)
R2-2  major    Reset in the middle of a write   The specification makes the      ``top_<build>_reset``: the block
               burst with the memory side not   block's reset the reset of its   and the memory are reset together
               reset: the memory takes the next AXI port, so the memory side     during an outstanding read burst
               job's data for the old burst     must be reset with it            and during a write burst, and a
                                                                                 job then runs correctly
R2-3  major    Two register-only completions on A register-only completion halts ``top_<build>_errors``: two in a
               one queue in quick succession:   its queue until software writes  row on one queue, each code read
               the first code is overwritten    ``RESUME``, and ``Q_STATUS``     from ``Q_STATUS`` before the
               before the host reads it         keeps the code and descriptor    resume that lets the next job run
                                                index
R2-4  minor    Threshold 50 and scores 80, 40   Only hits enter the top-64 list, ``top_<build>_corners`` (every
               and 0: the plan does not say     and a score of 0 is never a hit  score negative, threshold 0, no
               whether the list takes non-hits,                                  hit and no list entry), and every
               and a zero score has no end cell                                  test's list records against the
               to trace from                                                     model
R2-5  minor    Query ACGG against ATGG: two     End cell of lowest column, then  ``top_model_check`` (hand-worked
               starts score the same, and AA    lowest row. Start of highest     cells),
               against A has two end rows       column, then highest row         ``top_<build>_traceback_hits`` and
                                                                                 the "ties" phase of
                                                                                 ``traceback_<build>``
===== ======== ================================ ================================ ==================================

Review of the revised traceback engine
--------------------------------------

The traceback engine was revised to borrow the protein rows of array elements
0 to 31, to allow a one-step element, and to make strip switches cheaper, with
new area and cycle budgets. The revised plan was reviewed in the same way.

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Checked by
===== ======== ================================ ================================ ==================================
DR-16 major    One-step element on a 1000 x     The two-step single-stream       ``make element_area`` (slack of a
               1000 pair: F, E and H all form   element stays, which finishes    chain of four traceback elements
               in one cycle, about 2.5 ns       one cell per advance             per build) and ``make
               against 1.739 ns                                                  timing-protein``, where every
                                                                                 path passes
DR-17 major    Borrowed row: the column code    Array element e selects a stage  ``make timing-protein`` (every
               goes from traceback element e    ahead by the code held in        path passes, the select paths
               through the array's select and   element e-1, and the score is    among them), ``test_array`` (selects of
               back into its add and compare in registered in the traceback      elements 0 to 31 against the
               one cycle, about 2.4 ns          element                          bench's rows) and
                                                                                 ``top_protein_traceback_then_search``.
                                                                                 ``make pnr-protein-small`` times
                                                                                 the array's side after routing,
                                                                                 where the select from
                                                                                 ``tb_sel_i`` misses setup because
                                                                                 its two port budgets add up to
                                                                                 more than the period (README,
                                                                                 Known issues)
DR-18 major    Banded pass of a 1000 x 1000     The strip's bottom row stays on  ``make traceback_cycles``, with
               pair: every strip's top row goes chip in a 1R1W buffer of 128     read latency random up to 200
               through the scratch area, 200 to beats when it fits, and only     cycles, prints the banded pass and
               400 cycles per strip, and the    longer rows use the scratch area its reruns. It fails only on the
               total can pass 100,000                                            100,000-cycle total, so the budget
                                                                                 of 12,000 cycles for the banded
                                                                                 pass is reported and not checked.
                                                                                 ``top_<build>_traceback_band_latency``
                                                                                 runs banded passes over several
                                                                                 strips with every read at 200
                                                                                 cycles
===== ======== ================================ ================================ ==================================

Review of the banded pass and the array share
---------------------------------------------

The traceback engine was revised again to take the band as a column window per
strip, to rerun the banded pass from checkpoints, to walk once per pair and to
meet the protein array share. The revised plan was reviewed in the same way.

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Checked by
===== ======== ================================ ================================ ==================================
DR-19 major    Protein build with 110 um^2      Budget the engine's control at   ``make element_area`` (the
               traceback elements and the       about 1,500 um^2 and name its    element), ``make engine_timing``
               engine's control of about 3,000  cuts by submodule, the other     (the engine by submodule) and
               um^2: the engine is about 6,500  units at their budgets, and      ``make synth-protein
               um^2, and the array share stays  shrink the macros that the       area-protein`` (the share before
               near 61% even with every other   checkpoints and the single walk  placement). ``make place-protein``
               unit at its budget               allow                            measures the share after placement
                                                                                 (60.35%, failing)
DR-20 major    L = 512, alignment from (1, 1)   Scratch need of B + C x R, with  Every seed of
               to (502, 512): two windows, so   C the checkpoint strips, checked ``traceback_<build>`` (a 64 x
               a checkpoint row goes to the     after the reverse pass and       1,114 pair of two windows with a
               scratch area while the need was  before the first checkpoint      scratch area one page short of
               stated as 8 x L, and the job     write                            the need and exactly at it),
               ends with SPILL_OVERFLOW or                                       ``traceback_seek`` (the strip walk
               writes past the area                                              that counts C, against the
                                                                                 specification's formula) and
                                                                                 ``top_<build>_traceback_scratch_need``
DR-21 major    1000 x 1000 pair from (501, 1)   Band strips wider than the row   ``make traceback_cycles`` with the
               to (1000, 1000): windows of      buffer use the full passes'      widest band of a 1000 x 1000
               about 564 columns go wholly      split, the first 128 beats on    pair, read latency random up to
               through the scratch area at 200  chip and the rest read ahead     200 cycles, failing above 100,000
               to 400 cycles a strip switch,    from the boundary area
               about 106,000 cycles in all
DR-22 major    A transcript of more than 512    One walk per pair. Operation     ``make traceback_cycles`` with a
               runs: a second walk recomputes   records go out as they fill, and 1000 x 1000 pair of 799 runs,
               every window, 103,000 to         the header last into a slot      every seed of
               112,000 cycles for a 1000 x      reserved for it ahead of them.   ``traceback_<build>`` (header and
               1000 pair                        The run RAM goes                 every record of that pair) and
                                                                                 ``top_<build>_traceback_long_transcript``
DR-23 major    A rerun from a checkpoint that   The checkpoint is the whole      ``make traceback_windows``: bands
               holds only the window's columns: bottom row of the strip above,   of 20 and 21 windows with strips
               the cell at the window's edge    which the checkpoint strip takes narrower and wider than a window,
               takes its diagonal from the      as its top row in every run      and two pairs whose path follows
               column beyond it, which the                                       the band's edge across checkpoint
               rerun sets to the floor, so the                                   strips. Every rerun write is
               walk follows bits that do not                                     compared with the first run's
               score S                                                           word for the same cells
===== ======== ================================ ================================ ==================================

Review of packed queries
------------------------

Packed queries were reviewed in the same way before any of their units was
built. The tests and runs that check each fix are named below. The tests run
in ``make test``, and the README's results give the runs.

===== ======== ================================ ================================ ==================================
Id    Severity Failing case                     Fix                              Checked by
===== ======== ================================ ================================ ==================================
DR-24 serious  Protein build, eight 16-residue  The tap merges the H of the      ``top_<build>_packed_group_end``,
               queries, a sequence equal to     group's last element (where that 3 seeds in each build in make
               query 0 and +5 on the matrix     row is active) into the column   test: queries of exactly G and 2G
               diagonal. The column maximum     maximum before it compares with  residues (3G in the protein build
               leaving element 15 covers rows 0 the sequence's best. Two         when saturated) whose best cell
               to 14, because element 16 would  compares per tap, in the budget  lies in their last row,
               merge H of element 15 but the                                     unsaturated and saturated, against
               entry gate zeroes it. The tap                                     the model, and each run alone as
               finds 75 at column 15 where the                                   an unpacked job with its records
               query alone gives 80 at column                                    compared
               16, and a 1023 reached only in
               the last row loses its flag.
               Every query of a multiple of G
               residues that ends before group
               7 is wrong
DR-25 serious  Length-1 sequences back to back. The side store never stalls the  ``top_<build>_packed_short_run``,
               If a full side store stalled the advance. A stream whose side     3 seeds in each build in make
               advance, no entry could retire,  store is full at a sequence      test: packed and unpacked jobs of
               because the results it owes need boundary gets idle slots, as in  length-1 sequences with AW, W and
               slots to move down the array,    release 1.0, so the array moves  B held back, every result a hit
               and the array hangs              and the owed results drain. Only record checked once, under the
                                                the tap FIFOs push back through  progress watchdog, and
                                                the advance, with a room decoded ``test_array``
                                                from each tap's own count        (``packed_short_rate``, length-1
                                                register. A third FIFO entry     sequences back to back with every
                                                takes the push already in        tap result taken at once and no
                                                flight, so a tap whose results   advance held by the taps)
                                                are taken in every cycle never
                                                holds the array
DR-26 serious  Protein share on the plan's      Taps and entry gates are array   ``make synth-<build>
               figures: taps of about 70 um^2   cells, in the array unit and     area-<build>`` and ``make
               each and about 540 flops of      outside the element. The list's  place-<build>`` before and after
               per-query list state in the hit  last entry is its heap root in   the feature, with the feature's
               filter. Counted outside the      the RAM, so only thresholds and  cells by unit. After the first
               array, the feature takes the     counts are flops. Everything     area pass the share went from
               protein share from about 65% to  added outside the array is       61.9% to 61.7% (protein) and from
               63.2% on the budget, and lower   budgeted at 300 um^2 in all, and 72.3% to 71.9% (nucleotide) before
               on the design as built           the protein share must not fall  placement, and from 60.22% to
                                                below its release 1.0 figure     59.70% and from 71.00% to 70.46%
                                                                                 after it, with about 530 and 555
                                                                                 um^2 added outside the array.
                                                                                 After the second pass of cuts the
                                                                                 share goes from 61.9% to
                                                                                 62.2% (protein) and from 72.33% to
                                                                                 72.26% (nucleotide) before
                                                                                 placement, and from 60.22% to
                                                                                 60.02% and from 71.00% to 70.56%
                                                                                 after it, with 431 and 393 um^2
                                                                                 added outside the array against
                                                                                 300, still a miss (README, Known
                                                                                 issues)
DR-27 serious  Eight 16-residue protein         The result writer merges records ``top_<build>_packed_throughput_full_<len>``,
               queries, threshold 1, 2,000      for consecutive ring slots into  with a typical threshold and with
               sequences of length 100, write   bursts of up to 16 beats that    threshold 1 and read and write
               responses after 200 cycles. That never cross 4 KB, issued when    latency random up to 200 cycles,
               is 8 hit records per 100 cycles, full, after a short idle time or at least 0.932 in every run on the
               and one burst per record with 8  at the end of the pass           first seed (README), and ``make
               writes outstanding carries 4, so                                  test_result_writer``, which
               the array runs at about half                                      passes, with merged bursts cut at
               rate. Draining 512 list records                                   a 4 KB page and at the ring's last
               adds about 12,800 cycles                                          slot (jobs ``page_cut``,
                                                                                 ``ring_end``, ``page_ring_end``
                                                                                 and ``ring_end_at_page``)
DR-28 minor    The plan gave 16 results per 100 Figures corrected. The budget    ``top_<build>_packed_throughput_full_100``
               cycles with both strands and at  holds, with about 104 RAM        in both builds (0.932 to 0.974)
               most 512 list insertions. A pair cycles per 100 cycles during     and
               of strands takes as long as a    the first fill and under 1%      ``top_nucleotide_packed_throughput_both_full_100``
               pair of sequences, so it is 8    after it                         (0.987 and 0.964)
               per 100 cycles, and a random
               order gives about 64 x (1 +
               ln(n/64)) insertions per list,
               about 2,250 in all at n = 2,000
DR-29 minor    The drain at the end of the job  Stated in the budget. List       ``top_<build>_packed_throughput_full_<len>``,
               grows from 64 to 512 heap pops   records leave through the merged counting over the whole job, the
               of 12 to 18 cycles, 6,000 to     bursts as they are popped, so    drain included
               9,000 cycles, 3 to 4.5% of a     the writes overlap the drain
               length-100 pass when the
               counters span the job
===== ======== ================================ ================================ ==================================
