import os
import random
from pathlib import Path

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import kal_sim
from kal_model.packing import read_layouts

L_MAX = 8
PATTERNS = 16
PM_W = 12
PM_MAX = 4095
LEAF_METRIC_MAX = 4 * 127
PATH_W = 3
PATTERN_W = 4
SORT_LATENCY = read_layouts(Path(__file__).resolve().parents[2] / "rtl" / "kal_pkg.sv")[1]["SORT_LATENCY"]


# REFERENCE SELECTION


def reference_survivors(leaf, list_log2):
    """Best L extensions as (metric, parent, pattern), sorted on that tuple, invalid ones left out."""
    keys = sorted(
        (leaf["metric"][l][p], l, p) for l in range(len(leaf["metric"])) for p in range(PATTERNS) if leaf["valid"][l][p]
    )
    return keys[: 1 << list_log2]


# STIMULUS


def extension_leaf(pm, leaf_metric, valid):
    metric = [[min(PM_MAX, pm[l] + leaf_metric[l][p]) for p in range(PATTERNS)] for l in range(len(pm))]
    return {"metric": metric, "valid": valid}


def random_leaf(rng, paths):
    style = rng.choice(["spread", "ties", "saturated", "sparse", "frozen"])
    if style == "saturated":
        pm = [
            rng.choice([PM_MAX, PM_MAX - rng.randrange(LEAF_METRIC_MAX), rng.randrange(PM_MAX + 1)])
            for _ in range(paths)
        ]
    elif style == "ties":
        pm = [rng.choice([0, 1, 2]) for _ in range(paths)]
    else:
        pm = [rng.choice([0, rng.randrange(64), rng.randrange(PM_MAX + 1)]) for _ in range(paths)]

    if style == "ties":
        leaf_metric = [[rng.choice([0, 1, 2, 3]) for _ in range(PATTERNS)] for _ in range(paths)]
    else:
        leaf_metric = [[rng.randrange(LEAF_METRIC_MAX + 1) for _ in range(PATTERNS)] for _ in range(paths)]

    if style == "sparse":
        valid = [[rng.random() < 0.04 for _ in range(PATTERNS)] for _ in range(paths)]
    elif style == "frozen":
        active = [rng.random() < 0.6 for _ in range(paths)]
        frozen = rng.randrange(16)
        valid = [[active[l] and (p & frozen) == 0 for p in range(PATTERNS)] for l in range(paths)]
    else:
        valid = [[rng.random() < 0.8 for _ in range(PATTERNS)] for _ in range(paths)]
    return extension_leaf(pm, leaf_metric, valid)


def directed_leaves(paths):
    """Named corner cases, each with its list sizes."""
    every = [[True] * PATTERNS for _ in range(paths)]
    none = [[False] * PATTERNS for _ in range(paths)]
    flat = [[0] * PATTERNS for _ in range(paths)]
    cases = []

    cases.append(("all metrics equal", extension_leaf([100] * paths, flat, every)))
    cases.append(("all saturated", extension_leaf([PM_MAX] * paths, flat, every)))

    ramp = [[LEAF_METRIC_MAX - 20 * p for p in range(PATTERNS)] for _ in range(paths)]
    cases.append(("saturation reorders a path", extension_leaf([PM_MAX - 300] * paths, ramp, every)))

    ties = [[(p * 7) % 3 for p in range(PATTERNS)] for _ in range(paths)]
    cases.append(("parent and pattern break ties", extension_leaf([5, 4, 5, 4, 3, 5, 4, 3][:paths], ties, every)))

    cases.append(("no valid extension", extension_leaf([0] * paths, flat, none)))

    one = [row[:] for row in none]
    one[paths - 1][PATTERNS - 1] = True
    cases.append(("one valid extension", extension_leaf([0] * paths, flat, one)))

    few = [row[:] for row in none]
    few[0][3] = few[paths // 2][0] = few[paths - 1][9] = True
    cases.append(("three valid extensions", extension_leaf([9, 0, 7, 0, 2, 0, 1, 0][:paths], flat, few)))

    inactive = [[l % 2 == 0] * PATTERNS for l in range(paths)]
    low = [[0] * PATTERNS if l % 2 else [LEAF_METRIC_MAX] * PATTERNS for l in range(paths)]
    cases.append(("better inactive paths", extension_leaf([0] * paths, low, inactive)))

    frozen_u0 = [[l == 0 and p < 8 for p in range(PATTERNS)] for l in range(paths)]
    cases.append(("first leaf, one path", extension_leaf([0] * paths, ramp, frozen_u0)))

    descending = [[LEAF_METRIC_MAX - p for p in range(PATTERNS)] for _ in range(paths)]
    cases.append(("best patterns last", extension_leaf(list(range(paths, 0, -1)), descending, every)))
    return cases


# BENCH


class SortBench:
    def __init__(self, dut, paths):
        self.dut = dut
        self.paths = paths
        self.sent = []  # (cycle, leaf, list_log2)
        self.received = []  # (cycle, survivors)
        self.cycle = 0

    def drive(self, leaf=None, list_log2=3, flush=False):
        dut = self.dut
        if leaf is None:
            dut.i_valid.value = 0
        else:
            metric = 0
            valid = 0
            for l in range(self.paths):
                for p in range(PATTERNS):
                    index = l * PATTERNS + p
                    metric |= leaf["metric"][l][p] << (PM_W * index)
                    valid |= int(leaf["valid"][l][p]) << index
            dut.i_valid.value = 1
            dut.i_ext_metric.value = metric
            dut.i_ext_valid.value = valid
            dut.i_list_log2.value = list_log2
            self.sent.append((self.cycle, leaf, list_log2))
        dut.i_flush.value = int(flush)

    def sample(self):
        dut = self.dut
        if not int(dut.o_valid.value):
            assert int(dut.o_surv_valid.value) == 0, "survivor valid without o_valid"
            return
        valid = int(dut.o_surv_valid.value)
        parent = int(dut.o_surv_parent.value)
        pattern = int(dut.o_surv_pattern.value)
        metric = int(dut.o_surv_metric.value)
        survivors = []
        for r in range(L_MAX):
            if valid >> r & 1:
                survivors.append(
                    (
                        metric >> (PM_W * r) & PM_MAX,
                        parent >> (PATH_W * r) & 7,
                        pattern >> (PATTERN_W * r) & 15,
                    )
                )
        assert valid == (1 << len(survivors)) - 1, f"survivor valid {valid:08b} is not a thermometer"
        self.received.append((self.cycle, survivors))

    async def step(self, leaf=None, list_log2=3, flush=False):
        await FallingEdge(self.dut.clk)
        self.sample()
        self.drive(leaf, list_log2, flush)
        self.cycle += 1

    async def drain(self):
        for _ in range(SORT_LATENCY + 2):
            await self.step()

    def check(self, dropped=()):
        expected = [
            (cycle + SORT_LATENCY, reference_survivors(leaf, list_log2))
            for cycle, leaf, list_log2 in self.sent
            if cycle not in dropped
        ]
        assert len(self.received) == len(expected), f"{len(self.received)} results for {len(expected)} leaves"
        for (cycle, survivors), (due, reference) in zip(self.received, expected):
            assert cycle == due, f"result in cycle {cycle}, due in cycle {due}"
            assert survivors == reference, f"cycle {cycle}: got {survivors}, expected {reference}"
        count = len(self.received)
        self.sent.clear()
        self.received.clear()
        return count


async def start(dut):
    paths = int(os.environ.get("SORT_PATHS", L_MAX))
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_flush.value = 0
    dut.i_list_log2.value = 3
    dut.i_ext_metric.value = 0
    dut.i_ext_valid.value = 0
    bench = SortBench(dut, paths)
    for _ in range(3):
        await bench.step()
    dut.rst_n.value = 1
    return bench


def list_sizes(paths):
    return [s for s in (1, 2, 3) if (1 << s) <= paths]


# TESTS


@cocotb.test()
async def directed_cases(dut):
    bench = await start(dut)
    for name, leaf in directed_leaves(bench.paths):
        for list_log2 in list_sizes(bench.paths):
            await bench.step(leaf, list_log2)
            await bench.drain()
            try:
                bench.check()
            except AssertionError as error:
                raise AssertionError(f"{name}, L={1 << list_log2}: {error}") from None


@cocotb.test()
async def random_back_to_back(dut):
    bench = await start(dut)
    rng = random.Random(0x5047)
    for _ in range(600):
        await bench.step(random_leaf(rng, bench.paths), rng.choice(list_sizes(bench.paths)))
    await bench.drain()
    assert bench.check() == 600


@cocotb.test()
async def random_with_gaps(dut):
    bench = await start(dut)
    rng = random.Random(0x50A1)
    sent = 0
    for _ in range(800):
        if rng.random() < 0.5:
            await bench.step(random_leaf(rng, bench.paths), rng.choice(list_sizes(bench.paths)))
            sent += 1
        else:
            await bench.step()
    await bench.drain()
    assert bench.check() == sent


@cocotb.test()
async def flush_drops_leaves_in_flight(dut):
    bench = await start(dut)
    rng = random.Random(0xF105)
    for flush_at in range(SORT_LATENCY + 2):
        base = bench.cycle
        flush_cycle = base + SORT_LATENCY + 1 + flush_at
        for offset in range(3 * SORT_LATENCY):
            cycle = base + offset
            await bench.step(random_leaf(rng, bench.paths), rng.choice(list_sizes(bench.paths)), cycle == flush_cycle)
        await bench.drain()
        # A flush drops the leaf of its own cycle and those still in the stages; the one due at the flush comes out.
        dropped = range(flush_cycle - SORT_LATENCY + 1, flush_cycle + 1)
        kept = bench.check(dropped)
        assert kept == 3 * SORT_LATENCY - SORT_LATENCY


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await start(dut)
    rng = random.Random(0x4E5E)
    for _ in range(3):
        await bench.step(random_leaf(rng, bench.paths), 3 if bench.paths == L_MAX else 2)
    dut.rst_n.value = 0
    await bench.step()
    dut.rst_n.value = 1
    bench.sent.clear()
    for _ in range(SORT_LATENCY + 2):
        await bench.step()
    assert bench.received == [], "leaves in flight came out after reset"
    leaf = random_leaf(rng, bench.paths)
    await bench.step(leaf, 1)
    await bench.drain()
    assert bench.check() == 1


# RUNNER


@pytest.mark.parametrize("paths", [L_MAX, 4])
def test_sort(paths):
    kal_sim.run(
        f"kal_sort_l{paths}",
        "kal_sort",
        "test_sort",
        filelists=("kal_sort",),
        parameters={"L": paths},
        extra_env={"SORT_PATHS": str(paths)},
    )
