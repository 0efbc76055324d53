import os
import random
import re

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

import kal_sim
from kal_model.construction import frozen_set

N_MAX = 1024
LOG_N_MAX_UL = 10
LOG_N_MAX = int(os.environ.get("CONS_LOG_N_MAX", LOG_N_MAX_UL))  # size of the build under test
LEAVES_MAX = 128
K_MAX_DL = 164
K_W = 8
CRC_BITS = K_MAX_DL * K_W
CLASS_BITS = 2 * LEAVES_MAX
BUILD_CYCLES_MAX = 160
LEAF_FROZEN, LEAF_MIXED, LEAF_INFO = 0, 1, 2


# REFERENCE CONSTRUCTION, 3GPP TS 38.212 CLAUSES 5.3.1 AND 5.4.1.1


def ceil_div(num, den):
    return -((-num) // den)


def select_log2_n(k, e, n_max):
    """Clause 5.3.1.2 with R_min = 1/8."""
    log_e = (e - 1).bit_length()
    n1 = log_e - 1 if (8 * e <= 9 * (1 << (log_e - 1)) and 16 * k < 9 * e) else log_e
    n2 = (8 * k - 1).bit_length()
    return max(min(n1, n2, n_max), 5)


def prefrozen(k, e, n):
    """Q_F,tmp of clause 5.4.1.1."""
    j = subblock_interleaving(np.arange(n))
    frozen = set()
    if e < n:
        if 16 * k <= 7 * e:
            frozen |= {int(j[m]) for m in range(n - e)}
            if 4 * e >= 3 * n:
                limit = ceil_div(3 * n - 2 * e, 4)
            else:
                limit = ceil_div(9 * n - 4 * e, 16)
            frozen |= set(range(limit))
        else:
            frozen |= {int(j[m]) for m in range(e, n)}
    return frozen


def construct(k, e, n, n_pc, n_pc_wm):
    """Frozen mask (PC bits frozen) and PC positions; None when the set cannot hold K + n_PC bits."""
    order = [int(q) for q in frozen_pos_table if q < n]  # least reliable first
    excluded = prefrozen(k, e, n)
    usable = [q for q in order if q not in excluded]
    if len(usable) < k + n_pc:
        return None
    chosen = usable[len(usable) - (k + n_pc):]  # least reliable first
    pc = set()
    if n_pc:
        pc |= set(chosen[:n_pc - n_pc_wm])
        if n_pc_wm:
            most_reliable = chosen[n_pc:]
            lowest = min(bin(q).count("1") for q in most_reliable)
            pc.add([q for q in most_reliable if bin(q).count("1") == lowest][-1])
    info = set(chosen) - pc
    frozen = [int(i not in info) for i in range(n)]
    return frozen, sorted(pc)


def leaf_classes(frozen):
    classes = []
    for q in range(len(frozen) // 4):
        bits = frozen[4 * q:4 * q + 4]
        classes.append(LEAF_FROZEN if all(bits) else LEAF_INFO if not any(bits) else LEAF_MIXED)
    return classes


def crc_order(k, crc_il):
    return [int(v) for v in polar_precode_interleave(k)] if crc_il else list(range(k))


# CASES


def pdcch_cases(rng):
    cases = []
    for a in [1, 12, 20, 40, 57, 64, 100, 140]:
        for al in [1, 2, 4, 8, 16]:
            k = a + 24
            for e in [108 * al, max(k, 108 * al - rng.randrange(0, 108 * al // 2 + 1))]:
                if e < k:
                    continue
                cases.append(dict(k=k, e=e, log2_n=select_log2_n(k, e, 9), n_pc=0, n_pc_wm=0, crc_il=1))
    return cases


def uci_cases(rng):
    cases = []
    for a in [12, 15, 19]:
        k = a + 6
        for e in [k + 3, 30, 64, 100, 180, 196, 230, 400, 800, 1500]:
            if e < k + 3:
                continue
            wm = int(e - k + 3 > 192)
            cases.append(dict(k=k, e=e, log2_n=select_log2_n(k, e, 10), n_pc=3, n_pc_wm=wm, crc_il=0))
    for a in [20, 64, 200, 500, 900]:
        k = a + 11
        for e in [k, k + rng.randrange(1, 300), 2 * k + 5, 1024, 3000, 8000]:
            cases.append(dict(k=k, e=e, log2_n=select_log2_n(k, e, 10), n_pc=0, n_pc_wm=0, crc_il=0))
    return cases


def random_cases(rng, count):
    cases = []
    while len(cases) < count:
        log2_n = rng.randrange(5, 11)
        n = 1 << log2_n
        k = rng.randrange(1, min(n, K_MAX_DL) + 1)
        e = rng.choice([rng.randrange(k, n + 1), rng.randrange(n, 4 * n), rng.randrange(k, 2 * k + 2)])
        n_pc = rng.choice([0, 0, 3])
        wm = rng.choice([0, 1]) if n_pc else 0
        if construct(k, max(e, 1), n, n_pc, wm) is None:
            continue
        cases.append(dict(k=k, e=e, log2_n=log2_n, n_pc=n_pc, n_pc_wm=wm, crc_il=rng.choice([0, 1])))
    return cases


def all_cases():
    rng = random.Random(0xC0115)
    cases = pdcch_cases(rng) + uci_cases(rng) + random_cases(rng, 120)
    # PBCH
    cases.append(dict(k=56, e=864, log2_n=9, n_pc=0, n_pc_wm=0, crc_il=1))
    # single information leaf at N=32
    cases += [dict(k=k, e=32, log2_n=5, n_pc=0, n_pc_wm=0, crc_il=0) for k in range(1, 5)]
    cases = [c for c in cases if c["log2_n"] <= LOG_N_MAX]
    return [c for c in cases if construct(c["k"], c["e"], 1 << c["log2_n"], c["n_pc"], c["n_pc_wm"]) is not None]


def edge(k, e, log2_n, n_pc=0, n_pc_wm=0, crc_il=0):
    return dict(k=k, e=e, log2_n=log2_n, n_pc=n_pc, n_pc_wm=n_pc_wm, crc_il=crc_il)


# (case, rate matching) at the limits of K, E and N and at the switching points of pre-freezing
RANGE_EDGES = [
    (edge(25, 25, 5, crc_il=1), "shorten"),  # smallest downlink K at E = K
    (edge(32, 32, 5, crc_il=1), "repeat"),  # K = E = N
    (edge(164, 164, 9, crc_il=1), "shorten"),  # largest downlink K under an explicit N = 512
    (edge(164, 1728, 9, crc_il=1), "repeat"),
    (edge(164, 384, 9, crc_il=1), "puncture"),  # 4E = 3N, where the low-index bound changes
    (edge(164, 383, 9, crc_il=1), "puncture"),
    (edge(161, 368, 9, crc_il=1), "puncture"),  # 16K = 7E
    (edge(162, 368, 9, crc_il=1), "shorten"),
    (edge(83, 192, 8, crc_il=1), "puncture"),
    (edge(83, 191, 8, crc_il=1), "puncture"),
    (edge(41, 96, 7, crc_il=1), "puncture"),
    (edge(41, 95, 7, crc_il=1), "puncture"),
    (edge(20, 48, 6, n_pc=3), "puncture"),
    (edge(20, 47, 6, n_pc=3), "puncture"),
    (edge(311, 768, 10), "puncture"),
    (edge(311, 767, 10), "puncture"),
    (edge(336, 768, 10), "puncture"),
    (edge(337, 768, 10), "shorten"),
    (edge(25, 768, 10, n_pc=3, n_pc_wm=1), "puncture"),
    (edge(25, 767, 10, n_pc=3, n_pc_wm=1), "puncture"),
    (edge(18, 42, 10, n_pc=3), "puncture"),  # fewest coded bits that puncture N = 1024
    (edge(18, 41, 10, n_pc=3), "shorten"),
    (edge(18, 21, 10, n_pc=3), "shorten"),  # E = K + n_PC at N = 1024
    (edge(1023, 1023, 10), "shorten"),  # largest uplink K
    (edge(1023, 1087, 10), "repeat"),
    (edge(25, 8192, 5, n_pc=3, n_pc_wm=1), "repeat"),  # largest E at the smallest N
]


def rate_matching(case):
    n = 1 << case["log2_n"]
    if case["e"] >= n:
        return "repeat"
    return "puncture" if 16 * case["k"] <= 7 * case["e"] else "shorten"


# BENCH


def split_tables(value):
    crc = value & ((1 << CRC_BITS) - 1)
    value >>= CRC_BITS
    classes = value & ((1 << CLASS_BITS) - 1)
    value >>= CLASS_BITS
    pc = value & ((1 << N_MAX) - 1)
    frozen = value >> N_MAX
    return {
        "frozen": [(frozen >> i) & 1 for i in range(N_MAX)],
        "pc": [(pc >> i) & 1 for i in range(N_MAX)],
        "class": [(classes >> (2 * q)) & 3 for q in range(LEAVES_MAX)],
        "crc": [(crc >> (K_W * j)) & 0xFF for j in range(K_MAX_DL)],
    }


PORTS = ("srch", "enc")
FIELDS = ["k", "e", "log2_n", "n_pc", "n_pc_wm", "crc_il"]
# Valid requests that differ from each other in every field, held on the ports when they should not be used
DECOYS = [
    dict(k=17, e=40, log2_n=5, n_pc=3, n_pc_wm=1, crc_il=0),
    dict(k=30, e=100, log2_n=6, n_pc=0, n_pc_wm=0, crc_il=1),
]


def tables_of(case):
    frozen, pc = construct(case["k"], case["e"], 1 << case["log2_n"], case["n_pc"], case["n_pc_wm"])
    return frozen, pc, crc_order(case["k"], case["crc_il"])


def decoy_for(case, skip=None):
    """A decoy whose tables differ from those of case (and of skip), so a build from the wrong values shows."""
    for decoy in DECOYS:
        if tables_of(decoy) != tables_of(case) and (skip is None or tables_of(decoy) != tables_of(skip)):
            return decoy
    raise AssertionError(f"no decoy differs from {case}")


def drive(dut, port, case):
    for name in FIELDS:
        getattr(dut, f"i_{port}_{name}").value = case[name]


def other(port):
    return PORTS[1 - PORTS.index(port)]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    for port in PORTS:
        getattr(dut, f"i_{port}_build").value = 0
        getattr(dut, f"i_{port}_swap").value = 0
        drive(dut, port, dict(k=0, e=0, log2_n=5, n_pc=0, n_pc_wm=0, crc_il=0))
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def pulse_build(dut, case, port):
    """One-cycle build pulse on one port while the other port holds a decoy. Both ports hold decoys afterwards,
    since the parameters must be taken in the pulse cycle only."""
    decoy = decoy_for(case)
    drive(dut, port, case)
    drive(dut, other(port), decoy)
    getattr(dut, f"i_{port}_build").value = 1
    await FallingEdge(dut.clk)
    getattr(dut, f"i_{port}_build").value = 0
    drive(dut, port, decoy)


async def build(dut, case, port="srch"):
    """Pulse a build on one port, wait for o_built and return the cycles it took."""
    await FallingEdge(dut.clk)
    assert int(dut.o_busy.value) == 0
    await pulse_build(dut, case, port)
    cycles = 1
    while int(dut.o_built.value) == 0:
        assert int(dut.o_busy.value) == 1, "build stopped without o_built"
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= 2 * BUILD_CYCLES_MAX, "build hangs"
    return cycles


async def wait_built(dut):
    for _ in range(2 * BUILD_CYCLES_MAX):
        if int(dut.o_built.value):
            return
        await FallingEdge(dut.clk)
    raise AssertionError("build hangs")


async def swap(dut, port="srch"):
    await FallingEdge(dut.clk)
    getattr(dut, f"i_{port}_swap").value = 1
    await FallingEdge(dut.clk)
    getattr(dut, f"i_{port}_swap").value = 0
    assert int(dut.o_built.value) == 0


def check_tables(tables, case):
    k, e, log2_n = case["k"], case["e"], case["log2_n"]
    n = 1 << log2_n
    frozen, pc = construct(k, e, n, case["n_pc"], case["n_pc_wm"])
    label = f"K={k} E={e} N={n} nPC={case['n_pc']} wm={case['n_pc_wm']} IL={case['crc_il']}"
    assert tables["frozen"][:n] == frozen, f"{label}: frozen mask"
    assert [i for i in range(n) if tables["pc"][i]] == pc, f"{label}: PC positions"
    if n <= 4 * LEAVES_MAX:
        assert tables["class"][:n // 4] == leaf_classes(frozen), f"{label}: leaf classes"
    if k <= K_MAX_DL:
        assert tables["crc"][:k] == crc_order(k, case["crc_il"]), f"{label}: CRC-chain index"
    # Entries past N and past K hold what setup wrote, at every build size.
    assert all(tables["frozen"][n:]) and not any(tables["pc"][n:]), f"{label}: masks past N"
    assert all(c == LEAF_FROZEN for c in tables["class"][n // 4:]), f"{label}: leaf classes past N"
    assert tables["crc"][k:] == list(range(k, K_MAX_DL)), f"{label}: CRC-chain index past K"


@cocotb.test()
async def construction_matches_reference(dut):
    """Frozen mask, PC positions, leaf classes and CRC order against the reference built on py3gpp tables."""
    await start(dut)
    cases = all_cases()
    kinds = {}
    ports = {}
    worst = 0
    for i, case in enumerate(cases):
        # every pairing of build port and swap port
        build_port, swap_port = PORTS[i % 2], PORTS[(i // 2) % 2]
        cycles = await build(dut, case, build_port)
        worst = max(worst, cycles) if case["log2_n"] == LOG_N_MAX else worst
        await swap(dut, swap_port)
        check_tables(split_tables(int(dut.o_tables.value)), case)
        kind = rate_matching(case) + ("/pc" if case["n_pc"] else "")
        kinds[kind] = kinds.get(kind, 0) + 1
        ports[(build_port, swap_port)] = ports.get((build_port, swap_port), 0) + 1
    dut._log.info(f"{len(cases)} constructions {kinds}, longest build at N={1 << LOG_N_MAX} {worst} cycles")
    dut._log.info(f"build and swap ports {ports}")
    assert len(ports) == 4
    for kind in ["repeat", "puncture", "shorten", "repeat/pc", "puncture/pc", "shorten/pc"]:
        assert kinds.get(kind, 0) > 0, f"no {kind} case"
    assert 0 < worst <= BUILD_CYCLES_MAX


@cocotb.test()
async def range_edge_constructions(dut):
    """Limits of K, E and N and the switching points of pre-freezing, against the reference."""
    await start(dut)
    cases = [case for case, _ in RANGE_EDGES if case["log2_n"] <= LOG_N_MAX]
    for i, case in enumerate(cases):
        await build(dut, case, PORTS[i % 2])
        await swap(dut, PORTS[(i + 1) % 2])
        check_tables(split_tables(int(dut.o_tables.value)), case)
    assert cases


@cocotb.test()
async def repetition_matches_py3gpp_ranking(dut):
    """Without pre-freezing, the information set equals py3gpp generate_5g_ranking."""
    await start(dut)
    rng = random.Random(0x5EED)
    for i in range(24):
        log2_n = rng.randrange(5, LOG_N_MAX + 1)
        n = 1 << log2_n
        k = rng.randrange(1, min(n, K_MAX_DL) + 1)
        case = dict(k=k, e=n + rng.randrange(0, 3 * n), log2_n=log2_n, n_pc=0, n_pc_wm=0, crc_il=0)
        await build(dut, case, PORTS[i % 2])
        await swap(dut, PORTS[i % 2])
        tables = split_tables(int(dut.o_tables.value))
        _, info = generate_5g_ranking(k, n)
        assert [i for i in range(n) if not tables["frozen"][i]] == [int(i) for i in info], f"K={k} N={n}"


@cocotb.test()
async def double_buffer_holds_current(dut):
    """A build fills the spare half while the current half reads unchanged, and a swap exchanges them."""
    await start(dut)
    first = dict(k=64, e=864, log2_n=9, n_pc=0, n_pc_wm=0, crc_il=1)
    second = dict(k=40, e=100, log2_n=7, n_pc=0, n_pc_wm=0, crc_il=1)
    await build(dut, first)
    await swap(dut)
    current = int(dut.o_tables.value)

    await FallingEdge(dut.clk)
    await pulse_build(dut, second, "enc")
    cycles = 1
    while int(dut.o_built.value) == 0:
        assert int(dut.o_tables.value) == current, "current tables changed during a build"
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= 2 * BUILD_CYCLES_MAX, "build hangs"
    assert int(dut.o_tables.value) == current
    check_tables(split_tables(current), first)
    await swap(dut, "enc")
    check_tables(split_tables(int(dut.o_tables.value)), second)
    await swap(dut)
    assert int(dut.o_tables.value) == current


@cocotb.test()
async def swap_and_build_in_one_cycle(dut):
    """A swap together with a build makes the built half current and builds into the other."""
    await start(dut)
    first = dict(k=30, e=60, log2_n=6, n_pc=0, n_pc_wm=0, crc_il=0)
    second = dict(k=100, e=300, log2_n=9, n_pc=0, n_pc_wm=0, crc_il=1)
    for port in PORTS:
        await build(dut, first, other(port))
        await FallingEdge(dut.clk)
        getattr(dut, f"i_{port}_swap").value = 1
        await pulse_build(dut, second, port)
        getattr(dut, f"i_{port}_swap").value = 0
        await wait_built(dut)
        check_tables(split_tables(int(dut.o_tables.value)), first)
        await swap(dut, port)
        check_tables(split_tables(int(dut.o_tables.value)), second)


@cocotb.test()
async def build_takes_the_pulsing_port_parameters(dut):
    """With both ports holding valid requests, a build uses the parameters of the port that pulses, and only those
    of its pulse cycle."""
    await start(dut)
    requests = {
        "srch": dict(k=40, e=100, log2_n=6, n_pc=0, n_pc_wm=0, crc_il=1),
        "enc": dict(k=18, e=120, log2_n=7, n_pc=3, n_pc_wm=1, crc_il=0),
    }
    assert tables_of(requests["srch"]) != tables_of(requests["enc"])
    assert all(requests["srch"][name] != requests["enc"][name] for name in FIELDS)
    for port in PORTS + PORTS:
        await FallingEdge(dut.clk)
        drive(dut, other(port), requests[other(port)])
        drive(dut, port, requests[port])
        getattr(dut, f"i_{port}_build").value = 1
        await FallingEdge(dut.clk)
        getattr(dut, f"i_{port}_build").value = 0
        # the pulsing port changes its values while the build runs, the other keeps its own
        drive(dut, port, decoy_for(requests[port], requests[other(port)]))
        await wait_built(dut)
        await swap(dut, other(port))
        check_tables(split_tables(int(dut.o_tables.value)), requests[port])


# PORT COLLISION
# Each of these stops the simulator on purpose, so the regression run skips them and test_port_collision selects
# them one at a time.


async def collide(dut, signal):
    """Pulse one request signal on both ports in the same cycle, with valid parameters on both."""
    await start(dut)
    await build(dut, DECOYS[0], "srch")
    await swap(dut, "enc")
    await FallingEdge(dut.clk)
    for port, case in zip(PORTS, DECOYS):
        drive(dut, port, case)
        getattr(dut, f"i_{port}_{signal}").value = 1
    await FallingEdge(dut.clk)
    for port in PORTS:
        getattr(dut, f"i_{port}_{signal}").value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    raise AssertionError(f"{signal} on both ports did not stop the simulator")


@cocotb.test(skip=True)
async def collision_of_builds(dut):
    await collide(dut, "build")


@cocotb.test(skip=True)
async def collision_of_swaps(dut):
    await collide(dut, "swap")


def test_range_edges_reference_matches_model():
    """Every edge is where its row says, and the reference and the model give the same frozen mask and PC bits."""
    wrong = []
    for case, kind in RANGE_EDGES:
        n = 1 << case["log2_n"]
        frozen, pc = construct(case["k"], case["e"], n, case["n_pc"], case["n_pc_wm"])
        model_frozen, model_pc, _ = frozen_set(n, case["k"], case["e"], case["n_pc"], case["n_pc_wm"])
        model = ([int(bit) for bit in model_frozen | model_pc], [int(i) for i in np.flatnonzero(model_pc)])
        if rate_matching(case) != kind:
            wrong.append(f"{case} is {rate_matching(case)}")
        elif (frozen, pc) != model:
            wrong.append(f"{case}: the reference and the model differ")
    assert not wrong, "\n".join(wrong)


# RUNNER


@pytest.mark.parametrize("log_n_max", [LOG_N_MAX_UL, 7])
def test_cons(log_n_max):
    """The reduced build runs the two reference comparisons on the codes it holds."""
    full = log_n_max == LOG_N_MAX_UL
    kal_sim.run(
        "kal_cons" if full else f"kal_cons_n{log_n_max}",
        "kal_cons",
        "test_cons",
        filelists=("kal_cons",),
        parameters={"LOG_N_MAX": log_n_max},
        test_filter=None if full else ("construction_matches_reference|repetition_matches_py3gpp_ranking|"
                                        "build_takes_the_pulsing_port_parameters|range_edge_constructions"),
        extra_env={"CONS_LOG_N_MAX": str(log_n_max)},
    )


@pytest.mark.parametrize("signal", ["build", "swap"])
def test_port_collision(signal):
    """Pulses of both ports in one cycle stop the simulator on the kal_cons assertion of that signal."""
    condition = f"!(i_srch_{signal} && i_enc_{signal})"
    rtl = (kal_sim.REPO / "rtl" / "kal_cons.sv").read_text().splitlines()
    lines = [n for n, text in enumerate(rtl, 1) if "assert property" in text and condition in text]
    assert len(lines) == 1, f"kal_cons.sv holds {len(lines)} assertions of {condition}"
    with pytest.raises(AssertionError) as stop:
        kal_sim.run("kal_cons", "kal_cons", "test_cons", filelists=("kal_cons",),
                    parameters={"LOG_N_MAX": LOG_N_MAX_UL}, test_filter=f"collision_of_{signal}s$",
                    extra_env={"CONS_LOG_N_MAX": str(LOG_N_MAX_UL)})
    report = str(stop.value)
    assert re.search(rf"kal_cons\.sv:{lines[0]}:.*Assertion failed", report), f"no stop on line {lines[0]}\n{report}"
    assert f"1 of 1 cocotb tests failed\n  collision_of_{signal}s (SimFailure" in report, report


@pytest.mark.parametrize("k,e,log2_n", [(64, 864, 9), (164, 200, 8), (25, 30, 5)])
def test_reference_is_consistent(k, e, log2_n):
    """The reference keeps K + n_PC unfrozen positions and freezes every Q_F,tmp position."""
    n = 1 << log2_n
    frozen, _ = construct(k, e, n, 0, 0)
    assert n - sum(frozen) == k
    assert all(frozen[q] for q in prefrozen(k, e, n))
