# Filigree-DOA

Filigree-DOA is a polarization-sensitive direction finder in SystemVerilog. It
takes the snapshots of a centrosymmetric circular array of dipoles (16 in the
large build, 10 in the small) and locates up to six emitters (three in the
small build) in azimuth and elevation on every dwell. It estimates with
real-valued polarization MUSIC over a fixed-point Jacobi eigendecomposition,
gives the polarization state of each source, and writes one record per dwell,
stamped with the timestamps of its first and last snapshot, to a ring in
memory. On request it also writes the dwell's exact covariance next to the
record, for stations that fuse their estimates, and a track dwell follows the
emitters of earlier dwells with fine windows on their positions. A full
complex coupling matrix, loaded by software, corrects the mutual coupling of
the array's elements ahead of the transform.

```
 s_axis ─> fg_ingest ─> fg_couple ─> fg_dwell ─> fg_rvt ─> fg_cov ══> fg_jacobi ─> fg_rank ══> fg_valley ⇄ fg_steer ─> fg_spec
              ^                         ^                   2 banks   └──── stage A ─────┘ 2 banks  └──────── stage B ────────┘
            pps_i                  descriptors                                                   │                      │ pencil
                                                                                                 │                      v
                                                                                                 │◄──────────────── fg_polar
                                                                                                 v
 s_axil <─> fg_csr (registers, configuration sets, interrupts)                     m_axi <── fg_dma (record buffer, ring, dump, export)
                                                                                               res_strobe_o     ^
                                                                                   export tap of fg_cov ────────┘
```

The specification is [doc/interface.rst](doc/interface.rst). Unit notes are in
[doc/units](doc/units), the design review in
[doc/design_review.rst](doc/design_review.rst) and the known issues in
[doc/known_issues.rst](doc/known_issues.rst). Tool versions and which tool runs
each step are in [tools/README.rst](tools/README.rst). Software uses
[sw/fg_doa_regs.h](sw/fg_doa_regs.h).

## Features

- Two builds of one RTL: 16 elements and six sources, or 10 elements and three.
- AXI4-Stream snapshot input with beat-spacing check, gap and overrange flags,
  and a 64-bit snapshot time counter loaded on PPS.
- Per-channel complex calibration with 18-bit coefficients in ingest, switched
  exactly at a dwell's first snapshot.
- A full N x N complex mutual-coupling correction after calibration, exact
  integer products with the rounding of calibration, on 64 (30) complex
  multipliers in a four-clock rotation at one beat every four clocks. Its
  coefficients are armed by the same commit as the rest of the configuration
  set and frozen until the claiming dwell's first beat loads them, so a new
  calibration never meets an old coupling matrix. It adds 13 clocks to every
  latency, whatever the matrix.
- A 16-entry descriptor queue. A dwell starts on exactly its programmed
  snapshot, and late descriptors are rejected in parallel with an error record.
  Grid profiles are checked at push and again at the start, against the
  configuration set the dwell uses. Decimation from 1 to 256.
- Real-valued transform and an exact 50-bit upper-triangle covariance on 34 (14)
  time-shared MACs, with two banks and block-floating normalization.
- Parallel cyclic Jacobi with N/2 CORDIC rotation units, a fixed sweep count
  from 2 to 8 and the round-robin pair schedule of the reference paper.
- Comparison-count ranking, automatic or fixed source count, signal or noise
  subspace form, and two subspace banks.
- Reduced-dimension polarization spectrum at one grid point per clock (one per
  two clocks in the small build), as a floating-point code that orders as an
  unsigned integer, so deep valleys never tie at zero. The subspace columns are
  folded to 25 bits from a 26-bit eigenvector read, and the signal form's
  guard against indefinite rounding is a derived 2^-19, so its floor under the
  spectrum (about 2^-36) lies below the valleys of strong, long dwells.
- A coarse, optional middle, and fine valley search with azimuth wrap, and a
  fixed-time merge that reports one emitter once (programmable separation,
  24 fine steps at reset).
- A re-centre pass that follows a valley out of its fine window: a window
  whose lowest point lies on an inner edge places a window of its own beyond
  that edge, long in the direction away from the fine window (33 x 5 points
  in the small build and 63 x 7 in the large at reset). Near the array plane,
  where the valley is long in elevation, this keeps emitters the fine windows
  alone lose.
- The polarization state of each source: a fixed-length pass re-issues the
  merged sources, and `fg_polar` solves each point's 2x2 pencil for the tilt
  of the field and the two pencil eigenvalues, with marks where the state is
  not determined (far from linear, spread below the datapath's floor, or
  elevation below a programmable minimum).
- Track dwells: no coarse or middle pass, and fine windows centred on the
  sources of the last result that found any, kept in a seed table that
  searches and tracks update by fixed rules. Each record names the dwell its
  seeds came from. In the large build's target configuration a track dwell's
  latency is 24,168 clocks against 32,610 for a search, so track dwells of
  4,096 snapshots run back to back.
- Records (13 beats in the large build, 10 in the small) written in dwell order
  to a ring in memory by an AXI4 master, with ring-full hold, bus-error capture
  and an optional coarse-spectrum dump whose written length is in the record.
  Bulk sources such as the dump write through one port of the write engine
  and note their record's flags and counts on it until the record is issued.
  The record buffer and the dump FIFO sit in the platform's register-file
  macros behind the RAM wrapper.
- Covariance export on request: the dwell's exact 50-bit upper-triangle
  accumulators with a header, written to an export slot next to its record
  (70 beats in the large build, 30 in the small) from a buffer that holds a
  whole export, so the covariance stream never waits. An export is written
  only into a slot whose record software has freed, at most two export bursts
  are outstanding, a record waits behind at most one bulk burst at the
  address channel, and the record says when its export was skipped or had a
  bus error.
- A result latency that depends only on configuration, readable in a register.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| latency, large build, target configuration | 32,610 clocks with the re-centre pass at its reset sizes and the coupling correction, identical over 200 random dwells and equal to the specification's formula; counts and sources of all 200 checked by the acceptance conditions, with codes, positions and polarization states held in the 141 of them whose gap at r is at least 2^-8 of the largest eigenvalue | at most 36,000, identical | `make test` (`long_large_latency`, `top_large_target`) |
| track dwells, large build, target configuration | 24,168 clocks, identical over 20 back-to-back track dwells of 4,096 snapshots and equal to the specification's formula; none lost, each seeded from the one before | identical, the specification's formula | `make test` (`top_track_back_to_back_large`) |
| 20 back-to-back dwells of 8,192 snapshots, large build | no lost snapshot or record | none lost | `make test` (`long_large_back_to_back`) |
| paper scenario, small build, 100 trials | 100 of 100 within one fine step of the float64 model; with the re-centre pass the float64 model reports a sidelobe in place of the emitter in none of them, against 12 without it (`dv/model/recentre_study.py`) | at least 98 | `make test` (`long_paper_accuracy`) |
| spectrum floor, single emitters at 3 to 60 degrees elevation and four emitters at once, 25, 35 and 45 dB, 1,024 and 8,192 snapshots, both builds | every source within one fine step of the float64 model (30 results small, 38 large); the model's study puts all 132 emitters of each condition within one fine step (`dv/model/floor_study.py`) | within one fine step | `make test` (`top_floor_sweep`, `top_floor_sweep_large`) |
| random top-level traffic, seeds 11 to 48 of both builds, random coupling sets committed between and during dwells | 76 of 76 runs pass | every run passes | `make regress` |
| eigenvalue error, 200 random covariances | 2^-22.0 (large, 6 sweeps), 2^-23.1 (small, 5 sweeps) of the largest | 2^-14 | `make test` (`jacobi_large_6`, `jacobi_small_5`) |
| subspace backward error against the nearer of the two references, same covariances | 2^-15.6 (large, 6 sweeps), 2^-17.6 (small, 5 sweeps) of the largest eigenvalue | 2^-14, the specification's subspace bound | `make test` (`jacobi_large_6`, `jacobi_small_5`) |
| polarization state, linear emitters at tilts 0 to 170 degrees, elevations 30 to 85 degrees and the zenith, both builds | every tilt within 1 degree of the emitter and within the specification's bound of the model | within the bound of the model | `make test` (`top_polar_tilts`, `top_polar_zenith` and their large versions) |
| line and branch coverage of the RTL | 99.7% of lines (1,005 of 1,008) and 99.7% of branches (1,172 of 1,176), every unit at least 96.4%, `fg_couple` 100% and 96.4%, `fg_polar` 97.9% and 96.8%, `fg_rank` 99.1% of lines, `fg_valley`, `fg_csr`, `fg_dma`, `fg_cov`, `fg_ingest`, `fg_dwell` and `fg_spec` 100%; all cover points of the test plan hit | 90% | `make coverage` |
| mutants | 70 of 77 caught, three proved equivalent and two shown equivalent by identical netlists (all outside CI), two waived | a test or a proof for each, at most two waived | `make mutants` |
| coupling correction, both builds | every covariance word of random full complex sets at full scale exact through the export, the overrange flag on exactly the dwells that saturate; a coupled array corrected by its quantized inverse within one fine step of the float64 model of the uncoupled array and within 1 degree of the truth; the commit, freeze, cancel and reset rules at their clocks | exact, within one fine step | `make test` (`top_couple_*`) |
| formal proofs | 9 of 9 jobs pass: snapshot counting and the record buffer proved by k-induction at the design size, the descriptor queue at a reduced size and bounded to depth 8 at the design size | every job passes | `make formal` |
| synthesis, whole large build, slow corner | 1,626,786 cells, 247,495 um^2, +3 ps by the estimate and -384.3 ps by netlist timing (an operand select of the spectrum unit's E bank that drives 32 loads, before layout buffers it); listed in the known issues | 1,667 ps | `make synth-top` |
| gate-level, synthesized large build | `top_large_target` passes on the netlist, and from unknown state every control output is known from the first clock after a reset of one or two clocks | passes | `make gl` |
| layout, every unit at 1,667 ps | all 16 layout units: every net routed, no router violation, worst setup +57.8 ps (`fg_dwell`, WC) and worst hold +16.0 ps (`fg_cov` and `fg_spec_n6`, BC) | every net routed, no router violation, no negative slack at both corners | `make pnr` |
| routed netlist equal to the RTL | all 16 layout units proved, the RTL against the synthesized netlist and that against the routed one (`fg_dma`, `fg_dwell` and `fg_couple_n6` through their netlists without register copies) | every unit | `make pnr` (`make pnr-equiv`) |

Cells, area and worst slack of every unit from `make pnr`: after its synthesis
step (slow corner, area with macros) and after layout (cell area without
macros, worst slack at each corner in ps). The synthesis of each unit alone
is in [doc/synthesis.rst](doc/synthesis.rst) (`make synth-<unit>`). Every
row comes from a run of `make pnr UNIT=...`. Those of `fg_dma`, `fg_rank`,
`fg_polar`, `fg_ingest`, `fg_dwell`, `fg_csr` and the two coupling layouts are
of their RTL as it stands, except that the last five were run before the
package's wider leading-zero search and its two new types, which change them
in no other way. The others are of the RTL before those changes.

| unit | synthesis cells | synthesis area (um^2) | layout cells | layout area (um^2) | setup WC | hold WC | setup BC | hold BC |
|---|---|---|---|---|---|---|---|---|
| `fg_rvt` | 2,390 | 339 | 3,479 | 412 | +160.1 | +65.1 | +646.8 | +29.6 |
| `fg_csr` | 28,751 | 4,114 | 34,951 | 4,565 | +135.3 | +52.0 | +406.5 | +27.9 |
| `fg_dma` | 20,815 | 6,239 | 35,804 | 3,949 | +105.4 | +46.7 | +385.9 | +27.3 |
| `fg_ingest` | 30,648 | 4,560 | 35,588 | 4,917 | +101.4 | +50.9 | +629.6 | +20.6 |
| `fg_dwell` | 24,815 | 3,432 | 30,858 | 3,822 | +57.8 | +53.7 | +386.5 | +25.6 |
| `fg_valley` | 50,539 | 7,629 | 58,061 | 8,198 | +150.6 | +46.8 | +714.1 | +17.9 |
| `fg_cov` | 107,448 | 15,754 | 123,144 | 16,296 | +112.8 | +49.4 | +534.4 | +16.0 |
| `fg_rank` | 102,049 | 15,202 | 125,193 | 16,307 | +101.4 | +47.0 | +669.5 | +16.6 |
| `fg_steer` | 71,975 | 10,938 | 77,426 | 11,308 | +99.4 | +38.7 | +636.3 | +16.1 |
| `fg_polar` | 109,085 | 17,039 | 117,734 | 17,638 | +66.5 | +27.4 | +609.6 | +20.3 |
| `fg_jacobi_n6` | 67,002 | 9,825 | 73,597 | 10,279 | +95.8 | +50.0 | +756.9 | +21.0 |
| `fg_spec_n6` | 86,121 | 13,096 | 93,797 | 13,634 | +72.0 | +25.0 | +605.3 | +16.0 |
| `fg_jacobi_rot16` | 31,951 | 4,785 | 39,275 | 5,326 | +92.9 | +30.2 | +866.3 | +22.1 |
| `fg_spec_wcol16` | 45,510 | 7,013 | 50,308 | 7,328 | +73.1 | +33.4 | +860.9 | +22.5 |
| `fg_couple_n6` | 54,742 | 8,165 | 59,868 | 8,517 | +97.8 | +31.3 | +801.7 | +16.5 |
| `fg_couple_ch16` | 14,690 | 2,332 | 16,848 | 2,484 | +115.9 | +35.6 | +886.0 | +18.0 |

`jacobi_n6` and `spec_n6` are the Jacobi and spectrum units at six elements,
laid out in place of the full units (218,446 and 407,201 cells after
synthesis), which are past 40,000 cells, and `couple_n6` is the coupling
correction at six elements in place of the whole unit (304,928 cells).
`jacobi_rot16` (one rotation unit), `spec_wcol16` (one W column with its adder
trees) and `couple_ch16` (one output channel) hold the widest paths of those
three units at the large build's parameters. All other units, `fg_polar`
(108,784 cells) among them, are laid out whole, each from the same
configuration and constraints. The layout figures of the release and the
equivalence proofs are described in [doc/layout.rst](doc/layout.rst), and the
gate-level runs in [doc/synthesis.rst](doc/synthesis.rst).

`make formal` proves by k-induction that ingest never skips or double-counts a
snapshot, that the record buffer commits, issues and retires in sequence order
without overwriting an unread ring slot, and, at a reduced package size, that
the descriptor queue lets every descriptor leave exactly once and in push order
and that a queued head starts or is rejected on time. At the design size the
queue properties are a bounded check of depth 8.

This is release 1.0 with the polarization state of each source, the
covariance export, track mode, the re-centre pass, the wider fold of the
subspace columns and the coupling correction added, and with one leading-zero
search and one divider shared between units. The top-level tests check the
counts, sources and polarization states of every result after the run by the
acceptance conditions of the reference model, on the block's own record.
Codes, positions and polarization states are held only where the gap at `r`
is at least 2^-8 of the largest eigenvalue, as the specification's subspace
bound allows. Below that the eigensolver does not determine the subspace well
enough to hold them.
`make ci` passed through `.ci/run` on a clean clone of the code of this
release. It runs lint and elab first, then formal, mutants, test and coverage
side by side: lint 13 s, elab 1 s, formal 86 s (9 of 9), mutants 84 s, test
1,070 s (342 passed, 0 failed, no listed known failure) and coverage 1,096 s,
about 19 minutes in all on eight cores.

The known issues, including checks not run yet, are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design; `fg_doa_small.f` and `fg_doa_large.f` list each build |
| `dv/` | reference model, testbench, unit and top-level tests, mutation table |
| `doc/` | specification, unit notes, design review, known issues |
| `sw/` | C register header |
| `syn/` | constraints, synthesis wrappers, layout settings (`syn/pnr`) |
| `tools/` | tool commands and notes |

## Use

```
make lint     # Verilator -Wall and slang on both builds
make elab     # whole-design read: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests, closing with "N passed, N failed"
make mutants  # one-line faults of the mutation table against their tests
make coverage # line and branch coverage of the RTL over all tests
make formal   # proofs of snapshot counting, queue order and the record buffer
make regress  # random top-level traffic of both builds on seeds 11 to 48, outside CI
make synth    # synthesis of each unit at the large build, slow corner
make synth-top # synthesis of the whole large build
make gl       # the large build's netlist: one top-level test, and a start from X
make pnr      # layout of every unit, each routed netlist proved equal to its RTL
make pnr UNIT=rvt  # the same for one unit (or a list of units)
make ci       # lint, elab, formal, mutants, test and coverage; .ci/run calls this
```

The test command is `make ci`. It needs Python 3 with NumPy, SciPy and pytest
(`dv/requirements.txt`).
