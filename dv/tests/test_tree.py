import os
import random

import cocotb
import kal_sim
import pytest

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

L_MAX = 8
LANES = 64
LEAF_BITS = 4
ROW_STAGES = 7
PATH_W = 3
LLR_W = 8
MAG_MAX = 127
LOG_N_MIN = 5
MINUS_ZERO = 0x80


# REFERENCE ARITHMETIC


def to_int(llr):
    mag = llr & MAG_MAX
    return -mag if llr >> 7 else mag


def to_llr(value):
    value = max(-MAG_MAX, min(MAG_MAX, value))
    return 0x80 | -value if value < 0 else value


def f_ref(a, b):
    x, y = to_int(a), to_int(b)
    mag = min(abs(x), abs(y))
    return to_llr(-mag if (x < 0) != (y < 0) else mag)


def g_ref(a, b, beta):
    return to_llr(to_int(b) - to_int(a) if beta else to_int(b) + to_int(a))


# SC SCHEDULE


def chunk_count(stage):
    return max(1, (1 << (stage - 1)) // LANES)


def sc_schedule(log2_n, rng, shuffle_chunks):
    """Node ops of a depth-first SC walk with 4-bit leaves, as (is_g, stage, chunk)."""
    ops = []

    def node(stage):
        if stage == 2:
            return
        for is_g in (0, 1):
            chunks = list(range(chunk_count(stage)))
            if shuffle_chunks:
                rng.shuffle(chunks)
            ops.extend((is_g, stage, j) for j in chunks)
            node(stage - 1)

    node(log2_n)
    return ops


# LAZY-COPY MEMORY MODEL


class TreeModel:
    def __init__(self, paths):
        self.paths = paths
        self.mem = [{} for _ in range(paths)]  # row -> stage -> list of LLRs
        self.ptr = [[0] * (ROW_STAGES + 2) for _ in range(paths)]
        self.chan = []
        self.log2_n = 0
        self.last_write = None
        self.saturations = 0

    def start(self, chan):
        self.chan = chan
        self.log2_n = len(chan).bit_length() - 1
        self.ptr = [[0] * (ROW_STAGES + 2) for _ in range(self.paths)]

    def source(self, path, stage):
        if stage == self.log2_n:
            return self.chan
        return self.mem[self.ptr[path][stage]][stage]

    def op(self, is_g, beta_zero, stage, chunk, beta):
        half = 1 << (stage - 1)
        width = min(LANES, half)
        results = []
        for path in range(self.paths):
            src = self.source(path, stage)
            out = []
            for i in range(width):
                k = LANES * chunk + i
                if is_g:
                    bit = 0 if beta_zero else (beta[path] >> i) & 1
                    out.append(g_ref(src[k], src[k + half], bit))
                    self.saturations += int(abs(to_int(src[k + half]) + (1 - 2 * bit) * to_int(src[k])) > MAG_MAX)
                else:
                    out.append(f_ref(src[k], src[k + half]))
            results.append(out)
        forwarded = self.last_write is not None and self.last_write[0] == stage
        for path in range(self.paths):
            row = self.mem[path].setdefault(stage - 1, [None] * (1 << (stage - 1)))
            row[LANES * chunk:LANES * chunk + width] = results[path]
            self.ptr[path][stage - 1] = path
        self.last_write = (stage - 1, chunk)
        return results, forwarded

    def survivors(self, parents):
        self.ptr = [list(self.ptr[p]) for p in parents]

    def idle(self):
        self.last_write = None


# STIMULUS


def draw_llr(rng, profile):
    pick = rng.random()
    if profile == "large":
        if pick < 0.8:
            return to_llr(rng.choice((-1, 1)) * rng.randint(100, MAG_MAX))
        return to_llr(rng.randint(-MAG_MAX, MAG_MAX))
    if profile == "small":
        if pick < 0.05:
            return MINUS_ZERO
        return to_llr(rng.randint(-3, 3))
    if pick < 0.05:
        return 0
    if pick < 0.07:
        return MINUS_ZERO
    if pick < 0.15:
        return to_llr(rng.choice((-MAG_MAX, MAG_MAX)))
    return to_llr(rng.randint(-MAG_MAX, MAG_MAX))


def pack(values, width):
    word = 0
    for k, value in enumerate(values):
        word |= value << (k * width)
    return word


def pack_op(is_g, beta_zero, from_chan, stage, chunk):
    return (is_g << 8) | (beta_zero << 7) | (from_chan << 6) | (stage << 2) | chunk


def pack_ptr(ptr, paths, rng):
    fields = []
    for path in range(L_MAX):
        for stage in range(2, 2 + ROW_STAGES):
            fields.append(ptr[path][stage] if path < paths else rng.randrange(L_MAX))
    return pack(fields, PATH_W)


def chan_blocks(chan, stage, chunk, rng):
    """Channel buffer read data for one op: the blocks kal_dec requests, garbage where unused."""
    n = len(chan)
    blocks = [chan[b:b + LANES] for b in range(0, n, LANES)]
    garbage = [rng.randrange(256) for _ in range(LANES)]
    if stage >= 8:
        return blocks[chunk], blocks[chunk + (1 << (stage - 1)) // LANES]
    if stage == 7:
        return blocks[0], blocks[1]
    low = blocks[0] + garbage[:LANES - n]
    return low, garbage


class Bench:
    """Drives one cycle per call. An op's fields go to i_pre_op in the cycle before its own, so issue() sets them in
    the open cycle before it closes that cycle and drives the op's other inputs."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.paths = int(os.environ.get("TREE_L", L_MAX))
        self.log2_n_max = int(os.environ.get("TREE_LOG_N_MAX", 9))
        self.model = TreeModel(self.paths)
        self.expect = None  # leaf LLRs due from the op of the open cycle
        self.release = False  # release reset when the open cycle closes
        self.cycle = 0
        self.leaves = 0
        self.count = {"saturated": 0, "zero": 0, "beta_zero": 0, "forward": 0, "multi_chunk": 0, "b2b_dependent": 0}

    async def reset(self):
        self.dut.rst_n.value = 0
        self.dut.i_op_valid.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.expect = None
        self.model.idle()

    def drive_garbage(self):
        rng = self.rng
        self.dut.i_pre_op.value = rng.randrange(1 << 9)
        self.dut.i_ptr.value = rng.randrange(1 << (L_MAX * ROW_STAGES * PATH_W))
        self.dut.i_beta.value = rng.randrange(1 << (L_MAX * LANES))
        self.dut.i_chan_lo.value = rng.randrange(1 << (LANES * LLR_W))
        self.dut.i_chan_hi.value = rng.randrange(1 << (LANES * LLR_W))

    async def close(self):
        """Close the open cycle and check the leaf output of its op."""
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        valid = int(self.dut.o_leaf_valid.value)
        expect = self.expect
        assert valid == (expect is not None), f"cycle {self.cycle}: o_leaf_valid {valid}"
        if expect is not None:
            word = self.dut.o_leaf_llr.value.to_unsigned()
            for path in range(L_MAX):
                for i in range(LEAF_BITS):
                    got = (word >> ((path * LEAF_BITS + i) * LLR_W)) & 0xFF
                    want = expect[path][i] if path < self.paths else 0
                    assert got == want, (
                        f"leaf {self.leaves} path {path} llr {i}: got {got:#04x} want {want:#04x}"
                    )
            self.leaves += 1
        self.expect = None
        self.cycle += 1
        await FallingEdge(self.dut.clk)
        if self.release:
            self.dut.rst_n.value = 1
            self.release = False

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.close()
            self.dut.i_op_valid.value = 0
            self.drive_garbage()
            self.model.idle()

    async def issue(self, is_g, stage, chunk):
        rng, model = self.rng, self.model
        from_chan = int(stage == model.log2_n)
        beta_zero = int(rng.random() < 0.2)
        self.dut.i_pre_op.value = pack_op(is_g, beta_zero, from_chan, stage, chunk)
        await self.close()

        beta = [rng.randrange(1 << LANES) for _ in range(L_MAX)]
        self.drive_garbage()
        self.dut.i_op_valid.value = 1
        self.dut.i_ptr.value = pack_ptr(model.ptr, self.paths, rng)
        self.dut.i_beta.value = pack(beta, LANES)
        if from_chan:
            low, high = chan_blocks(model.chan, stage, chunk, rng)
            self.dut.i_chan_lo.value = pack(low, LLR_W)
            self.dut.i_chan_hi.value = pack(high, LLR_W)

        results, forwarded = model.op(is_g, beta_zero, stage, chunk, beta)
        self.count_op(is_g, beta_zero, stage, results, forwarded)
        if stage == 3:
            self.expect = [row[:LEAF_BITS] for row in results]

    def count_op(self, is_g, beta_zero, stage, results, forwarded):
        flat = [v for row in results for v in row]
        self.count["zero"] += sum(1 for v in flat if v == 0)
        self.count["saturated"] = self.model.saturations
        if is_g:
            self.count["beta_zero"] += beta_zero
        self.count["multi_chunk"] += int(stage >= 8)
        self.count["forward"] += int(forwarded)
        self.count["b2b_dependent"] += int(forwarded and stage <= 7)

    async def attempt(self, log2_n, profile="mixed", shuffle_chunks=False, max_gap=0, leaf_gap=(0, 8)):
        rng, model = self.rng, self.model
        model.start([draw_llr(rng, profile) for _ in range(1 << log2_n)])
        for is_g, stage, chunk in sc_schedule(log2_n, rng, shuffle_chunks):
            await self.issue(is_g, stage, chunk)
            if stage == 3:
                if rng.random() < 0.6:
                    model.survivors([rng.randrange(self.paths) for _ in range(self.paths)])
                await self.idle(rng.randint(*leaf_gap))
            elif max_gap and rng.random() < 0.2:
                await self.idle(rng.randint(1, max_gap))

    def check_counts(self, *names):
        self.dut._log.info("%d leaves, %s", self.leaves, self.count)
        for name in names:
            assert self.count[name] > 0, f"no {name} case exercised"


async def start(dut, seed):
    dut.rst_n.value = 0
    dut.i_op_valid.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    bench = Bench(dut, seed)
    await FallingEdge(dut.clk)
    bench.drive_garbage()
    await bench.reset()
    await FallingEdge(dut.clk)
    return bench


# TESTS


@cocotb.test()
async def schedule_every_n(dut):
    """Full SC schedules at N = 32..512 with random survivor pointers and gaps."""
    bench = await start(dut, 1)
    for log2_n in range(LOG_N_MIN, bench.log2_n_max + 1):
        for _ in range(2):
            await bench.attempt(log2_n, max_gap=3)
    await bench.idle(1)
    bench.check_counts("forward", "b2b_dependent", "beta_zero", "zero", "saturated")


@cocotb.test()
async def back_to_back(dut):
    """Every op issues in the cycle after the previous one, leaves included."""
    bench = await start(dut, 2)
    for log2_n in range(LOG_N_MIN, bench.log2_n_max + 1):
        await bench.attempt(log2_n, leaf_gap=(0, 0))
    await bench.idle(1)
    bench.check_counts("b2b_dependent")


@cocotb.test()
async def multi_chunk_order(dut):
    """Chunks of one node op in random order, so wide reads meet the chunk written just before."""
    bench = await start(dut, 3)
    assert bench.log2_n_max >= 8, "no multi-chunk op below N = 256"
    for log2_n in (8, 9, 9, 8, 9):
        if log2_n <= bench.log2_n_max:
            await bench.attempt(log2_n, shuffle_chunks=True, leaf_gap=(0, 1))
    await bench.idle(1)
    bench.check_counts("multi_chunk", "forward")


@cocotb.test()
async def saturation_and_zero(dut):
    """Large LLRs saturate g at 127, small ones produce zero magnitudes and minus zero inputs."""
    bench = await start(dut, 4)
    for log2_n in (LOG_N_MIN, bench.log2_n_max):
        await bench.attempt(log2_n, profile="large")
        await bench.attempt(log2_n, profile="small")
    await bench.idle(1)
    bench.check_counts("saturated", "zero")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in the middle of an attempt, then a full attempt issued in the first cycle after reset."""
    bench = await start(dut, 5)
    log2_n = bench.log2_n_max
    model = bench.model
    model.start([draw_llr(bench.rng, "mixed") for _ in range(1 << log2_n)])
    ops = sc_schedule(log2_n, bench.rng, False)
    for is_g, stage, chunk in ops[: len(ops) // 3]:
        await bench.issue(is_g, stage, chunk)

    # Ops driven during reset are dropped and raise no leaf. The fields of the first op after reset are driven in the
    # last cycle of reset.
    await bench.idle(1)
    dut.rst_n.value = 0
    for is_g, stage, chunk in ops[:4]:
        await bench.close()
        dut.i_op_valid.value = 1
        dut.i_pre_op.value = pack_op(is_g, 0, int(stage == log2_n), stage, chunk)
    bench.release = True
    model.idle()
    await bench.attempt(log2_n)
    await bench.idle(1)
    assert bench.leaves > 0


# RUNNER


@pytest.mark.parametrize("paths, log2_n_max", [(L_MAX, 9), (2, 6)])
def test_kal_tree(paths, log2_n_max):
    kal_sim.run(
        f"kal_tree_l{paths}_n{log2_n_max}",
        "kal_tree",
        "test_tree",
        filelists=["kal_tree"],
        parameters={"L": paths, "LOG_N_MAX": log2_n_max},
        extra_env={"TREE_L": str(paths), "TREE_LOG_N_MAX": str(log2_n_max)},
        test_filter=None if log2_n_max >= 8 else "^(?!.*multi_chunk_order)",
    )
