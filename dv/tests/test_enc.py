import os
import random

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, SimTimeoutError, with_timeout

from cocotbext.axi import AxiStreamBus, AxiStreamSink

import kal_sim
from kal_model.construction import select_log2_n
from kal_model.encoder import channel_interleave, encode_uci, uci_pc_counts
from kal_rings_env import peer_uci_bits

CLOCK_NS = 10
PAY_WORD_BITS = 64
PAY_WORDS = 32
OUT_WORD_BITS = 32
E_MAX = 8192
N_MAX_LOG2 = 10
LOG_N_MAX = int(os.environ.get("ENC_LOG_N_MAX", N_MAX_LOG2))  # size of the build under test
JOB_TIMEOUT = 4000
PACKET_TIMEOUT = 20_000  # cycles from check_packet to the end of its packet


# CASES


def crc_length(a):
    return 6 if a <= 19 else 11


def valid_case(a, e, n):
    """Single-segment UCI job that passes the job checks, n = 0 for the N selection rule."""
    k = a + crc_length(a)
    n_pc = 3 if a <= 19 else 0
    if not 12 <= a <= 1012 or (a >= 360 and e >= 1088):
        return False
    if not k + n_pc <= e <= E_MAX:
        return False
    if n and not (32 <= n <= 1024 and n >= k + n_pc):
        return False
    return code_length(a, e, n) <= 1 << LOG_N_MAX


def two_blocks(a, e):
    return a >= 1013 or (a >= 360 and e >= 1088)


def block_sizes(a, e):
    """K and E of each code block."""
    if two_blocks(a, e):
        return (a + 1) // 2 + 11, e // 2
    return a + crc_length(a), e


def code_length(a, e, n):
    return n if n else 1 << select_log2_n(block_sizes(a, e)[1], block_sizes(a, e)[0], N_MAX_LOG2)


def rm_class(a, e, n):
    k, e = block_sizes(a, e)
    if e >= n:
        return "repetition"
    return "puncturing" if 16 * k <= 7 * e else "shortening"


def directed_cases():
    cases = []
    for a in range(12, 20):
        k = a + 6
        cases += [(a, k + 3, 0), (a, k + 40, 0), (a, k + 189, 0), (a, k + 190, 0), (a, 500 + 37 * a, 0)]
    cases += [(12, 21, 32), (19, 28, 32), (13, 22, 1024), (19, 8192, 0), (12, E_MAX, 32)]
    cases += [(20, 31, 0), (20, 8192, 0), (359, 8192, 0), (360, 1087, 0), (1012, 1087, 0), (1012, 1023, 1024)]
    cases += [(40, 200, 0), (100, 200, 0), (200, 700, 0), (500, 600, 0), (300, 5000, 512), (64, 100, 128)]
    cases += [(30, 41, 64), (50, 128, 128), (120, 256, 256), (250, 511, 512), (21, 33, 1024), (600, 1000, 1024)]
    return [case for case in cases if valid_case(*case)]


def random_case(rng):
    while True:
        a = rng.choice([rng.randint(12, 19), rng.randint(20, 80), rng.randint(20, 1012)])
        k = a + crc_length(a)
        style = rng.choice(["tight", "mid", "long"])
        if style == "tight":
            e = k + rng.randint(3, 40)
        elif style == "mid":
            e = rng.randint(k + 3, min(E_MAX, 4 * k + 64))
        else:
            e = rng.randint(k + 3, E_MAX)
        n = 0
        if rng.random() < 0.3:
            n = 1 << rng.randint(5, 10)
        if valid_case(a, e, n):
            return a, e, n


# (A, E, N field, N, rate matching, n_PC^wm) at the switching points of N selection, rate matching, pre-freezing
# and the PC bits
RANGE_EDGES = [
    (13, 36, 0, 32, "repetition", 0),  # 8E = 9 x 2^5 and 16K < 9E
    (12, 37, 0, 64, "shortening", 0),
    (20, 72, 0, 64, "repetition", 0),  # 8E = 9 x 2^6
    (20, 73, 0, 128, "puncturing", 0),
    (100, 288, 0, 256, "repetition", 0),  # 8E = 9 x 2^8
    (100, 289, 0, 512, "puncturing", 0),
    (200, 576, 0, 512, "repetition", 0),  # 8E = 9 x 2^9
    (200, 577, 0, 1024, "puncturing", 0),
    (312, 576, 0, 512, "repetition", 0),  # 16K = 9E - 16
    (313, 576, 0, 1024, "shortening", 0),  # 16K = 9E
    (21, 8192, 0, 256, "repetition", 0),  # 8K = 2^8
    (22, 8192, 0, 512, "repetition", 0),
    (53, 8192, 0, 512, "repetition", 0),  # 8K = 2^9
    (54, 8192, 0, 1024, "repetition", 0),
    (14, 48, 0, 64, "puncturing", 0),  # 4E = 3N, where the low-index pre-freezing bound changes
    (14, 47, 0, 64, "puncturing", 0),
    (30, 96, 0, 128, "puncturing", 0),
    (30, 95, 0, 128, "puncturing", 0),
    (60, 192, 0, 256, "puncturing", 0),
    (60, 191, 0, 256, "puncturing", 0),
    (100, 384, 0, 512, "puncturing", 0),
    (100, 383, 0, 512, "puncturing", 0),
    (300, 768, 0, 1024, "puncturing", 0),
    (300, 767, 0, 1024, "puncturing", 0),
    (19, 768, 1024, 1024, "puncturing", 1),
    (19, 767, 1024, 1024, "puncturing", 1),
    (325, 768, 0, 1024, "puncturing", 0),  # 16K = 7E at N = 1024
    (326, 768, 0, 1024, "shortening", 0),
    (12, 42, 1024, 1024, "puncturing", 0),  # fewest coded bits that puncture N = 1024
    (12, 41, 1024, 1024, "shortening", 0),
    (100, 512, 0, 512, "repetition", 0),  # E = N at 512
    (1012, 1023, 0, 1024, "shortening", 0),  # largest K, every usable position carries a bit
]


# HARNESS


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_uci"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.beats_in_reset = 0
        self.done_count = 0
        self.rng = random.Random(0x5C1)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for name in ("i_pay_wr", "i_pay_wr_idx", "i_pay_wr_data", "i_uci_start", "i_uci_a", "i_uci_e", "i_uci_log2_n",
                     "i_uci_two_blocks", "i_uci_abort"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.rst_n.value and dut.m_axis_uci_tvalid.value:
                self.beats_in_reset += 1
            if dut.rst_n.value and dut.o_uci_done.value:
                self.done_count += 1

    def backpressure(self, ready_probability):
        if ready_probability >= 1.0:
            self.sink.clear_pause_generator()
            self.sink.pause = False
        else:
            rng = random.Random(self.rng.random())
            self.sink.set_pause_generator(iter(lambda: rng.random() >= ready_probability, None))

    async def write_payload(self, payload):
        """Payload bit i in bit i mod 64 of word i div 64; bits past A hold junk, which the encoder must ignore."""
        dut = self.dut
        bits = list(payload) + [self.rng.randint(0, 1) for _ in range(-len(payload) % PAY_WORD_BITS)]
        for w in range(len(bits) // PAY_WORD_BITS):
            word = sum(bit << b for b, bit in enumerate(bits[w * PAY_WORD_BITS:(w + 1) * PAY_WORD_BITS]))
            await FallingEdge(dut.clk)
            dut.i_pay_wr.value = 1
            dut.i_pay_wr_idx.value = w
            dut.i_pay_wr_data.value = word
        await FallingEdge(dut.clk)
        dut.i_pay_wr.value = 0

    async def wait_idle(self, limit=200000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.dut.o_uci_idle.value:
                return
        raise AssertionError("o_uci_idle never rose")

    async def launch(self, a, e, n):
        """Start one job at a falling edge while the encoder is idle, and return the resolved log2 N."""
        dut = self.dut
        assert dut.o_uci_idle.value, "job started while the encoder is busy"
        log2_n = code_length(a, e, n).bit_length() - 1
        dut.i_uci_start.value = 1
        dut.i_uci_a.value = a
        dut.i_uci_e.value = e
        dut.i_uci_log2_n.value = log2_n
        dut.i_uci_two_blocks.value = int(two_blocks(a, e))
        await FallingEdge(dut.clk)
        dut.i_uci_start.value = 0
        return log2_n

    async def wait_done(self):
        for cycle in range(1, JOB_TIMEOUT):
            await RisingEdge(self.dut.clk)
            if self.dut.o_uci_done.value:
                await FallingEdge(self.dut.clk)
                return cycle
        raise AssertionError("o_uci_done never came")

    async def run_job(self, a, e, n, payload):
        await self.wait_idle()
        await self.write_payload(payload)
        await self.launch(a, e, n)
        return await self.wait_done()

    async def check_packet(self, a, e, n, payload, label=""):
        label = label or f"A={a} E={e} N={n}"
        try:
            frame = await with_timeout(self.sink.recv(compact=False), PACKET_TIMEOUT * CLOCK_NS, "ns")
        except SimTimeoutError:
            raise AssertionError(f"{label}: no whole packet within {PACKET_TIMEOUT} cycles") from None
        _, expected = encode_uci(np.array(payload), e, n or None)
        check_frame(frame, np.asarray(expected), e, label)

    async def wait_sink_active(self, limit=JOB_TIMEOUT):
        for _ in range(limit):
            if self.sink.active:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"no beat on m_axis_uci within {limit} cycles")


def check_frame(frame, expected, e, label):
    beats = -(-e // OUT_WORD_BITS)
    data = bytes(frame.tdata)
    assert len(data) == 4 * beats, f"{label}: {len(data) // 4} beats, expected {beats}"
    keep = list(frame.tkeep)
    tail = e % OUT_WORD_BITS
    last_keep = [1] * 4 if tail == 0 else [int(tail > 8 * byte) for byte in range(4)]
    assert keep == [1] * (4 * (beats - 1)) + last_keep, f"{label}: tkeep {keep[-4:]} on the last beat"
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")
    assert not bits[e:].any(), f"{label}: bits past E are not 0"
    mismatch = np.flatnonzero(bits[:e] != expected)
    assert mismatch.size == 0, f"{label}: {mismatch.size} coded bits differ, first f_{mismatch[0]}"


def random_payload(rng, a):
    return [rng.randint(0, 1) for _ in range(a)]


# TESTS


@cocotb.test()
async def directed_sizes(dut):
    """Each CRC and PC case, each rate matching class and every N, one job at a time under random backpressure."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(0.7)
    rng = random.Random(1)
    classes = set()
    lengths = set()
    for a, e, n in directed_cases():
        payload = random_payload(rng, a)
        cycles = await bench.run_job(a, e, n, payload)
        await bench.check_packet(a, e, n, payload)
        resolved = code_length(a, e, n)
        classes.add(rm_class(a, e, resolved))
        lengths.add(resolved)
        dut._log.info("A=%d E=%d N=%d %s: %d cycles to buffered", a, e, resolved, rm_class(a, e, resolved), cycles)
    assert classes == {"repetition", "puncturing", "shortening"}
    assert lengths == {1 << m for m in range(5, LOG_N_MAX + 1)}
    assert bench.beats_in_reset == 0


@cocotb.test()
async def pc_bits(dut):
    """A = 12 to 19 with n_PC_wm 0 and 1, and the smallest E = K + 3."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(2)
    seen = set()
    for a in range(12, 20):
        k = a + 6
        for e in (k + 3, k + 3 + rng.randint(1, 100), k + 189, k + 190, rng.randint(k + 190, 2000)):
            n_pc, n_pc_wm = uci_pc_counts(a, e)
            assert n_pc == 3
            seen.add(n_pc_wm)
            for _ in range(2):
                payload = random_payload(rng, a)
                await bench.run_job(a, e, 0, payload)
                await bench.check_packet(a, e, 0, payload)
    assert seen == {0, 1}


@cocotb.test()
async def random_jobs(dut):
    """Random sizes back to back: each job starts as soon as the previous packet has left."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(3)
    count = int(os.environ.get("ENC_RANDOM_JOBS", "80"))
    for index in range(count):
        bench.backpressure(rng.choice([1.0, 0.9, 0.5, 0.2]))
        a, e, n = random_case(rng)
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        await bench.check_packet(a, e, n, payload, f"job {index} A={a} E={e} N={n}")
    assert bench.done_count == count


@cocotb.test()
async def back_to_back(dut):
    """The next job starts in the first cycle o_uci_idle is high, and a packet is drained while the next payload loads."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(0.8)
    rng = random.Random(4)
    jobs = [(12, 21, 0), (1012, 1087, 0), (20, 8192, 0), (100, 200, 0), (40, 200, 0), (15, 400, 0), (359, 8192, 0)]
    received = []

    async def collect():
        for _ in jobs:
            while not pending:
                await RisingEdge(dut.clk)
            a, e, n, payload = pending.pop(0)
            await bench.check_packet(a, e, n, payload)
            received.append(a)

    pending = []
    collector = cocotb.start_soon(collect())
    for a, e, n in jobs:
        payload = random_payload(rng, a)
        await bench.wait_idle()
        assert not bench.dut.o_uci_active.value
        await bench.write_payload(payload)
        pending.append((a, e, n, payload))
        await bench.launch(a, e, n)
        await bench.wait_done()
        assert bench.dut.o_uci_active.value or bench.dut.o_uci_idle.value
    await bench.wait_idle()
    await ClockCycles(dut.clk, 4)
    await collector
    assert len(received) == len(jobs)


@cocotb.test()
async def long_stall(dut):
    """tready held low across a whole E = 8,192 packet: the job still retires, and idle waits for the last beat."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    a, e, n = 200, 8192, 0
    payload = random_payload(rng, a)
    bench.sink.pause = True
    cycles = await bench.run_job(a, e, n, payload)
    dut._log.info("E=8192 buffered after %d cycles with tready low", cycles)
    for _ in range(3000):
        await FallingEdge(dut.clk)
        assert not dut.o_uci_idle.value and dut.o_uci_active.value
    assert dut.m_axis_uci_tvalid.value
    bench.sink.pause = False
    bench.backpressure(0.3)
    await bench.check_packet(a, e, n, payload)
    await bench.wait_idle()

    # Stall again after beat 100, as in the review case.
    payload = random_payload(rng, a)
    bench.backpressure(1.0)
    await bench.run_job(a, e, n, payload)
    await bench.wait_sink_active()
    await ClockCycles(dut.clk, 100)
    bench.sink.pause = True
    await ClockCycles(dut.clk, 2000)
    assert not dut.o_uci_idle.value
    bench.sink.pause = False
    await bench.check_packet(a, e, n, payload)
    await bench.wait_idle()


@cocotb.test()
async def reset_alone(dut):
    """Reset with nothing running, then a job started in the first cycle after reset."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(6)
    payload = random_payload(rng, 50)
    await bench.write_payload(payload)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert not dut.m_axis_uci_tvalid.value
    dut.rst_n.value = 1
    assert dut.o_uci_idle.value
    await bench.launch(50, 300, 0)
    await bench.wait_done()
    await bench.check_packet(50, 300, 0, payload)
    assert bench.beats_in_reset == 0


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset in the middle of a packet, during encoding and during the cons build: no beat in reset, and the
    next packet is complete and correct."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    for phase, delay in (("packet", 40), ("packet", 3), ("encode", 30), ("build", 2), ("packet", 0)):
        bench.backpressure(0.5)
        a, e, n = random_case(rng)
        if phase == "packet":
            a, e, n = 300, 5000, 0
        payload = random_payload(rng, a)
        await bench.wait_idle()
        await bench.write_payload(payload)
        await bench.launch(a, e, n)
        if phase == "packet":
            await bench.wait_done()
        await ClockCycles(dut.clk, delay)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(rng.randint(1, 4)):
            await FallingEdge(dut.clk)
            assert not dut.m_axis_uci_tvalid.value
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert dut.o_uci_idle.value and not dut.o_uci_active.value
        assert bench.sink.empty(), "a packet cut by reset was delivered"

        a, e, n = random_case(rng)
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        await bench.check_packet(a, e, n, payload, f"after reset in {phase}")
    assert bench.beats_in_reset == 0


@cocotb.test()
async def abort_while_encoding(dut):
    """i_uci_abort before the packet is buffered: no o_uci_done, no beat, and the next job is unaffected."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(8)
    for delay in (1, 5, 60, 200):
        a, e, n = 900, 1000, 0
        payload = random_payload(rng, a)
        await bench.wait_idle()
        await bench.write_payload(payload)
        done_before = bench.done_count
        await bench.launch(a, e, n)
        await ClockCycles(dut.clk, delay)
        await FallingEdge(dut.clk)
        assert not dut.o_uci_done.value and bench.done_count == done_before
        dut.i_uci_abort.value = 1
        await FallingEdge(dut.clk)
        dut.i_uci_abort.value = 0
        await ClockCycles(dut.clk, 1200)
        assert bench.done_count == done_before and bench.sink.empty() and not bench.sink.active
        assert dut.o_uci_idle.value

        a, e, n = random_case(rng)
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        await bench.check_packet(a, e, n, payload, f"after abort at {delay}")


@cocotb.test()
async def throughput(dut):
    """Cycles from start to buffered and beats per cycle of the drain without backpressure."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(9)
    for a, e, n in ((12, 21, 0), (40, 200, 0), (200, 1024, 0), (1012, 1087, 0), (359, 4096, 0), (359, 8192, 0)):
        payload = random_payload(rng, a)
        await bench.wait_idle()
        await bench.write_payload(payload)
        await bench.launch(a, e, n)
        cycles = await bench.wait_done()
        drain = 0
        while not dut.o_uci_idle.value:
            await FallingEdge(dut.clk)
            drain += 1
            assert drain <= PACKET_TIMEOUT, f"A={a} E={e}: o_uci_idle low {drain} cycles after the packet buffered"
        await bench.check_packet(a, e, n, payload)
        beats = -(-e // OUT_WORD_BITS)
        dut._log.info("A=%d E=%d N=%d: buffered after %d cycles (%.1f coded bits per cycle), %d beats drained in "
                      "%d cycles", a, e, code_length(a, e, n), cycles, e / cycles, beats, drain)
        assert drain <= beats + 4, "the drain does not run at one beat per cycle"


@cocotb.test()
async def range_edges(dut):
    """Each switching point of N selection, rate matching, pre-freezing and the PC bits, against the model."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(0.8)
    rng = random.Random(10)
    fitting = [(a, e, n) for a, e, n, length, _, _ in RANGE_EDGES if length <= 1 << LOG_N_MAX]
    ran = []
    for a, e, n in fitting:
        if not valid_case(a, e, n):
            continue
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        await bench.check_packet(a, e, n, payload)
        ran.append((a, e, n))
    missed = [row for row in fitting if row not in ran]
    assert fitting and not missed, f"edge rows (A, E, N) that fit the build but did not run: {missed}"


# PEER CHECK OF THE MODEL


def test_model_matches_py3gpp():
    """Where py3gpp reaches (CRC-11, no PC bits, E >= N), the model's sequence before channel interleaving matches
    nrCRCEncode, nrPolarEncode and nrRateMatchPolar, and the model's channel interleaver is a permutation."""
    import py3gpp
    from kal_model.encoder import polar_encode, rate_match
    from kal_model.construction import build_code
    from kal_model.crc import uci_crc_attach

    rng = np.random.default_rng(11)
    checked = 0
    for a, e, n in directed_cases() + [random_case(random.Random(seed)) for seed in range(40)]:
        resolved = code_length(a, e, n)
        if a <= 19 or e < resolved:
            continue
        payload = rng.integers(0, 2, a)
        c = py3gpp.nrCRCEncode(payload, "11")[:, 0]
        assert np.array_equal(c, uci_crc_attach(payload))
        peer = py3gpp.nrRateMatchPolar(py3gpp.nrPolarEncode(c, e, nmax=resolved.bit_length() - 1), len(c), e)
        code = build_code(a, e, mode=None, n=resolved, k=len(c), uplink=True)
        u = np.zeros(resolved, dtype=np.int64)
        u[~np.asarray(code.frozen, dtype=bool)] = c
        assert np.array_equal(rate_match(polar_encode(u), code), peer), f"A={a} E={e} N={resolved}"
        _, coded = encode_uci(payload, e, n or None)
        order = channel_interleave(np.arange(e))
        assert sorted(order) == list(range(e))
        assert np.array_equal(np.asarray(coded), np.asarray(peer)[order]), f"A={a} E={e} N={resolved}"
        checked += 1
    assert checked >= 10


def test_range_edges_match_py3gpp():
    """Every edge is where its row says, and the model's coded bits equal the py3gpp chain's."""
    rng = random.Random(12)
    wrong = []
    for a, e, n, length, mode, watermark in RANGE_EDGES:
        reached = (code_length(a, e, n), rm_class(a, e, length), uci_pc_counts(a, e)[1])
        if reached != (length, mode, watermark):
            wrong.append(f"A={a} E={e} N={n} reaches {reached}")
            continue
        payload = random_payload(rng, a)
        code, bits = encode_uci(np.array(payload), e, n or None)
        want, peer_length, _ = peer_uci_bits(payload, e, n)
        if code.n != peer_length or not np.array_equal(bits, want):
            wrong.append(f"A={a} E={e} N={n}: model N={code.n}, py3gpp chain N={peer_length}, "
                         f"{int(np.sum(np.asarray(bits) != want))} coded bits differ")
    assert not wrong, "\n".join(wrong)


# RUNNER


@pytest.mark.parametrize("log_n_max", [N_MAX_LOG2, 9])
def test_enc(log_n_max):
    """The reduced build runs the size, PC and random jobs whose code fits it."""
    full = log_n_max == N_MAX_LOG2
    kal_sim.run("kal_enc_tb" if full else f"kal_enc_tb_n{log_n_max}", "kal_enc_tb", "test_enc",
                filelists=("kal_cons", "kal_enc"),
                sources=(kal_sim.REPO / "dv" / "tb" / "kal_enc_tb.sv",),
                parameters={"LOG_N_MAX": log_n_max},
                test_filter=None if full else "directed_sizes|pc_bits|random_jobs",
                extra_env={"ENC_LOG_N_MAX": str(log_n_max)})
