# Frame error rate of the fixed-point and floating-point decoders

import math
import multiprocessing
import time

import numpy as np

from . import channel, codes, encoder, fixed, floatmm

CHUNK = 25
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.3


def parse_model(name):
    """'float', 'fixed' (the specification) or 'fixed:<variant>'."""
    if name == "float":
        return "float", 0
    if name == "fixed":
        return "fixed", 0
    if name.startswith("fixed:"):
        return "fixed", int(name.split(":", 1)[1])
    raise ValueError(f"unknown model {name}")


def run_chunk(task):
    """Decode one chunk of frames; the same seed gives the same frames to
    every model."""
    code_name, model, ebn0, seed, count, max_iter, punct_cols, scale, nm = task
    kind, variant = parse_model(model)
    code = codes.by_name(code_name)
    rng = np.random.default_rng(seed)
    errors = 0
    iterations = 0
    for _ in range(count):
        info = rng.integers(0, code.q, code.k)
        word = encoder.encode_full(code, info)
        real = channel.transmit(code, word, ebn0, rng, punct_cols)
        if kind == "float":
            decisions, used = floatmm.decode(code, real, max_iter, True, punct_cols)
            wrong = not np.array_equal(decisions[: code.k], info)
        else:
            staged = channel.staged_llrs(code, channel.quantize(real, scale), punct_cols)
            result = fixed.decode(code, staged, max_iter, True, punct_cols, 0, nm, variant)
            used = result.iterations
            wrong = not np.array_equal(result.decisions[-1][: code.k], info)
            if result.status == fixed.STATUS_OK and not encoder.is_codeword(code, result.decisions[-1]):
                raise AssertionError("OK status on a word that fails H c = 0")
        errors += int(wrong)
        iterations += used
    return count, errors, iterations


def ebn0_at(points, target=TARGET_FER):
    """Eb/N0 where the FER crosses the target, by linear interpolation of
    log10(FER) between the two points around it."""
    usable = [(e, f) for e, f in sorted(points) if f > 0]
    for (e0, f0), (e1, f1) in zip(usable, usable[1:]):
        if f0 >= target >= f1 and f0 != f1:
            t = (math.log10(f0) - math.log10(target)) / (math.log10(f0) - math.log10(f1))
            return e0 + t * (e1 - e0)
    return None


def run(args, log=print):
    scale = channel.DEMAP_SCALE if args.scale is None else args.scale
    processes = max(1, args.processes)
    log(f"accuracy: {args.code}, Eb/N0 {args.ebn0}, up to {args.frames} frames per point, "
        f"max_iter {args.max_iter} with early termination, punct_cols {args.punct}, "
        f"demapper scale {scale}, models {args.models}, {processes} processes")
    if args.max_errors:
        log(f"a point stops early once it has {args.max_errors} frame errors")
    results = {model: [] for model in args.models}
    rows = []
    with multiprocessing.Pool(processes) as pool:
        for point, ebn0 in enumerate(args.ebn0):
            for model in args.models:
                start = time.time()
                frames = errors = iterations = 0
                chunk = 0
                chunks = math.ceil(args.frames / CHUNK)
                while chunk < chunks:
                    batch = []
                    for _ in range(processes):
                        if chunk >= chunks:
                            break
                        count = min(CHUNK, args.frames - chunk * CHUNK)
                        batch.append((args.code, model, ebn0, [args.seed, point, chunk], count,
                                      args.max_iter, args.punct, scale, args.nm))
                        chunk += 1
                    for count, wrong, used in pool.map(run_chunk, batch):
                        frames += count
                        errors += wrong
                        iterations += used
                    if args.max_errors and errors >= args.max_errors:
                        break
                fer = errors / frames
                results[model].append((ebn0, fer))
                rows.append((model, ebn0, frames, errors, fer, iterations / frames))
                log(f"  {model:>9} {ebn0:6.3f} dB: {errors}/{frames} frame errors, FER {fer:.4g}, "
                    f"{iterations / frames:.2f} iterations, {time.time() - start:.0f} s")

    # Summarize
    log("model, Eb/N0 dB, frames, errors, FER, mean iterations")
    for row in rows:
        log(f"{row[0]}, {row[1]:.3f}, {row[2]}, {row[3]}, {row[4]:.4g}, {row[5]:.2f}")
    crossing = {model: ebn0_at(points) for model, points in results.items()}
    for model, value in crossing.items():
        text = "not bracketed by the points run" if value is None else f"{value:.3f} dB"
        log(f"{model}: Eb/N0 at FER {TARGET_FER:g} {text}")
    reference = crossing.get("float")
    for model, value in crossing.items():
        if model == "float" or value is None or reference is None:
            continue
        gap = value - reference
        verdict = "meets" if gap <= TARGET_GAP_DB else "misses"
        log(f"{model}: gap {gap:.3f} dB to float, {verdict} the {TARGET_GAP_DB} dB target")
    if args.out:
        with open(args.out, "w") as handle:
            handle.write("model,ebn0,frames,errors,fer,iterations\n")
            for row in rows:
                handle.write(f"{row[0]},{row[1]},{row[2]},{row[3]},{row[4]},{row[5]}\n")
    return rows, crossing
