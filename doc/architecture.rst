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

The block described here is release 1.0 with packed queries, the first
feature after it (see Packed queries). What software sees is in the interface
specification, and this document explains how the block is built and why.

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
Profile loader      ``uv_profile``,       Matrix store, query strip fetch, query table checks,
                    ``uv_profile_table``  row build and shift, score look-up for the traceback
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
``uv_clock_gate``. A FIFO with wide entries can load each entry through a
clock gate of its own (parameter ``GatedLoads``) instead of an enable on every
flop. Every inter-unit handshake is valid/ready unless it is a
one-cycle start or done pulse, and every handshake carries the stability
assertions of ``uv_assert.svh``. A handshake that a job stop, a flush or a pass
start may abandon uses the variant ``UV_ASSERT_HANDSHAKE_STOP``, in which that
signal may end a waiting transfer in the next cycle.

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
Element 0 to 31, with the       141.86 um^2               180 um^2 after placement
traceback select
Worst setup slack, register to  461.7 ps     395.0 ps     0 ps or more
register
=============================== ============ ============ ===========================

``make element_area`` maps the element without the traceback select. The figure
for elements 0 to 31 comes from the same Yosys steps with ``TbSelect`` set, and
the protein chain of four is built of such elements. The select adds 1.53 um^2
to those 32 elements only. Run to run, ABC moves the chain slack by a few tens
of picoseconds with the RTL unchanged (the nucleotide chain gave 445.4 ps and
395.0 ps on the same RTL).

The nucleotide element holds 111 flops (32.37 um^2), which the two-step,
two-stream scheme needs, and 26.5 um^2 of logic. The worst path is step two of the
last element, whose own column maximum merge follows the three-way maximum.

The same target maps one traceback element (``uv_tb_pe``) of each build and
times a chain of four of them. Its arithmetic, link codings and figures are
described with the traceback engine (Traceback engine, Element). In short, it
is built on the same adder and majority cells as the array element and comes
to 99.70 um^2 (protein) and 102.48 um^2 (nucleotide) before placement, against
the target of 110 um^2.

A protein row is 32 entries of 6 bits with a 32-to-1 select on the database
residue. A nucleotide row is just the 3-bit query code, and the score is picked
from the job's match, mismatch and N scores held at the array edge. Rows are not
double-buffered, so the array drains before the next strip's rows shift in.

Borrowed rows for the traceback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the protein build the traceback elements hold no substitution rows. The
traceback runs after the database pass, when the array is idle, and the profile
loader shifts each traceback strip's 32 query rows into the row chain like any
other strip, so they land in elements 0 to 31. These 32 elements have a 5-bit
2-to-1 mux in front of their row select. While ``tb_sel_i`` is high the select
takes ``tb_sel_code_i[e]``, the residue of the column that traceback element e
takes next, and otherwise the residue of its own slot.

``tb_sub_o[e]`` is the selected entry as a plain signed 6-bit score, or 0 when
the row is inactive. It is combinational from the row registers and the codes,
and the traceback registers it in its element, so no path runs from a traceback
register through the array and back in one cycle. The array asserts that it
never advances while ``tb_sel_i`` is high. The nucleotide traceback keeps its
own query codes, so the nucleotide elements have no mux and ``tb_sub_o`` is 0.

The array bench checks ``tb_sub_o`` of every element against its own copy of the
rows, for random codes while the array is idle, after full strips, after a
traceback strip of fewer than 32 rows and after a search strip that replaced
the borrowed rows.

Profile loader
--------------

The profile loader (``uv_profile``) builds the rows of a strip and shifts them
into the array, element P-1 first. It keeps no copy of the query. For each strip
it requests the query beats one beat per request, from the strip's top beat
down, and builds each row from the beat at the head of its read data. A protein
beat holds 16 residues and a nucleotide beat 32, so a beat stays at the head for
16 or 32 rows and is taken with the row of its lowest residue. The DMA returns a
client's beats in order, so the head beat is always the one that holds the next
active row. Rows past the end of the query are shifted in as inactive rows
without waiting for data. The row shift starts when the top beat arrives
rather than when the whole strip is in. Because every query beat is its own
request, a beat whose read takes longer than the ones before it stalls the
shift, and with latency that varies per request a strip switch waits for about
the slowest of the strip's 8 (protein) or 16 (nucleotide) reads rather than for
one burst. In ``top_protein_throughput_strips`` (first seed, read latency random
up to 200 cycles) a job of two strips took 56, 227 and 211 cycles more than
with the strip store for lengths 100, 400 and 1,000, which is 0.001 to 0.005 x P
of throughput.

Each residue is checked against the alphabet as its row is built. An invalid
code or an error response stops the row shift and reports ``INVALID_RESIDUE`` or
``BUS_ERROR`` for client 1. The rows already shifted in are never used, because
the job stops. After a fault or a job stop the loader takes and drops every beat
still in flight, and it reports idle once none is left.

In strip 0 of a protein job the 1024-byte matrix is fetched first, in bursts of
up to 16 beats that stop at a 4 KB page. A matrix row is two beats, and the
matrix RAM holds one row per word, so a protein row is one read addressed by the
residue code. The RAM is split into a low part of 92 bits and a high part of
100 bits. The even beat writes the low part and the odd beat the high part. We
split at bit 92 because the low part then fills two 46-bit macro columns
exactly, and only the top 4 bits of the even beat wait in flops for the odd
beat, in place of a 96-bit half-row register.

In the protein build the traceback's rows take the same path. While no strip
loads, the loader takes one residue code per cycle on the ``tb_row`` handshake,
reads its matrix row, shifts the row with the traceback's active bit into the
array in the next cycle and pulses ``tb_row_shifted_o``. The command processor
never starts a strip while a traceback runs, and an assertion checks that no
traceback row is offered while a strip loads. In the nucleotide build
``tb_row_ready_o`` is tied low.

=================== ====================== ==========================================
Buffer              Depth and width        Need it covers
=================== ====================== ==========================================
Matrix RAM          32 x 92 and 32 x 100   one word per matrix row, so a protein row
                    (five 32 x 46 macros)  takes one read
Matrix carry        4 flops                the even beat's bits above the low part
Query beat          none                   the DMA's one-beat output buffer holds the
                                           head beat until its last row is built
=================== ====================== ==========================================

The strip store of 128 protein residues (8 x 80 bits in flops) and of 512
nucleotide residues (16 x 96 bits in three macros) is gone, and so are the
80-bit code shift register, the 96-bit half-row register and the 48-bit request
address. A request address is the job's matrix or query address plus a 9-bit
beat offset, with one adder, and the job fields are read from the command
processor's copy, which is stable for the whole job.

The figures below come from Yosys on ``uv_profile`` alone with the flow's
settings (the defines of ``syn/config.mk``, ABC area mapping against the
slow-corner Liberty, the same dont-use list), run the same way on the previous
design. Macros are counted apart. Slack is from OpenSTA on that netlist with the
element chain's constraints (20% of the period as input and output delay).

=============================== =============== =============== ==========
Figure                          Before          Now             Budget
=============================== =============== =============== ==========
Protein standard cells          661.99 um^2     122.28 um^2     250 um^2
Protein macros                  five 32 x 46    five 32 x 46
Protein flops                   1,029           76
Nucleotide standard cells       187.28 um^2     87.01 um^2
Nucleotide macros               three 32 x 46   none
Nucleotide flops                238             62
Worst setup slack, protein                      451.5 ps
Worst setup slack, nucleotide                   463.5 ps
=============================== =============== =============== ==========

In the protein RTL the flops are the load state, strip and strip rows (19), the
request offset, count and burst (24), the beats in flight (7), the matrix beat
count (7), the row index and shift stage (10), the fault, error and done flags
(4) and the matrix carry (4), and Yosys maps 76. The worst path runs from the
job's query address through the request adder to the DMA.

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

Database streamer
~~~~~~~~~~~~~~~~~

The streamer has three parts. The walker (``uv_db_stream_walk``) reads the
segment list and then each segment through the header client, takes the header
of every record and jumps over residue beats it has not asked for yet. The
pairing stage (``uv_db_stream_pair``) gives each record its database index and
spill region and hands it to stream A or B. One reader per stream
(``uv_db_stream_reader``) fetches the residues and unpacks one per advance.

The DMA hands a stream client at most one beat every four cycles, because each
of these clients has a one-beat output register and its credit takes four
cycles around the loop. The walker therefore uses each beat straight from that
register and keeps no input FIFO. Its ready depends only on walker registers.
A burst tag says whether the burst continues the segment or starts after a
jump. The parser then knows the position of the burst's first beat without an
offset in the tag, because the record that the jump aims at cannot arrive
before the burst that fetches it.

The parser keeps the beat address of the next record and a count of the
residue beats still to come before it. The first beat of a segment and the
first beat after a jump are headers, and any other beat is a header once the
count has run out. For example, a header of a 40-residue protein sequence
sets the count to 3, and the fourth beat after it is the next header. The
request side and the parser each count the beats left to the same segment
end, so the request side jumps whenever the parser has fewer beats left than
it has, and neither keeps an offset into the segment.

A reader queues only the length of each sequence, four deep, and its request
side runs up to four sequences ahead of the unpacker. The index, address and
spill address are held for the newest sequence only. The pairing stage offers
the next sequence once the boundary has taken the newest info and the request
side has started on it, which is a few cycles after the request side finished
the last sequence. A request is offered from the walk position itself, and
the position moves on when the DMA takes it.

Each reader unpacks from a one-beat residue store. The store keeps what the
output stage looks at and no more: in the protein build a 5-bit code and a flag
for a value past code 31 per residue, and in the nucleotide build a 3-bit code
per residue, where the values 8 to 15 are kept as 7 so that they still count as
invalid. The store loads only after the last residue of the beat before it has
been taken, so the data ready stays a register, and the next beat waits in the
DMA's output register. That costs a cycle at every beat change, which is hidden
because a stream is taken at most every other advance.

A reverse strand is read from the sequence's last beat down. Its walk position
is the top beat of the next burst, and the burst reaches down by up to 16
beats, never below the sequence's first beat or the start of the position's
4 KB page. The reader marks these requests as descending, and the DMA hands
each such burst over highest beat first (see DMA), so the beats still arrive in
the order they are unpacked and the reader needs no burst store. On AXI the
burst is an ordinary INCR burst with ascending addresses. For example, a
sequence of 70 nucleotides whose three residue beats are the last two beats of
one page and the first beat of the next is read as a one-beat burst of that
first beat, then a two-beat burst of the other two, handed over as beat 255 and
then beat 254. Forward and reverse walks differ only in the room to the page
edge, the sign of the step and the burst's start, which lies size - 1 beats
below the position. The reader takes its strand from the job configuration at
the pass start, so the strand bits stay off the path from the size compares
through the request address into the DMA's AR address register.

==================== ======= =============================================
Buffer               Depth   Need it covers
==================== ======= =============================================
Sequence lengths     4       requests up to four sequences ahead, 448
                             residues at length 100 in the protein build,
                             well over about 210 cycles of read latency
Newest info          1       the boundary takes an info within a few cycles
Residue store        1 beat  the beat being unpacked, with the next one
                             waiting in the DMA's output register
Bursts in flight     6       up to 32 beats on either strand, at length
                             100 six bursts of four beats (768
                             nucleotide residues), about 1,500 cycles of
                             read latency at one residue every other
                             advance
Walker burst tags    4       header bursts in flight, four bits each
Segment entries      2 + 2   list entries waiting for the request side,
                             and segments waiting for the parser
==================== ======= =============================================

The pairing stage reads the record from the walker's record register, which
holds it until both infos have been handed out, and the walker gives the
header register's length as the record's length. The pairing stage keeps
one region pointer and one count of beats left. When both strands are
scored, the reverse region of a sequence lies exactly half the spill size
above its forward region, and the reverse half never has fewer beats left
than the forward half, so the forward check covers both and the reverse
address is the pointer plus half the spill size. The spill size register
holds at most 4 GB, so the beats left fit in 28 bits. Registers that load
only now and then (the residue store, the queued lengths, the newest info,
the request walk position, the segment FIFO entries and the walker's
request, position and header registers, and the pairing stage's region
pointer) load through clock gates instead of an enable mux per flop. The
enables come from streamer registers and the DMA's registered valids and
readies.

Flops by register group, from Yosys with the flow's settings on the streamer
alone. Before is the design ahead of the residue store, the one-beat reverse
bursts, the clock gates, the record read from the walker, the parser's gap
count and the single region pointer. The groups are counted from the register
widths, and the totals are the netlist's flop counts.

=============================== ========= ========= ========== ==========
Register group                  Protein   Protein   Nucleotide Nucleotide
                                before    after     before     after
=============================== ========= ========= ========== ==========
Reader residue stores (both)    256       192       776        192
Reader lengths and newest infos 368       368       368        368
Reader request and unpack state 208       208       206        208
Walker segment FIFOs            296       296       296        296
Walker burst tags               23        23        23         23
Other walker registers          440       353       439        351
Pairing stage                   221       145       309        145
Rest                            8         8         8          8
Total                           1,820     1,593     2,425      1,591
=============================== ========= ========= ========== ==========

Standard-cell area in um^2, measured the same way. Each part is synthesized on
its own, so its figures include logic that the full streamer shares or
removes across the part's ports.

=================== ========= ========= ========== ========== ==========
Part                Protein   Protein   Nucleotide Nucleotide Budget
                    before    after     before     after
=================== ========= ========= ========== ========== ==========
One reader          354       283       475        291
Walker              565       420       571        413
Pairing stage       189       142       349        180
Streamer            1,328     994       1,794      1,140      950 and
                                                              1,200
=================== ========= ========= ========== ========== ==========

The flow's figures for the streamer before these changes are 1,318 um^2
(protein) and 1,732 um^2 (nucleotide). The streamer has no macros. Just
before the gap count and the single region pointer the same mapping gave
1,057 um^2 (protein) and 1,272 um^2 (nucleotide), with the walker at 500 and
484 um^2 and the pairing stage at 142 and 249 um^2. The walker lost its
carry-selected address adders with the segment base, the next record's
offset and the beat offset, and the nucleotide pairing stage lost the reverse
strand's pointer, its count and the adder that set it up. The streamer now
meets the nucleotide budget and misses the protein one by about 44 um^2. The
largest groups left are the walker's segment entries and addresses (its
list, request, next record and record positions are each a full 44-bit beat
address), the newest sequence infos and the residue stores, which every
stream needs.

In these mappings, adders cost more than the flops they replace. Keeping the
spill regions as 28-bit offsets from the base would have saved 44 flops in
the protein pairing stage, but the adders that put the base back made it
larger, and so did sharing one address stepper between the walker's list and
data requests. The streamer alone keeps 901.6 ps (protein) and 919.2 ps
(nucleotide) of slack from register to register at the slow corner with
ideal clocks, against 862.2 ps and 845.7 ps before, and 408.4 ps and 186.8 ps
on its port paths with a third of the period on each side of every port, a
budget that no current make target applies.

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
at 16 beats, at a 4 KB page and at the region end. The RAM keeps only the used
bits of a beat (86 of 128), and the zeros are put back on the way to the DMA.
Bursts of the two streams go to the DMA one at a time, and a burst is copied
whole into the DMA's staging before its request is queued. The RAM's read
register is the last stage before the DMA, so a beat is read only when the one
before it has been taken.

The spill writer has no way to refuse a column, so it lowers the output side's
room signal while a stream's RAM has fewer than 8 free beats. That covers every
slot already on its way out of the array. Each stream's burst list is as deep as
its RAM, because every listed burst still has a beat in the RAM, so the list
never runs full. AW, W or B backpressure therefore fills the RAMs and then holds
the array through the registered advance enable, and no column is lost or
written twice.

Spill and refill addresses are kept as 28-bit beat offsets from the spill base.
The spill size register has 32 bits, so every region lies within 4 GB of the
base. The input side subtracts the base from the low 32 bits of each region
address once, and the spill writer and the refill reader each add it back in
their request register's output.

Refill
~~~~~~

The streamer hands each sequence info to the boundary manager ahead of its
residues, up to four sequences per stream. In a refill strip the refill reader
(``uv_boundary_refill``) takes the spill region of each of them and reads it
ahead of the array, first the one-beat record at the region's end, then the
column beats in bursts of up to 16. Landing room is reserved per stream before a
request goes out (64 column beats and 4 records per stream), so returning data
is always taken and a stalled stream never blocks the other. The input side
takes H and F for each column from the landing RAM's read register. When the
last column of a beat is taken, the next beat is read in the following cycle, so
the advance decision never drives the RAM. The stream's next column comes two
cycles after the pop at the earliest, and the beat is there by then. Records go
from the bus straight into a carry store beside the side store, in sequence
order per stream, and wait there until the sequence's last column leaves the
array. A count per stream of records whose sequence has not entered yet tells
the input side that the next record is there.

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

Boundary manager area
~~~~~~~~~~~~~~~~~~~~~

Most of the boundary manager is buffering, and every buffer of 1 kbit or more
sits on a macro. The side store, the carry store and the result FIFO have no
head registers of their own. The RAM's read register holds the entry in use,
and it is read in the cycle before it is needed. The region addresses are beat
offsets from the spill base (see Spill), which takes 16 bits off every address
register and lets a side store entry fit two macro columns.

=================== ============= ============ =========================================
Buffer              Depth         Storage      Need
=================== ============= ============ =========================================
Side store          32 x 125 bits 64x64 macro  sequences between info and last column,
                    per stream                 idle slots beyond that (see above)
Carry store         32 x 26 bits  64x64 macro  one record beside each side store entry
                    per stream
Result FIFO         32 x 124 bits 32x46 macro  three results in flight and one more,
                                               the other rows absorb hit filter stalls
Refill region list  4 x 44 bits   flops        four sequences read ahead per stream
                    per stream
Refill landing      64 x 128 bits 64x64 macro  1/4 beat per cycle over the read latency
                    per stream                 plus one burst
Spill beat buffer   32 x 86 bits  32x46 macro  one 16-beat burst staged while the next
                    per stream                 fills, and the 8 beats still in flight
Spill burst list    32 x 32 bits  32x46 macro  one entry per buffered beat at most
                    per stream
Spill request FIFO  4 x 32 bits   flops        bursts started and not yet taken by the
                                               DMA
=================== ============= ============ =========================================

The figures below come from Yosys with the flow's settings (ASAP7 slow-corner
Liberty, area mapping, the project's dont-use list and defines) on
``uv_boundary`` alone, run the same way on the design before this work and
after it. The full synthesis removes a little more across the unit ports.

=============== =========== ========== ============= ==========
Build           Std cells   Macros     Std cells     Macros
                before      before     after         after
=============== =========== ========== ============= ==========
Protein         2,731       2,329      1,117         2,347
Nucleotide      2,695       2,329      1,143         2,347
=============== =========== ========== ============= ==========

Flops by register group in the protein build. The nucleotide build has 26 more
advance copies and counter bits in the first group.

=============================================== ====== =====
Register group                                  Before After
=============================================== ====== =====
Pass control, advance copies and counters           45    45
Input side: slot register and sequence tracking     46    46
Side store: head registers and pointers            318    32
Carry store: head registers and pointers            88    20
Output side: capture and per-sequence best         118   118
Result FIFO                                        503    23
Refill region lists                                494   366
Refill walk and request                            280   200
Refill landing: prefetch, records, pointers        588    46
Refill burst tags                                   45    45
Spill packing and record                           310   122
Spill beat addresses and burst cutting             186   122
Spill burst lists                                  788    46
Spill buffer pointers                               32    32
Spill mover and write data                         404    11
Spill requests and responses                       203   139
Total                                            4,448 1,413
=============================================== ====== =====

The advance decision is timed as before. It still has one register for the
boundary, one that drives the streamer's handshakes and one per group of 16
elements, and no RAM read enable or read data is on its path.

DMA
---

Each client has one fixed AXI ID, so a client's data returns in order while the
memory may reorder between clients. Reads reserve landing space for the whole
burst before AR is issued, and writes have their whole burst staged before AW is
issued. Neither channel can then block the other or wait on a slow client. The
DMA counts outstanding bursts against the limits of 16 reads and 8 writes.
A write client may stage beats before it knows the length of their burst.
The result writer does this (``WrLateLength`` in ``uv_pkg``): its beats carry
no last flag, and each request takes the oldest beats it has staged, which the
DMA's staging counts already allow. An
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
the clients of a database pass alone need about 180 beats. R beats are written
into the RAM in the cycle they arrive, with no register in front. Each region
starts at a multiple of its size rounded up to a power of two (refill at 0,
profile, stream headers, A and B from 64 in steps of 32, traceback at 192,
command at 240), so a region's pointers are offsets of four to six bits and its
base is only wiring.

A landed beat is read from the RAM a cycle after its grant, from a registered
address, and appears on the RAM output a cycle later. The command processor and
the traceback engine take every beat in the cycle it is offered, so they read
that output directly and need no buffer of their own. An assertion in the DMA
holds them to it, and a client that ever lowers its ready must be moved to the
buffered group. The profile loader holds a query beat while it builds rows from
it, so it is in the buffered group. It and the stream readers and the refill
reader get an output register each, filled against a credit. The credit comes back a
cycle after the client takes the beat, so one register sustains a quarter of a
beat per cycle, and the refill reader, which needs a little more, gets two.

A stream reader can ask for a burst to be handed over highest address first
(``rd_req_down_i`` beside the request), which is how the reverse strand is read.
The burst still goes out as INCR with ascending addresses, and we reverse it in
the landing region instead. Its first beat lands in the highest slot of the
room reserved for it and each later beat one slot lower, so the drain, which
reads a region in slot order, hands the beats over from the highest address
down. The drain must not start on such a burst before its last beat has landed,
so the region's landed pointer jumps over the whole burst with RLAST instead of
moving with every beat. The last tag goes on the first beat to arrive, because
that beat leaves last. To know where a beat lands, each stream client keeps the
length and direction of its bursts in flight in an 8-entry FIFO whose head is
the burst now arriving, since a client's data comes back in order. A request
waits while the FIFO is full. Eight bursts cover the unit bench's rate of 1/8
beat per cycle in four-beat bursts against 200 cycles of latency, which needs
seven, and the reader itself keeps at most six. Only streams A and B may ask
for descending bursts, which an assertion checks. Their regions of 32 beats are
a power of two, so a burst's slots wrap with the offset bits.

On the write side the staging RAM's read register is the W output stage. A beat
is read whenever W is empty or taken in this cycle, so WREADY reaches the RAM
read enable directly and W streams one beat per cycle with no buffer behind the
RAM. A pushed beat is written into the staging RAM a cycle after the push,
from a register that holds its address and data, so the client data select
does not drive the macro's write data pins in its own cycle. The beat counts
as staged at the push, and W reads it four cycles later at the earliest (the
AW offer, the AW register and the W order FIFO lie between), so the late write
is always in before the read. An assertion checks that the two never meet on
one address. The read output registers, the staging write register and the AR
and AW address registers load through a clock gate each rather than an enable
on every flop.

==================== ======== ===================================================
Buffer               Depth    Need it covers
==================== ======== ===================================================
Landing RAM          256      regions as in the table above
Read output          1 or 2   one beat per stream client, two for refill, none
                              for the clients that take every beat
Stream bursts        8 each   length and direction of every burst in flight
                              of streams A and B
Staging RAM          64       32 beats for spill, 16 for scratch, and 16 for
                              results, one run of up to eight records, whose
                              beats drain to W as the next run's come in
W output             1        the staging RAM's own read register
W order FIFO         8        one entry per write outstanding
Response FIFOs       8 each   one response per write outstanding
==================== ======== ===================================================

Each read client's two pointers into its landing region carry a lap bit that
flips whenever the pointer wraps, so equal pointers on the same lap mean that
no landed beat waits, and no count of landed beats is kept. The tags are read
beside the data RAM from the same registered address into a two-bit register.
A tag is written a cycle after its beat lands, from a register with the
landing address, because a descending burst's landing address and the
256-entry write decode missed setup in one cycle. The drain reads a tag two
cycles after its beat lands at the earliest, and an assertion checks this.
The refill client's second output entry loads through a clock gate.

The figures below come from synthesizing ``uv_dma`` alone with Yosys and the
flow's settings (defines, slow-corner ASAP7 Liberty, dont-use list, area
mapping), the same mapping as ``make engine_timing`` with ``uv_dma`` as the
top, before and after the lap bits, the tag register and the clock-gated
refill entry. The groups are counted from the register names, and the totals
are the netlist's flop counts. The design before the registered readies, the
landing RAM's read register and the W output from the staging RAM had 2,764
flops and 1,694 um^2. The full synthesis gives a little less for the same
code, because it carries constants across unit ports. A change of names alone
in the netlist moves ABC's result by up to about 1.5%.

=============================== ======= =======
Flops                           Before  After
=============================== ======= =======
Read output registers           781     781
Landing tags and their read     528     515
W output register               2       2
Read pointers, room and credits 166     138
Write counters and pointers     70      70
AR and AW addresses             96      96
W order and response FIFOs      112     112
Requests, arbiters, control     146     146
Total                           1,901   1,860
Standard-cell area (um^2)       1,117.6 1,077.1
=============================== ======= =======

The DMA stays above its budget of 850 um^2. Most of what is left is the output
registers of the five buffered clients (781 flops, with the refill client's
second entry) and the landing tags (512 flops and their 256-way read select),
about 1,300 of the 1,860 flops. The tags would need a third column of macros
to move into the RAM, which costs more area than the flops. The DMA alone keeps
883.3 ps of slack from register to register at the slow corner (832.0 ps
before), with ideal clocks.

The table predates the descending stream bursts. Mapped the same way, with a
third of the period on each side of every port (a budget that no current make
target applies), the DMA went from 1,081.9 um^2 and 1,860 flops to 1,209.4
um^2 and 1,968 flops with them. The
108 new flops are the two 8 x 5-bit burst FIFOs with their pointers and counts
and a beat counter per stream client. Slack went from 972.6 ps to 732.0 ps
from register to register and from 503.8 ps to 309.8 ps from the inputs, so
the unit still meets 575 MHz. In the same runs the nucleotide streamer went
from 1,148.6 um^2 to 1,134.9 um^2, and its worst port path from 208.9 ps to
351.9 ps of slack, because the readers no longer give the reverse strand a
burst size of its own and take the strand at the pass start.

The late staging and tag writes came after these figures and have not been
mapped yet. They add 135 flops and a clock gate on the write side (the beat,
its address and the write flag) and 11 flops on the read side.

Command processor and registers
-------------------------------

The command processor keeps the only full copy of the job configuration. Its
fields load in groups (the queue slot at the fetch, each descriptor beat as it
arrives, the checks, and the spill and scratch areas at the job start), and
every group has its own clock gate instead of a load enable per flop. The same
goes for each queue's head, halt record and abort index. The descriptor
address is the queue's ring base plus 64 times the head, with the low 16 bits
added a cycle ahead and their carry added to the high bits as the request goes
out. This is safe because the registers refuse ring writes while the queue has
jobs, so the base and size hold still for the whole job. For the same reason
the next head is computed when the job ends rather than kept in a register.
The descriptor index is kept once, in the job configuration, and the ring
checks are folded into one flag at the check step.

In the register file every configuration register (the ring base and size of
each queue, the spill and scratch areas, the error capture, the completion
counts and the captured high halves of the counters) loads through its own clock
gate. The counters load on every cycle and need no gate.

=================================== ========== ========== ========== ==========
Flops                               Command    Command    Registers  Registers
                                    before     after      before     after
=================================== ========== ========== ========== ==========
Job configuration                   545        465
Queue heads, halts, abort ranges    236        236
Fetch address, next head, index     117        17
Descriptor checks                   29         3
Sequencer and job end               35         35
Performance counters                                      513        513
Queue registers and counts                                424        424
Spill and scratch areas                                   112        112
Interrupt, error capture, control                         60         60
Total                               962        756        1,109      1,109
Clock gates                         0          19         0          26
Standard-cell area (um^2)           626        431        805        735
=================================== ========== ========== ========== ==========

The job configuration drops the low 12 bits of the spill and scratch bases and
the bits of their sizes above 4 GB, which the registers never set. The full
synthesis already removed those across the port. The nucleotide build gives
430 um^2 for the command processor and 737 um^2 for the registers. Both units
stay above their budgets (350 and 450 um^2). The register file's flops alone take 420 um^2,
because every register and counter there is required and reset.

A second pass removed more state. The job configuration takes its queue and
descriptor index from the active queue and its head, which hold the same values
for the whole job. The low address bits of the descriptor are checked as their
beat arrives and only the three flags are kept, since a job with a misaligned
address never starts a unit. Completion codes are all below 8, so the command
processor, the registers and the result writer keep only their three low bits.
One compare against the active queue's abort index serves all four queues. The
job start and stop pulses come from flops of their own, set and cleared with
the start and stop states, because the stop net reaches every unit and its
state decode was on the slowest path of the nucleotide build.

In the register file the read mux is an AND-OR of one-hot word selects, and a
tail write is checked against the size of the selected queue by one compare
instead of one per queue. The mux and the error decode load a 32-bit read data
flop and a ``PSLVERR`` flop in the first access cycle, and a third flop raises
``PREADY`` in the next. That wait state keeps the die-wide APB path out of the
block's outputs.

Hit filter and result writer
----------------------------

The hit filter receives one final result per sequence and strand. A result at or
above the threshold and above zero is a hit. Its record goes to the result writer
at once and it is offered to the top-64 list, a binary min-heap in a single-port
RAM with the worst entry at the root. An insertion is a bounded walk of six
levels. The hit filter takes a hit straight into its walk register whenever
the heap is idle and the previous record has been taken, and results below the
threshold are dropped at once. An insertion takes at most about 25 cycles, and
results arrive about one per 50 cycles in normal searches. Bursts of short
sequences wait in the boundary manager's result FIFO, which pushes back through
the advance enable. At the end of the database pass the heap is
popped worst first, and each record carries its rank.

The result writer owns the running job's result ring. Records go to consecutive
slots from slot 1, and the completion entry goes to slot 0 only after every
record write has its B response. Records bound for consecutive slots are merged
into one write burst, a run of up to eight records (16 beats). A record's two
beats go from the sender's output register straight into the result writer's
region of the DMA staging RAM, so the writer keeps no record data of its own.
The run's request follows once the run is closed, because only then is its
length known. The DMA takes such a request against the oldest beats the client
has staged (see DMA). A run's address is the ring base plus its first slot,
formed by one adder as the request goes out, since the base holds still for the
whole job.

A run closes between two records, never inside one, for any of these reasons:

* it holds eight records, the largest burst the DMA issues
* its last slot is the last one of a 4 KB page, so no burst crosses a page
* its last slot is the last one of the ring, so no burst wraps
* no record has come for 16 cycles (``IdleFlush``)
* the end of the list pass (``list_done`` of the hit filter), a completion
  request or job stop
* the next record cannot join it: a reservation, a header fill, or a record
  that the full ring drops

While a run's request waits for the DMA, the next record waits too, so at most
one run is open and the request fields need no register of their own. The
writer keeps the first slot, the record count and a flag for a sealed run (full,
page end or fill), a pending flush, a 4-bit quiet counter and the request flag,
about 35 flops.

``IdleFlush`` is 16 cycles. A record needs two cycles to stage, so records
that come in quick succession, such as several hits of one sequence, which a
coming feature reports up to eight at a time, fall well inside the window and
fill whole bursts. A lone record waits at most 16 cycles longer for its write.
That is small against write responses of up to 200 cycles, and nobody reading
the ring waits for it, because the traceback engine's read-back and the
completion entry both come after a flush. A longer window would merge records
that are far apart (list records come about one heap walk apart, up to about
28 cycles for a full heap, and operation records one per 15 runs of the walk)
but would hold every lone hit longer for little gain. With 8 writes
outstanding and 200 cycles of write response latency, bursts of 16 beats carry
0.64 beats per cycle, against 0.08 for one record per burst.

A transcript header gives the number of runs that follow, which the
traceback engine knows only at the end of its walk, so the engine first
reserves a slot for it (``tb_reserve``). A reservation takes the next slot
exactly as a record does. It counts in ``RECORDS`` and in the ring-full
check, and it writes nothing. The writer keeps the reserved slot, and the
header that arrives later with ``tb_fill`` is written there, even if the ring
has filled up meanwhile. One slot is held at a time. A reservation ends the
open run, the operation records behind it form runs of their own, and the
header is a one-record burst.

=========== ====================================================================
Case        Result
=========== ====================================================================
Ring full   The reservation ends the job with ``RING_OVERFLOW`` as a record
            would, and the header meant for the slot is dropped
Job stop    Between the reservation and the header, the slot stays unwritten,
            and the completion entry has a code other than 0 and so
            ``RECORDS`` = 0. The open run is closed and written, since its
            beats are already staged, and what it writes does not matter
Normal end  The completion entry waits for the header's B response like any
            other, and the job never commits with a slot held
=========== ====================================================================

=============================== =========== ========== =========== ==========
Flops                           Hit filter  Hit filter Result      Result
                                before      after      writer      writer
                                                       before      after
=============================== =========== ========== =========== ==========
Input FIFO                      503         0
Walk entry and child            254         254
Heap control                    40          40
Slot address                                           70          0
Slot and hit counts                                    48          48
Control                                                25          24
Total                           797         294        143         72
Standard-cell area (um^2)       547         231        192         172
=============================== =========== ========== =========== ==========

The walk entry and child registers load through clock gates. Both units stay
above their budgets (200 and 150 um^2). In a second pass the walk dropped
the four low bits of the header address, which are zero because headers are
16-byte aligned, and the saturation flag, which is ``score == 1023``. It
keeps one bit for the child that won instead of the child's index, and the
rank of a list record is the heap size left after the pop, which holds still
until the record is taken. The result writer counts the slots already taken,
so the record address needs no decrement, and its beat data is an AND-OR over
the two halves of its three sources. The table predates the slot
reservation, which adds 26 flops to the result writer (the reserved slot and
two flags), and the merging of runs, which adds about 35 more. What is left in the hit filter is the
two 122-bit entries and the two 59-bit key compares of the walk, and in the
result writer the record select and the 24-bit slot and hit counts.

Traceback engine
----------------

The traceback engine starts after the top-64 list is written. It notes how
many records the result writer has placed, waits until their writes have their
B responses, and reads slots 1 and up back from the ring. Every hit record
(``TB_SEL`` 1) or list record (``TB_SEL`` 2) names a pair to trace, and the
engine handles one pair at a time. Its own records and reserved slots lie
behind the work list, and it reads back only as many slots as it noted, so
it never reads them back. The read-back is ``uv_traceback_list``, which also
holds the pair being traced. The two beats of a record go straight into its
pair register when the engine asks for the next pair, so nothing of the next
record is held while a pair runs.

A pair is recomputed exactly in three passes over one chain of 32 elements
(``uv_tb_pe``), each working on one query row with 16-bit signed scores. The
elements run the same two-step schedule as the array with a single stream:
step one (F, the diagonal term and their maximum) of column j + 1 runs beside
step two (E and H) of column j, and the chain finishes 32 cells per advance.
Two feed registers sit ahead of element 0, so element e takes column j on
advance j + 2e + 2. A query longer than 32 runs in strips, and the chain drains
(66 advances) and loads the next 32 rows (at least 33 cycles) between strips. For
a 1000 x 1000 pair a full pass is therefore about 32 x 1,100 cycles.

The floor of a pass is a mode bit of the element, not an operand: zero in the
forward pass and -16384 in the anchored passes. Every compare against the floor
then reduces to a few gates on the top bits of the score, which saves about 35
um^2 per element.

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
transcript. One walk per pair sends the whole transcript. Before it starts,
the engine reserves the next ring slot in the result writer for the header.
Each operation record goes to the writer as soon as its 15 runs are in, and
when the walk reaches the end cell the header, now with its ``OPS`` count,
fills the reserved slot. The header thus lies in the ring ahead of its
operation records although it is written after them, and the engine needs
neither a store for the runs nor a second walk.

Borrowed rows
~~~~~~~~~~~~~

In the protein build the traceback elements hold no substitution rows. The
traceback runs when the array is idle, so for every strip the engine sends its
32 query codes to the profile loader (element 31 first, rows past the end of
the pass as inactive), and the loader shifts the matrix rows into the array's
row chain exactly as for a search strip. The engine counts the loader's
``tb_row_shifted`` pulses and starts the strip's first column only after all
32. While the columns run, ``tb_sel`` is high and array element e selects its
row entry by ``tb_sel_code[e]``, the code of the column traceback element e
takes next. That code comes from step one of element e - 1 (or the second feed
register for element 0), so it is stable a cycle before element e needs the
score, and element e registers the 6-bit entry in its own ``sub`` register on
the advance that brings the column in. No path runs from a traceback register
through the array and back in one cycle. An inactive row gives zero, and the
element masks rows past the end of the strip with the strip's row count.

The nucleotide elements keep their own 3-bit query code and active bit,
shifted in by the engine, and the borrowed-row ports stay low. They score by
the same select code as the protein elements. Each picks the match, mismatch
or N score from its own row and that code, and registers it in its ``sub``
register on the same advance, so step one starts from a register in both
builds. Rows shift only between strips, once the chain has drained, so a
registered score always meets the row it was picked with. The only cells that
see a score from before a row load are the empty slots of a strip's first
advances, and their direction bits are never read.

Element
~~~~~~~

The traceback element does its arithmetic the way the array element does (see
Element arithmetic), at 16 bits. Every subtract, add and compare is a ripple of
the library's full-adder, half-adder and majority cells through the common
wrappers, and every score that meets a cell has alternate bits inverted. The
scores are also kept in offset binary, with the sign bit inverted, so a signed
compare is the unsigned compare of ``uv_ripple_compare`` and a difference wraps
exactly as in 16-bit two's complement. The two floors are then 0x8000 (zero)
and 0x4000 (-16384), and a compare with the floor looks at the top two bits
only. For example, an H of -3 (0xFFFD) is 0x7FFD in offset binary and travels
with its even bits inverted as 0x2AA8.

Each element forms H minus the gap open cost once, from its own H register.
The link carries it in both codings to serve the E compare and select of the
element and the F compare and select of the next one. Otherwise the link
carries only what the next element reads, and ``uv_traceback_array`` converts
``uv_tb_slot_t`` at both ends of the chain, so the slot at its ports is
unchanged.

==================================== =============================================
Link or constant                     Coding
==================================== =============================================
``valid``, ``border``, ``best_row``  plain
``code``                             inverted
``h``, ``h_open_inv``, ``f``         offset binary, even bits inverted
``h_open``, ``best``                 offset binary, odd bits inverted
gap costs and nucleotide scores      odd bits inverted
==================================== =============================================

Both steps compare their candidates side by side rather than one after the
other. Step one compares F minus gap extend with H minus gap open, and each of
them and the column's best term with the unsaturated diagonal term. Step two
compares E minus gap extend with H minus gap open, and both with the step-one
maximum. A step therefore has one ripple of compares behind its subtracts,
followed by two levels of select. This takes one compare per step more than
comparing the selected maximum, and keeps a second 16-bit ripple off the
longest paths. A diagonal term above 32767 overrides
the compare results, and only a positive score can take it there. The
diagonal add puts the 6-bit score through six adder cells. Above them the sum
is the diagonal H plus one, minus one or unchanged, and both neighbours are
formed from the register while the low bits ripple.

The diagonal register loads only when a valid slot comes in, and E and H only
when a valid column is in step two. Each of these groups has its own clock
gate in place of 48 enable muxes, so an element has three clock gates. The
valid bits are the only flops with a reset. The flops are grouped as follows.

====================================== ======= ==========
Group                                  Protein Nucleotide
====================================== ======= ==========
H, E, F, diagonal and step-one maximum 96      96
Best diagonal term and its row         42      42
Border tag (two stages)                2       2
Residue code (two stages)              10      6
Score of the next column               6       6
Query code and active bit              0       4
Valid, cell, direction bits            9       9
Total                                  165     165
====================================== ======= ==========

``make element_area`` gives the figures below. The chain of four has an input
and output budget of 20% of the period, except on the slot port of the first
element. In the engine that slot comes straight from the sweep's chain
registers (``chain_q``), whose latest arrival at a load is 105.9 ps in the
engine netlist of ``make engine_timing-nucleotide``, so the harness budgets the
slot port at 110 ps. In both builds the worst path starts at a copy of the gap
extension cost and runs through a subtract, its compare with H minus gap open
and the selects behind it. In the protein build that is the E loop of step two,
and in the nucleotide build the F of step one. Before the nucleotide score was
registered, the nucleotide path ran from the code on the link through the
score select, the diagonal add and its compares, with 209.1 ps of slack.

=============================== ============ ============
Traceback element               Protein      Nucleotide
=============================== ============ ============
Area before placement           99.70 um^2   102.48 um^2
Flops                           165          165
Worst setup slack               352.2 ps     418.6 ps
Worst setup slack, register to  352.2 ps     418.6 ps
register
=============================== ============ ============

The flops take 48.29 um^2 of the protein element and the three clock gates
0.79 um^2. With the same flops, the element of generic gates that this one
replaces took 175.27 um^2 (protein) and 184.71 um^2 (nucleotide).

Direction bits
~~~~~~~~~~~~~~

Every advance of the banded pass writes one 128-bit word with the direction
bits of all 32 elements into a RAM of 2,048 words. Strip t takes a word for
each of its fed columns (the window and the border column) and 66 for the
drain, n(t) + 67 words for a window of n(t) columns, and the words are
numbered from 0 at strip 0. Element e of column j in a strip therefore sits in
word j - first column + 2e + 4 of that strip, and word w is kept at address
w mod 2,048. A pass writes only the words from ``win_lo`` up to ``win_hi``.

The walk only ever moves to lower words. The first run of the banded pass
writes every word, so it leaves the last 2,048 words of the band in the RAM,
and the walk starts with all of them. We take these words rather than the
aligned window inside them because they cost nothing, and a walk that ends
among them saves a rerun. When the walk needs a word below them, the pass is run again for the aligned
window holding that word (words 2,048k to 2,048k + 2,047) and stops once it
is past the window. The rerun starts at the strip that holds the window's
first word, which is strip 0 or a checkpoint strip.

Strip s (s of 1 or more) is a checkpoint strip when one of its words is a
multiple of 2,048, and the checkpoint strips are numbered 0, 1, 2 and so on in
strip order. For the 1000 x 1000 example of the interface specification
(section Scratch area) strip 3 takes words 1,877 to 2,507 and is checkpoint 0.
In every run, first run and reruns alike, the whole bottom row of the strip
above a checkpoint strip goes to the checkpoint's slot in the scratch area,
and its first beats also go to the row buffer as for any other strip. The
slot stands in for the boundary area, so the checkpoint strip reads its top
row from the buffer and the slot and waits no longer than any other strip.
Only the first strip of a rerun reads its whole top row from the slot. The
slot thus holds exactly the top row the chain took, including the H of the
border column that feeds a diagonal, and a rerun computes the same words as
the first run. The chain and the boundary stream each count the words of
their own strips, and one strip plan, which they take turns to use, tells a
checkpoint strip from its first word W and width, by W mod 2,048 being 0 or
W mod 2,048 + n + 67 exceeding 2,048. The chain takes the plan for one cycle
after each strip switch and keeps the next strip's geometry in a register.

A rerun ends as soon as the last word of its window is written, which is
usually in the middle of a strip. That strip writes no bottom row, because no
run reads it. The next strip is either past the window or a checkpoint strip
whose slot already holds the same row from the first run.

A rerun is given its start in the pass, and the slots are given to the sweep
for the whole pair.

=================== =====================================================
Pass field or port  Meaning
=================== =====================================================
``start_strip``     First strip of the run (0 in every pass but a rerun)
``start_word``      Number of that strip's first word
``start_ckpt``      Checkpoint number of that strip, whose slot holds its
                    top row. Later checkpoint strips count on from it.
``ckpt_base_i``     Slot 0, the scratch base plus B (page aligned)
``ckpt_pages_i``    Size R of a slot in 4 KB pages
=================== =====================================================

A rerun that starts past strip 0 takes its first strip's top row from the
checkpoint and not from the anchor. The sweep and the boundary stream keep a
slot as its number of pages past slot 0. The product of ``start_ckpt`` and R
is formed once as the pass starts, each later checkpoint adds R, and the base
is added only where a read or write address is formed. The sweep takes the
pass from the engine's register, which holds it until the pass is done, and
keeps no copy of it.

The walk spends three cycles on a step: one to read the word, one to pick
the cell's four direction bits out of it into a register, and one to decide.
The middle cycle costs about 1,000 cycles of a 1000 x 1000 pair, and we pay
it because the read data, the 32-to-1 element select and the step decode
together missed setup after placement. The walk keeps the word address in a
register. Inside a strip a step back in the column is one word and a step up a
row is two, so the next address is the current one minus 1, 2 or 3, and only a move into the strip above recomputes
it from the geometry, in three cycles. Runs shift into the operation record
from the top, so the record needs no slot decode, and the last record of a
pair is topped up with empty runs before it goes out, which takes up to 14
cycles.

The seek and the walk take the band's geometry from the same pass registers
as the sweep. These hold the rectangle of the current pass and the band
(``band_lo`` and ``band_width``), and they keep the banded pass from the
scratch check to the end of the walk, because a rerun changes only its window
and start, which come straight from the walk and the seek.

A rerun that stops early drops the reads it has fetched ahead. A read request
that is on offer at that moment still goes out, because a DMA client cannot
withdraw a request, and its beats are dropped as they land. The stream takes no
new command until that request is accepted, which keeps the next pass from
reading the old command's beats. The rerun is done as soon as its writes have
their B responses, and beats it dropped may still land during the walk or the
next pass, behind which the readers place the next pass's bursts.

A rerun for the window from word k x 2,048 starts at the strip that holds
that word rather than at strip 0. The engine finds that strip with
``uv_traceback_seek`` (see Scratch area and reads) in its find mode, and it is
always strip 0 or a checkpoint strip. The rerun's pass takes the strip as
``start_strip``, its first word as ``start_word`` and the number of checkpoint
strips before it as ``start_ckpt``. The seek takes one cycle per strip it
passes plus three.

Scratch area and reads
~~~~~~~~~~~~~~~~~~~~~~

A strip's top row is the bottom row of the strip above (H and F, 4 bytes per
column), and it comes from one of three places.

* Its first 128 beats, counted from the beat of the strip's first column, come
  from an on-chip 1R1W buffer of 128 beats (512 columns, two
  ``fakeregfile_128x64`` macros). Columns are packed four to a beat, at their
  beat index modulo 128.
* The rest comes from the boundary area, the first B bytes of the scratch
  area, with column j at offset 4j.
* A checkpoint strip reads the rest from its checkpoint slot instead of the
  boundary area, with column j at offset 4j of the slot. The first strip of a
  rerun reads its whole top row from its slot.

The strip above writes its bottom row to match, split at the same beat
between the buffer and the boundary area. When the next strip is a
checkpoint strip it writes the whole row to the slot and its first beats to
the buffer as well. Full and band strips are split alike, so a
full pass over at most 511 columns and a band of at most 509 diagonals never
touch the boundary area, and such a strip switch costs the drain and the row
load only, whatever the memory latency. The buffer's read-ahead for the next
strip starts as soon as the strip above has drained. A wider strip starts from
the buffer while its reads of the boundary area are in flight, which hides the
read latency behind about 510 columns of work. The widest band of a 1000 x
1000 pair reads only the last 24 columns or so of each top row from the
boundary area.

A strip writes its bottom row into the buffer while it still reads its top
row from it. A write never lands on a beat that is still to be read, because
both rows start at or after the strip's first beat f and the strip reads no
beat past f + 127, so the beat 128 above a written one is never read.

The spill writes the scratch part of a row in bursts that end on 256-byte
lines, from a base that it takes before the strip's first column, once every
request of the strip before has gone out. Both bases are page aligned, so the
address adds only the page bits that the beat index reaches. A strip's reads
may start before the strip above has finished, but only up to the last of its
writes that has its B response, because AXI gives no order between reads and
writes. The spill counts the strips whose writes are all acknowledged, and the
boundary stream counts the strips whose top row was written in this pass,
every checkpoint strip among them even when it reads nothing from memory, so
the two counts pair each read with its writes. A burst other than the last
of a row ends on a 256-byte line, so the spill keeps only the line of each
burst's end for its acknowledged end. The first strip of a rerun
reads a slot written by an earlier run, whose writes all had their responses
before that run finished.

Tracing a pair needs B + C x R bytes (interface specification, Scratch area).
The engine checks B before the pair's first pass and B + C x R before its
banded pass.

All reads use the traceback read client. The query rows, the residues and the
top rows of the next strips are fetched ahead by three read streams with
landing RAMs, and a fourth stream reads the work list. Each stream reserves
room for a whole burst before its request goes out, and the order of issue
tells whose data returns. The boundary stream lands in a ring of 128 beats,
which holds the whole part of a 1000-column top row past the row buffer (123
beats), so the next strip's reads of the boundary area are in before the chain
leaves the buffer, even at 200-cycle reads. The chain takes a boundary beat
every fourth cycle, and a ring of 64 beats, refilled a 16-beat burst at a
time, would keep only 48 beats (192 cycles) ahead of it. The residue stream
cuts its bursts at 8 beats, so at a strip switch the next strip's first
residues go out while the last burst of the strip before is still being read.
Residues of a reverse pass and of the reverse strand are read in descending
bursts, and each landed burst is read back to front. The boundary stream steps
over the strips that read nothing from memory.

The scratch area is checked twice for each pair. The boundary rows (B, 8 x L
bytes rounded up to 4 KB) are checked before the forward pass. Once the
reverse pass has given the start cell, ``uv_traceback_seek`` steps through the
strip geometry of the banded pass, one strip per cycle, and adds up the
direction words of each strip (its fed columns plus the 66-advance drain).
Every strip after the first whose words include a multiple of 2,048 is a
checkpoint strip. The seek counts them (C) and adds R, the pages of one
checkpoint row, for each one, so C x R needs no multiplier. R is
floor(L / 1024) + 1 pages. If B + C x R exceeds ``SCR_SIZE``, the engine
reports ``SPILL_OVERFLOW`` and the banded pass never starts. The seek is a
three-stage pipeline with no RAM and takes the number of strips plus three
cycles, 19 cycles for the 16 strips of the specification's 1000 x 1000
example. The checkpoint slots start at the scratch base plus B, and the engine
gives this base and R to the sweep, held for the whole pair.

Cycles
~~~~~~

``make traceback_cycles`` runs four 1000 x 1000 protein pairs on the unit bench
twice and prints where the cycles go, from the first sequence read to the B
response of the last record. The first run has every read at 200 cycles from
its AR handshake to its first R beat, and B responses 1 to 200 cycles after the
last W beat. The second draws the read latency at random up to 200 cycles.
Either run fails above 100,000 cycles. The work list read is counted apart,
from the moment the ring writes are in to the first sequence read. The table
gives the run at 200 cycles and, in its last row, the totals of the random run.

==================== ============= ========= =========== ========
Phase                Near diagonal Long gaps Widest band 799 runs
==================== ============= ========= =========== ========
Set-up               42            35        26          39
Forward pass         35,829        35,818    35,830      35,791
Reverse pass         35,826        28,024    35,800      35,832
Banded pass          5,881         9,566     10,984      5,915
Window reruns        6,243         10,996    11,797      6,293
Walk                 3,121         3,100     3,075       3,715
Transcript and ring  63            134       100         174
writes
Total                87,005        87,673    97,612      87,759
Work list read       229           229       229         232
Total, random        86,390        86,927    96,597      87,092
latency
==================== ============= ========= =========== ========

A full pass is mostly columns (32,032 advances for 32 strips of 1,001 columns),
then the drain (2,112) and the row load (about 50 cycles a strip with the
bench's profile loader, and the query read of the first strip). The boundary
reads of a strip are in the ring before the chain reaches them, so a full pass
waits for no read. The widest band, from (501, 1) to (1000, 1000), has 16
strips of about 564 columns, 10,052 words in five windows and four
checkpoints, and it is the shape that comes closest to the target. Every rerun
starts at the strip that holds its window's first word, so the reruns cost
about one more banded pass in all. The first strip of a rerun reads its whole
top row from the slot, a beat every fourth cycle, and a residue beat every 16
cycles. The traceback client's landing region in the DMA holds 48 beats, which
at 200-cycle reads carries only about 0.23 beats a cycle, so in the widest band
this strip waits about 180 cycles a rerun (729 in all). With the bench seeds
alder, birch, cedar and dune at 200 cycles the widest band takes 97,612 to
98,459 cycles.

The direction RAM of 2,048 words maps to eight ``fakeram_256x128`` macros
(11,236 um^2 by their footprints). At 1,024 words it would take four (5,618
um^2) and bring the engine's macros to about 7,300 um^2, within their budget.
It doubles the windows and the checkpoints, though, and the reruns then decide
the count. We ran ``make traceback_cycles`` with ``TbDirDepth`` and the
model's window size at each depth. The table gives the totals with every read
at 200 cycles, and in parentheses with read latency random up to 200 cycles.

================ ======== ================= ================= ================== =================
Direction RAM    Windows  Near diagonal     Long gaps         Widest band        799 runs
                 (widest)
================ ======== ================= ================= ================== =================
2,048 words      5        87,005 (86,390)   87,673 (86,927)   97,612 (96,597)    87,759 (87,092)
1,024 words      10       87,787 (86,984)   89,846 (88,315)   103,240 (100,187)  88,536 (87,768)
================ ======== ================= ================= ================== =================

At 1,024 words the widest band misses the target at both latencies, with its
reruns at 17,378 cycles against 11,797, so the RAM stays at 2,048 words, and
the engine's macros stay above their budget.

Errors and stop
~~~~~~~~~~~~~~~

A read or write that gets SLVERR or DECERR, and a pair whose scratch need is
larger than the scratch area, is reported once to the command processor, which
then stops the job. Under ``job_stop`` the engine keeps a request that is on
offer until it is taken, takes every beat and response still due, writes the
beats of the boundary burst at the head of its queue, and drops everything
else. The DMA takes a write request only once all its beats are staged, so the
engine sends beats for the head burst alone. The burst on offer at the stop is
then the only one with beats in the DMA, and the bursts queued behind it can be
dropped with their beats. The engine never pulses done for a stopped job.

Timing
~~~~~~

The engine's long paths were fan-outs of job-wide signals and chains of
arithmetic from a strip counter into a reader, all in one cycle. We cut them
with registers in places where the engine has a cycle to spare.

* ``job_stop`` goes through a register of the engine's own, so the stop
  reaches the readers' fill counts (``used_q`` and ``drop_q``) from a flop.
* The scoring constants (gap costs, and the nucleotide match, mismatch and N
  scores) reach the 32 elements from the group registers of the array, and
  the slot into element 0 takes the gap open cost from the first group.
* The pass rectangle and band are registers, loaded in the pass state, and
  the sweep starts a cycle later, so the first strip's geometry no longer
  starts at the end row.
* Each read stream forms its next command over two cycles, the strip geometry
  of its strip counter in the first and the read command in the second. A
  stream therefore pushes a command at most every third cycle, which costs
  nothing because the streams run strips ahead of the chain.
* The geometry of the chain's next strip is kept in a register and taken at
  the strip switch.
* The scratch base is page aligned, so the spill adds only the seven page bits
  that the beat index reaches, and a carry out of them selects the base's
  upper bits plus one from a register.
* The work list address takes the ring base as the engine starts and adds the
  offset of slot 1 once the ring writes are in, so the ring base reaches no
  adder.

The registered stop lets the engine run one cycle into a stop. A read it
issues in that cycle is served by the DMA and counted as outstanding, a record
it offers is dropped by the result writer, and a done of that cycle is masked
by ``job_stop`` itself. Idle stays low until the stop is seen, and the command
processor samples idle no earlier than the second cycle of the stop.

``make engine_timing`` maps ``uv_traceback`` alone with the Yosys settings of
``make element_area`` and times it with OpenSTA at the slow corner, with the
port budgets that the engine's partition run takes from the partition table
of the constraint file (see the README, Place and route). The table below was
measured before that table existed, with a third of the period (574 ps) on
each side of every port. That is pessimistic for the job configuration, which
the command processor holds in registers for the whole job. Standard-cell
area and setup slack, before these registers and with them:

============================ ======== ======== ========== ==========
Figure                       Protein  Protein  Nucleotide Nucleotide
                             before   with     before     with
============================ ======== ======== ========== ==========
Standard cells (um^2)        8,389.71 8,834.36 8,508.51   9,012.04
Register to register (ps)    -251.6   +296.2   -354.8     +341.7
From inputs (ps)             -602.5   +90.7    -655.9     +146.0
To outputs (ps)              -485.8   +158.5   -340.2     +146.0
Failing endpoints            2,534    0        3,356      0
============================ ======== ======== ========== ==========

The registers cost about 445 um^2 in the protein build and 504 um^2 in the
nucleotide build, with 651 and 672 more flops. Before them
the worst path from an input ran from the gap extension cost into the
elements, and the worst to an output from the scratch base to the spill's
write address.

After the cuts of the control (see Area below) and with the partition table's
budgets, the protein engine keeps +195.4 ps from its inputs, +286.8 ps from
register to register and +98.2 ps to its outputs (``make
engine_timing-protein``). The nucleotide engine keeps +196.0 ps from its
inputs, +288.2 ps from register to register and +350.0 ps to its outputs
(``make engine_timing-nucleotide``). No endpoint fails in either build. In
both builds the worst path from an input starts at the record ready
(``rec_ready_i``). The worst to an output ends at the select to the array
(``tb_sel_o``) in the protein build and at the record valid (``rec_valid_o``)
in the nucleotide build.

Area
~~~~

``make engine_timing`` maps the engine alone twice, flat for its total and
with its modules kept apart for the split below. The protein engine has
6,047.84 um^2 of standard cells flat and the nucleotide engine 6,142.76 um^2.
Kept apart, the protein engine's modules add up to about 6,900 um^2, because
no logic is shared or simplified across their edges, so the split shows where
the area sits rather than exact shares.

================================== ========= ===========================================
Submodule                          um^2      Contents
================================== ========= ===========================================
32 elements with their cells       3,205     chain of ``uv_tb_pe`` and the adder,
                                             majority and clock-gate cells inside them
Read streams' readers (4)          505       burst queues and landing control
FIFOs (9)                          285       burst and tag queues, the spill's request
                                             and response queues, unpack commands
``uv_traceback``                   248       pass and checkpoint registers, the state
                                             machine, the scratch checks and the header
``uv_traceback_list``              157       work list read and the pair register
``uv_traceback_sweep``             583       strip control, feed, direction writes, row
                                             routing
``uv_traceback_walk``              374       walk, runs and operation records
Fetch, boundary fetch, plan        651       stream commands, strip geometry and the
                                             checkpoint rule (one plan, shared)
``uv_traceback_seek``              189       strip walk for the scratch need and reruns
Row buffer, spill, unpack,         704       row buffer control, spill packing and
RAM wrappers, read mux, other                addresses, code unpacking, macro ports,
                                             the array's constant copies
================================== ========= ===========================================

Without the elements the engine's control is about 2,840 um^2 of the flat
figure, against a budget of about 1,500. Before the cuts below it was about
4,830 (8,003.78 um^2 flat). The checkpoints, the seek and the split of wide
strips added to it, and the single walk removed the run RAM (four
``fakeregfile_128x64``). We made these cuts:

* The pass is held once, as its rectangle, its band and two mode bits, and the
  seek, the walk and the sweep all read it. A rerun's window and start come
  straight from the walk's window register and the seek's results.
* The band pass takes the reverse pass's best row and column as its
  rectangle, so the band follows from their difference, and the header forms
  the start cell from them.
* A record of the work list goes straight into the pair register, without a
  copy of its first beat, and only the fields the engine uses are kept.
* Copies of the sweep's word count, the walk's run count and the job's
  scoring constants are gone. The array's group registers are the only copies
  of the constants in the engine, and the protein build keeps no copies of
  the nucleotide scores.
* The chain and the boundary stream share one strip plan, the checkpoint slots
  are page offsets from one base, and data registers that are read only under
  a registered valid load without an enable.
* A reader's burst queue holds only each burst's length and direction, its
  counters follow from the ring pointers, and it keeps the burst address as a
  page and a beat index. Only the code bits of each lane land, and the query's
  landing buffer is deep enough to map to two ``fakeregfile_32x46`` instead of
  686 um^2 of flops (three in the nucleotide build).
* Band edges take 17 bits and direction words 25, the widths the
  specification's ranges need.
* Positions, words and pair data are written before they are read, so they
  have no reset, as in the datapath.
* The walk looks up a strip's geometry once as it enters the strip, and its
  operation record shifts under a clock gate.

What is left is spread thinly: the readers, the sweep, the fetch and boundary
fetch, the walk's 240-bit operation record (about 70 um^2 of flops) and the
direction RAM wrapper's output select.

Packed queries
--------------

A packed job runs up to eight short queries side by side in one pass over the
database, so that short queries keep the array busy. What software sees is
in the interface specification, Packed jobs.

The array is cut into eight groups of G = P/8 elements, 16 in the protein build
and 64 in the nucleotide build (``QueryGroups`` and ``query_group_pes`` in
``uv_pkg``). These are not the groups of ``ArrayGroupPes`` elements that carry
copies of the job constants and the advance, although the two coincide in the
protein build. A query takes ceil(length/G) whole groups, starting at a group
boundary, in the order of the query table. Its rows past its length are
inactive, as in the last strip of an unpacked job, and the groups after the
last query are inactive as well. The groups add up to at most 8, so a packed
job is always one strip and nothing is spilled or refilled.

On chip we keep only what the pass uses: a query-start, a query-end and a
last-row-active bit per group, the query index of each group that ends a query,
and per query the threshold and the list count. Query addresses and lengths
stay in the table in memory, and the traceback engine reads them again when it
traces a pair.

Group boundaries
~~~~~~~~~~~~~~~~

Every packed query must give exactly what it gives run alone. Two pieces of
logic at the group boundaries see to that. Both sit in ``uv_array`` between the
groups, outside ``uv_array_pe``, so the element and its area figure are
untouched, and their cells count as array cells.

* Entry gate. At the first element of a group that starts a query, the inputs
  from the element above (H, F and the running column maximum) are forced to
  zero, which is what element 0 sees in strip 0. H minus the gap open is forced
  to minus the gap open and the row above counts as inactive, in the same link
  codings. The residue code and the tags pass on unchanged, so every group sees
  the same database stream with the same skew. There are seven gates, in front
  of groups 1 to 7. Each registers its start bit and its forced h_open from the
  group's copy of the job constants, which is safe because both are set long
  before the pass's first slot reaches the group.
* Exit tap. The column maximum leaving element i covers the rows up to i - 1
  only, because element i + 1 is the one that merges H of element i. The tap of
  a group that ends a query therefore merges the group's last H into the column
  maximum first (only where that row is active), and compares the result with
  the sequence's best after that. Per stream it keeps the best of the current
  sequence and the first column that reached it, as the boundary manager's
  tracker does at the array output. When a sequence ends, the tap pushes a
  result (query index, stream, the sequence's position in its stream, score
  and end column) into a three-entry FIFO of its own. The two streams alternate
  on the advance parity like the element registers, so one pair of compares
  and one column counter serve both. The tap reads the link ahead of the next
  group's gate. All eight taps are ``uv_array_tap`` instances in ``uv_array``,
  clocked by their group's advance copy. Tap 7 sits at the array output and
  merges nothing, because element P-1 already merges its own H. The boundary
  manager's output tracker serves unpacked jobs only.

A sequence ends at a tap when the next slot of its stream is idle or
first-tagged, so the last sequence of a stream is reported only when an idle
slot follows it past the tap. At tap 7 that is two advances after the last
valid slot leaves the array, so a packed pass must keep advancing idle slots
until every result has arrived.

For example, take a protein job of eight 16-residue queries, a database
sequence equal to query 0 and a matrix with +5 on its diagonal. Query 0 alone
scores 80 at column 16, in its last row. A tap that compared the column maximum
leaving element 15 would see rows 0 to 14 only and report 75 at column 15, and a
1023 reached only in the last row would lose its flag. Every query whose length
is a multiple of G and that ends before group 7 would be wrong in the same way.
With the last H merged first, the tap reports 80 at column 16.

Collection and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The boundary manager collects the tap results round robin, in any order, and
completes each from its side store entry (database index, strand, length and
header address). Every tap reports the sequences of a stream in order, so the
store keeps per stream and query the position that the query reports next. The
oldest entry of a stream retires when the result collected is the last of the
job's queries to report it, which in a packed job can be before the sequence's
last column leaves the array. Because the collection order is free, no tap
waits for another. Results go on to the hit filter with their query index.

Only the tap FIFOs push back through the advance. The array advances only when
every tap FIFO has room for what the advance can still deliver, and the
collector drains the FIFOs while the array stands. A tap has room while its FIFO
holds at most one entry, and the array's ``tap_room_o`` is the AND of the eight.
Each room is decoded from the tap's own count register, so neither the advance
in flight nor the collector's ready reaches the boundary manager's next decision
through the array. The count already includes last cycle's pushes and pops. Say
a tap holds one entry in cycle t, when the boundary manager decides on the
advance of cycle t + 1. The advance of cycle t may still push, which brings the
FIFO to two, and the new advance pushes at most once more, into the third entry.
A tap whose results are taken in every cycle therefore never holds the array,
even when it ends a sequence on every advance, which ``test_array`` checks with
length-1 sequences back to back (``packed_short_rate``). The third entry, beyond
the two of the tap's budget under Targets, costs 35 data flops, a clock gate and
a pointer bit at each end in every tap. The side store never holds the advance.
As in release 1.0, a stream whose side store is full at a sequence boundary gets
idle slots while the other stream continues. If a full side store stalled the
advance instead, no entry could retire, because the results it waits for need
slots to move down the array, and a run of length-1 sequences would hang the
block. With idle slots the array keeps moving and the owed results keep
arriving, so a run of very short sequences slows down and nothing more. The
flush on a job stop empties the tap FIFOs with the rest of the array. Their room
comes back a cycle after the flush, and the drain after a job stop does not
wait for it.

A tap names its sequence by the position of the side store entry, counted per
stream from the pass start, and the store's pointers restart at every pass
start to match. The collector (``uv_boundary_collect``) takes one result per
cycle and reads the entry by stream and position in the same cycle, and the
completed result goes into the result FIFO in the next one, as the entry leaves
the RAM. It takes a result only when the FIFO has room for it and for the one
still in its pipeline, so nothing stalls after the take. The store counts the
result in the cycle after the take, from registers, because the taps' valid
and the pick already take most of the cycle (the valid comes back from the
array through the taps' enable, which a job stop clears). The report positions sit in flops beside the store
RAM, 16 of 6 bits, because the RAM's write port belongs to the streamer. They
carry one bit more than the store's pointers, since a query near the array
input can be a whole store ahead of the head. The output tracker is off in a packed pass, which leaves the RAM's read port to the collector, and
the advance then waits on the taps' room alone.

The drain count of an unpacked pass stops once the last valid slot has left
element P-1, which can be before the next slot of its stream reaches the tap
at the array output. A packed pass therefore goes on advancing idle slots
after the drain until every side store entry has retired. It ends when both
streams have ended, every entry has retired, the tap FIFOs and the collector
are empty and the result FIFO has drained. ``CELLS`` adds the pass's active
rows (the profile loader's ``packed_rows``) per residue that enters, and
``SEQS`` counts results, so it comes to sequences x strands x QCOUNT.

``make formal_collect`` proves the collector and the store counts by
k-induction for two and three taps with two and four entries per stream. An
abstract tap model ends the stored sequences of each stream in order, on
advances decided with the taps' room. The proof shows that every tap FIFO
stays within three entries, that each result reaches the result FIFO exactly
once with its own entry and payload, and that an entry retires exactly when
the last of its results is taken. A bounded run of 16 cycles with three taps
checks that a waiting tap is served within one round of the others.

Lists and records
~~~~~~~~~~~~~~~~~

The hit filter keeps a threshold and a top-64 list per query. The eight heaps
share one single-port RAM of 512 entries, heap q at base 64q. A heap's root is
its list's last entry, the worst one, so a result below the last entry of a full
list costs one RAM read and no write, and the only per-query state in flops is
the threshold and the count. Within a query, ties are broken as in an unpacked
job. At the end of the pass the heaps are drained, and each list record carries
its query index and its rank within its query.

The profile loader hands each query's threshold to the hit filter before the
pass starts. An unpacked job sends every result to heap 0 with the descriptor's
threshold, so its records and their order are those of release 1.0. The drain
takes the heaps in query order, and an empty heap costs one cycle. The heap RAM
holds 512 entries of 127 bits (a ``uv_result_t``), and its wrapper tiles it
over two ``fakeram_256x128`` macros.

A random order of n results gives about 64 x (1 + ln(n/64)) insertions per
list, about 280 per query at n = 2,000 and about 2,250 for eight queries. At
length 100 that is about 104 RAM cycles per 100 cycles during the first fill, a
stall of a few hundred cycles, and well under 1% of the RAM after it. The drain
grows from 64 to 512 pops of 12 to 18 cycles, 6,000 to 9,000 cycles, or 3 to
4.5% of a length-100 pass. List records therefore go out through the merged
bursts below as they are popped, so the writes overlap the drain.

A packed job can write up to eight hit records per sequence. Eight 16-residue
protein queries at threshold 1 against sequences of length 100 make 8 hit
records per 100 cycles, but one record per burst with 8 writes outstanding and
write responses after 200 cycles carries only 4, and the array would run at
about half rate. The result writer therefore merges records bound for
consecutive ring slots into one burst of up to 16 beats (eight records) that
never crosses a 4 KB boundary. A burst is issued when it is full, when no
record has come for a short time, or at the end of the pass. A slot reserved
for a transcript header ends the burst in front of it, because its header comes
later. Merged bursts carry 32 records per 100 cycles, four times the packed
peak, and unpacked jobs write through the same path.

Profile loader and traceback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The profile loader reads the query table (one beat per entry, in bursts of up
to 8 beats cut at a 4 KB page) and checks it entry by entry in table order, as
the specification gives: the residue address, a length of zero and the running
group total. G is a power of two, so the total needs a shift and a 4-bit add
per entry. Rows are shifted in from element P-1 first, so the whole table is in
before the first row. The loader then builds the pass's P rows: each query's
rows in its groups, inactive rows to the end of its last group, and inactive
groups after the last query. It checks every residue against the alphabet as
the row is built, loads the group bits and the taps' query indices, and hands
each query's threshold to the hit filter. Every group bit is cleared for an
unpacked job, so a packed job leaves nothing behind for the next one. A query
count of 0 or above 8 or a misaligned table is caught by the command processor
at once. Bus errors on the table read, aborts and reset act as in any job.

The loader keeps no copy of the table. After the check it builds the queries
from the last one down. Right behind the table (and the matrix) it asks for
every entry again, one per request, from the last entry down. We call these
the address beats. They reach the head of the read data ahead of any residue
beat, and the loader takes each one as soon as the requests of the query above
are out. It then asks for that query's residue beats and, for every query but
the last one built, for the entry of the query below once more. The rows take
that later copy of an entry when they reach the query's top group. The first
address beat serves the rows as well, because the rows above the last query
are inactive whatever its length. For example, a job of three queries reads
entries 2, 1 and 0, then the residues of query 2, entry 1, the residues of
query 1, entry 0 and the residues of query 0. The residue reads of all queries
therefore go out in one run as soon as the table has passed its checks, in
place of one read latency per query, and the only state added is a 4-bit count
of the address beats still to come. With the typical threshold (three
lengths, 30 seeds, README, Measured results), ``make
top_nucleotide_packed_throughput`` measures a ``SETUP`` of 1,098 to 1,714
cycles per job and ``make top_protein_packed_throughput`` one of 1,026 to
4,560. ``SETUP`` also counts the list drain at the end of the job, so the
protein figure rises with the share of hits.

An address beat at the head waits until the requests ahead of it are out, so
the beats behind it and the next request must fit in the profile's landing
region, or the loader would wait on itself. The head has already left the
region. The most is needed at the last address beat of eight queries of one
group each. Behind it are the residue beats of queries 7 to 1 and the entries
of queries 6 to 1, and the entry of query 0 is the next request, which is 14
beats (protein) and 21 (nucleotide) of the region's 32. The other address beats
have been taken by then, and the residues of query 0 are not yet asked for. A
whole burst must fit as well, which in the protein build is a 16-beat matrix
burst. The loader compares both with the region at elaboration, and an
assertion holds its beats in flight to the bound while an address beat waits. A
bus error on any entry or residue read stops the job with ``BUS_ERROR``, and
after an abort or a fault the loader drops every beat still in flight, as in an
unpacked job. In the protein build the matrix is read between the table and the
first entry, so a bus error on the matrix is reported only for a table that
passed its checks. The checks themselves sit in ``uv_profile_table``, which
also holds the group bits, the active row count and the thresholds on their way
to the hit filter.

With traceback selected, every hit or every list entry of every query is
traced, one pair at a time as in an unpacked job. The engine reads the traced
pair's query address and length from the table entry named by the record's
query index, and in the protein build the profile loader shifts that query's
32-row strips into elements 0 to 31 as for an unpacked pair.

Targets
~~~~~~~

A packed job must reach the rate of an unpacked one: at least 0.92 cell updates
per cycle per active row, from the counters over the whole job (``CELLS``
counts active rows only). It is measured for eight queries of exactly G
residues against 2,000 sequences of uniform length 100 to 1,000, in both
builds, in the nucleotide build also with both strands, and each with a typical
threshold and with threshold 1, so that every result is a hit. At length 100
the array then delivers 8 results per 100 cycles with one strand or both,
because a pair of strands takes as long as a pair of sequences.

In the array the feature adds eight taps of about 70 um^2 (per stream a best,
its column and a column count, a two-entry FIFO, two compares and an increment)
and seven entry gates of about 5 um^2. Outside the array it may add at most 300
um^2 in all, for the collector and side store counts, the hit filter's
per-query thresholds and counts, the loader's table read and group padding,
the engine's table read and the writer's burst merging. The protein share is
already below 65%, so the feature must not lower it. As built, the taps and
gates take 769 um^2 inside the array against about 595 in this budget, and the
feature adds 431 um^2 (protein) and 393 um^2 (nucleotide) outside the array
(``make synth-<build> area-<build>`` before and after the feature), so both
builds miss the 300 um^2 (README, Known issues).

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
Packed queries   the rate per active row of an unpacked  eight taps of about 70 um^2 and seven
                 job, and no loss of array share in      entry gates of about 5 um^2 in the array,
                 either build                            at most 300 um^2 added outside it
================ ======================================= ==========================================

Measured area and timing
------------------------

``make synth-<build>`` runs the OpenROAD flow's synthesis with every unit under
the top kept as its own module, so each standard cell belongs to exactly one
unit. Hierarchical optimization still removes logic behind tied-off ports across
unit boundaries. ``make area-<build>`` sums the library cell areas per unit, with
macros apart, and ``make timing-<build>`` times the netlist with OpenSTA at the
slow corner (ASAP7 SS libraries and the macro models) against the 575 MHz clock
of the constraint file.

Timing is before placement. Clocks are ideal, nets have no wire load, and the
reset synchronizer and the asynchronous reset pins are left out because the
reset net is not buffered yet.

Standard-cell and macro area in um^2, from ``make area-protein`` and ``make
area-nucleotide``, with the budget of every unit outside the array (protein,
then nucleotide where the two differ). The last column is the protein build of
the release synthesis, before packed queries, the descending stream bursts and
the placement fixes.

================== ========= ======= ========== ======= =============== ==========
Unit               Protein   Protein Nucleotide Nucl.   Budget          Protein,
                   std cells macros  std cells  macros                  release
================== ========= ======= ========== ======= =============== ==========
Alignment array       18,454       0     30,146       0                     17,565
Traceback engine       6,023  12,932      6,160  13,097 5,000                5,950
Database streamer        981       0      1,121       0 950 and 1,200          990
Boundary manager       1,240   2,347      1,244   2,347 1,200                1,120
DMA                    1,120   1,559      1,189   1,559 850                  1,060
Registers                733       0        736       0 450                    724
Command processor        419       0        414       0 350                    409
Hit filter               327   2,752        327   2,752 200                    231
Result writer            167       0        167       0 150                    152
Profile loader           236     309        227       0 250                    122
Reset synchronizer         1       0          1       0                          1
Top level                  5       0          5       0                          5
Total                 29,706  19,900     41,735  19,755                     28,328
================== ========= ======= ========== ======= =============== ==========

===================== =========== =========== ============ =========================
Figure                Protein     Nucleotide  Target       Make target
===================== =========== =========== ============ =========================
Array share           62.1%       72.2%       at least 65% ``make area-<build>``
Outside the array     11,252 um^2 11,590 um^2              ``make area-<build>``
Outside limit (35/65) 9,937 um^2  16,232 um^2              ``make area-<build>``
Worst setup slack     +138.8 ps   +124.7 ps   at least 0   ``make timing-<build>``
Worst hold slack      +37.0 ps    +37.0 ps    at least 0   ``make timing-<build>``
===================== =========== =========== ============ =========================

No path fails. In the protein build the worst path runs from the traceback
sweep's state register through the select to the array (``tb_sel``) into a
stage register of element 5 (+138.8 ps), and in the nucleotide build from a group register of the pass
constants into element 384 (+124.7 ps). The command processor drives
``job_stop_o`` and ``job_start_o`` from flops of their own, which removed the
nucleotide build's earlier miss of 58.8 ps on the stop net.

The outside figure is everything but the array, and its limit is 35/65 of the
array, which keeps the array at 65% of the standard-cell area. In the protein
build the outside is 1,315 um^2 over that limit. The traceback engine is 1,023
um^2 over its budget, and the streamer, the boundary manager, the DMA, the
registers, the command processor, the hit filter and the result writer are
over theirs by about 840 um^2 together. The profile loader is within its
budget. The nucleotide build meets the share with 4,643 um^2 to spare.

Both full builds are placed with ``make place-<build>``, which runs the
flow's timing repair after placement, and the figures use wires estimated from
the placement. An array element takes 128.25 um^2 (protein) and 55.38 um^2
(nucleotide) of its own cells, averaged over the array, against targets of 180
and 60 um^2. The array share after placement is 60.35% in the protein build
(18,326 of 30,365 um^2) and 70.71% in the nucleotide build (30,272 of 42,809
um^2). Placement adds buffers and sized-up cells outside the array, so the
protein share drops from 62.1% before placement.

After the timing repair the worst setup slack is +7.9 ps in the protein build
and +3.4 ps in the nucleotide build, with no failing endpoint, and the worst
hold slack at the slow corner is +52.5 ps in both (``make place-<build>``).
Before the repair the flow's report after detailed placement gives -55.5 and
-175.8 ps. In earlier placements what failed was the APB read data, the
traceback walk's column, run-length and direction registers, two stage
registers of traceback elements and the DMA's staging and tag writes, and each
of those was moved into registers or given a flop of its own.
For routing, the design is cut into partitions: the array at 32 or 64
elements, two groups of the units around the array, the traceback engine
without its sweep, and the sweep, as the README describes under Place and
route.

The measures below aim at what placement adds, long wires and buffer trees:

* Every DMA ready to a buffered client comes from a register (see DMA).
* The landing RAM read address is registered, so the drain arbiter no longer
  drives the macro address pins in its own cycle.
* The array, the boundary and the streamer handshakes each have their own copy
  of the advance register, one per group of 16 elements for the array.
* Each performance counter has its own copy of the clear register, so no clear
  net has more than about 100 loads.

Keeping the units apart costs about 2% against a flat synthesis (27,309 um^2
flat for the protein build before these changes, 27,879 um^2 with the units
kept).

