# Ulva-SWA

Ulva-SWA is a Smith-Waterman database-search engine with affine gaps for a
genomics accelerator ASIC. A linear array of processing elements holds the query
and the database sequences stream past it, two interleaved streams at a time, so
that every element finishes one cell update per cycle. The block takes jobs from
four submission rings in memory and writes hits, a sorted top-64 list and a
completion entry into each job's result ring. It has one AXI4 manager port
(128-bit data, 48-bit address), one APB4 register port and a level interrupt,
and targets 575 MHz on ASAP7.

```
      APB4 ──► regs ──► cmd ◄──────────────────────────┐
                 │       │ job configuration            │
                irq      ├──► profile ──rows──┐         │
                         ├──► db_stream ──residues──┐   │
                         │                    ▼     ▼   │
                         │                  array ◄─► boundary
                         │                                │ results
                         │                           hit_filter
                         │                                │ records
                         └──────────────────────► result_writer
   every memory access ◄──── dma (AXI4 manager) ◄── profile, db_stream,
                                                   boundary, cmd, result_writer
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
- The database pass for queries of up to P residues (one strip): segment list
  walk, header parsing, both residue packings, pairing into two streams, the
  reverse complement in the nucleotide build, the two-stream affine-gap array
  with 10-bit saturating scores and the saturation flag, and per-sequence best
  score and end column.
- Threshold hits and the top-64 list in a heap, written into the result ring,
  with the completion entry written last after every B response.
- Job stop on errors and abort with flush of the array, and bus errors from any
  client.
- The DMA with up to 16 reads and 8 writes outstanding, one ID per client and
  reserved landing space.
- Performance counters.

Not built yet: strips (queries longer than P), the spill and refill of the
boundary column, and the traceback engine. See the known issues.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, `uv_protein.f` and `uv_nucleotide.f` file lists, `common/` shared blocks |
| `dv/` | Testbenches: `array/` and `dma/` unit benches, `env/` AXI memory and APB models, `model/` the reference model, `top/` the top-level tests |
| `doc/` | `interface.rst` (the specification), `architecture.rst`, `design_review.rst`, `test_plan.rst` |
| `syn/` | Elaboration checks, synthesis and layout set-up for the OpenROAD flow |
| `sw/` | `uv_swa_regs.h`, the register map and memory formats for software |
| `lint/` | Lint waivers, each with its reason |

## Running

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`, and g++.

```
make test          # every unit and top-level test
make lint elab     # Verilator -Wall and slang on both builds, Yosys checks
make element_area  # area of one processing element per build (outside CI)
make synth         # OpenROAD flow synthesis of both builds (outside CI)
```

`.ci/run` installs what it needs and runs `make lint elab test`.

## Measured results

| Figure | Value | Target | Make target |
|---|---|---|---|
| Protein element area before placement | 151.17 um^2 | 180 um^2 after placement | `make element_area` |
| Nucleotide element area before placement | 74.75 um^2 | 60 um^2 after placement | `make element_area` |
| Cell updates per cycle, protein, P-residue query | 123.6 to 124.2 of 128 (0.97 x P) | 0.92 x P for a 2P-residue query | `make top_protein_throughput` |
| Cell updates per cycle, nucleotide, P-residue query | 410.8 to 433.2 of 512 (0.80 to 0.85 x P) | 0.92 x P for a 2P-residue query | `make top_nucleotide_throughput` |

The element areas come from Yosys with the ASAP7 slow-corner Liberty and the
mapping settings of `syn/config.mk`, before placement. The throughput target is
defined for a query of 2P residues, which needs strips. The figures above are for
a query of P residues against sequences of uniform length 100, 400 and 1,000,
with read latency random up to 200 cycles, as `CELLS / BUSY`. The nucleotide
jobs are small (about 12,000 residues, 14,000 cycles), so the fixed cost of the
first-pass flush, the row load and the drain (about 2,500 cycles) weighs on
them. Placement, the array's share of the cell area, timing of the whole design
at 575 MHz and the traceback figure were not measured.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason.

- Queries longer than P residues complete with `BAD_LENGTH`, because strips are
  not built: the boundary manager has no spill or refill path yet, so
  `SPILL_OVERFLOW` is never reported. The tests `top_<build>_long_query` and
  `top_<build>_throughput_strips` fail for this reason and run only under
  `make top_known_fail`, not in `make test`.
- The traceback engine is not built. `TB_SEL` is checked but no transcript is
  written, and the `TB` counter stays 0. The traceback rules are in the
  specification and the model has the end-cell rule and a transcript
  rescoring check, but no test runs a traceback.
- The nucleotide element is 74.75 um^2 before placement against a target of 60
  um^2 after placement (`make element_area`). Two attempts were made: the first
  design, and a second pass with ripple-mapped adders and the flow's cell
  settings (without them the same element maps to 103 um^2). About 45% of the
  element is its 114 flops, which the two-stream, two-step scheme fixes.
- The throughput target (0.92 x P for a 2P-residue query) cannot be measured
  until strips exist. For single-strip nucleotide jobs of about 12,000 residues
  the figure is 0.80 to 0.85 x P.
- Not run: `make synth` on the landed design, `make pnr`, timing at 575 MHz of
  anything but a four-element chain, the array's share of the cell area, and the
  traceback cycle target. An earlier protein synthesis, before the final cell
  settings, gave 218,239 cells and 35,640 um^2 and is not a measurement of this
  design.
- The coverage, formal and mutant targets of the sign-off plan are not built,
  and no mutant table exists yet. Some units were checked with hand-made faults
  during design, outside the repository.
- Every test runs with one seed. `make format-check` fails on the testbench
  files, which are not Verible-formatted.
- The stream readers need about 3 cycles per sequence to set up, so sequences
  shorter than about 3 residues run below one residue per cycle.
- Several DMA ready outputs depend on the client's valid in the same cycle
  through the round-robin arbiter, a timing risk that synthesis has not yet
  checked. The 48-bit address adders of the profile loader and result writer
  have not been timed either.
- A bus error on the last record write before the completion entry could once
  let the job commit with code 0. This was found by reading the result writer
  and fixed, and an assertion in the command processor now catches an error in
  the commit cycle, but no test places the error on the last record.
- When both streams are starved at a pass start, the array clocks idle slots,
  which adds to `ADV` without work.
- The DMA's shared read landing RAM is 256 beats deep, twice what the streams
  need at their real rate, because the DMA's own testbench asks for 1/8 beat per
  cycle per stream client at 200 cycles of latency.
