import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from py3gpp.helper import polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode

import kal_sim
from test_cons import construct, crc_order, leaf_classes

N_MAX = 1024
LEAVES_MAX = 128
K_MAX_DL = 164
K_W = 8
LANES = 64
MAG = 20
CORE_PDCCH, CORE_PBCH, CORE_NOCRC = 0, 1, 2
ATT_HIT, ATT_NO_HIT, ATT_EARLY_STOP, ATT_GATED, ATT_ABORTED, ATT_WATCHDOG = 0, 2, 3, 4, 9, 10
GATE_OPEN = (1 << 20) - 1
SHADOW_MARGIN = 64
ABORT_CYCLES_MAX = 16
ATTEMPT_CYCLES_MAX = 1200


# INDEPENDENT ENCODER


def polar_transform(u):
    n = len(u)
    g = np.array([[1]], dtype=np.int64)
    while g.shape[0] < n:
        g = np.kron(g, np.array([[1, 0], [1, 1]], dtype=np.int64))
    return (np.asarray(u, dtype=np.int64) @ g) % 2


def dci_bits(payload, rnti):
    """Payload followed by CRC-24C over 24 leading ones and the payload, RNTI-masked (38.212 clause 7.3.2)."""
    block = np.concatenate([np.ones(24, dtype=np.int64), payload])
    return nrCRCEncode(block, "24C", rnti).flatten()[24:].astype(np.int64)


def encode(c, code):
    """Codeword d = u G_N with c placed through the CRC interleaver into the information set."""
    u = np.zeros(code["n"], dtype=np.int64)
    u[code["info"]] = np.asarray(c)[code["crc"]]
    return polar_transform(u)


def make_code(k, e, log2_n, crc_il):
    n = 1 << log2_n
    frozen, _ = construct(k, e, n, 0, 0)
    return {
        "n": n,
        "log2_n": log2_n,
        "k": k,
        "frozen": frozen,
        "info": [i for i in range(n) if not frozen[i]],
        "crc": crc_order(k, crc_il),
        "class": leaf_classes(frozen),
    }


# PORT PACKING


def pack_tables(code):
    frozen = sum(1 << i for i in range(N_MAX) if i >= code["n"] or code["frozen"][i])
    classes = sum(c << (2 * q) for q, c in enumerate(code["class"]))
    crc = sum(v << (K_W * j) for j, v in enumerate(code["crc"] + list(range(len(code["crc"]), K_MAX_DL))))
    return (((frozen << N_MAX) << (2 * LEAVES_MAX) | classes) << (K_MAX_DL * K_W)) | crc


def pack_att(mode, log2_n, a, k, list_log2, rntis, gate, shadow_margin=SHADOW_MARGIN):
    rnti_valid = sum(1 << i for i in range(len(rntis)))
    rnti_field = sum(r << (16 * i) for i, r in enumerate(rntis))
    value = mode
    for field, width in [(log2_n, 4), (a, 8), (k, 8), (list_log2, 2), (rnti_valid, 8), (rnti_field, 128),
                         (gate, 20), (shadow_margin, 12)]:
        value = (value << width) | field
    return value


def unpack_result(value):
    fields = {}
    for name, width in [("payload", 140), ("cycles", 16), ("leaves", 8), ("abs_metric", 20), ("shadowed", 1),
                        ("multi", 1), ("rnti_idx", 3), ("path", 3), ("status", 4)]:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def channel_llrs(bits, rng=None, flips=0):
    """Sign-magnitude channel LLRs, positive for bit 0, with a few signs flipped."""
    llrs = [(int(b) << 7) | MAG for b in bits]
    if flips:
        for i in rng.sample(range(len(bits)), flips):
            llrs[i] ^= 0x80
    return llrs


# BENCH


class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.llrs = [0] * 512
        self.done = 0
        self.trace = 0

    async def channel(self):
        """Answers a block read with the data of the cycle after the request."""
        dut = self.dut
        request = None
        while True:
            await FallingEdge(dut.clk)
            if request is not None:
                lo, hi = request
                dut.i_chan_lo.value = self.block(lo)
                dut.i_chan_hi.value = self.block(hi)
            request = None
            if int(dut.o_chan_rd.value):
                request = (int(dut.o_chan_blk_lo.value), int(dut.o_chan_blk_hi.value))

    def block(self, index):
        value = 0
        for i in range(LANES):
            position = LANES * index + i
            llr = self.llrs[position] if position < len(self.llrs) else 0
            value |= llr << (8 * i)
        return value

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value):
                self.done += int(dut.o_done.value)
                self.trace += int(dut.o_trace_valid.value)

    async def attempt(self, code, llrs, att, abort_at=None, leave_reset=False):
        """Run one attempt and return its result fields and the cycles from abort to o_done.

        With leave_reset, reset is released in the start cycle.
        """
        dut = self.dut
        self.llrs = list(llrs) + [0] * (512 - len(llrs))
        if leave_reset:
            dut.rst_n.value = 1
        else:
            await FallingEdge(dut.clk)
        assert int(dut.o_idle.value) == 1
        dut.i_tables.value = pack_tables(code)
        dut.i_att.value = att
        dut.i_start.value = 1
        done_before = self.done
        await FallingEdge(dut.clk)
        dut.i_start.value = 0
        cycles = 1
        abort_wait = None
        while not int(dut.o_done.value):
            if abort_at is not None and cycles == abort_at:
                dut.i_abort.value = 1
                abort_wait = 0
            elif abort_wait is not None:
                dut.i_abort.value = 0
                abort_wait += 1
            await FallingEdge(dut.clk)
            cycles += 1
            assert cycles < 4 * ATTEMPT_CYCLES_MAX, "attempt hangs"
        dut.i_abort.value = 0
        result = unpack_result(int(dut.o_result.value))
        await FallingEdge(dut.clk)
        assert self.done == done_before + 1, "o_done not exactly once"
        assert result["cycles"] == cycles, f"result cycles {result['cycles']}, counted {cycles}"
        return result, abort_wait


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    dut.i_start.value = 0
    dut.i_abort.value = 0
    dut.i_att.value = 0
    dut.i_tables.value = 0
    dut.i_chan_lo.value = 0
    dut.i_chan_hi.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = Bench(dut)
    cocotb.start_soon(bench.channel())
    cocotb.start_soon(bench.monitor())
    return bench


def random_rntis(rng, count, keep=None):
    rntis = [rng.randrange(1 << 16) for _ in range(count)]
    if keep is not None:
        rntis[keep[0]] = keep[1]
    return rntis


def pdcch_case(rng, a, e, log2_n):
    code = make_code(a + 24, e, log2_n, 1)
    payload = np.array([rng.randrange(2) for _ in range(a)], dtype=np.int64)
    return code, payload


# TESTS


@cocotb.test()
async def clean_pdcch_decodes(dut):
    """Clean PDCCH codewords at N=32 and N=512 decode to their payload and RNTI at every list size."""
    bench = await start(dut)
    rng = random.Random(0xC0DE)
    for a, e, log2_n in [(4, 32, 5), (8, 32, 5), (40, 864, 9), (140, 1728, 9), (20, 216, 7), (57, 432, 8)]:
        for list_log2 in [3, 2, 1]:
            code, payload = pdcch_case(rng, a, e, log2_n)
            rnti = rng.randrange(1 << 16)
            slot = rng.randrange(8)
            rntis = random_rntis(rng, 8, (slot, rnti))
            llrs = channel_llrs(encode(dci_bits(payload, rnti), code))
            att = pack_att(CORE_PDCCH, log2_n, a, a + 24, list_log2, rntis, GATE_OPEN)
            trace_before = bench.trace
            result, _ = await bench.attempt(code, llrs, att)
            label = f"A={a} N={code['n']} L={1 << list_log2}"
            assert result["status"] == ATT_HIT, f"{label}: status {result['status']}"
            assert result["rnti_idx"] == slot, f"{label}: RNTI index"
            got = [(result["payload"] >> i) & 1 for i in range(a)]
            assert got == [int(b) for b in payload], f"{label}: payload"
            assert result["leaves"] == code["n"] // 4, f"{label}: leaves"
            assert bench.trace - trace_before == code["n"] // 4, f"{label}: trace pulses"
            assert result["cycles"] <= ATTEMPT_CYCLES_MAX
            dut._log.info(f"{label}: {result['cycles']} cycles")


@cocotb.test()
async def nocrc_single_leaf(dut):
    """N=32 codes with K of 1 to 4 in CORE_NOCRC decode to the transmitted bits."""
    bench = await start(dut)
    rng = random.Random(0x4B)
    for k in range(1, 5):
        for _ in range(2):
            code = make_code(k, 32, 5, 0)
            bits = np.array([rng.randrange(2) for _ in range(k)], dtype=np.int64)
            llrs = channel_llrs(encode(bits, code))
            att = pack_att(CORE_NOCRC, 5, k, k, 3, [], GATE_OPEN)
            result, _ = await bench.attempt(code, llrs, att)
            assert result["status"] == ATT_HIT, f"K={k}: status {result['status']}"
            assert [(result["payload"] >> i) & 1 for i in range(k)] == [int(b) for b in bits], f"K={k}: payload"
            assert result["leaves"] == 8


@cocotb.test()
async def wrong_rnti_stops(dut):
    """A codeword masked with an RNTI outside the list ends as EARLY_STOP or NO_HIT, never HIT."""
    bench = await start(dut)
    rng = random.Random(0xBAD)
    for a, e, log2_n in [(40, 864, 9), (140, 1728, 9), (8, 32, 5)]:
        code, payload = pdcch_case(rng, a, e, log2_n)
        rntis = random_rntis(rng, 8)
        rnti = next(r for r in range(1 << 16) if r not in rntis)
        llrs = channel_llrs(encode(dci_bits(payload, rnti), code))
        att = pack_att(CORE_PDCCH, log2_n, a, a + 24, 3, rntis, GATE_OPEN)
        result, _ = await bench.attempt(code, llrs, att)
        assert result["status"] in (ATT_EARLY_STOP, ATT_NO_HIT), f"A={a}: status {result['status']}"
        if result["status"] == ATT_EARLY_STOP:
            assert result["leaves"] < code["n"] // 4


@cocotb.test()
async def gate_stops_noisy_attempt(dut):
    """With a zero gate, a codeword with flipped LLRs stops as GATED before its last leaf."""
    bench = await start(dut)
    rng = random.Random(0x6A7E)
    code, payload = pdcch_case(rng, 40, 864, 9)
    rnti = 0x4321
    llrs = channel_llrs(encode(dci_bits(payload, rnti), code), rng, flips=40)
    att = pack_att(CORE_PDCCH, 9, 40, 64, 3, [rnti], 0)
    result, _ = await bench.attempt(code, llrs, att)
    assert result["status"] == ATT_GATED, f"status {result['status']}"
    assert result["leaves"] < code["n"] // 4


@cocotb.test()
async def abort_within_bound(dut):
    """Abort at any point ends the attempt as ABORTED within 16 cycles, and the next attempt decodes."""
    bench = await start(dut)
    rng = random.Random(0xAB0)
    code, payload = pdcch_case(rng, 40, 864, 9)
    rnti = 0x1234
    llrs = channel_llrs(encode(dci_bits(payload, rnti), code))
    att = pack_att(CORE_PDCCH, 9, 40, 64, 3, [rnti], GATE_OPEN)
    full, _ = await bench.attempt(code, llrs, att)
    assert full["status"] == ATT_HIT
    points = sorted(set([1, 2, 3, 5, 8, 13] + [rng.randrange(1, full["cycles"] - 2) for _ in range(30)]))
    for point in points:
        result, wait = await bench.attempt(code, llrs, att, abort_at=point)
        assert result["status"] == ATT_ABORTED, f"abort at {point}: status {result['status']}"
        assert wait <= ABORT_CYCLES_MAX, f"abort at {point}: {wait} cycles"
    again, _ = await bench.attempt(code, llrs, att)
    assert again["status"] == ATT_HIT and again["cycles"] == full["cycles"]


@cocotb.test()
async def reset_mid_attempt(dut):
    """A reset in mid-attempt leaves the core idle, and a start in the first cycle after reset decodes."""
    bench = await start(dut)
    rng = random.Random(0x5E7)
    code, payload = pdcch_case(rng, 40, 864, 9)
    rnti = 0x2468
    llrs = channel_llrs(encode(dci_bits(payload, rnti), code))
    att = pack_att(CORE_PDCCH, 9, 40, 64, 3, [rnti], GATE_OPEN)
    for point in [1, 7, 150, 400]:
        bench.llrs = list(llrs)
        await FallingEdge(dut.clk)
        dut.i_tables.value = pack_tables(code)
        dut.i_att.value = att
        dut.i_start.value = 1
        await FallingEdge(dut.clk)
        dut.i_start.value = 0
        for _ in range(point):
            await FallingEdge(dut.clk)
        done_before = bench.done
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        assert int(dut.o_done.value) == 0
        result, _ = await bench.attempt(code, llrs, att, leave_reset=True)
        assert bench.done == done_before + 1
        assert result["status"] == ATT_HIT and [(result["payload"] >> i) & 1 for i in range(40)] == list(payload)


@cocotb.test()
async def abort_level_before_start(dut):
    """An abort held high across the start ends the attempt as ABORTED within 16 cycles."""
    bench = await start(dut)
    rng = random.Random(0xAB1)
    code, payload = pdcch_case(rng, 40, 864, 9)
    llrs = channel_llrs(encode(dci_bits(payload, 0x77), code))
    att = pack_att(CORE_PDCCH, 9, 40, 64, 3, [0x77], GATE_OPEN)
    await FallingEdge(dut.clk)
    dut.i_abort.value = 1
    bench.llrs = list(llrs)
    dut.i_tables.value = pack_tables(code)
    dut.i_att.value = att
    dut.i_start.value = 1
    await FallingEdge(dut.clk)
    dut.i_start.value = 0
    cycles = 1
    while not int(dut.o_done.value):
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= ABORT_CYCLES_MAX, "abort level not honoured"
    assert unpack_result(int(dut.o_result.value))["status"] == ATT_ABORTED
    dut.i_abort.value = 0
    result, _ = await bench.attempt(code, llrs, att)
    assert result["status"] == ATT_HIT


@cocotb.test()
async def noise_only_cycles(dut):
    """Noise-only attempts at N=512, L=8 and eight RNTIs end within the attempt bound; the average is logged."""
    bench = await start(dut)
    rng = random.Random(0x401)
    for a, e in [(40, 864), (140, 1728)]:
        code = make_code(a + 24, e, 9, 1)
        for gate in [GATE_OPEN, (32 * e) >> 8]:
            cycles = []
            for _ in range(12):
                llrs = [(rng.randrange(2) << 7) | rng.randrange(1, 32) for _ in range(512)]
                att = pack_att(CORE_PDCCH, 9, a, a + 24, 3, random_rntis(rng, 8), gate)
                result, _ = await bench.attempt(code, llrs, att)
                assert result["status"] in (ATT_EARLY_STOP, ATT_NO_HIT, ATT_GATED), f"A={a}: status {result['status']}"
                cycles.append(result["cycles"])
            assert max(cycles) <= ATTEMPT_CYCLES_MAX
            dut._log.info(f"noise A={a} gate {gate}: average {sum(cycles) / len(cycles):.0f} cycles, max {max(cycles)}")


# RUNNER


def test_core_smoke():
    kal_sim.run("kal_core", "kal_core", "test_core_smoke", filelists=("kal_core",))
