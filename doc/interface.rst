Ulva-SWA interface specification
================================

Ulva-SWA scores a query sequence against a database of sequences with the
Smith-Waterman local alignment recurrences and affine gap penalties. Software
places job descriptors in submission rings in memory and rings a doorbell. The
block reads the query, the substitution scores and the database, computes the
best local alignment score of every database sequence, and writes threshold hits,
a sorted list of the 64 best hits, optional alignment transcripts and a
completion entry into the job's result ring. It then raises its interrupt. A
packed job scores up to eight short queries against the same database in one
pass (see Packed jobs).

Everything a host or a testbench can observe is defined here: the ports, the
registers, the memory formats, the scores and the error behaviour. The internal
design is described in ``architecture.rst``.

Builds
------

The same RTL is built in two configurations, chosen with the top-level parameter
``Build``.

============ ========= =========================== ===========================================
Build        Elements  Residue code                Scores
============ ========= =========================== ===========================================
protein      128       5 bits, alphabet size per   32 x 32 matrix of signed 6-bit entries,
                       job (1 to 32)               loaded per job
nucleotide   512       3 bits: A=0, C=1, G=2, T=3, match, mismatch and N scores, signed
                       N=4; 5 to 7 are invalid     6-bit, per job
============ ========= =========================== ===========================================

The number of elements is called P below. A query of m residues runs in
ceil(m/P) strips, and a packed job always runs in one strip. Strips are
invisible to software except through the spill area and the performance
counters.

Ports
-----

=================== ====== ======= =================================================
Port                Dir    Width   Description
=================== ====== ======= =================================================
``clk_i``           in     1       Block clock, 575 MHz
``rst_ni``          in     1       Active-low reset, asynchronous assertion
``apb_psel_i``      in     1       APB4 select
``apb_penable_i``   in     1       APB4 enable
``apb_pwrite_i``    in     1       APB4 write
``apb_paddr_i``     in     12      APB4 byte address
``apb_pwdata_i``    in     32      APB4 write data
``apb_pstrb_i``     in     4       APB4 write strobes
``apb_pprot_i``     in     3       APB4 protection, ignored
``apb_prdata_o``    out    32      APB4 read data
``apb_pready_o``    out    1       APB4 ready
``apb_pslverr_o``   out    1       APB4 error
``axi_aw*``         out/in         AXI4 write address: id (4), addr (48), len (8),
                                   size (3), burst (2), lock, cache (4), prot (3),
                                   qos (4), valid, ready
``axi_w*``          out/in         AXI4 write data: data (128), strb (16), last,
                                   valid, ready
``axi_b*``          in/out         AXI4 write response: id (4), resp (2), valid, ready
``axi_ar*``         out/in         AXI4 read address, same fields as write address
``axi_r*``          in/out         AXI4 read data: id (4), data (128), resp (2), last,
                                   valid, ready
``irq_o``           out    1       Level interrupt, high while an enabled interrupt
                                   status bit is set
=================== ====== ======= =================================================

Every AXI burst has SIZE 4 (16 bytes per beat), BURST INCR, 1 to 16 beats, a
16-byte aligned address and never crosses a 4 KB boundary. LOCK is 0, CACHE is
``0011``, PROT and QOS are 0, and WSTRB is all ones. At most 16 read bursts and 8
write bursts are outstanding at any time. Each internal client uses one fixed ID,
so the memory may reorder responses of different IDs. A burst that gets SLVERR
or DECERR still completes in full: every W beat is sent and every R beat and B
response is taken.

================ ==== ======== =============================================
Client           ID   Channel  Traffic
================ ==== ======== =============================================
command          0    read     descriptors
profile          1    read     matrix and query
stream headers   2    read     segment lists and sequence records
stream A         3    read     residues
stream B         4    read     residues
refill           5    read     spill area
traceback read   6    read     result ring, sequences, scratch area
spill            0    write    spill area
traceback write  1    write    scratch area
result           2    write    result ring
================ ==== ======== =============================================

The stream header client reads whole segments, residues included, while the
stream A and B clients read the residues of the sequences they carry. A bus
error on a residue can therefore be reported with client 2, 3 or 4.

The failing-client field of ``ERR_INFO`` uses its own encoding: 0 command, 1
profile, 2 stream headers, 3 stream A, 4 stream B, 5 refill, 6 traceback read,
8 spill, 9 traceback write, 10 result.

Clock and reset
---------------

There is one clock. ``rst_ni`` is synchronized inside the block by two flops.
Assertion acts at once, and the internal reset is released on the second rising
edge of ``clk_i`` after ``rst_ni`` rises, or the third if ``rst_ni`` rises within
the setup and hold window of an edge. A reset returns every register to its reset
value, empties every queue state (head, tail, halt, abort) and abandons the
running job without writing anything.

While the internal reset is asserted, ``apb_pready_o`` is low, so an APB access
that starts then waits, and ARVALID, AWVALID, WVALID, RREADY and BREADY are low.
The first cycle after the release counts as the first access cycle of an access
that is waiting, so the access completes one cycle later, with the usual wait
state, and sees the reset values. For example, an access whose setup phase is
in the first cycle after ``rst_ni`` rises spends one access cycle in reset and
one in its wait state, and completes in its third access cycle. If ``rst_ni``
rose within the setup and hold window, the release comes one edge later and the
access spends two access cycles in reset and completes in its fourth.

If the internal reset asserts during an access, ``apb_pready_o``,
``apb_pslverr_o`` and ``apb_prdata_o`` go low at once and the transfer does not
complete. A write that already took effect is undone by the reset. A requester
that holds the transfer through the reset gets it performed again after the
release, as above, so a write then takes effect once on the reset values.

The block's reset is also the reset of its AXI port. The interconnect and memory
behind that port must be reset together with the block, because a reset in the
middle of a burst abandons it on the block's side (W beats that were not sent are
never sent, and R beats and B responses that arrive for abandoned bursts would be
taken for new ones). A testbench resets its memory model with the block.

Registers
---------

All registers are 32 bits wide at word-aligned addresses. Every access, read or
write, has exactly one wait state. ``PREADY`` is low in the first access cycle
(``PSEL`` and ``PENABLE`` high) and high in the second, which completes the
transfer. The first access cycle does the work: a write takes effect at its
end, one cycle before ``PREADY``, and a read samples the register at its end.
``PRDATA`` and ``PSLVERR`` come from registers loaded at that edge and are
presented in the second cycle. A write is followed by at least a setup phase
before the next access samples anything, so a read that follows a write to the
same register returns the written value. ``PSLVERR`` is high only in the
completing cycle of a failing transfer, and ``PRDATA`` is 0 in every cycle other
than the completing cycle of a read. The counters (see Performance counters)
are the only registers with a read side effect.

An access to an address that is not in the map, or that is not word-aligned,
completes with ``PSLVERR`` and has no effect. Writes to read-only registers are ignored without
an error, and write-only registers read as 0. Bits that no table names read as
0, and writes to them are ignored. A write updates only the bytes whose
``PSTRB`` bit is set. For ``Q_CTRL`` and ``PERF_CTRL`` the bytes that are
not strobed count as 0. ``PPROT`` is ignored.

Global registers
~~~~~~~~~~~~~~~~

============== ======= ====== ===============================================
Name           Offset  Access Description
============== ======= ====== ===============================================
``ID``         0x000   RO     Build identification
``CTRL``       0x004   RW     Global enable
``STATUS``     0x008   RO     Activity
``IRQ_STATUS`` 0x010   W1C    Interrupt status
``IRQ_ENABLE`` 0x014   RW     Interrupt enable
``ERR_INFO``   0x018   RO     Last job that ended with an error
``SPILL_LO``   0x020   RW     Spill area base, bits 31:12
``SPILL_HI``   0x024   RW     Spill area base, bits 47:32
``SPILL_SIZE`` 0x028   RW     Spill area size in bytes, bits 31:12
``SCR_LO``     0x030   RW     Traceback scratch base, bits 31:12
``SCR_HI``     0x034   RW     Traceback scratch base, bits 47:32
``SCR_SIZE``   0x038   RW     Traceback scratch size in bytes, bits 31:12
============== ======= ====== ===============================================

================ ======== ========= =================================================
Register         Bits     Reset     Field
================ ======== ========= =================================================
``ID``           7:0      0x01      Version
\                8        build     0 protein, 1 nucleotide
\                31:16    P         Number of array elements (128 or 512)
``CTRL``         0        0         ``ENABLE``: jobs are started only while set. A
                                    running job is not affected by clearing it.
``STATUS``       0        0         ``BUSY``: a job is running
\                2:1      0         Queue of the running job
\                7:4      0         Halted queues, one bit per queue
\                11:8     0         Queues with pending jobs (head differs from tail)
``IRQ_STATUS``   3:0      0         ``DONE[q]``: a job of queue q completed
\                7:4      0         ``HALT[q]``: queue q halted after a register-only
                                    completion
``IRQ_ENABLE``   7:0      0         Enable for each ``IRQ_STATUS`` bit
``ERR_INFO``     7:0      0         Completion code
\                9:8      0         Queue
\                15:12    0         Failing client for a bus error, 0 for other
                                    codes
\                31:16    0         Descriptor index (ring slot of the descriptor)
``SPILL_LO``     31:12    0         Base address bits 31:12; bits 11:0 read 0
``SPILL_HI``     15:0     0         Base address bits 47:32
``SPILL_SIZE``   31:12    0         Size bits 31:12; bits 11:0 read 0
``SCR_*``                           As the spill registers
================ ======== ========= =================================================

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. Writing 1 to a
bit of ``IRQ_STATUS`` clears it. If an event sets a bit in the same cycle as a
write clears it, the bit stays set. ``ERR_INFO`` is updated by every job that
completes with a code other than 0, including register-only completions and
aborts.

The spill and scratch registers are sampled when a job starts. Writing them while
a job runs affects the next job only.

Queue registers
~~~~~~~~~~~~~~~

Each queue q (0 to 3) has eight registers at 0x100 + 0x20 x q.

============== ======= ====== ======= =============================================
Name           Offset  Access Reset   Description
============== ======= ====== ======= =============================================
``SQ_BASE_LO`` +0x00   RW     0       Ring base bits 31:6; bits 5:0 read 0
``SQ_BASE_HI`` +0x04   RW     0       Ring base bits 47:32 in bits 15:0
``SQ_SIZE``    +0x08   RW     0       Number of descriptor slots, bits 15:0.
                                      0 disables the queue.
``SQ_TAIL``    +0x0C   RW     0       Producer index (doorbell), bits 15:0
``SQ_HEAD``    +0x10   RO     0       Consumer index, bits 15:0
``Q_STATUS``   +0x14   RO     0       Bits 7:0 code of the last register-only
                                      completion, bit 8 halted, bits 31:16 its
                                      descriptor index
``Q_CTRL``     +0x18   WO     0       Bit 0 ``ABORT``, bit 1 ``RESUME``
``Q_DONE``     +0x1C   RO     0       Completed jobs, wraps at 2^32
============== ======= ====== ======= =============================================

A queue is idle when ``SQ_HEAD`` equals ``SQ_TAIL`` and none of its jobs is
running. ``SQ_BASE_LO``, ``SQ_BASE_HI`` and ``SQ_SIZE`` can be written only while
the queue is idle. Otherwise the write completes with ``PSLVERR`` and has no
effect. An accepted write to any of the three also sets ``SQ_HEAD`` and
``SQ_TAIL`` to 0 and cancels a pending abort of that queue. A write to
``SQ_TAIL`` with a value, after the strobed bytes are merged, not below
``SQ_SIZE`` completes with ``PSLVERR`` and has no effect.

Job submission
--------------

Software writes 64-byte descriptors into consecutive slots of a queue's ring,
slot i at ``SQ_BASE + 64 x i``, and then writes the index of the slot after the
last new one to ``SQ_TAIL``. Indices wrap from ``SQ_SIZE - 1`` to 0, so a ring of
N slots holds at most N - 1 pending jobs. The block owns the slots from
``SQ_HEAD`` up to ``SQ_TAIL`` and must not find them changed while it works on
them.

While ``CTRL.ENABLE`` is set and no job runs, the block starts the next job of the
lowest-numbered queue that has a pending job and is not halted. Queue 0 has the
highest priority. A running job is never preempted. Jobs of one queue run in ring
order. ``SQ_HEAD`` advances past a job when the job completes, in the same cycle
as ``Q_DONE`` increments and ``IRQ_STATUS.DONE[q]`` is set.

A job completes in one of two ways.

* Normally, through its result ring. The completion entry is written to slot 0 of
  the ring after every other write of the job has its B response, and the
  interrupt status is set after the completion entry's own B response.
* Through the registers only, when the block cannot use the job's result ring:
  the descriptor read fails, the ring fields are invalid, or the write of the
  completion entry fails. Then ``Q_STATUS`` gets the code, the halted bit and the
  descriptor index, ``IRQ_STATUS`` gets both ``DONE[q]`` and ``HALT[q]``, and the
  queue stops starting jobs until software writes ``Q_CTRL.RESUME``, which clears
  the halted bit (the code and index stay readable). Other queues continue.

Every job completes exactly once, and ``Q_DONE`` counts every completion of
either kind. ``SQ_HEAD``, ``Q_DONE`` and ``IRQ_STATUS`` are updated within 8
cycles of the response that ends the job: the completion entry's B response, or,
for a register-only completion, the descriptor read's last R beat or the failing
completion entry write's B response.

Abort
~~~~~

Writing ``Q_CTRL.ABORT`` captures the queue's ``SQ_TAIL`` at that moment. Every
job of that queue from ``SQ_HEAD`` up to, but not including, the captured index
completes with code ``ABORTED``. A running job of that queue stops unless its
completion entry write has already been issued, and then completes with
``ABORTED`` and no valid records. Pending jobs in the range complete with
``ABORTED`` without running. Like job starts, these completions wait for
``CTRL.ENABLE``. Their descriptors are still read to find the result ring, so
an unreadable descriptor or an invalid ring still gives a register-only
completion, with its own code. Jobs added by later doorbells run normally. A
second abort before the first range is done captures the tail again and so
extends the range. An abort of an idle queue has no effect. An abort of a halted
queue takes effect once the queue is resumed.

Issuing the completion entry write is a job's commit point. From then on an abort
does not change the job's code or its records. The block commits internally a few
cycles before AWVALID of the completion entry write rises on the AXI port, so the
outcome of an abort written close to that moment is given as a window below.

Memory formats
--------------

All structures are little-endian. Bit b of a structure is bit b mod 8 of its
byte b / 8. Reserved bits are written as 0 by the block and ignored when read.

Job descriptor
~~~~~~~~~~~~~~

64 bytes, 64-byte aligned (it sits in a ring slot).

========= =============== ===========================================================
Bits      Field           Meaning
========= =============== ===========================================================
1:0       ``TB_SEL``      Traceback selection: 0 none, 1 every threshold hit, 2 the
                          top-64 list, 3 invalid
2         ``FWD``         Score the forward strand
3         ``REV``         Score the reverse complement (nucleotide build only)
4         ``PACKED``      The job is packed: ``QUERY`` points to a query table of
                          ``QCOUNT`` entries (see Packed jobs)
13:8      ``ALPHA``       Alphabet size, 1 to 32 (protein build; ignored in the
                          nucleotide build)
29:16     ``QLEN``        Query length in residues, 1 to 8192. Ignored when
                          ``PACKED`` is set
37:32     ``GAP_OPEN``    Gap open cost, unsigned
45:40     ``GAP_EXT``     Gap extend cost, unsigned, at most ``GAP_OPEN``
57:48     ``THRESHOLD``   Hit threshold, unsigned. Ignored when ``PACKED`` is set
69:64     ``MATCH``       Nucleotide match score, signed
77:72     ``MISMATCH``    Nucleotide mismatch score, signed
85:80     ``NSCORE``      Score of any pair involving N, signed
127:96    ``TAG``         Copied into every record of the job
175:128   ``QUERY``       Query address, 16-byte aligned. When ``PACKED`` is set,
                          the query table address, 16-byte aligned
179:176   ``QCOUNT``      Number of queries of a packed job, 1 to 8. Ignored when
                          ``PACKED`` is clear
239:192   ``SEGS``        Segment list address, 16-byte aligned
255:240   ``NSEGS``       Number of segment list entries, at least 1
303:256   ``MATRIX``      Substitution matrix address, 16-byte aligned (protein;
                          its alignment is checked in both builds)
367:320   ``RING``        Result ring base, 32-byte aligned
407:384   ``RING_SIZE``   Result ring size in 32-byte slots, at least 1
========= =============== ===========================================================

The strand bits must be ``FWD`` only in the protein build and at least one of
the two in the nucleotide build.

Query and residues
~~~~~~~~~~~~~~~~~~

Residues are packed the same way in the query and in the database. In the
protein build each residue takes one byte. A byte value at or above ``ALPHA`` is
an invalid residue. In the nucleotide build each residue takes 4 bits, residue k
in bits 4(k mod 2)+3 to 4(k mod 2) of byte k/2. Values 5 to 15 are invalid. The
query is ``QLEN`` residues from address ``QUERY``.

Substitution matrix
~~~~~~~~~~~~~~~~~~~

In the protein build the matrix is 1024 bytes at ``MATRIX``. Byte 32q + d holds
the score of query residue q against database residue d in its low 6 bits as a
signed number (-32 to 31). Bits 7:6 are ignored. The matrix need not be
symmetric. In the nucleotide build the score of a pair is ``NSCORE`` if either
residue is N, otherwise ``MATCH`` if they are equal and ``MISMATCH`` if not.

Segment list and database
~~~~~~~~~~~~~~~~~~~~~~~~~

The database is a list of ``NSEGS`` segments. Each list entry is 16 bytes.

======== ========= ============================================
Bits     Field     Meaning
======== ========= ============================================
47:0     ``ADDR``  Segment address, 16-byte aligned
95:64    ``BYTES`` Segment length in bytes, a multiple of 16
======== ========= ============================================

A segment holds sequence records back to back from its first byte to its last.
A record is a 16-byte header followed by the packed residues, padded to a
multiple of 16 bytes. Header bits 15:0 hold the sequence length L (1 to 65535),
and the rest of the header is ignored. The next record starts right after the
padding. A segment of zero bytes holds no sequence.

Sequences are numbered in the order they appear, from 0, across segments in list
order. This number is the sequence's database index.

Result ring
~~~~~~~~~~~

The result ring is ``RING_SIZE`` slots of 32 bytes from ``RING``. Slot 0 holds the
completion entry, and the job's records fill slots 1, 2, 3 and so on in the order
the block writes them, except that a transcript header can be written after
its operation records, which take the slots above it. Which hit, list or header
record lands in which slot is not defined, so software must find those records
by their contents (type, query, database index, strand, rank). A job that needs
more than ``RING_SIZE - 1`` records ends with ``RING_OVERFLOW``.

Completion entry, slot 0:

======== ============== ======================================================
Bits     Field          Meaning
======== ============== ======================================================
7:0      ``TYPE``       0x80
15:8     ``CODE``       Completion code, see Errors
17:16    ``QUEUE``      Queue of the job
63:32    ``TAG``        Descriptor ``TAG``
95:64    ``RECORDS``    Number of valid records, in slots 1 to ``RECORDS``
127:96   ``HITS``       Number of hit records among them
143:128  ``INDEX``      Descriptor index in its submission ring
======== ============== ======================================================

When ``CODE`` is not 0, ``RECORDS`` and ``HITS`` are 0, and nothing in slots 1 and
up is valid, even if the block wrote there before it stopped. In a packed job
``RECORDS`` and ``HITS`` are the job's totals over all its queries.

Hit record (type 0x01) and list record (type 0x02):

======== ============== ======================================================
Bits     Field          Meaning
======== ============== ======================================================
7:0      ``TYPE``       0x01 hit, 0x02 list entry
8        ``STRAND``     0 forward, 1 reverse complement
9        ``SAT``        Score saturated at 1023
14:12    ``QUERY``      Query index in the packed job's table, 0 in an unpacked
                        job
25:16    ``SCORE``      Best local alignment score
63:32    ``INDEX``      Database index
79:64    ``END``        End column, 1-based, in the scored strand
95:80    ``LEN``        Sequence length
103:96   ``RANK``       List records: position in the query's list, 0 is best.
                        Hits: 0
175:128  ``ADDR``       Address of the sequence's header
223:192  ``TAG``        Descriptor ``TAG``
======== ============== ======================================================

Transcript header (type 0x03), one per traced pair:

======== ============== ======================================================
Bits     Field          Meaning
======== ============== ======================================================
7:0      ``TYPE``       0x03
8        ``STRAND``     Strand of the traced pair
9        ``BAND``       The optimal alignment leaves the band; no operations
10       ``LIMIT``      The exact score reached 32767; no operations
14:12    ``QUERY``      Query index of the traced pair, 0 in an unpacked job
31:16    ``SCORE``      Exact score (16 bits)
63:32    ``INDEX``      Database index
79:64    ``SCOL``       Start column, 1-based
95:80    ``ECOL``       End column, 1-based
109:96   ``SROW``       Start row (query position), 1-based
125:112  ``EROW``       End row, 1-based
159:128  ``OPS``        Number of runs in the operation records that follow
223:192  ``TAG``        Descriptor ``TAG``
======== ============== ======================================================

Operation record (type 0x04): bits 7:0 are 0x04, bits 15:8 the number of runs in
this record (1 to 15), and run k (0 to 14) is in bits 16k+31 to 16k+16. A run is
an operation in bits 15:14 (0 aligned pair, 1 insertion: a query residue against
a gap, 2 deletion: a database residue against a gap) and a length of 1 to 16383
in bits 13:0. A transcript of n runs takes ceil(n/15) operation records. A
transcript's operation records take the slots right after its header, in run
order. Runs are ordered from the start of the alignment to its end. Two adjacent runs have
different operations, except that a run longer than 16383 is split into runs of
16383 and a last run of the rest, all of the same operation.

Spill area
~~~~~~~~~~

A query of more than P residues uses the spill area (``SPILL_LO``, ``SPILL_HI``,
``SPILL_SIZE``) to carry each sequence's boundary column and best score from one
strip to the next. Sequence k of the job, with length L, owns a region of
16 x ceil(L/4) + 16 bytes. The regions of the forward strand are laid out back to
back in database order from the spill base. When both strands are scored, the
regions of the reverse strand are laid out the same way from the base plus half
the spill size, and each strand has half of the area. Column j (1-based) of the
sequence takes the 4 bytes at offset 4(j - 1) of its region: H in bits 9:0 and F
in bits 25:16 of the last row of the strip. The last 16 bytes of the region hold
the best score so far in bits 9:0 and its end column in bits 31:16. Bytes of the
last column beat past column L are written as 0. For example, a sequence of 10
residues owns 64 bytes: columns 1 to 10 in bytes 0 to 39, zeros in bytes 40 to
47 and the best record in bytes 48 to 63.

A job whose query needs more than one strip and whose regions do not fit in the
area ends with ``SPILL_OVERFLOW``. The check is made in strip 0 for each
sequence in database order, before any column of that sequence is written, so
the block never writes outside the area, but the regions of earlier sequences
may have been written when the job ends. A job of one strip does not use the
spill area and is never checked. Software must not use the spill area while a
job runs.

Scratch area
~~~~~~~~~~~~

The traceback engine keeps strip boundaries and checkpoints in the scratch area
(``SCR_LO``, ``SCR_HI``, ``SCR_SIZE``). Tracing a pair with a database sequence
of length L needs B + C x R bytes, where B is 8 x L rounded up to 4 KB, R is
4 x (L + 1) rounded up to 4 KB, and C is the number of checkpoints of the
pair's banded pass. B is checked against ``SCR_SIZE`` before the pair's first
pass, and B + C x R once its start cell is found, before its banded pass
writes anything. A pair that fails either check ends the job with
``SPILL_OVERFLOW``, and the block never writes outside the area. The
boundary rows take the first B bytes, and checkpoint c (0 to C - 1, in strip
order) holds the top-row input of its strip in the R bytes from B + c x R.
Which of these bytes a pair reads and writes, and their contents, are internal.

C counts direction words. Strip t of the banded pass (Traceback, item 3) with
a window of n(t) columns takes n(t) + 67 words, numbered from 0 in strip order,
so strip t starts at word W(t) = (n(0) + 67) + ... + (n(t - 1) + 67). Every
strip after the first that holds a multiple of 2,048 among its words
W(t) to W(t) + n(t) + 66 is a checkpoint, and C is their number. For example,
a 1000 x 1000 pair traced from (501, 1) to (1000, 1000) has dl = -516 and
dh = 16, so its 16 strips have windows of 536 to 564 columns and take 10,052
words in all, and strips 3, 6, 9 and 13 are checkpoints. With B = 8 KB and
R = 4 KB it needs 24 KB.

Scores
------

For query residues a(1..m) and a database sequence b(1..n), with the substitution
score w(a, b), gap open cost o and gap extend cost e, the block computes for
every cell (i, j)

.. code-block:: text

   E(i,j) = max(0, E(i,j-1) - e, H(i,j-1) - o)
   F(i,j) = max(0, F(i-1,j) - e, H(i-1,j) - o)
   H(i,j) = min(1023, max(0, E(i,j), F(i,j), H(i-1,j-1) + w(a(i), b(j))))

with H, E and F equal to 0 in row 0 and column 0. A gap of length k therefore
costs o + (k - 1) x e, and a descriptor with e above o is rejected. The 0 floors
on E and F do not change any H. The clamp at 1023 only lowers values, so the best
score of a sequence is exact when it is below 1023 and is 1023 exactly when the
true best score is 1023 or more. Such a score is reported as 1023 with ``SAT``
set.

The score of a sequence is the maximum H over all cells. Its end column is the
lowest column j that holds a cell with that maximum. A sequence whose every H is
0 has score 0 and end column 0. This does not depend on the strip size: a query
split into strips gives the same score and end column as a single pass.

In the nucleotide build the reverse strand of a sequence is its reverse
complement: the residues in reverse order with A and T, and C and G, swapped and
N kept. Its end column counts along the reverse complement. The forward and
reverse strands of one sequence are separate results with the same database
index.

Hits and the top-64 list
~~~~~~~~~~~~~~~~~~~~~~~~

A result is a hit when its score is at least ``THRESHOLD`` and above 0. A score of
0 is never a hit, even with threshold 0. Every hit is written once as a hit
record, at any time during the job.

The top-64 list holds the best hits of the job (of each query, in a packed
job), at most 64, in this order: higher
score first, then lower database index, then lower end column, then the forward
strand first. Results that are not hits never enter the list. After the database
pass, each list entry is written as a list record whose ``RANK`` gives its
position. Hit records and list records are both written, so a hit in the list
appears twice.

Traceback
~~~~~~~~~

``TB_SEL`` selects the pairs to trace: every hit record (1) or every list record
(2). Each traced pair gets one transcript header followed by its operation
records. The engine recomputes the pair exactly with 16-bit scores, using the
same recurrences without the clamp at 1023.

1. The exact score S is the maximum H of the pair. The end cell (ie, je) is the
   cell with H = S of lowest column, and among those of lowest row. If some H
   reaches 32767, the header has ``LIMIT`` set, ``SCORE`` is 32767, and the pair
   has no start, end or operations (those fields are 0).
2. The start cell (is, js) is found among the alignments that begin with an
   aligned pair at (is, js) and end with the aligned pair at (ie, je). Among those
   with score S, the start is the one of highest column, and among those of
   highest row.
3. The band is a staircase of column windows over strips of 32 rows counted
   up from the end row. Strip t (t = 0, 1, 2 and so on) holds rows
   top(t) = max(is, ie - 32t - 31) to bot(t) = ie - 32t, and its window is
   columns max(js, top(t) + dl) to min(je, bot(t) + dh), where
   dl = min(ds, de) - 16, dh = max(ds, de) + 16, ds = js - is and de = je - ie.
   The band is every cell (i, j) whose column lies in the window of the strip
   that holds row i. An alignment lies inside the band when every cell it
   takes is in the band. An aligned pair of a(i) and b(j) takes cell (i, j), a
   database residue b(j) against a gap between a(i) and a(i + 1) takes cell
   (i + 1, j), and a query residue a(i) against a gap between b(j) and
   b(j + 1) takes cell (i, j + 1). If no alignment inside the band from
   (is, js) to (ie, je) scores S, the header has ``BAND`` set and no
   operations follow. For example,
   a pair with (is, js) = (1, 1) and (ie, je) = (40, 40) has dl = -16 and
   dh = 16. Strip 0 holds rows 9 to 40 with columns 1 to 40, and strip 1
   holds rows 1 to 8 with columns 1 to 24, so cell (9, 40) is in the band
   although j - i = 31.
4. Otherwise the transcript is any alignment inside the band from (is, js) to
   (ie, je) whose score, recomputed from its runs, is S. Recomputing means adding
   w for every aligned pair and subtracting o + (k - 1) x e for every maximal run
   of k insertions or of k deletions.

Rows count query positions and columns count database positions, both from 1.
For the reverse strand, columns count along the reverse complement.

A transcript header may be written before or after its operation records.
Tracing a 1000 x 1000 pair takes at most 100,000 cycles from its first
sequence read to the B response of its last record, with read latency of up to
200 cycles. The time grows with the area of the pair and of its band. The
longest pair (8,192 x 65,535) with a band over the whole matrix takes about
3 x 10^8 cycles, and no other job runs in that time.

Packed jobs
-----------

A short query leaves most of the array idle, so a job can instead carry up to
eight queries that share one pass over the database. Software sets ``PACKED``
in the descriptor, writes the number of queries n (1 to 8) to ``QCOUNT`` and
points ``QUERY`` at a query table of n entries. The queries share everything
else in the descriptor: the database, the alphabet and substitution scores, the
gap costs, the strands, ``TB_SEL``, ``TAG`` and the result ring. ``QLEN`` and
``THRESHOLD`` are ignored, because each query has its own length and threshold
in the table.

Query table entry k (0 to n - 1) is the 16 bytes at ``QUERY + 16 x k``:

======== ============== ======================================================
Bits     Field          Meaning
======== ============== ======================================================
47:0     ``ADDR``       Address of the query's residues, 16-byte aligned
79:64    ``LEN``        Query length in residues, 1 to P
105:96   ``THRESHOLD``  Hit threshold of the query, unsigned
======== ============== ======================================================

The residues of query k are ``LEN`` residues from ``ADDR``, packed as in Query
and residues. Queries may share or overlap memory. The other bits of an entry
are reserved. The block reads each entry more than once while the job
runs, so software must not change the table until the job has completed.

The array's P elements form eight groups of G = P/8 elements, 16 in the
protein build and 64 in the nucleotide build. Query k takes ceil(``LEN``/G)
whole groups, and the queries take their groups in table order from group 0,
each starting right after the groups of the one before. Rows of a query's last
group beyond its length, and groups beyond the last query, are unused. The
groups of all queries must add up to at most 8. No query can then be longer
than P, and a packed job is always a single strip that never uses the spill
area. For example, in the protein build, queries of 40, 16 and 70 residues
take 3, 1 and 5 groups, 9 in all, and the job ends with ``BAD_LENGTH``. With
the last query at 60 residues they take 3, 1 and 4 groups and the job runs.

Each query of a packed job gives exactly the results that it would give run
alone as an unpacked job with the same database and scoring, that is, with
``QUERY`` = ``ADDR``, ``QLEN`` = ``LEN`` and ``THRESHOLD`` = the entry's
threshold, and every other field of the descriptor unchanged. This covers
every score, end column and ``SAT`` flag, which results are hits, the top-64
list with its order and ranks, and, with traceback selected, which pairs are
traced, every field of their transcript headers and the rules their operation
records meet (see Traceback). The placement of the queries in the array never
changes a result. The differences from the runs alone are these:

* Every hit record, list record and transcript header carries the index k of
  its query in ``QUERY``. Unpacked jobs write 0 there.
* Each query has its own top-64 list, whose list records have ranks 0 up
  within that query, so a packed job writes up to 64 x n list records.
* All records of all queries share the job's result ring, in any order, and
  the completion entry gives the job's totals: ``RECORDS`` counts every record
  of every query, and ``HITS`` every hit record of every query. A job whose
  records of all queries together are more than ``RING_SIZE - 1`` ends with
  ``RING_OVERFLOW``.
* With ``TB_SEL`` 1 every hit record of every query is traced, and with
  ``TB_SEL`` 2 every list record of every query. A transcript's rows count
  positions in its own query, from 1. A traced pair needs the same scratch
  area as in the run alone, and the check of Scratch area applies to it.

For example, a nucleotide job with ``FWD`` set, two queries and a database of
100 sequences produces 200 results. If query 0 has 5 hits and query 1 has 70,
the ring holds 75 hit records, 5 list records with ``QUERY`` 0 and ranks 0 to
4, and 64 list records with ``QUERY`` 1 and ranks 0 to 63, and the completion
entry has ``RECORDS`` = 144 and ``HITS`` = 75.

The descriptor checks of a packed job are made at once, as for any job (see
Errors). ``QCOUNT`` must be 1 to 8 and ``QUERY`` 16-byte aligned, and ``QLEN``
is not checked. The table is read and checked in full before any query residue
is read. Its entries are checked in table order, and within an entry, first
``ADDR`` (16-byte aligned, else ``BAD_DESCRIPTOR``), then ``LEN`` (0 gives
``BAD_LENGTH``), and then the groups of the entries so far (above 8 gives
``BAD_LENGTH``, so an entry whose ``LEN`` is above P always fails). The first
failing entry stops the job with its code. The residues of every query are then
checked against the alphabet as for an unpacked query, and an invalid one stops
the job with ``INVALID_RESIDUE``. An error response on a table read stops the
job with ``BUS_ERROR``, client 1 when the profile loader reads the table and
client 6 when the traceback engine reads it for a traced pair. Aborts and reset
act on a packed job as on any other.

Errors
------

======== ======================= ==================================================
Code     Name                    Meaning
======== ======================= ==================================================
0x00     ``OK``                  The job completed normally
0x01     ``BAD_DESCRIPTOR``      A descriptor, query table or segment list field is
                                 invalid
0x02     ``BAD_LENGTH``          A query or sequence length is out of range, or a
                                 packed job's queries take more than 8 groups
0x03     ``INVALID_RESIDUE``     A residue code is outside the alphabet
0x04     ``BUS_ERROR``           A read or write of the job got SLVERR or DECERR
0x05     ``SPILL_OVERFLOW``      The spill or scratch area is too small
0x06     ``RING_OVERFLOW``       The result ring is full
0x07     ``ABORTED``             The job's queue was aborted
======== ======================= ==================================================

========================================================= ======================= ==============
Case                                                      Code                    Completion
========================================================= ======================= ==============
Descriptor read gets SLVERR or DECERR                     ``BUS_ERROR``           registers only
``RING_SIZE`` 0, ``RING`` not 32-byte aligned, or ring    ``BAD_DESCRIPTOR``      registers only
end past 2^48
``TB_SEL`` 3, invalid strand bits, ``ALPHA`` 0 or above   ``BAD_DESCRIPTOR``      ring, at once
32 (protein), ``GAP_EXT`` above ``GAP_OPEN``, a
misaligned ``QUERY``, ``SEGS`` or ``MATRIX``, ``NSEGS``
0, or ``PACKED`` set and ``QCOUNT`` 0 or above 8
``PACKED`` clear and ``QLEN`` 0 or above 8192             ``BAD_LENGTH``          ring, at once
Query table entry with a misaligned ``ADDR``              ``BAD_DESCRIPTOR``      ring, job stop
Query table entry with ``LEN`` 0, or queries taking more  ``BAD_LENGTH``          ring, job stop
than 8 groups
Segment entry misaligned or not a multiple of 16 bytes    ``BAD_DESCRIPTOR``      ring, job stop
Sequence length 0, or a record past its segment's end     ``BAD_LENGTH``          ring, job stop
Invalid residue in a query or the database                ``INVALID_RESIDUE``     ring, job stop
SLVERR or DECERR on any other read or write of the job    ``BUS_ERROR``           ring, job stop
Spill or scratch area too small                           ``SPILL_OVERFLOW``      ring, job stop
More records than ``RING_SIZE - 1``                       ``RING_OVERFLOW``       ring, job stop
Abort of the job's queue                                  ``ABORTED``             ring, job stop
Completion entry write gets SLVERR or DECERR              ``BUS_ERROR``           registers only
========================================================= ======================= ==============

The descriptor checks are made in the order of the table, and the first failing
one gives the code. A job stop means that the block stops issuing reads and
writes for the job, lets every issued burst complete, and then writes the
completion entry with the code and zero records. A spill burst that the block
began to stage before the stop is still written, inside the spill area, so its
``AWVALID`` can rise after the stop. When several errors occur in one job, the
first one detected gives the code, and which one is first is not
defined. ``ERR_INFO`` records the code, the queue, the descriptor index and, for a
bus error, the client that saw it.

Where requests meet
-------------------

* Doorbell and abort on one queue. APB accesses are serial. An abort captures
  the tail as written by the last completed doorbell. A doorbell after the abort
  adds jobs that run normally.
* Abort and completion. An abort whose APB write completes 16 or more cycles
  before AWVALID of the job's completion entry write rises makes the job
  complete with ``ABORTED``. An abort that completes in the cycle in which that
  AWVALID rises, or later, leaves the job's code and records unchanged. In
  between, either outcome can occur. In every case the job completes exactly
  once, and its completion entry and records agree with the outcome.
* Records and the ring. Records of one job may be written in any order, each
  exactly once, in slots from 1 up, and operation records follow their
  transcript header. The completion entry is written after every record of the
  job has its B response.
* Spill and refill of one column. A strip's refill reads start only after every
  spill write of the previous strip has its B response, so a refill always reads
  the value of the previous strip.
* Register writes while a job runs. The spill and scratch registers, ``CTRL``
  and the configuration of other queues take effect for the next job. Ring
  configuration of a queue that is not idle is refused with ``PSLVERR``.
* Interrupt status. A clear and a set of the same bit in one cycle leave it set.

Performance counters
--------------------

============= ======= ====== ============================================================
Name          Offset  Bits   Counts
============= ======= ====== ============================================================
``BUSY``      0x200   64     Cycles in which a job is running
``ADV``       0x208   64     Array advances
``CELLS``     0x210   64     Cell updates: for each database residue entering the array,
                             the number of query rows of the strip (in a packed job, the
                             sum of the queries' lengths)
``STALL_IN``  0x218   32     Cycles of a database pass in which the array did not advance
                             because the next residue of a sequence, or its boundary
                             value, was not ready
``STALL_OUT`` 0x21C   32     Cycles of a database pass in which the array did not advance
                             because the output side had no room
``SETUP``     0x220   32     Cycles of a running job outside database passes
``SEQS``      0x224   32     Results produced (sequences times strands, and times
                             ``QCOUNT`` in a packed job)
``HITS``      0x228   32     Hit records
``TB``        0x22C   32     Cycles in which the traceback engine is busy
``PERF_CTRL`` 0x230   WO     Writing 1 to bit 0 clears every counter
============= ======= ====== ============================================================

The 64-bit counters have the low word at the offset and the high word at offset
+4. Reading the low word captures the high word, and the next read of the high
word returns the captured value. Both words of a read are sampled at the end of
its first access cycle. The other counters and the status registers likewise
return their value from that cycle, one cycle before ``PREADY``. Every counter
event, and the clear, is registered once before the counters. A counter read
therefore returns the events of the cycles before the read's setup cycle, and a
``PERF_CTRL`` clear drops every event up to the end of the write's first access
cycle. For example, ``BUSY`` read right after a clear of a running job returns
1, and 2 with one idle cycle between the two accesses. All counters reset to 0
and wrap. The array's efficiency for a job is ``CELLS / BUSY`` cell updates per
cycle.
