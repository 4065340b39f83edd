Ulva-SWA architecture
=====================

The query sits in a linear array of P processing elements, one query residue per
element, and database residues stream past it along the anti-diagonal
wavefront of the Smith-Waterman matrix. This is the organization of Fast
Sequence Database Search Using Intra-Sequence Parallelized Smith-Waterman
Algorithm (sections 3 to 5), with two changes. The full m-by-n array of the
paper becomes a linear array that runs a long query in strips of P rows, and
two independent database streams share the array so that the paper's two-step
element finishes one cell every cycle.

What software sees is in ``interface.rst``. This document explains how the block
is built and why.

Units
-----

.. code-block:: text

        APB                                               AXI4 manager
         |                                                     |
     +-------+  queue cfg   +-------+  descriptors      +-----------+
     | regs  |------------->|  cmd  |<----------------->|           |
     +-------+<-------------+-------+                   |           |
         |       job end        | job cfg, start/done    |           |
        irq       +-------------+---------+----------+  |   dma     |
                  |             |         |          |  |           |
             +---------+  +-----------+   |          |  |           |
             | profile |  | db_stream |<--+----------+--|           |
             +---------+  +-----------+   |          |  |           |
                  | rows     | residues   |          |  |           |
                  v          v            |          |  |           |
             +--------------------+  +----------+    |  |           |
             |       array        |<-| boundary |<---+--|  spill,   |
             +--------------------+->|          |       |  refill   |
                                     +----------+       |           |
                                          | results     |           |
                                     +------------+     |           |
                                     | hit_filter |     |           |
                                     +------------+     |           |
                                          | records     |           |
                                     +---------------+  |           |
                                     | result_writer |--|           |
                                     +---------------+  +-----------+

=================== ===================== =====================================================
Unit                Module                Job
=================== ===================== =====================================================
Registers           ``uv_regs``           APB4 registers, doorbells, abort, status, error
                                          capture, interrupt, performance counters
Command processor   ``uv_cmd``            Queue arbitration, descriptor fetch and checks, the
                                          job sequence, abort and job stop
DMA                 ``uv_dma``            The only AXI4 manager, with read and write client
                                          ports
Database streamer   ``uv_db_stream``      Segment list walk, header parsing, residue unpacking,
                                          pairing into streams A and B, reverse complement
Profile loader      ``uv_profile``        Matrix store, query strip fetch, row build and shift,
                                          score look-up for the traceback
Alignment array     ``uv_array``,         P elements, two interleaved streams, 10-bit
                    ``uv_array_pe``       saturating scores
Boundary manager    ``uv_boundary``       Array input and output, advance enable, per-sequence
                                          best score, spill and refill, flush
Hit filter          ``uv_hit_filter``     Threshold, saturation flag, top-64 heap
Result writer       ``uv_result_writer``  Records and completion entry into the result ring
Traceback engine    ``uv_traceback``,     Work list read-back, three passes per traced pair on
                    ``uv_tb_pe``          32 elements with 16-bit scores, transcript records
=================== ===================== =====================================================

Shared types live in ``uv_pkg``: widths, codes, the memory layouts as packed
structs, and one struct per inter-unit bundle. Small FIFOs use ``uv_fifo``,
RAMs go through ``uv_ram_1p`` and ``uv_ram_1r1w``, and every clock gate is a
``uv_clock_gate``. Every inter-unit handshake is valid/ready unless it is a
one-cycle start or done pulse, and every handshake carries the stability
assertions of ``uv_assert.svh``.

A job
-----

The command processor picks the lowest-numbered queue that has work, reads the
64-byte descriptor in one 4-beat burst and checks it. A descriptor with a bad
result ring cannot be completed through the ring, so it completes through the
queue's registers and halts that queue until software resumes it. A halted queue
keeps each failure visible, because otherwise a second failure on the same
queue could overwrite the first before the host reads it.

A job with a usable ring starts. The command processor holds the job's
configuration (``uv_job_cfg_t``) stable for the whole job and broadcasts it to
every unit. For each strip it asks the profile loader to load the strip's rows
and then starts a database pass in the streamer and the boundary manager. After
the last strip the hit filter writes the top-64 list and, once every earlier
write has its B response, the result writer writes the completion entry. The
handshake on that request is the commit point of the job.

Any unit can stop the job by reporting an error. The command processor then
raises ``job_stop``. Every unit stops issuing requests, takes the data and
responses of what it already issued, drops its state and reports idle. The
boundary manager flushes the array by advancing it every cycle until every valid
slot has left. When all units are idle, the completion entry is written with the
error code and zero records.

Alignment array
---------------

Element i of a strip holds query row i. A slot travels from element 0 to element
P-1 and carries one database column of one stream: the residue code, H and F of
the row above, the running column maximum, the first-of-sequence tag and, in
the protein build, a valid tag. Each element does the two-step update of the paper: E, F and the diagonal
term in step one, and H in step two. While stream A is in step one of an
element, stream B is in step two, so every element finishes one cell per
advance, and a slot takes 2P advances to cross the array.

Which stream a slot belongs to follows from the parity of the advance count,
never from the clock. In the element every register loads on every advance, and
the per-stream values pass through pairs of registers in turn, so after an odd
number of advances the registers of stream A hold what those of stream B held
before. The datapath needs no stream select at all, and a stall of any length
keeps A and B apart. A toggle per element in its gated clock domain exists in
simulation only, where an assertion checks it against the advance count.

Each element keeps, per stream, its own H and E of the previous column and the
diagonal H. A first-of-sequence tag makes the element use zero for all three, so
a new sequence can follow the previous one on the next slot with no bubble and
nothing crosses from one sequence to the next.

Scores are unsigned 10-bit. E, F and the diagonal term are floored at zero and H
is clamped at 1023. Because H already takes the maximum with zero, the floors
change no H, and because the clamp only lowers values, a best score below 1023
is exact and a best of 1023 means the true best is 1023 or more. The saturation
flag is simply ``best == 1023``.

The column maximum of element i is merged in element i+1's step one, where H of
element i arrives registered, and the last element merges its own H before the
slot leaves the array. Step two then stays a single three-way maximum
with the clamp, which keeps the element's longest path to one subtract, one
compare-select level and the clamp. Elements past the end of the query in the
last strip hold an inactive row and pass the column maximum through.

The whole array moves on one advance enable. The boundary manager computes it a
cycle ahead and registers it, and it drives one clock gate per element. An enable
mux on every array flop would cost about a quarter of a nucleotide element, so
the clock gate is the stall mechanism and the array's datapath flops have no
enable. The row registers form their own shift chain from element 0 to element
P-1 on a separate clock gate, so loading a strip's rows needs no mux either.

Idle slots and reset
~~~~~~~~~~~~~~~~~~~~

In the protein build each element carries the valid tag of both its slots, and
only these two flops are reset, so the array holds no valid slot after a reset.
The nucleotide build carries no valid tag in the elements. An idle slot enters
element 0 with code 7, which a valid slot never has, and ``uv_array`` takes
``slot_o.valid`` from the code leaving element P-1. The codes out of element P-1
are unknown until the first slot sent after reset arrives, and because a slot
leaves exactly 2P advances after it entered, a reset counter of the advances
since reset holds ``slot_o.valid`` low until then. That counter has 11 flops,
in place of the 1,024 reset flops of the element tags. A nucleotide row
past the end of the query is shifted in as code 7 as well, in place of the row's
active bit.

In both builds every other array flop starts unknown, so before the first pass
after a reset the boundary manager advances the array 2P times with idle slots,
and from then on every slot in the array is one it sent.

Element arithmetic
~~~~~~~~~~~~~~~~~~

The element has four carry chains (H minus gap open, E and F minus gap extend,
and the diagonal add) and five compares (E, F, the column maximum and the two of
step two). They are built from the library's full-adder, half-adder and
inverting majority cells, which take far less area than the mapper's own gates
for the same logic. The wrappers ``uv_full_adder``, ``uv_half_adder``
and ``uv_majority`` instantiate the ASAP7 cells when ``UV_ASAP7_MACROS`` is
defined, as it is in the flow and in the element area script, and otherwise hold
a behavioural model for lint and simulation. ``uv_ripple_subtract`` and
``uv_ripple_compare`` chain them. Above the 6-bit gap costs only a borrow
ripples, so those bits take a half adder or two gates instead of a full adder.

The cells invert their outputs. A chain therefore takes its operands with
alternate bits inverted, and then no inverter sits between two bits. We keep
every score that meets a cell in one of two codings, odd bits inverted or even
bits inverted. The library flop has only an inverted output, so a register can
hold either coding for free, and each register holds the one that puts its
output straight on the cell pin or the next register that reads it. The links
carry the codings below, and ``uv_array`` converts at both ends of the chain.
For example, H of 5 (``0000000101``) travels with its even bits inverted as
``0101010000``.

=================================== =====================================
Link or constant                    Coding
=================================== =====================================
``h``, ``f``                        even bits inverted
``h_open``                          odd bits inverted, plain borrow on top
``h_open_inv``                      even bits inverted
``col_max``                         odd bits inverted
``code``, ``first``                 plain
gap costs, scores and protein rows  odd bits inverted
=================================== =====================================

A compare wants its two operands in opposite codings and a select wants them in
the same one, so every compare-select pair pays one inverter per bit somewhere.
H minus gap open is inverted once in the element that forms it and travels in
both codings, which serves the E pair of that element and the F pair of the
next one.

Element area and timing
~~~~~~~~~~~~~~~~~~~~~~~

``make element_area`` maps one element of each build with Yosys, the ASAP7
slow-corner Liberty and the flow's settings, and times a chain of four elements
with OpenSTA at 575 MHz. The clock is ideal and there are no wires, so both
figures are before placement. The slack below is for register to register paths,
which is what the elements see inside the array.

=============================== ============ ============ ===========================
Figure                          Protein      Nucleotide   Target
=============================== ============ ============ ===========================
Element area before placement   140.33 um^2  58.86 um^2   180 and 60 um^2 after
                                                          placement
Worst setup slack, register to  438.5 ps     425.2 ps     0 ps or more
register
=============================== ============ ============ ===========================

The nucleotide element holds 111 flops (32.37 um^2), which the two-step,
two-stream scheme needs, and 26.5 um^2 of logic. The worst path is step two of the
last element, whose own column maximum merge follows the three-way maximum.

The same target maps one traceback element (``uv_tb_pe``) of each build and
times a chain of four of them. A column slot carries only what the next element
reads: the residue code, the band as the first element inside it and the one
past the last, H, F and the column's best diagonal term with its element. The
sweep counts the column of the slot leaving element 31 as the entering column
less 64, and an empty slot leaves with the element's H register, which the next
element ignores. The datapath flops are clocked through an advance gate per
element and the rows through one row gate, as in the array.

=============================== ============ ============
Traceback element               Protein      Nucleotide
=============================== ============ ============
Area before placement           299.66 um^2  211.19 um^2
Flops                           374          181
Worst setup slack, register to  613.1 ps     618.1 ps
register
=============================== ============ ============

A protein row is 32 entries of 6 bits with a 32-to-1 select on the database
residue. A nucleotide row is just the 3-bit query code, and the score is picked
from the job's match, mismatch and N scores held at the array edge. Rows are not
double-buffered, so the array drains before the next strip's rows shift in.

Streams and flow control
------------------------

The streamer assigns each sequence to stream A or B, the one whose assigned
residues end first, A on a tie. Both streams advance together, so this schedule
depends only on the lengths. In the nucleotide build with both strands selected,
stream A carries a sequence and stream B its reverse complement, read backward
from memory, so the two end together.

One slot enters the array per advance, from stream A and B in turn. The array
advances when the stream whose turn it is has its next slot ready and the output
side has room for the slot that leaves. Inside a sequence a missing residue
stalls the array. Between sequences a stream that has nothing to send gets an
idle slot instead, because the first-of-sequence tag restarts the element's
state and a gap there changes no score. This matters when one stream waits for
a sequence that the streamer can only parse after many sequences of the other
stream, which would otherwise never drain. Everything behind the array (spill writes, the hit filter, the
result writer and AXI backpressure) pushes back only through the advance enable,
and nothing behind the array waits for the database pass to end.

A slot does not carry its sequence's index, length or addresses. The boundary
manager keeps those in a side store per stream, from the time it takes the
sequence info from the streamer, ahead of the residues, to the sequence's last
slot leaving element P-1. With very short
sequences the array can hold up to 2P different sequences, far more than the
side store's 32 entries per stream. When a stream's side store is full at a
sequence boundary, that stream gets idle slots while the other continues, so a
run of short sequences slows down instead of hanging the array.

Strips
------

A query of m residues runs in ceil(m/P) strips. For each strip the profile
loader shifts in the rows and the streamer walks the whole database again. The
last element's H and F of every column form the boundary that the next strip
needs above its first row. In every strip but the last, the boundary manager
spills it to memory, and in every strip but the first it refills element 0 from
the previous spill. The spill address of a sequence follows from its position in
the job and its strand, not from the stream it ran in. The forward and reverse
strands of one sequence run side by side in streams A and B, and keying by
strand keeps them from sharing a region. The streamer checks each region against
the area as it pairs the sequence, before any of its columns can be spilled.

Each sequence's best score and end column are carried in the same spill region.
At the output, the boundary manager tracks the column maximum of each sequence
from zero in every strip and merges it with the carried record by higher score,
then lower column. A tie across strips therefore keeps the lower column, as a
single pass would. Take a sequence that reaches 50 at column 80 in strip 0 and 50
at column 20 in strip 1. Strip 1 tracks 50 at column 20 on its own, the merge
sees a tie and keeps column 20. Only the last strip sends results to the hit
filter.

Spill
~~~~~

The spill writer (``uv_boundary_spill``) packs the columns of each stream four
to a 16-byte beat as they leave element P-1, in the memory layout of the
specification. After a sequence's last column the merged record follows as the
region's last beat. Beats wait in a 32-beat RAM per stream, and a burst is cut
at 16 beats, at a 4 KB page and at the region end. Bursts of the two streams go
to the DMA one at a time, and a burst is copied whole into the DMA's staging
before its request is queued.

The spill writer has no way to refuse a column, so it lowers the output side's
room signal while a stream's RAM has fewer than 8 free beats or its burst list
fewer than 6 free entries. That covers every slot already on its way out of the
array. AW, W or B backpressure therefore fills the RAMs and then holds the array
through the registered advance enable, and no column is lost or written twice.

Refill
~~~~~~

The streamer hands each sequence info to the boundary manager ahead of its
residues, up to four sequences per stream. In a refill strip the refill reader
(``uv_boundary_refill``) takes the spill region of each of them and reads it
ahead of the array, first the one-beat record at the region's end, then the
column beats in bursts of up to 16. Landing room is reserved per stream before a
request goes out (64 column beats and 4 records per stream), so returning data
is always taken and a stalled stream never blocks the other. The input side
takes H and F for each column from a two-beat prefetch in front of the RAM, and
the record when the sequence's first column enters. The record then waits in a
store beside the side store until the sequence's last column leaves the array.

Inside a sequence a missing column beat stalls the array like a missing residue.
At a sequence boundary the stream gets idle slots until the record and the first
column beat are there.

Refill reads of a strip start only after every spill write of the previous strip
has its B response, because AXI gives no order between reads and writes. A strip
switch costs the drain (2P advances), the row load (P cycles) and the first
refill latency.

Errors and job stop
~~~~~~~~~~~~~~~~~~~

SLVERR or DECERR on a spill write or a refill read, records included, stops the
job with ``BUS_ERROR`` and client 8 (spill) or 5 (refill). On a job stop the
array is flushed as in any other stop: it advances every cycle and what leaves
it is dropped. The spill writer drops every burst it has not started. A burst
that has started is finished and its request is issued, because the DMA's
staging cannot be flushed. The refill reader issues nothing more, and the data
of issued reads is taken and dropped. The unit reports idle once every issued
burst has completed.

DMA
---

Each client has one fixed AXI ID, so a client's data returns in order while the
memory may reorder between clients. Reads reserve landing space for the whole
burst before AR is issued, and writes have their whole burst staged before AW is
issued. Neither channel can then block the other or wait on a slow client. The
DMA counts outstanding bursts against the limits of 16 reads and 8 writes. An
error response is passed back to the client with the data or the B response, and
every issued burst always completes.

Every ready the DMA gives a client comes from a register, and no client input
reaches the room or staging arithmetic. The DMA registers each client's request
valid and length, a registered request that fits wins the round-robin, and the
winner sees ready in the next cycle. The handshake rules keep the request valid
and unchanged from the cycle it was registered until ready, so the offer is
always taken. A lone client can therefore have a burst accepted every third
cycle. Write data is offered without the extra register, and a client that
pushed in the last cycle stays a candidate, so a lone client still streams one
beat per cycle.

The read landing RAM holds 256 beats of 128 bits in regions of fixed size, one
per client. Room is held from the offer until the beat leaves the RAM, so a
region must cover the client's rate times the read latency and the DMA's own
pipeline (about 210 cycles), plus one 16-beat burst, because the next burst
waits for room for all of it. The rates below are for one advance per cycle.

=============== ======= ==============================================
Client          Beats   Reason
=============== ======= ==============================================
command         16      one 4-beat descriptor burst at a time, any
                        burst length fits
profile         32      two 16-beat matrix bursts in flight on the
                        strip switch path
stream headers  32      whole records, 0.08 beat per cycle at length
                        100 (protein): 17 + 16
stream A, B     32      1/32 beat per cycle (protein) needs 7 + 16,
                        the DMA unit bench asks 1/8
refill          64      1/4 beat per cycle: 52 + 16
traceback read  48      the rest of the second macro row
=============== ======= ==============================================

The RAM is two rows of two 128 x 64 macros, and the two tag bits of each beat
(last and error) stay in flops. A RAM of 128 beats would save two macros, but
the clients of a database pass alone need about 180 beats.

Hit filter and result writer
----------------------------

The hit filter receives one final result per sequence and strand. A result at or
above the threshold and above zero is a hit. Its record goes to the result writer
at once and it is offered to the top-64 list, a binary min-heap in a single-port
RAM with the worst entry at the root. An insertion is a bounded walk of six
levels. Results arrive about one per 50 cycles in normal searches, and an input
FIFO with backpressure to the advance enable covers bursts of short sequences.
At the end of the database pass the heap is popped worst first, and each record
carries its rank.

The result writer owns the running job's result ring. Records go to consecutive
slots from slot 1, and the completion entry goes to slot 0 only after every
record write has its B response.

Traceback engine
----------------

The traceback engine starts after the top-64 list is written. It notes how
many records the result writer has placed, waits until their writes have their
B responses, and reads slots 1 and up back from the ring. Every hit record
(``TB_SEL`` 1) or list record (``TB_SEL`` 2) names a pair to trace, and the
engine handles one pair at a time. Its own records go to the result writer in
the slots behind the work list, so it never reads them back.

A pair is recomputed exactly in three passes over one chain of 32 elements
(``uv_tb_pe``), each holding one query row with 16-bit signed scores. The
elements run the same two-step schedule as the array with a single stream:
element e takes column j on advance j + 2e, step one (F, the diagonal term and
their maximum) of column j + 1 runs beside step two (E and H) of column j, and
the chain finishes 32 cells per advance. A query longer than 32 runs in strips,
and the chain drains (64 advances) and loads the next 32 rows (32 cycles)
between strips. For a 1000 x 1000 pair a pass is therefore about 32 x 1,100
cycles.

=========== ================================ =========================================
Pass        Rectangle and scores             Result
=========== ================================ =========================================
Forward     the whole pair, local (floor 0)  exact score S and end cell (ie, je)
Reverse     rows ie down to 1, columns je    start cell (is, js)
            down to 1, anchored at (ie, je)
Banded      rows ie down to is, columns je   ``BAND``, and direction bits for the walk
            down to js, inside the band
=========== ================================ =========================================

Each pass tracks the largest diagonal term H(i-1, j-1) + w with its lowest
column and then lowest row. In the forward pass that is exactly the end cell
of the specification, because the cell of lowest column holding S is always
reached on the diagonal. The reverse pass counts rows and columns backward from
the end cell, so the same rule picks the start of highest column and then
highest row. The anchored passes start from zero at the corner beyond the end
cell and from a floor of -16384 everywhere else, and they apply that floor
where the forward pass applies zero. A cell on a path that scores S never
drops below -63, and nothing that starts from the floor can climb back to S,
so the floor changes no result. If the forward pass reaches 32767, the pair
gets ``LIMIT`` and the other two passes are skipped.

The banded pass runs backward as well, over the band only. Each strip covers
just the columns where the band meets its rows, and a cell outside the band is
held at the floor. If its best diagonal term is not S, the optimal alignment
leaves the band and the header gets ``BAND``. Otherwise the walk starts at the
start cell and follows the direction bits (the source of H, and whether E and F
extend or open) toward the end cell, so the runs come out in the order of the
transcript. The counting walk keeps its runs in a run RAM of 2,048 entries, the
header with ``OPS`` is sent, and the operation records are then sent from the
run RAM. A transcript with more runs is sent by a second walk.

Direction bits
~~~~~~~~~~~~~~

Every advance of the banded pass writes one 128-bit word with the direction
bits of all 32 elements into a RAM of 2,048 words, so element e of column j in
a strip sits in word j - first column + 2e + 2 of that strip. The walk only
ever moves to lower words. A band of more than 2,048 words is kept in
windows: the first run of the pass leaves the top window in the RAM, and when
the walk drops below the window, the pass is run again up to the next window
down and stops there. The cost grows with the square of the number of windows,
but no pair is refused for its length.

A rerun that stops early drops the reads it has fetched ahead. A read request
that is on offer at that moment still goes out, because a DMA client cannot
withdraw a request, and its beats are dropped as they land. The stream takes no
new command until that request is accepted, which keeps the next pass from
reading the old command's beats.

Scratch area and reads
~~~~~~~~~~~~~~~~~~~~~~

The bottom row of every strip (H and F, 4 bytes per column) is written to the
scratch area at offset 4j and read back as the top row of the next strip. A
strip's reads may start before the previous strip has finished, but only up to
the last of its writes that has its B response, because AXI gives no order
between reads and writes. The scratch check uses the specification's 8 x L
bytes rounded up to 4 KB, although a pass needs only 4 x (L + 1).

All reads use the traceback read client. The query rows, the residues and the
boundary rows of the next strip are fetched ahead by three read streams with
landing RAMs, and a fourth stream reads the work list. Each stream reserves
room for a whole burst before its request goes out, and the order of issue
tells whose data returns. Residues of a reverse pass and of the reverse strand
are read in descending bursts, and each landed burst is read back to front.

Errors and stop
~~~~~~~~~~~~~~~

A read or write that gets SLVERR or DECERR, and a pair whose scratch need is
larger than the scratch area, is reported once to the command processor, which
then stops the job. Under ``job_stop`` the engine keeps a request that is on
offer until it is taken, takes every beat and response still due, writes the
beats of boundary bursts that are complete, and drops everything else. It
never pulses done for a stopped job.

Reset
-----

``rst_ni`` goes through ``uv_reset_sync``, so it asserts at once and releases on
the second clock edge. Control state is reset. Datapath registers in the array
and the buffers are not, because a reset flop costs 30% more area and their
values are never used before they are written. The AXI port is reset with the
block, so the system must reset the memory side at the same time.

RAMs
----

Arrays over 4,096 bits go to ASAP7 macros through the RAM wrappers, and buffers
from about 1 kbit up do too where a macro shape fits, because flops cost about ten
times the area of a small macro. The wrappers contain behavioural models for
simulation and tile the fixed macro shapes for synthesis.

Budgets
-------

================ ======================================= ==========================================
Target           Figure                                  Basis
================ ======================================= ==========================================
Throughput       at least 0.92 x P cell updates per      both streams full on every advance, back
                 cycle for a 2P-residue query against    to back sequences, two strip switches of
                 2,000 sequences of 100 to 1,000         about 3P cycles each, reads covering
                 residues                                about 300 cycles of memory latency
Element area     at most 180 um^2 (protein) and 60 um^2  nucleotide: about 113 flops, four 10-bit
                 (nucleotide) after placement            subtracts, the diagonal add, five
                                                         compare-selects; protein adds 192 row
                                                         flops and a 32-to-1 select
Array share      at least 65% of standard-cell area      protein array about 17,400 um^2, so the
                                                         rest must stay under about 9,400 um^2
Traceback        a 1000 x 1000 transcript within         three passes at 32 cells per cycle, about
                 100,000 cycles                          80,000 cycles in all
Clock            575 MHz at the slow corner              10-bit array steps; the traceback's loop
                                                         step is two 16-bit subtracts and a select
================ ======================================= ==========================================

Measured area and timing
------------------------

``make synth-<build>`` runs the OpenROAD flow's synthesis with every unit under
the top kept as its own module, so each standard cell belongs to exactly one
unit. Hierarchical optimization still removes logic behind tied-off ports across
unit boundaries. ``make area-<build>`` sums the library cell areas per unit, with
macros apart, and ``make timing-<build>`` times the netlist with OpenSTA at the
slow corner (ASAP7 SS libraries and the macro models) against the 575 MHz clock
of the constraint file. The figures below are for the design as it is now, with
strips, the traceback engine and the per-group advance registers.

Timing is before placement. Clocks are ideal, nets have no wire load, and the
reset synchronizer and the asynchronous reset pins are left out because the
reset net is not buffered yet.

Standard-cell and macro area in um^2, from ``make area-protein`` and ``make
area-nucleotide``:

================== ================= ============== ==================== =================
Unit               Protein std cells Protein macros Nucleotide std cells Nucleotide macros
================== ================= ============== ==================== =================
Alignment array               17,467              0               29,228                 0
Traceback engine              10,868         16,611                8,288            16,611
Boundary manager               2,707          2,329                2,709             2,329
Database streamer              2,023              0                2,615                 0
DMA                            1,630          1,559                1,630             1,559
Registers                        819              0                  815                 0
Profile loader                   699            309                  201               185
Command processor                582              0                  558                 0
Hit filter                       544            336                  546               336
Result writer                    174              0                  174                 0
Reset synchronizer                 1              0                    1                 0
Top level                          5              0                    5                 0
Total                         37,518         21,144               46,769            21,021
================== ================= ============== ==================== =================

===================== =========== =========== ============ =======================
Figure                Protein     Nucleotide  Target       Make target
===================== =========== =========== ============ =======================
Array share           46.6%       62.5%       at least 65% ``make area-<build>``
Outside the array     20,051 um^2 17,541 um^2              ``make area-<build>``
Outside limit (35/65) 9,405 um^2  15,738 um^2              ``make area-<build>``
Worst setup slack     -310.9 ps   -289.7 ps   at least 0   ``make timing-<build>``
===================== =========== =========== ============ =======================

Every failing path is inside the traceback engine: the residue reader's next
address after a strip change, the strip geometry computed from the walk's row
and the end column, and the work-list and boundary readers' fill counts after a
command processor state change. Every other unit has at least +258.7 ps in the
protein build and +264.0 ps in the nucleotide build. Before the advance enable
was copied per group of 16 elements, the nucleotide build failed by 421.4 ps
from that one register into the streamer and by 222.1 ps into the boundary
manager. The traceback engine alone is about twice its budget of 5,000 um^2,
and with it the protein array share is well short of 65%.

The outside figure is everything but the array, and its limit is 35/65 of the
array, which keeps the array at 65% of the standard-cell area. The traceback
engine is not built yet and has a budget of about 5,000 um^2 in the protein
build. With it, the protein build would need 1,802 um^2 less outside the
array. The largest flop buffers outside the array in the protein build are the
entry buffers of the two stream readers (1,088 flops), the profile loader's
strip store (640), the hit filter's input FIFO and the boundary manager's result
FIFO (496 each), and the job configuration copy in the command processor (383).
None of them is large enough for a macro shape to beat flops.

The worst setup paths start at the boundary manager's advance register and end
in the stream readers. The same register drives the clock gate enable of every
element, and with 512 elements that net alone takes about 700 ps before
placement, so the nucleotide build fails by 286.7 ps. The fix is a separate copy
of the register for the array, which is not in this release (see the README's
known issues). The measures below aim at what placement adds, long wires and
buffer trees:

* Every DMA ready to a client comes from a register (see DMA).
* The landing RAM read address is registered, so the drain arbiter no longer
  drives the macro address pins in its own cycle.
* The address adds of the profile loader and the result writer cover 16 bits.
  Their carry reaches the high bits a cycle later, when no request depends on
  them yet.
* Each performance counter has its own copy of the clear register, so no clear
  net has more than about 100 loads.

Keeping the units apart costs about 2% against a flat synthesis (27,309 um^2
flat for the protein build before these changes, 27,879 um^2 with the units
kept).
