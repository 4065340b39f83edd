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

This repository holds release 1.0 of the block and packed queries, the first
feature after it.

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
- Threshold hits and the top-64 list in a heap, written into the result ring
  in bursts of up to eight records to consecutive slots, with the completion
  entry written last after every B response.
- Job stop on errors and abort with flush of the array, and bus errors from any
  client.
- The DMA with up to 16 reads and 8 writes outstanding, one ID per client,
  registered client ready outputs and reserved landing space. The reverse
  strand is read in bursts of up to 16 beats, which the DMA hands to the
  stream reader highest address first.
- Performance counters.
- Packed jobs: up to eight queries from a query table share one pass over the
  database. Each query takes whole groups of P/8 elements, with an entry gate
  in front of its first group and an exit tap after its last, and has its own
  threshold, top-64 list and traced pairs. Every query gives the results it
  gives run alone as an unpacked job. The `top_<build>_packed_*` tests check
  every packed job against the model, and `packed_full`, `packed_lengths`,
  `packed_single`, `packed_group_end` and `packed_ties` also run each query
  alone on the block and compare.
- The traceback engine (32 elements, 16-bit scores, exact forward pass, reverse
  pass for the start, banded pass with direction bits, run-length transcripts)
  in both builds, with its unit bench and top-level tests in `make test`. In
  the protein build it borrows the substitution rows of array elements 0 to 31.
  The band is a column window per strip of 32 rows. Reruns of the banded pass
  start from checkpoints in the scratch area, whose need is checked before the
  banded pass. The first 512 columns of every strip's bottom row stay on chip,
  and each pair is walked once, with its header written last into a slot
  reserved for it.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, `uv_protein.f` and `uv_nucleotide.f` file lists, `common/` shared blocks and cell wrappers |
| `dv/` | Testbenches: `array/`, `dma/`, `hit_filter/`, `result_writer/`, `seek/` and `traceback/` unit benches, `env/` AXI memory and APB models, `model/` the reference model, `top/` the top-level tests, `coverage/` the coverage report and its exclusions, `tests/cases/` test inputs written for the project, `mutants/` the mutant table and its script |
| `formal/` | SymbiYosys proofs and their harnesses |
| `doc/` | `interface.rst` (the specification), `architecture.rst`, `design_review.rst`, `test_plan.rst` |
| `syn/` | Elaboration checks, element area, synthesis, timing, area and layout reports for the OpenROAD flow, and the netlist simulation |
| `sw/` | `uv_swa_regs.h`, the register map and memory formats for software |
| `lint/` | Lint waivers, each with its reason |

## Running

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`,
SymbiYosys with Yices and Bitwuzla, Verible, g++, Python 3 and ccache, and for the targets outside CI
the OpenROAD flow, OpenSTA and Icarus Verilog.

```
make test               # every unit and top-level test, three named seeds each
make test COVERAGE=1    # the same runs on simulators with coverage points, as CI runs them
make coverage-report    # coverage of those runs against the targets, as CI checks it
make simulators         # every simulator of make test, built without running a test
make lint elab          # Verilator -Wall, slang and the Verible format check, Yosys checks
make mutants            # the committed mutant table, each row against its test
make formal             # SymbiYosys proofs
make coverage           # both of the above in build/coverage, for one's own runs (COVERAGE_TESTS)
make mutants-draw       # new rows on the changed lines of MUTANT_FILES, with MUTANT_SEED and MUTANT_SINCE
make top_known_fail     # tests that fail today (known issues), outside CI
make element_area       # area and timing of one array and one traceback element per build (outside CI)
make engine_timing      # area and timing of the traceback engine alone per build (outside CI)
make synth              # OpenROAD flow synthesis of both builds (outside CI)
make timing area        # slow-corner timing and unit areas of the synthesized netlists
make place-<build>      # full-size floorplan, macro placement, placement and timing repair (outside CI)
make pnr                # every routed partition of both builds, one after another (outside CI)
make pnr-<build>        # the routed partitions of one build, one after another
make pnr-<build>-small  # the array alone at 32 or 64 elements, routed at both corners
make pnr-<build>-control  # the command processor, registers, profile loader, hit filter and result writer, routed at both corners
make pnr-<build>-stream # the DMA, boundary manager and database streamer, routed at both corners
make pnr-<build>-engine # the traceback engine without its sweep, with its RAMs, routed at both corners
make pnr-<build>-sweep  # the traceback sweep with its 32 elements, routed at both corners
make synth-<build>-<partition>  # the flow's synthesis of one partition alone, with its cell count
make port-budgets       # port timing of the partitions in the synthesized netlists, against the constraints
make port-budgets-update  # the constraints' partition table written afresh from those measurements
make layout-report-<build>[-<partition>]  # figures of a finished layout run
make netlist-sim-<build> netlist-bench-<build>  # one directed job on the netlist in Icarus, or on the RTL
make top_<build>_throughput_full_<100|400|1000>  # full-size throughput runs
make top_nucleotide_throughput_both_full_<100|400|1000>  # the same with both strands scored
make top_<build>_packed_throughput_full_<100|400|1000>  # full-size runs of a packed job of eight G-residue queries
make top_nucleotide_packed_throughput_both_full_<100|400|1000>  # the same packed job on both strands
make top_<build>_limits # 8,192-residue query against a 65,535-residue sequence
make top_protein_usecase[_traceback]  # 300-residue query against 3,000 sequences (outside CI)
make traceback_cycles   # 1000 x 1000 protein traceback cycle counts, in make test
make traceback_windows  # bands of many direction windows, reruns against the first run, in make test
make traceback_longest  # 8,192 x 65,535 pair on the traceback bench (outside CI; LONGEST_ROWS, LONGEST_COLS)
```

`.ci/run` installs what it needs and runs `make test COVERAGE=1` and `make
mutants COVERAGE=1` side by side on one job server with a job per core, and
then `make coverage-report` on the results of make test. `make lint elab` and
`make formal` run beside them at a lower priority, and the script prints the
time of each part. With `COVERAGE=1` every simulator has Verilator's line,
branch and covergroup points (`--coverage-line --coverage-user`) and each run
writes its data beside its log, so the coverage figures come from the same runs
as the test results. Its checks are given in the test plan, Coverage. A
simulator is built again when the setting changes. `make test` builds each simulator as its tests need it, and each
generated C++ file is compiled on its own, so one model spreads over every
core. Each seed of a test is its own target (for example
`top_protein_search.first`), and the longest seeds start first. The mutant
runner's copies build at the same relative paths and into the same ccache, so
they take their unchanged objects from the cache. A row builds as soon as make
test has started its test and runs once that test has passed there. A mutant's
test stops at its first failing seed. `make synth` needs no memory-size
override.

## Measured results

The table gives every target of the requirements beside its figure. Figures
are for this design unless the line says otherwise.

| Figure | Value | Target | Make target |
|---|---|---|---|
| Cell updates per cycle, 2P query, 2,000 sequences of length 100, 400, 1,000 | protein 0.994, 0.998, 0.999 x P and nucleotide 0.988, 0.997, 0.999 x P | at least 0.92 x P | `make top_<build>_throughput_full_<length>` |
| Cell updates per cycle, 2P query, reduced sets of length 100, 400, 1,000 (first seed) | protein 0.941, 0.942, 0.934 x P, nucleotide 0.935, 0.941, 0.939 x P | at least 0.92 x P | `make top_<build>_throughput_strips` |
| Cell updates per cycle, both strands, 2P query, 2,000 sequences of length 100, 400 | nucleotide 0.994, 0.998 x P (length 1,000 not run), reverse strand in bursts of up to 16 beats | at least 0.92 x P | `make top_nucleotide_throughput_both_full_<length>` |
| Register port access | one wait state on every read and write, with `PRDATA` and `PSLVERR` from registers; the APB checker holds every top-level test to it, and `apb_timing` passes 3 seeds in each build (transfers back to back and with idle cycles, a read right after a write of the same register, an access in the first cycle after reset, reset in the middle of an access) | registered read data | `make top_<build>_apb_timing` |
| Cell updates per cycle, both strands, 2P query, reduced sets of length 100, 400, 1,000 (first seed) | nucleotide 0.933, 0.942, 0.942 x P | at least 0.92 x P | `make top_nucleotide_throughput_both` |
| Cell updates per cycle per active row, packed job of eight G-residue queries, 2,000 sequences of length 100, 400, 1,000, typical threshold and threshold 1 (first seed) | protein 0.967 and 0.932 (100), 0.990 and 0.983 (400), 0.995 and 0.993 (1,000); nucleotide 0.974 and 0.932, 0.994 and 0.983, 0.997 and 0.993 | at least 0.92 | `make top_<build>_packed_throughput_full_<length>` |
| Cell updates per cycle per active row, packed job, both strands, 2,000 sequences of length 100, 400, 1,000, typical threshold and threshold 1 (first seed) | nucleotide 0.987 and 0.964 (100), 0.997 and 0.991 (400), 0.999 and 0.996 (1,000) | at least 0.92 | `make top_nucleotide_packed_throughput_both_full_<length>` |
| Cell updates per cycle per active row, packed job, reduced sets of length 100, 400, 1,000, typical threshold and threshold 1 (30 seeds) | protein 0.793 to 0.915 at 0.9% to 11.3% hits with the typical threshold and 0.570 to 0.586 with threshold 1 (100), 0.819 to 0.925 at 1.0% to 34.0% hits and 0.649 to 0.662 (400), 0.865 to 0.914 at 1.3% to 40.6% hits and 0.797 to 0.817 (1,000); nucleotide 0.905 to 0.916 and 0.705 to 0.715 (100), 0.9202 to 0.9331 and 0.714 to 0.723 (400), 0.9186 to 0.9315 and 0.802 to 0.814 (1,000); only the nucleotide job at length 400 with the typical threshold met the target on every seed (job order below the table, Known issues) | at least 0.92 | `make top_<build>_packed_throughput` with the seed names below the table |
| Protein element area after placement | 128.25 um^2 (own cells, averaged over the array) | at most 180 um^2 | `make place-protein` |
| Nucleotide element area after placement | 55.38 um^2 (own cells, averaged over the array of the full build) | at most 60 um^2 | `make place-nucleotide` |
| Array share of standard-cell area after placement | protein 60.35% (18,326 of 30,365 um^2) and nucleotide 70.71% (30,272 of 42,809 um^2), with packed queries; 60.22% and 71.00% in the last placement before them | at least 65%, and packed queries must not lower it | `make place-<build>` |
| Array share of standard-cell area before placement | protein 62.1% and nucleotide 72.2% with packed queries, 61.9% and 72.33% before them | | `make synth-<build> area-<build>` |
| Protein element area before placement | 140.33 um^2 (141.86 um^2 for elements 0 to 31, which carry the traceback select) | | `make element_area` |
| Nucleotide element area before placement | 58.86 um^2 | | `make element_area` |
| Element chain slack, four elements, slow corner | protein 345.2 ps (461.7 ps register to register), nucleotide 395.0 ps | at least 0 at 575 MHz | `make element_area` |
| Traceback element area before placement | 99.70 um^2 protein, 102.48 um^2 nucleotide | at most 110 um^2 | `make element_area` |
| Traceback element chain slack, four elements, slow corner | protein +352.2 ps, nucleotide +418.6 ps, both register to register, with the slot port budgeted as the sweep's chain registers drive it (110 ps) | at least 0 at 575 MHz | `make element_area` |
| 1000 x 1000 protein traceback, transcript written | with every read at 200 cycles, 87,005 cycles near-diagonal, 87,673 with long gaps, 97,612 for the widest band, 87,759 for a transcript of 799 runs; with read latency random up to 200 cycles, 86,390, 86,927, 96,597 and 87,092 | within 100,000 cycles | `make traceback_cycles` |
| Routed partitions | on the current RTL and partition table the 32-element protein array routed every net with no DRC violation and met hold at both corners, but missed setup at the slow corner on paths from two port bits whose budgets add up to more than the period. The protein control units and the 64-element nucleotide array were stopped in detailed routing. Every other routed figure comes from earlier RTL and tables (Place and route) | no violation, no negative slack | `make pnr-<build>-<partition>` |
| Setup slack after placement and the flow's timing repair after placement, slow corner | protein +7.9 ps and nucleotide +3.4 ps, no failing endpoint (-55.5 and -175.8 ps before the repair); hold +52.5 ps in both | at least 0 | `make place-<build>` |
| Standard-cell and macro area | protein 29,706 um^2 of standard cells (array 18,454, traceback engine 6,023) and 19,900 um^2 of macros (traceback engine 12,932, hit filter 2,752); nucleotide 41,735 um^2 of standard cells (array 30,146, traceback engine 6,160) and 19,755 um^2 of macros (traceback engine 13,097, hit filter 2,752); every unit against its budget in the architecture document, Measured area and timing | traceback engine 5,000 um^2 of cells and under 8,000 of macros | `make synth-<build> area-<build>` |
| Traceback engine alone, by submodule | 6,047.84 um^2 of standard cells in the protein build, +98.2 ps of setup slack with the partition table's port budgets (+286.8 ps register to register), of which the 32 elements take about 3,205 and the control about 2,840; nucleotide 6,142.76 um^2, +196.0 ps (+288.2 ps register to register); split by submodule in the architecture document, Traceback engine, Area | control about 1,500 um^2 | `make engine_timing` |
| Worst setup slack, slow corner, before placement | protein +138.8 ps and nucleotide +124.7 ps, no failing endpoint; worst hold slack +37.0 ps in both | at least 0 at 575 MHz | `make synth-<build> timing-<build>` |
| Protein search use case, 300-residue query against 3,000 sequences of 50 to 600 residues, threshold 300 (first seed) | passed, 14,277 checks: 278 hits (146 saturated) each reported once with its score, the top-64 list and the completion entry as the model gives them, 2,926,225 cycles (99.8 cell updates per cycle), 4 minutes 32 seconds; with the list traced 16,172 checks, 3,736,201 cycles, 5 minutes 6 seconds | every score matches the model or is flagged saturated, every hit reported once, the top-64 list matches | `make top_protein_usecase`, `make top_protein_usecase_traceback` |
| Longest query against the longest sequence | protein passed (4,381 checks, 12 minutes) and nucleotide passed (1,233 checks, 15 minutes) | all checks pass | `make top_<build>_limits` |
| Traceback of the longest pair, 8,192 x 65,535 (first seed) | passed, both records checked against the model (4,481,785 checks), 69,956,616 cycles from the first sequence read to the last record's B response (294 reruns from checkpoints in 17,409,372 of them), 69 minutes of simulation | every reported hit can be traced, within the specification's bound of about 3 x 10^8 cycles for this pair | `make traceback_longest` |
| Synthesized netlist from unknown state, one directed job in Icarus | protein passed (job done after 1,155 cycles, 8 records checked against the model, every control output known after reset, 2 minutes 11 seconds, 1.1 GB); nucleotide passed (job done after 3,079 cycles, 14 records checked, 5 minutes 36 seconds, 1.6 GB) | one top-level test passes, and every control output is known after reset | `make netlist-sim-<build>` |
| Lint and elaboration checks, both builds | passed, as part of the `.ci/run` of the CI row below | Verilator -Wall and slang clean, every waiver with its reason, and no unintended latch, combinational loop, undriven or multiply driven net | `make lint elab` |
| AXI bursts outstanding | at most 16 reads and 8 writes, proved unbounded by 8-induction, and checked by the AXI monitor in every top-level test | up to 16 reads and 8 writes outstanding | `make formal_dma` |
| Formal proofs | 32 tasks passed, every proof unbounded but the packed collector's round-robin check (bounded, 16 steps) | all pass | `make formal` |
| Mutants | 69 rows, drawn as 30 across the units with half in control logic and added to since, m36 to m70 on changed lines: 63 killed, m30, m31, m37 and m41 proved equivalent by sby miters, m49 and m70 waived with their reasons (doc/test_plan.rst, Mutants), on this design | 30 one-line faults across the units, half in control logic, every one killed or proved equivalent, at most two waived | `make mutants`, `make mutant_equiv_<id>` |
| Coverage | every RTL file at 90% or more of lines and branch arms (lowest: traceback top module 96.0% of lines and 97.4% of branch arms, result writer 97.7% of lines), every bin that is not waived hit, every cover property hit, 4 bins waived with their reasons; from the 346 runs of `make test` built with coverage in CI | 90% of lines and branches per unit | `make test COVERAGE=1 coverage-report` (in `.ci/run`) |
| CI on 8 cores, clean clone, empty HOME | passed in 1 hour 52 minutes on the tree with the current RTL, tests and mutant table (lint and elab, the proofs, `make test` with coverage, the coverage report and the mutants); the commits since change only the layout flow, the partition table and documents, which `.ci/run` does not use | under 30 minutes | `.ci/run` |

The 1000 x 1000 breakdown (`make traceback_cycles`), with every read at 200
cycles and B responses 1 to 200 cycles after the last W beat. The count runs
from the first sequence read to the B response of the last record. The last
row gives the totals with read latency random up to 200 cycles.

| Phase | Near-diagonal | Long gaps | Widest band | 799 runs |
|---|---|---|---|---|
| Work list and set-up | 42 | 35 | 26 | 39 |
| Forward pass | 35,829 | 35,818 | 35,830 | 35,791 |
| Reverse pass | 35,826 | 28,024 | 35,800 | 35,832 |
| Banded pass, first run | 5,881 | 9,566 | 10,984 | 5,915 |
| Banded reruns from checkpoints | 6,243 | 10,996 | 11,797 | 6,293 |
| Walk | 3,121 | 3,100 | 3,075 | 3,715 |
| Transcript and ring writes | 63 | 134 | 100 | 174 |
| Total | 87,005 | 87,673 | 97,612 | 87,759 |
| Total, random latency | 86,390 | 86,927 | 96,597 | 87,092 |

The placed figures come from `make place-<build>`, after the flow's timing
repair that follows placement, with wires estimated from the placement. The
floorplan and placement took 1 hour 2 minutes and 2.8 GB at most in the
protein build and 1 hour 20 minutes and 3.7 GB in the nucleotide build, and
the timing repair 5 and 8 minutes, with both builds and other jobs sharing the
machine. The element figures come from Yosys with the ASAP7
slow-corner Liberty and the mapping settings of `syn/config.mk`,
before placement. Timing of the synthesized netlist is before placement, with
ideal clocks, no wire load and the reset arcs left out. The throughput runs use
read latency random up to 200 cycles and count `CELLS / BUSY`. The longest
quiet stretch of any run of `make test` (no AXI handshake, APB write or
interrupt while a job runs) is 3,859 cycles, against the progress watchdog's
100,000.

The packed throughput rows run one job per length and threshold: eight
queries of exactly G residues (16 in the protein build, 64 in the nucleotide
build) against sequences of that one length, with every read and write latency
random up to 200 cycles. Residues are random, uniform over 20 letters in the
protein build and over A, C, G and T with N at 1 in 16 in the nucleotide build.
Every 16th sequence holds a whole copy of one query, the queries in turn, at a
random place, and on both strands every other copy is reverse-complemented. The
protein matrix has 5 to 12 on its diagonal and, off it, -1 to 3 in a quarter
of the entries and -4 to -1 in the rest. The nucleotide scores are match 2,
mismatch -3 and N -1. Gap open is 6 to 11 and gap extend 1 or 2, drawn per job.
Each query's typical threshold is drawn from 42 to 64, a third to a half of the
score of a whole copy, and threshold 1 makes every result a hit. The reduced
sets are 200, 50 and 20 sequences (protein) and 360, 90 and 36 (nucleotide) at
lengths 100, 400 and 1,000. With the typical threshold the nucleotide build
gives about one hit per copy, 0.8% to 1.0% of the results. In the protein
build the share depends on the drawn matrix and thresholds, and over 30 seeds
it ran from 0.9% to 40.6%. The protein figures tend to fall as the share
rises, because every hit adds a list entry and the lists drain at the end of
the job. That drain counts in `SETUP` (cycles of a job outside its database
passes). With the typical threshold hits never held the array (`STALL_OUT`
was 0), so their cost shows in `SETUP` alone. With under 2.5% hits the
protein figures were 0.892 to 0.915 at length 100 (19 of the 30 seeds), 0.901
to 0.925 at 400 (8) and 0.898 to 0.911 at 1,000 (4). The lowest came with the
most hits, 0.793 at 11.3% (100), 0.819 at 34.0% (400) and 0.865 at 40.6%
(1,000).

The reduced figures are over 30 seeds and hold for the order in which `make
top_<build>_packed_throughput` runs its six jobs. They run back to back after
one reset, at lengths 100, 400 and 1,000, each with the typical threshold and
then threshold 1. The target runs the first three seeds by default, and the
figures were measured with

```
make top_<build>_packed_throughput TOP_SEED_NAMES="first second third fourth \
  fifth sixth seventh eighth ninth tenth eleventh twelfth thirteenth \
  fourteenth fifteenth sixteenth seventeenth eighteenth nineteenth twentieth \
  twentyfirst twentysecond twentythird twentyfourth twentyfifth twentysixth \
  twentyseventh twentyeighth twentyninth thirtieth"
```

A full run (`_full_<length>`) runs its two jobs in the same way after a reset
of its own. The first job after a reset takes more advances than the same job
after another job. Run first after a reset (`make
top_nucleotide_packed_throughput
TOP_ARGS_nucleotide_packed_throughput=+throughput_length=<length>
RESULTS=<folder>` with the same seed names), the nucleotide jobs at lengths
400 and 1,000 with the typical threshold give 0.9087 to 0.9187 and 0.9088 to
0.9195, below 0.92 on every seed. Over the 30 seeds a nucleotide job run first
took 38,054 to 38,066 advances for 36,000 residue slots at every length,
against 37,212 to 37,766 when it follows another job.

## Place and route

The whole design is too large to route on our machine (8 cores and 23 GB
shared with other jobs), so we route it in partitions, aiming at about 30,000
cells each. The partitions routed so far took 9 to 15 GB in detailed
routing, depending on the thread count (runs below). Every
partition is a flow variant of its own under `build/orfs`, built from the same
`syn/config.mk` and `syn/constraint.sdc`, and runs through floorplan,
placement, clock tree synthesis, global and detailed routing and the final
reports at the slow (WC) and fast (BC) corners.

| Partition | Contents | Cells after synthesis (protein, nucleotide) | Make target | Layout flow |
|---|---|---|---|---|
| Array | `uv_array` alone at 32 (protein) or 64 (nucleotide) elements | 41,965, 36,577 | `make pnr-<build>-small` | protein routed on the current RTL and table with negative setup slack on two port bits, nucleotide stopped in detailed routing |
| Control units | `uv_swa_top` with only the command processor, registers, profile loader, hit filter, result writer and reset synchronizer | 18,605, 18,546 | `make pnr-<build>-control` | protein stopped in detailed routing on the current RTL and table, nucleotide not run |
| Stream units | `uv_swa_top` with only the DMA, boundary manager and database streamer | 31,832, 35,106 | `make pnr-<build>-stream` | not run |
| Traceback engine | `uv_traceback` without its sweep, with the direction RAM macros | 16,020, 16,012 | `make pnr-<build>-engine` | protein routed on earlier RTL with negative setup slack, nucleotide not run |
| Traceback sweep | `uv_traceback_sweep` at full size, with the engine's 32 elements | 45,986, 46,766 | `make pnr-<build>-sweep` | not run |
| Full build | the whole design with 128 or 512 elements | 224,386, 312,035 | `make place-<build>` | placed only |

The full array is only placed, as part of the full build, because its
122,317 cells (protein) and 205,726 cells (nucleotide) are three to six times
what routing can hold here. The array is routed at 32 or 64 elements
instead, which exercises the element, its clock gates and the array's ports.
The other partitions are cut out of the top or of the traceback engine in the
flow's synthesis hook (`syn/keep_units.tcl`). Yosys `expose -evert` removes
the instances that `syn/config.mk` lists for the partition and turns every
connection to them into a port named `<instance>__<port>`, for example
`u_traceback__rec_o` in the control units or `u_sweep__done_o` in the
traceback engine partition. Ports that only pass a signal from one cut
instance to another (such as `tb_sel`, `tb_sel_code` and `tb_sub` between the
array and the traceback engine) or pass on the clock are dropped. So is an
output of the module that a cut instance drives straight, such as the
traceback engine's write channel, which comes from the sweep. A partition's
cell count differs a little from the same units in the full netlist, because
constants and unused outputs no longer cross the cut. `make
synth-<build>-<partition>` runs the flow's synthesis of one partition alone
and prints its cell count, which gives the counts of the table.

The stream units, the traceback sweep and the protein and nucleotide arrays
are above the 30,000 cells we aim for. For the protein array, 32 elements is
the smallest reduced build the package allows (a multiple of 32). The boundary manager and the database streamer are joined
by the sequence bus (290 bits) and the result bus, so they stay in one
partition. Unlike the array, the sweep has no element count of its own to
reduce. Its 32 elements come from the package constant `TbPes`, which also
sizes its ports and its strip arithmetic, so it is laid out at full size. If
it runs out of memory, its element chain (`uv_traceback_array`, which does
take its element count as a parameter) can be cut out and laid out at a
reduced size the way the array is.

Every port bit has a maximum and a minimum delay. The maximum is what the
other side of the bit takes in the synthesized netlists of both builds at
the slow corner, rounded up to 10 ps, plus 150 ps for the wire between the
partitions. An input bit gets the latest arrival at its driver, and an
output bit the time the receiving side still needs after it. The minimum
comes from the same netlists at the fast corner (BC Liberty), where hold is
checked. An input bit gets the earliest arrival at its driver, rounded down
to 10 ps. An output bit gets the hold need of the receiving side, the hold
time of the receiving flop less the earliest path to it from the port,
rounded up to 10 ps, as a negative minimum output delay, so the driving side
must meet it. For example, a bit driven straight from a flop changes about
28 to 40 ps after the clock at the fast corner, depending on its load. The
minimum has no wire allowance, because the wire can only delay the bit,
which helps hold.
The reset pins are not timed before placement, so the synchronized reset
keeps fixed figures, the clock to output of its synchronizer flop (80 ps
and 30 ps). We measure each bit on its own, because the worst
arrival and the worst need of a bus can come from different bits and paths.
A bus budgeted by its worst bit on both sides could add up to more than the
period, as the sweep's `pass_i` did, where no path through a single bit is
that long. The table in `syn/constraint.sdc` has a row for every single-bit
port and covers a bus by runs of adjacent bits with the same figures, for
example `u_sweep pass_i[16:20]` for five bits and `u_sweep pass_i[142]` for
one, and the constraints apply each row to exactly those bits of the
partition's port.

`make port-budgets` measures every port bit of the array, the traceback
engine and the units of both unit groups on the full netlists of `make
synth`, whose units are kept as modules. A port between two units of the
same group gets rows too, because a bus that carries it between cut units
along with other bits stays in the partition. The full netlists flatten the
traceback engine, so the sweep's ports are measured on the engine's own
netlist (`make synth-<build>-traceback`, with its units kept), and a sweep
port bit wired straight to a port of the engine takes that bit's figures.
Every netlist is timed twice, at the slow corner for the maximum and at the
fast corner for the minimum (the `-hold` reports). The fast run also checks
hold across every port bit. The earliest arrival of the bit plus the
receiving side's earliest path from it must cover the receiving flop's hold
time, that is the earliest arrival less the hold need must not be negative,
with no wire between the partitions. The partition runs then check each side
against its half through the constraints. The target fails when a bit's hold
sum is negative, when a port bit has no row or a figure outside its row
(above it for the maximum and the hold need, below it for the earliest
arrival), when a row names no port of the netlist or cannot be parsed, or
when a report section is missing. A bus can be narrower in one build than in the other, so
its rows may cover bits that one build lacks. `make port-budgets-update`
writes the table afresh from the same measurements, so the table is not
edited by hand. Every partition's ports are timed against the clock where it
reaches one of the partition's flops that no clock gate drives and that
drives an output port through logic (the flow removes a flop whose outputs
lead nowhere at the floorplan, with any constraint on its pins), because the
budgets come from ideal clocks and hold relative to the clock at the flops
on both sides. Timed against the clock at the port, a partition would lose its
clock tree's insertion delay (about 470 ps in a partition of the units) on
every output.

`make layout-report-<build>-<partition>` prints the figures below from the
run's reports and fails on a missing report or section, a DRC violation, an
unrouted net or negative slack at either corner.

The first three runs below are on the current RTL and partition table. Every
other run was made on earlier RTL with an earlier port table. The arrays
were then routed before packed queries, with a table of their own timed at
the clock port, and the units and the traceback engine before the boundary
stream's landing ring of 128 beats and before the table had measured minimum
delays and hold needs, so their hold was checked against 5% of the period on
partition inputs and 0 on outputs.

| Run | Figures | Make target |
|---|---|---|
| 32-element protein array, current RTL and partition table (41,965 cells after synthesis, 44,987 after routing) | every net routed (45,889 signal nets), 0 DRC violations. Hold +7.2 ps at the fast corner and +32.1 ps at the slow one, against the measured minimum delays and hold needs of the ports. Setup +33.8 ps at the fast corner, +192.6 ps from register to register at the slow one, but -51.0 ps at the slow corner (total -4,621.9 ps) on 250 endpoints, each on a path from one of two port bits whose budgets add up to more than the period (Known issues): 242 from `tb_sel_i` through the element's select into its diagonal add (`stage_diag_q`, worst -50.95 ps) and 8 on the feed-through from `tap_on_i` to `tap_valid_o` (worst -44.7 ps). Element 151.75 um^2 of its own cells, 204.30 um^2 of array per element with the array's shared cells, 65 clock gates with their trees (11,402 gated sinks, 1,200 tree cells below the gates); 1 hour 58 minutes, 14.3 GB peak, 8 threads | `make pnr-protein-small LAYOUT_THREADS=8` |
| Protein control units, current RTL and partition table (18,605 cells after synthesis, 31% utilization) | stopped by us in detailed routing, in its third pass (5,952 violations after the first pass and 755 after the second), at 12.7 GB peak, 63 minutes into the run with 8 threads, to end the machine's runs. After global routing setup was -36.32 ps at the slow corner on one endpoint, the result ready output to the boundary manager (`u_boundary__result_ready_i`), on the path from the boundary manager's result payload (`u_boundary__result_o[124]`) through the hit filter. The partition times that path as two port budgets in series, each with its wire allowance (Known issues). Hold was repaired to its 10 ps margin at both corners | `make pnr-protein-control LAYOUT_THREADS=8` |
| 64-element nucleotide array, current RTL and partition table (36,577 cells after synthesis) | stopped by us in detailed routing, in its first optimization pass with 7,762 violations after the first pass, at 9.7 GB, 1 hour 10 minutes into the run, to free the machine. After global routing setup was -87.07 ps at the slow corner (total -391.80 ps), on the feed-through from `tap_on_i` to `tap_valid_o[4]`, whose input and output delays (480 and 1,130 ps) with the array's own 216 ps add up to more than the period (Known issues, the port bits whose budgets add up to more than the period). Hold was +12.96 ps at the fast corner with no hold violation, against the measured minimum delays and hold needs | `make pnr-nucleotide-small` |
| 32-element protein array (36,072 cells) | every net routed, 0 DRC violations, setup +61.3 ps at the slow corner, hold +5.7 ps at the fast corner and +4.6 ps at the slow one, 33 clock gates with their trees (9,794 gated sinks, 868 tree cells below the gates); 1 hour 1 minute, 10.9 GB peak | `make pnr-protein-small` |
| 64-element nucleotide array (28,038 cells) | every net routed, 0 DRC violations, setup +276.1 ps at the slow corner, hold +7.3 ps at the fast corner and +24.5 ps at the slow one, 65 clock gates with their trees (7,082 gated sinks, 597 tree cells below the gates); 43 minutes, 9.3 GB peak | `make pnr-nucleotide-small` |
| Protein units before the split (44,131 cells after synthesis, 55,856 nets after placement) | failed: detailed routing was stopped by the kernel for lack of memory at 16.0 GB, 51 minutes into the run, when other jobs started beside it. Up to then setup was -4.9 ps after clock tree synthesis and -40.2 ps on one endpoint after global routing (APB address to the interrupt register, slow corner), hold was repaired to its 10 ps margin, and detailed routing had 15,279 violations after its first pass. A second run on the release RTL before the packed units (3 threads) placed and globally routed it with no negative setup or hold slack (+2.32 ps setup after global routing, slow corner, 46% utilization), and detailed routing went from 15,649 violations after its first pass to 2,640 after the second before the kernel stopped it at 16.6 GB, 2 hours 29 minutes into the run, again beside other jobs | `make pnr-protein-units`, which the control and stream partitions replace |
| Protein control units, per-bus port table (18,812 cells after synthesis, 22,924 after clock tree synthesis, 34% utilization) | stopped by the kernel for lack of memory in detailed routing, at 11.6 GB, 2 hours 1 minute into routing, when a CI run started beside it. Up to then setup was -28.97 ps after clock tree synthesis and -19.65 ps after global routing (total -26.80 ps, slow corner), on a path from the boundary manager's result input through the hit filter to its result ready output, which the partition times as two port budgets in series. Detailed routing went from 6,027 violations after its first pass to 898 after the second. An earlier run of the same partition was cut off before it finished | `make pnr-protein-control` |
| Protein traceback engine, first run, per-bus port table (16,143 cells after synthesis) | stopped by us in detailed routing to free memory for other runs, with 4,584 violations after the first pass and 9.1 GB peak. Setup was -342.1 ps after clock tree synthesis and -393.8 ps after global routing (total -23,800 ps, slow corner), from the list's sequence address to the sweep's `pass_i[142]`, whose output delay of 1,330 ps came from the worst bit of the bus. The per-bit table gives that bit 320 ps | `make pnr-protein-engine` |
| Protein traceback engine, second run, per-bit port table (18,799 cells after routing, 1,708 um^2 of standard cells and 11,542 um^2 of macros) | every net routed (20,913 signal nets), 0 DRC violations at the end of detailed routing (5,244 after its first pass), hold +33.5 ps at the slow corner and +8.1 ps at the fast one, but setup -388.3 ps at the slow corner (total -2,957.5 ps) and -173.1 ps at the fast one. Every failing path runs from the sweep's `rd_req_valid_o` through the engine's read mux (arbiter grant, pick and take) back to the sweep's `rd_req_ready_i`, whose input and output delays (780 and 900 ps) are each what the sweep's own side takes plus the wire allowance. That is one of the port bits whose budgets add up to more than the period (Known issues). 2 hours 19 minutes, 11.7 GB peak, beside a CI run | `make pnr-protein-engine` |

The two earlier array rows come from runs before the report counted routed nets itself,
and their final report gave no setup slack at the fast corner or hold slack
beyond the two given. The units partition needed about 16 GB or more in
detailed routing, which fits the machine only when little else runs, so it
is routed as two groups, the stream and control units. The traceback engine
has 58,118 cells (protein, `make synth-protein-traceback`), so its sweep is
laid out apart from the rest.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason.

- The reduced packed throughput run, `top_<build>_packed_throughput`, misses
  0.92 cell updates per cycle per active row on most of its jobs. Over 30
  seeds only the nucleotide job at length 400 with the typical threshold met
  it on every seed, and only when it followed another job. The same job at
  1,000 fell below it on 2 seeds, and the protein job at 400 with the typical
  threshold met it on 2, with 1.0% and 2.3% hits (Measured results). The run
  is therefore kept out of `make test` in `TOP_KNOWN_FAIL_<build>`. It runs the
  packed workload of Measured results on 20,000 residues (protein) and 36,000
  (nucleotide) per length, and its figures are in the table there. Every full
  run of 2,000 sequences meets the target, so the miss comes from costs per
  job that so short a job cannot spread: the 2P idle advances that fill and
  empty the array, the query table and matrix reads, and the drain of the
  eight lists. The drain takes about 13 to 21 cycles per list entry, so it
  grows with the share of hits. In the reduced protein runs at length 100
  `SETUP` is 1,342 to 4,560 cycles with the typical threshold and 12,375 to
  12,980 with threshold 1, against a pass of 20,452 to 20,828 advances.
  `STALL_IN` is 0 in every run. In the full runs at
  length 100 (`make top_<build>_packed_throughput_full_100`) `STALL_OUT` is 0
  with the typical threshold, and 1,409 (protein) and 493 (nucleotide) cycles
  with threshold 1.
  Those are real stalls at the hit filter. Each list fills at the 64th
  sequence, and for a while after that many hits still replace the root and
  walk down the heap, so the hit filter falls behind the 16 results per 200
  advances, the result FIFO fills and the taps hold the array. In the protein
  run they all fall between about the 80th and the 130th sequence.
- `STALL_OUT` leaves out every cycle after both streams have ended and the
  array has drained. An unpacked pass ends there, but a packed pass goes on
  advancing idle slots until every side store entry has retired, and a tap
  room hold in that tail goes uncounted. The counter would need the
  side store term of the advance decision, and no test can tell the two
  apart yet, so it is left as it is.
- The traceback engine misses its budgets: 6,023 um^2 (protein) and 6,160 um^2
  (nucleotide) of standard cells against 5,000, and 12,932 and 13,097 um^2 of
  macros against 8,000 (`make synth-<build> area-<build>`). Its element meets
  its target (99.70 and 102.48 um^2 against 110, `make element_area`), so the
  miss is the control, about 2,840 um^2 against about 1,500 (`make
  engine_timing`, by submodule in the architecture document). One round of
  cuts took the control from about 4,830 um^2. What is left is spread over the
  readers, the sweep, the fetch and boundary fetch and the walk. The direction
  RAM stays at 2,048 words (eight `fakeram_256x128`). At 1,024 words the
  macros would meet their budget (about 7,300 um^2), but the widest 1000 x
  1000 band then takes 103,240 cycles with every read at 200 cycles and
  100,187 at random latency (`make traceback_cycles` with `TbDirDepth` and the
  model's window size at 1,024, in a copy), above the target. The trade is
  tabled in the architecture document, Traceback engine, Cycles.
- The protein array share after placement is 60.35% against 65% (`make
  place-protein`), and 62.1% before placement (`make area-protein`, which
  fails on it). The nucleotide build has 70.71% after placement. In the
  protein build everything outside the array is 11,252 um^2 before placement,
  against 9,937 at the target share. Besides the traceback engine, these units
  miss their standard-cell budgets (protein and nucleotide figures against the
  budget, in um^2, `make area-<build>`): the database streamer (981 against
  950 in the protein build; 1,121 meets 1,200 in the nucleotide build), the
  boundary manager (1,240 and 1,244 against 1,200), the DMA (1,120 and 1,189
  against 850), the registers (733 and 736 against 450), the command
  processor (419 and 414 against 350), the hit filter (327 in both against
  200) and the result writer (167 in both against 150). Each had a second
  pass of cuts. The registers' 1,104 reset flops alone take about 418 um^2,
  and most of the DMA is the output registers of its five buffered clients
  and its landing tags, beside the two 8-entry burst FIFOs and beat counters
  of the descending stream bursts.
  Storing registers inverted (the library's flops have only an inverted
  output) and loading reset values synchronously would save about 130 um^2 in
  the registers, command processor, DMA and hit filter, but would break the
  rule of asynchronous reset, so it was not done.
- With every read at 200 cycles the banded pass with its reruns takes 20,562
  cycles for the long-gap 1000 x 1000 pair and 22,781 for the widest band, and
  a strip switch costs about 116 cycles against an aim of about 100 (`make
  traceback_cycles`). The widest band leaves 2,388 cycles of the 100,000.
- The first strip of a rerun reads its whole top row from its checkpoint slot,
  because it is nowhere on chip. At 200-cycle reads the traceback client's
  landing region in the DMA (48 beats) carries less than that strip takes, so
  it waits about 180 cycles a rerun in the widest band (729 in all).
- The longest pair (`make traceback_longest`, 8,192 x 65,535) runs on one
  seed only and outside CI, because it takes over an hour of simulation.
- The protein search use case runs on one seed only and outside CI
  (`make top_protein_usecase`). A sequence below the threshold gets no record,
  so its score is checked only up to row 256 of 300, through the best record
  in the spill area.
- The profile loader reads the query as single-beat requests, so a strip
  switch waits for the slowest of 8 (protein) or 16 (nucleotide) reads.
- The hit filter has no input FIFO of its own, so about 5 hits are buffered
  (in the boundary manager's result FIFO) instead of 8, and bursts of very
  short sequences stall the array sooner.
- The nucleotide build is placed at density 0.50, because at 0.60 the
  routability rounds of global placement never brought the congestion under
  their target (the reason is in `syn/config.mk`). At 0.50 the first check
  measured 1.009 against 1.01, a thin margin. The full protein build needs a
  macro halo of 4 um for its power grid.
- Each traceback element has three clock gates, 96 in a chain of four, timed
  only with ideal clocks.
- The full builds are placed on the current RTL (`make place-<build>`). On
  the current RTL and partition table only the 32-element protein array has
  been routed to the end, and it misses setup on paths from two port bits
  whose budgets add up to more than the period. The protein control units
  and the 64-element nucleotide array were stopped in detailed routing, with
  negative setup slack after global routing (Place and route). Every other routed figure in Place and
  route comes from earlier RTL with an earlier port table, and none of those
  runs checked the measured minimum delays and hold needs of the partition
  ports.
- The whole design is routed only in partitions, and the full array only at
  32 or 64 elements (see Place and route). The protein units partition ran
  out of memory in detailed routing beside other jobs in both of its runs, so
  it was split into the control and stream units. Neither protein control
  units run has finished. The first was stopped by the kernel for lack of
  memory in detailed routing beside a CI run, and the one on the current RTL
  and table was stopped by us in detailed routing (Place and route). Both
  missed setup after global routing on the hit filter's result ready, whose
  path from the boundary manager's result through the hit filter and back
  the partition times as two port budgets in series, each with its wire
  allowance, which the per-bit sums below do not cover. The protein traceback engine routed
  every net with no DRC violation and met hold, but missed setup by 388.3 ps
  at the slow corner and 173.1 ps at the fast one, on the sweep's read request
  handshake, whose ready depends on its valid through the read mux in the
  same cycle. The RTL still has that combinational turn, so a route on the
  current RTL is expected to miss there too. A register slice between each of
  the sweep's read streams and the mux, so that the sweep's ready comes from a
  flop, would remove it, and it is not made. The stream units and the sweep
  have not been routed in either build, nor the control units and traceback
  engine of the nucleotide build. The sweep is laid out at full size, above
  the 30,000 cells we aim for, because its element count is a package
  constant and not a parameter.
- Partition port budgets add 150 ps per side for the wire between
  partitions, which is an estimate, and the ports of the partitions are
  placed by the flow, not where the neighbouring partition sits. Each
  partition gets its own side of a path plus one allowance. Measured per bit
  (`make port-budgets`), these bits still add up to more than the period
  with both allowances (sum of the table's arrival and need, plus 300 ps):
  the job stop from the command processor into the boundary manager (1,900
  ps), the tap handshake between the array and the boundary manager
  (`tap_ready` bits 1,770 to 1,890, `tap_on` 1,930, `tap_valid` bits 1,820
  to 1,900), the select to the array (`tb_sel`, 1,910), and the sweep's
  `start_i` (2,050), `flush_i` (2,070), `rd_req_ready_i` bits (1,970 to
  2,060), `rd_req_valid_o` bits (2,040 to 2,060), `job_cfg_i` bits 380 to
  386 (1,760 to 1,940), `land_valid_i[2]` (1,750) and `rd_req_held_i` bits 1
  and 2 (1,740). Most are single-bit ports,
  whose arrival and need can still come from different paths through the
  same bit. Each figure is also the later of the two builds, so a row can
  add the protein arrival to the nucleotide need (the job stop takes 1,523
  ps in the protein build and 1,571 in the nucleotide build, but 1,600 in
  the table), and rounding adds up to 20 ps. The select to the array counts
  the engine twice, because its need runs through the array and back into
  the engine over `tb_sub`. The `tb_sel` bits are timed in the protein build
  only, because the nucleotide netlists time no path through them. Budgeted
  per bus before, the sweep's `pass_i` summed to 2,260 ps, and the first
  route of the engine partition missed setup by 393.8 ps on it (Place and
  route). The control partition's route still used the per-bus table.
  The minimum delays and hold needs also come from ideal clocks, so neither
  side's figure holds the skew between the clock trees of two partitions,
  and the full builds are only placed, so no run checks a boundary path with
  both clock trees in place. Every routed array and the engine partition
  met hold at the fast corner by less than 10 ps (Place and route). Only
  the protein array on the current table was checked against the measured
  minimum, and the earlier runs against 5% of the period on inputs and 0 on
  outputs.
  On the netlists of the current RTL, at the fast corner `make port-budgets` fails on four bits of the DMA's read
  data to the profile loader (`u_profile rd_data_i[124:127]`, protein
  build), which arrive 49.2 to 49.8 ps after the clock at a RAM macro input
  with a hold time of 50 ps (hold sums -0.2 to -0.8 ps). The DMA is in the
  stream units and the profile loader in the control units, and both
  partition runs must repair them. Inside the sweep, the same fast-corner
  timing of the synthesized netlists (ideal clocks) misses hold by 2.2 ps
  from the row buffer's write data register to a write-data pin of its
  `fakeregfile_128x64` macro, which is left to the hold repair of the
  layout flow.
  Every other bit has a hold sum of at least +9.4 ps in both builds (the
  boundary manager's refill data), the boundary manager's advance copies to
  the array +70.3 ps (protein) and +69.4 ps (nucleotide), and the sweep's
  ports at least +27.8 ps.
- The nucleotide array partition was last routed to the end with a port
  table of its own, measured on an earlier netlist before packed queries and
  timed against the clock at the port, not at its flops, so its inputs gained
  and its outputs lost its clock insertion delay. In that route its element
  took 60.17 um^2 of its own cells. The protein array is routed with the
  array rows of the partition table, and its element's routed area is in
  Place and route. Both figures carry the clock trees, hold buffers and sized-up
  drivers of a 32- or 64-element array whose ports are budgeted as unit
  boundaries.
- The protein build keeps the array's registered copies of the nucleotide
  scores (the match, mismatch and N score fields of the `const_q` registers
  in `uv_array`), which it does not read. They are marked keep so that
  synthesis leaves the copies apart, and they come to 162 flops with their
  output inverters at 128 elements and 54 in the 32-element array. The
  layout flow removes them at the floorplan as dead logic, but `make
  synth-protein area-protein` counts them.
- Packed queries miss their area budget in both builds after two passes of
  cuts (`make synth-<build> area-<build>` before and after the feature).
  Outside the array the protein build grows from 10,796.6 to 11,227.5 um^2
  (+431) and the nucleotide build from 11,179.3 to 11,572.5 um^2 (+393:
  profile loader +135.5, boundary manager +109.8, hit filter +95.7,
  traceback engine +51.6, command processor +7.7, DMA -3.0, result writer
  -4.3), against 300. Before placement the array share rises from 61.9% to
  62.2% in the protein build and falls from 72.33% to 72.26% in the
  nucleotide build; after placement it falls from 60.22% to 60.02% and from
  71.00% to 70.56% (`make place-<build>`). The exit taps and entry
  gates add 769 um^2 inside the array, against about 595 in the plan (eight
  taps of about 70 and seven gates of about 5). The
  hit filter's 512-entry heap RAM maps to two 256 x 128 macros, about 2,750
  um^2 of macro area against 336 before. A second pass cut the side store's
  per-entry counts (now one report position per stream and query), one of the
  collector's two stages, one of the hit filter's two count ports and the
  thresholds' reset and enables (now a clock gate per query), and the table
  read's separate request address register. With it the units come to
  (protein, then nucleotide, before and after the second pass, `make
  synth-<build> area-<build>`): boundary manager 1,335.9 to 1,241.0 and
  1,349.6 to 1,241.9 um^2, hit filter 357.0 to 326.9 in both, traceback engine
  6,035.7 to 6,022.9 and 6,175.9 to 6,142.9, and the profile loader, which did
  not change, 223.3 to 232.7 and 221.8 to 221.8. The landing check added
  since leaves the logic as it was. The figures before and after the feature
  at the head of this item come from fresh runs of both commits.
- A packed job's profile load reads each table entry up to three times: in
  the table check, once more right behind it for the query's address, and
  again after the residue requests of the query above for its length, so
  that the loader holds one entry and a 4-bit count instead of eight
  entries. The reads overlap, but each is a beat of memory traffic. An
  address beat waits at the head of the loader's read data until the residue
  requests ahead of it are out, so the beats behind it and the next request
  must fit in the loader's landing region in the DMA: at most 14 of its 32
  beats in the protein build and 21 in the nucleotide build, and the protein
  build must also fit a 16-beat matrix burst. The loader checks both against
  the region at elaboration (Verilator builds its simulators with
  `-Wno-fatal`, so there only `make lint elab` stops on it) and asserts the
  bound in simulation. Software that changes a table entry during the job
  breaks the bound and can stall the loader until the job is aborted. The
  specification forbids that change.
- The packed collector's proof (`make formal_collect`) checks the collector
  and side store against the harness's own model of the three-entry tap
  FIFO, not against `uv_array_tap`, whose overflow is covered by its
  concurrent assertion in simulation only. That every waiting tap is served
  is a 16-step bounded check, not a proof, and the arbiter's proof covers 2
  to 5 and 7 requesters, not the collector's 8.
- Four modules are above the 600 lines of logic we aim for (lines that are
  neither blank nor comments): the command processor (673), the traceback
  engine's top (643), the boundary manager (636) and the profile loader
  (610). Packed queries took the last three over, and they have not been
  split yet.
- Of the packed cover points in the test plan most are reached by
  construction and only four are counted, and no covergroup samples the
  query count, the query index of records or the packed error codes.
  Coverage is measured per file, so a file at 90% can still hold packed
  branches that are hit less often.
- In `packed_group_end` the query order is shuffled, so on some seeds the
  saturating query takes the last groups, where a tap that leaves out its
  group's last element could not show. We found this by reading the test and
  have not checked which seeds cover the case.
- Four coverage bins are waived with their reasons in
  `dv/coverage/exclusions.tsv`: ready held low by the block on R and on B,
  which the DMA never does, and the query of 8,192 and sequence of 65,535
  residues, which run only in `make top_<build>_limits`, outside `make test`.
- The proofs' induction lemmas name internal registers of `uv_dma`, `uv_cmd`
  and `uv_regs`, so a rework of those internals needs the harnesses refitted.
  The DMA proof covers outstanding limits and W and B completion, not read
  data.
- Mutants m30, m31, m37 and m41 survive every test and are proved equivalent
  by sby miters (test plan, Equivalence proofs). The miter of m41 compares the
  seek's checkpoint output only after its first start, and that the engine
  reads it only then is taken from the RTL, not proved. The miter of m37 keeps
  the heap RAMs as solver arrays and states their equality at one free
  address, assuming every other read agrees. That this covers every address
  is a written argument in the test plan (Equivalence proofs), not a tool
  result. m49 and m70 are waived with their reasons (test plan, Mutants).
  The waiver of m70 rests on an argument and a probe in a copy of the RTL,
  not on a proof, because the sweep with its read streams is too large for
  the miters.
- `.ci/run` took 1 hour 52 minutes on a clean clone in its last run, against
  the aim of 30 minutes. In an earlier run timed by part, with other jobs
  beside it, `make test` with its builds took 128 minutes and the mutants
  137, ending last. Four rows (`m25`, `m29`, `m33` and `m34`) change a class
  header of their model and so compile the whole model again.
- The review table marks four rows as checked in part, each with its reason,
  in the design review: DR-11 and DR-19, whose protein share after placement
  misses 65%, DR-18, whose budget for the banded pass is reported and not
  checked, and DR-17, whose routed array misses setup on the select from the
  traceback engine.
- A spill area that is too small is found in strip 0 as each sequence is paired,
  not from the sum of the regions before strip 0, so earlier regions may already
  be written when the job ends with `SPILL_OVERFLOW` (never outside the area).
- Refill look-ahead is four sequences per stream, so long runs of very short
  sequences may see idle slots in refill strips (not measured).
- Very short sequences run below one residue per advance. A record is at least
  two beats, and the DMA hands the header client at most one beat every four
  cycles, so the walker takes a new sequence at most every 8 cycles. In the
  nucleotide build the tighter limit is the side store, which holds 32
  sequences per stream, each for about 2P advances, or about one sequence per
  16 advances (architecture document, Streams and flow control, and its
  Database streamer part). In one strip with fast memory every sequence of 1 to
  8 residues takes about 8.2 advances in the protein build and 16.8 in the
  nucleotide build, so sequences shorter than about 8 residues (protein) or 17
  residues (nucleotide) run below one residue per advance, and 5-residue
  sequences run at 0.61 and 0.30. No make target measures this rate.
- When both streams are starved at a pass start, the array clocks idle slots,
  which adds to `ADV` without work.
- Every APB access takes one wait state, because the read data and `PSLVERR`
  come from registers.
- Simulators reset an asynchronous flop only on an edge of its reset, so the
  reset synchronizer's simulation model holds its output high until it has seen
  the input reset low. The traceback unit bench drives `uv_traceback` without
  the synchronizer and starts with its reset low.
