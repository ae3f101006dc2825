# Frame error rate of the fixed-point and floating-point decoders

import math
import os
import multiprocessing
import time

import numpy as np

from . import channel, codes, cyclic, encoder, fixed, floatmm, mlgd

CHUNK = 25
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.3


def parse_model(name):
    """'float', 'fixed' (the specification) or 'fixed:<variant>', where the
    variant is a number or VARIANT_* names without the prefix joined by '+'
    (fixed:ERASED_BASIS+PUNCT_FIRST_WHOLE). On a cyclic code, 'mlgd',
    'mlgd_full' and their options (see mlgd.parse) name the majority-logic
    decoders."""
    if name == "float":
        return "float", 0
    if name.startswith("mlgd"):
        return "mlgd", mlgd.parse(name)
    if name == "fixed":
        return "fixed", 0
    if name.startswith("fixed:"):
        variant = 0
        for part in name.split(":", 1)[1].split("+"):
            if part.isdigit():
                variant |= int(part)
            elif hasattr(fixed, "VARIANT_" + part):
                variant |= getattr(fixed, "VARIANT_" + part)
            else:
                raise ValueError(f"unknown variant {part} in model {name}")
        return "fixed", variant
    raise ValueError(f"unknown model {name}")


def run_chunk(task):
    """Decode one chunk of frames; the same seed gives the same frames to
    every model."""
    code_name, model, ebn0, seed, count, max_iter, punct_cols, scale, nm, short_syms = task
    kind, variant = parse_model(model)
    if cyclic.is_cyclic(code_name):
        return run_cyclic_chunk(task)
    if kind == "mlgd":
        raise ValueError(f"model {model} needs a cyclic code")
    code = codes.by_name(code_name)
    rng = np.random.default_rng(seed)
    errors = 0
    iterations = 0
    for _ in range(count):
        info = rng.integers(0, code.q, code.k)
        info[code.k - short_syms :] = 0
        word = encoder.encode_full(code, info)
        real = channel.transmit(code, word, ebn0, rng, punct_cols, short_syms)
        if kind == "float":
            decisions, used = floatmm.decode(code, real, max_iter, True, punct_cols, short_syms)
            wrong = not np.array_equal(decisions[: code.k], info)
        else:
            quantized = channel.quantize(real, scale)
            staged = channel.staged_llrs(code, quantized, punct_cols, short_syms)
            result = fixed.decode(code, staged, max_iter, True, punct_cols, short_syms, nm, variant)
            used = result.iterations
            wrong = not np.array_equal(result.decisions[-1][: code.k], info)
            if result.status == fixed.STATUS_OK and not encoder.is_codeword(code, result.decisions[-1]):
                raise AssertionError("OK status on a word that fails H c = 0")
        errors += int(wrong)
        iterations += used
    return count, errors, iterations


def run_cyclic_chunk(task):
    """The same for a cyclic code: the majority-logic decoders or float Min-max
    on the code's H. A frame is in error when any information symbol is wrong."""
    code_name, model, ebn0, seed, count, max_iter, punct_cols, scale, nm, short_syms = task
    kind, params = parse_model(model)
    if kind not in ("mlgd", "float") or punct_cols:
        raise ValueError(f"model {model} with punct_cols {punct_cols} on the cyclic code {code_name}")
    code = cyclic.by_name(code_name)
    rng = np.random.default_rng(seed)
    first = code.n - code.k
    errors = 0
    iterations = 0
    for _ in range(count):
        info = rng.integers(0, code.q, code.k)
        info[code.k - short_syms :] = 0
        word = cyclic.encode_full(code, info)
        real = channel.transmit(code, word, ebn0, rng, 0, short_syms)
        if kind == "float":
            decisions, used = mlgd.float_decode(code, real, max_iter, True, short_syms)
        else:
            staged = cyclic.staged_llrs(code, channel.quantize(real, scale), short_syms)
            result = mlgd.decode(code, staged, max_iter, True, short_syms, params, real_llr=real)
            decisions, used = result.decisions, result.iterations
            if result.status == mlgd.STATUS_OK and not cyclic.is_codeword(code, decisions):
                raise AssertionError("OK status on a word that fails H c = 0")
        errors += int(not np.array_equal(decisions[first:], word[first:]))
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


def chunk_tasks(args, point, ebn0, model, scale):
    chunks = math.ceil(args.frames / CHUNK)
    for chunk in range(chunks):
        count = min(CHUNK, args.frames - chunk * CHUNK)
        yield (args.code, model, ebn0, [args.seed, point, chunk], count, args.max_iter, args.punct,
               scale, args.nm, args.short)


def point_row(model, ebn0, frames, errors, iterations, seconds, log):
    fer = errors / frames
    timing = "" if seconds is None else f", {seconds:.0f} s"
    log(f"  {model:>9} {ebn0:6.3f} dB: {errors}/{frames} frame errors, FER {fer:.4g}, "
        f"{iterations / frames:.2f} iterations{timing}")
    return (model, ebn0, frames, errors, fer, iterations / frames)


def run_point(pool, args, point, ebn0, model, scale, processes, log):
    """Run one point in batches of one chunk per process, so that it can stop
    at --max-errors."""
    start = time.time()
    frames = errors = iterations = 0
    tasks = list(chunk_tasks(args, point, ebn0, model, scale))
    for first in range(0, len(tasks), processes):
        for count, wrong, used in pool.map(run_chunk, tasks[first : first + processes]):
            frames += count
            errors += wrong
            iterations += used
        if errors >= args.max_errors:
            break
    return point_row(model, ebn0, frames, errors, iterations, time.time() - start, log)


def run_all(pool, args, scale, log):
    """Run every chunk of every point and model in one queue, so that no
    process waits at the end of a point. Chunks are queued round robin over
    the points so that the totals logged on the way stay balanced."""
    start = time.time()
    keys = []
    per_point = []
    for point, ebn0 in enumerate(args.ebn0):
        for model in args.models:
            keys.append((model, ebn0))
            per_point.append(list(chunk_tasks(args, point, ebn0, model, scale)))
    tasks = []
    for chunk in range(max(len(point_tasks) for point_tasks in per_point)):
        for index, point_tasks in enumerate(per_point):
            if chunk < len(point_tasks):
                tasks.append((index, point_tasks[chunk]))
    totals = [[0, 0, 0] for _ in keys]
    done = 0
    for index, (count, wrong, used) in pool.imap_unordered(run_indexed, tasks):
        totals[index][0] += count
        totals[index][1] += wrong
        totals[index][2] += used
        done += 1
        if done % 20 == 0 or done == len(tasks):
            points = ", ".join(f"{model} {ebn0:.4g} dB {total[1]}/{total[0]}"
                               for (model, ebn0), total in zip(keys, totals))
            log(f"  {done}/{len(tasks)} chunks, {time.time() - start:.0f} s: {points}")
    rows = []
    for (model, ebn0), (frames, errors, iterations) in zip(keys, totals):
        rows.append(point_row(model, ebn0, frames, errors, iterations, None, log))
    return rows


def run_indexed(item):
    index, task = item
    return index, run_chunk(task)


def run(args, log=print):
    scale = channel.DEMAP_SCALE if args.scale is None else args.scale
    processes = args.processes or os.cpu_count()
    for model in args.models:
        parse_model(model)
    log(f"accuracy: {args.code}, Eb/N0 {args.ebn0}, up to {args.frames} frames per point, "
        f"max_iter {args.max_iter} with early termination, punct_cols {args.punct}, short_syms {args.short}, "
        f"demapper scale {scale}, models {args.models}, {processes} processes")
    if args.max_errors:
        log(f"a point stops early once it has {args.max_errors} frame errors")
    results = {model: [] for model in args.models}
    rows = []
    with multiprocessing.Pool(processes) as pool:
        if args.max_errors:
            for point, ebn0 in enumerate(args.ebn0):
                for model in args.models:
                    rows.append(run_point(pool, args, point, ebn0, model, scale, processes, log))
        else:
            rows = run_all(pool, args, scale, log)
    for row in rows:
        results[row[0]].append((row[1], row[4]))

    # Summarize
    log("model, Eb/N0 dB, frames, errors, FER, mean iterations")
    for row in rows:
        log(f"{row[0]}, {row[1]:.3f}, {row[2]}, {row[3]}, {row[4]:.4g}, {row[5]:.2f}")
    crossing = {model: ebn0_at(points) for model, points in results.items()}
    for model, value in crossing.items():
        text = "not bracketed by the points run" if value is None else f"{value:.3f} dB"
        log(f"{model}: Eb/N0 at FER {TARGET_FER:g} {text}")
    # Hold the majority-logic fixed point to its full-list reference and report the rest
    cyclic_code = cyclic.is_cyclic(args.code)
    judged_reference = "mlgd_full" if cyclic_code else "float"
    failures = []
    for model, value in crossing.items():
        for reference_name in ("mlgd_full", "mlgd_real", "float"):
            reference = crossing.get(reference_name)
            if model == reference_name or reference_name not in crossing:
                continue
            if reference_name != "float" and not model.startswith("mlgd"):
                continue
            judged = reference_name == judged_reference and (not cyclic_code or model.split(":")[0] == "mlgd")
            if value is None or reference is None:
                if judged:
                    failures.append(f"{model} against {reference_name} is not bracketed")
                continue
            gap = value - reference
            verdict = (", meets" if gap <= TARGET_GAP_DB else ", misses") + f" the {TARGET_GAP_DB} dB target"
            log(f"{model}: gap {gap:.3f} dB to {reference_name}{verdict if judged else ''}")
            if judged and gap > TARGET_GAP_DB:
                failures.append(f"{model} misses the target by {gap - TARGET_GAP_DB:.3f} dB")
    judged_models = [model for model in crossing if model != judged_reference
                     and (not cyclic_code or model.split(":")[0] == "mlgd")]
    if judged_reference not in crossing or not judged_models:
        failures.append(f"no model is judged against {judged_reference}")
    if args.out:
        with open(args.out, "w") as handle:
            handle.write("model,ebn0,frames,errors,fer,iterations\n")
            for row in rows:
                handle.write(f"{row[0]},{row[1]},{row[2]},{row[3]},{row[4]},{row[5]}\n")

    # Fail on a miss or on a crossing that the points do not bracket
    for failure in failures:
        log(f"accuracy: FAILED, {failure}")
    if not failures:
        log(f"accuracy: every judged gap meets the {TARGET_GAP_DB} dB target")
    return rows, crossing, not failures
