# Kamsack-LDPC

Kamsack-LDPC is a non-binary quasi-cyclic LDPC codec in SystemVerilog. It
pairs a layered relaxed Min-max decoder with a systematic encoder for codes of
up to 1,512 symbols over GF(16), GF(32) and GF(64), loaded at run time.
Firmware places descriptors in a ring in host memory. The block moves data
over a 128-bit AXI4 master, writes completions in order to a second ring and
has its registers on AXI4-Lite. It runs on one 400 MHz clock in the ASAP7
flow. Two builds extend it, one with a second decode pipeline
(`CFG.PIPES = 2`) and one for GF(256) (`CFG_GF256`).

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

This is release 1.2, and the `ID` register reads 0x4E424C12. The release
holds the default build, the build with two decode pipelines and the GF(256)
build. The majority-logic mode for cyclic codes, the feature of release
1.3, is specified in the design, interface and algorithm chapters and built
in the reference model (`make accuracy ACC_CODE=eg63` or `eg255`). None of
its RTL is in the block yet.

## Features

- Layered relaxed Min-max decoding with a minimum basis per check row and early termination on the on-the-fly syndrome, bit-exact with the Python reference model on every test frame.
- Systematic encoding by GF multiply-accumulate and forward substitution.
- Four code slots with shadowing, loaded at run time. A load into a slot that a queued job uses is refused with BAD_CODE.
- Depuncturing, deshortening and saturating HARQ combining, with the combined LLRs written back for the next attempt.
- AXI4 bursts with up to 8 reads outstanding and unaligned buffers, staging of the next job during a decode, and errors that end only the current job.
- One configuration struct: LANES 2, 4 or 8, NM 8, 12, 16 or 24, GF_PMAX 5, 6 or 8, PIPES 1 or 2, and the code slots. The `PIPES` (0x070) and `BUILD` (0x074) registers give the build to firmware.
- Two decode pipelines (`CFG.PIPES = 2`), each with its own code port, memories and lanes, with completions kept in job order.
- GF(256) build with NM = 24, which also takes GF(128). A GF(256) code submitted to a GF(64) build is refused with BAD_CODE.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, listed in compile order by `rtl/nbl.f` |
| `include/nbl_regs.h` | the register header for software |
| `doc/` | the specification in reStructuredText, with the ports and registers in `doc/interface.rst` |
| `dv/model/` | the Python reference model (`nblmodel`) |
| `dv/tests/cases/` | test inputs and expected outputs written by the model |
| `dv/tb/`, `dv/bfm/` | unit, top-level and gate-level (`dv/tb/gate/`) testbenches, bus-functional models |
| `dv/mutants/` | the mutant table and its scripts |
| `dv/lint/`, `dv/cov/` | the lint wrapper of the other builds and the Verible flags, the coverage report |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration, synthesis and layout set-up, RAM wrappers on ASAP7 macros (`syn/asap7`) |

## Building and testing

You need Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys with Yices and Bitwuzla, and Python 3.11 with the packages of
`dv/model/requirements.txt` (ccache shortens the mutant builds). `make synth`
and `make pnr` need the OpenROAD flow with ASAP7 in `FLOW_HOME` and `openroad`,
and `make gate_reset` needs Icarus Verilog. CI runs `.ci/run`, which calls
`make ci`. Synthesis, layout, gate level, accuracy, replays and the `_long`
targets run outside CI. Builds are written as LANES-NM-GF_PMAX.

| target | what it does |
|---|---|
| `make all` | the default goal, `make lint`, `make test` and `make elab` |
| `make ci` | runs `make test`, `make coverage` and `make mutants` in turn, with `make formal`, `make lint` and `make elab` alongside |
| `make lint` | Verilator `-Wall` and slang on every unit top and on the builds of `LINT_BUILDS`, and the Verible format check of every SystemVerilog file |
| `make elab` | Yosys `read_slang` on `nbl_top` at one and two pipelines and at GF(256), and a refused build of two pipelines at GF_PMAX 8 |
| `make test` | every test that CI runs: the unit and bus-model tests, `make test_top`, `make test_top2_ci`, `make test_top256_ci` and the model tests |
| `make test_long` | the tests that CI leaves out, each in a build folder of its own (the five `_long` targets) |
| `make test_full` | `make test`, then `make test_long` |
| `make test_top` | the 31 top-level tests of the default build in parallel, with line coverage |
| `make test_top2` | all 40 top-level tests of the two-pipeline build |
| `make test_top2_ci` | the 20 of them that CI runs, which must hit every cover point of that build |
| `make test_top2_long` | the other 20, which CI runs on the default build only |
| `make test_top256` | all 13 top-level tests of the GF(256) build, with line coverage |
| `make test_top256_ci` | the 7 short GF(256) tests that CI runs |
| `make test_top256_long` | the 6 long GF(256) tests |
| `make test_core` | the decode core against the model at 4-16-5, 2-8-6, 8-12-5 and 2-24-8 |
| `make test_core_long` | the core test at 8-16-6, 8-24-8 and 4-24-8 |
| `make test_stage` | rate matching, HARQ, `nbl_symllr`, `nbl_enc` and `nbl_out` at 4-8-6 and 2-12-5 |
| `make test_stage_long` | the staging test at 8-16-6, 8-24-8 and 4-24-8 with its long cases |
| `make test_stage_nm24` | the staging test of the GF(256) build on its full list |
| `make test_units_long` | `make test_app` and `make test_vnu` at 4-24-8 |
| `make test_app` | `nbl_app` and `nbl_perm` at eight builds |
| `make test_cnu` | `nbl_cnu` at NM-GF_PMAX 16-6, 12-5, 8-6 and 24-8 |
| `make test_vnu` | one `nbl_vnu` lane and `nbl_rsel` at their builds |
| `make test_dma` | the `nbl_dma` benches, including the layout build and the proof harness |
| `make test_host` | `nbl_host` at seven builds, one and two pipelines |
| `make test_bfm` | self-test of the bus-functional models |
| `make test_model` | pytest of the reference model |
| `make coverage` | line and branch coverage of the top-level runs of the default and GF(256) builds, one report each |
| `make coverage_top2` | the 40 two-pipeline tests on a build with line coverage, and their report |
| `make formal` | every SymbiYosys proof, then `make test_host_fv` |
| `make formal_basis` | linear independence of the minimum basis at GF(8) |
| `make formal_dma` | the DMA beat accounting and read limit (bounded) |
| `make formal_host` | ring order and progress of the host with one and two cores |
| `make test_host_fv` | the properties of the host proof as assertions in Verilator, with random stimulus |
| `make mutants` | every mutant row against its test, and the proofs of the equivalent rows (`MUTANT_PROOFS=all` adds M57 and M60) |
| `make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7` | replays frames that the model makes and prints the frames bit-exact, the FER and the undetected errors |
| `make accuracy` | fixed point against floating point, 5,000 frames per point, on `ACC_CODE` |
| `make cases` | regenerates `dv/tests/cases` from the model |
| `make synth` | synthesis to ASAP7, then reset trees and timing at the slow corner in OpenROAD (`SYN_TOP`, `SYN_PIPES`, `SYN_LANES`, `SYN_NM`, `SYN_GF_PMAX`) |
| `make pnr PNR_TOP=<unit>` | layout of one unit at the WC and BC corners (`PNR_` variables set a reduced build) |
| `make pnr_synth PNR_TOP=<unit>` | the synthesis step of `make pnr` alone, which prints the cells of a layout build |
| `make pnr_report` | reads the reports of a layout again |
| `make pnr_rams` | the RAM wrappers tiled from ASAP7 macros against plain arrays |
| `make eqy_release EQY_TOP=<unit>` | proves a unit's netlist equal to that of release 1.1 (`EQY_GOLD`), or names the partitions that differ |
| `make gatesim` | `make gate_reset`, then `make gate_test`, on the netlist of `make synth` |
| `make gate_reset` | the netlist from X in Icarus, with every control output known after reset |
| `make gate_test` | one decode and one encode on the netlist in Verilator, compared with `make gate_rtl` |
| `make gate_rtl` | the same test on the RTL, the reference of the comparison |
| `make clean` | removes the build folder |

## Results

Cycle figures are at 10 iterations, without early termination or AXI stalls,
with the staging of the next job overlapped. The default code `g64_r56` is
GF(64), Z = 63, a 4 x 24 base with 90 circulants and 1,512 symbols at rate
5/6, and `g256_r56` has the same shape over GF(256). Units past 40,000 cells
are laid out at reduced builds that a test runs: `nbl_vnu` at GF_PMAX 5,
`nbl_perm` at LANES 4 and GF_PMAX 5, `nbl_dma` with 2-beat read buffers and
`nbl_host` with two slots of 48 entries (32 at PIPES = 2).

Default build (LANES = 8, NM = 16, GF_PMAX = 6):

| figure | result | target | measured by |
|---|---|---|---|
| cycles per codeword, default code | 30,423 in steady state, model 30,321 | at most 32,000 | `throughput` in `make test_top`, `nblmodel schedule --p1 16 --p2 19 --basis 44` |
| decode only, depths P1 and P2, basis latency | 30,475 cycles (3,047 per iteration), 16 and 19 cycles, 44 cycles | P1 at most 16, P2 at most 20, basis at most 44 | `make test_core_long` |
| APP init, and encode of the default code | 2 symbols per cycle (1,512 in 773 cycles), and 8,616 cycles | at least LANES/4 per cycle | `make test_stage_long` |
| DMA on a bus without stalls | 0.95 beats per cycle or more each way for all clients, 0.45 or more for one write client with a one-burst buffer | | `make test_dma` |
| reads outstanding at the AXI port | 8, reached in a combining decode | at most 8, and 8 reachable | `read_limit` in `make test_top` |
| whole block at 400 MHz, slow corner | 898,299 cells, 112,708 um2, 91,911 flop bits, 12 RAM macros, slack +0.721 ns, longest stage 1.584 ns of logic (`nbl_perm`) | slack 0 or more | `make synth` |
| reset release in the whole block, slow corner | recovery slack +2.122 ns (`nbl_cnu`), removal slack +0.113 ns (glue), reset at the unit ports 0.103 to 0.188 ns after the clock | slack 0 or more, ports within the reset budget | `make synth` |
| one `nbl_vnu` lane | 51,436 cells, 6,298 um2, 3,360 flop bits, slack +0.822 ns | goal 7,000 um2 | `make synth SYN_TOP=nbl_vnu` |
| area by unit inside the block | `nbl_vnu` 45,027 um2 (8 lanes), `nbl_cnu` 29,394 (8 lanes), `nbl_host` 10,513, `nbl_perm` 9,373, `nbl_dma` 6,250, glue 4,216, `nbl_ctrl` 2,745, `nbl_code` 2,397, `nbl_symllr` 1,265, `nbl_enc` 811, `nbl_ratemat` 439, `nbl_out` 234, `nbl_app` 45 | least area | `make synth` |
| layout of every unit, WC and BC | all pass with 0 DRC and 0 unrouted nets, worst setup +348.6 ps (`nbl_vnu`), worst hold +9.3 ps (`nbl_ratemat`); `nbl_ctrl`, `nbl_ratemat`, `nbl_host`, `nbl_out` and `nbl_vnu` on the present RTL, the others on release 1.0 RTL (`nbl_cnu` on earlier RTL) | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=<unit>` |
| reset release in the layouts with the reset budget, WC and BC | `nbl_ctrl`, `nbl_ratemat`, `nbl_host` and `nbl_out` pass, worst recovery +1,018.4 ps and worst removal +24.5 ps | recovery and removal slack 0 or more | `make pnr PNR_TOP=<unit>` |
| default-build netlists of the other eight laid-out units | equal to release 1.1, every partition proved | equal, or laid out again | `make eqy_release EQY_TOP=<unit>` |
| netlist from X | every valid, ready and `irq` output known after reset | control outputs known | `make gate_reset` |
| netlist decode and encode of `g16_z8_r1` | both match the model, 1,941 cycles, the same 32 lines as the RTL | jobs as in RTL | `make gate_test` |
| SRAM | 374,592 bits in 12 RAM wrappers | at most 380,000 bits | `make synth` (`ram_lib` line) |
| Eb/N0 gap to floating point at FER 1e-2 | 0.043 dB, 0.260 dB with one punctured block column, 0.056 dB with 40 shortened symbols | at most 0.3 dB | `make accuracy`, with `ACC_OPTIONS="--punct 1"` or `"--short 40"` |
| replay of 200 frames at 3.5 dB | all bit-exact with the model, FER 0.68 for both, no undetected error | bit-exact on every frame | `make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7` |
| line and branch coverage of the 31 runs | 97.6% and 96.1% | 90% | `make coverage` |

Build with two decode pipelines (`CFG.PIPES = 2`), default code:

| figure | result | target | measured by |
|---|---|---|---|
| cycles per codeword | 15,251.5 in steady state, model 15,185 | at most 16,000, within 2% of the model | `throughput2` in `make test_top2` |
| whole block at 400 MHz, slow corner | 1,675,993 cells, 209,517 um2, 164,734 flop bits, 23 RAM macros, slack +0.690 ns, longest stage 1.595 ns of logic (`nbl_perm`) | slack 0 or more | `make synth SYN_PIPES=2` |
| reset release in the whole block, slow corner | recovery slack +2.113 ns (`nbl_cnu`), removal slack +0.121 ns (glue), reset at the unit ports 0.110 to 0.198 ns after the clock | slack 0 or more, ports within the reset budget | `make synth SYN_PIPES=2` |
| area by unit inside the block | `nbl_vnu` 90,937 um2 (16 lanes), `nbl_cnu` 58,722 (16 lanes), `nbl_perm` 18,921 (2), `nbl_host` 12,674, glue 8,832, `nbl_dma` 6,250, `nbl_ctrl` 5,542 (2), `nbl_code` 4,795 (2), `nbl_symllr` 1,269, `nbl_enc` 807, `nbl_ratemat` 439, `nbl_out` 240, `nbl_app` 91 (2) | least area | `make synth SYN_PIPES=2` |
| SRAM | 694,752 bits in 23 RAM wrappers | the 380,000 bits apply to the one-pipeline build | `make synth SYN_PIPES=2` (`ram_lib` line) |
| top-level tests | all 40 pass | every test passes | `make test_top2` |
| line and branch coverage of the 38 runs of release 1.2 | 97.7% and 96.1%, on release 1.2 RTL | 90% | `make coverage_top2` |
| job table | 8 jobs, at least PIPES + 3 | | `make test_host` |
| host proofs with two cores | `order2`, `progress2` and `progress2slow` pass (k-induction at depths 3, 32 and 47) | | `make formal_host` |
| layouts of `nbl_host` (two slots of 32 entries) and `nbl_out` | both pass, worst setup +872.0 ps, worst hold +17.7 ps; `nbl_host` on the present RTL with recovery +932.4 ps and removal +76.2 ps, `nbl_out` on earlier RTL | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=<unit> PNR_PIPES=2` |
| netlist from X | every valid, ready and `irq` output known after reset | control outputs known | `make gate_reset GATE_PIPES=2` |
| netlist decode and encode of `g16_z8_r1` | both match the model, 1,936 cycles, the same 32 lines as the RTL | jobs as in RTL | `make gate_test GATE_PIPES=2` |

GF(256) build (`CFG_GF256`, with LANES = 8, NM = 24 and GF_PMAX = 8):

| figure | result | target | measured by |
|---|---|---|---|
| cycles per codeword | 31,383 on `g256_r56` (model 31,236), 30,752 on the default code (model 30,569) | at most 32,000, within 2% of the model | `throughput256`, `throughput256_g64` in `make test_top256` |
| decode only | 31,354 on `g256_r56`, 30,598 on the default code, 60,125 on `g256_r56` at LANES 4 (earlier RTL) | | `make test_core_long` |
| depths P1 and P2, basis latency | 21 and 24 cycles, 60 cycles at GF(256), 49 at GF(128) and 42 at GF(64) | | `make test_core`, `make test_cnu` |
| APP init, staging of 12,096 bit LLRs, encode | 2 symbols per cycle (1,512 in 773 to 775 cycles), 12,108 to 12,112 cycles, 8,615 to 8,619 cycles | at least LANES/4 per cycle | `make test_stage` |
| top-level tests | all 13 pass | every test passes | `make test_top256` |
| line and branch coverage of the 7 CI runs | 97.8% and 96.9% | 90% | `make coverage` |
| whole block at 400 MHz, slow corner | 3,253,569 cells, 406,155 um2, 301,363 flop bits, 12 RAM macros, slack +0.567 ns (`nbl_vnu`), on release 1.2 RTL | slack 0 or more, and +0.6 ns while its lanes are not laid out | `make synth SYN_GF_PMAX=8 SYN_NM=24` |
| whole block at LANES 2 | 952,841 cells, 119,790 um2, 95,705 flop bits, slack +0.565 ns (`nbl_vnu`), recovery slack +2.114 ns, removal slack +0.093 ns, reset at the unit ports 0.114 to 0.166 ns | slack 0 or more, ports within the reset budget | `make synth SYN_LANES=2 SYN_NM=24 SYN_GF_PMAX=8` |
| one `nbl_vnu` lane | 259,034 cells, 31,914 um2, 18,674 flop bits, slack +0.619 ns | goal 32,000 um2 | `make synth SYN_TOP=nbl_vnu SYN_GF_PMAX=8 SYN_NM=24` |
| layouts of the changed units | `nbl_out`, `nbl_enc`, `nbl_code`, `nbl_symllr`, `nbl_ctrl`, `nbl_host` and `nbl_app` pass, worst setup +519.0 ps, worst hold +11.2 ps; `nbl_ctrl` and `nbl_host` on the present RTL with worst recovery +937.5 ps and worst removal +39.2 ps, the others on release 1.2 RTL | every net routed, no DRC violation, slack 0 or more | `make pnr PNR_TOP=<unit> PNR_GF_PMAX=8 PNR_NM=24` |
| LANES 2 netlist from X | every valid, ready and `irq` output known after reset | control outputs known | `make gate_reset GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8` |
| LANES 2 netlist decode and encode of `g256_z8_r1` | both match the model, 4,725 cycles, the same 43 lines as the RTL | jobs as in RTL | `make gate_test GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8` |
| SRAM | 788,312 bits in 12 RAM wrappers | the 380,000 bits apply to the default build | `make synth SYN_GF_PMAX=8 SYN_NM=24` (`ram_lib` line) |
| Eb/N0 gap to floating point at FER 1e-2 | 0.060 dB on `g256_r56`, 0.053 dB on `g128_r56` | at most 0.3 dB | `make accuracy ACC_CODE=g256_r56`, `make accuracy ACC_CODE=g128_r56` |
| the same, `g256_r56` with one punctured block column | 0.338 dB | at most 0.3 dB | `make accuracy ACC_CODE=g256_r56 ACC_OPTIONS="--punct 1"` |
| replay of 200 frames of `g256_r56` at 3.75 dB | all bit-exact with the model, FER 0.41 for both, no undetected error | bit-exact on every frame | `make sim TEST=awgn_decode CODE=g256_r56 EBN0=3.75 FRAMES=200 SEED=7` |

Checks over every build:

| figure | result | target | measured by |
|---|---|---|---|
| mutant rows | 48 killed by their tests, 13 proved equivalent (M57 and M60 outside CI), M17 waived | every row killed or proved, at most 2 waived | `make mutants` |
| CI wall time | 75 minutes on 2 cores, 20 minutes on 8 cores | at most 30 minutes on 8 cores, under 90 on 2 | `.ci/run` (`make ci`) |

The design, model and verification chapters give the conditions of each figure.

## Memory

Every SRAM sits behind a RAM wrapper, sized for the largest code. An entry
gives words x bits of one wrapper, then the bits of all its copies. The target
of 380,000 bits applies to the default build. Code slots, trellis tables,
pending marks, FIFOs and DMA buffers are flops (design chapter).

| RAM wrapper | copies | default build | PIPES = 2 | GF(256) build |
|---|---|---|---|---|
| APP bank (`nbl_app`, `nbl_ram_2p`) | 8 per core | 189 x 158, 238,896 | 189 x 158, 477,792 | 189 x 399, 603,288 |
| check state (`nbl_core`, `nbl_ram_1p`) | 1 per core | 32 x 1,176, 37,632 | 32 x 1,176, 75,264 | 32 x 1,696, 54,272 |
| edge decisions (`nbl_core`, `nbl_ram_1p`) | 1 per core | 720 x 48, 34,560 | 720 x 48, 69,120 | 720 x 64, 46,080 |
| channel decisions (`nbl_core`, `nbl_ram_1p`) | 1 per core | 189 x 48, 9,072 | 189 x 48, 18,144 | 189 x 64, 12,096 |
| staging (`nbl_ratemat`, `nbl_ram_1p`) | 1 | 756 x 72, 54,432 | 756 x 72, 54,432 | 756 x 96, 72,576 |
| total | | 12 wrappers, 374,592 bits | 23 wrappers, 694,752 bits | 12 wrappers, 788,312 bits |

## Known issues

Each line is a missed target, a skipped or weakened check, or a weakness.

- The layouts of `nbl_app`, `nbl_cnu`, `nbl_code`, `nbl_dma`, `nbl_enc`, `nbl_perm`, `nbl_symllr` and `nbl_vnu`, those of the GF(256) build but `nbl_ctrl` and `nbl_host`, and that of `nbl_out` at PIPES = 2 ran with a false path on the `rst_n` of the unit, so they time no recovery or removal.
- The reset tree of the whole-block timing is built on the unplaced netlist, without wire load, so its delays are lower than those of a placed tree.
- The timing step of `make synth` with its reset trees has not been run on the full GF(256) block, whose memory in OpenROAD is not known (9.4 GB at PIPES = 2, 5.5 GB for the GF(256) block at LANES 2).
- The synthesis of the full GF(256) block ran on release 1.2 RTL, before the changes to `nbl_ctrl_issue`, `nbl_ratemat` and `nbl_host_slots`, because it was not run again; its LANES 2 block was.
- The flow's repair closes removal but not always recovery: a recovery violation of -122.5 ps made by hand on `nbl_out` was repaired to -16.1 ps only.
- Block rows of degree 1 are tested at GF(64) on the default, LANES 2 and two-pipeline builds, not on the GF(256) build.
- The release of a claimed check-node row before its handover relies on DELAY plus the handover being shorter than 2 + P1 cycles, which only a simulation assertion checks.
- `axi_err_stage_next` caught the stale staging walk at 46 of 48 seeds, so a fault of that kind can pass one seed.
- The 1 x 2 code of one entry runs on one slot in the core test, because its walk is too short for the test's check that a slot's derivation meets the walk.
- Three orders of a commit are reasoned about but not tested: a job whose record is written in the commit cycle, a job that enters the table in that cycle, and a reset while a commit waits.
- The GF(256) block has +0.567 ns of slack, 33 ps short of the +0.6 ns it must carry, because three `nbl_vnu` stages lack a register each.
- The full `nbl_app` array at GF_PMAX 8 has no layout, because its detailed routing outgrew the machine. It is laid out at LANES 2.
- `nbl_vnu`, `nbl_cnu` and `nbl_perm` are not laid out at GF_PMAX 8, because they are past what a 24 GB machine routes.
- With one punctured block column of `g256_r56` the fixed point is 0.338 dB from floating point, a miss of 0.038 dB, so that `make accuracy` command fails.
- The gate-level checks of the GF(256) build run at LANES 2, because the full netlist outgrows a 24 GB machine in Icarus and Verilator.
- The two-pipeline and GF(256) builds hold 694,752 and 788,312 bits of SRAM, above the 380,000 bits of the requirements, which apply to the default build.
- Coverage counts the top-level runs only, at GF(256) the 7 runs of `make test_top256_ci`. Unit tests and the long GF(256) runs are not merged.
- CI leaves out the tests of `make test_long` to keep its 2-core time. Each passes under its own target on the present RTL.
- `make gate_test` has not been run on a netlist since the firmware tasks of the top-level testbench became the methods of one object; `make gate_rtl` passes on that testbench with the same 1,941 cycles.
- The equivalence checks against release 1.1 cover the default build of each unit, not the reduced builds that are laid out.
- The two-pipeline front end stages one beat in 16 cycles. It paces decodes shorter than about 19,800 cycles, which gain less than twice.
- The mapping of unchanged units varies between whole-block runs by about 0.6% of their area, so the longest stage of the default block moved from 1.629 to 1.584 ns of logic (`nbl_perm`) with no change to its RTL, around the budget of about 1.6 ns.
- The two-pipeline layout of `nbl_out` ran on RTL before the GF(256) work, because only the default build and `nbl_host` were laid out again.
- The host proof at PIPES = 2 uses a job table of 4, not 8, because a proof at 8 did not close in 20 minutes.
- `progress2slow` proves its bound of 47 cycles for one hold time of 10 cycles only, and its counterexample at 46 was not replayed from reset.
- The free run 2-8-0 of `make test_host_fv` fails at seed 2 for want of a marked overtake. CI runs seed 1.
- A failed job that takes no core is seen at the ports only indirectly, and no top-level test reads `PIPES` in the one-pipeline build.
- The DMA proof is bounded (depths 20 and 22) at a read limit of 3. The limit of 8 is checked by simulation only.
- The host proof leaves out the code slots, register reads and the interrupt, and its helper invariants name internal signals.
- The rules of design review rows 26 to 32 are checked by simulation only, and five of their nine rules were inferred from the chapter.
- The field-copy rules of design review rows 33 to 42 are checked by simulation assertions only, and no netlist check counts the copies.
- The rule that decode vectors enter the shared lane in cycles of one parity is checked by a simulation assertion only.
- The abort bounds of a failed job are checked by simulation assertions only, with no formal property.
- The design chapter states the W order of design review row 51 only in part.
- `nbl_perm` keeps separate read and write paths, because sharing them (5,653 against 9,898 um2) needs an odd lane latency.
- `nbl_host` stores the block-row field of every slot entry. Dropping it would save storage, and has not been built.
- Flops dominate the area, with about 92,000 flop bits in the default block.
- The design chapter's figures of units synthesized alone predate later RTL changes, because only the whole block was synthesized again. The figures inside the block are current.
- The `nbl_cnu` layout ran at an unrecorded commit before the code-slot, DMA and width changes, and not on release 1.0 RTL.
- Only one decode and one encode of the smallest code run at gate level.
- With one punctured block column the default code is 0.260 dB from floating point, 0.04 dB inside the target. A model option reaching 0.12 dB needs RTL changes.
- The basis latency reaches 57 cycles on rows of degree 8 or less and 65 on rows of degree 1, where the specification lets the lane stall.
- No code of the model's family has an init row of a single symbol, and a layer-hazard stall cannot be seen at the ports.
- M17 is waived as equivalent by reasoning, because neither eqy nor `dv/mutants/equiv.sh` decided it.
- The proofs of mutants M57 and M60 are too slow for CI and run only with `MUTANT_PROOFS=all`.
- Mutant rows whose text occurs more than once in their file (M35, M71, M73, M76 to M78) are followed to moved lines by hand.
- The changed lines of `nbl_top` carry no mutant row, and `nbl_out` is unit-tested at PIPES = 1 only.
- The host testbench reads `exec_runs` inside `nbl_host_jobs` to check the offer, because it does not model the timing ahead of execute.
- The core testbench reads internal signals of `nbl_ctrl` and `nbl_code` for its stall and depth figures.
- At GF_PMAX 5, `tb_vnu` and `tb_rsel` connect 6-bit signals to 5-bit ports, and their builds suppress the lint warnings.
- A failed staging job takes a cycle per remaining beat before it reports, and the encoder walks the zero beats of a failed read.
- A descriptor-fetch error has no tag. The block fetches that descriptor again after the error is cleared instead of completing it.
- The encoder keeps four entries in flight where three would do, because lint rejects `nbl_fifo` at depth 3.
- `nbl_core` copies the read latency of `nbl_perm` (`PERM_RD_LAT`), because the tools take no submodule parameter by name.
- A `make sim` replay takes about 7 s of CPU per frame of the default code. Parallel runs shorten only its wall time.
- `make sim` splits frames into runs by `nproc` unless `SIM_RUN_FRAMES` is given. The bus timing of a frame then differs between machines.
- A scan before release 1.0 found 390 pairs of repeated code in `rtl/`, most of them port lists and assertion shapes.
