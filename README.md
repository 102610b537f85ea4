# Alpheratz-SCPPM

Alpheratz-SCPPM is an iterative decoder and the matching encoder for a serially
concatenated pulse-position-modulation code on photon-counting optical links,
written in SystemVerilog for one 533 MHz clock on ASAP7. The decoder takes slot
photon counts from a detector's time-tagger, finds codeword sync, decodes with
windowed log-MAP over a 2-state inner and a 4-state outer trellis for up to 16
iterations with CRC-32 early stopping, and writes frames and status records to
memory over AXI4.

```
 aperture AXIS in (N_APERTURE) --> combiner --> ingest/sync --> pstat --> channel store ==rows==> inner SISO <==> extrinsic memory <==> outer SISO
                                 (apz_combine) (apz_ingest)  (apz_pstat) (apz_chstore)        (apz_inner_siso)    (apz_ileave)     (apz_outer_siso)
                                                 ^ loopback                    ^                     ^                                   |
 data AXIS in --> encoder --> slot AXIS out -----+                             +------ iteration controller (apz_iterctl) <--decisions---+
                  (apz_encoder)                                                                | records, decision words
 APB <--> registers (apz_regs) <--> job manager (apz_jobmgr)                                   +--> output DMA (apz_dma) --> AXI4 write --> ring
```

## Release 1.0

Release 1.0 is the decoder, the encoder and the units in the Features table
below, wired into `apz_scppm`, with one slot input. The aperture combiner
is in the tree, built and tested alone, and is not part of the release's top
level. The figures of the release, each with the make target that measured it:

| figure | result | make target |
| --- | --- | --- |
| top-level and unit tests | 192 passed, 0 failed | `make test` (in `.ci/run`) |
| formal proofs | every task PASS by k-induction | `make formal` |
| mutants | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| coverage | 98.1% of lines, 95.8% of branch arms, 43 of 43 cover points | `make coverage` |
| random mix on further seeds | 40 of 40 seeds on each path | `make JOBS=3 mix-seeds` |
| whole-block synthesis at 1,876 ps, slow corner | 451,717 cells, 124,106 um2, +202.5 ps worst setup after repair | `make synth` |
| layout of every unit or its sub-modules | all 22 closed at WC and BC under constraints without clock uncertainty, worst setup +0.4 ps, worst hold +1.0 ps | `make pnr` |
| gate level on that netlist | reset from X and four decode cases pass | `make gate`, `make gate-decode` |
| CI | passed, 2,173 s from a fresh clone, over the target of about 30 minutes, beside a layout flow | `.ci/run` |

The known issues below remain. None is a data corruption or a hang. Later
changes that alter the design are named here until the next release.

Since release 1.0, aperture combining is wired into the top level: the
`N_APERTURE` aperture inputs (default 4) pass the combiner, the ingest counts
marker hits over every enabled aperture, the compressor forms the pair metric
from the counts and scale of every aperture with one erasure span for each,
the channel store keeps the wider symbols, the inner SISO adds the erasure
metric of every span that holds a slot, and the aperture registers, job fields
and the ABSENT byte of the status record are in place. The figures measured
on this RTL, each with the make target that measured it, are below. The
Measured results section gives those of release 1.0, which were not measured
again except where this table says so.

A codeword ended by a loss of sync now gives its channel buffer back at the
hit, so the provisional codeword behind a late slip is stored while two
codewords decode. A provisional codeword that is discarded gives its buffer
back in the same way. A hit at the acquisition threshold away from VERIFY's
check beat moves VERIFY to it, while the old check beat is still checked, so a
second slip while sync verifies is followed at the next marker, and the old
check beat itself never moves VERIFY (code and decoder specification, Sync
states). LOCK keeps a hit at the acquisition
threshold that comes while a codeword fills and enters VERIFY at it when the
expected marker misses, so an early slip of any length is followed within the
lock target (code and decoder specification, Slips). The channel store has
seven record slots. At most four hold waiting codewords, one more than its
three buffers, which leaves three for discarded codewords whose event has not
yet passed the compressor. A
codeword is also dropped while four codewords wait to be taken, and a
discarded one leaves them at once (interface specification, Slot input). The layout
constraints now carry clock uncertainty (50 ps for setup, 20 ps for hold and
60 ps for the hold of port paths) and output loads, and `make pnr` checks the
clock skew of every unit against the reference register of its port delays
(Layout, Flow and constraints). The channel store registers each symbol
ahead of its check-bit encoder and writes a row in the cycle after its last
symbol, and it registers the row it reads ahead of the SECDED decoders, so a
row read takes three cycles. Its ready offer leaves from registers loaded
from the next state of its records. The inner SISO's lane datapath is built from four
lane groups, proved equivalent to the single module by eqy (Layout, Results).
The layouts of release 1.0 had none of these. A plain `make pnr` now lays
out every unit whole, the outer SISO at four engines, and the sub-modules of
the inner SISO and the extrinsic memory at the parameters of their
instances, one after another, and fails when any of them misses. The
crossbar of the extrinsic memory forms its conflict flag from a tree of lane
pairs (proved equivalent by eqy), and with it the crossbar closes at the
widths of its instances. Twenty-three of the 32 layouts have closed under
the present constraints, 21 of them checked before the check's latest
additions, the channel store misses, and eight have not been run (known
issues).

| figure | target | result | make target |
| --- | --- | --- | --- |
| cycles a codeword, M = 16, rate 1/2, 8 iterations, four apertures | 12,000 or fewer | 8,849 (one seed) | `test-top-ap-throughput` |
| lock regained with four apertures | within 2 codewords | at worst 1.010 frame periods from the first whole marker, 2.001 from the first clean beat, over five start offsets | `test-top-ap-lock-time` |
| lock after an `AP_CTRL` restart, a soft reset and the alignment procedure | within 2 codewords | 1.009, 1.009 and 1.010 frame periods from the first whole marker | `test-top-ap-restart` |
| fixed against floating point at FER 1e-2, M = 16, four apertures of relative signal 1.0, 0.8, 0.6 and 0.4 at 4e-4 photons a slot each | within 0.2 dB | +0.011 dB (range -0.004 to +0.027), and +0.014 dB (-0.002 to +0.029) with a dead time of 16 slots, at least 100 errors a point (Performance analysis, Apertures) | `make -j4 fer-ap FER_AP_POINTS="..."` as that section gives |
| the same at M = 64 | within 0.2 dB | no figure (known issues) | `make fer-ap` |
| combining gain of four apertures over aperture 0 alone, M = 16 | reported | +4.35 dB in the floating-point decoder, +4.34 dB for the fixed-point decoder with four apertures | as above |
| whole-block synthesis at 1,876 ps, slow corner | synthesized and timed at full size | 652,947 cells with 160 macros (36 `fakeram7_256x256`, 67 `fakeregfile_128x64`, 57 `fakeregfile_64x64`), 218,061 um2, worst setup +203.1 ps with 50 ps of setup uncertainty (from `i_rst_n` to `o_ap_tready[0]`), +204.1 ps register to register (inner forward recursion), +435.8 ps between units (77% of the period, outer SISO read step into the address generator of the extrinsic memory), 43 minutes at 4.7 GB beside a layout flow | `make synth` |
| gate level from reset on that netlist | every control output known | pass, 547 cycles after a 16-cycle reset (compile 64 s at 7.0 GB, run 105 s at 2.4 GB) | `make gate` |
| decode on that netlist | the netlist passes one top-level test | the four cases pass on the RTL and on the netlist in the same cycles, on aperture 0 alone (clean frames through the loopback at M = 16 and 32, noisy frames at M = 16 and 64): 1,615,870 Yosys cells (rewrite 225 s at 8.2 GB, build 648 s at 8.7 GB), 101,511 cycles in 376 s (Gate-level checks, Results) | `make gate-decode` |
| layout at 1,876 ps with clock uncertainty | closed at WC and BC | closed: combiner, job manager, register block, iteration controller, DMA, compressor, ingest, extrinsic-memory bank, both crossbar widths and address generator, encoder, inner recursion, LLR front, channel fetch, control, lane group 3, super-gamma group and join, extrinsic lane group 0 and join, outer SISO at four engines and outer recursion (twenty-three, 21 of them by the earlier check, worst setup +50.2 ps at WC at the data crossbar, worst hold +0.7 ps at BC at the ingest). The channel store misses the skew check after six attempts, and lane groups 0 to 2, extrinsic lane groups 1 to 3, the window store and the boundary store have not been run (known issues, Layout, Results) | `make pnr UNIT=<module> FLIST=<list>` with the variables of `PNR_LAYOUTS`, or `make pnr-layout-<name>` (Layout, Results) |
| late slip of 2 to 30 beats while two codewords decode, at both rates, and with the decoder held by a full ring | the provisional codeword stored, decoded in order with its frame's bytes | pass, 8 runs | `test-top-relock-busy-*`, `test-top-relock-ring-full-*` |
| two and four late slips behind a ring that software does not read | as the interface specification (Ring, Slot input) gives | pass, the record limit of four waiting codewords reached with a channel buffer free | `test-top-relock-two-slips`, `test-top-record-limit`, `test-top-record-limit-lost` |
| halt cycles of the AXI4 write master, late responses, marker hits on a last beat, VERIFY entered from FLYWHEEL, two slips one frame apart | as the specifications state | pass | `test-top-soft-halt-cycle`, `-bresp-halt-cycle`, `-timeout-halt-cycle`, `-late-okay`, `-hit-last-beat`, `-flywheel-verify`, `-second-slip-late`, `-second-slip-back` |
| a second slip while sync verifies, entered from FLYWHEEL and from SEARCH, at every M, early by 1 to 40 beats | lock within 2 codewords, the codeword after the moved marker decoded | pass, lock 1.010 (M = 16), 1.011 (32), 1.013 (64) and 1.015 (128) frame periods from the first beat of the moved marker, 14 runs | `test-top-verify-slip-*`, `test-top-acquire-slip-*` |
| a miss in VERIFY while two codewords decode, the next marker 1 to 8 beats later, and false hits while sync verifies | the next provisional codeword stored and decoded, the old position locked on time | pass, 9 runs at both rates, 6 cases of copies of the marker in the front end and 11 top-level runs of false hits at four orders | `test-top-verify-miss-*`, `test-top-falsehit-*`, `test-frontend-verify-move`, `test-top-revert-busy` |
| an early slip in LOCK of a marker length, one beat more and up to half a frame, at every M and `LOSS_COUNT` 1 to 4 | lock within 2 codewords | pass in 13 runs, lock 1.010 (M = 16), 1.011 (32), 1.013 (64) and 1.015 (128) frame periods from the first beat of the slipped marker in the 12 with clean input after the slip, and copies of the marker in a locked codeword cost nothing in 2 | `test-top-early-*`, `test-frontend-early-slip` |
| a discarded provisional codeword beside three waiting codewords, at a move and a miss in VERIFY at both rates and at a revert | the next codeword stored and decoded, and a codeword dropped only while four wait | pass, 9 runs | `test-top-discard-*`, `test-frontend-discard-room` |
| mutants on the lines changed for aperture combining and since | each survivor tested or proved | rows 36 to 46 and 48 drawn by `scripts/mutants.py draw --seed 1101 --since 8d9375d` and `--seed 4801 --since 8fa89be`, row 49 by `--seed 4901 --since 8fa89be`, rows 50 to 53 by `--seed 3901 --since 207eccc`, rows 30 and 47 left the table with their lines, and of all 44 rows: 41 killed, 2 proved equivalent, 1 waived | `make mutants` |
| coverage | 90% of lines and branches, every cover point | 98.2% of lines (2,002 of 2,038), 95.9% of branch arms (1,559 of 1,625), all 76 cover points | `make coverage` |
| CI | about 30 minutes | passed in 2,071 s from a fresh clone with an empty HOME, over the target: lint 51 s, elab 152 s, formal 10 of 10 tasks PASS, test 1,284 s (291 passed, 0 failed, no known issue failing), coverage 6 s, mutants 786 s (41 killed, 2 proved equivalent, 1 waived) | `.ci/run` |

## Features

Every unit below is built to its final microarchitecture, is wired into the
top level `apz_scppm`, and passes its own tests and the top-level tests
(`make test`).

| unit | module | tested by |
| --- | --- | --- |
| Ingest and sync: marker correlator over every enabled aperture, SEARCH/VERIFY/LOCK/FLYWHEEL, provisional codeword, slips, drops, loopback hold, restarts on an input switch, an order change or a combiner restart, the beat number of the last marker, the absent apertures of a codeword | `apz_ingest` | `test-frontend-acq`, `-sync`, `-slip`, `-drop`, `-input`, `-order`, `-order-gap`, `-thr`, `-provisional`, `-restart`, `-early-slip`, `test-top-early-*` |
| Partial statistics: pair metric summed over the apertures with each one's scale, NZ_MAX largest, one erasure span for each aperture, overflow | `apz_pstat` | `test-frontend-pstat`, `test-frontend-aperture` |
| Channel store: three buffers of four-span symbols with SECDED, ownership, seven record slots, at most four for waiting codewords in acceptance order and the rest for discarded ones still draining, the buffer of a sync-lost or discarded codeword free at once | `apz_chstore` | `test-frontend-drop`, `test-frontend-ecc`, `test-frontend-slip`, `test-frontend-discard-room`, `test-top-relock-*`, `test-top-discard-*` |
| Inner SISO: 64 slot lanes, channel metric from the pair metric and the erasure metrics of the spans, super gammas, windowed one-cycle recursion, M = 16 to 128 | `apz_inner_siso` | `test-inner`, `test-inner-cancel`, bit-exact against the C model |
| Outer SISO: 4, 8 or 16 window engines, depuncturing, decisions | `apz_outer_siso` | `test-outer`, bit-exact against the C model |
| Extrinsic memory: two slots of banked SECDED memory, QPP address generators, crossbars, write buffers that keep a read and a write out of one register-file word | `apz_ileave` | `test-ileave`, `test-ilv-check` |
| Iteration controller: two codewords in flight, CRC, stop rules, cancel, records in order | `apz_iterctl` | `test-iterctl`, `test-iterctl-edges`, `test-core`, `make formal` |
| Encoder: CRC, (5,7) code, puncturing, QPP interleave, accumulator, anti-Gray mapping, marker | `apz_encoder` | `test-encoder`, against the C encoder |
| Output DMA: ring of 2 KiB entries, status records, soft-reset drain, lost-to-reset records | `apz_dma` | `test-dma`, `test-dma-soft-status`, `test-dma-soft-resp`, `-soft-resp-9`, `make formal` |
| Job manager: two-entry job queue, descriptors, abort, flush, soft-reset sequence | `apz_jobmgr` | `test-regs`, `test-regs-queue`, `test-top-flush-provisional` |
| Registers: APB4, interrupts, saturating counters, error injection, aperture control, delays, status, marker beat and counters | `apz_regs` | `test-regs`, `test-regs-n1` |
| Top level: decode at every PPM order and rate from aperture 0 and through the loopback, decode from four apertures with delays, skew, gaps, absent and late beats, dead time and per-aperture job settings, job changes in flight, the corner cases at every order and rate, slips, AXI stalls and errors, resets, interrupts | `apz_scppm` | `test-top-*` (the test plan) |
| C register header | `sw/apz_regs.h` | `test-regs` |
| Aperture combiner: pairing of up to four apertures by beat number less the delay, skew buffers, absent and late beats, restart | `apz_combine` | `test-combine`, `-reset`, `-reset-events`, `make formal`, `test-top-ap-*` |

The decoder core (both SISOs, the extrinsic memory and the iteration
controller) is also checked as a whole against the C model, extrinsic by
extrinsic in every half-iteration, at every M and both rates (`test-core`).
At the top level a monitor on the extrinsic memory's write ports compares
every extrinsic written in every pass with the model, in every test that
decodes (Top-level test plan, Extrinsic comparison).

## Documents

| title | file | content |
| --- | --- | --- |
| Code and decoder specification | `doc/spec.rst` | the code and the decoder, bit-exact |
| Interface specification | `doc/interface.rst` | ports, registers, ring and status record, resets |
| Design description | `doc/design.rst` | units, their contracts and memories |
| Performance analysis | `doc/analysis.rst` | marker thresholds, overflow against background, fixed against floating point |
| Top-level test plan | `doc/testplan.rst` | the tests and the results of the last run |
| Formal proofs | `doc/formal.rst` | the proofs, their depths and assumptions |
| Gate-level checks | `doc/gatelevel.rst` | the checks of the synthesized netlist |
| Layout | `doc/layout.rst` | place and route of the units, constraints and the report check |
| Design review | `doc/design_review.rst` | review findings and the tests that cover them |

## Measured results

| figure | target | result | make target |
| --- | --- | --- | --- |
| Cycles per codeword, M = 16, rate 1/2, 8 iterations, continuous input | 12,000 or fewer | 8,833 at the top level, 8,136 in the decoder core | `test-top-throughput`, `measure-core-throughput` |
| Lock regained from clean input | within 2 codewords | at worst 1.010 (M = 16), 1.011 (32), 1.013 (64) and 1.015 (128) frame periods from the first whole marker of clean input, which is how the Performance analysis (Lock time) counts the target, and 2.002, 2.001, 2.001 and 2.000 from the first clean beat at the start offsets of the top-level tests. From the first clean beat, which may fall inside a marker, at worst 2.008 frame periods at M = 16 over every start offset and 2.015 at M = 128 over sampled ones (known issues). The first clean codeword is decoded. After two slips one frame apart at M = 16, 1.010 with the second slip late or back to the old position, and after a second slip while sync verifies at most 1.015 at every M. | `test-top-lock-time`, `test-top-lock-time-m32`, `-m64`, `-m128`, `test-frontend-acq`, `test-frontend-acq-every` (M = 16), `test-top-second-slip-late`, `-back`, `test-top-verify-slip-*`, `test-top-acquire-slip-*` |
| Lock regained after a slip of 1 or 3 beats either way in LOCK, no erasure, M = 16 and 128 | within 2 codewords | lock at most 1.015 frame periods from the first whole marker after the slip (1.948 at M = 16 and 1.943 at M = 128 from the slip), and the first complete codeword of clean input after it decoded | `test-top-slip-m16`, `test-top-slip-m128-early`, `-late`, `test-frontend-slip` |
| Lock regained after erasure bursts over LOSS_COUNT markers, M = 32, 64 and 128 | within 2 codewords | 1.011 (M = 32), 1.013 (64) and 1.015 (128) frame periods from the first whole marker after the last burst, 1.994, 1.997 and 1.998 from its end | `test-top-sync-loss-m32`, `-m64`, `test-top-sync-loss` |
| Fixed against floating point at FER 1e-2, M = 16 | within 0.2 dB | +0.015 dB (range -0.001 to +0.032); errors fixed/float 145/100 in 27,750 frames at -0.30 dB, 155/119 in 3,750 at -0.40 dB | `make -j3 fer FER_POINTS="16:-0.30:111 16:-0.40:15"` |
| Fixed against floating point at FER 1e-2, M = 64 | within 0.2 dB | +0.017 dB (range -0.002 to +0.036); errors fixed/float 155/104 in 37,500 frames at 0.00 dB, 135/112 in 2,250 at -0.15 dB | `make -j3 fer FER_POINTS="64:0.00:150 64:-0.15:9"` |
| Background up to which overflow stays below 1e-3 a codeword, NZ_MAX = 4, Ks = 2 | | 3.9e-3 (M = 16), 1.9e-3 (32), 9.5e-4 (64), 4.8e-4 (128) photons a slot | `make analysis` |
| The same with two, three and four apertures combined, background for each aperture, Ks = 2 in aperture 0 and 0.8, 0.6 and 0.4 of it in the others | | two: 1.9e-3, 9.2e-4, 4.6e-4, 2.3e-4; three: 1.3e-3, 6.1e-4, 3.1e-4, 1.6e-4; four: 9.4e-4, 4.6e-4, 2.3e-4, 1.2e-4 photons a slot (M = 16, 32, 64, 128), and the marker thresholds for each number of apertures (Performance analysis, Marker correlation) | `make analysis` |
| Encoder frame period | continuous stream | exactly 3,812 / 6,112 / 10,208 / 17,536 beats | `test-encoder` |
| Inner pass at M = 16 / outer pass at rate 1/2 with 8 engines | | 1,014 / 989 cycles | `test-inner`, `test-outer` |
| State-metric recursion in one cycle at 1,876 ps | no negative slack | inner `apz_inner_rec` +638.2 ps synthesized alone and +119.7 ps after layout, outer `apz_outer_recursion` +595.6 ps and +242.8 ps | `make synth UNIT=apz_inner_rec FLIST=rtl/apz_inner_siso.f SDC=syn/internal.sdc`, `make synth UNIT=apz_outer_recursion FLIST=rtl/apz_outer_siso.f` and `make pnr` with each |
| Extrinsics per half-iteration and decisions against the C model | bit for bit on every test codeword | no mismatch at every M and rate, in the extrinsics of every half-iteration of both SISOs alone, of the decoder core and of every top-level test that decodes (every written extrinsic, leaving out only codewords from a deliberate double-bit error on), and in the decisions and status records at the top level | `test-inner`, `test-outer`, `test-core`, `test-top-*` |
| Encoder against the C encoder | bit for bit | no mismatch at every M and rate, with back-pressure and wrong-length frames | `test-encoder`, `test-top-encoder`, `test-top-encoder-modes` |
| Interleaver | a bijection without bank conflicts | exhaustive at every M and rate, and the conflict assertions of the extrinsic memory never fire | `test-ilv-check`, `test-ileave`, `test-core` |
| Alpha and beta metrics | never wrap | the range assertions of both recursions never fire in any simulation build | `make test` |
| Corner cases: a codeword that passes its CRC at iteration 1, a double-bit error in the extrinsic memory mid-iteration, a symbol over NZ_MAX, a marker hit by an erasure burst, a stalled AXI write channel while the next codeword arrives, and an all-erased codeword | each reported as the interface specification and the C model give, no codeword released as good without its CRC, no hang | all pass at every order and rate (Top-level test plan, Corner cases by order and rate), also combined with a held write channel and an order change, and every cover point of these cases is hit | `test-top-faults-*`, `test-top-fault-mix`, `-16-128`, `test-top-fault-change`, `-64-32`, `test-top-erased-limit-128`, `test-top-errors`, `test-top-errors-128`, `-128-sync`, `-128-stall`, `test-top-ecc`, `-ecc-32`, `-ecc-64`, `-ecc-128`, `test-top-overflow`, `test-top-sync-burst`, `test-top-sync-loss`, `test-top-axi-stall`, `test-top-erasure`, `make coverage` |
| M or rate change between jobs with codewords in flight | no codeword in flight corrupted | every record as the model under its own job, on the slot input and through the loopback, on the 25 seeds of the random mix in CI and on the 40 seeds from 100 to 139 of `make mix-seeds` (Top-level test plan, Random mix on further seeds) | `test-top-jobs`, `-jobs-64`, `-jobs-abort`, `-jobs-flush`, `-jobs-gap`, `test-top-drop-order`, `test-top-mix-*`, `make mix-seeds` |
| Each reset alone, in mid-traffic, and an access in the first cycle after it | as the interface specification gives | pass for the hard reset and the soft reset | `test-top-reset`, `test-top-resets`, `test-top-soft-reset` |
| Build ranges | NZ_MAX 2 to 8, LLR_W 5 to 8, 4, 8 and 16 engines | every value passes | `make test`, `make sweep` |
| One status record for every accepted codeword, in acceptance order | always | order and numbering proved by k-induction at small size and asserted in every simulation; a record within 10,827 cycles of acceptance proved at small size for every iteration limit up to 16, without soft resets and under stated bounds on the neighbours of the record path (Formal proofs, Record response), and asserted in every top-level test with the bound computed by the same rules | `make formal`, `test-top-*` |
| Line and branch coverage of the RTL | 90% each | 98.1% of lines (1,830 of 1,865) and 95.8% of branch arms (1,445 of 1,508), 10 exclusions; all 43 cover points of the test plan hit | `make coverage` |
| Formal proofs | proved at small sizes, a bounded proof with its depth | all ten proof tasks pass by k-induction at depths 3 to 12, none left as a bounded check (Formal proofs, Results) | `make formal` |
| Mutants | 30 one-line faults, each survivor tested or proved, at most two waived | 27 killed, 1 proved equivalent by eqy, 2 waived | `make mutants` |
| Whole-block synthesis at 1,876 ps, slow corner | synthesized and timed at full size | +202.5 ps worst setup after the design repair, -298.3 ps before it (see below) | `make synth` |
| Layout of the units at 1,876 ps, WC and BC | every net routed, no router DRC, no negative setup or hold slack | met by every unit, whole (job manager, register block, partial statistics, ingest, channel store, iteration controller, DMA, encoder, outer SISO at four engines) or by its sub-modules (thirteen of the inner SISO, the outer SISO and the extrinsic memory), worst setup +0.4 ps and worst hold +1.0 ps (Layout, Results). All 22 were laid out under the constraints of release 1.0, which carry no clock uncertainty | `make pnr` |
| Gate level | the netlist passes one top-level test and leaves reset from X with every control output known | both pass on the whole-block netlist of the release 1.0 RTL, the decode in four cases: clean frames through the loopback at M = 16, rate 1/2 and M = 32, rate 2/3, and noisy frames on the slot input at M = 16, rate 1/2 (up to 8 iterations, a failure at the limit, an overflow) and at M = 64, rate 2/3 | `make gate-decode`, `make gate` |
| CI time | about 30 minutes | 2,173 s (36 minutes) from a fresh clone with an empty HOME, beside one layout flow, over the target | `.ci/run` |

Synthesis of the release 1.0 RTL of the whole block (`make synth`), flat, with every RAM wrapper
mapped to the ASAP7 macros and timed at the slow corner (RVT, SS, 0.63 V,
100 C) at 1,876 ps with the port delays of `syn/constraints.sdc`, before
placement:

| figure | result |
| --- | --- |
| cells | 451,717, of them 207 macros (96 fakeram7_256x34, 67 fakeregfile_128x64, 44 fakeregfile_64x64) |
| area, cells and macros | 124,106 um2 |
| worst setup slack | +202.5 ps, total negative slack 0 |
| ten worst endpoints | +202.5 to +254.1 ps, nine in the inner SISO's forward recursion (`fwd_j` to `g_alpha[0].u_rec.o_metric`) and one from `i_rst_n` to a read enable of an outer SISO window-store macro |
| worst path between two units | +488.0 ps, 74% of the period (outer SISO read step into the extrinsic memory's address generator). No path between units takes more than 80% of the period, so none needed a register stage. |
| run time and memory | 80 minutes of synthesis at 3.7 GB and 21 minutes of timing at 2.5 GB peak resident size, beside layout flows and testbench builds |

The slacks are taken after the design repair that the flow also runs after
placement, which sizes and buffers the nets that synthesis leaves on one
small driver. Before it, the worst path is -298.3 ps, on the unbuffered
fan-out of the channel store's state register to its macro address pins.

Each unit synthesized alone and the layout of the units are in the Layout
document (Synthesis of the units, Results).

On the release 1.0 netlist, `make gate` runs the synthesized netlist of the whole block in Icarus from
unknown state: after a 16-cycle reset every control output is known in all
547 cycles checked, and the register reset values and access rules match the
interface specification. `make gate-decode` rewrites the netlist into Yosys
gates (1,150,640 of them) for Verilator and runs four decode cases on the RTL
and on the netlist, with the expected results from the C model: clean frames
through the loopback at M = 16, rate 1/2 and at M = 32, rate 2/3, and frames
from the model's Poisson channel on the slot input at M = 16, rate 1/2 (frames
that pass after 4 and 5 iterations, one that fails at the limit of 8 and one
with an overflowed symbol) and at M = 64, rate 2/3 with erasures (3 iterations
each). Frames, status records, AXI fields, counters and interrupts are as the
specification and the model give, in the same cycles on both, and the netlist
ran the four cases (101,377 cycles) in 395 s (Gate-level checks, Results).

A plain `make pnr` lays out the block unit by unit, one layout after
another from the list in `dv/mk/syn.mk`, and fails at the end when any of
them missed or left no result (Layout, Flow and constraints). Each layout
takes one module through the OpenROAD flow from `syn/config.mk` and
`syn/constraints.sdc` (separate minimum and maximum delays on every port, the
minimum delays taken from the unit's own propagated clock, clock uncertainty
and output loads), and `syn/pnr_check.tcl` fails it on an unrouted net, a
router violation, a negative slack at WC or BC, a register whose clock
latency is more than 40 ps from the reference register of the port delays, a
clock other than 1,876 ps, a port without both delays, a timing exception
other than those of the hold clock, a layout older than its inputs, or a
missing or unparsed report line. Units under 40,000 cells go through whole.
The outer SISO goes through whole at four engines and its recursion alone,
and the inner SISO and the extrinsic memory by their sub-modules, each at the
parameters of its instances (Layout, Units past 40,000 cells). The logic that
those two hold outside their sub-modules is synthesized and timed with the
whole block but not laid out (known issues). The channel store's macros are
placed in quads around shared channels. The 24 layouts with figures took
about 15 hours together on an 8-core machine with 24 GB, and the channel
store needs 17 GB. `make pnr UNIT=<module>
FLIST=<list>` runs one module, and `make pnr-layout-<name>` one layout of the
list.

## Using it

The tools are Verilator 5 with `verilator_coverage`, slang, Verible, Yosys
with read_slang, SymbiYosys with Bitwuzla and Yices, eqy, gcc and g++, GNU make, flock,
ccache and Python 3. `make synth` and `make pnr` also need the OpenROAD flow
with its ASAP7 platform (`FLOW_HOME`). `make gate` and `make gate-decode` run
on the netlist that `make synth` leaves in `build/syn/apz_scppm` and take the
cell models from `FLOW_HOME`. Both also need GNU time, and `make gate` needs
Icarus Verilog. The test command, which CI runs, is

    make lint test elab formal mutants coverage

A plain `make` runs `lint`, `test` and `elab`. One test runs by its name, such
as `make test-encoder` or `make test-top-smoke`, and prints its log. The unit
tests are named in the features table above and the top-level tests in the
Top-level test plan (Tests). The top-level tests run one testbench binary,
`build/top/Vtb_top`, which the first of them builds (about 380 s with other
builds beside it). `make test-top-smoke` then runs in about 4 s. Only
`test-top-params-low`, `test-top-params-high`, `test-top-overflow-nz2` and
`test-top-overflow-nz8` run two other builds of the top, at the ends of the
parameter ranges.

`make lint` runs Verilator -Wall and slang on every unit and on the top level
and compares every file of the `rtl/` lists with the output of
`verible-verilog-format` under the options of `VERIBLE_FLAGS` in the Makefile
(`make format` rewrites them). The files of `dv/` (testbenches, proof wrappers
and the coverage module) are not checked.
`make test` runs every unit, core and top-level test and the C checks, `make
elab` has Yosys look for latches, loops, undriven or multiply driven nets and
any divider or remainder cell left in the whole design after constant folding,
`make formal` runs the SymbiYosys proofs of the Formal proofs document, and `make
mutants` runs the faults of `dv/mutants/mutants.tsv` against their tests.
These are deliberate test bugs, each applied to a copy of the tree, never to
the product. A survivor must be proved equivalent by eqy
(`dv/mutants/equivalent.tsv`) or by a SymbiYosys miter of the unit and its
mutant from a shared reset (`dv/mutants/miter.tsv`, which also names a
control fault the miter must catch first), or, at most twice, waived with its
reason (`dv/mutants/waivers.tsv`). `MUTANT_IDS` runs single rows, and
`scripts/mutants.py draw --seed N --since REV` repeats a draw over the lines
changed since a commit. Every simulation build carries Verilator's line
and user coverage (`COVERAGE=0` turns it off), each run writes its own data
file, and `make coverage` merges them over the files of `rtl/`, applies the
exclusions of `dv/cov/exclusions.txt` (each with its reason) and fails below
90% of lines or of branches, when a test left no data, or when a cover point
of the test plan (`dv/cov/apz_cov_scppm.sv`) was not hit or is missing from
the data. The report lists every cover point with its count (Top-level test
plan, Coverage). `make analysis`, `make fer`, `make sweep`, `make mix-seeds`,
`make measure-core-throughput`, `make test-frontend-acq-every`, `make
formal-cover`, `make synth`, `make gate`, `make gate-decode`, `make
gate-decode-unit` and `make pnr` run outside CI. `make mix-seeds` runs the
random mix, with two or three soft resets a run, on seeds 100 to 139 through
the loopback and on the slot input. Its last run (`make JOBS=3 mix-seeds`,
1,263 s), on the RTL before the DMA cleanup that eqy proved equivalent
(Layout, Results), passed all 40 seeds on each path, in 35 to 76 s
a run on the slot input and 32 to 66 s through the loopback, beside other
builds. Every run decoded each order and rate and each job of its sequence at
least once. A third soft reset came in 18 runs on the slot input and 21
through the loopback, each among the jobs that the second reset left
undecoded, after the second had come among those of the first (Top-level
test plan, Random mix on further seeds).

A plain `make` runs `JOBS` jobs at once (one a core unless set), and the
Verilator builds and the mutant copies share these job slots. Each testbench is
built once for each parameter set, as a prerequisite of the tests that run it,
and every test that `make test` runs leaves its log in `build/logs`. The
generated C++ is compiled one file a unit at -O1 (`VSIM_OPT`), at which
`test-core` takes 18.6 s of processor time, the same as at -O2, against 79.8 s
at -O0 (`make test-core VSIM_OPT=-O2` and `-O0`, each with its own `BUILD`
folder). The top-level builds are
compiled at -O1 too, except the four files that hold the dispatch blocks of
their testbench. With every test task inlined, each block is a coroutine of
about 200,000 lines, which gcc compiles in reasonable time only at -O0 (about
2.3 GB each). When ccache
is installed it keeps the objects in `build/ccache` for the mutant copies,
which differ from the tree in one line. `.ci/run` installs GNU make, gcc, g++,
Python 3, coreutils, util-linux and ccache from the distribution when one of
them is missing, stops when Verilator, slang, Yosys, eqy, SymbiYosys, Bitwuzla,
Yices or Verible is not installed, and runs the test command with one job a core, or
fewer where there is less than 1 GB of memory a job, and as many top-level
testbench builds at once (`TOP_BUILDS`) as leave 7 GB each beside the jobs
(two on an 8-core, 23 GB machine). `make formal` runs each proof task as a
job of its own, the longest first. The figures of a `.ci/run` are in the
section on aperture combining above.

Build parameters are set with `+define+APZ_NZ_MAX=`, `APZ_LLR_W`, `APZ_SM_W`,
`APZ_N_OUTER` and `APZ_WIN_LEN` (defaults 4, 7, 8, 8 and 32). One build ships,
with the defaults. The tests also build NZ_MAX 2 and 8, LLR_W 5 and 8, SM_W 5
and 10 and 4 and 16 outer engines, and the decoder core runs at LLR_W 5 and 8
and at 4 and 16 outer engines. The whole top is built twice more at the ends of
the ranges (NZ_MAX 2, LLR_W 5 and 4 engines, and NZ_MAX 8, LLR_W 8 and 16
engines) for one decode each (`test-top-params-low`, `test-top-params-high`).
`make sweep` builds the values between the range ends (the decoder core at
LLR_W 6, the inner SISO at NZ_MAX 3, 5, 6 and 7, and the front end at every
NZ_MAX from 2 to 8). All six of its tests passed on the RTL before the kept
hit in LOCK and the record slots for discarded codewords (`make sweep`, 814 s
with two jobs and other builds beside it), and were not run since.

Jobs of different M can be queued back to back with no register write
between them. Every PPM order has its own acquisition and lock thresholds
(`SYNC_ACQ`, `SYNC_LOCK`, reset to the values of the code and decoder
specification), and the ingest checks each marker with those of the order it
searches or tracks (interface specification, Slot input). `SYNC_CFG` keeps
only `LOSS_COUNT`.

## Known issues

- A review of the newer tests found them weaker than their aim in places.
  `test-top-flush-provisional` feeds each group after the records of the
  earlier ones are written, so that the codeword behind the provisional one
  finds a free channel buffer, and no test places a flush a few cycles before
  a provisional commit with all three buffers held. In the random mix the draw
  of a third soft reset is tied to its placement by the linear generator, so
  with an even number of rerun frames it comes after an odd number, and only
  two seeds require the case to be reached. The interleaver checker does not
  count the evaluations of its write-position rule, and its outer side has no
  such rule. The `+invert` run of the meeting tests has no target.
- The channel store misses its layout under the present constraints in six
  attempts (`make pnr-layout-chstore`), on the skew check alone in the
  last. Its registers lie around and between the macro quads over the whole
  die, and the register clock tree spreads further than the 40 ps that the
  check allows around the reference register. The best attempt, the sixth,
  with the tree and hold settings of `syn/config.mk`, routed every net with
  no overflow and no router violation and met setup (+100.5 ps at WC) and
  hold (+56.8 ps at WC, +4.6 ps at BC) at both corners, but a read hold
  register of the macro tiles took its clock +90.3 ps after the reference
  register at WC and +63.4 ps at BC. Its check also found 284 drivers of
  loaded nets without parasitics in the extracted SPEF, which were not
  examined. Before it, hold had missed at BC at 506 write-data pins of the
  macros (worst -25.3 ps). Clock-tree synthesis alone with twelve sets of
  tree options on the same placement gave none within the 40 ps on the
  placement estimate. The figures of every attempt and of the tree options
  are in Layout, Results.
- A plain `make pnr` has not been run to its end on the present tree. Of its
  32 layouts, 24 have figures on the present RTL and settings (Layout,
  Results): 23 closed and the channel store missed (above). The lane groups
  0 to 2 of the lane datapath, the extrinsic lane groups 1 to 3, the window
  store and the boundary store, which the list names for the first time,
  have not been laid out, so whether they pass is not known. The 21 layouts
  made before the crossbar's were checked before the check also read the
  clocks, port delays and timing exceptions of the final constraints, the
  parasitic annotation and the age of the layout, and were not run again.
- The inner SISO and the extrinsic memory are laid out by their sub-modules,
  and the logic that each holds outside them is not laid out alone: about
  3,400 generic gates of pipeline and delay registers in the inner SISO, and
  about 19,600 in the extrinsic memory (its own registers and address split,
  the lane position decoders and the SECDED coders). It is synthesized and
  timed with the whole block (`make synth`). Laying it out would take the
  flow's hierarchical mode, with the sub-modules as abstracts, which the
  project does not use. The outer SISO is laid out at four engines, where its
  window store is smaller than in the shipped build of eight.
- Weaknesses of the latest timing changes. The channel fetch has no cycle to
  spare on the channel store's read latency of three cycles, which only a
  build-time check and an assertion guard. The layout of lane group 3 does
  not time the load that all four lane groups put on the shared inputs of the
  lane datapath, which only the synthesis of the inner SISO and of the whole
  block times. The inner SISO's other decodes of the mode still sit on the
  buffer tree of the mode register, and meet timing today. The registered
  ready offer of the channel store was checked against the earlier decode by
  the record proof and a lockstep simulation, not by an equivalence proof.
- CI took 2,071 s from a fresh clone, past its aim of about 30 minutes. The
  test target took 1,284 s of it for 291 tests, of which 58 are the top-level
  runs `test-top-verify-slip-*`, `-acquire-slip-*`, `-verify-miss-*`,
  `-falsehit-*`, `-early-*` and `-discard-*`, and the mutants 786 s.
- No test places the first beat of a codeword in the second cycle after a
  register write that ends a job while the other buffers are held, which the
  interface specification (Slot input) gives as the first that finds the
  discarded provisional codeword's buffer free.
- The halt cycles of the AXI4 write master and the sync outcomes that the
  specifications state are checked at the ports, and pass:
  `test-top-soft-halt-cycle` (the drain from `A + 3`, with the beats first
  offered in `A + 1` and `A + 2` keeping their strobes), `-bresp-halt-cycle`
  (an error response, from `b + 3`), `-timeout-halt-cycle` (a response
  timeout, from `t + 1` with the beat of `t` kept, raised once, error responses
  for the timed-out burst counted with no soft reset and during one and
  discarded after one, and the first beats of a soft reset under the halt),
  `-late-okay`, `-hit-last-beat` and `-flywheel-verify` (VERIFY entered from
  FLYWHEEL checks only the new position and counts exactly one loss whether it
  then hits or misses). The halt tests place the write, the response and the
  timeout from lags that they measure at the ports in their first round, and
  fail when no beat is then first offered on each side of the halt cycle. Not
  checked at the cycle are the timeout of a burst that becomes the oldest
  after its limit has run out, and a soft reset whose first beats fall under
  a halt by an error response (only the halt by a timeout is run).
- Mutant row 44 (a correlator hit held low) once ran `test-frontend-aperture`
  into the 30-minute wall-clock limit, because the test waited for a job
  take with no bound in cycles. Every wait of that test on the front end is
  now bounded in cycles, and under the fault it fails in 22 s. The mutant
  script counts failed checks of a row's tests as a kill ahead of a time-out,
  but decides only when every test of the row has ended. Other front-end
  tests still wait for stream positions with no bound in cycles in places,
  under the testbench watchdog of 60,000,000 cycles.
- The fixed-point comparison with four apertures has no figure at M = 64
  after two attempts. One level has 100 errors (FER 0.020 fixed and 0.018
  float at -4.65 dB, 6,500 frames), and the pilot that crossed FER 1e-2 at
  M = 64 with dead time (gap 0.000 dB, gain 4.5 dB) had fewer than 30 errors
  a point. A curve at M = 64 takes about 6 processor hours. At M = 16 the
  fixed-point crossing of aperture 0 alone is not resolved and its
  floating-point points have fewer than 100 errors, so the combining gain is
  given against the floating-point decoder alone (Performance analysis,
  Apertures).
- The random mix does not draw aperture settings. A version that draws them
  (enable sets, delays, signals, dead time, bursts, stops, `AP_CTRL` writes
  between jobs) was written and run on 10 of its 50 CI runs, 4 of which
  passed. Its failures are undiagnosed and may lie in that testbench: an
  `AP_CTRL` write planned ahead of a job never made after a soft reset, a
  drawn dead time with no erased lane in the combined codeword, records at
  M = 128 for codewords the model's combined beats do not hold whole, and,
  in loopback with random `AP_CTRL` and `AP_DELAY` writes and noise on the
  apertures, `AP_ABSENT_CNT` differing from the model by 3 to 15.
- `make top-suite-n1` (the release 1.0 top-level suite with one aperture)
  has run 38 of its 158 tests on the RTL before the kept hit in LOCK and
  the record slots for discarded codewords, all passing, none since, and the N_APERTURE =
  2 decode runs only in CI (`test-top-ap-n2`, smoke and M = 16 at two
  apertures). The mutant of row 40 (the reset value of a combiner lane's
  `took_r`) is proved equivalent by a SymbiYosys miter at a buffer of 4
  beats only, because the proof at the real size of 64 did not finish.
- Weaknesses of the aperture tests: their expected combined beats come from
  the model's combiner, so a fault shared by that model and the RTL would not
  show, apart from the lanes that the skew, gain and dead-time tests also
  check against the streams as drawn. Five of the aperture cover points are
  hit by almost every aperture test, and none is split by aperture. Two of
  the new compressor mutants were killed by the design's own assertions, not
  by a testbench check. The throughput and lock time with four apertures
  were measured at one seed.
- Lock regain is measured from the first whole marker of clean input, as the
  Performance analysis (Lock time) defines the target, and takes at worst
  1.015 frame periods. Counted instead from the first clean beat, which can
  fall one beat into a marker, it takes up to two frame periods and one marker
  less a beat, just over two codewords, because sync enters VERIFY at the end
  of a whole marker and locks at the next one. The worst cases measured are
  2.008 frame periods at M = 16 over every start offset
  (`test-frontend-acq-every`) and 2.015 at M = 128 (`test-frontend-acq`), as
  the analysis gives.
- The gate-level decode runs in a two-state simulator on aperture 0 alone,
  so the combining of two or more apertures is simulated on the RTL only. It
  runs at M = 16, 32 and 64, and of the error paths only the iteration limit
  and the overflow. M = 128,
  double-bit errors, the watchdog, aborts, resets in traffic, loss of sync
  and AXI errors are simulated on the RTL only, and unknown values are
  checked from reset only.
- The limit of 8 outstanding write bursts is reached only with responses held
  across soft resets (`test-top-burst-limit`). In normal traffic the DMA keeps
  one record in progress, and at most 5 bursts were seen outstanding.
- The random mix makes at most three soft resets a run, each later one among
  the jobs that the reset before left undecoded. A third came in 22 of the 50
  runs of CI and in 39 of the 80 runs of `make mix-seeds`. The jobs that the
  last reset leaves undecoded run again with no further reset, so a fourth
  reset, among the reruns of a third, is not exercised.
- Tests that stop on the record they wait for (`test-top-smoke`) end before
  the design moves `OLDEST_SEQ`, so the record-response checker never sees
  that last record and reports its codeword apart.
- The formal proofs assume what the neighbouring units and software do
  (Formal proofs, Method). The iteration controller assumes the pass-control
  handshake as each SISO drives it and an answer to a cancel within 7
  cycles. The record proof replaces the front end by an in-order queue of at
  most four codewords, assumes at most 16 unreported codewords and takes
  the DMA's read of held decision buffers from simulation. The soft-reset
  bound is proved for a slave that answers within two cycles, and the ring
  proof assumes a constant `RING_ENTRIES` and a read index that software
  moves by the rules of the interface specification. The record response
  bound is proved only without soft resets and under assumed bounds on the
  SISO passes, the decision buffer unit, the front end, software and the
  slave. Its simulation check takes those bounds from the run, so it does
  not bound the decode time, and it counts a ring read from the write of
  the entry, so its bound grows in tests whose software leaves entries
  unread (`test-top-smoke` ends on its own record timeout before the check
  fires on a DMA that stops taking completions). The channel buffer proof
  assumes that the ingest never has more than three discarded codewords
  waiting for their events to pass the compressor. The design description
  (Channel store) argues it and an assertion checks it in every simulation,
  but no proof covers the ingest's side.
- A false hit at `ACQ_THR` that LOCK keeps, followed by a missed marker such
  as an erasure burst, enters VERIFY at the false position without the
  hysteresis of `LOSS_COUNT`, and the codeword behind the missed marker is
  not taken (Design review, R28). The test plan has no cover point for
  VERIFY entered at a kept hit.
