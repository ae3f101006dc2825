# Edge order and cycle prediction

import math
from dataclasses import dataclass

from . import codes

SLOT = 4
WORDS = {2: "two", 3: "three", 4: "four"}


def group_symbols(z, lanes, group, shift):
    """Symbols of a column read or written by one group of lanes."""
    return {(lanes * group + lane + shift) % z for lane in range(lanes) if lanes * group + lane < z}


def groups(z, lanes):
    return math.ceil(z / lanes)


def feeding_columns(code, layer, lanes=8):
    """Columns of a layer whose last-group writes meet the reads of group 0
    of the next layer (wrapping to layer 0)."""
    following = (layer + 1) % code.rows
    last = groups(code.z, lanes) - 1
    next_shift = {entry.col: entry.shift for entry in code.layer(following)}
    result = set()
    for entry in code.layer(layer):
        if entry.col not in next_shift:
            continue
        written = group_symbols(code.z, lanes, last, entry.shift)
        read = group_symbols(code.z, lanes, 0, next_shift[entry.col])
        if written & read:
            result.add(entry.col)
    return result


def phase_orders(code, lanes=8, rule=True):
    """Edge positions in phase-1 and phase-2 order for every layer."""
    orders = {}
    for layer in range(code.rows):
        entries = code.layer(layer)
        table = list(range(len(entries)))
        if not rule:
            orders[layer] = (table, table)
            continue
        previous = (layer - 1) % code.rows
        fed = feeding_columns(code, previous, lanes)
        feeds = feeding_columns(code, layer, lanes)
        phase1 = [n for n in table if entries[n].col not in fed] + [n for n in table if entries[n].col in fed]
        phase2 = [n for n in table if entries[n].col in feeds] + [n for n in table if entries[n].col not in feeds]
        orders[layer] = (phase1, phase2)
    return orders


@dataclass
class Prediction:
    cycles: int  # first phase-1 read to last APP write
    per_iteration: list
    boundary_stalls: list  # phase-1 stall cycles at each layer boundary
    ideal: int
    init: int


def predict(code, lanes=8, p1=16, p2=20, basis=44, iterations=10, rule=True):
    """Cycle model of the decode core.

    Each lane takes one vector per slot in each stream. A phase-1 read of a
    symbol waits for its last phase-2 write to complete, and for the check
    state of its (layer, group) to be written. The check state is ready P1 +
    basis cycles after the last phase-1 read of the group. A phase-2 re-read
    issues once the state is ready and completes its write P2 cycles later.
    The trellis is double-buffered, so phase 1 of a group waits for the basis
    of the group two before it. The phase-2 stream takes the groups in order,
    one vector per slot."""
    orders = phase_orders(code, lanes, rule)
    group_count = groups(code.z, lanes)
    layer_entries = [code.layer(layer) for layer in range(code.rows)]

    write_done = {}  # symbol -> cycle its last write completes
    state_done = {}  # (layer, group) -> cycle its state is written
    t1_next = 0  # next free phase-1 slot
    t2_next = 0  # next free phase-2 slot
    history = []  # (state ready, phase-2 end) per group in order
    per_iteration = []
    boundary_stalls = []
    last_write = 0
    iteration_start = 0

    for iteration in range(iterations):
        for layer in range(code.rows):
            entries = layer_entries[layer]
            phase1, phase2 = orders[layer]
            layer_stall = 0
            for group in range(group_count):
                # Limit run-ahead by the two trellis buffers
                earliest = t1_next
                if len(history) >= 2:
                    earliest = max(earliest, history[-2][0])
                earliest = max(earliest, state_done.get((layer, group), 0))

                # Phase 1 reads, stalling on pending writes
                t = earliest
                for n in phase1:
                    entry = entries[n]
                    symbols = group_symbols(code.z, lanes, group, entry.shift)
                    ready = max((write_done.get(entry.col * code.z + s, 0) for s in symbols), default=0)
                    issue = max(t, ready)
                    if group == 0:
                        layer_stall += issue - t
                    t = issue + SLOT
                last_read = t - SLOT
                t1_next = t
                state_ready = last_read + p1 + basis

                # Phase 2 re-reads and writes
                t2 = max(t2_next, state_ready)
                for n in phase2:
                    entry = entries[n]
                    for s in group_symbols(code.z, lanes, group, entry.shift):
                        write_done[entry.col * code.z + s] = t2 + p2
                    t2 += SLOT
                t2_next = t2
                phase2_end = t2 - SLOT + p2
                state_done[(layer, group)] = phase2_end
                last_write = max(last_write, phase2_end)
                history.append((state_ready, phase2_end))
            boundary_stalls.append(layer_stall)
        per_iteration.append(last_write - iteration_start)
        iteration_start = last_write

    ideal = iterations * sum(group_count * len(e) * SLOT for e in layer_entries)
    init = math.ceil(code.n / max(1, lanes // 4))
    return Prediction(last_write, per_iteration, boundary_stalls, ideal, init)


@dataclass
class PipesPrediction:
    per_codeword: int  # steady state, cycles between codewords
    decode: int  # one core, first phase-1 read to last APP write
    init: int
    stage: int
    output: int
    period: int  # steady state, cycles between two decodes on one core
    finish: list  # per job, cycle of the done handshake
    cores: list  # per job, the core it went to


def predict_pipes(code, pipes=2, lanes=8, p1=16, p2=20, basis=44, iterations=10, jobs=12, read_latency=40,
                  init_latency=17, beat_bytes=16):
    """Steady state of equal decodes on several cores with one shared front end.

    The staging of a job streams its LLRs at the pace of the rate matcher,
    one bit LLR per cycle and so one beat in beat_bytes cycles, after a read
    round trip, and starts once the init of the job before it has emptied the
    staging RAM. The init goes through the one nbl_symllr, one job at a time,
    at LANES/4 symbols per cycle plus a pipeline latency of init_latency
    cycles, 773 cycles in all at the default code. A staged decode
    goes to the lowest empty core, and when no core is empty to the core whose
    output nbl_out is reading, where the init holds its last row until that
    output read ends. Each core decodes for the cycles of the one-core
    predictor. The one nbl_out reads the finished cores in the order they
    finish, one APP row per cycle, and a core is empty once its rows are read.
    Completions are in job order and wait for nothing else, so they are left
    out."""
    decode = predict(code, lanes, p1, p2, basis, iterations, True).cycles
    init = math.ceil(code.n / max(1, lanes // 4)) + init_latency
    stage = math.ceil(code.n * code.p / beat_bytes) * beat_bytes + read_latency
    output = math.ceil(code.k / lanes)

    staging_free = 0  # staging RAM emptied by the last init
    symllr_free = 0
    out_free = 0  # nbl_out done with the last output
    out_start = [None] * pipes  # output read of the last job of each core
    out_end = [0] * pipes
    finish = []
    cores = []
    for _ in range(jobs):
        staged = staging_free + stage
        ready = max(staged, symllr_free)

        # Offer to an empty core, else to the core that nbl_out reads
        def offered(core):
            return ready if out_start[core] is None else max(ready, out_start[core])

        when = min(offered(core) for core in range(pipes))
        empty = [core for core in range(pipes) if out_end[core] <= when and offered(core) <= when]
        core = empty[0] if empty else min(range(pipes), key=offered)

        # Hold the init until the output read of its core ends
        init_end = max(when + init, out_end[core] + 1)
        symllr_free = init_end
        staging_free = init_end
        done = init_end + decode

        # Read outputs in the order of finishing, which is job order for equal decodes
        start = max(done, out_free)
        out_free = start + output
        out_start[core] = start
        out_end[core] = out_free
        finish.append(done)
        cores.append(core)

    window = pipes * max(1, (jobs // 2) // pipes)
    per_codeword = math.ceil((finish[-1] - finish[-1 - window]) / window)
    period = finish[-1] - finish[-1 - pipes]
    return PipesPrediction(per_codeword, decode, init, stage, output, period, finish, cores)


def report(name="g64_r56", lanes=8, p1=16, p2=20, basis=44, iterations=10, show_orders=False, log=print,
           pipes=2, read_latency=40):
    code = codes.by_name(name)
    log(f"code {name}: Z={code.z}, rows={code.rows}, dc={code.degrees()}, LANES={lanes}, "
        f"P1={p1}, P2={p2}, basis={basis}, {iterations} iterations")
    for layer in range(code.rows):
        feeds = sorted(feeding_columns(code, layer, lanes))
        log(f"  layer {layer} feeds layer {(layer + 1) % code.rows} through columns {feeds}")
    if show_orders:
        for layer, (phase1, phase2) in phase_orders(code, lanes, True).items():
            log(f"  layer {layer} phase-1 order {phase1}")
            log(f"  layer {layer} phase-2 order {phase2}")
    results = {}
    for rule, label in ((True, "ordering rule"), (False, "table order")):
        prediction = predict(code, lanes, p1, p2, basis, iterations, rule)
        results[label] = prediction
        stalls = prediction.boundary_stalls
        log(f"  {label}: {prediction.cycles} cycles decode ({prediction.cycles / iterations:.0f} per iteration, "
            f"ideal {prediction.ideal}), boundary stall mean {sum(stalls) / len(stalls):.1f} "
            f"max {max(stalls)}, plus APP init {prediction.init} = {prediction.cycles + prediction.init} per codeword")
    if pipes > 1:
        shared = predict_pipes(code, pipes, lanes, p1, p2, basis, iterations, read_latency=read_latency)
        results["pipes"] = shared
        log(f"  {WORDS.get(pipes, pipes)} cores, ordering rule: decode {shared.decode} and init {shared.init} "
            f"per core, {shared.period} between decodes on one core, front end {shared.stage + shared.init} "
            f"per decode (stage {shared.stage}, init {shared.init}), output {shared.output} "
            f"= {shared.per_codeword} per codeword")
    return results
