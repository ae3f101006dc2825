#!/usr/bin/env python3
"""HARQ combining and wide-field cases for the staging testbench.

The cases use the layout of dv/tests/cases and add harq.hex, the HARQ buffer
before the first job, and harq_out.hex, the buffer after each DECODE. Every
DECODE of a case shares that buffer, so each job combines with the LLRs that
the job before it wrote back. The pair cases have no harq.hex, so the
testbench pairs their attempts, the second combining with the write-back of
the first. The combined LLRs, write-back, channel vectors, outputs and counts
all come from the reference model.

Cases of NM 24 run on the GF_PMAX 8 builds only, and their app0.hex holds
the vectors of a build with Q = 256. A committed case of NM 24 without
app0.hex (the 1512-symbol codes and the HARQ pairs) is copied here with the
channel vectors of every DECODE, which the model computes from its staged
LLRs.
"""

import argparse
import os
import shutil
import sys

import numpy as np

from nblmodel import cases, channel, codes, encoder, fixed, harq

WIDE_Q = 256

def chain(code, jobs, rng, nm):
    """Frames of a job chain on one HARQ buffer, and the buffer before it."""
    initial = rng.integers(harq.LLR_MIN, harq.LLR_MAX + 1, (code.n, code.p))
    buffer = harq.write_back(initial)
    frames = []
    for job in jobs:
        frame = cases.Frame(job)
        unshortened = code.k - job.short_syms
        frame.info = rng.integers(0, code.q, unshortened)
        frame.sent, frame.codeword = encoder.encode(code, frame.info, job.punct_cols,
                                                    job.short_syms)
        llr = channel.quantize(channel.transmit(code, frame.codeword, job.ebn0, rng))
        if job.zero_fraction:
            llr[rng.random(llr.shape) < job.zero_fraction] = 0
        mask = encoder.transmitted_mask(code, job.punct_cols, job.short_syms)
        frame.llr_bytes = llr[mask].reshape(-1)

        # Combine, write back and decode in the model
        attempt = harq.decode(code, frame.llr_bytes, buffer, job.combine, job.punct_cols,
                              job.short_syms, job.max_iter, bool(job.et), nm)
        frame.staged = attempt.staged
        frame.harq_out = attempt.harq_out
        frame.result = attempt.result
        buffer = attempt.harq_out
        frames.append(frame)
    return initial, frames


SPECS = [
    ("comb_g64_z21", "g64_z21", 16, 800, [
        dict(combine=0, ebn0=2.0),
        dict(combine=1, ebn0=2.0),
        dict(combine=1, ebn0=9.0, punct_cols=1),
        dict(combine=1, ebn0=9.0, short_syms=10),
        dict(combine=1, ebn0=12.0, punct_cols=1, short_syms=25, zero_fraction=0.2),
    ]),
    ("comb_g16_z15", "g16_z15", 8, 801, [
        dict(combine=1, ebn0=6.0),
        dict(combine=1, ebn0=9.0, punct_cols=2, short_syms=7),
        dict(combine=1, ebn0=3.0),
    ]),
    ("comb_g32_z31", "g32_z31", 12, 802, [
        dict(combine=0, ebn0=4.0, short_syms=31),
        dict(combine=1, ebn0=10.0, punct_cols=1),
        dict(combine=1, ebn0=10.0, zero_fraction=0.5),
    ]),
]

# HARQ attempt pairs on small codes of three fields at NM 16: case, code, seed
PAIR_SPECS = [
    ("pair_g64_z8_r1", "g64_z8_r1", 803),
    ("pair_g32_z8_r2", "g32_z8_r2", 804),
    ("pair_g16_z8_r1", "g16_z8_r1", 805),
]

# HARQ chains of the GF_PMAX 8 builds, all at NM = 24
WIDE_SPECS = [
    ("comb_g256_z21", "g256_z21", 24, 810, [
        dict(combine=0, ebn0=4.0),
        dict(combine=1, ebn0=3.0),
        dict(combine=1, ebn0=8.0, punct_cols=1),
        dict(combine=1, ebn0=8.0, short_syms=11),
        dict(combine=1, ebn0=10.0, punct_cols=1, short_syms=16, zero_fraction=0.2),
    ]),
    ("comb_g256_z8_r1", "g256_z8_r1", 24, 811, [
        dict(combine=0, ebn0=5.0, zero_fraction=0.3),
        dict(combine=1, ebn0=9.0, punct_cols=2, short_syms=4),
    ]),
    ("comb_g128_z21", "g128_z21", 24, 812, [
        dict(combine=0, ebn0=4.0),
        dict(combine=1, ebn0=3.0, short_syms=13),
        dict(combine=1, ebn0=9.0, punct_cols=1, zero_fraction=0.3),
    ]),
    ("comb_g16_z15_nm24", "g16_z15", 24, 813, [
        dict(combine=0, ebn0=4.0),
        dict(combine=1, ebn0=9.0, punct_cols=2, short_syms=7),
        dict(combine=1, ebn0=3.0, zero_fraction=0.3),
    ]),
]

# Jobs without HARQ of the GF_PMAX 8 builds, all at NM = 24: the encodes and the measurement
# of the GF(256) reference code
ENCODE = cases.OP_ENCODE
WIDE_FRAMES = [
    ("enc_g256_z21", "g256_z21", 820, [
        dict(op=ENCODE),
        dict(op=ENCODE, punct_cols=1),
        dict(op=ENCODE, short_syms=9),
        dict(op=ENCODE, punct_cols=2, short_syms=40),
        dict(op=ENCODE, short_syms=1),
    ]),
    ("enc_g256_z8_r1", "g256_z8_r1", 821, [
        dict(op=ENCODE),
        dict(op=ENCODE, punct_cols=1, short_syms=5),
    ]),
    ("enc_g128_z21", "g128_z21", 822, [
        dict(op=ENCODE),
        dict(op=ENCODE, punct_cols=1, short_syms=12),
        dict(op=ENCODE, short_syms=3),
    ]),
    ("init_g256_r56", "g256_r56", 823, [dict(max_iter=1, ebn0=4.0)]),
    ("enc_g256_r56", "g256_r56", 824, [dict(op=ENCODE)]),
]


# Error kinds of the testbench
ERR_NONE, ERR_LLR, ERR_HARQ_RD, ERR_HARQ_WR, ERR_OUT, ERR_INFO, ERR_CW, ERR_RESET = range(8)

# Runs with an error or a reset: case, stall percent, job, kind
ERROR_RUNS = [
    ("comb_g256_z21", 30, 4, ERR_LLR),
    ("comb_g256_z21", 20, 4, ERR_HARQ_RD),
    ("comb_g128_z21", 30, 2, ERR_HARQ_WR),
    ("enc_g256_z21", 30, 2, ERR_INFO),
    ("enc_g256_z21", 30, 3, ERR_CW),
    ("comb_g256_z8_r1", 20, 1, ERR_RESET),
    ("nm24_g256_r56", 30, 1, ERR_LLR),
    ("nm24_punct_g256_r56", 30, 1, ERR_HARQ_WR),
    ("punct_g64_z21", 30, 2, ERR_LLR),
    ("punct_g64_z21", 30, 1, ERR_LLR),
    ("comb_g64_z21", 30, 4, ERR_LLR),
    ("comb_g16_z15", 30, 2, ERR_LLR),
    ("short_g32_z31", 10, 0, ERR_LLR),
    ("comb_g64_z21", 30, 4, ERR_HARQ_RD),
    ("comb_g32_z31", 30, 2, ERR_HARQ_RD),
    ("punct_g64_z21", 30, 1, ERR_HARQ_WR),
    ("core_g16_z15", 30, 0, ERR_HARQ_WR),
    ("core_g64_z21", 30, 3, ERR_OUT),
    ("core_g32_z31", 30, 5, ERR_OUT),
    ("enc_small", 30, 2, ERR_INFO),
    ("enc_small", 30, 4, ERR_CW),
    ("mixed_g64_z21", 30, 1, ERR_INFO),
    ("mixed_g64_z21", 30, 2, ERR_RESET),
    ("core_g16_c32", 20, 1, ERR_RESET),
    ("enc_small", 30, 1, ERR_RESET),
]

# Runs under heavy backpressure, and runs without any stall that measure throughput
STRESS_RUNS = [("core_g64_z21", 70), ("mixed_g64_z21", 70), ("comb_g16_z15", 70),
               ("tie_g32_z8_r2", 70), ("comb_g256_z21", 70), ("enc_g128_z21", 70)]
MEASURE_RUNS = ["awgn_g64_r56_4p0", "enc_g64_r56", "core_g16_c32", "enc_small",
                "init_g256_r56", "enc_g256_r56"]

# Cases that run only in the measurement without stalls
MEASURE_ONLY = ("init_g256_r56", "enc_g256_r56")

# Runs in which the second attempt of a pair fails on its HARQ read or write-back, and the pair of
# a code of a narrower field follows on the next slot: folders, stall percent, job, kind
ABORT_RUNS = [
    (("pair_g64_z8_r1", "pair_g16_z8_r1"), 30, 1, ERR_HARQ_RD),
    (("pair_g64_z8_r1", "pair_g16_z8_r1"), 30, 1, ERR_HARQ_WR),
    (("pair_g32_z8_r2", "pair_g16_z8_r1"), 30, 1, ERR_HARQ_RD),
    (("pair_g32_z8_r2", "pair_g16_z8_r1"), 30, 1, ERR_HARQ_WR),
]

# Runs of cases back to back, each shorter code after a longer one, whose output it must not
# overtake: folders, stall percent
PAIR_RUNS = [(("core_g64_z21", "core_g64_z8_r1", "core_g64_z21", "core_g64_z8_r1"), 30),
             (("core_g32_z31", "core_g32_z8_r2", "core_g32_z31", "core_g32_z8_r2"), 30)]


def words_of(directory, name):
    """Values of a hex file of a case folder, without its comment lines."""
    with open(os.path.join(directory, name)) as handle:
        return [int(line, 16) for line in handle if line.strip() and not line.startswith("//")]


def field_of(directory):
    """Field exponent p of a case folder, from its geometry word."""
    return words_of(directory, "geom.hex")[0] & 0xF


def nm_of(directory):
    """NM of a case folder."""
    return words_of(directory, "nm.hex")[0]


# Long cases, which the short lists leave out. The short list of the GF_PMAX 8 builds measures
# the GF(256) reference code on init_g256_r56 and enc_g256_r56 instead.
LONG_CASES = ("awgn_g64_r56_3p0", "awgn_g64_r56_3p5", "awgn_g64_r56_4p0", "et1_g64_r56",
              "punct_g64_r56", "nm24_g64_r56", "nm24_g128_r56", "nm24_g256_r56",
              "nm24_punct_g256_r56")


# Narrower cases that the GF_PMAX 8 builds also run
NARROW_CASES = ("core_g64_z21", "core_g32_z31", "mixed_g64_z21", "enc_small")


def write_list(path, pmax, committed, generated, short):
    """Case list of one build: every case whose field the build holds, without the long
    cases when short is set. The GF_PMAX 8 builds run the cases of NM 24 and a few
    narrower ones, whose channel decisions are checked but not their vectors."""
    folders = {}
    for root in (committed, generated):
        for name in sorted(os.listdir(root)):
            directory = os.path.join(root, name)

            # Skip the cyclic cases, which only the majority-logic engine runs
            if name.startswith("ml_"):
                continue
            if os.path.isfile(os.path.join(directory, "jobs.hex")):
                folders[name] = directory
    usable = {name: d for name, d in folders.items()
              if field_of(d) <= pmax and not (short and name in LONG_CASES)
              and (nm_of(d) <= 16 if pmax < 8 else nm_of(d) > 16 or name in NARROW_CASES)}
    lines = ["# folder, stall percent, error job, error kind"]
    lines += [f"{d} 30 -1 {ERR_NONE}" for name, d in usable.items() if name not in MEASURE_ONLY]
    lines += [f"{usable[name]} {stall} -1 {ERR_NONE}" for name, stall in STRESS_RUNS
              if name in usable]
    lines += [f"{usable[name]} {stall} {job} {kind}" for name, stall, job, kind in ERROR_RUNS
              if name in usable]
    lines += [f"{usable[name]} 0 -1 {ERR_NONE}" for name in MEASURE_RUNS if name in usable]
    lines += [f"{'+'.join(usable[name] for name in names)} {stall} -1 {ERR_NONE}"
              for names, stall in PAIR_RUNS if all(name in usable for name in names)]
    lines += [f"{'+'.join(usable[name] for name in names)} {stall} {job} {kind}"
              for names, stall, job, kind in ABORT_RUNS if all(name in usable for name in names)]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"stage_cases: {path} lists {len(lines) - 1} runs for GF_PMAX={pmax}"
          f"{' without the long cases' if short else ''}", flush=True)


def write_wide_vectors(directory, code, frames, nm):
    """Write app0.hex of a case in the vector layout of a build with Q = 256."""
    header = "// Generated by dv/tb/stage/stage_cases.py from the reference model; do not edit"
    width = fixed.TVec.pack_width(nm, WIDE_Q)
    vectors = cases.HexFile(os.path.join(directory, "app0.hex"), header, (width + 3) // 4)
    for frame in frames:
        if frame.result is None:
            continue
        stored, val, dec = frame.result.app0
        vectors.write([fixed.TVec.from_expanded(stored[x], val[x], dec[x], nm).pack(WIDE_Q)
                       for x in range(code.n)])
    vectors.close()


def copy_with_vectors(committed, out):
    """Copy every committed case of NM 24 that has no app0.hex into out, with the channel
    vectors of each DECODE from the model and its staged LLRs. The model's channel decisions
    must equal the case's own chdec.hex."""
    header = "// Generated by dv/tb/stage/stage_cases.py from the reference model; do not edit"
    code_of = {}
    with open(os.path.join(committed, "manifest.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 3 and not line.startswith("#"):
                code_of[fields[0]] = fields[1]
    for name in sorted(code_of):
        source = os.path.join(committed, name)
        if nm_of(source) <= 16 or os.path.isfile(os.path.join(source, "app0.hex")):
            continue
        code = codes.by_name(code_of[name])
        nm = nm_of(source)
        target = os.path.join(out, name)
        shutil.rmtree(target, ignore_errors=True)
        shutil.copytree(source, target)
        staged = harq.signed6(words_of(source, "staged.hex"))
        decisions = words_of(source, "chdec.hex")
        width = fixed.TVec.pack_width(nm, WIDE_Q)
        vectors = cases.HexFile(os.path.join(target, "app0.hex"), header, (width + 3) // 4)
        decodes = 0
        for word, short_syms in zip(words_of(source, "jobs.hex"), words_of(source, "short.hex")):
            if word & 1 == cases.OP_ENCODE:
                continue
            size = code.n * code.p
            block = staged[decodes * size:(decodes + 1) * size].reshape(code.n, code.p)
            stored, val, dec = fixed.channel_vectors(code, block, (word >> 16) & 0x3F,
                                                     short_syms, nm)
            if list(dec) != decisions[decodes * code.n:(decodes + 1) * code.n]:
                raise AssertionError(f"{name}: channel decisions of DECODE {decodes} differ "
                                     "from chdec.hex")
            vectors.write([fixed.TVec.from_expanded(stored[x], val[x], dec[x], nm).pack(WIDE_Q)
                           for x in range(code.n)])
            decodes += 1
        vectors.close()
        if decodes * code.n * code.p != len(staged):
            raise AssertionError(f"{name}: staged.hex does not hold {decodes} DECODEs")
        print(f"stage_cases: {name} on {code.name}, NM={nm}: channel vectors of {decodes} "
              "decodes", flush=True)


def pair_frames(code, rng, nm):
    """A first HARQ attempt and a second that combines with its write-back."""
    first = cases.make_harq_frame(code, cases.Job(combine=0), rng, None, nm)
    second = cases.make_harq_frame(code, cases.Job(combine=1), rng, first, nm)
    return [first, second]


def frames_of(code, jobs, rng, nm):
    """Frames of jobs without HARQ, each checked against H c = 0 by the model."""
    return [cases.make_frame(code, job, rng, nm) for job in jobs]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="folder that receives one folder per case")
    parser.add_argument("--cases", default="dv/tests/cases", help="committed case folders")
    parser.add_argument("--list", action="append", default=[], metavar="PMAX:FILE[:short]",
                        help="also write the run list of a build with this GF_PMAX")
    args = parser.parse_args()
    wide = any(int(item.split(":")[0]) >= 8 for item in args.list)
    for name, code_name, nm, seed, job_list in SPECS + (WIDE_SPECS if wide else []):
        code = codes.by_name(code_name)
        rng = np.random.default_rng(seed)
        jobs = [cases.Job(**settings) for settings in job_list]
        initial, frames = chain(code, jobs, rng, nm)
        directory = os.path.join(args.out, name)
        if nm > 16:
            cases.write_case(directory, code, frames, nm, trace=0)
            write_wide_vectors(directory, code, frames, nm)
        else:
            cases.write_case(directory, code, frames, nm, trace=len(frames))
        harq = cases.HexFile(os.path.join(directory, "harq.hex"),
                             "// Generated by dv/tb/stage/stage_cases.py; do not edit", 2)
        harq.write(initial.reshape(-1) & 0x3F)
        harq.close()
        print(f"stage_cases: {name} on {code_name}, NM={nm}: {cases.summarize(frames)}", flush=True)
    for name, code_name, seed in PAIR_SPECS:
        code = codes.by_name(code_name)
        frames = pair_frames(code, np.random.default_rng(seed), 16)
        cases.write_case(os.path.join(args.out, name), code, frames, 16, trace=len(frames))
        print(f"stage_cases: {name} on {code_name}, NM=16: {cases.summarize(frames)}", flush=True)
    for name, code_name, seed, job_list in (WIDE_FRAMES if wide else []):
        code = codes.by_name(code_name)
        jobs = [cases.Job(**settings) for settings in job_list]
        frames = frames_of(code, jobs, np.random.default_rng(seed), 24)
        directory = os.path.join(args.out, name)
        cases.write_case(directory, code, frames, 24, trace=0)
        write_wide_vectors(directory, code, frames, 24)
        print(f"stage_cases: {name} on {code_name}, NM=24: {cases.summarize(frames)}", flush=True)
    if wide:
        copy_with_vectors(args.cases, args.out)
    for item in args.list:
        fields = item.split(":")
        short = len(fields) > 2 and fields[2] == "short"
        write_list(fields[1], int(fields[0]), args.cases, args.out, short)
    return 0


if __name__ == "__main__":
    sys.exit(main())
