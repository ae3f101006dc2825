# Edge order and cycle prediction

import math
from dataclasses import dataclass

from . import codes

SLOT = 4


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


def report(name="g64_r56", lanes=8, p1=16, p2=20, basis=44, iterations=10, show_orders=False, log=print):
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
    return results
