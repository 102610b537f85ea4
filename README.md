# Alpheratz-SCPPM

Alpheratz-SCPPM is an iterative decoder and the matching encoder for a serially
concatenated pulse-position-modulation code on photon-counting optical links,
written in SystemVerilog for one 533 MHz clock on ASAP7. The decoder takes slot
photon counts from a detector's time-tagger, finds codeword sync, decodes with
windowed log-MAP over a 2-state inner and a 4-state outer trellis for up to 16
iterations with CRC-32 early stopping, and writes frames and status records to
memory over AXI4.

```
 slot AXIS in --> ingest/sync --> pstat --> channel store ==rows==> inner SISO <==> extrinsic memory <==> outer SISO
        ^            (apz_ingest)  (apz_pstat) (apz_chstore)        (apz_inner_siso)    (apz_ileave)     (apz_outer_siso)
        | loopback                                   ^                     ^                                   |
 data AXIS in --> encoder --> slot AXIS out          +------ iteration controller (apz_iterctl) <--decisions---+
                  (apz_encoder)                                  | records, decision words
 APB <--> registers (apz_regs) <--> job manager (apz_jobmgr)     +--> output DMA (apz_dma) --> AXI4 write --> ring
```

## Features

Every unit below is built to its final microarchitecture, is wired into the
top level `apz_scppm`, and passes its own tests and the top-level tests
(`make test`).

| unit | module | tested by |
| --- | --- | --- |
| Ingest and sync: marker correlator, SEARCH/VERIFY/LOCK/FLYWHEEL, provisional codeword, slips, drops, loopback hold, restarts on an input switch or an order change | `apz_ingest` | `test-frontend-acq`, `-sync`, `-slip`, `-drop`, `-input`, `-order` |
| Partial statistics: NZ_MAX largest counts, erasure span, overflow | `apz_pstat` | `test-frontend-pstat` |
| Channel store: three buffers with SECDED, ownership, ready in acceptance order | `apz_chstore` | `test-frontend-drop`, `test-frontend-ecc` |
| Inner SISO: 64 slot lanes, super gammas, windowed one-cycle recursion, M = 16 to 128 | `apz_inner_siso` | `test-inner`, bit-exact against the C model |
| Outer SISO: 4, 8 or 16 window engines, depuncturing, decisions | `apz_outer_siso` | `test-outer`, bit-exact against the C model |
| Extrinsic memory: two slots of banked SECDED memory, QPP address generators, crossbars, write buffers that keep a read and a write out of one register-file word | `apz_ileave` | `test-ileave`, `test-ilv-check` |
| Iteration controller: two codewords in flight, CRC, stop rules, cancel, records in order | `apz_iterctl` | `test-iterctl`, `test-core`, `make formal` |
| Encoder: CRC, (5,7) code, puncturing, QPP interleave, accumulator, anti-Gray mapping, marker | `apz_encoder` | `test-encoder`, against the C encoder |
| Output DMA: ring of 2 KiB entries, status records, soft-reset drain, lost-to-reset records | `apz_dma` | `test-dma`, `make formal` |
| Job manager: two-entry job queue, descriptors, abort, flush, soft-reset sequence | `apz_jobmgr` | `test-regs` |
| Registers: APB4, interrupts, saturating counters, error injection | `apz_regs` | `test-regs` |
| Top level: decode at every PPM order and rate from the slot input and through the loopback, job changes in flight, the corner cases at M = 16 and 128, slips, AXI stalls and errors, resets, interrupts | `apz_scppm` | `test-top-*` (the test plan) |
| C register header | `sw/apz_regs.h` | `test-regs` |

The decoder core (both SISOs, the extrinsic memory and the iteration
controller) is also checked as a whole against the C model, extrinsic by
extrinsic in every half-iteration, at every M and both rates (`test-core`).

## Documents

| document | content |
| --- | --- |
| `doc/spec.rst` | code and decoder specification, bit-exact |
| `doc/interface.rst` | ports, registers, ring and status record, resets |
| `doc/design.rst` | units, their contracts and memories |
| `doc/analysis.rst` | marker thresholds, overflow against background, fixed against floating point |
| `doc/testplan.rst` | top-level test plan and the results of its last run |
| `doc/formal.rst` | the formal proofs, their depths and assumptions |
| `doc/gatelevel.rst` | the gate-level check of the synthesized netlist |
| `doc/design_review.rst` | design review findings and the tests that cover them |

## Measured results

| figure | target | result | make target |
| --- | --- | --- | --- |
| Cycles per codeword, M = 16, rate 1/2, 8 iterations, continuous input | 12,000 or fewer | 8,833 at the top level, 8,136 in the decoder core | `test-top-throughput`, `measure-core-throughput` |
| Lock regained from clean input | within 2 codewords | 2.00 frame periods at worst at every M, the first clean codeword decoded | `test-top-lock-time`, `test-top-lock-time-m32`, `-m64`, `-m128`, `test-frontend-acq` |
| Lock regained after a slip of 1 or 3 beats either way in LOCK, no erasure, M = 16 and 128 | within 2 codewords | lock at most 1.95 frame periods after the slip, and the first complete codeword of clean input after it decoded | `test-top-slip-m16`, `test-top-slip-m128-early`, `-late`, `test-frontend-slip` |
| Lock regained after erasure bursts over LOSS_COUNT markers, M = 128 | within 2 codewords | 2.00 frame periods after the last burst | `test-top-sync-loss` |
| Fixed against floating point at FER 1e-2, M = 16 | within 0.2 dB | +0.015 dB (range -0.001 to +0.032); errors fixed/float 145/100 in 27,750 frames at -0.30 dB, 155/119 in 3,750 at -0.40 dB | `make -j3 fer FER_POINTS="16:-0.30:111 16:-0.40:15"` |
| Fixed against floating point at FER 1e-2, M = 64 | within 0.2 dB | +0.017 dB (range -0.002 to +0.036); errors fixed/float 155/104 in 37,500 frames at 0.00 dB, 135/112 in 2,250 at -0.15 dB | `make -j3 fer FER_POINTS="64:0.00:150 64:-0.15:9"` |
| Background up to which overflow stays below 1e-3 a codeword, NZ_MAX = 4, Ks = 2 | | 3.9e-3 (M = 16), 1.9e-3 (32), 9.5e-4 (64), 4.8e-4 (128) photons a slot | `make analysis` |
| Encoder frame period | continuous stream | exactly 3,812 / 6,112 / 10,208 / 17,536 beats | `test-encoder` |
| Inner pass at M = 16 / outer pass at rate 1/2 with 8 engines | | 1,014 / 989 cycles | `test-inner`, `test-outer` |

Synthesis of the whole block (`make synth`), flat, with every RAM wrapper
mapped to the ASAP7 macros and timed at the slow corner (RVT, SS, 0.63 V,
100 C) at 1,876 ps with the port delays of `syn/constraints.sdc`, before
placement:

| figure | result |
| --- | --- |
| cells | 454,631, of them 207 macros (96 fakeram7_256x34, 67 fakeregfile_128x64, 44 fakeregfile_64x64) |
| area, cells and macros | 124,484 um2 |
| worst setup slack | +279.7 ps, total negative slack 0 |
| ten worst endpoints | +279.7 to +292.5 ps: the inner SISO's forward recursion (`fwd_j` to `g_alpha[*].u_rec.o_metric`) and the hard reset into the outer boundary store's macro read enables |
| worst path between two units | +485.4 ps, 74% of the period (outer SISO read step into the extrinsic memory's address register). No path between units takes more than 80% of the period, so none needed a register stage. |
| run time and memory | 61 minutes, 9.2 GB |

Each unit alone (`make synth UNIT=<module> FLIST=rtl/<list>.f`, same corner and
clock). The rows other than `apz_ileave` and `apz_iterctl` were measured
before the last changes to their units (the ingest's slip and restart logic,
the RAM wrappers' register-file packing, a reset on two last-beat flags), and
the whole-block run includes those changes. A sub-module is timed alone with its parameters and
the constraints of an internal block (`make synth UNIT=apz_inner_rec
FLIST=rtl/apz_inner_siso.f SDC=syn/internal.sdc`: +638.2 ps, and
`UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f`: +595.6 ps).

| unit | cells | worst slack (ps) |
| --- | --- | --- |
| apz_dma | 9,052 | +486 |
| apz_encoder | 8,750 | +388 |
| apz_regs | 5,944 | +391 |
| apz_jobmgr | 1,535 | +646 |
| apz_ingest | 7,695 | +496 |
| apz_pstat | 5,533 | +459 |
| apz_chstore | 15,025 | +106 |
| apz_ileave | 93,003 | +249 |
| apz_iterctl | 17,283 | +248 |
| apz_outer_siso | 64,302 | +487 |
| apz_inner_siso | 239,633 | +317 |

`make gate` runs the synthesized netlist of the whole block in Icarus from
unknown state: after a 16-cycle reset every control output is known in all
541 cycles checked, and the register reset values and access rules match the
interface specification (`doc/gatelevel.rst`).

`make pnr UNIT=apz_dma` takes the DMA through the OpenROAD flow with every net
routed, no DRC violation, +234 ps setup slack at the slow corner and +22 ps
hold slack at the fast corner.

## Using it

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with
Bitwuzla, eqy, gcc, flock, ccache and Python 3. `make synth` and `make pnr`
also need the OpenROAD flow with its ASAP7 platform (`FLOW_HOME`), and `make
gate` needs Icarus Verilog. The test command, which CI runs, is

    make lint test elab formal mutants

`make lint` runs Verilator -Wall and slang on every unit and on the top level,
`make test` runs every unit, core and top-level test and the C checks, `make
elab` has Yosys look for latches, loops and undriven or multiply driven nets,
`make formal` runs the SymbiYosys proofs of `doc/formal.rst`, and `make
mutants` runs the faults of `dv/mutants/mutants.tsv` against their tests.
These are deliberate test bugs, each applied to a copy of the tree, never to
the product; a survivor must be proved equivalent by eqy
(`dv/mutants/equivalent.tsv`) or, at most twice, waived with its reason
(`dv/mutants/waivers.tsv`). `make analysis`, `make fer`, `make sweep`,
`measure-core-throughput`, `make synth`, `make gate` and `make pnr` run
outside CI.

A plain `make` runs `JOBS` jobs at once (one a core unless set), and the
Verilator builds and the mutant copies share these job slots. Each testbench
is built once for each parameter set, as a prerequisite of the tests that run
it, and every test leaves its log in `build/logs`. The generated C++ is
compiled one file a unit at -O1, at which `test-core` runs as fast as at -O2
and six times faster than at -O0. When ccache is installed it keeps the
objects in `build/ccache` for the mutant copies, which differ from the tree in
one line. `.ci/run` installs the distribution packages it needs and runs the
test command with one job a core, or fewer where there is less than 2.5 GB of
memory a job. On this 8-core machine with no other load, `.ci/run` from a
fresh clone with an empty HOME took 1,255 s (21 minutes), the steps running
side by side: lint 49 s, elab 60 s, formal 34 s, test 964 s (67 passed, 0
failed) and mutants 291 s. In that run two mutant rows of the extrinsic memory
did not find their lines, which an edit above them had moved by one line. Their
line numbers are updated in the table, and both were run again on their own
(`make mutants MUTANT_UNITS=ileave`).

Build parameters are set with `+define+APZ_NZ_MAX=`, `APZ_LLR_W`, `APZ_SM_W`
and `APZ_N_OUTER` (defaults 4, 7, 8 and 8). One build ships, with the
defaults. The tests also build NZ_MAX 2 and 8, LLR_W 5 and 8, SM_W 5 and 10
and 4 and 16 outer engines, and the decoder core runs at LLR_W 5 and 8 and at
4 and 16 outer engines. The whole top is built twice more at the ends of the
ranges (NZ_MAX 2, LLR_W 5 and 4 engines, and NZ_MAX 8, LLR_W 8 and 16 engines)
for one decode each (`test-top-params-low`, `test-top-params-high`). `make
sweep` builds the values between the range ends (the decoder core at LLR_W 6,
the inner SISO at NZ_MAX 3, 5, 6 and 7, and the front end at every NZ_MAX from
2 to 8). All six of its tests passed on the RTL with the
extrinsic-memory write buffers and the register-file model of the RAM wrappers
(`make sweep`, 2,530 s with two jobs).

Jobs of different M can be queued back to back. `SYNC_CFG` is not part of a
job, so software writes the thresholds of the new M when the old job ends
(interface specification, Slot input).

## Known issues

- Layout (`make pnr`) has been run for the DMA only. The block and its
  other units have not been placed and routed, so there are no post-layout
  timing figures and no hold check beyond the DMA's.
- The gate-level check (`make gate`) covers the reset from unknown state and
  register accesses only. A decode at gate level has not been run, because
  Verilator does not get through the front end of the flat netlist of the
  whole block and the top-level testbench needs classes and DPI, which Icarus
  does not run.
- The coverage target does not exist yet.
- The formal proofs assume what the neighbouring units and software do: the
  decision-buffer proof cuts out the buffers' contents and assumes that the
  DMA returns only buffers it holds, and the ring proof assumes a constant
  `RING_ENTRIES` and a read index that software moves by the rules of the
  interface specification (`doc/formal.rst`).
- An abort that arrives after a codeword has completed an outer pass is not
  exercised at the top level (`test-top-cancel` aborts in the first pass).
- CI takes longer than the ten minutes aimed at: 21 minutes on an 8-core
  machine (above). Most of it is the test step, in which the top-level
  testbench is built (about 8 minutes beside the other builds) and then runs
  its 41 targets, the longest at M = 128 taking up to 152 s at -O0. The
  testbench module compiles to one C++ file of about 18 MB, which gcc had not
  finished after 47 minutes at -O1, so the top is built without optimization.
  This is the second attempt at the ten-minute aim, and the miss stands with
  this figure.
