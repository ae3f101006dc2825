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
with the model on every test frame, and the top-level testbench runs jobs from
descriptor through DMA, staging, decode and completion. The decoder implements
the fixed-point algorithm exactly as the specification states it today, and
that algorithm misses the accuracy target (see Known issues). Synthesis and
layout of the whole block have not been run.

The specification is in `doc/`: `design.rst` (the design), `algorithm.rst`
(the bit-exact decoding algorithm), `interface.rst` (ports, registers,
descriptors, rings, code loading, errors and reset), `model.rst` (the
reference model and the accuracy results), `verification.rst` (the test plan)
and `design_review.rst` (faults found in the plan and their tests).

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

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and Python
3.11 with the packages in `dv/model/requirements.txt`. The test command, which
CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make test`, `make elab` and `make mutants`. Other targets:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every unit top |
| `make test` | every unit test and the tests of the model |
| `make elab` | Yosys `read_slang`, no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutants of the units whose tests pass |
| `make test_top_wip` | the top-level tests, outside CI (see Known issues) |
| `make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7` | replays frames that the model makes through the top level |
| `make formal_basis` | basis independence proof at GF(8) |
| `make formal_dma` | DMA beat accounting proof (bounded) |
| `make accuracy` | fixed point against floating point, outside CI |
| `make cases` | regenerates `dv/tests/cases` from the model |

## Measured results

Default build (LANES = 8, NM = 16, GF_PMAX = 6), default code g64_r56
(GF(64), Z = 63, 4 x 24 base, 90 circulants, 1,512 symbols).

| figure | result | requirement | measured by |
|---|---|---|---|
| cycles per codeword, 10 iterations, no early termination, no AXI stalls, staging overlapped | 30,100 (steady state over 3 codewords) | at most 32,000 | top-level test `throughput` (`make test_top_wip`) |
| decode only, last init row to done | 29,349 (2,935 per iteration) | | `make test_core` |
| model prediction at the measured depths | 29,978 per codeword | | `nblmodel schedule --p1 13 --p2 18 --basis 35` |
| phase-1 depth P1, APP read to check-node input | 13 cycles | at most 16 | `make test_core` |
| phase-2 depth P2, re-read to APP write | 18 cycles | at most 20 | `make test_core` |
| basis latency, last vector to check state | 35 cycles | at most 40 | `make test_cnu`, `make test_core` |
| channel vectors (APP init) | 2 symbols per cycle, 1,512 symbols in 769 cycles | at least LANES/4 per cycle | `make test_stage` |
| encode of the default code | 8,713 cycles | | `make test_stage` |
| DMA throughput, zero memory latency | 1 beat per cycle each direction | | `make test_dma` |
| Eb/N0 at FER 1e-2, floating-point Min-max | 3.741 dB | | `make accuracy` (2,000 frames per point) |
| Eb/N0 at FER 1e-2, fixed point as specified | not reached, FER about 1 at 3.75 and 4.0 dB | within 0.3 dB of floating point | `make accuracy ACC_MODELS=fixed` |
| Eb/N0 at FER 1e-2, fixed point with own-edge rule (a) of the model, not in the RTL | 3.819 dB, gap 0.078 dB | within 0.3 dB | `make accuracy ACC_MODELS=fixed:64` |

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
trellis tables and their snapshots (about 3,300 per lane) and the DMA buffers
(about 32,000 bits, see Known issues).

## Known issues

Each line is a missed target, a feature not yet complete, a test that fails
or a weakness found by a probe.

- The top-level tests (`make test_top_wip`, 16 tests) run outside CI. In the
  last full run 14 passed and two failed:
  - `small_codes` stops on the `nbl_out` assertion "decode finished before the
    previous output was read". On a small code the next decode can finish
    before the output of the previous job has been read, which the
    output-to-init interlock of `nbl_out` and `nbl_symllr` does not allow for.
    This is open and may corrupt output or hang without assertions.
  - `regs` reports that the AXI4-Lite slave accepts AW and W in different
    cycles, where the interface chapter says it accepts them together. The
    design or the chapter must change.
- Coverage (90% of lines and branches) is not measured, and CI has no
  coverage or formal step yet, although every unit now runs at the top level.

- Accuracy target missed. The own-edge rule of basis recovery, as specified
  (an element found on edge n contributes its min2), makes the fixed-point
  decoder fail nearly every frame of the default code at 3.75 and 4.0 dB. The
  RTL is bit-exact with the model, so it fails the same frames. Rule (a) of
  the model's "Own-edge rule options" keeps the 147-bit check state and comes
  within 0.078 dB, but it is not yet in the specification or the RTL, and its
  extra minimum search is expected to take the basis latency past the
  40-cycle limit.
- The punctured point (punct_cols = 1, 4.25 dB) misses with every option
  measured (FER 0.685 with rule (a) against 0.065 for floating point).
- The accuracy runs used at most 2,000 frames per point with a stop at 50
  frame errors, not the required 5,000 frames per point.
- Because of the accuracy fault, most committed default-code cases end in
  MAX_ITER. The core test generates converging early-termination frames at
  high Eb/N0 to exercise OK and early stopping.
- No synthesis of the whole block (`make synth`) and no layout (`make pnr`)
  have been run. Unit timing estimates exist only for parts of `nbl_perm` and
  `nbl_cnu`: `nbl_recover` takes about 750 ps, over its budget, and the
  check-node snapshot enable drives about 1,100 flops.
- `nbl_dma` holds about 32 kbit of flops in per-client buffers, which is large
  for an area-first block.
- `nbl_enc` reads the whole code-slot table through a wide multiplexer, which
  dominates its area.
- SymbiYosys does not yet prove ring ordering. The ordering properties exist
  as concurrent SVA in `nbl_host_jobs` only. The DMA proof is bounded (depth 20
  and 22) and proves the outstanding-read limit at 3, not 8.
- CI takes far longer than the 10-minute aim, mostly Verilator builds of the
  decode core.
- A descriptor-fetch error has no tag, so the block fetches the same
  descriptor again after the error is cleared rather than completing it.
- The core testbench reads internal signals of `nbl_ctrl` and `nbl_code` by
  hierarchical name for its stall and depth figures.
- Code is repeated between `nbl_enc` and `nbl_ratemat`, between `nbl_out`
  and `nbl_ratemat`, and between the DMA read and write engines, where one
  shared module could serve. It has not been factored yet.
- The reference model does not implement HARQ combining. The combining tests
  of `nbl_ratemat` take the rule from the interface chapter.
