# Kamsack-LDPC

Kamsack-LDPC is a non-binary quasi-cyclic LDPC codec over GF(16), GF(32) and
GF(64) in SystemVerilog. It pairs a layered relaxed Min-max decoder with a
systematic encoder, takes descriptors from rings in host memory, moves data
over a 128-bit AXI4 master and has AXI4-Lite registers. Codes of up to 1,512
symbols are loaded at run time into four code slots.

```
 AXI4-Lite --> nbl_host --- registers, rings, job table, code slots, irq
                 |  ^ descriptors, completions
                 v  |
 AXI4 <------> nbl_dma --- read engine (8 bursts outstanding), write engine
                 |  ^ LLR and HARQ streams        ^ output, HARQ write-back,
                 v  |                             | codewords, completions
             nbl_ratemat --> staging RAM --+--> nbl_symllr --> APP init
                                           +--> nbl_enc --> codeword stream
 decode core (nbl_core):
   nbl_code --> nbl_ctrl --> nbl_app (LANES banks) <--> nbl_perm
                                <--> nbl_vnu x LANES <--> nbl_cnu x LANES
                check-state RAM, edge RAM, channel-decision RAM
```

## Status

Every unit is built and wired into `nbl_top`, and each has its own testbench
that compares it with the Python reference model. The decode core is bit-exact
with the model on every test frame. The top-level testbench runs jobs from
descriptor through DMA, staging, decode, output and completion, with random
bus latency, backpressure, errors and reset, and runs in CI. The own-edge rule
of basis recovery is the second value r_k of the specification, with which
the model comes within 0.051 dB of floating-point Min-max (see Measured
results). Each unit has been synthesized alone for ASAP7, but the whole block
has not been synthesized or laid out (see Known issues).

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
| `syn/` | elaboration check and synthesis set-up |
| `dv/lint/` | the wrapper that lints the supported builds other than the default |
| `dv/cov/` | the coverage report |

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and Bitwuzla, Python 3.11 with the packages in
`dv/model/requirements.txt`, and optionally ccache, which shortens the
mutant builds. The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make test`, `make coverage`, `make elab` and
`make mutants` in turn, with `make formal` alongside them. Other targets:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit top and on the builds 4-16-5, 2-8-6 and 8-12-5 (LANES-NM-GF_PMAX) |
| `make test` | every unit test, the top-level tests and the tests of the model |
| `make test_top` | the top-level tests alone, one build, each test a parallel run |
| `make coverage` | line and branch coverage of the RTL over the top-level runs, after `make test_top` |
| `make elab` | Yosys `read_slang`, no latch, loop, undriven or multiply driven net |
| `make formal` | every SymbiYosys proof and the Verilator run of the host proof's properties |
| `make mutants` | the mutants of the units whose tests pass |
| `make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7` | replays frames that the model makes through the top level |
| `make synth SYN_TOP=<unit>` | synthesis of one unit to ASAP7 and OpenSTA at the slow corner, outside CI |
| `make accuracy` | fixed point against floating point, outside CI |
| `make cases` | regenerates `dv/tests/cases` from the model |

## Measured results

Default build (LANES = 8, NM = 16, GF_PMAX = 6), default code g64_r56
(GF(64), Z = 63, 4 x 24 base, 90 circulants, 1,512 symbols).

| figure | result | requirement | measured by |
|---|---|---|---|
| cycles per codeword, 10 iterations, no early termination, no AXI stalls, staging overlapped | 30,291 (steady state, jobs 1 to 2 of 3) | at most 32,000 | top-level test `throughput` (`make test_top`) |
| decode only, last init row to done | 29,786 (2,978 per iteration) | | `make test_core` |
| model prediction at the measured depths | 30,197 per codeword | | `nblmodel schedule --p1 13 --p2 18 --basis 44` |
| phase-1 depth P1, APP read to check-node input | 13 cycles | at most 16 | `make test_core` |
| phase-2 depth P2, re-read to APP write | 18 cycles | at most 20 | `make test_core` |
| basis latency, last vector to check state | 44 cycles | at most 44 (first 40, see the design chapter) | `make test_cnu`, `make test_core` |
| channel vectors (APP init) | 2 symbols per cycle, 1,512 symbols in 769 cycles | at least LANES/4 per cycle | `make test_stage` |
| encode of the default code | 8,713 cycles | | `make test_stage` |
| DMA throughput, zero memory latency | 1 beat per cycle each direction | | `make test_dma` |
| worst setup slack at 400 MHz, slow corner, every unit synthesized alone | +0.533 ns (`nbl_symllr`, `nbl_vnu`) | 0 or more | `make synth SYN_TOP=<unit>` |
| longest stage logic in the decode core, slow corner | 1.754 ns (`nbl_vec_pack` in `nbl_vnu`) | about 1.6 ns | `make synth SYN_TOP=nbl_vnu` |
| standard-cell area of the units, 8 lanes, without the glue of `nbl_core` and `nbl_top` | 189,061 um2, 1,574,614 cells, 111,177 flop bits (see Known issues) | least area | `make synth SYN_TOP=<unit>` |
| DMA data flops (client buffers, queues, realignment) | 11,036 bits | | counted from the parameters of `nbl_dma` |
| Eb/N0 at FER 1e-2, floating-point Min-max | 3.741 dB | | `make accuracy ACC_MODELS=float` (at most 2,000 frames per point) |
| Eb/N0 at FER 1e-2, fixed point as specified | 3.792 dB, gap 0.051 dB | within 0.3 dB of floating point | `make accuracy ACC_MODELS=fixed` (at most 2,000 frames per point) |
| RTL line coverage over the top-level runs (Verilator line points) | 97.9% (3,182 of 3,251) | 90% | `make coverage` |
| RTL branch coverage over the top-level runs | 98.0% (1,354 of 1,382) | 90% | `make coverage` |

## Memory

| memory | organization | bits |
|---|---|---|
| APP | 8 banks x 189 words x 158 bits | 238,896 |
| check state | 32 words x 8 lanes x 147 bits | 37,632 |
| edge decisions | 720 words x 8 lanes x 6 bits | 34,560 |
| staging | 756 words x 72 bits | 54,432 |
| channel decisions | 189 words x 8 x 6 bits | 9,072 |
| total SRAM | | 374,592 |

The target is 380,000 bits. Arrays of 4,096 bits or fewer are flops. The
largest flop arrays are the four code slots and the shadow table (five tables
of 96 entries), the edge orders (3,840 bits), the pending marks (1,544), the
trellis tables and their snapshots (about 3,300 per lane) and the DMA data
registers (11,036 bits).

## Known issues

Each line is a missed target, a feature not yet complete, a test that fails
or a weakness found by a probe.

- The punctured point (punct_cols = 1, 4.25 dB) missed the accuracy target
  with every option measured (FER 0.685 with the second values r_k, before
  saturated sums were kept at SAT, against 0.065 for floating point). The
  specification as it stands has not been run there.
- The accuracy figures come from runs of at most 2,000 frames per point with a
  stop at 50 frame errors, not the required 5,000 frames per point.
- Two stages of `nbl_vec_pack` (in `nbl_vnu` and `nbl_symllr`) have 1.75 ns of
  logic at the slow corner, over the budget of about 1.6 ns, although every
  unit meets 400 MHz with positive slack. A second register stage would cost
  about 14,000 flops over 8 lanes. The comparison that keeps saturated sums at
  SAT in the phase-2 renormalization of `nbl_vnu` was added after the unit was
  synthesized and has not been timed.
- The whole block has not been synthesized (`make synth` was run unit by unit
  only, and the glue of `nbl_core` and `nbl_top` is untimed), and no layout
  (`make pnr`) exists. The synthesis figures of `nbl_dma` and `nbl_cnu` were
  taken before the DMA buffers were reduced and before the second-value pass
  was added to `nbl_basis`.
- Flops dominate the area: the units hold about 111,000 flop bits, 4,200 per
  VNU lane and 3,500 per CNU lane.
- Coverage is measured over the top-level runs only (see Measured results);
  the unit tests are not merged into it.
- The DMA reaches 5 reads outstanding in the top-level tests, not its limit
  of 8, which only `make test_dma` reaches. No top-level test sees a write
  beat with WSTRB clear after an error.
- The DMA proof is bounded (depth 20 and 22), takes about 15 minutes and
  proves the outstanding-read limit at 3, not 8. The host proof leaves out
  the code slots, register reads and the interrupt, and its helper invariants
  name internal signals of `nbl_host_jobs`, `nbl_host_fetch` and
  `nbl_host_regs`.
- Two mutants (M15, M17) are waived as equivalent by reasoning. eqy proved
  neither: M15's partitioning did not finish in 25 minutes, and M17's
  partitions start from states the design cannot reach.
- CI takes longer than its aim of half an hour: a full `make ci` on a clean
  clone took 74 minutes on an 8-core machine. Most of it is the top-level runs
  on the unoptimized coverage build (34 minutes from first start to last end)
  and the Verilator builds of the decode core for the test and its mutants.
- A descriptor-fetch error has no tag, so the block fetches the same
  descriptor again after the error is cleared rather than completing it.
- The core testbench reads internal signals of `nbl_ctrl` and `nbl_code` by
  hierarchical name for its stall and depth figures.
- `nbl_enc` reads the whole code-slot table through a wide multiplexer.
- Code is repeated between `nbl_enc` and `nbl_ratemat`, between `nbl_out`
  and `nbl_ratemat`, and between the DMA read and write engines, where one
  shared module could serve.
- The reference model does not implement HARQ combining. The combining tests
  of `nbl_ratemat` take the rule from the interface chapter.
