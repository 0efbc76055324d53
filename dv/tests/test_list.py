import os
import random

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import kal_sim

L_MAX = 8
PATHS = int(os.environ.get("LIST_PATHS", L_MAX))
LOG_N_MAX = int(os.environ.get("LIST_LOG_N_MAX", 9))
ROW_STAGES = 7
LEAF_BITS = 4
PM_MAX = 4095
ABS_MAX = (1 << 20) - 1
LEAF_METRIC_MAX = 4 * 127
K_MAX = 164
A_MAX = 140
LANES = 64
RNTI_MAX = 8
CRC_LEN = 24
CRC_UNMASKED = 8

PDCCH, PBCH, NOCRC = 0, 1, 2
HIT, NO_HIT, GATED = 0, 2, 4
SHADOW_MARGIN = 64

# g_CRC24C(D) of 38.212 clause 5.1, exponents below D^24
CRC24C_TERMS = (23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0)
CRC24C_LOW = sum(1 << e for e in CRC24C_TERMS)

ATT_FIELDS = [("mode", 2), ("log2_n", 4), ("a", 8), ("k", 8), ("list_log2", 2), ("rnti_valid", 8), ("rnti", 128),
              ("gate", 20), ("shadow_margin", 12)]
RESULT_FIELDS = [("status", 4), ("path", 3), ("rnti_idx", 3), ("multi", 1), ("shadowed", 1), ("abs_metric", 20),
                 ("leaves", 8), ("cycles", 16), ("payload", 140)]
STOP_FIELDS = [("path", 3), ("rnti_idx", 3), ("multi", 1), ("abs_metric", 20)]
TRACE_FIELDS = [("leaf", 7), ("frozen", 1), ("active", 8), ("parent", 24), ("pattern", 32), ("pm", 96),
                ("offset", 20), ("failed", 8), ("alive", 64)]


# BIT PACKING


def pack(values, width):
    return sum((v & ((1 << width) - 1)) << (i * width) for i, v in enumerate(values))


def unpack(value, width, count):
    return [(value >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def pack_struct(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack_struct(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


# REFERENCE ARITHMETIC


def crc24c(bits):
    """CRC bits 0..23 of a(x) * x^24 mod g, bit 0 the highest order."""
    reg = 0
    for bit in bits:
        feedback = ((reg >> 23) & 1) ^ bit
        reg = (reg << 1) & 0xFFFFFF
        if feedback:
            reg ^= CRC24C_LOW
    return [(reg >> (23 - k)) & 1 for k in range(CRC_LEN)]


def leaf_codeword(u):
    return [u[0] ^ u[1] ^ u[2] ^ u[3], u[1] ^ u[3], u[2] ^ u[3], u[3]]


def bits_to_int(bits):
    return sum(b << i for i, b in enumerate(bits))


def trailing_ones(q):
    count = 0
    while q & 1:
        count += 1
        q >>= 1
    return count


def chain_bits(mode, payload, rnti):
    """Natural-order K bits of a transmitted message, CRC masked with the RNTI for PDCCH."""
    prefix = [1] * CRC_LEN if mode == PDCCH else []
    crc = crc24c(prefix + payload)
    if mode == PDCCH:
        for k in range(CRC_UNMASKED, CRC_LEN):
            crc[k] ^= (rnti >> (15 - (k - CRC_UNMASKED))) & 1
    return payload + crc


class Path:
    def __init__(self):
        self.pm = 0
        self.u = []
        self.decided = [0] * K_MAX
        self.alive = 0
        self.failed = False
        self.unmasked_ok = True
        self.ptr = [0] * ROW_STAGES
        self.psum = {}

    def copy(self):
        other = Path()
        other.pm = self.pm
        other.u = list(self.u)
        other.decided = list(self.decided)
        other.alive = self.alive
        other.failed = self.failed
        other.unmasked_ok = self.unmasked_ok
        other.ptr = list(self.ptr)
        other.psum = dict(self.psum)
        return other


class Reference:
    """List manager written from the rules: full copies of every path, CRC by long division."""

    def __init__(self, att, order, frozen):
        self.att = att
        self.order = order
        self.frozen = frozen
        self.n = att["log2_n"]
        self.list_size = min(1 << att["list_log2"], PATHS)
        first = Path()
        first.alive = att["rnti_valid"] if att["mode"] == PDCCH else 1
        first.psum = {t: 0 for t in range(2, self.n)}
        self.paths = [first]
        self.offset = 0
        self.info_count = 0

    def decide(self, path, value):
        att = self.att
        pos = self.order[self.info_count_leaf]
        self.info_count_leaf += 1
        path.decided[pos] = value
        if att["mode"] == NOCRC or pos < att["a"] or pos >= att["a"] + CRC_LEN:
            return
        k = pos - att["a"]
        prefix = [1] * CRC_LEN if att["mode"] == PDCCH else []
        expected = crc24c(prefix + path.decided[:att["a"]])[k]
        if k < CRC_UNMASKED or att["mode"] == PBCH:
            if value != expected:
                path.failed = True
                path.unmasked_ok = False
                path.alive = 0
        else:
            for r in range(RNTI_MAX):
                rnti_bit = (att["rnti"][r] >> (15 - (k - CRC_UNMASKED))) & 1
                if value != expected ^ rnti_bit:
                    path.alive &= ~(1 << r)
            if path.alive == 0:
                path.failed = True

    def extend(self, path, q, pattern, store_stage):
        u = [(pattern >> (LEAF_BITS - 1 - i)) & 1 for i in range(LEAF_BITS)]
        self.info_count_leaf = self.info_count
        for i in range(LEAF_BITS):
            if not self.frozen[4 * q + i]:
                self.decide(path, u[i])
        path.u += u
        code = leaf_codeword(u)
        for t in range(2, 2 + trailing_ones(q)):
            left = [(path.psum.get(t, 0) >> i) & 1 for i in range(1 << t)]
            code = [left[i] ^ code[i] for i in range(1 << t)] + code
        if store_stage:
            path.psum[store_stage] = bits_to_int(code)

    def extensions(self, metric_of):
        """Valid extensions as (metric, parent, pattern, pattern_metric)."""
        q = len(self.paths[0].u) // LEAF_BITS
        frozen_bits = sum(self.frozen[4 * q + i] << i for i in range(LEAF_BITS))
        found = []
        for l, path in enumerate(self.paths):
            for p in range(16):
                if any((frozen_bits >> i) & 1 and (p >> (3 - i)) & 1 for i in range(LEAF_BITS)):
                    continue
                leaf_metric = metric_of(self, l, q, p)
                found.append((min(PM_MAX, path.pm + leaf_metric), l, p))
        return found

    def apply_survivors(self, survivors, q, store_stage):
        new_paths = []
        for r, (metric, parent, pattern) in enumerate(survivors):
            path = self.paths[parent].copy()
            path.pm = metric
            self.extend(path, q, pattern, store_stage)
            if store_stage:
                path.ptr[store_stage - 2] = r
            new_paths.append(path)
        self.info_count = self.info_count_leaf
        self.finish_leaf(new_paths)

    def apply_frozen(self, frozen_metric, q, store_stage):
        for l, path in enumerate(self.paths):
            path.pm = frozen_metric[l]
            self.extend(path, q, 0, store_stage)
            if store_stage:
                path.ptr[store_stage - 2] = l
        self.finish_leaf(self.paths)

    def finish_leaf(self, paths):
        low = min(p.pm for p in paths)
        for path in paths:
            path.pm -= low
        self.offset = min(ABS_MAX, self.offset + low)
        self.paths = paths

    def tree_write(self, stage):
        for l, path in enumerate(self.paths):
            path.ptr[stage - 2] = l

    def unfailed(self, path):
        return self.att["mode"] == NOCRC or not path.failed

    def absolute(self, path):
        return min(ABS_MAX, path.pm + self.offset)

    def status(self):
        unfailed = [p for p in self.paths if self.unfailed(p)]
        all_failed = not unfailed
        gate_exceeded = all(self.absolute(p) > self.att["gate"] for p in unfailed)
        return all_failed, gate_exceeded

    def best(self, eligible):
        """Smallest metric among the eligible paths, the lower index winning a tie, or None."""
        ranked = sorted((p.pm, l) for l, p in enumerate(self.paths) if eligible[l])
        return ranked[0][1] if ranked else None

    def stop(self):
        unfailed = [self.unfailed(p) for p in self.paths]
        best = self.best(unfailed)
        chosen = self.paths[best if best is not None else 0]
        alive = chosen.alive if best is not None else 0
        return {"path": best or 0, "rnti_idx": (alive & -alive).bit_length() - 1 if alive else 0,
                "multi": int(best is not None and (sum(unfailed) > 1 or bin(alive).count("1") > 1)),
                "abs_metric": self.absolute(chosen)}

    def final(self):
        att = self.att
        ok = [self.att["mode"] == NOCRC or (not p.failed and p.alive != 0) for p in self.paths]
        result = {"status": NO_HIT, "path": 0, "rnti_idx": 0, "multi": 0, "shadowed": 0}
        winner = self.best(ok)
        chosen = self.paths[winner if winner is not None else 0]
        result["abs_metric"] = self.absolute(chosen)
        result["payload"] = bits_to_int(chosen.decided[:min(att["a"], A_MAX)])
        if winner is None:
            return result
        alive = chosen.alive
        result["path"] = winner
        result["rnti_idx"] = (alive & -alive).bit_length() - 1
        result["multi"] = int(sum(ok) > 1 or bin(alive).count("1") > 1)
        span = att["a"] + CRC_UNMASKED
        margin = att["shadow_margin"]
        shadowed = att["mode"] == PDCCH and any(
            q.unmasked_ok and q.alive == 0 and q.decided[:span] == chosen.decided[:span] and
            (margin == 0 or q.pm + margin <= chosen.pm) for l, q in enumerate(self.paths) if (q.pm, l) < (chosen.pm, winner))
        result["shadowed"] = int(shadowed)
        if shadowed:
            result["status"] = NO_HIT
        elif chosen.pm < PM_MAX and result["abs_metric"] <= att["gate"]:
            result["status"] = HIT
        else:
            result["status"] = GATED
        return result


# STIMULUS


class Targets:
    """Pattern metrics that favour given u vectors and charge random noise elsewhere."""

    def __init__(self, rng, targets, noise=(0, LEAF_METRIC_MAX)):
        self.rng = rng
        self.targets = targets  # list of (u vector, cost per leaf)
        self.noise = noise
        self.cache = {}

    def __call__(self, ref, l, q, pattern):
        key = (tuple(ref.paths[l].u), q, pattern)
        if key not in self.cache:
            u = ref.paths[l].u + [(pattern >> (LEAF_BITS - 1 - i)) & 1 for i in range(LEAF_BITS)]
            costs = [cost for target, cost in self.targets if target[:len(u)] == u]
            if costs:
                self.cache[key] = min(costs)
            else:
                self.cache[key] = self.rng.randint(*self.noise)
        return self.cache[key]


def info_positions(rng, n, k):
    return sorted(rng.sample(range(1 << n), k))


def u_vector(n, positions, order, chain):
    u = [0] * (1 << n)
    for j, pos in enumerate(positions):
        u[pos] = chain[order[j]]
    return u


# BENCH


class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.checks = {}
        self.expect_status = set()
        self.expect_final = set()
        self.errors = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("i_init", "i_att", "i_crc_idx", "i_op_wr", "i_op_wr_stage", "i_beta_rd", "i_beta_stage",
                     "i_beta_chunk", "i_leaf_valid", "i_leaf_frozen", "i_leaf_idx", "i_leaf_frozen_bits",
                     "i_leaf_store_stage", "i_leaf_last", "i_frozen_metric", "i_surv_valid", "i_surv_parent",
                     "i_surv_pattern", "i_surv_metric"):
            getattr(dut, name).value = 0
        # The clock starts with a rising edge, so reset is driven a step before it.
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        for name in ("i_init", "i_op_wr", "i_beta_rd", "i_leaf_valid", "i_leaf_frozen", "i_leaf_last",
                     "i_surv_valid"):
            getattr(dut, name).value = 0

    async def step(self, **inputs):
        """Drive one cycle, then run the checks due on the registered outputs of the next one."""
        dut = self.dut
        self.idle_inputs()
        for name, value in inputs.items():
            getattr(dut, name).value = value
        await FallingEdge(dut.clk)
        self.cycle += 1
        status_valid = int(dut.o_status_valid.value)
        final_valid = int(dut.o_final_valid.value)
        assert status_valid == (self.cycle in self.expect_status), f"o_status_valid {status_valid} at {self.cycle}"
        assert final_valid == (self.cycle in self.expect_final), f"o_final_valid {final_valid} at {self.cycle}"
        for check in self.checks.pop(self.cycle, []):
            check()

    def at(self, offset, check):
        self.checks.setdefault(self.cycle + offset, []).append(check)

    def value(self, name):
        return getattr(self.dut, name).value.to_unsigned()


def check_state(bench, ref, label):
    dut = bench.dut
    count = len(ref.paths)
    active = bench.value("o_active")
    assert active == (1 << count) - 1, f"{label}: active {active:#x}, expected {count} paths"
    pm = unpack(bench.value("o_pm"), 12, L_MAX)
    ptr = unpack(bench.value("o_ptr"), 3, L_MAX * ROW_STAGES)
    decided = unpack(dut.decided.value.to_unsigned(), K_MAX, L_MAX)
    trace = unpack_struct(TRACE_FIELDS, bench.value("o_trace"))
    assert int(dut.o_trace_valid.value) == 1, f"{label}: no trace pulse"
    assert trace["offset"] == ref.offset, f"{label}: offset {trace['offset']} != {ref.offset}"
    failed = trace["failed"]
    alive = unpack(trace["alive"], 8, L_MAX)
    for l, path in enumerate(ref.paths):
        assert pm[l] == path.pm, f"{label}: path {l} pm {pm[l]} != {path.pm}"
        assert ptr[l * ROW_STAGES:(l + 1) * ROW_STAGES] == path.ptr, f"{label}: path {l} pointers"
        assert decided[l] == bits_to_int(path.decided), f"{label}: path {l} decided bits"
        if ref.att["mode"] != NOCRC:
            assert (failed >> l) & 1 == int(path.failed), f"{label}: path {l} failed flag"
            assert alive[l] == path.alive, f"{label}: path {l} alive {alive[l]:#x} != {path.alive:#x}"


def check_trace_leaf(bench, q, frozen, survivors):
    trace = unpack_struct(TRACE_FIELDS, bench.value("o_trace"))
    assert trace["leaf"] == q & 0x7F and trace["frozen"] == int(frozen), f"leaf {q}: trace header"
    parent = unpack(trace["parent"], 3, L_MAX)
    pattern = unpack(trace["pattern"], 4, L_MAX)
    for r, (_, p, pat) in enumerate(survivors):
        assert (parent[r], pattern[r]) == (p, pat), f"leaf {q}: trace of path {r}"


def check_status(bench, expected, stop, label):
    got = (int(bench.dut.o_all_failed.value), int(bench.dut.o_gate_exceeded.value))
    assert got == tuple(int(e) for e in expected), f"{label}: status (all failed, gate) {got} != {expected}"
    got_stop = unpack_struct(STOP_FIELDS, bench.value("o_stop"))
    assert got_stop == stop, f"{label}: stop outcome {got_stop} != {stop}"


def check_final(bench, expected, label):
    got = unpack_struct(RESULT_FIELDS, bench.value("o_final"))
    for name, value in expected.items():
        assert got[name] == value, f"{label}: final {name} {got[name]:#x} != {value:#x}"


def check_beta(bench, ref, stage, chunk, label):
    beta = unpack(bench.value("o_beta"), LANES, L_MAX)
    for l, path in enumerate(ref.paths):
        expected = (path.psum.get(stage, 0) >> (LANES * chunk)) & ((1 << LANES) - 1)
        assert beta[l] == expected, f"{label}: beta of path {l} at stage {stage} chunk {chunk}"


async def run_attempt(bench, rng, att, frozen, order, metric_of, gaps=(0, 2)):
    """Walk the SC schedule of one attempt and check the list manager against the reference."""
    dut = bench.dut
    n = att["log2_n"]
    leaves = 1 << (n - 2)
    att.setdefault("shadow_margin", SHADOW_MARGIN)
    ref = Reference(att, order, frozen)
    dut.i_att.value = pack_struct(ATT_FIELDS, {**att, "rnti": pack(att["rnti"], 16)})
    dut.i_crc_idx.value = pack(order + [0] * (K_MAX - len(order)), 8)
    await bench.step(i_init=1)
    last_update = bench.cycle
    pending_g = None
    ops = [(s, False) for s in range(n, 2, -1)]

    for q in range(leaves):
        # Tree ops ahead of the leaf, a g reads its beta one cycle early
        for stage, is_g in ops:
            chunks = max(1, (1 << (stage - 1)) // LANES)
            for j in range(chunks):
                if is_g:
                    await bench.step(i_beta_rd=1, i_beta_stage=stage - 1, i_beta_chunk=j)
                    check_beta(bench, ref, stage - 1, j, f"leaf {q}")
                await bench.step(i_op_wr=1, i_op_wr_stage=stage - 1)
                ref.tree_write(stage - 1)
        for _ in range(rng.randint(*gaps)):
            await bench.step()

        frozen_bits = sum(frozen[4 * q + i] << i for i in range(LEAF_BITS))
        is_frozen = frozen_bits == 0xF
        t_ones = trailing_ones(q)
        store_stage = 2 + t_ones if 2 + t_ones < n else 0
        last = q == leaves - 1
        leaf_inputs = dict(i_leaf_valid=1, i_leaf_frozen=int(is_frozen), i_leaf_idx=q & 0x7F,
                           i_leaf_frozen_bits=frozen_bits, i_leaf_store_stage=store_stage, i_leaf_last=int(last))

        if is_frozen:
            frozen_metric = [min(PM_MAX, p.pm + metric_of(ref, l, q, 0)) for l, p in enumerate(ref.paths)]
            padded = frozen_metric + [rng.randrange(PM_MAX + 1) for _ in range(L_MAX - len(frozen_metric))]
            survivors = [(m, l, 0) for l, m in enumerate(frozen_metric)]
            # The g at stage 3 of a frozen left leaf may share the leaf cycle
            co_issue = q % 2 == 0 and not last and rng.random() < 0.5
            if co_issue:
                leaf_inputs.update(i_op_wr=1, i_op_wr_stage=2)
            leaf_inputs["i_frozen_metric"] = pack(padded, 12)
            await bench.step(**leaf_inputs)
            ref.apply_frozen(frozen_metric, q, store_stage)
            if co_issue:
                ref.tree_write(2)
        else:
            while bench.cycle - last_update < 3:
                await bench.step()
            found = sorted(ref.extensions(metric_of))
            survivors = found[:ref.list_size]
            leaf_inputs.update(
                i_surv_valid=(1 << len(survivors)) - 1,
                i_surv_metric=pack([s[0] for s in survivors], 12),
                i_surv_parent=pack([s[1] for s in survivors], 3),
                i_surv_pattern=pack([s[2] for s in survivors], 4),
                i_frozen_metric=pack([rng.randrange(PM_MAX + 1) for _ in range(L_MAX)], 12),
            )
            await bench.step(**leaf_inputs)
            ref.apply_survivors(survivors, q, store_stage)
            last_update = bench.cycle
            co_issue = False

        label = f"leaf {q}"
        check_state(bench, ref, label)
        check_trace_leaf(bench, q, is_frozen, survivors)
        bench.expect_status.add(bench.cycle + 1)
        bench.at(1, lambda s=ref.status(), t=ref.stop(), lb=label: check_status(bench, s, t, lb))
        if last:
            bench.expect_final.add(bench.cycle + 2)
            final = ref.final()
            bench.at(2, lambda f=final: check_final(bench, f, "final"))
            await bench.step()
            await bench.step()
            await bench.step()
            return ref, final

        # Ops toward the next leaf
        ops = [] if co_issue else [(3 + t_ones, True)]
        ops += [(s, False) for s in range(2 + t_ones, 2, -1)]
    return ref, None


def random_attempt(rng, mode=None, log2_n=None, list_log2=None):
    modes = [PDCCH, PDCCH, PBCH, NOCRC] if LOG_N_MAX > 5 else [PDCCH, NOCRC]
    mode = rng.choice(modes) if mode is None else mode
    if mode == PBCH:
        log2_n = log2_n or rng.choice([n for n in (6, 7, 9) if n <= LOG_N_MAX])
        a, k = 32, 56
    elif mode == PDCCH:
        log2_n = log2_n or rng.randint(5, LOG_N_MAX)
        k = rng.randint(25, min(K_MAX, 1 << log2_n))
        a = k - CRC_LEN
    else:
        log2_n = log2_n or rng.randint(5, LOG_N_MAX)
        k = rng.randint(1, min(K_MAX, 1 << log2_n))
        a = k
    rnti = [rng.randrange(1 << 16) for _ in range(RNTI_MAX)]
    att = {"mode": mode, "log2_n": log2_n, "a": a, "k": k, "list_log2": rng.randint(1, 3) if list_log2 is None
           else list_log2, "rnti_valid": rng.randrange(1, 256), "rnti": rnti, "gate": ABS_MAX,
           "shadow_margin": rng.choice([0, SHADOW_MARGIN, rng.randint(1, 16), rng.randrange(1 << 12)])}
    return att


def build_case(rng, att, interleave="payload_first"):
    """Frozen mask, decoding order and one transmitted u vector for an attempt."""
    n, k, a = att["log2_n"], att["k"], att["a"]
    positions = info_positions(rng, n, k)
    frozen = [1] * (1 << n)
    for pos in positions:
        frozen[pos] = 0
    if att["mode"] == NOCRC:
        order = list(range(k))
    elif interleave == "payload_first":
        payload_order = rng.sample(range(a), a)
        order = payload_order + list(range(a, k))
    elif interleave == "identity":
        order = list(range(k))
    else:
        order = rng.sample(range(k), k)
    return positions, frozen, order


# TESTS


@cocotb.test()
async def random_attempts(dut):
    """Random attempts of every mode, list size and code length with a transmitted path among noise."""
    rng = random.Random(0x4C15)
    bench = Bench(dut)
    await bench.reset()
    outcomes = {}
    for index in range(36):
        att = random_attempt(rng)
        positions, frozen, order = build_case(rng, att, rng.choice(["payload_first", "random"]))
        valid = [r for r in range(RNTI_MAX) if (att["rnti_valid"] >> r) & 1]
        rnti = att["rnti"][rng.choice(valid)] if rng.random() < 0.8 else rng.randrange(1 << 16)
        payload = [rng.randrange(2) for _ in range(att["a"] if att["mode"] != NOCRC else att["k"])]
        chain = chain_bits(att["mode"], payload, rnti) if att["mode"] != NOCRC else payload
        u = u_vector(att["log2_n"], positions, order, chain)
        style = rng.choice(["clean", "noisy", "noise"])
        targets = [] if style == "noise" else [(u, rng.randint(0, 6 if style == "clean" else 60))]
        gate_draw = rng.random()
        if gate_draw < 0.3:
            att["gate"] = rng.randrange(0, 400 * (1 << att["log2_n"]) // 32)
        elif gate_draw < 0.4:
            att["gate"] = 0
        _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets))
        outcomes[final["status"]] = outcomes.get(final["status"], 0) + 1
        dut._log.info(f"attempt {index}: mode {att['mode']} N {1 << att['log2_n']} K {att['k']} "
                      f"L {1 << att['list_log2']} -> {final['status']}")
    assert outcomes.get(HIT, 0) > 0 and outcomes.get(NO_HIT, 0) > 0 and outcomes.get(GATED, 0) > 0, outcomes


@cocotb.test()
async def failed_path_with_other_rnti(dut):
    """A better path that failed an unmasked CRC bit but matches another RNTI on the masked bits loses."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.reset()
    att = {"mode": PDCCH, "log2_n": 6, "a": 16, "k": 40, "list_log2": 2, "rnti_valid": 0b11,
           "rnti": [0x1234, 0xBEEF] + [0] * 6, "gate": ABS_MAX}
    positions, frozen, order = build_case(rng, att, "identity")
    payload_x = [rng.randrange(2) for _ in range(16)]
    payload_y = [rng.randrange(2) for _ in range(16)]
    chain_x = chain_bits(PDCCH, payload_x, 0xBEEF)
    chain_x[16 + 3] ^= 1
    chain_y = chain_bits(PDCCH, payload_y, 0x1234)
    targets = [(u_vector(6, positions, order, chain_x), 1), (u_vector(6, positions, order, chain_y), 3)]
    ref, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (200, 508)))
    assert ref.paths[0].decided[:40] == chain_x and ref.paths[0].failed and not ref.paths[0].unmasked_ok
    assert final["status"] == HIT and final["path"] == 1 and final["rnti_idx"] == 0 and not final["shadowed"], final


@cocotb.test()
async def two_rntis_on_two_paths(dut):
    """Two paths pass with different RNTIs, the better one wins and MULTI is set."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.reset()
    rnti = [rng.randrange(1 << 16) for _ in range(RNTI_MAX)]
    rnti[6] = rnti[3]
    att = {"mode": PDCCH, "log2_n": 7, "a": 40, "k": 64, "list_log2": 3, "rnti_valid": 0xFF, "rnti": rnti,
           "gate": ABS_MAX}
    positions, frozen, order = build_case(rng, att, "payload_first")
    payload_a = [rng.randrange(2) for _ in range(40)]
    payload_b = [rng.randrange(2) for _ in range(40)]
    chain_a = chain_bits(PDCCH, payload_a, rnti[2])
    chain_b = chain_bits(PDCCH, payload_b, rnti[5])
    targets = [(u_vector(7, positions, order, chain_a), 2), (u_vector(7, positions, order, chain_b), 4)]
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (150, 508)))
    assert final["status"] == HIT and final["rnti_idx"] == 2 and final["multi"] == 1, final
    assert final["payload"] == bits_to_int(payload_a), "payload of the better path"

    # One path passing with two RNTIs of equal value
    chain_c = chain_bits(PDCCH, payload_b, rnti[3])
    targets = [(u_vector(7, positions, order, chain_c), 2)]
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (150, 508)))
    assert final["status"] == HIT and final["rnti_idx"] == 3 and final["multi"] == 1, final

    # One path passing with all eight RNTIs, when the descriptor lists one value eight times
    att["rnti"] = [rnti[3]] * RNTI_MAX
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (150, 508)))
    assert final["status"] == HIT and final["rnti_idx"] == 0 and final["multi"] == 1, final


@cocotb.test()
async def near_rnti_shadow(dut):
    """A better path that passed the unmasked bits and differs from the winner only in masked bits shadows it."""
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.reset()
    sent_rnti = 0x5A3C
    att = {"mode": PDCCH, "log2_n": 6, "a": 20, "k": 44, "list_log2": 2, "rnti_valid": 0b1,
           "rnti": [sent_rnti ^ 1] + [0] * 7, "gate": ABS_MAX, "shadow_margin": 0}
    positions, frozen, order = build_case(rng, att, "identity")
    payload = [rng.randrange(2) for _ in range(20)]
    sent = chain_bits(PDCCH, payload, sent_rnti)
    near = chain_bits(PDCCH, payload, sent_rnti ^ 1)
    targets = [(u_vector(6, positions, order, sent), 1), (u_vector(6, positions, order, near), 3)]
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (200, 508)))
    assert final["status"] == NO_HIT and final["shadowed"] == 1 and final["path"] == 1, final

    # A better path with another payload does not shadow
    other = list(payload)
    other[0] ^= 1
    targets = [(u_vector(6, positions, order, chain_bits(PDCCH, other, sent_rnti)), 1),
               (u_vector(6, positions, order, near), 3)]
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (200, 508)))
    assert final["status"] == HIT and final["shadowed"] == 0 and final["path"] == 1, final


@cocotb.test()
async def near_rnti_margin(dut):
    """The shadow rule needs PM_q + SHADOW_MARGIN <= PM_w: a gap below the margin is a hit, one at it is shadowed."""
    rng = random.Random(18)
    bench = Bench(dut)
    await bench.reset()
    sent_rnti = 0x1238
    att = {"mode": PDCCH, "log2_n": 7, "a": 24, "k": 48, "list_log2": 3, "rnti_valid": 0b1,
           "rnti": [sent_rnti ^ 0x0008] + [0] * 7, "gate": ABS_MAX}
    positions, frozen, order = build_case(rng, att, "identity")
    payload = [rng.randrange(2) for _ in range(24)]
    sent = u_vector(7, positions, order, chain_bits(PDCCH, payload, sent_rnti))
    near = u_vector(7, positions, order, chain_bits(PDCCH, payload, sent_rnti ^ 0x0008))

    # A best path that fails an unmasked bit puts the shadow path at path 1 with a nonzero PM, so a margin of
    # 4095 overflows 12 bits and only a 13-bit compare keeps it from shadowing.
    decoy_chain = chain_bits(PDCCH, [1 - payload[0]] + payload[1:], sent_rnti)
    decoy_chain[24 + 2] ^= 1
    decoy = u_vector(7, positions, order, decoy_chain)

    # Every leaf after the two paths part costs the near path the extra amount
    for extra in (3, 70):
        metrics = Targets(rng, [(decoy, 0), (sent, 1), (near, 1 + extra)], (300, 508))
        ref, final = await run_attempt(bench, rng, {**att, "shadow_margin": 0}, frozen, order, metrics)
        assert ref.paths[0].failed and not ref.paths[0].unmasked_ok and ref.paths[1].pm > 0
        gap = ref.paths[2].pm - ref.paths[1].pm
        assert final["status"] == NO_HIT and final["shadowed"] == 1 and final["path"] == 2, final
        assert 0 < gap and gap % extra == 0, gap

        for margin in (SHADOW_MARGIN, gap, gap + 1, PM_MAX):
            ref, final = await run_attempt(bench, rng, {**att, "shadow_margin": margin}, frozen, order, metrics)
            assert ref.paths[2].pm - ref.paths[1].pm == gap
            shadowed = gap >= margin
            expected = (NO_HIT, 1) if shadowed else (HIT, 0)
            assert (final["status"], final["shadowed"], final["path"]) == (*expected, 2), (extra, margin, final)
        assert (gap < SHADOW_MARGIN) == (extra == 3), f"gap {gap} with extra cost {extra}"


@cocotb.test()
async def pbch_seed_zero(dut):
    """PBCH starts its syndrome at zero, so the transmitted path passes without the ones prefix."""
    rng = random.Random(15)
    bench = Bench(dut)
    await bench.reset()
    att = {"mode": PBCH, "log2_n": 9, "a": 32, "k": 56, "list_log2": 3, "rnti_valid": 0, "rnti": [0] * 8,
           "gate": ABS_MAX}
    positions, frozen, order = build_case(rng, att, "payload_first")
    payload = [rng.randrange(2) for _ in range(32)]
    chain = chain_bits(PBCH, payload, 0)
    assert crc24c([1] * 24 + payload) != chain[32:], "prefix seeding would change the CRC"
    targets = [(u_vector(9, positions, order, chain), 2)]
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets))
    assert final["status"] == HIT and final["rnti_idx"] == 0 and final["payload"] == bits_to_int(payload), final


@cocotb.test()
async def early_stop_and_gate(dut):
    """Every path failing raises all-failed, and a low gate raises gate-exceeded on the status pulse."""
    rng = random.Random(16)
    bench = Bench(dut)
    await bench.reset()
    att = {"mode": PDCCH, "log2_n": 6, "a": 16, "k": 40, "list_log2": 1, "rnti_valid": 0b1, "rnti": [0x0F0F] + [0] * 7,
           "gate": ABS_MAX}
    positions, frozen, order = build_case(rng, att, "identity")
    ref, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, [], (0, 508)))
    assert final["status"] == NO_HIT and ref.status()[0], "noise attempt ends with every path failed"
    att["gate"] = 5
    payload = [rng.randrange(2) for _ in range(16)]
    targets = [(u_vector(6, positions, order, chain_bits(PDCCH, payload, 0x0F0F)), 9)]
    ref, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, targets, (300, 508)))
    assert ref.status() == (False, True) and final["status"] == GATED, final


@cocotb.test()
async def metric_saturation(dut):
    """Path metrics pinned at 4095 by frozen leaves, then a leaf of ties at the saturation value."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.reset()
    n = 6
    frozen = [1] * 64
    for q in (0, 1, 2, 14, 15):
        frozen[4 * q + 3] = 0
    k = 64 - sum(frozen)
    att = {"mode": NOCRC, "log2_n": n, "a": k, "k": k, "list_log2": 3, "rnti_valid": 1, "rnti": [0] * 8,
           "gate": ABS_MAX}

    def metric_of(ref, l, q, pattern):
        if frozen[4 * q: 4 * q + 4] == [1, 1, 1, 1]:
            return 0 if l == 0 else LEAF_METRIC_MAX
        return 0 if pattern == 0 else 5

    ref, final = await run_attempt(bench, rng, att, frozen, list(range(k)), metric_of)
    assert final["status"] == HIT and final["path"] == 0
    assert ref.offset == 0


@cocotb.test()
async def offset_saturation(dut):
    """The absolute offset saturates at 2^20 - 1 and a gate at that value is never exceeded."""
    bench = Bench(dut)
    await bench.reset()
    for gate, status in ((ABS_MAX, HIT), (ABS_MAX - 1, GATED)):
        att = {"mode": NOCRC, "log2_n": 5, "a": 1, "k": 1, "list_log2": 1, "rnti_valid": 1, "rnti": [0] * 8,
               "gate": gate}
        bench.dut.i_att.value = pack_struct(ATT_FIELDS, {**att, "rnti": 0})
        await bench.step(i_init=1)
        offset = 0
        leaves = 260
        for q in range(leaves):
            last = q == leaves - 1
            await bench.step(i_leaf_valid=1, i_leaf_frozen=1, i_leaf_idx=q & 0x7F, i_leaf_frozen_bits=0xF,
                             i_leaf_store_stage=0, i_leaf_last=int(last), i_frozen_metric=pack([PM_MAX] * 8, 12))
            offset = min(ABS_MAX, offset + PM_MAX)
            trace = unpack_struct(TRACE_FIELDS, bench.value("o_trace"))
            assert trace["offset"] == offset and bench.value("o_pm") & 0xFFF == 0
            bench.expect_status.add(bench.cycle + 1)
            stop = {"path": 0, "rnti_idx": 0, "multi": 0, "abs_metric": offset}
            bench.at(1, lambda e=(offset > gate), t=stop: check_status(bench, (False, e), t, "saturated offset"))
            if last:
                bench.expect_final.add(bench.cycle + 2)
                bench.at(2, lambda s=status: check_final(bench, {"status": s, "abs_metric": ABS_MAX}, "saturated"))
        for _ in range(3):
            await bench.step()
        assert offset == ABS_MAX


@cocotb.test()
async def reset_mid_attempt(dut):
    """A reset in mid-attempt drops every pending pulse, and an init right after it starts cleanly."""
    rng = random.Random(19)
    bench = Bench(dut)
    await bench.reset()
    att = random_attempt(rng, mode=PDCCH, log2_n=5, list_log2=2)
    positions, frozen, order = build_case(rng, att, "identity")
    bench.dut.i_att.value = pack_struct(ATT_FIELDS, {**att, "rnti": pack(att["rnti"], 16)})
    bench.dut.i_crc_idx.value = pack(order, 8)
    await bench.step(i_init=1)
    await bench.step(i_leaf_valid=1, i_leaf_frozen=1, i_leaf_frozen_bits=0xF, i_leaf_store_stage=2, i_leaf_last=1,
                     i_frozen_metric=pack([3] * 8, 12))
    dut.rst_n.value = 0
    await bench.step()
    dut.rst_n.value = 1
    assert bench.value("o_active") == 0
    for _ in range(3):
        await bench.step()
    payload = [rng.randrange(2) for _ in range(att["a"])]
    first_rnti = (att["rnti_valid"] & -att["rnti_valid"]).bit_length() - 1
    u = u_vector(5, positions, order, chain_bits(PDCCH, payload, att["rnti"][first_rnti]))
    _, final = await run_attempt(bench, rng, att, frozen, order, Targets(rng, [(u, 1)], (100, 508)))
    assert final["status"] == HIT, final


# RUNNER


# Each configuration runs on its own seed and two fixed ones, each seed in its own pytest node, and the nodes of a
# configuration share one build.
CONFIGS = [(L_MAX, 9), (4, 5)]
EXTRA_SEEDS = (0x1157, 0x2A0B)
# Node ids such as test_list[l8_n512-own] and test_list[l4_n32-0x1157]. "own" is the seed that kal_sim derives from
# the build and test names, which the failure message and its replay command print.
CASES = [
    pytest.param(paths, log_n_max, seed,
                 id=f"l{paths}_n{1 << log_n_max}-" + ("own" if seed is None else f"0x{seed:04X}"))
    for paths, log_n_max in CONFIGS for seed in (None, *EXTRA_SEEDS)
]


@pytest.mark.parametrize("paths, log_n_max, seed", CASES)
def test_list(paths, log_n_max, seed):
    small = (paths, log_n_max) != (L_MAX, 9)
    kal_sim.run(
        f"kal_list_l{paths}_n{1 << log_n_max}",
        "kal_list",
        "test_list",
        filelists=("kal_list",),
        parameters={"L": paths, "LOG_N_MAX": log_n_max},
        extra_env={"LIST_PATHS": str(paths), "LIST_LOG_N_MAX": str(log_n_max)},
        test_filter="random_attempts|offset_saturation|reset_mid_attempt" if small else None,
        seed=seed,
    )
