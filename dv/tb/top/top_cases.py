#!/usr/bin/env python3
"""Extra job streams for the top-level testbench, written by the reference model.

loopback: DECODE jobs that read back the codewords of an ENCODE case as
noise-free bit LLRs, with the same puncturing and shortening.
harq: pairs of DECODE attempts on one codeword, the second combined with the
HARQ buffer that the first wrote, with the buffer after each attempt.
"""

import argparse
import os
import sys

import numpy as np

from nblmodel import cases, channel, codes, encoder, fixed, harq

LOOPBACK_MAGNITUDE = 20


def log(text):
    print(f"top_cases: {text}", flush=True)


def read_words(path):
    with open(path) as handle:
        return [int(line, 16) for line in (raw.strip() for raw in handle) if line and not line.startswith("//")]


def load_case_code(directory):
    (geom,) = read_words(os.path.join(directory, "geom.hex"))
    entries = [codes.Entry(row=(w >> 24) & 0x7, col=(w >> 16) & 0x1F, shift=w & 0x3F, exp=(w >> 8) & 0xFF)
               for w in read_words(os.path.join(directory, "code.hex"))]
    return codes.Code(name=os.path.basename(os.path.normpath(directory)), p=geom & 0xF, z=(geom >> 8) & 0x3F,
                      rows=(geom >> 16) & 0xF, cols=(geom >> 24) & 0x3F, entries=entries)


def noiseless_llrs(code, word, magnitude):
    """Bit LLRs of a power-order codeword, +magnitude for a 0 bit."""
    bits = channel.bits_of(code, word)
    return np.where(bits == 0, magnitude, -magnitude).astype(np.int64)


def loopback(args):
    code = load_case_code(args.case)
    nm = read_words(os.path.join(args.case, "nm.hex"))[0]
    jobs = read_words(os.path.join(args.case, "jobs.hex"))
    shorts = read_words(os.path.join(args.case, "short.hex"))
    info_bytes = read_words(os.path.join(args.case, "info.hex"))
    sent_bytes = read_words(os.path.join(args.case, "out.hex"))
    frames = []
    info_at = 0
    sent_at = 0
    for word, short_syms in zip(jobs, shorts):
        # Step over the output record of a DECODE, which cases of both ops hold in job order
        if word & 1 == 0:
            sent_at += code.k - short_syms
            continue
        punct_cols = (word >> 16) & 0x3F
        count = code.k - short_syms
        info = np.array(info_bytes[info_at:info_at + count], np.int64)
        info_at += count
        sent, full = encoder.encode(code, info, punct_cols, short_syms)
        expected_sent = np.array(sent_bytes[sent_at:sent_at + len(sent)], np.int64)
        sent_at += len(sent)
        if not np.array_equal(sent, expected_sent):
            raise SystemExit(f"top_cases: model codeword differs from {args.case}/out.hex")
        job = cases.Job(op=cases.OP_DECODE, et=1, max_iter=10, punct_cols=punct_cols, short_syms=short_syms)
        frame = cases.Frame(job)
        frame.info = info
        frame.codeword = full
        frame.staged = channel.staged_llrs(code, noiseless_llrs(code, full, args.magnitude), punct_cols,
                                           short_syms)
        mask = encoder.transmitted_mask(code, punct_cols, short_syms)
        frame.llr_bytes = frame.staged[mask].reshape(-1)
        frame.result = fixed.decode(code, frame.staged, job.max_iter, True, punct_cols, short_syms, nm)
        if frame.result.status == fixed.STATUS_OK and not encoder.is_codeword(code, frame.result.decisions[-1]):
            raise SystemExit("top_cases: model reported OK on a word that fails H c = 0")
        frames.append(frame)
        log(f"loopback job {len(frames) - 1}: punct_cols {punct_cols}, short_syms {short_syms}, "
            f"status {frame.result.status}, {frame.result.iterations} iterations")
    cases.write_case(args.out, code, frames, nm, trace=0)


def harq_pairs(args):
    code = codes.by_name(args.code)
    rng = np.random.default_rng(args.seed)
    frames = []
    layouts = [(0, 0), (1, 10), (0, 0), (0, 25)]
    for pair in range(args.pairs):
        punct_cols, short_syms = layouts[pair % len(layouts)]
        info = rng.integers(0, code.q, code.k - short_syms)
        _, full = encoder.encode(code, info, punct_cols, short_syms)
        mask = encoder.transmitted_mask(code, punct_cols, short_syms)
        buffer = np.zeros(code.n * code.p, np.int64)
        for attempt in range(2):
            combine = 1 if attempt else 0
            job = cases.Job(op=cases.OP_DECODE, et=1, max_iter=args.max_iter, punct_cols=punct_cols,
                            short_syms=short_syms, combine=combine, ebn0=args.ebn0)
            received = channel.quantize(channel.transmit(code, full, args.ebn0, rng, punct_cols))
            frame = cases.Frame(job)
            frame.info = info
            frame.codeword = full
            frame.llr_bytes = received[mask].reshape(-1)

            # Combine, write back and decode in the model
            result = harq.decode(code, frame.llr_bytes, buffer, combine, punct_cols, short_syms,
                                 job.max_iter, True, args.nm)
            frame.staged = result.staged
            frame.harq_out = result.harq_out
            frame.result = result.result
            buffer = result.harq_out
            frames.append(frame)
        log(f"harq pair {pair}: punct_cols {punct_cols}, short_syms {short_syms}, statuses "
            f"{frames[-2].result.status} then {frames[-1].result.status}")
    cases.write_case(args.out, code, frames, args.nm, trace=0)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    loop = commands.add_parser("loopback")
    loop.add_argument("--case", required=True)
    loop.add_argument("--out", required=True)
    loop.add_argument("--magnitude", type=int, default=LOOPBACK_MAGNITUDE)
    combine = commands.add_parser("harq")
    combine.add_argument("--code", default="g64_z21")
    combine.add_argument("--pairs", type=int, default=4)
    combine.add_argument("--ebn0", type=float, default=1.5)
    combine.add_argument("--max-iter", type=int, default=10)
    combine.add_argument("--nm", type=int, default=fixed.NM_DEFAULT)
    combine.add_argument("--seed", type=int, default=900)
    combine.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    log(f"{args.command} -> {args.out}")
    if args.command == "loopback":
        loopback(args)
    else:
        harq_pairs(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
