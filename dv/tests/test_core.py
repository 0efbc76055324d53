from collections import Counter
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import kal_sim
import kal_model as km
import kal_winner_cases
from kal_model.construction import LEAF_FROZEN, MODE_NOCRC, MODE_PBCH, MODE_PDCCH, build_code, custom_code
from kal_model.packing import read_layouts
from kal_model.stimulus import codeword, dci_frames, near_pair_channel, noise_channel

REPO = Path(__file__).resolve().parents[2]
LAYOUTS, PARAMS = read_layouts(REPO / "rtl" / "kal_pkg.sv")
ATT = LAYOUTS["core_att_t"]
RESULT = LAYOUTS["core_result_t"]
TRACE = LAYOUTS["core_trace_t"]
TABLES = LAYOUTS["cons_tables_t"]

LANES = PARAMS["LANES"]
L_MAX = PARAMS["L_MAX"]
N_MAX_UL = PARAMS["N_MAX_UL"]
LEAVES_MAX = PARAMS["LEAVES_MAX"]
K_MAX_DL = PARAMS["K_MAX_DL"]
A_MAX_DCI = PARAMS["A_MAX_DCI"]
SORT_LATENCY = PARAMS["SORT_LATENCY"]
ABORTED = km.STATUS["ABORTED"]
GATED = km.STATUS["GATED"]
HIT = km.STATUS["HIT"]
WATCHDOG = km.STATUS["WATCHDOG"]
STATUS_NAMES = {value: name for name, value in km.STATUS.items()}
METRIC_THR = 512
SHADOW_MARGIN = 64
ABORT_LIMIT = 16
LATENCY_TARGET = 1200
NOISE_TARGET = 600
NOISE_ATTEMPTS = 32
WATCHDOG_MAX = 1200
WATCHDOG_LEAF = 8
WATCHDOG_MARGIN = 64
START_END_CYCLES = 4
RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)


# PACKING

def pack_tables(code):
    frozen = np.ones(N_MAX_UL, dtype=np.int64)
    frozen[:code.n] = code.frozen
    classes = [int(c) for c in code.leaf_class] + [LEAF_FROZEN] * (LEAVES_MAX - code.leaves)
    crc_idx = [int(c) for c in code.crc_idx] + [0] * (K_MAX_DL - code.k)
    return TABLES.pack({"frozen": sum(int(b) << i for i, b in enumerate(frozen)),
                        "pc": 0, "leaf_class": classes, "crc_idx": crc_idx})


def pack_att(code, case):
    rntis = case.rnti if code.mode == MODE_PDCCH else ((0,) if code.mode == MODE_PBCH else ())
    rnti = list(rntis) + [0] * (L_MAX - len(rntis))
    return ATT.pack({"mode": code.mode, "log2_n": code.log2_n, "a": code.a, "k": code.k,
                     "list_log2": case.list_size.bit_length() - 1, "rnti_valid": (1 << len(rntis)) - 1,
                     "rnti": rnti, "gate": case.gate, "shadow_margin": case.shadow_margin})


def llr_word(values):
    word = 0
    for i, value in enumerate(values):
        value = int(value)
        word |= ((0x80 if value < 0 else 0) | abs(value)) << (8 * i)
    return word


def mask_bits(row):
    return sum(1 << i for i, bit in enumerate(row) if bit)


# CASES

class Case:

    def __init__(self, name, code, chan, list_size=8, rnti=RNTIS, gate=None, abort_at=None,
                 shadow_margin=SHADOW_MARGIN):
        self.name = name
        self.code = code
        self.chan = np.asarray(chan, dtype=np.int64)
        self.list_size = list_size
        self.rnti = tuple(rnti)
        self.gate = (METRIC_THR * code.e) >> 8 if gate is None else gate
        self.abort_at = abort_at
        self.shadow_margin = shadow_margin
        rntis = self.rnti if code.mode == MODE_PDCCH else ()
        self.expected = km.decode(self.chan, code, km.Attempt(list_size, rntis, gate=self.gate,
                                                             shadow_margin=shadow_margin), trace=True).frame(0)

    def blocks(self):
        padded = np.zeros(max(self.code.n, LANES), dtype=np.int64)
        padded[:self.code.n] = self.chan
        return [llr_word(padded[LANES * b:LANES * (b + 1)]) for b in range(len(padded) // LANES)]


def clean_dci(rng, a_len, e, rnti_index=0, list_size=8, n=None, sigma=0.05, rnti=RNTIS, name=None):
    payload = rng.integers(0, 2, a_len)
    if n is None:
        code, fixed, _, _ = dci_frames(rng, payload, rnti[rnti_index], e, sigma)
        fixed = fixed[0]
    else:
        code, bits = km.encode_dci(payload, rnti[rnti_index], e, n=n)
        received = (1 - 2 * bits) + rng.normal(0, sigma, e)
        fixed = km.rate_recover(np.clip(np.round(8 * received), -31, 31).astype(int), code)[0]
    label = name or f"dci A={a_len} E={e} N={code.n} L={list_size} sigma={sigma}"
    return Case(label, code, fixed, list_size, rnti)


def nocrc_case(rng, k, list_size):
    code = custom_code(32, np.arange(32 - k, 32))
    c = rng.integers(0, 2, k)
    x = km.polar_encode(km.encoder.place_bits(code, c))
    chan = np.where(x == 1, -20, 20) + rng.integers(-6, 7, 32)
    return Case(f"nocrc N=32 K={k} L={list_size}", code, np.clip(chan, -127, 127), list_size, ())


def pbch_case(rng, sigma):
    payload = rng.integers(0, 2, 32)
    code, bits = km.encode_pbch_bits(payload)
    received = (1 - 2 * bits) + rng.normal(0, sigma, 864)
    chan = km.rate_recover(np.clip(np.round(8 * received), -31, 31).astype(int), code)[0]
    return Case(f"pbch sigma={sigma}", code, chan, 8, ())


def regression_cases():
    rng = np.random.default_rng(0xC0DE)
    cases = []

    # clean frames over N and L
    for a_len, e, n in ((4, 32, 32), (12, 64, None), (20, 100, None), (40, 216, None), (40, 864, None),
                        (100, 432, None), (140, 1728, None), (30, 70, None)):
        for list_size in (8, 4, 2):
            cases.append(clean_dci(rng, a_len, e, rnti_index=list_size % 8, list_size=list_size, n=n))

    # noisy frames and one RNTI
    for a_len, e, sigma in ((40, 216, 1.0), (40, 864, 1.9), (60, 432, 1.3), (140, 1728, 1.6), (24, 108, 0.9)):
        cases.append(clean_dci(rng, a_len, e, sigma=sigma, rnti=RNTIS[:1]))
        cases.append(clean_dci(rng, a_len, e, sigma=sigma, list_size=4))

    # noise only, early stop and gate stop
    for a_len, e in ((40, 864), (140, 864), (40, 216)):
        code = build_code(a_len, e)
        for frame in noise_channel(rng, code, 2):
            cases.append(Case(f"noise A={a_len} E={e}", code, frame))
        cases.append(Case(f"noise A={a_len} E={e} low gate", code, noise_channel(rng, code, 1)[0], gate=e // 4))
        cases.append(Case(f"noise A={a_len} E={e} one RNTI", code, noise_channel(rng, code, 1)[0], rnti=RNTIS[:1]))

    # near RNTI and two RNTIs on different paths of one list
    for n, delta in ((128, 0x8000), (256, 0x0080)):
        code = build_code(40, n, n=n)
        payload = rng.integers(0, 2, 40)
        chan = near_pair_channel(code, payload, 0x5A5A, 0x5A5A ^ delta, strong=100, weak=1)
        cases.append(Case(f"near RNTI N={n} margin 0", code, chan, rnti=(0x5A5A ^ delta,), shadow_margin=0))
        cases.append(Case(f"near RNTI N={n}", code, chan, rnti=(0x5A5A ^ delta,)))
        distance = int((codeword(code, payload, 0x5A5A) != codeword(code, payload, 0x5A5A ^ delta)).sum())
        wide = near_pair_channel(code, payload, 0x5A5A, 0x5A5A ^ delta, strong=100, weak=SHADOW_MARGIN // distance)
        cases.append(Case(f"near RNTI N={n} gap {SHADOW_MARGIN}", code, wide, rnti=(0x5A5A ^ delta,)))
        cases.append(Case(f"two RNTIs N={n}", code, chan, rnti=(0x0001, 0x5A5A ^ delta, 0x5A5A)))
        wrong = RNTIS[:7] + (0x5A5A ^ 0x0001,)
        cases.append(Case(f"near RNTI LSB N={n}", code, chan, rnti=wrong))

    # metric ties and saturation
    for n, e in ((64, 64), (512, 864)):
        code = build_code(20 if n == 64 else 40, e)
        cases.append(Case(f"all zero N={n}", code, np.zeros(code.n, dtype=int)))
        cases.append(Case(f"ties N={n}", code, rng.choice([-1, 1], code.n)))
        cases.append(Case(f"ties small N={n} L=4", code, rng.choice([-2, -1, 0, 1, 2], code.n), list_size=4))
        cases.append(Case(f"all +127 N={n}", code, np.full(code.n, 127)))
        cases.append(Case(f"random 127 N={n}", code, rng.choice([-127, 127], code.n)))
        cases.append(Case(f"random 127 N={n} no gate", code, rng.choice([-127, 127], code.n), gate=(1 << 20) - 1))

    # single non-frozen leaf, no CRC
    for k in range(1, 5):
        cases.append(nocrc_case(rng, k, (8, 4, 2, 8)[k - 1]))

    # PBCH
    cases.append(pbch_case(rng, 0.3))
    cases.append(pbch_case(rng, 1.8))
    return cases


def abort_cases():
    rng = np.random.default_rng(0xAB0)
    cases = []
    for delay in (1, 3, 17, 90, 301, 555, 800):
        case = clean_dci(rng, 40, 864, sigma=0.8)
        case.abort_at = delay
        case.name += f" abort@{delay}"
        cases.append(case)
    return cases


def latency_cases():
    rng = np.random.default_rng(0x1A7)
    clean = [clean_dci(rng, a_len, 864, rnti_index=7, sigma=0.5, name=f"latency A={a_len}")
             for a_len in (12, 40, 80, 140)]
    noise = []
    for a_len in (40, 140):
        code = build_code(a_len, 864)
        noise += [Case(f"noise latency A={a_len} #{i}", code, frame)
                  for i, frame in enumerate(noise_channel(rng, code, NOISE_ATTEMPTS))]
    return clean, noise


def longest_cases():
    """NOCRC codes at N = 512 with every leaf non-frozen, and masks with frozen leaves of both parities."""
    rng = np.random.default_rng(0x5120)
    n = 4 * LEAVES_MAX
    one_bit = 4 * np.arange(LEAVES_MAX) + rng.integers(0, 4, LEAVES_MAX)
    full = rng.choice(LEAVES_MAX, (K_MAX_DL - LEAVES_MAX) // 3, replace=False)
    masks = [("every leaf K=128", one_bit),
             ("every leaf K=164", np.union1d(one_bit, (4 * full[:, None] + np.arange(4)).ravel())),
             ("even leaves K=64", one_bit[0::2]),
             ("odd leaves K=64", one_bit[1::2]),
             ("upper half K=128", np.arange(n // 2, n, 2))]
    for density in (0.2, 0.5, 0.8, 0.95):
        chosen = np.flatnonzero(rng.random(LEAVES_MAX) < density)
        extra = rng.choice(np.setdiff1d(np.arange(n), one_bit[chosen]), rng.integers(0, K_MAX_DL - len(chosen) + 1),
                           replace=False)
        masks.append((f"random density {density}", np.union1d(one_bit[chosen], extra)))

    cases = []
    for label, info_pos in masks:
        code = custom_code(n, info_pos)
        sent = rng.integers(0, 2, code.k)
        x = km.polar_encode(km.encoder.place_bits(code, sent))
        chan = np.where(x == 1, -20, 20) + rng.integers(-6, 7, code.n)
        case = Case(f"longest {label}", code, chan, 8, ())
        case.sent = sent

        # The result holds the first A_MAX_DCI decided bits, and the per-leaf trace checks the rest
        case.expected["payload"] = case.expected["payload"][:A_MAX_DCI]
        cases.append(case)
    return cases


def winner_cases():
    """Stored cases for the winner rule, each checked against the rule on the model's trace before it runs."""
    cases = []
    for spec in kal_winner_cases.load():
        rnti = tuple(spec["rnti"]) if spec["mode"] == "PDCCH" else ()
        case = Case(f"winner {spec['name']}", spec["code"], spec["chan"], spec["list_size"], rnti, gate=spec["gate"],
                    shadow_margin=spec["shadow_margin"])
        rule = kal_winner_cases.expected(spec, case.expected)
        model = {"status": STATUS_NAMES[case.expected["status"]], "path": case.expected["path"],
                 "rnti_idx": case.expected["rnti_idx"], "multi": case.expected["multi"],
                 "abs_metric": case.expected["abs_metric"]}
        assert model == rule, f"{case.name}: model {model}, rule {rule}"
        cases.append(case)
    return cases


def op_cycles(log2_n):
    return sum((1 << (log2_n - s)) * 2 * -(-(1 << (s - 1)) // LANES) for s in range(3, log2_n + 1))


def watchdog_bound(code):
    return min(op_cycles(code.log2_n) + WATCHDOG_LEAF * code.leaves + WATCHDOG_MARGIN, WATCHDOG_MAX)


def estimate_cycles(code):
    """Attempt length of a clean codeword that runs to its last leaf, from the cost model of the leaf loop."""
    cycles = op_cycles(code.log2_n) + START_END_CYCLES
    frozen_run = 0
    for q, leaf_class in enumerate(code.leaf_class):
        trailing_ones = (q ^ (q + 1)).bit_length() - 1
        if leaf_class != LEAF_FROZEN:
            frozen_run = 0
            cycles += SORT_LATENCY + 2 + (q & 1)
        else:
            frozen_run += 1
            cycles += 1 if frozen_run >= 1 << trailing_ones else 3
    return cycles


# BENCH

class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.blocks = [0] * 8
        self.traces = []
        self.result = None
        self.cycle = 0
        self.reads = 0
        self.op_cycles = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        dut.i_start.value = 0
        dut.i_abort.value = 0
        dut.i_att.value = 0
        dut.i_tables.value = 0
        dut.i_chan_lo.value = 0
        dut.i_chan_hi.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.serve())
        cocotb.start_soon(self.monitor())

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def serve(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            read = int(dut.o_chan_rd.value)
            low = int(dut.o_chan_blk_lo.value)
            high = int(dut.o_chan_blk_hi.value)
            await RisingEdge(dut.clk)
            if read:
                self.reads += 1
                dut.i_chan_lo.value = self.blocks[low] if low < len(self.blocks) else 0
                dut.i_chan_hi.value = self.blocks[high] if high < len(self.blocks) else 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.op_cycles += int(dut.u_dec.o_op_valid.value)
            if int(dut.o_trace_valid.value):
                self.traces.append(TRACE.unpack(dut.o_trace.value))
            if int(dut.o_done.value):
                self.result = RESULT.unpack(dut.o_result.value)
                self.done_cycle = self.cycle

    async def run(self, case, bound):
        dut = self.dut
        self.blocks = case.blocks()
        self.traces = []
        self.result = None
        self.reads = 0
        self.op_cycles = 0
        waited = 0
        await FallingEdge(dut.clk)
        while not int(dut.o_idle.value):
            await FallingEdge(dut.clk)
            waited += 1
            if waited > bound:
                return "o_idle never rose"
        dut.i_att.value = pack_att(case.code, case)
        dut.i_tables.value = pack_tables(case.code)
        dut.i_start.value = 1
        await FallingEdge(dut.clk)
        dut.i_start.value = 0
        start_cycle = self.cycle
        abort_cycle = None
        while self.result is None:
            if case.abort_at is not None and self.cycle - start_cycle == case.abort_at:
                dut.i_abort.value = 1
                abort_cycle = self.cycle
            await FallingEdge(dut.clk)
            if self.cycle - start_cycle > bound:
                dut.i_abort.value = 0
                return (f"watchdog: no o_done within {bound} cycles ({self.reads} channel reads, "
                        f"{len(self.traces)} trace pulses, model {len(case.expected['trace'])} leaves, "
                        f"o_idle {int(dut.o_idle.value)})")
        dut.i_abort.value = 0
        self.counted = self.done_cycle - start_cycle
        self.abort_latency = None if abort_cycle is None else self.done_cycle - abort_cycle
        return None


def compare(case, traces, result, abort_latency=None):
    """List of mismatch descriptions, empty when the core matched the model."""
    expected = case.expected
    crc_mode = case.code.mode != MODE_NOCRC
    errors = []
    if case.abort_at is not None and result["status"] == ABORTED:
        if abort_latency is None or abort_latency > ABORT_LIMIT:
            errors.append(f"abort took {abort_latency} cycles")
        model_trace = expected["trace"][:len(traces)]
        if len(traces) > len(expected["trace"]):
            errors.append(f"{len(traces)} traces after abort, model has {len(expected['trace'])}")
    else:
        model_trace = expected["trace"]
        if case.abort_at is not None and case.abort_at < result["cycles"]:
            errors.append(f"status {result['status']} after abort at cycle {case.abort_at}")
        if len(traces) != len(model_trace):
            errors.append(f"{len(traces)} trace pulses, model {len(model_trace)}")

    for got, want in zip(traces, model_trace):
        active = want["active"]
        where = f"leaf {want['leaf']}"
        checks = [("leaf", got["leaf"], want["leaf"]), ("frozen", got["frozen"], int(want["frozen"])),
                  ("active", got["active"], mask_bits(active)), ("offset", got["offset"], int(want["offset"]))]
        if crc_mode:
            checks.append(("failed", got["failed"] & mask_bits(active), mask_bits(want["failed"] & active)))
        for r in range(case.list_size):
            if not active[r]:
                continue
            checks += [(f"parent[{r}]", got["parent"][r], int(want["parent"][r])),
                       (f"pattern[{r}]", got["pattern"][r], int(want["pattern"][r])),
                       (f"pm[{r}]", got["pm"][r], int(want["pm"][r]))]
            if crc_mode:
                checks.append((f"alive[{r}]", got["alive"][r], int(want["alive"][r])))
        bad = [f"{name} got {g} want {w}" for name, g, w in checks if g != w]
        if bad:
            errors.append(f"{where}: " + ", ".join(bad[:6]))
            break

    if case.abort_at is not None and result["status"] == ABORTED:
        return errors
    want_status = expected["status"]
    checks = [("status", result["status"], want_status), ("leaves", result["leaves"], expected["leaves"])]
    if crc_mode or want_status == HIT:
        checks += [("path", result["path"], expected["path"]), ("abs_metric", result["abs_metric"], expected["abs_metric"])]
    if crc_mode:
        checks += [("rnti_idx", result["rnti_idx"], expected["rnti_idx"]),
                   ("shadowed", result["shadowed"], int(expected["shadowed"]))]
    if want_status == HIT or (crc_mode and (expected["leaves"] == case.code.leaves or want_status == GATED)):
        checks.append(("multi", result["multi"], int(expected["multi"])))
    if want_status == HIT:
        payload = sum(int(b) << i for i, b in enumerate(expected["payload"]))
        checks.append(("payload", hex(result["payload"]), hex(payload)))
    errors += [f"result {name} got {g} want {w}" for name, g, w in checks if g != w]
    return errors


def bound_for(code):
    return 4 * LATENCY_TARGET * code.n // 512 + 400


async def run_cases(dut, cases):
    bench = Bench(dut)
    await bench.start()
    failures = []
    cycles = {}
    profiles = {}
    hangs = 0
    for case in cases:
        problem = await bench.run(case, bound_for(case.code))
        if problem:
            failures.append(f"{case.name}: {problem}")
            if bench.traces:
                errors = compare(case, bench.traces, {"status": -1, "leaves": -1, "path": -1, "abs_metric": -1,
                                                      "rnti_idx": -1, "shadowed": -1, "multi": -1, "payload": 0,
                                                      "cycles": 0})
                failures += [f"{case.name}: {line}" for line in errors if line.startswith("leaf")]
            hangs += 1
            if hangs == 3:
                failures.append(f"{len(cases) - cases.index(case) - 1} later cases not run after three hangs")
                break
            await bench.reset()
            continue
        errors = compare(case, bench.traces, bench.result, bench.abort_latency)
        cycles[case.name] = bench.result["cycles"]
        frozen = sum(1 for trace in bench.traces if trace["frozen"])
        profiles[case.name] = {"status": bench.result["status"], "frozen": frozen,
                               "non_frozen": len(bench.traces) - frozen, "op_cycles": bench.op_cycles,
                               "counted": bench.counted}
        if errors:
            failures.append(f"{case.name}: " + "; ".join(errors[:3]))
        dut._log.info(f"{case.name}: status {bench.result['status']} (model {case.expected['status']}), "
                      f"{bench.result['cycles']} cycles, {'FAIL' if errors else 'ok'}")
    return failures, cycles, profiles


def report(dut, failures, total):
    for line in failures:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {total} core cases failed"


@cocotb.test()
async def core_regression(dut):
    cases = regression_cases()
    failures, _, _ = await run_cases(dut, cases)
    report(dut, failures, len(cases))


@cocotb.test()
async def core_abort(dut):
    cases = abort_cases()
    failures, _, _ = await run_cases(dut, cases)
    report(dut, failures, len(cases))


@cocotb.test()
async def core_winner(dut):
    cases = winner_cases()
    failures, _, _ = await run_cases(dut, cases)
    report(dut, failures, len(cases))


@cocotb.test()
async def core_latency(dut):
    clean, noise = latency_cases()
    failures, cycles, profiles = await run_cases(dut, clean + noise)

    # CYCLES is the core's own count, so it must equal the cycles from i_start to o_done at the ports.
    for name, profile in profiles.items():
        if profile["counted"] != cycles[name]:
            failures.append(f"{name}: o_done {profile['counted']} cycles after the start, result field {cycles[name]}")
    for case in clean:
        if case.expected["status"] != HIT:
            failures.append(f"{case.name}: the model ends it {STATUS_NAMES[case.expected['status']]}, not HIT, so it "
                            f"does not run every leaf")
        if case.name in cycles:
            dut._log.info(f"{case.name}: {cycles[case.name]} cycles per attempt")
            if cycles[case.name] > LATENCY_TARGET:
                failures.append(f"{case.name}: {cycles[case.name]} cycles > {LATENCY_TARGET}")
    for a_len in (40, 140):
        measured = [cycles[c.name] for c in noise if c.code.a == a_len and c.name in cycles]
        if len(measured) < NOISE_ATTEMPTS:
            failures.append(f"noise-only A={a_len}: only {len(measured)} attempts measured")
            continue
        average = sum(measured) / len(measured)
        dut._log.info(f"noise-only A={a_len}: average {average:.0f} cycles over {len(measured)} attempts")
        runs = [profiles[c.name] for c in noise if c.code.a == a_len and c.name in profiles]
        outcomes = Counter(STATUS_NAMES[run["status"]] for run in runs)
        frozen = sum(run["frozen"] for run in runs) / len(runs)
        non_frozen = sum(run["non_frozen"] for run in runs) / len(runs)
        op_cycles = sum(run["op_cycles"] for run in runs) / len(runs)
        dut._log.info(f"noise-only A={a_len}: {frozen + non_frozen:.1f} leaves ({frozen:.1f} frozen, "
                      f"{non_frozen:.1f} non-frozen), {op_cycles:.1f} op cycles, {average - op_cycles:.1f} other "
                      f"cycles, outcomes {dict(outcomes)}")
        if average > NOISE_TARGET:
            failures.append(f"noise-only A={a_len}: average {average:.0f} cycles > {NOISE_TARGET}")
    report(dut, failures, len(clean) + len(noise))


@cocotb.test()
async def core_longest(dut):
    cases = longest_cases()
    failures, cycles, profiles = await run_cases(dut, cases)
    for case in cases:
        if case.name not in cycles:
            continue
        measured = cycles[case.name]
        estimate = estimate_cycles(case.code)
        non_frozen = profiles[case.name]["non_frozen"]
        bound = watchdog_bound(case.code)
        dut._log.info(f"{case.name}: {non_frozen} non-frozen leaves, {measured} cycles, estimate {estimate}, "
                      f"watchdog bound {bound}")
        if profiles[case.name]["counted"] != measured:
            failures.append(f"{case.name}: o_done {profiles[case.name]['counted']} cycles after the start, "
                            f"result field {measured}")
        if profiles[case.name]["status"] == WATCHDOG or measured > bound:
            failures.append(f"{case.name}: {measured} cycles, status {profiles[case.name]['status']}, bound {bound}")
        if profiles[case.name]["status"] != HIT or case.expected["status"] != HIT:
            failures.append(f"{case.name}: status {profiles[case.name]['status']} (model {case.expected['status']}), "
                            f"expected HIT {HIT}")
        if measured != estimate:
            failures.append(f"{case.name}: {measured} cycles, estimate {estimate}")
        if profiles[case.name]["op_cycles"] != op_cycles(case.code.log2_n):
            failures.append(f"{case.name}: {profiles[case.name]['op_cycles']} op cycles, "
                            f"want {op_cycles(case.code.log2_n)}")
        shown = min(case.code.k, A_MAX_DCI)
        if list(case.expected["payload"][:shown]) != list(case.sent[:shown]):
            failures.append(f"{case.name}: model did not decode the sent bits")
    longest = max((cycles[c.name] for c in cases if c.name in cycles), default=0)
    every_leaf = [cycles.get(c.name) for c in cases if profiles.get(c.name, {}).get("non_frozen") == LEAVES_MAX]
    if not every_leaf or longest not in every_leaf:
        failures.append(f"longest attempt {longest} cycles is not a code with every leaf non-frozen")
    report(dut, failures, len(cases))


# RUNNER

def test_core():
    kal_sim.run("kal_core", "kal_core", "test_core", filelists=("kal_core",))
