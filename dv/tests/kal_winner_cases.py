import json
from pathlib import Path

import numpy as np

from kal_model.construction import LEAF_FROZEN, MODE_PBCH, MODE_PDCCH, custom_code

CASES = Path(__file__).resolve().parent / "cases" / "winner.json"
PM_MAX = 4095
ABS_MAX = (1 << 20) - 1
MODES = {"PDCCH": MODE_PDCCH, "PBCH": MODE_PBCH}


def load():
    """Winner cases as dictionaries, each with its code built."""
    cases = json.loads(CASES.read_text())["cases"]
    for case in cases:
        case["code"] = custom_code(case["n"], case["info"], MODES[case["mode"]])
        case["chan"] = np.asarray(case["chan"], dtype=np.int64)
    return cases


def lowest_bit(mask):
    return (mask & -mask).bit_length() - 1 if mask else 0


def ranked_first(pm, paths):
    """Path of the list with the smallest metric, the lower index winning a tie."""
    return min(paths, key=lambda path: (int(pm[path]), path))


def absolute(entry, path):
    return min(ABS_MAX, int(entry["pm"][path]) + int(entry["offset"]))


def decided_bits(code, trace, path):
    """Information bits of a path after the last traced leaf, in decoding order, followed back through the trace."""
    u = np.zeros(code.n, dtype=np.int64)
    for entry in reversed(trace):
        pattern = int(entry["pattern"][path])
        q = entry["leaf"]
        u[4 * q:4 * q + 4] = [(pattern >> (3 - i)) & 1 for i in range(4)]
        path = int(entry["parent"][path])
    return u[code.info_pos]


def shadowing_paths(case, trace, winner):
    """Paths that rank ahead of the winner, have an empty mask and match its payload and unmasked CRC bits."""
    code = case["code"]
    end = trace[-1]
    compare = code.crc_idx < code.a + 8
    bits = decided_bits(code, trace, winner)
    ahead = [path for path in np.flatnonzero(end["active"])
             if (end["pm"][path], path) < (end["pm"][winner], winner) and not end["alive"][path]]
    return [int(path) for path in ahead
            if np.array_equal(decided_bits(code, trace, path)[compare], bits[compare])]


# EXPECTED OUTCOME FROM THE TRACE

def expected(case, outcome):
    """Outcome of the case by the winner and stopping rules applied to the model's trace, with each case's
    property asserted so that the case cannot pass by chance.

    Returns the record fields that the rules fix: status name, path, RNTI index, MULTI and absolute metric.
    """
    code = case["code"]
    trace = outcome["trace"]
    kind = case["kind"]
    assert len(trace) == outcome["leaves"], f"{case['name']}: trace has {len(trace)} leaves"
    end = trace[-1]
    active = np.flatnonzero(end["active"])
    unfailed = [int(path) for path in active if not end["failed"][path]]

    if kind == "gated_stop":
        assert outcome["leaves"] < code.leaves, f"{case['name']}: reached the last leaf"
        assert end["frozen"], f"{case['name']}: stopping leaf {end['leaf']} has information bits"
        before = trace[-2]
        unfailed_before = [p for p in np.flatnonzero(before["active"]) if not before["failed"][p]]
        assert min(absolute(before, p) for p in unfailed_before) <= case["gate"]
        assert min(absolute(end, p) for p in unfailed) > case["gate"]
        path = ranked_first(end["pm"], unfailed)
        assert path != unfailed[0] and end["pm"][path] < end["pm"][unfailed[0]], (
            f"{case['name']}: the smallest metric is on the lowest unfailed path {unfailed[0]}")
        mask = int(end["alive"][path])
        return {"status": "GATED", "path": path, "rnti_idx": lowest_bit(mask),
                "multi": len(unfailed) > 1 or bin(mask).count("1") > 1, "abs_metric": absolute(end, path)}

    assert outcome["leaves"] == code.leaves, f"{case['name']}: stopped after {outcome['leaves']} leaves"
    eligible = [path for path in unfailed if end["alive"][path]]
    assert len(eligible) >= 1, f"{case['name']}: no unfailed path"
    winner = ranked_first(end["pm"], eligible)
    lowest = eligible[0]
    pm = end["pm"]

    if kind == "reorder":
        last_info = max(q for q in range(code.leaves) if code.leaf_class[q] != LEAF_FROZEN)
        after = trace[last_info]
        assert all(entry["frozen"] for entry in trace[last_info + 1:])
        assert last_info < code.leaves - 1, f"{case['name']}: no frozen leaf after the last information leaf"
        assert lowest < winner, f"{case['name']}: the lowest unfailed path {lowest} is the winner"
        assert after["pm"][lowest] < after["pm"][winner], (
            f"{case['name']}: path {lowest} does not rank ahead of path {winner} after leaf {last_info}")
        assert pm[winner] < pm[lowest]
    elif kind == "tie":
        tied = [path for path in eligible if pm[path] == pm[winner]]
        assert len(tied) >= 2, f"{case['name']}: no tie on the smallest metric"
        assert winner == tied[0] and pm[lowest] > pm[winner], (
            f"{case['name']}: the lowest unfailed path {lowest} takes part in the tie")
    elif kind == "saturated":
        assert all(pm[path] == PM_MAX for path in unfailed), f"{case['name']}: an unfailed path is not saturated"
        assert absolute(end, winner) <= case["gate"], f"{case['name']}: the gate alone stops the winner"
    else:
        raise ValueError(f"unknown case kind {kind}")

    # A PBCH path never shadows, and a PDCCH path can only shadow a winner whose payload it repeats
    if code.mode == MODE_PDCCH:
        assert not shadowing_paths(case, trace, winner), f"{case['name']}: the winner can be shadowed"

    mask = int(end["alive"][winner])
    status = "GATED" if pm[winner] == PM_MAX or absolute(end, winner) > case["gate"] else "HIT"
    return {"status": status, "path": winner, "rnti_idx": lowest_bit(mask),
            "multi": len(unfailed) > 1 or bin(mask).count("1") > 1, "abs_metric": absolute(end, winner)}
