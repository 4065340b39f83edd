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
  in both builds, with its unit bench and top-level tests in `make test`.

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
make element_area       # area and timing of one array and one traceback element per build (outside CI)
make synth              # OpenROAD flow synthesis of both builds (outside CI)
make timing area        # slow-corner timing and unit areas of the synthesized netlists
make top_<build>_throughput_full_<100|400|1000>  # full-size throughput runs
make top_<build>_limits # 8,192-residue query against a 65,535-residue sequence
make traceback_cycles   # 1000 x 1000 protein traceback cycle count
```

`.ci/run` installs what it needs and runs `make lint elab`, then `make test`
with `make mutants` beside it. Each seed of a test is its own target (for
example `top_protein_search.first`), so `make -j` spreads long seeds over the
cores. `make synth` needs no memory-size override.

## Measured results

| Figure | Value | Target | Make target |
|---|---|---|---|
| Protein element area before placement | 140.33 um^2 | 180 um^2 after placement | `make element_area` |
| Nucleotide element area before placement | 58.86 um^2 | 60 um^2 after placement | `make element_area` |
| Element register-to-register slack, four-element chain, slow corner | 438.5 ps protein, 425.2 ps nucleotide | at least 0 at 575 MHz | `make element_area` |
| Traceback element area before placement | 299.66 um^2 protein, 211.19 um^2 nucleotide (410.18 and 303.63 before this design) | | `make element_area` |
| Traceback element register-to-register slack, four-element chain | 613.1 ps protein, 618.1 ps nucleotide | at least 0 at 575 MHz | `make element_area` |
| Cell updates per cycle, 2P query, lengths 100, 400, 1,000 (reduced sets) | protein 0.927 to 0.946 x P, nucleotide 0.934 to 0.941 x P | 0.92 x P | `make top_<build>_throughput_strips` |
| Cell updates per cycle, 2P query, 2,000 sequences of length 100 | protein 0.994 x P, nucleotide 0.988 x P | 0.92 x P | `make top_<build>_throughput_full_100` |
| Cell updates per cycle, 2P query, 2,000 sequences of length 400 | protein 0.998 x P, nucleotide 0.997 x P | 0.92 x P | `make top_<build>_throughput_full_400` |
| Cell updates per cycle, 2P query, 2,000 sequences of length 1,000 | protein 0.999 x P, nucleotide 0.999 x P | 0.92 x P | `make top_<build>_throughput_full_1000` |
| 8,192-residue query against a set with a 65,535-residue sequence | protein passed 4,376 checks, nucleotide passed 1,233 checks | scores equal to a single pass | `make top_<build>_limits` |
| 1000 x 1000 protein traceback | 112,224 cycles near-diagonal, 119,557 with long gaps | 100,000 | `make traceback_cycles` |
| Standard-cell area, synthesized | protein 37,518 um^2 (array 17,467, traceback engine 10,868), nucleotide 46,769 um^2 (array 29,228, traceback engine 8,288) | | `make synth-<build> area-<build>` |
| Macro area, synthesized | protein 21,144 um^2, nucleotide 21,021 um^2 | | `make area-<build>` |
| Array share of standard-cell area | protein 46.6%, nucleotide 62.5% | at least 65% after placement | `make area-<build>` |
| Worst setup slack, slow corner, 575 MHz | protein -310.9 ps, nucleotide -289.7 ps, all in the traceback engine (every other unit at least +258.7 ps protein, +264.0 ps nucleotide) | at least 0 | `make timing-<build>` |

The full-size throughput and limits runs were measured on earlier versions of
the design, before the DMA registered its client requests and the boundary
manager got one advance register per group of elements, and have not been rerun
on this one. The reduced throughput runs, which `make test` repeats, were
measured on this design.
The throughput runs use read latency random up to 200 cycles and count
`CELLS / BUSY`. The element figures come from Yosys with the ASAP7 slow-corner
Liberty and the mapping settings of `syn/config.mk`, before placement. Timing of
the synthesized netlist is before placement, with ideal clocks, no wire load
and the reset arcs left out. Placement and routing (`make pnr`) were not run.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason.

- The 1000 x 1000 protein traceback takes 112,224 cycles near-diagonal and 119,557
  with long gaps (`make traceback_cycles`) against 100,000. Two designs were tried (132,855 and
  179,245 cycles for the first). An earlier state of the second design, before
  the fixes that made every unit bench seed pass, took 102,947 and 109,060. Strip switches cost about 80 cycles more than
  planned, and an alignment whose band needs more than the 2,048-word direction
  RAM reruns the banded pass from its start for each window, because the
  checkpoint store of the band state is not built. Its cost therefore grows with
  the square of the window count.
- The traceback engine is 10,868 um^2 of standard cells in the protein build
  and 8,288 um^2 in the nucleotide build against a budget of about 5,000 um^2,
  so the array share is 46.6% (protein) and 62.5% (nucleotide) against 65%
  (`make area-<build>`). Two rounds were tried: the element redesign with
  registered job constants per group, then a slimmer traceback element (no
  carried column, a 6-bit band, clock gates instead of enables) and the spill
  staging FIFO in macros, which took the engine from 16,025 um^2. Most of what
  is left is the 193-bit protein row of each of the 32 elements with its
  32-to-1 select, and the engine's readers and their landing buffers.
- Timing misses 575 MHz by 310.9 ps (protein) and 289.7 ps (nucleotide) before
  placement (`make timing-<build>`), on paths inside the traceback engine only:
  the residue reader's 48-bit next address after a strip change, the strip
  geometry computed from the walk's row and the end column, and the work-list
  and boundary readers' fill counts after a command processor state change. Two
  rounds of fixes (registered DMA client ready outputs and split adders, then
  registered traceback read requests, a registered direction RAM write and strip
  width, registered DMA requests and per-group advance registers) took the
  design from -747.6 ps and -656.3 ps. The walk's direction RAM read address is
  still formed in the cycle of the read.
- The DMA's read landing RAM stays at 256 beats. The clients of a database pass
  need about 180 beats at 200 cycles of read latency, which is more than one row
  of 128 x 64 macros, so halving it is not possible with the macro shapes here.
  A lone client now gets a burst accepted every third cycle (not measured as a
  limit, and the throughput runs stay above target).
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
- Two of the 30 mutants in `dv/mutants/mutants.tsv` (m01, m09) survive every
  test tried, and a third (m31, drawn in place of m11, whose line is gone)
  survived `top_protein_search`. They are marked `known` there with their
  reasons, so `make mutants` lists them without running them and `make
  mutants-known` runs them. Two (m06 and m30, reset values loaded before any
  use) are waived. No eqy proof was written.
- `make format-check` fails on the testbench files and on some RTL files, which
  are not Verible-formatted.
- A clean-clone `.ci/run` with an empty HOME takes about 35 minutes on 8 cores
  (lint and elab 1.5 minutes, then `make test` with `make mutants` beside it),
  over the half-hour aim of the sign-off plan. The nucleotide top-level tests,
  the traceback tests above all, are the long pole.
- The stream readers need about 3 cycles per sequence to set up, so sequences
  shorter than about 3 residues run below one residue per cycle.
- When both streams are starved at a pass start, the array clocks idle slots,
  which adds to `ADV` without work.
- The APB read data and `PSLVERR` are combinational from the APB inputs.
- Simulators reset an asynchronous flop only on an edge of its reset, so the
  reset synchronizer's simulation model holds its output high until it has seen
  the input reset low. The traceback unit bench drives `uv_traceback` without
  the synchronizer and starts with its reset low.
- The coverage and formal targets of the sign-off plan are not built, and
  `make pnr` was not run.
