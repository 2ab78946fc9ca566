# Filigree-DOA

Filigree-DOA is a polarization-sensitive direction finder in SystemVerilog. It
takes the snapshots of a centrosymmetric circular array of dipoles (16 in the
large build, 10 in the small) and locates up to six emitters (three in the
small build) in azimuth and elevation on every dwell. It estimates with
real-valued polarization MUSIC over a fixed-point Jacobi eigendecomposition and
writes one record per dwell, stamped with the timestamps of its first and last
snapshot, to a ring in memory.

```
 s_axis ─> fg_ingest ─> fg_dwell ─> fg_rvt ─> fg_cov ══> fg_jacobi ─> fg_rank ══> fg_valley ⇄ fg_steer ─> fg_spec
              ^            ^                   2 banks   └──── stage A ─────┘ 2 banks  └──────── stage B ────────┘
            pps_i     descriptors                                                             │
                                                                                              v
 s_axil <─> fg_csr (registers, configuration sets, interrupts)        m_axi <── fg_dma (record buffer, ring)
                                                                                  res_strobe_o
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
  unsigned integer, so deep valleys never tie at zero.
- A coarse, optional middle, and fine valley search with azimuth wrap, and a
  fixed-time merge that reports one emitter once (programmable separation).
- Records written in dwell order to a ring in memory by an AXI4 master, with
  ring-full hold, bus-error capture and an optional coarse-spectrum dump whose
  written length is in the record. The record buffer and the dump FIFO sit in
  the platform's register-file macros behind the RAM wrapper.
- A result latency that depends only on configuration, readable in a register.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| latency, large build, target configuration | 29,728 clocks, identical over 200 random dwells (the test is listed as failing on one source, see the known issues) | at most 36,000, identical | `make test` (`long_large_latency`, `top_large_target`) |
| 20 back-to-back dwells of 8,192 snapshots, large build | no lost snapshot or record | none lost | `make test` (`long_large_back_to_back`) |
| paper scenario, small build, 100 trials | 100 of 100 within one fine step of the float64 model | at least 98 | `make test` (`long_paper_accuracy`) |
| eigenvalue error, 200 random covariances | 2^-22.0 (large, 6 sweeps), 2^-23.1 (small, 5 sweeps) of the largest | 2^-14 | `make test` (`jacobi_large_6`, `jacobi_small_5`) |
| synthesis, whole large build, slow corner | 1,048,877 cells, 159,024 um^2, +3 ps by the estimate, -383 ps by netlist timing | 1,667 ps | `make synth-top` |
| layout, `fg_rvt` and `fg_csr` | every net routed, no DRC violation, worst setup +160 and +96 ps, worst hold +30 and +28 ps over both corners | 1,667 ps, no negative slack | `make pnr UNIT=rvt`, `make pnr UNIT=csr` |
| layout, `fg_dma` | every net routed, 377 router DRC violations at one macro's pins | none | `make pnr UNIT=dma` |

Line and branch coverage of the RTL, measured by `make coverage` over the unit
and top-level tests: 100% of lines and 99.8% of branches, every unit at least
98% (target 90%), and every cover point of the test plan hit.

`make formal` proves by k-induction that ingest never skips or double-counts a
snapshot, that the record buffer commits, issues and retires in sequence order
without overwriting an unread ring slot, and, at a reduced package size, that
the descriptor queue lets every descriptor leave exactly once and in push order
and that a queued head starts or is rejected on time. At the design size the
queue properties are a bounded check of depth 8.

`make mutants` runs the 30 rows of the mutation table: 28 are caught by their
tests, one is proved equivalent outside CI and one is waived with its reason.

Synthesis figures of every unit are in [doc/synthesis.rst](doc/synthesis.rst)
and the layout figures in [doc/layout.rst](doc/layout.rst). The layout has been
run on three units only.

Run times of the CI steps on eight cores, as `make ci` prints them: lint 22 s,
elab 2 s, formal 147 s, mutants 22 s, test 659 s and coverage 476 s. The whole
`.ci/run`, with its package installs, took 22 minutes.

The known issues, including tests that fail and checks not run yet, are listed
in [doc/known_issues.rst](doc/known_issues.rst).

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
make synth    # synthesis of each unit at the large build, slow corner
make pnr UNIT=rvt  # layout of one unit: rvt, csr or dma
make pnr-equiv UNIT=rvt  # routed netlist against the RTL
make ci       # lint, elab, formal, mutants, test and coverage; .ci/run calls this
```

The test command is `make ci`. It needs Python 3 with NumPy, SciPy and pytest
(`dv/requirements.txt`).
