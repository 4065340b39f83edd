# Ulva-SWA

Ulva-SWA is a Smith-Waterman database-search engine with affine gaps for a
genomics accelerator ASIC. A linear array of processing elements holds the query
and the database sequences stream past it, two interleaved streams at a time, so
that every element finishes one cell update per cycle. A query longer than the
array runs in strips, with the boundary row kept in a spill area in memory. The
block takes jobs from four submission rings in memory and writes hits, a sorted
top-64 list, alignment transcripts and a completion entry into each job's result
ring. It has one AXI4 manager port (128-bit data, 48-bit address), one APB4
register port and a level interrupt, and targets 575 MHz on ASAP7.

```
      APB4 ──► regs ──► cmd ◄──────────────────────────┐
                 │       │ job configuration            │
                irq      ├──► profile ──rows──┐         │
                         ├──► db_stream ──residues──┐   │
                         │                    ▼     ▼   │
                         │                  array ◄─► boundary ◄─► spill area
                         │                                │ results
                         │                           hit_filter
                         │                                │ records
                         ├──► traceback ──transcripts──► result_writer
                         └────────────────────────────────┘
   every memory access ◄──── dma (AXI4 manager) ◄── profile, db_stream,
                                   boundary, cmd, traceback, result_writer
```

Two builds come from the same RTL through the top-level parameter `Build`:

| Build | Elements | Residues | Scores |
|---|---|---|---|
| protein | 128 | 5-bit codes, alphabet of up to 32 per job | 32 x 32 matrix of signed 6-bit entries per job |
| nucleotide | 512 | A, C, G, T, N | match, mismatch and N scores per job, both strands |

## Features

What works today, and is exercised by `make test`:

- Submission rings with four priority queues, doorbells, per-queue abort with
  a captured producer index, descriptor checks, register-only completion that
  halts a queue until it is resumed, error capture and the interrupt.
- The database pass for queries of 1 to 8,192 residues in strips of P rows:
  segment list walk, header parsing, both residue packings, pairing into two
  streams, the reverse complement in the nucleotide build, the two-stream
  affine-gap array with 10-bit saturating scores and the saturation flag, and
  per-sequence best score and end column.
- Spill and refill of the boundary row and the carried best record per sequence
  and strand, with read-ahead of the refill and flush of the array on a job stop.
- Threshold hits and the top-64 list in a heap, written into the result ring,
  with the completion entry written last after every B response.
- Job stop on errors and abort with flush of the array, and bus errors from any
  client.
- The DMA with up to 16 reads and 8 writes outstanding, one ID per client,
  registered client ready outputs and reserved landing space.
- Performance counters.
- The traceback engine (32 elements, 16-bit scores, exact forward pass, reverse
  pass for the start, banded pass with direction bits, run-length transcripts)
  in both builds. The protein top-level traceback tests pass. The unit bench and
  the nucleotide traceback tests do not pass yet (see the known issues).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, `uv_protein.f` and `uv_nucleotide.f` file lists, `common/` shared blocks and cell wrappers |
| `dv/` | Testbenches: `array/`, `dma/` and `traceback/` unit benches, `env/` AXI memory and APB models, `model/` the reference model, `top/` the top-level tests, `mutants/` the mutant table and its scripts |
| `doc/` | `interface.rst` (the specification), `architecture.rst`, `design_review.rst`, `test_plan.rst` |
| `syn/` | Elaboration checks, element area, synthesis, timing and area reports for the OpenROAD flow |
| `sw/` | `uv_swa_regs.h`, the register map and memory formats for software |
| `lint/` | Lint waivers, each with its reason |

## Running

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`, g++,
Python 3 and ccache, and for the targets outside CI the OpenROAD flow and
OpenSTA.

```
make test               # every unit and top-level test, three named seeds each
make lint elab          # Verilator -Wall and slang on both builds, Yosys checks
make mutants            # the committed mutant table, each row against its test
make top_known_fail     # tests that fail today (known issues), outside CI
make element_area       # area and timing of one element per build (outside CI)
make synth              # OpenROAD flow synthesis of both builds (outside CI)
make timing area        # slow-corner timing and unit areas of the synthesized netlists
make top_<build>_throughput_full_<100|400|1000>  # full-size throughput runs
make top_<build>_limits # 8,192-residue query against a 65,535-residue sequence
make traceback_cycles   # 1000 x 1000 protein traceback cycle count
```

`.ci/run` installs what it needs and runs `make lint elab`, `make test` and
`make mutants`.

## Measured results

| Figure | Value | Target | Make target |
|---|---|---|---|
| Protein element area before placement | 140.33 um^2 | 180 um^2 after placement | `make element_area` |
| Nucleotide element area before placement | 58.86 um^2 | 60 um^2 after placement | `make element_area` |
| Element register-to-register slack, four-element chain, slow corner | 438.5 ps protein, 425.2 ps nucleotide | at least 0 at 575 MHz | `make element_area` |
| Cell updates per cycle, 2P query, lengths 100, 400, 1,000 (reduced sets) | protein 0.934 to 0.942 x P, nucleotide 0.934 to 0.939 x P | 0.92 x P | `make top_<build>_throughput_strips` |
| Cell updates per cycle, 2P query, 2,000 sequences of length 100 | protein 0.994 x P, nucleotide 0.988 x P | 0.92 x P | `make top_<build>_throughput_full_100` |
| Cell updates per cycle, 2P query, 2,000 sequences of length 400 | protein 0.998 x P, nucleotide not run to the end | 0.92 x P | `make top_<build>_throughput_full_400` |
| Cell updates per cycle, 2P query, 2,000 sequences of length 1,000 | protein 0.999 x P, nucleotide not run to the end | 0.92 x P | `make top_<build>_throughput_full_1000` |
| 8,192-residue query against a set with a 65,535-residue sequence, protein | passed, 4,376 checks | scores equal to a single pass | `make top_protein_limits` |
| 1000 x 1000 protein traceback | 102,947 cycles near-diagonal, 109,060 with long gaps | 100,000 | `make traceback_cycles` |
| Protein standard-cell area, synthesized, this design | 42,742 um^2 (array 17,468, traceback engine 16,025), and 20,897 um^2 of macros | | `make synth-protein area-protein` |
| Array share of standard-cell area, protein, this design | 40.9% | at least 65% after placement | `make area-protein` |
| Worst setup slack, protein, this design, slow corner, 575 MHz | -747.6 ps (traceback engine paths; array +264.0 ps, every other unit above +237 ps) | at least 0 | `make timing-protein` |
| Array share and worst slack before the strips, element redesign and traceback engine were merged | protein 73.3% and +331.5 ps, nucleotide 83.3% and -286.7 ps | | `make area-<build> timing-<build>` |

The throughput runs use read latency random up to 200 cycles and count
`CELLS / BUSY`. The element figures come from Yosys with the ASAP7 slow-corner
Liberty and the mapping settings of `syn/config.mk`, before placement. Timing of
the synthesized netlist is before placement, with ideal clocks, no wire load
and the reset arcs left out. Placement and routing (`make pnr`) were not run.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason.

- The traceback unit bench passes its three seeds in the protein build
  (`make traceback_protein`) and two of three in the nucleotide build
  (`make traceback_nucleotide`, where seed birch ran past the target's
  900-second limit on a loaded machine, in its bus error phase). Both targets stay in the
  known-fail list (`make top_known_fail`) with `top_protein_traceback_abort` and
  the four `top_nucleotide_traceback_*` tests, which have not been rerun on the
  last engine fixes. In the first job after a scratch write error or a stop, the
  DMA's write side was seen to trip its request-against-last assertion.
- The 1000 x 1000 protein traceback takes 102,947 cycles near-diagonal and
  109,060 with long gaps (`make traceback_cycles`) against 100,000. Two designs
  were tried (132,855 and 179,245 cycles for the first). Strip switches cost
  about 80 cycles more than planned, and an alignment whose band needs more
  than the 2,048-word direction RAM reruns the banded pass from its start for
  each window instead of restarting from a checkpoint, so its cost grows with
  the square of the window count.
- The traceback spill's staging FIFO is 4,128 bits of flops, over the flow's
  4,096-bit limit for memories outside a macro, so `make synth` stops on it. The
  synthesized figures above were measured with `SYNTH_MEMORY_MAX_BITS=8192` on the command
  line (protein only). The FIFO must move behind the RAM wrapper (three
  `fakeregfile_32x46`).
- A spill area that is too small is found in strip 0 as each sequence is paired,
  not from the sum of the regions before strip 0, so earlier regions may already
  be written when the job ends with `SPILL_OVERFLOW` (never outside the area).
- Refill look-ahead is four sequences per stream, so long runs of very short
  sequences may see idle slots in refill strips (not measured).
- The nucleotide element is 58.86 um^2 before placement (`make element_area`)
  against 60 um^2 after placement and an aim of 55 um^2 before it. Placement
  was not run. The 111 flops (32.37 um^2) are what the two-step, two-stream
  scheme needs, and two redesigns (74.75 to 59.46, then 58.86 um^2) did not
  reach the aim.
- The protein build with the traceback engine misses the array share by far:
  40.9% against 65% (`make area-protein`). The engine alone is 16,025 um^2 of
  standard cells and 16,364 um^2 of macros against a budget of about 5,000
  um^2, and everything outside the array is 25,274 um^2 against 9,406 um^2.
  Its timing fails too: -747.6 ps from the engine's boundary reader into the
  DMA's landing-room count, and -689.8 ps into its direction RAM address
  (`make timing-protein`). The engine needs an area and timing pass.
- A protein run of the merged design before the array's job constants were
  registered per group of 16 elements failed setup by 3,967.5 ps on those
  unbuffered constants (a fan-out of 256 per bit). With the group copies the
  array has +264.0 ps. The nucleotide build of this design has not been
  synthesized.
- The nucleotide build missed 575 MHz before placement by 286.7 ps
  (`make timing-nucleotide`, before the merge, the last nucleotide run). The boundary manager's advance
  register drives every element's clock gate enable and the stream readers, and
  that net alone takes about 700 ps before buffering. A separate copy of the
  register for the array was tried and withdrawn, because it made the path
  worse. The protein area outside the array plus the traceback budget of about
  5,000 um^2 was 1,802 um^2 over 35/65 of the array (`make area-protein`).
- `top_<build>_initial_state` fails: with some random initial states
  (simulator seeds 3, 5, 9, 10 and 11 of 1 to 12) the array's simulation-only
  parity check (`ParityMatch`) fires two cycles after reset. The likely cause is
  the behavioural clock-gate latch keeping a random initial value in Verilator
  until its enable changes. Not yet fixed, and kept out of `make test`.
- Three of the 27 mutants in `dv/mutants/mutants.tsv` survive every test tried
  and are marked `known` there (m01, m09, m11, each with its reason), so
  `make mutants` lists them without running them and `make mutants-known` runs
  them. One more (m06, a reset value loaded before any use) is waived. The traceback engine's three rows are not
  drawn yet, because its own tests do not pass.
- `make top_nucleotide_limits` (8,192-residue query against a 65,535-residue
  sequence) was not run to the end. The protein run passed its 4,376 checks in
  25 minutes (`make top_protein_limits`).
- `make format-check` fails on the testbench files, which are not
  Verible-formatted. CI takes about 51 minutes on 8 cores, well over its
  ten-minute aim, because every random test runs three seeds and the mutants
  rebuild the simulators.
- The stream readers need about 3 cycles per sequence to set up, so sequences
  shorter than about 3 residues run below one residue per cycle.
- When both streams are starved at a pass start, the array clocks idle slots,
  which adds to `ADV` without work.
- The APB read data and `PSLVERR` are combinational from the APB inputs.
- The coverage and formal targets of the sign-off plan are not built, and
  `make pnr` was not run.
