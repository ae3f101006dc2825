# Kamsack-LDPC

Kamsack-LDPC is a non-binary quasi-cyclic LDPC codec over GF(16), GF(32) and
GF(64) in SystemVerilog. It pairs a layered relaxed Min-max decoder with a
systematic encoder, takes descriptors from rings in host memory, moves data
over a 128-bit AXI4 master and has AXI4-Lite registers. Codes of up to 1,512
symbols are loaded at run time into four code slots. A build with a second
decode pipeline (`CFG.PIPES = 2`) decodes two codewords at once behind the
same front end, output writer and DMA. The GF(256) build (`CFG_GF256`,
LANES = 8, NM = 24, GF_PMAX = 8) decodes and encodes codes over every field
from GF(16) to GF(256).

```
 AXI4-Lite --> nbl_host --- registers, rings, job table, code slots, irq
                 |  ^ descriptors, completions
                 v  |
 AXI4 <------> nbl_dma --- read engine (8 bursts outstanding), write engine
                 |  ^ LLR and HARQ streams        ^ output, HARQ write-back,
                 v  |                             | codewords, completions
             nbl_ratemat --> staging RAM --+--> nbl_symllr --> channel vectors
                                           +--> nbl_enc --> codeword stream
 decode core (nbl_core), one or two (CFG.PIPES):
   channel vectors --> nbl_vnu x LANES --> APP init rows
   nbl_code --> nbl_ctrl --> nbl_app (LANES banks) <--> nbl_perm
                                <--> nbl_vnu x LANES <--> nbl_cnu x LANES
                check-state RAM, edge RAM, channel-decision RAM
```

## Status

This is release 1.1, and the `ID` register reads 0x4E424C11 in both builds. Release 1.1 adds the build with a second decode pipeline, and the default build keeps every figure of release 1.0. Every unit is built and wired into `nbl_top`, and each has its own testbench
that compares it with the Python reference model. The decode core is bit-exact
with the model on every test frame. The top-level testbench runs jobs from
descriptor through DMA, staging, decode, output and completion, with random
bus latency, backpressure, errors and reset, and runs in CI.

Each lane has one variable-node datapath that serves phase 1 and phase 2 of
its slot and also truncates the channel vectors of the APP init, so a lane
measures 6,441 um2 against the goal of 7,000. The code slots are one storage
in `nbl_host`, read one entry a cycle through a port for `nbl_code` and one
for `nbl_enc`, and the number of slots and entries per slot are fields of the
configuration struct. The DMA client buffers hold 26 beats in bursts of 2,
sized to the traffic of each client, and a combining decode reaches 8 reads
outstanding. A failed job issues no new address on AXI after the cycle that
follows its error response. The whole block synthesizes to 113,219 um2 of
standard cells and meets 400 MHz at the slow corner with at least 0.669 ns
of slack. The model implements HARQ combining, and the HARQ expectations of the
staging and top-level tests come from it. The fixed point as specified
reaches FER 1e-2 within 0.043 dB of floating-point Min-max with 5,000 frames
per point, within 0.260 dB with one punctured block column and within
0.056 dB with 40 shortened symbols, also with 5,000 frames per point. `make
pnr` lays out one unit at a time, and every unit passes it at the WC and BC
corners: `nbl_ctrl`, `nbl_out`, `nbl_enc`, `nbl_ratemat`, `nbl_symllr`,
`nbl_cnu`, `nbl_app` and `nbl_code` at full size, and `nbl_vnu`,
`nbl_perm`, `nbl_dma` and `nbl_host` at reduced builds below 40,000 cells
that the tests run. One of the layouts (`nbl_cnu`) was run on earlier RTL
(see Known issues). `make gatesim` simulates the netlist of the whole block, and its
reset check and its decode and encode pass on the RTL of release 1.0.

The build with two decode pipelines (`CFG.PIPES = 2`) is the feature of
release 1.1. Each core has its own code port, memories and
lanes, and the host, DMA, rate matcher, staging RAM, `nbl_symllr`, `nbl_enc`
and `nbl_out` are shared. A staged decode goes to an empty core, output
follows the order in which the cores finish, and completions stay in job
order. It decodes the default code in 15,252 cycles per codeword in steady
state against the target of 16,000, and its whole block meets 400 MHz at the
slow corner in synthesis. The one-pipeline build keeps every figure of
release 1.0. The `PIPES` register (0x070) tells firmware which build it
talks to. Its netlist leaves reset from X with every control output known
and runs the gate-level decode and encode as the RTL does, and `nbl_host`
and `nbl_out` pass their layouts at both builds.

The GF(256) build is the next feature of the later work and is not yet a
release. It is compiled with the define `NBL_GF_PMAX=8`, which sets the field
envelope of the shared package, and takes codes over GF(16) to GF(256) with
the primitive polynomials x^7+x+1 and x^8+x^4+x^3+x^2+1 at p = 7 and 8. It
keeps the slot, the lanes, the schedule and the job pipeline of the default
build and widens every unit of the decode core to 256-entry vectors, with
NM_eff = min(NM, q) entries for fields below NM. It decodes the GF(256)
reference code `g256_r56` in 31,383 cycles per codeword and the default code
in 30,752, both against the target of 32,000, bit-exact with the model on
every test frame. A new `BUILD` register (0x074) gives LANES, NM, GF_PMAX and
PIPES in one word, and a GF(256) code submitted to a GF(64) build is refused
with BAD_CODE, as is a table whose p lies outside 4 to GF_PMAX in any
build. Its whole-block synthesis on the present RTL meets 400 MHz at the
slow corner with +0.567 ns of worst slack, in `nbl_vnu`, 33 ps short of the
+0.6 ns that it must carry because its largest units are not laid out at
GF_PMAX 8 (see Known issues); the stages added to `nbl_vnu` for that margin
make P1 and P2 21 and 24 cycles. Its fixed point reaches FER 1e-2 within 0.060 dB
of floating point on `g256_r56` and within 0.053 dB on `g128_r56`, with
5,000 frames per point, so the fixed point at p = 7 and 8 is frozen, but it
is 0.338 dB away with one punctured block column. Its mutant rows and the
coverage of its runs are done. Its gate-level checks run on a reduced whole
block at LANES 2, whose reset from X and whose decode and encode on the
netlist of the present RTL pass. Every changed unit that a 24 GB machine
can route passes its layout at GF_PMAX 8, `nbl_app` at LANES 2 because its
full array did not finish routing. Release 1.2 is not named, and the
section "GF(256) build" below
gives what was measured.

The specification is in `doc/`: `design.rst` (the design), `algorithm.rst`
(the bit-exact decoding algorithm), `interface.rst` (ports, registers,
descriptors, rings, code loading, errors and reset), `model.rst` (the
reference model and the accuracy results), `verification.rst` (the test plan
and the formal proofs) and `design_review.rst` (faults found in the plan and
their tests).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `rtl/nbl.f` lists it in compile order |
| `include/nbl_regs.h` | the register header for software |
| `dv/model/` | the Python reference model (`nblmodel`) |
| `dv/tests/cases/` | test inputs and expected outputs written by the model |
| `dv/tb/`, `dv/bfm/` | unit and top-level testbenches, bus-functional models |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its scripts |
| `formal/` | SymbiYosys proofs |
| `doc/` | the specification (reStructuredText) |
| `syn/` | elaboration check, synthesis and layout set-up, RAM wrappers on ASAP7 macros (`syn/asap7`) |
| `dv/lint/` | the wrapper that lints the supported builds other than the default, and the flags of the Verible format check |
| `dv/cov/` | the coverage report |
| `dv/tb/gate/` | gate-level testbenches and RAM macro models |

## Building and testing

You need Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys
with Yices and Bitwuzla, Python 3.11 with the packages in
`dv/model/requirements.txt`, and optionally ccache, which shortens the
mutant builds. The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make test`, `make coverage` and `make mutants` in turn, with
`make formal`, `make lint` and `make elab` alongside them, and sizes its job
counts from `nproc`. Other targets:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit top and on the builds 4-16-5, 2-8-6 and 8-12-5 (LANES-NM-GF_PMAX), 8-16-6-2-48 (two slots of 48 entries), 8-16-6-4-96-2 and 4-12-5-4-96-2 (two decode pipelines) and 8-24-8 and 4-24-8 (GF(256)), and `verible-verilog-format --verify` with the flags of `dv/lint/verible.flags` on every SystemVerilog file of `rtl/`, `dv/`, `formal/` and `syn/` |
| `make test` | every unit test that CI runs, the 28 top-level tests of the default build, 18 of the 38 of the two-pipeline build (`make test_top2_ci`, on a build without line coverage), the short top-level tests of the GF(256) build (`make test_top256_ci`) and the tests of the model |
| `make test_long` | the tests that CI leaves out to keep within its time on 2 cores, each in a build folder of its own: `make test_core_long`, `make test_stage_long`, `make test_units_long`, `make test_top2_long` and `make test_top256_long` |
| `make test_full` | `make test`, then `make test_long` |
| `make test_core_long` | the core test at 8-16-6 (26 cases), 8-24-8 (9 cases) and 4-24-8 (4 cases) |
| `make test_stage_long` | the staging test at 8-16-6 with its long cases, at 8-24-8 with the NM 24 cases of 1,512 symbols, and at 4-24-8 |
| `make test_units_long` | `make test_app` and `make test_vnu` at 4-24-8 |
| `make test_stage_nm24` | the staging test of the GF(256) build (8-24-8) on its full list, with the four NM 24 cases of 1,512 symbols and two error runs, which `make test_stage_long` also runs |
| `make test_top2_long` | the 20 suite tests that CI runs on the default build only (`mixed_fields`, `init_slow_output`, `init_lengths`, `layer_hazard`, `awgn_decode`, `back_to_back`, `early_stop_next`, `throughput`, `encode`, `dec_enc_dec`, `bubble_field_change`, `reset_mid`, `commit_behind_full`, `short_after_long`, `axi_err_llr`, `axi_err_out`, `axi_err_aw`, `harq`, `bad_code`, `gf256_refused`), on the two-pipeline build |
| `make test_top256_long` | the 6 long tests of the GF(256) build |
| `make test_top` | the top-level tests alone, each a parallel run, on one build with line coverage |
| `make test_top2` | every top-level test on the build with two decode pipelines, the 28 of the suite and the 10 written for it (`TOPTB2_TESTS`), on a build of its own, without line coverage unless `TOPTB2_COVERAGE=--coverage-line` is given. CI runs 18 of them with `make test_top2_ci`, which fails when a cover point of the build is not hit by those 18 |
| `make test_top256` | the 13 top-level tests of the GF(256) build on a build of its own with line coverage: the 7 that CI runs (`make test_top256_ci`) and 6 long ones (`throughput256`, `throughput256_g64`, `gf256_codes`, `gf128_codes`, `mixed256`, `reset_mid256`) that only this target runs, to keep CI within its time |
| `make coverage` | line and branch coverage of the RTL over the top-level runs of the default and GF(256) builds, one report per build, after `make test_top` and `make test_top256_ci` |
| `make coverage_top2` | the 38 top-level tests of the two-pipeline build on a build with line coverage in a folder of its own, and their coverage report |
| `make elab` | Yosys `read_slang` on the units and on `nbl_top` with one and with two pipelines and at the GF(256) build, no latch, loop, undriven or multiply driven net, and an elaboration of two pipelines at GF_PMAX 8 that must fail |
| `make formal` | every SymbiYosys proof and the Verilator run of the host proof's properties |
| `make mutants` | the mutants of the units whose tests pass, each row against the shortest test that kills it, and the proof of every row proved equivalent except M57 and M60, which are too slow for CI and run with `MUTANT_PROOFS=all` |
| `make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7` | replays frames that the model makes through the top level, split into runs that go at once (`SIM_JOBS`, `SIM_RUN_FRAMES`), on a build of its own without line coverage, and ends with the frames run, the frames bit-exact with the model, the FER of the RTL and of the model, and their undetected errors (OK with a word other than the one sent). Codes over GF(128) and GF(256) replay on the GF(256) build (`CODE=g256_r56`) |
| `make synth SYN_TOP=<unit>` | synthesis of one unit to ASAP7 and OpenSTA at the slow corner (`SYN_PIPES=2` for the whole block with two pipelines, `SYN_GF_PMAX=8 SYN_NM=24` for the GF(256) build), outside CI |
| `make pnr PNR_TOP=<unit>` | layout of one unit with the OpenROAD flow at the WC and BC corners (`PNR_LANES`, `PNR_NM`, `PNR_GF_PMAX`, `PNR_SLOTS`, `PNR_SLOT_ENTRIES`, `PNR_PIPES` and `PNR_PARAMS` set a reduced build), outside CI |
| `make pnr_synth PNR_TOP=<unit>` | the synthesis step of `make pnr` alone, with the same variables and into the folder that `make pnr` resumes from, printing the standard cells, macros and area from the flow's report, outside CI |
| `make pnr_rams` | the RAM wrappers tiled from ASAP7 macros against plain arrays, outside CI |
| `make gatesim` | the synthesized `nbl_top`: reset from X in Icarus (`make gate_reset`) and one decode and encode in Verilator (`make gate_test`), compared line by line with the same test on the RTL (`make gate_rtl`), after `make synth`, outside CI. `GATE_PIPES=2` and `GATE_GF_PMAX=8 GATE_NM=24` take the netlists of `make synth` with the same `SYN_` settings, and the GF(256) build runs `g256_z8_r1` |
| `make accuracy` | fixed point against floating point, 5,000 frames per point on one process per core, on the code `ACC_CODE` (`g64_r56` unless given), outside CI |
| `make cases` | regenerates `dv/tests/cases` from the model |

## Measured results

Default build (LANES = 8, NM = 16, GF_PMAX = 6), default code g64_r56
(GF(64), Z = 63, 4 x 24 base, 90 circulants, 1,512 symbols).

| figure | result | requirement | measured by |
|---|---|---|---|
| cycles per codeword, 10 iterations, no early termination, no AXI stalls, staging overlapped | 30,423 (steady state, jobs 1 to 2 of 3) | at most 32,000 | top-level test `throughput` (`make test_top`) |
| decode only, last init row to done | 30,475 (3,047 per iteration) | | `make test_core_long` (8-16-6) |
| model prediction at the measured depths | 30,321 per codeword (29,565 decode) | | `nblmodel schedule --p1 16 --p2 19 --basis 44` |
| phase-1 depth P1, APP read to check-node input | 16 cycles | at most 16 | `make test_core_long` (8-16-6) |
| phase-2 depth P2, re-read to APP write | 19 cycles | at most 20 | `make test_core_long` (8-16-6) |
| basis latency, last vector to check state | 44 cycles on the default code, up to 57 on codes with rows of degree 8 or less (see Known issues) | at most 44 (first 40, see the design chapter) | `make test_core_long` (8-16-6), `make test_core` (4-16-5) |
| channel vectors (APP init) | 2 symbols per cycle, 1,512 symbols in 773 cycles | at least LANES/4 per cycle | `make test_stage_long` (8-16-6) |
| encode of the default code | 8,616 cycles | | `make test_stage_long` (8-16-6) |
| DMA throughput, bus without stalls | at least 0.95 beats per cycle each way for all clients together, at least 0.45 for one write client with its one-burst buffer | | `make test_dma` |
| reads outstanding at the AXI port | 8 (the limit), reached in a combining decode at 200 to 400 cycles of read latency | at most 8, and 8 reachable | top-level test `read_limit` (`make test_top`), cover point `reads_at_limit` |
| one `nbl_vnu` lane | 53,184 cells, 6,441 um2, 3,357 flop bits (before the shared recovery, counters and compaction: 78,587 cells, 9,220 um2, 3,555 flop bits) | goal 7,000 um2 | `make synth SYN_TOP=nbl_vnu` |
| `nbl_symllr` | 8,459 cells, 1,252 um2 (before: 63,180 cells, 7,992 um2) | | `make synth SYN_TOP=nbl_symllr` |
| `nbl_enc` | 6,529 cells, 857 um2, 809 flop bits with its row scan and entry buffer (before the code-slot port: 4,800 cells, 630 um2, with its entry select in `nbl_top`) | | `make synth SYN_TOP=nbl_enc` |
| `nbl_host` | 82,978 cells, 10,539 um2, 11,386 flop bits with the slot storage and its two read ports (before: 60,930 cells, 8,390 um2, 11,324 flop bits) | | `make synth SYN_TOP=nbl_host` |
| `nbl_code` | 18,700 cells, 2,436 um2, 2,440 flop bits (before: 63,371 cells, 7,234 um2, 5,535 flop bits) | | `make synth SYN_TOP=nbl_code` |
| `nbl_dma` | 48,028 cells, 6,342 um2, 6,669 flop bits (before the buffers were sized: 78,077 cells, 10,449 um2, 12,121 flop bits) | | `make synth SYN_TOP=nbl_dma` |
| worst setup slack at 400 MHz, slow corner, every unit synthesized alone | +0.816 ns (`nbl_vnu`) | 0 or more | `make synth SYN_TOP=<unit>` |
| whole block `nbl_top` at 400 MHz, slow corner | 890,912 cells, 112,302 um2, 91,909 flop bits, 12 RAM macros and 374,592 bits of SRAM on cf8fda0 (the RTL with the count stage of the GF(256) output reads, which the default build does not elaborate), worst setup slack +0.661 ns, longest stage 1.628 ns of logic (`nbl_perm`); 893,668 cells, 112,595 um2 and the same flop and SRAM bits on 63bd40c (the RTL with the GF(256) build as a build option), worst setup slack +0.661 ns, longest stage 1.628 ns of logic (`nbl_perm`), against 896,829 cells, 112,850 um2, the same flop bits, RAM macros and SRAM bits and +0.662 ns on c0cf784 (release 1.1) with the same flow, so the default netlist did not grow; 896,738 cells, 112,839 um2, 91,909 flop bits and 12 RAM macros on 5fa41d6 (the RTL with the second pipeline as a build option), worst setup slack +0.662 ns, longest stage 1.618 ns of logic (`nbl_vnu`); 901,616 cells, 113,219 um2, 91,909 flop bits and 12 RAM macros on the RTL of release 1.0, worst setup slack +0.669 ns, longest stage 1.617 ns of logic (`nbl_perm`) (before the code-slot and DMA changes: 959,830 cells, 120,307 um2, 100,163 flop bits, +0.687 ns) | slack 0 or more | `make synth` |
| longest stage logic, slow corner | 1.474 ns (`nbl_vnu`) with every unit alone, 1.617 ns (`nbl_perm`) inside the block | about 1.6 ns | `make synth SYN_TOP=<unit>`, `make synth` |
| layout of one unit, WC and BC | passed by every unit: at full size by `nbl_ctrl`, `nbl_out`, `nbl_enc`, `nbl_ratemat`, `nbl_symllr`, `nbl_cnu` (one lane), `nbl_app` and `nbl_code`, and at reduced builds by `nbl_vnu` (one lane), `nbl_perm`, `nbl_dma` and `nbl_host`; 0 DRC, 0 unrouted nets, worst setup +341.0 ps (`nbl_vnu` at WC), worst hold +10.0 ps (`nbl_ratemat` at BC); the layout of `nbl_cnu` was run on earlier RTL (see Known issues) | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=<unit>` with the builds of the design chapter (sections Layout and Reduced builds) |
| whole-block netlist at gate level, RTL of release 1.0 | reset from X: every valid, ready and `irq` output known, 225 data output bits unknown after 200 cycles; one decode and one encode of `g16_z8_r1`: both jobs match the model (12 checks), done at cycles 1,570 and 1,605, 1,941 cycles in all, the same 32 lines of events, bus cover counts and cycle count as the RTL | control outputs known, jobs as in RTL | `make gate_reset`, `make gate_test` (which runs `make gate_rtl` and compares) |
| builds for layout below 40,000 cells | each a build that a test runs, all laid out and passed: `nbl_vnu` at GF_PMAX 5 (27,243 cells in `make pnr_synth`), `nbl_perm` at LANES 4 and GF_PMAX 5 (30,679), `nbl_dma` with 2-beat read buffers (38,918), `nbl_code` at full size (19,287), `nbl_host` with two slots of 48 entries (33,948; 83,092 at full size) | layout at a reduced size past 40,000 cells | `make pnr_synth` with the builds of the design chapter (section Reduced builds) |
| SRAM of the default build | 374,592 bits in 12 RAM wrappers (section Memory) | at most 380,000 bits | `make synth` (its `ram_lib` line sums the arrays of the RAM wrappers) |
| standard-cell area of the units, 8 lanes, without the glue of `nbl_core` and `nbl_top` | 117,687 um2, 950,060 cells, 86,086 flop bits (128,534 um2 before the code-slot and DMA changes, 189,061 before the shared lane) | least area | `make synth SYN_TOP=<unit>` |
| DMA client buffers | 26 beats, 3,328 bits (68 beats and 8,704 bits before), of the 6,669 flop bits of `nbl_dma` | | design chapter (section DMA buffers), `make synth SYN_TOP=nbl_dma` |
| Eb/N0 at FER 1e-2, floating-point Min-max | 3.736 dB (5,000 frames at 3.6875 and 3.8125 dB) | | `make accuracy ACC_MODELS=float ACC_EBN0="3.6875 3.8125"` |
| Eb/N0 at FER 1e-2, fixed point as specified | 3.779 dB (5,000 frames at 3.75 and 3.875 dB), gap 0.043 dB | within 0.3 dB of floating point | `make accuracy ACC_MODELS=fixed ACC_EBN0="3.75 3.875"` |
| Eb/N0 at FER 1e-2, one punctured block column, floating point and fixed point | 4.370 dB and 4.630 dB, gap 0.260 dB (5,000 frames per point, three and four points) | within 0.3 dB | `make accuracy ACC_OPTIONS="--punct 1"` with the models and points of the model chapter |
| Eb/N0 at FER 1e-2, 40 shortened symbols, floating point and fixed point | 3.706 dB and 3.762 dB, gap 0.056 dB (5,000 frames per point, three points each) | within 0.3 dB | `make accuracy ACC_OPTIONS="--short 40"` with the models and points of the model chapter |
| replay of 200 frames of the default code at 3.5 dB, seed 7 | 200 bit-exact with the model, FER 0.68 for the RTL and the model (136 of 200, counting every frame not OK or not the word sent), 0 undetected errors for both | RTL bit-exact with the model on every frame | `make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7` |
| wall time of that replay on a clean build folder, 8 cores shared at a load average of 10 to 13 | 10 minutes (619 s: 40 s for the frames, 176 s for the build, 403 s for 8 runs of 25 frames at once, 1,397 s of CPU), against 110 minutes as one run on a loaded machine before | | the same `make sim` command, which prints each step's time |
| wall time of `make sim FRAMES=20` on a clean build folder, same machine | 290 s (18 s frames, 177 s build, 95 s for 7 runs of up to 3 frames) against 530 s as one run before (52 s frames with the first compile of the model, 294 s build, 182 s run); the one-run binary took 142 s on the same frames just after | | `make sim FRAMES=20` |
| RTL line coverage over the 28 runs of `make test_top` | 97.6% (3,464 of 3,549) on the RTL with the GF(256) build option and its cover properties, before the register stage of `nbl_ctrl_out` (98.0%, 3,409 of 3,478, with the second pipeline as the latest option, and 98.0%, 3,365 of 3,432, on the RTL of release 1.0) | 90% | `make coverage` |
| RTL branch coverage over the same runs | 96.1% (1,315 of 1,369) on the same RTL (98.1%, 1,297 of 1,322, with the second pipeline as the latest option, and 98.2%, 1,275 of 1,298, on the RTL of release 1.0) | 90% | `make coverage` |
| mutant rows killed or proved equivalent | 48 of 48 run killed and 11 proved equivalent by their proofs, in 1,286 s with 3 at a time (`taskset -c 2-7 make mutants MUTANT_JOBS=3` on the RTL of 709e57e, load average about 15), and M57 and M60 proved outside CI (443 s and 242 s, `make mutants MUTANT_PROOFS=all`); before the equivalent rows came back, 48 of 48 in 581 s with 2 at a time on 0daeb7d; 1 more (M17) waived as equivalent | every row not waived | `make mutants` |
| `.ci/run` wall time on a clean clone, 2 cores (`taskset -c 0,1`, so `nproc` gives 2) | 42 minutes (2,527 s), of which the test step 37 minutes and the mutant step 5, on 13584d7 (the RTL of release 1.0 and tests; later commits change documents only), while layouts of `nbl_vnu` and `nbl_perm` with 6 threads ran on the machine | under 100 minutes | `.ci/run` |
| `.ci/run` wall time on a clean clone, 8 cores | 18 minutes (1,078 s), of which the test step 15 minutes and the mutant step 3, on be02785 (the RTL of release 1.0 and tests), while layouts of `nbl_out` and `nbl_symllr` with 6 threads ran on the same cores | at most 30 minutes on 8 cores | `.ci/run` |

Area by unit, in um2 of standard cells at the slow corner. *Alone* is each
unit synthesized as the top (`make synth SYN_TOP=<unit>`, lanes times 8),
*in the block* is the same unit inside `make synth` of `nbl_top`, and the
slack is that of the worst path ending in the unit inside the block. Before
the shared variable-node datapath, the units measured 189,061 um2 alone, of
which 103,920 for the eight lanes of `nbl_vnu` and 7,992 for `nbl_symllr`.

| unit | alone | in the block | slack in the block (ns) |
|---|---|---|---|
| `nbl_vnu`, 8 lanes | 51,528 | 45,707 | +0.704 |
| `nbl_cnu`, 8 lanes | 31,368 | 29,253 | +1.351 |
| `nbl_host` | 10,539 | 10,517 | +1.263 |
| `nbl_perm` | 9,898 | 9,405 | +0.669 |
| `nbl_dma` | 6,342 | 6,209 | +1.395 |
| `nbl_ctrl` | 2,748 | 2,756 | +1.345 |
| `nbl_code` | 2,436 | 2,426 | +0.909 |
| `nbl_symllr` | 1,252 | 1,253 | +1.292 |
| `nbl_enc` | 857 | 805 | +1.316 |
| `nbl_ratemat` | 437 | 447 | +1.237 |
| `nbl_out` | 237 | 224 | +1.411 |
| `nbl_app` | 44 | 45 | +1.583 |
| glue of `nbl_core` and `nbl_top` | not synthesized alone | 4,174 | +1.099 |
| total | 117,687 without the glue | 113,219 | +0.669 |

## Build with two decode pipelines

Build `CFG.PIPES = 2`, otherwise the default build, on the default code
g64_r56. The top-level figures come from one run of every test of the suite
and of the ten tests written for this build at seed 3 in `.ci/run` of
c38534c, whose RTL is that of 5fa41d6 (later commits change tests, proofs
and documents only). Synthesis ran on 5fa41d6 and again, with the same
figures, on 0711ccb.

| figure | result | requirement | measured by |
|---|---|---|---|
| cycles per codeword, 10 iterations, no early termination, no AXI stalls, staging overlapped | 15,251.5 (steady state, jobs 1 to 5 of 6) | at most 16,000 | top-level test `throughput2` (`make test_top2`) |
| model prediction | 15,185 per codeword (29,596 decode and 773 init per core, a staged decode about every 9,885 cycles), which `throughput2` requires within 2% of the measurement | | `nblmodel schedule` (line "two cores") |
| whole block `nbl_top` at 400 MHz, slow corner | 1,671,556 cells, 208,808 um2, 164,732 flop bits and 23 RAM macros, worst setup slack +0.637 ns, longest stage 1.660 ns of logic (`nbl_perm`), against 896,738 cells, 112,839 um2, 91,909 flop bits, 12 RAM macros and +0.662 ns for the one-pipeline build of the same RTL | slack 0 or more | `make synth SYN_PIPES=2`, `make synth` |
| SRAM | 694,752 bits in 23 RAM wrappers (the one-pipeline build plus one core's 320,160) | the 380,000 bits of the requirements apply to the one-pipeline build (see Known issues) | `make synth SYN_PIPES=2` (its `ram_lib` line) |
| top-level tests | 37 of 37 pass: the 27 of the suite and the 10 written for this build, all run by `make test_top2` in CI (2,584 s of run time together on c38534c) | every test passes | `make test_top2` |
| RTL line and branch coverage over the 38 runs of `make test_top2` | 97.7% of lines (3,487 of 3,570), 96.1% of branches (1,323 of 1,376), all 38 passing, on the RTL of d4f859d (97.7% and 96.1% over the same runs on the RTL of the row above, 98.1% and 98.2% over 37 runs on c38534c) | 90% | `make coverage_top2` |
| job table | 8 jobs (`CONFIG.JOBS`), at least PIPES + 3 | | `make test_host` (8-16-6-4-96-2) |
| host proof with two cores finishing in any order | `order2`, `progress2` and `progress2slow` pass (unbounded, k-induction at depth 3, 32 and 47), with a job table of 4 | | `make formal` |
| layout of `nbl_out` at PIPES = 2 and at PIPES = 1 | 2,163 and 2,142 cells, 0 DRC, 0 unrouted nets, setup +1,272.0 / +1,356.6 ps and +1,202.4 / +1,360.7 ps, hold +33.0 / +17.7 ps and +43.5 / +17.8 ps at WC / BC | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=nbl_out PNR_PIPES=2`, `make pnr PNR_TOP=nbl_out` (on c079144 and 7d645f5) |
| whole-block netlist from X in Icarus | every valid, ready and `irq` output known from the first checked reset cycle, 225 data output bits unknown after 200 cycles, as in the one-pipeline build | control outputs known | `make gate_reset GATE_PIPES=2` on the netlist of `make synth SYN_PIPES=2` (on 0711ccb, whose RTL is that of 5fa41d6) |
| one decode and one encode of `g16_z8_r1` on the netlist | both jobs match the model (12 checks), done at cycles 1,584 and 1,610, 1,936 cycles in all, the same 32 lines of events, bus cover counts and cycle count as the RTL at PIPES = 2 | jobs as in RTL | `make gate_test GATE_PIPES=2` (its RTL side rerun with `make gate_rtl GATE_PIPES=2` after the testbench fix of 30a742a, see the design chapter, section Gate-level simulation) |
| layout of `nbl_cnu` (one lane) on the present RTL, whose `nbl_cnu` is that of release 1.0 | 31,039 cells, 0 DRC, 0 unrouted nets, setup +1,107.1 / +1,287.6 ps and hold +40.9 / +22.6 ps at WC / BC | the same | `make pnr PNR_TOP=nbl_cnu` (on 589dfcb) |
| `nbl_host` build for layout | 35,873 cells at two slots of 32 entries, which `make test_host` runs (44,141 at two slots of 48, 103,577 inside the whole block) | below 40,000 cells | `make pnr_synth PNR_TOP=nbl_host PNR_SLOTS=2 PNR_SLOT_ENTRIES=32 PNR_PIPES=2` |
| layout of `nbl_host` at PIPES = 2, two slots of 32 entries | 39,569 cells after layout, 4,748.0 um2, 0 DRC, 0 unrouted nets, setup +865.3 / +1,281.8 ps and hold +27.5 / +18.0 ps at WC / BC, 59.5 minutes and 11.15 GB | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=nbl_host PNR_SLOTS=2 PNR_SLOT_ENTRIES=32 PNR_PIPES=2` (on 2097f67, whose RTL is that of 5fa41d6) |
| layout of `nbl_host` at PIPES = 1, two slots of 48 entries (the build of release 1.0) | 37,220 cells after layout, 4,554.8 um2, 0 DRC, 0 unrouted nets, setup +994.5 / +1,306.3 ps and hold +37.1 / +18.2 ps at WC / BC, peak 10.61 GB | the same | `make pnr PNR_TOP=nbl_host PNR_SLOTS=2 PNR_SLOT_ENTRIES=48` (on 2097f67; its first run ended in detailed routing when the machine ran out of memory beside a gate-level build, and the second resumed from global routing) |
| `.ci/run` wall time on a clean clone, 2 cores (`taskset -c 0,1`), both builds with their whole top-level suites | 66 minutes (3,971 s), of which the test step 3,636 s and the mutant step 333 s, on 49d9e6c, while a layout of `nbl_host` with 3 threads and gate-level builds ran on other cores | under 100 minutes | `.ci/run` |
| `.ci/run` wall time on a clean clone, 8 cores | 23 minutes (1,396 s), of which the test step 1,252 s and the mutant step 141 s, with the proofs alongside in 565 s, on c38534c (before task `progress2slow` joined the host proof), while a whole-block synthesis and a layout ran with 3 threads each on the same cores | at most 30 minutes on 8 cores | `.ci/run` |

## GF(256) build

Build `CFG_GF256` (LANES = 8, NM = 24, GF_PMAX = 8, PIPES = 1), compiled with
`NBL_GF_PMAX=8`, on the GF(256) reference code `g256_r56` (the default
code's shape over GF(256): Z = 63, 4 x 24 base, 90 circulants, 1,512
symbols, rate 5/6) unless a row names another code. The build is not yet a
release: its whole block misses the +0.6 ns of slack by 33 ps (see Known
issues).

| figure | result | requirement | measured by |
|---|---|---|---|
| cycles per codeword, 10 iterations, no early termination, no AXI stalls, staging overlapped | 31,383 (steady state, jobs 1 to 2 of 3), model 31,236, with P1 21 and P2 24, on 0c4947e and again on eb79009, 9275340 and a4696c7 (31,381 and model 31,076 at P1 19 and P2 22) | at most 32,000, within 2% of the model | top-level test `throughput256` (`make test_top256`) |
| the same on the default code `g64_r56` | 30,752, model 30,569, on 0c4947e and again on eb79009, 9275340 and a4696c7 (30,626 and model 30,445 at P1 19 and P2 22) | at most 32,000 | top-level test `throughput256_g64` (`make test_top256`) |
| decode only, last init row to done | 31,354 on `g256_r56`, 30,598 on `g64_r56` | | `make test_core_long` (8-24-8) |
| decode only at LANES = 4, GF_PMAX 8 | 60,125 on `g256_r56`, measured before the limit stage of `nbl_rsel`, which adds about 120 | none | `make test_core_long` (4-24-8) |
| phase-1 depth P1, phase-2 depth P2 | 21 and 24 cycles (16 and 19 in the default build), with the front minimum of `nbl_vnu` over two cycles (19 and 22 before) | | `make test_core` (2-24-8) |
| basis latency, last vector to check state | 60 cycles at GF(256), 49 at GF(128), 42 at GF(64), 37 at GF(32), 33 at GF(16), and up to 85 on rows of low degree (`g256_z21`) | | `make test_cnu`, `make test_core` |
| channel vectors (APP init) | 2 symbols per cycle, 1,512 symbols in 773 to 775 cycles (1,529 to 1,531 at LANES = 4) | at least LANES/4 per cycle | `make test_stage` |
| staging of 12,096 bit LLRs, encode | 12,108 to 12,112 cycles, 8,615 to 8,619 cycles | | `make test_stage` |
| top-level tests | 13 of 13 pass, bit-exact with the model, with the cover points `nm_eff_below_nm`, `ties_all_256`, `rank_below_p` (103 hits in `rank256`) and the decodes of each field hit | every test passes | `make test_top256` |
| cover properties of the design over the 7 runs of `make test_top256_ci` | 10,756 hits of `stored_below_nm`, 3,377 of `rank_below_8` (103 in `rank256`), 126 of `tied_all_256`, and 2, 1, 2, 2 and 30 decode jobs of GF(16) to GF(256) | each hit | `make test_top256_ci` |
| RTL line and branch coverage over the same 7 runs | 97.9% of lines (3,461 of 3,537), 96.9% of branches (1,329 of 1,371), with the register stage of `nbl_ctrl_out` | 90% | `make coverage` |
| replay of model frames | 200 frames of `g256_r56` at 3.75 dB, seed 7, in 4 runs of 50: all 200 bit-exact with the model, FER 0.41 for the RTL and the model (82 of 200), 0 undetected errors for both, 256 checks passed; 67 minutes in all on a loaded machine (273 s build, runs of 59 to 62 minutes, over the default `TOPTB_TIMEOUT` of 3,600 s, so the command raises it). A first replay of the same frames was bit-exact on every frame too, but its interrupt check failed in 2 of 4 runs, because the testbench read `INT_STATUS` before the write response of the first completion record had arrived; the testbench now waits for it | RTL bit-exact with the model | `make sim TEST=awgn_decode CODE=g256_r56 EBN0=3.75 FRAMES=200 SEED=7 SIM_JOBS=4 TOPTB_TIMEOUT=10800` |
| Eb/N0 at FER 1e-2, floating-point Min-max and fixed point as specified | 3.874 dB and 3.934 dB, gap 0.060 dB (5,000 frames per point, float at 3.8125 and 3.9375 dB, fixed at 3.875 and 4.0 dB, 1,022 s and 1,205 s on 4 processes) | within 0.3 dB of floating point | `make accuracy ACC_CODE=g256_r56 ACC_MODELS=float ACC_EBN0="3.8125 3.9375" ACC_PROCESSES=4`, `make accuracy ACC_CODE=g256_r56 ACC_MODELS=fixed ACC_EBN0="3.875 4.0" ACC_PROCESSES=4` |
| the same on `g128_r56` | 3.805 dB and 3.858 dB, gap 0.053 dB (5,000 frames per point, float at 3.75, 3.8125 and 3.875 dB, fixed at 3.8125, 3.875 and 3.9375 dB, 520 s and 802 s on 4 processes) | within 0.3 dB of floating point | `make accuracy ACC_CODE=g128_r56 ACC_MODELS=float ACC_EBN0="3.75 3.8125 3.875" ACC_PROCESSES=4`, `make accuracy ACC_CODE=g128_r56 ACC_MODELS=fixed ACC_EBN0="3.8125 3.875 3.9375" ACC_PROCESSES=4` |
| Eb/N0 at FER 1e-2, one punctured block column, floating point and fixed point | 4.496 dB and 4.834 dB, gap 0.338 dB (5,000 frames per point, float at 4.4375 and 4.5625 dB, fixed at 4.8125 and 4.9375 dB, 926 s and 1,056 s on 4 processes), a miss (see Known issues) | within 0.3 dB | `make accuracy ACC_CODE=g256_r56 ACC_MODELS=float ACC_EBN0="4.4375 4.5625" ACC_PROCESSES=4 ACC_OPTIONS="--punct 1"`, `make accuracy ACC_CODE=g256_r56 ACC_MODELS=fixed ACC_EBN0="4.8125 4.9375" ACC_PROCESSES=4 ACC_OPTIONS="--punct 1"` |
| one `nbl_vnu` lane | 259,034 cells, 31,914 um2, 18,674 flop bits, +0.619 ns, longest stage 1.672 ns of logic (the digit counters of `nbl_rsel`, from a copy of `s1_valid`) on 09ab99b, with the field symbols registered for the second digit cycle and copies of `s1_valid` and `s1_digit` ahead of the counters (27,385 um2 a lane inside the whole block); 247,919 cells, 30,722 um2, 18,309 flop bits, +0.551 ns, longest stage 1.737 ns of logic (the digit counters of `nbl_rsel` in their second cycle) on 9e38ade; 258,138 cells, 31,706 um2, 18,309 flop bits, +0.526 ns, longest stage 1.752 ns of logic (the high-digit counters of `nbl_rsel`) on eb79009; 244,726 cells, 30,363 um2, 18,053 flop bits, +0.409 ns, longest stage 1.864 ns of logic (the sum search) on 0c4947e, with the front minimum over two cycles; 242,456 cells, 29,686 um2, 15,887 flop bits, +0.519 ns and 1.742 ns on d4f859d | goal 32,000 um2 | `make synth SYN_TOP=nbl_vnu SYN_GF_PMAX=8 SYN_NM=24` |
| one `nbl_cnu` lane | 131,620 cells, 15,733 um2, 11,538 flop bits, +1.364 ns | | `make synth SYN_TOP=nbl_cnu SYN_GF_PMAX=8 SYN_NM=24` |
| `nbl_perm` | 273,187 cells, 30,334 um2, 13,432 flop bits, +0.819 ns, longest stage 1.424 ns | | `make synth SYN_TOP=nbl_perm SYN_GF_PMAX=8 SYN_NM=24` |
| `nbl_symllr` | 26,639 cells, 3,977 um2, 3,791 flop bits, +1.452 ns | | `make synth SYN_TOP=nbl_symllr SYN_GF_PMAX=8 SYN_NM=24` |
| layout of the changed units at GF_PMAX 8, WC and BC | passed by `nbl_out`, `nbl_enc` and `nbl_code` (709e57e), `nbl_symllr` (placement density 0.45, RTL unchanged since 709e57e, 29,763 cells, 10.10 GB) and `nbl_ctrl` (density 0.45, on 9a34574, 29,685 cells, 8.75 GB): 0 DRC, 0 unrouted nets, worst setup +519.0 ps (`nbl_enc` at WC), worst hold +15.5 ps (`nbl_out` at BC). `nbl_host` at two slots of 48 entries (984255e, whose `nbl_host` is that of the present RTL, `make test_host` 8-24-8-2-48): 36,839 cells in synthesis, 40,155 after layout, 4,905.7 um2, setup +994.8 / +1,306.2 ps and hold +38.8 / +18.2 ps at WC / BC, 0 DRC, 0 unrouted nets, 107.6 minutes and 11.11 GB with two threads. Not finished at full size: `nbl_app`, stopped in its first pass of detailed routing at 10.73 GB, and run again on d4f859d with two threads, where the first pass of detailed routing ended with 4,075 violations at 15.7 GB and the run was stopped in its second pass after 140 minutes to free memory for a timed CI run; laid out instead at LANES 2 (84 macros, `make test_app` 2-24-8), on 984255e with the macro array of 97d866a: 6,510 cells in synthesis and 37,334 after layout, 25,630.9 um2 with the macros, setup +677.8 / +1,273.4 ps and hold +46.1 / +11.2 ps at WC / BC, 0 DRC, 0 unrouted nets, 118.7 minutes with two threads (11 of them stopped while the machine lacked memory) and 13.44 GB | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=<unit> PNR_GF_PMAX=8 PNR_NM=24` (design chapter, section Layout) |
| mutant rows on the lines changed since release 1.1 | 10 kept and killed, 6 of them control rows, in `nbl_cnu_extract`, `nbl_basis`, `nbl_perm_mul`, `nbl_rsel`, `nbl_symllr` and `nbl_ctrl_out`; 12 more are rows proved equivalent, whose proofs `make mutants` reruns (M57 and M60 only with `MUTANT_PROOFS=all`), and 2 did not build; about 3 minutes more for `make mutants` with 2 at a time on a clean clone (352 s of row time when first run, 169 s in the run above with their objects cached) | at least 8 new rows, half of them control, each killed or proved equivalent, at most 2 waived in the whole table | `make mutants`, `dv/mutants/equiv.sh` |
| SRAM | 788,312 bits in 12 RAM wrappers (section Memory) | the 380,000 bits of the requirements apply to the default build | `make synth SYN_GF_PMAX=8 SYN_NM=24` (its `ram_lib` line) |
| `.ci/run` wall time on a clean clone, 6 cores (`taskset -c 2-7`) | 39 minutes (2,340 s), of which the test step 2,200 s, on 0ede867 while a 2-core `.ci/run` and a whole-block timing run shared the machine; every step passed except the mutants, where row M36 had lost its line (now retired and replaced, and `make mutants` passes 38 of 38) | at most 30 minutes on 8 cores | `.ci/run` |
| `.ci/run` wall time on a clean clone, 2 cores (`taskset -c 0,1`), with the CI cuts | 77 minutes (4,649 s) on 97f21df with an empty HOME and no other job running (see Known issues for the memory): the test step 3,969 s (builds of the three top-level suites 1,371 s, 1,621 s and 999 s side by side), coverage 1 s and the mutant step 675 s (59 rows, 48 killed and 11 proved), with formal, lint and elab alongside until 4,645 s; every step passed. 108 minutes (6,508 s) on 8265cc5 before the last cuts | under 90 minutes | `.ci/run` |
| `.ci/run` wall time on a clean clone, 2 cores (`taskset -c 0,1`) | 141 minutes (8,489 s), of which the test step 7,954 s and the mutant step 533 s, on 2adac9a, with the whole-block synthesis, the accuracy runs, a replay and gate-level builds sharing cores 0 and 1 for its first 100 minutes, so the time is not that of a 2-core machine. Every step passed except formal, whose task `progress2slow` had not finished when its 1,500 s time-out ended it (see Known issues) | under 100 minutes | `.ci/run` |
| `.ci/run` wall time on a clean clone, 8 cores, with the tests of 2c2bf36 | 39 minutes (2,356 s): the test step 2,032 s and the mutant step 317 s, every step passed but lint, where `dv/tb/host/tb_host.sv` differed from its Verible format by one space (formatted in the next commit; no other lint target had failed when make stopped). The machine was not quiet: a layout of `nbl_app` with two threads and for its first 14 minutes a synthesis of `nbl_vnu` shared it, and memory ran out into swap, so this is no 8-core figure | at most 30 minutes on 8 cores | `.ci/run` |
| `.ci/run` wall time on a clean clone, 8 cores, with the CI cuts | 21 minutes (1,289 s) on 984255e (the tests of 97f21df), the project's CI run of that commit on an 8-core machine of the project, which records the total only | at most 30 minutes on 8 cores | `.ci/run` |
| `.ci/run` wall time on a clean clone, 8 cores | 26 minutes (1,585 s) on 9a34574 with nothing else running: the test step 1,371 s, coverage 2 s and the mutant step 208 s, with formal, lint and elab alongside until 1,581 s (formal is the last to end) | at most 30 minutes on 8 cores | `.ci/run` |
| whole block `nbl_top`, slow corner | 3,253,569 cells, 406,155 um2 of standard cells, 301,363 flop bits, 12 RAM macros and 788,312 bits of SRAM on 09ab99b, in 55 minutes of Yosys (6.4 GB) and 86 minutes in all, with OpenSTA at about 11 GB. Worst setup slack +0.567 ns at 400 MHz, in `nbl_vnu` (1.735 ns of logic, from the copy of the high digit into `s2_take`, the second digit count of `nbl_rsel`), every endpoint below +0.6 ns in that count or in the take limits of `nbl_rsel`; +0.915 ns in `nbl_perm` (1.402 ns), +0.947 ns in `nbl_code` and +0.984 ns in the glue (the prefix tree of the output reads). Before: 3,188,000 cells, 395,626 um2 of standard cells, 279,115 flop bits and 12 RAM macros on the RTL of 82bd7fc (with the count stage of the output reads), in 2 hours 6 minutes of Yosys on a loaded machine. Worst setup slack +0.327 ns at 400 MHz, in `nbl_vnu` (1.967 ns of logic); +0.490 ns in `nbl_perm` (1.820 ns) and +0.936 ns in the glue (1.336 ns, the prefix tree of the output reads). The run on 116491e, before the count stage, had failed by 0.188 ns on the path from the APP RAM into the output reads | slack 0 or more | `make synth SYN_GF_PMAX=8 SYN_NM=24` |
| test `gate` on the RTL with `NBL_GATE`, the reference for the netlist | the first decode and the first encode of `nm24_g256_z8_r1` (code `g256_z8_r1`, jobs 0 and 6) both match the model (12 checks), done at cycles 3,347 and 3,380, 3,727 cycles in all, 43 lines of events, bus cover counts and cycle count to compare, on 2adac9a (with the count stage of the output reads) | | `make gate_rtl GATE_GF_PMAX=8 GATE_NM=24` |
| whole-block netlist at gate level | not run: the Icarus build of the reset check was killed at 24.1 GB and the Verilator build of the test outgrew the machine (see Known issues) | control outputs known, jobs as in RTL | `make gate_reset GATE_GF_PMAX=8 GATE_NM=24`, `make gate_test GATE_GF_PMAX=8 GATE_NM=24` (which runs `make gate_rtl` and compares) after `make synth SYN_GF_PMAX=8 SYN_NM=24` |
| whole block at LANES 2, NM 24, GF_PMAX 8, the reduced build of the gate-level checks, slow corner | 957,064 cells, 120,160 um2 of standard cells, 95,704 flop bits, 6 RAM macros and 788,312 bits of SRAM on 09ab99b, in 37 minutes of Yosys at 5.5 GB. Worst setup slack +0.557 ns in `nbl_vnu`, where three stages have 1.71 to 1.73 ns of logic (the search over the 256 sums into `minimum`, the second digit count of `nbl_rsel` into `s2_take`, and the compaction into `source_gap`); +0.916 ns in `nbl_code`, +0.956 ns in `nbl_perm` (1.353 ns), every other unit at +1.1 ns or more. Before, 933,780 cells, 117,007 um2 of standard cells, 90,136 flop bits, 6 RAM macros and 788,312 bits of SRAM on the RTL of 709e57e, in 42.5 minutes at 5.6 GB. Worst setup slack +0.385 ns in `nbl_vnu` (1.909 ns of logic), +0.589 ns in `nbl_perm` (1.705 ns), every other unit at +0.9 ns or more | slack 0 or more | `make synth SYN_LANES=2 SYN_NM=24 SYN_GF_PMAX=8` |
| reduced whole-block netlist at gate level, reset from X in Icarus | every valid, ready and `irq` output known, 225 data output bits unknown after 200 cycles, on the netlist of 09ab99b in 3.5 minutes at 9.56 GB peak (the same on 709e57e in 3 minutes at 9.3 GB) | control outputs known | `make gate_reset GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8` |
| test `gate` on the RTL at LANES 2, NM 24, GF_PMAX 8 | the decode and encode of `g256_z8_r1` match the model (12 checks), done at cycles 4,347 and 4,373, 4,725 cycles in all, on 09ab99b (4,730 cycles on 709e57e, 3.8 GB peak for the build and run) | | `make gate_rtl GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8` |
| reduced whole-block netlist at gate level, decode and encode | on the netlist of 09ab99b: the decode and encode of `g256_z8_r1` match the model (12 checks), done at cycles 4,347 and 4,373, 4,725 cycles in all, and the 43 compared lines equal those of `make gate_rtl` on the same RTL, in 44 minutes on 2 cores with one block verilation at a time, 6.8 GB peak in one process. Before, on the netlist of 709e57e: done at cycles 4,358 and 4,382, 4,730 cycles in all, and the 43 compared lines equal those of `make gate_rtl` at the same build; netlist of 709e57e, 34 minutes on 2 cores with one block verilation at a time, 6.7 GB peak | jobs as in RTL | `make gate_test GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8 GATE_JOBS=2 GATE_VERILATE_JOBS=1` |

Area by unit in the whole GF(256) block of the run on 09ab99b, in um2 of
standard cells, beside the run on 82bd7fc and the default build's on
cf8fda0 (section Measured results):

| unit | GF(256) build, 09ab99b | GF(256) build, 82bd7fc | default build |
|---|---|---|---|
| `nbl_vnu`, 8 lanes | 219,076 (27,385 a lane) | 207,321 | 44,679 |
| `nbl_cnu`, 8 lanes | 115,928 | 117,096 | 29,341 |
| `nbl_perm` | 28,575 | 28,661 | 9,384 |
| `nbl_host` | 11,428 | 11,424 | 10,498 |
| `nbl_dma` | 6,196 | 6,196 | 6,250 |
| `nbl_ctrl` | 3,408 | 3,403 | 2,760 |
| `nbl_ctrl_out` (the output reads of `nbl_core`) | in the glue of 13,195 | 6,699 | inside the glue of 4,209 |
| `nbl_symllr` | 3,985 | 3,985 | 1,265 |
| `nbl_code` | 2,426 | 2,426 | 2,382 |
| `nbl_enc` | 1,173 | 1,173 | 816 |
| `nbl_ratemat` | 481 | 481 | 447 |
| `nbl_out` | 238 | 238 | 230 |
| `nbl_app` | 45 | 44 | 45 |
| whole block | 406,155 | 395,626 | 112,302 |

The report of the run on 09ab99b lists `nbl_ctrl_out` with the logic
outside the units (13,195 um2 with the glue of `nbl_core` and `nbl_top`),
so its own area is not split out there. The lanes of `nbl_vnu` grew by
11,755 um2 with the two front-end stages, the field symbols and the copies
of `nbl_rsel`, and stay below the goal of 32,000 um2 a lane.

The fixed point at p = 7 and 8 uses the channel rule of GF(64), a sum that
saturates at SAT without scaling, because a halved sum gave a higher FER in
runs of 200 and 300 frames on `g256_r56` and `g128_r56` (model chapter). The
floating-point reference runs an exact sorted Min-max step, about 7 times
faster than the compiled direct step at GF(256). On `g256_r56` the fixed
point reaches FER 1e-2 within 0.060 dB of floating point, with 5,000 frames
per point at two points for each decoder. A 5,000-frame point took 8 to
10 minutes on 4 processes of the shared machine. With its first block column
punctured the gap is 0.338 dB, a miss of 0.038 dB (see Known issues). On
`g128_r56` the gap is 0.053 dB, so the fixed point at p = 7 and 8 is frozen.

## Memory

| memory | default build | bits | GF(256) build | bits |
|---|---|---|---|---|
| APP | 8 banks x 189 words x 158 bits | 238,896 | 8 banks x 189 words x 399 bits | 603,288 |
| check state | 32 words x 8 lanes x 147 bits | 37,632 | 32 words x 8 lanes x 212 bits | 54,272 |
| edge decisions | 720 words x 8 lanes x 6 bits | 34,560 | 720 words x 8 lanes x 8 bits | 46,080 |
| staging | 756 words x 72 bits | 54,432 | 756 words x 96 bits | 72,576 |
| channel decisions | 189 words x 8 x 6 bits | 9,072 | 189 words x 8 x 8 bits | 12,096 |
| total SRAM | | 374,592 | | 788,312 |

The target is 380,000 bits. The build with two decode pipelines adds one
core's APP, check-state, edge and channel-decision RAMs (320,160 bits), for
694,752 bits in all. `make synth` prints the total from the arrays of
the RAM wrappers in the netlist. Arrays of 4,096 bits or fewer are flops, and so
is the code-slot storage (7,680 bits), which has two read ports where an
ASAP7 register file has one. The largest flop arrays are that storage and the
shadow table (1,920 bits), the pending marks (1,544), the trellis tables and
their snapshots (about 3,300 per lane), the DMA client buffers (3,328) and the
edge-order bits of `nbl_code` (768).

The GF(256) build widens these five memories and adds none. Its 380,000-bit
limit does not apply, as the plan sets it, and the excess is listed in the
known issues. Its largest flop arrays are the trellis tables and the basis
copy of the table (255 entries of 17 bits each, about 8,700 bits per lane),
and the slot storage grows to 8-bit exponents.

## Known issues

Each line is a missed target, a feature not yet complete, a test that fails
or a weakness found by a probe.

- The GF(256) build is not closed: its whole block misses +0.6 ns of slack
  by 33 ps (below). Its changed units pass their layouts at GF_PMAX 8 (`make
  pnr PNR_TOP=<unit> PNR_GF_PMAX=8 PNR_NM=24`, design chapter, section
  Layout), every net routed with no DRC and positive setup and hold slack
  at WC and BC: `nbl_out`, `nbl_enc`, `nbl_code`, `nbl_symllr` and
  `nbl_ctrl` at full size (`nbl_symllr` and `nbl_ctrl` at a placement
  density of 0.45), `nbl_host` at two slots of 48 entries, and `nbl_app` at
  LANES 2. The full array of `nbl_app` (112 macros) has no layout result:
  its first run was stopped in detailed routing at 10.73 GB, and its second,
  on d4f859d, ended its first pass of detailed routing with 4,075
  violations at 15.7 GB and was stopped after 140 minutes, in its second
  pass, to free the memory of the machine for a timed CI run. `nbl_vnu`,
  `nbl_cnu` and `nbl_perm` at GF_PMAX 8 are past what a 24 GB machine
  routes, and their layouts of the default build stand as their reduced
  builds. Its line and branch coverage is measured over the 7 runs of `make
  test_top256_ci` only, and the 6 long runs of `make test_top256` are not
  merged into it.
- With one punctured block column of `g256_r56` the fixed point as specified
  is 0.338 dB from floating point at FER 1e-2 (4.834 dB against 4.496 dB,
  5,000 frames per point), and misses the 0.3 dB target by 0.038 dB. The
  halved channel sum, the one other channel rule tried, had 185 frame errors
  where the specification had 28 in 400 frames at 4.75 dB. The punctured
  options of the default code were not run at GF(256) (model chapter,
  section Accuracy).
- The full GF(256) netlist (3,188,000 cells on 82bd7fc, 3,253,569 on
  09ab99b) is past what a 24 GB machine simulates at gate level: the Icarus
  build of `make gate_reset
  GATE_GF_PMAX=8 GATE_NM=24` was killed at 24.1 GB, and `make gate_test`
  held 14.2 GB in its parent Verilator process before the lane blocks had
  started. The gate-level checks of the GF(256) build therefore run on a
  reduced whole block at LANES 2, NM 24 and GF_PMAX 8, which `make test`
  runs as the core build 2-24-8 on `nm24_g256_z8_r1`. Its reset check
  (9.56 GB) and its decode and encode (6.8 GB) pass on the netlist of the
  present RTL (09ab99b), and the comparison with `make gate_rtl` agrees on
  all 43 lines (section GF(256) build). `make gate_test` builds
  its blocks in three steps of its own, because the hierarchical build of
  Verilator verilated each block twice under a parallel make and re-entered
  make until it stopped (verification chapter, section Layout and
  gate-level checks). The default build's `make gate_test` has not been run with
  those steps, because no default netlist was made again.
- The 2-core CI time of 77 minutes (section GF(256) build) was measured with about 22 GB
  of stopped synthesis and layout processes held in memory, which sent
  about 9 GB to swap during the first 16 minutes of the run, until the
  layout was ended. A machine with free memory would be no slower. It
  was not measured again after `make test_host` gained 8-24-8-2-48 (30 s of
  CPU with its build) and `make test_app` gained 2-24-8 (32 s). The
  8-core time after the cuts, 21 minutes (1,289 s) on 984255e, is the total
  that the project's CI recorded for that commit, without step times.
- The GF(256) build holds 788,312 bits of SRAM, twice the 380,000 bits of the
  requirements, which the plan applies to the default build.
- The GF(256) block misses the +0.6 ns of setup slack that it must carry,
  because `nbl_vnu`, `nbl_cnu` and `nbl_perm` at GF_PMAX 8 are not laid
  out: `make synth SYN_GF_PMAX=8 SYN_NM=24` on 09ab99b gives +0.567 ns, in
  the second digit count of `nbl_rsel` inside `nbl_vnu` (1.735 ns of logic,
  from the copy of the high digit into `s2_take`), and the reduced block at
  LANES 2 (`make synth SYN_LANES=2 SYN_NM=24 SYN_GF_PMAX=8`) gives +0.557 ns,
  where three stages of the lane have 1.71 to 1.73 ns of logic: the search
  over the 256 sums into `minimum`, the same count into `s2_take`, and the
  compaction into `source_gap`. Every other unit has +0.9 ns or more in both
  runs (`nbl_perm` +0.915 ns and +0.956 ns). The attempts since the run of
  82bd7fc (+0.327 ns, 1.967 ns from the front minimum into the shared
  recovery): the front minimum over two cycles with the decision registered
  for the recovery (P1 and P2 of 21 and 24), the search over the sums split
  by its top bit, the field symbols registered in the lane and handed to
  `nbl_rsel`, then registered again for its second digit cycle, and copies
  of `s1_valid` (one per four symbols) and of `s1_digit` (one per sixteen)
  ahead of its counters. One copy of `s1_digit` per four symbols moved the
  fanout to the end of the count and gave +0.430 ns in the lane alone, so
  the copies are fewer. The three stages left would need a further register
  each (the sum search, the digit counters and the compaction), which has
  not been built.
- The netlist of `nbl_vnu` in the default build changes with the GF(256)
  stages although its function does not: `make synth SYN_TOP=nbl_vnu` gives
  51,436 cells, 6,298.3 um2, 3,360 flop bits and +0.822 ns (longest stage
  1.470 ns of logic, in `nbl_rsel`) on 09ab99b, 52,670 cells, 6,403.0 um2
  and +0.875 ns on 5fa7c06, and 52,204 cells, 6,401.5 um2 and +0.849 ns on
  9e38ade, against 52,909 cells, 6,450.4 um2, 3,360 flop bits and
  +0.848 ns on d4f859d. The generate branches of the GF(256) build rename
  nets at P <= 6, which moves the mapping of ABC (`nbl_vec_pack`, untouched,
  mapped to 58 fewer cells in one of these runs). Flop bits and depths are
  unchanged, the area is below that of release 1.1, and the longest stage
  stays below the 1.474 ns of the release's units alone, but the slack of
  the lane alone moved by -26 ps to +27 ps between runs. No equivalence
  check with the netlist of release 1.1 was run, and the whole default block
  was not synthesized again.
- CI leaves out these tests, which pass under the named targets, to keep its
  2-core time within its limit: the core test at 8-16-6, 8-24-8 and 4-24-8
  (`make test_core_long`), because the top-level tests of CI run those cores
  at the default and GF(256) builds and the core builds 4-16-5, 2-8-6, 8-12-5
  and 2-24-8 of CI keep the checks of every iteration; the staging test at
  8-16-6, 8-24-8 and 4-24-8 (`make test_stage_long`), because every
  top-level test stages through the same units and the builds 4-8-6 and
  2-12-5 of CI keep the staging checks; `make test_app` and `make test_vnu`
  at 4-24-8 (`make test_units_long`), a build that no shipped figure uses; 20
  suite tests on the two-pipeline build (`make test_top2_long`), because CI
  runs each on the default build and the 18 tests left hit every cover point
  of that build; the line coverage of the two-pipeline build (`make
  coverage_top2`), which more than doubled the run time of each of its
  tests; and the six long GF(256) top-level tests (`make
  test_top256_long`), about 30 minutes of CPU. The GF(256) replays of `make
  sim` and the accuracy runs are outside CI too. The coverage step and its
  cover-point checks pass on the runs that remain in CI. The decode-only
  cycles, depths and staging cycles of the default build are therefore
  measured outside CI, and the throughput test of the default build stays in
  it.
- `nbl_core` copies the read latency of `nbl_perm` into its own
  `PERM_RD_LAT`, because neither Verilator nor slang takes a parameter of a
  submodule by hierarchical name, and an assertion in `nbl_core` checks that
  the two agree.
- The netlist of the default build is compared with release 1.1 by cells,
  flop bits and SRAM bits only (section Measured results). The units of the
  decode core gained logic that the default build elaborates as constants,
  and synthesis maps some units of the default build to a few hundred cells
  more or fewer than before. No equivalence check of the whole default block
  was run; `nbl_perm_mul` alone was proved equivalent with Yosys.

- The front end of the two-pipeline build stages one beat in 16 cycles, so
  it starts a decode only about every 9,900 cycles. Decodes shorter than
  about 19,800 cycles, such as early-terminated ones, are paced by the front
  end, and two pipelines then give less than twice one pipeline.
- The two-pipeline build holds 694,752 bits of SRAM, above the 380,000 bits
  of the requirements, which the plan applies to the one-pipeline build.
  Each core keeps its own APP, check-state, edge and channel-decision RAMs.
- With two pipelines the longest stage has 1.660 ns of logic in `nbl_perm`
  and 1.619 ns in `nbl_vnu`, over the budget of about 1.6 ns, with +0.637 ns
  of slack in `make synth SYN_PIPES=2`.
- The host proof at PIPES = 2 runs with a job table of 4, not the 8 that the
  block builds, and the harness argues why that covers the logic. A proof at
  8 did not close its induction in 20 minutes and was stopped, so the depth
  of 8 is checked by `make test_host` and `make test_host_fv` only. The
  progress bound is 32 cycles at PIPES = 2, as at PIPES = 1, proved with
  invariants of fair channels. With channels that answer within 2 cycles the
  two cores never run decodes at once, so task `progress2slow` lets a core
  hold its done report for up to 10 cycles and proves 47 cycles with a
  younger decode finishing first. Its bound is proved for that one hold
  time only, and the counterexample at 46 was not replayed from reset.
- The fair run 2-8-1 of `make test_host_fv` never runs two decodes at once,
  which `fair_one_running` proves. The free run 2-8-0 and the slow-core run
  2-8-1-10-47 count both finish orders and fail without either (9, 58 and 6
  and 57, 30 and 19 for older first, younger first and together at seed 1).
  The counts depend on the seed, and the free run fails at seed 2 for want
  of a marked overtake, as it did before these counts were added. CI runs
  seed 1.
- A failed job taking no core is shown at the ports only indirectly (no
  output write, the next job stages at once, records in order). No
  top-level test reads the `PIPES` register in the one-pipeline build,
  which `make test_host` checks.
- In the one-pipeline build a job that takes no core (an encode or a failed
  job) now passes execute as soon as it is staged rather than after the
  decode ahead of it finishes. Its completion still waits for every older
  job, and the figures of release 1.0 are unchanged.

- A review of the shared lane on the design chapter alone found six faults
  and nine undefined rules (rows 26 to 32 of the design review). All are now
  answered in the chapter. For the four faults that concerned the design
  (the write cycles of the one-port RAMs at P2 = 19, the channel-decision RAM
  shared by the init and `nbl_out`, the drain at max_iter and the end of the
  init) the RTL already kept a safe rule. They are checked by simulation
  assertions and shown reached by cover points of `make test_top`, and no
  formal proof covers them. The review named four of the nine rules, and the
  other five were taken from what the chapter left open, so they need not be
  the five that the review meant.
- A review of the field copies in the lanes and `nbl_perm` on the design
  chapter alone (rows 33 to 42 of the design review) found ten faults and
  several undefined rules. Two do not apply to the RTL as built (output
  reads bypass `nbl_perm`, and the output's field cannot take the next job's
  field), and the chapter now states how the copies load, reset and stay
  apart in synthesis. Read against the RTL, a failed job passing execute
  as a bubble cannot reload the output's field, and `nbl_out` under
  backpressure masks with the field of the decode whose rows it reads.
  Simulation assertions state both rules and the top-level test
  `bubble_field_change` reaches them, and each unit now also asserts that
  its copy stays unchanged while it holds work. No formal proof covers
  these rules, and no netlist check counts the copies.
- The shared lane takes decode vectors in cycles of one parity only, because
  one recovery circuit serves both messages of a vector. The slot schedule
  keeps that parity, and an assertion in `nbl_vnu` checks it in simulation
  only.
- Sharing the multipliers and rotators of `nbl_perm` between reads and writes
  (5,653 um2 against 9,898) needs an odd lane latency, and the shared lane has
  12 cycles, so `nbl_perm` keeps separate read and write paths.
- A review of the code-slot storage and the DMA buffers on the design chapter
  alone (rows 43 to 51 of the design review) found seven faults and several
  undefined rules. One was a fault of the RTL as well: after an error in a
  combining decode, the failed job went on reading and wrote its HARQ buffer
  with strobes set. The new top-level test `axi_err_wstrb` showed it, and
  the fix stops every stream of the job within cycles. Three rows needed no
  change to the RTL (an existing refusal, an existing rule, bursts of one
  beat), and the chapter now states the W order only in part (row 51).
- The synthesis figures of `nbl_ratemat` synthesized alone were taken before
  its shared modules were factored out and before the abort change, and
  those of `nbl_ctrl` before its split into three modules. Their figures
  inside the whole block are current.
- `nbl_cnu` (one lane) was laid out at a commit that was not
  recorded, before the code-slot, DMA, width and abort changes, and not
  again on the RTL of release 1.0. Since 0adefb0 only the names of its widths
  changed. `nbl_app` was laid out on 0adefb0, whose `nbl_app` is that of the
  release, and every other unit on the RTL of release 1.0. All layouts repair hold
  to 20 ps, and `nbl_app` passes with its macros placed as an array by
  `syn/app_macros.tcl`; its detailed routing takes 14.15 GB of memory with
  two threads.
- `nbl_vnu` (one lane at GF_PMAX 5), `nbl_perm` (LANES 4, GF_PMAX 5),
  `nbl_dma` (2-beat read buffers) and `nbl_host` (two slots of 48 entries)
  pass layout only at reduced builds, which `make test_vnu`, `make
  test_core`, `make test_app`, `make test_dma` and `make test_host` run. At
  full size each is past 40,000 cells, the size up to which units are laid
  out here (design chapter, section Reduced builds), and none was laid out at
  full size.
- `nbl_host` grew by 2,150 um2 (to 10,539 alone) with the slot storage and
  its two read ports, while `nbl_code` shrank by 4,798 um2 and the select in
  `nbl_top` went. Dropping the block-row field of a stored entry would save
  part of the storage, and has not been built.
- `make gate_reset` and `make gate_test` pass on the netlist of the release
  RTL, and the decode and encode print the same events at the same times,
  bus cover counts and cycle count as the same test on the RTL. The gate-level
  decode and encode are one test on the smallest code; the other tests do
  not run at gate level.
  The first reset runs failed only because Icarus Verilog 13.0
  returns 1 from `$isunknown` of a wide AND that is all 0, and the testbench
  now avoids that call. The decode and encode run in Verilator with flop
  models written from the Liberty functions, because Verilator runs the
  platform's flop models out of order (see the design chapter, section
  Gate-level simulation).
- Inside the block the longest stage has 1.617 ns of logic, in `nbl_perm`,
  0.017 ns over the budget of about 1.6 ns, with +0.669 ns of slack.
- With one punctured block column the fixed point as specified is 0.260 dB
  from floating point at FER 1e-2 (5,000 frames per point), within the
  0.3 dB target by 0.04 dB. A model option (erased-edge basis with
  regenerated punctured messages) reached a gap of 0.12 dB with 3,000 frames
  per point and no added SRAM, but needs RTL changes that have not been made
  (model chapter, section Punctured and shortened decoding).
- The basis latency is 44 cycles on the default code, but up to 57 cycles in
  `make test_core` on codes with rows of degree 8 or less (core_g32_z8_r2 at
  LANES = 4, the Z = 21 cases), whose rows give the basis constructor less
  than its 37 busy cycles per row, so a row waits. The specification allows
  such rows to stall the lane.
- The `make sim` replay is faster only in wall time. Its runs use about as
  much CPU as one run did (7 s per frame over the 200 frames), because the
  design's evaluation takes about 85% of it (`perf record` of the replay
  build), and it shortens only as far as free cores allow. A build with
  Verilator's `--threads 4` ran more than ten times slower on the shared
  machine. Verilator's `-O3`, alone or with an `-O2` runtime library and a
  finer `--output-split`, saved about 4% of CPU in runs side by side with the
  present build, which is within the noise of the machine, so neither is
  used. Functions that hold about 7% of the CPU (the evaluation loop and a
  few of the design's sequential blocks) share the files of the test
  coroutines, which `dv/tb/top/tb_compile.sh` compiles at `-O0`.
- Two new top-level tests reach a review finding only in part: no code of the
  model's family has an init row of a single symbol, and a layer-hazard stall
  cannot be seen at the ports.
- Flops dominate the area: the block holds about 92,000 flop bits.
- Coverage is measured over the top-level runs only; the unit tests are not
  merged into it.
- The DMA proof is bounded (depth 20 and 22) and sets the read limit to 3.
  The test plan explains why this covers the logic built at 8, and 8 itself
  is checked by simulation only. The host proof leaves out the code slots,
  register reads and the interrupt, and its helper invariants name internal
  signals of `nbl_host_jobs`, `nbl_host_fetch` and `nbl_host_regs`.
- One mutant (M17) is waived as equivalent by reasoning. Neither eqy nor
  `dv/mutants/equiv.sh` (abc pdr on the changed module alone) decided it.
  M15, waived before, and M08 left the table when the edge orders of
  `nbl_code` became one bit per entry, and M41 and M42 were drawn in their
  place. Rows M19 and M32 were retired because their lines left the lane, and
  of the six rows drawn in their place three did not build and one (M35) is
  a row proved equivalent by `dv/mutants/equiv.sh`, so M36 and M38 were drawn
  beside it. M39 was drawn when M14 was taken for a row whose line had gone,
  and stays as a later draw after M14 was followed to its renamed line. Each
  row's test is the shortest test found to kill it. M43 to M52 were drawn on
  the lines of the host and output units that the second pipeline changed,
  and M47 and M51 did not build and stay as comments. Every line drawn also
  acts with one pipeline, so each row is killed by a one-pipeline build. M36
  was retired when the GF(256) changes of `nbl_rsel` removed its line, M53
  drawn in its place (seed 13) did not build, and M54 (seed 14) replaces it.
  Of the rows M55 to M78, drawn on the lines that the GF(256) build changed,
  ten are killed, twelve are rows proved equivalent by `dv/mutants/equiv.sh`,
  and two did not build and stay as comments. Two of these proofs hold only
  for the legal fields, tied one at a time: M58 for fields 4 to 6 and M60 for
  fields 4 to 8 held over the two cycles of the multiply. The one GF(256) row
  of `nbl_vec_pack` (M58) is equivalent, the `BUILD` register of
  `nbl_host_regs` offers no line to the operators, and the count stage of
  `nbl_ctrl_out` keeps one killed control row (M74) on its prefix chain,
  because its changed data lines are loop bounds proved equivalent. `make
  mutants` reruns the proof of every equivalent row and counts it only when
  the proof succeeds. The proofs of M57 (about 7 minutes of one core) and M60
  (about 4 minutes) are too slow for CI, so `make mutants` reports them as
  proved outside CI with their last measured time, and `make mutants
  MUTANT_PROOFS=all` runs them. The other eleven proofs add about 100 s on
  2 cores. Rows whose text occurs more than once in their file (M35, M71,
  M73, M76, M77, M78) are followed to moved lines by hand, because the rule
  that takes the nearest line with the same text could pick another loop.
- The changed lines of `nbl_top` (core select, init core and output rows)
  carry no mutant row, because no unit test reaches them and a top-level
  build costs about 12 minutes of CPU. A probe changed the core compare of
  the hold release in `nbl_out` and was killed by the top-level test
  `dispatch_beside_output` at PIPES = 2. `nbl_out` is unit-tested at
  PIPES = 1 only, so its hold for each core is checked by the top-level
  tests of the two-pipeline build alone.
- The host testbench reads `exec_runs` inside `nbl_host_jobs` to know that
  a decode waits at execute, because it does not model the timing ahead of
  execute. Its check of the offer is therefore white-box.
- `axi_err_wstrb` holds W from the AR of the failing read, or the last beat
  of the failing write, until 4 cycles after the error, with responses at
  least 100 cycles late, so that every write client has a claimed burst
  behind its full W queue when the error comes. It reaches its case, a write
  beat with WSTRB clear after the error, and passes at seeds 1 to 20. Before
  the hold it missed the case at seeds 1, 5 and 11, where the HARQ
  write-back kept pace with W and had all of its one claimed burst in the W
  queue. The abort bounds are checked by simulation assertions only, and no
  formal property covers them.
- After an error, a failed staging job still takes one cycle per remaining
  beat of its longest stream before it reports, without bus traffic, and the
  encoder walks through the zero beats of a failed information read until
  its request ends.
- One write client with its one-burst buffer moves at least 0.45 beats per
  cycle on a free bus, far above the need of every client, and all clients
  together at least 0.95.
- A descriptor-fetch error has no tag, so the block fetches the same
  descriptor again after the error is cleared rather than completing it.
- The core testbench reads internal signals of `nbl_ctrl` and `nbl_code` by
  hierarchical name for its stall and depth figures.
- `duplicates` finds 390 pairs of repeated code in `rtl/`, 339 of them by
  shape alone and 279 of those boilerplate (286 before the code-slot, DMA,
  split and width changes). The largest share port lists and assertion
  shapes, such as the handshakes of `nbl_enc` and `nbl_ratemat` and the
  window fields of `nbl_ctrl` and `nbl_ctrl_issue`.
- `make sim` splits its frames into runs by `nproc` unless `SIM_RUN_FRAMES`
  is given, so the bus timing of a frame differs between machines. The
  decode results do not.
- The encoder keeps four entries in flight or buffered where three would do,
  because the range check of `nbl_fifo` is constant at depth 3 and `make lint`
  rejects it.
- At GF_PMAX 5 the unit testbenches `tb_vnu` and `tb_rsel` connect 6-bit
  signals to ports that are now 5 bits wide. Their builds suppress lint
  warnings, and they pass.
