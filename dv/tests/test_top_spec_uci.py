import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from kal_pytest import run_top
from kal_model import job as J
from kal_model.encoder import encode_uci, uci_pc_counts
from kal_model.job import UciJob
from kal_model.job_stim import random_payload
from kal_rings_env import RingsEnv, peer_uci_bits, rate_matching_class, uci_blocks, uci_code_length
from kal_top_env import REGS

WATCHDOG_CYCLES = 400_000
HOLD_FOREVER = 1 << 30
RESERVED_CAUSE = 1 << 10  # reserved cause bit and its counter, both read 0
RESERVED_COUNTER = 0x0E0

# STIMULUS


def tail_keep(e):
    """tkeep of the last beat, one bit per byte that holds a coded bit."""
    bits = e - 32 * ((e - 1) // 32)
    return (1 << ((bits + 7) // 8)) - 1


def padded_payload(bits, junk):
    """Payload bytes of ceil(A / 64) beats. With junk, every bit past A is 1 and one more beat of ones follows."""
    a = len(bits)
    size = 8 * ((a + 63) // 64)
    raw = bytearray(J.pack_bits(bits, size))
    if junk:
        for i in range(a, 8 * size):
            raw[i >> 3] |= 1 << (i & 7)
        raw += b"\xff" * 8
    return bytes(raw)


async def post_uci_raw(env, tag, bits, e, n=0, junk=False, payload_addr=None, result_addr=None, label=None,
                       publish=True):
    """Posts a UCI job whose payload memory may carry junk past A. Returns the posted job."""
    bits = np.asarray(bits, dtype=np.int64)
    payload_raw = padded_payload(bits, junk)
    if payload_addr is None:
        payload_addr = env.place(payload_raw)
    else:
        env.poke(payload_addr, payload_raw)
    if result_addr is None:
        result_addr = env.result_slot(0)
    env.poke(result_addr, b"\xa5" * (J.HEADER_BYTES + 16))
    uci = UciJob(tag, bits, e=e, n=n)
    uci.payload_addr = payload_addr | env.rng.randrange(8) | env.rng.randrange(1 << 24) << 40
    uci.result_addr = result_addr | env.rng.randrange(1 << 24) << 40
    raw = uci.pack(bytes(env.rng.randrange(256) for _ in range(J.DESC_BYTES)))
    expected, coded = J.uci_job(raw, payload_raw)
    label = label or f"UCI 0x{tag:x} A={len(bits)} E={e} N={n}"
    job = await env.post_job(1, raw, label, result_addr, expected, payload_addr, coded, publish)
    job.payload = bits
    return job


async def post_low_raw(env, raw_fields, label):
    """Posts a low-ring descriptor built field by field, for job-level failures. raw_fields maps offset to
    (size, value) over a junk descriptor."""
    raw = bytearray(env.rng.randrange(256) for _ in range(J.DESC_BYTES))
    result_addr = env.result_slot(0)
    payload_addr = env.place(bytes(env.rng.randrange(256) for _ in range(256)))
    fields = {8: (8, result_addr), 16: (8, payload_addr), **raw_fields}
    for offset, (size, value) in fields.items():
        raw[offset:offset + size] = int(value).to_bytes(size, "little")
    raw = bytes(raw)
    return await env.post_job(1, raw, label, result_addr, J.empty_job(raw, 1), payload_addr)


# READY DRIVER


class ReadyDriver:
    """Drives m_axis_uci_tready from a rule of the beat offered, in place of the sink's pause.

    The sink is paused once and then sleeps, so this is the only writer. It writes in the time step of the rising
    edge, as the sink does, so the ring environment's monitor sees the handshakes that the block sees. A reset
    restarts the sink, which then writes tready low once in the first cycle after reset, while tvalid is still low.
    rule(driver, packet, beat) returns the ready level for the beat that the block offers next.
    """

    def __init__(self, env, rule):
        self.env = env
        self.rule = rule
        self.stalled = {}  # (packet, beat) -> cycles offered and not taken
        self.cycle = 0
        env.uci.set_pause_generator(None)
        env.uci.pause = True
        cocotb.start_soon(self._run())

    def position(self):
        return len(self.env.uci_packets), len(self.env.open_packet)

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            packet, beat = self.position()
            ready = int(bool(self.rule(self, packet, beat)))
            dut.m_axis_uci_tready.value = ready
            await ReadOnly()
            if dut.rst_n.value and dut.m_axis_uci_tvalid.value and not ready:
                self.stalled[packet, beat] = self.stalled.get((packet, beat), 0) + 1


def hold_at(stop):
    """Rule that takes beats until `stop` beats of the open packet have passed, then holds."""
    return lambda driver, packet, beat: beat < stop()


def stall_each_beat(holds):
    """Rule that holds beat b of every packet for holds(b) cycles once the block offers it."""
    return lambda driver, packet, beat: driver.stalled.get((packet, beat), 0) >= holds(beat)


# ENVIRONMENT


async def start_env(dut, seed, low_size=6):
    env = RingsEnv(dut, seed=seed, watchdog_cycles=WATCHDOG_CYCLES)
    await env.start()
    await env.setup_rings(high_size=3, low_size=low_size)
    return env


async def wait_low(env, count, label, timeout=100_000):
    try:
        await env.wait_consumer(1, count % (1 << env.ring_size[1]), timeout=timeout, poll=32)
    except AssertionError as error:
        env.mismatches.append(f"{label}: {error}")
        env.finish()


async def wait_until(env, condition, label, timeout=20_000):
    start = env.cycle
    while not condition():
        if env.cycle - start > timeout:
            raise env.failure(f"{label}: not reached in {timeout} cycles")
        await ClockCycles(env.dut.clk, 1)


async def run_and_check(env, jobs, label):
    await wait_low(env, len(env.jobs), label)
    await env.wait_idle(timeout=100_000)
    await env.wait_uci_sent()
    env.check_results(jobs)
    env.check_uci_stream(jobs)


def check_tails(env, jobs):
    """tkeep and tlast of every beat from the specification's rule, beside the model's words."""
    sending = [job for job in jobs if job.expected.status == J.JOB_OK]
    for job, packet in zip(sending, env.uci_packets):
        e = J.parse_descriptor(job.raw)["e"]
        want = [0xF] * ((e - 1) // 32) + [tail_keep(e)]
        keeps = [keep for _, _, keep, _ in packet]
        lasts = [last for _, _, _, last in packet]
        if keeps != want:
            env.mismatches.append(f"{job.label}: tkeep {[hex(k) for k in keeps[-3:]]} at the end, expected "
                                  f"{[hex(k) for k in want[-3:]]} over {len(want)} beats")
        if lasts != [0] * (len(want) - 1) + [1]:
            env.mismatches.append(f"{job.label}: tlast on beats {[b for b, x in enumerate(lasts) if x]}")
        used = e - 32 * (len(want) - 1)
        if used < 32 and packet[-1][1] >> used:
            env.mismatches.append(f"{job.label}: last beat 0x{packet[-1][1]:08x} has bits set past f_(E-1)")


# LAST BEAT AND E NEAR 8,192

# (A, E) with E mod 32 at both sides of each tkeep step, for CRC-6 with PC bits, CRC-11 and the largest A
TAIL_CASES = [
    (12, 21), (12, 24), (12, 25), (19, 32), (12, 40), (19, 41), (12, 48), (19, 49), (12, 56), (19, 57),
    (12, 63), (19, 64), (12, 65),
    (1012, 1023), (1012, 1024), (1012, 1025), (1012, 1031), (1012, 1032), (1012, 1033), (1012, 1039),
    (1012, 1040), (1012, 1041), (1012, 1047), (1012, 1048), (1012, 1049), (1012, 1055), (1012, 1087),
    (12, 8160), (20, 8161), (359, 8167), (19, 8168), (100, 8169), (12, 8176), (20, 8177), (359, 8184),
    (19, 8185), (40, 8190), (12, 8192),
    (1013, 1057), (1706, 8191),  # two blocks and the 0 after them
]


@cocotb.test()
async def uci_tail_beats(dut):
    """The last beat's tkeep and zero fill for E mod 32 at both sides of every byte step, E from 8,160 to 8,192,
    packets back to back with tready high."""
    env = await start_env(dut, seed=701)
    rng = np.random.default_rng(701)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    await env.enable()
    jobs = []
    for c, (a, e) in enumerate(TAIL_CASES):
        jobs.append(await post_uci_raw(env, 0x7100 + c, random_payload(rng, a), e))
        assert jobs[-1].expected.status == J.JOB_OK, jobs[-1].label
    keeps = {tail_keep(e) for _, e in TAIL_CASES}
    assert keeps == {1, 3, 7, 15}, keeps
    await run_and_check(env, jobs, "tail beats")
    check_tails(env, jobs)
    env.finish()


# PC BITS AND RANDOM CODES


def sweep_cases(draw, one_block=104, two_blocks=6):
    """Every A of CRC-6 in each rate-matching class at N = 32 to 1,024, then random codes over the whole range of one
    code block and of two."""
    cases = []
    for a in range(12, 20):
        k = a + 6
        for n in (32, 64, 128, 256, 512, 1024):
            if n < k + 3:
                continue
            choices = [e for e in (draw.randint(k + 3, n - 1), draw.randint(n, 8192)) if e >= k + 3]
            cases += [(a, e, n if draw.random() < 0.5 else 0) for e in choices]
    while len(cases) < one_block:
        a = draw.choice([draw.randint(20, 40), draw.randint(20, 359), draw.randint(360, 1012)])
        k = a + 11
        high = 1087 if a >= 360 else 8192
        e = draw.randint(k, min(high, draw.choice([2 * k, 4 * k, 8192])))
        n = 0 if draw.random() < 0.6 else draw.choice([n for n in (32, 64, 128, 256, 512, 1024) if n >= k] or [0])
        cases.append((a, e, n))
    while len(cases) < one_block + two_blocks:
        a = draw.randint(360, 1706)
        k_r = (a + 1) // 2 + 11
        low = max(2 * k_r, 1088 if a < 1013 else 0)
        e = draw.randint(low, draw.choice([low + 16, 2 * low, 3 * low, 8192]))
        n = 0 if draw.random() < 0.6 else draw.choice([n for n in (256, 512, 1024) if n >= k_r])
        cases.append((a, e, n))
    return cases


@cocotb.test()
async def uci_code_sweep(dut):
    """CRC-6 with PC bits for every A from 12 to 19 below and above N = 32 to 1,024, and random CRC-11 codes of one
    and two code blocks, under random consumer stalls."""
    env = await start_env(dut, seed=709)
    rng = np.random.default_rng(709)
    cases = sweep_cases(random.Random(709))
    env.uci.set_pause_generator(None)
    env.set_backpressure(0.2)
    await env.enable()
    jobs = []
    for c, (a, e, n) in enumerate(cases):
        jobs.append(await post_uci_raw(env, 0x7900 + c, random_payload(rng, a), e, n, junk=c % 2 == 1))
        assert jobs[-1].expected.status == J.JOB_OK, jobs[-1].label
        if c % 48 == 47:
            await wait_low(env, len(jobs), "code sweep")
    await run_and_check(env, jobs, "code sweep")
    env.finish()


# CHANNEL INTERLEAVER AND EXPLICIT N

# (A, E, N field) at triangular E = T (T + 1) / 2 and beside it, where the interleaver's last row changes
TRIANGULAR_CASES = [
    (12, 21, 0), (12, 22, 0), (19, 28, 0), (13, 36, 0), (13, 35, 0), (20, 55, 0), (20, 56, 0), (20, 54, 0),
    (300, 1035, 0), (300, 1034, 0), (300, 1036, 0), (64, 4095, 0), (64, 4096, 0), (19, 4094, 0),
    (12, 8128, 0), (200, 8127, 0), (20, 8129, 1024),
]
# (A, E, N field, N, rate matching) with N given below, at and above the selected one
EXPLICIT_N_CASES = [
    (200, 1000, 256, 256, "repetition"),  # selection gives 1,024
    (100, 600, 512, 512, "repetition"),
    (12, 100, 1024, 1024, "puncturing"),  # selection gives 128
    (40, 300, 1024, 1024, "puncturing"),  # 4E below 3N
    (40, 800, 1024, 1024, "puncturing"),  # 4E above 3N
    (19, 28, 32, 32, "shortening"),  # N = 32 at K + n_PC = 28
    (19, 100, 32, 32, "repetition"),  # PC bits at N = 32
    (20, 31, 32, 32, "shortening"),  # K = N - 1
    (53, 64, 64, 64, "repetition"),  # K = E = N
    (500, 1000, 1024, 1024, "shortening"),
    (117, 256, 128, 128, "repetition"),  # K = N = 128 under repetition
    (12, 300, 64, 64, "repetition"),  # n_PC^wm at a small N
]


@cocotb.test()
async def uci_code_shapes(dut):
    """Channel interleaver at triangular E and beside it, and explicit N below, at and above the selected one in
    each rate-matching class, against the model and the py3gpp chain."""
    env = await start_env(dut, seed=702)
    rng = np.random.default_rng(702)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    for a, e, n, code_length, mode in EXPLICIT_N_CASES:
        k = a + (6 if a <= 19 else 11)
        assert (uci_code_length(a, e, n), rate_matching_class(k, e, code_length)) == (code_length, mode), (a, e, n)
    assert uci_code_length(200, 1000, 0) == 1024 and uci_code_length(12, 100, 0) == 128
    assert uci_pc_counts(12, 300)[1] == 1
    triangular = {t * (t + 1) // 2 for t in range(130)}
    assert all(e - 1 in triangular or e in triangular or e + 1 in triangular for _, e, _ in TRIANGULAR_CASES)
    await env.enable()
    jobs = []
    cases = [case[:3] for case in TRIANGULAR_CASES + EXPLICIT_N_CASES]
    for c, (a, e, n) in enumerate(cases):
        jobs.append(await post_uci_raw(env, 0x7200 + c, random_payload(rng, a), e, n))
        assert jobs[-1].expected.status == J.JOB_OK, jobs[-1].label
    await run_and_check(env, jobs, "code shapes")
    env.finish()


# PAYLOAD LAYOUT

# (A, E) whose payload ends inside a byte, at a byte, at a beat and one past a beat
LAYOUT_CASES = [(12, 40), (19, 60), (20, 60), (63, 200), (64, 200), (65, 200), (127, 400), (128, 400),
                (129, 400), (359, 1000), (1000, 1020), (1012, 1087), (1013, 1100), (1706, 1800)]


@cocotb.test()
async def uci_payload_layout(dut):
    """Bits past A set to 1 in the last byte and beat, one junk beat after the payload, all-zero and all-one
    payloads, payloads and result headers across a 4 KB boundary, and exactly ceil(A / 64) payload beats read."""
    env = await start_env(dut, seed=703)
    rng = np.random.default_rng(703)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    await env.enable()
    jobs = []
    for c, (a, e) in enumerate(LAYOUT_CASES):
        jobs.append(await post_uci_raw(env, 0x7300 + c, random_payload(rng, a), e, junk=True))
    for c, (a, e, value) in enumerate(((12, 8192, 1), (20, 100, 0), (64, 300, 1), (1012, 1050, 1),
                                       (1012, 1050, 0))):
        jobs.append(await post_uci_raw(env, 0x7340 + c, np.full(a, value, dtype=np.int64), e, junk=not value,
                                       label=f"UCI A={a} E={e} all {value}"))
    for c, (a, e, before, result_before) in enumerate(((1012, 1060, 64, 8), (200, 500, 8, 16),
                                                        (1000, 1030, 120, 24))):
        boundary = env.alloc(2 * 4096, align=4096) + 4096
        result_boundary = env.alloc(2 * 4096, align=4096) + 4096
        jobs.append(await post_uci_raw(env, 0x7360 + c, random_payload(rng, a), e, junk=True,
                                       payload_addr=boundary - before, result_addr=result_boundary - result_before,
                                       label=f"UCI A={a} E={e} from {before} bytes and its result from "
                                             f"{result_before} bytes before 4 KB"))
    await run_and_check(env, jobs, "payload layout")

    for job in jobs:
        a = J.parse_descriptor(job.raw)["a"]
        beats = (a + 63) // 64
        fetch = env.fetched(job)
        reads = [address for cycle, address, _ in env.read_log
                 if job.read_addr <= address < job.read_addr + 8 * beats + 64 and fetch is not None
                 and cycle >= fetch]
        want = [job.read_addr + 8 * b for b in range(beats)]
        if sorted(reads) != want:
            env.mismatches.append(f"{job.label}: payload beats read at {[hex(r) for r in sorted(reads)[:20]]}, "
                                  f"expected {beats} beats from 0x{job.read_addr:x}")
    env.finish()


# TREADY STALLS


@cocotb.test()
async def uci_stall_positions(dut):
    """tready low at every beat position of a packet, the last beat included, with tready low before the first
    beat is offered. Then tready toggling every cycle, and a last beat held for 2,000 cycles, during which the next
    low-ring descriptor is not fetched."""
    env = await start_env(dut, seed=704)
    rng = np.random.default_rng(704)
    holds = {0: 40}
    driver = ReadyDriver(env, stall_each_beat(lambda beat: holds.get(beat, 1 + beat % 4)))
    await env.enable()

    # every position, one packet of 9 beats and one of 17 beats with a one-bit last beat
    first = [await post_uci_raw(env, 0x7400, random_payload(rng, 40), 270),
             await post_uci_raw(env, 0x7401, random_payload(rng, 12), 513)]
    await run_and_check(env, first, "stall at every beat")
    for p, job in enumerate(first):
        beats = len(J.uci_beats(job.bits))
        missing = [b for b in range(beats) if driver.stalled.get((p, b), 0) < holds.get(b, 1 + b % 4)]
        assert not missing, f"{job.label}: beats {missing} never stalled as planned ({driver.stalled})"

    # tready toggling, starting high and starting low
    driver.rule = lambda driver, packet, beat: (driver.cycle + packet) % 2
    second = [await post_uci_raw(env, 0x7410, random_payload(rng, 100), 1000),
              await post_uci_raw(env, 0x7411, random_payload(rng, 19), 333)]
    await run_and_check(env, first + second, "tready toggling")

    # last beat held while the next job waits in the ring
    count = len(env.uci_packets)
    beats = len(J.uci_beats(np.zeros(650)))
    driver.rule = hold_at(lambda: beats - 1)
    held = await post_uci_raw(env, 0x7420, random_payload(rng, 200), 650)
    await wait_until(env, lambda: len(env.open_packet) == beats - 1
                     and driver.stalled.get((count, beats - 1), 0) > 16, "last beat offered")
    behind = await post_uci_raw(env, 0x7421, random_payload(rng, 30), 99)
    await ClockCycles(dut.clk, 2000)
    if env.fetched(behind) is not None:
        env.mismatches.append(f"{behind.label}: fetched at {env.fetched(behind)} with the last beat of the previous "
                              f"packet held")
    status = await env.read("STATUS")
    if not status & REGS["STATUS_UCI_ACTIVE"]:
        env.mismatches.append(f"STATUS 0x{status:x} without UCI_ACTIVE while the last beat is held")
    if await env.consumer(1) != len(first) + len(second) + 1:
        env.mismatches.append("the job of the held packet did not retire while its last beat was held")
    driver.rule = lambda driver, packet, beat: 1
    await run_and_check(env, first + second + [held, behind], "after the held last beat")
    check_tails(env, first + second + [held, behind])
    env.finish()


# RESET WHILE STREAMING


@cocotb.test()
async def uci_reset_streaming(dut):
    """Reset with the first beat offered, in mid packet and with the last beat held. The packet ends without tlast,
    its beats sent before the reset are a prefix of the model's, the port stays quiet and STATUS reads 0 after the
    reset, and the next UCI job sends exactly its own packet."""
    env = await start_env(dut, seed=705)
    rng = np.random.default_rng(705)
    stop = {"beats": 0}
    driver = ReadyDriver(env, hold_at(lambda: stop["beats"]))
    for case, (a, e, cut) in enumerate(((30, 8192, 0), (12, 8000, 100), (300, 1000, -1))):
        beats = (e + 31) // 32
        stop["beats"] = cut % beats
        await env.enable()
        job = await post_uci_raw(env, 0x7500 + case, random_payload(rng, a), e)
        queued = await post_uci_raw(env, 0x7510 + case, random_payload(rng, 20), 64)
        await wait_until(env, lambda: len(env.open_packet) == stop["beats"]
                         and driver.stalled.get((len(env.uci_packets), stop["beats"]), 0) > 8,
                         f"case {case}: beat {stop['beats']} offered")
        label = f"reset at beat {stop['beats']} of {job.label}"
        await env.reset()
        reset_at = env.cycle
        sent, env.open_packet = env.open_packet, []
        words = J.uci_beats(job.bits)
        if [(data, keep) for _, data, keep, _ in sent] != words[:len(sent)] or any(b[3] for b in sent):
            env.mismatches.append(f"{label}: the {len(sent)} beats before the reset differ from the model's")
        if len(sent) != stop["beats"]:
            env.mismatches.append(f"{label}: {len(sent)} beats before the reset")

        # quiet after reset, with the consumer ready
        stop["beats"] = HOLD_FOREVER
        await ClockCycles(dut.clk, 300)
        status = await env.read("STATUS")
        if status or await env.read("LOW_CONSUMER") or env.open_packet:
            env.mismatches.append(f"{label}: STATUS 0x{status:x}, {len(env.open_packet)} beats after the reset")
        beats_after = [b for b in env.uci_beats if b[0] > reset_at]
        if beats_after:
            env.mismatches.append(f"{label}: {len(beats_after)} beats after the reset, the first at {beats_after[0][0]}")
        if env.read_log and env.read_log[-1][0] > reset_at:
            env.mismatches.append(f"{label}: memory read at {env.read_log[-1][0]} after the reset")
        if env.fetched(queued) is not None and env.fetched(queued) < reset_at:
            env.mismatches.append(f"{label}: {queued.label} fetched at {env.fetched(queued)} behind the packet")
        env.jobs = [j for j in env.jobs if j not in (job, queued)]

        # next job after the reset
        await env.setup_rings(high_size=3, low_size=6)
        await env.enable()
        after = await post_uci_raw(env, 0x7520 + case, random_payload(rng, 100 + case), 333 + 31 * case)
        packets = len(env.uci_packets)
        await wait_low(env, 1, f"{label}: job after the reset")
        await env.wait_idle()
        await env.wait_uci_sent()
        env.check_results([after])
        if len(env.uci_packets) != packets + 1 or env.open_packet:
            env.mismatches.append(f"{label}: {len(env.uci_packets) - packets} packets after the reset")
        else:
            env.check_packet(after, env.uci_packets[-1])
        env.jobs = []
        stop["beats"] = 0
    env.finish()


# MALFORMED JOBS BEHIND A HELD PACKET


@cocotb.test()
async def uci_malformed_then_good(dut):
    """Job-level failures of one and two code blocks queued behind a held packet are not fetched until it has left,
    then each ends with its header alone, and a two-block job and a good one-block job send their packets. The
    counters, IRQ_STATUS with the reserved cause bit clear and JOB_CYCLES_LAST follow the records."""
    env = await start_env(dut, seed=706)
    rng = np.random.default_rng(706)
    release = {"open": False}
    ReadyDriver(env, lambda driver, packet, beat: release["open"])
    await env.write("IRQ_ENABLE", 0xFFF)
    await env.enable()
    held = await post_uci_raw(env, 0x7600, random_payload(rng, 50), 300)
    await env.wait_status(REGS["STATUS_UCI_ACTIVE"])
    await wait_low(env, 1, "held job")
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])

    def fields(a, e, n=0, mode=J.MODE_CODE_UCI, tag=0):
        return {0: (4, tag), 4: (1, mode), 24: (2, a), 26: (2, e), 28: (2, n)}

    refused = [
        (fields(11, 100, tag=0x7601), J.JOB_MALFORMED),  # A below 12
        (fields(1707, 1000, tag=0x7602), J.JOB_MALFORMED),  # A above 1,706
        (fields(12, 20, tag=0x7603), J.JOB_MALFORMED),  # E = K + n_PC - 1
        (fields(20, 30, tag=0x7604), J.JOB_MALFORMED),  # E = K - 1 with CRC-11
        (fields(100, 8193, tag=0x7605), J.JOB_MALFORMED),
        (fields(40, 100, 48, tag=0x7606), J.JOB_MALFORMED),  # N not a power of two
        (fields(40, 100, 2048, tag=0x7607), J.JOB_MALFORMED),
        (fields(19, 100, 16, tag=0x7608), J.JOB_MALFORMED),
        (fields(22, 100, 32, tag=0x7609), J.JOB_MALFORMED),  # N below K
        (fields(40, 100, mode=J.MODE_CODE_PDCCH, tag=0x760A), J.JOB_MALFORMED),
        (fields(40, 100, mode=0x20 | J.MODE_CODE_PBCH, tag=0x760B), J.JOB_MALFORMED),
        (fields(40, 100, mode=0, tag=0x760C), J.JOB_MALFORMED),
        (fields(1013, 5, tag=0x760D), J.JOB_MALFORMED),  # two blocks decided ahead of the E check
        (fields(360, 1088, 7, tag=0x760E), J.JOB_MALFORMED),  # and ahead of the N check
        (fields(1706, 1727, tag=0x760F), J.JOB_MALFORMED),  # E = 2 K_r - 1
    ]
    jobs = []
    for c, (raw_fields, status) in enumerate(refused):
        jobs.append(await post_low_raw(env, raw_fields, f"refused 0x{raw_fields[0][1]:x}"))
        assert jobs[-1].expected.status == status, jobs[-1].label
    segmented = await post_uci_raw(env, 0x7611, random_payload(rng, 1706), 8192)
    good = await post_uci_raw(env, 0x7610, random_payload(rng, 19), 215)
    await ClockCycles(dut.clk, 1500)
    early = [job.label for job in jobs + [segmented, good] if env.fetched(job) is not None]
    if early:
        env.mismatches.append(f"fetched with the previous packet held: {early}")
    release["open"] = True
    await run_and_check(env, [held] + jobs + [segmented, good], "malformed behind a held packet")

    for name, want in (("ERR_COUNT_MALFORMED", len(jobs)), ("ERR_COUNT_AXI", 0), ("ERR_COUNT_FETCH", 0),
                       ("ERR_COUNT_RESULT", 0), (RESERVED_COUNTER, 0)):
        got = await env.read(name)
        if got != want:
            env.mismatches.append(f"{name if isinstance(name, str) else f'offset 0x{name:03x}'} {got}, "
                                  f"expected {want}")
    irq = await env.read("IRQ_STATUS")
    want_irq = REGS["IRQ_DONE_LOW"] | REGS["IRQ_MALFORMED"]
    if irq != want_irq:
        env.mismatches.append(f"IRQ_STATUS 0x{irq:x}, expected 0x{want_irq:x}")
    enabled = await env.read("IRQ_ENABLE")
    if enabled != 0xFFF & ~RESERVED_CAUSE:
        env.mismatches.append(f"IRQ_ENABLE 0x{enabled:x} after a write of 0xFFF")
    if not int(dut.o_irq.value):
        env.mismatches.append("o_irq low with causes pending under IRQ_ENABLE")

    # the good job retired last, so JOB_CYCLES_LAST is its header's CYCLES
    cycles = J.unpack_result(env.read_result(good.result_addr))["cycles"]
    last = await env.read("JOB_CYCLES_LAST")
    if not cycles or last != cycles:
        env.mismatches.append(f"{good.label}: header CYCLES {cycles}, JOB_CYCLES_LAST {last}")
    env.finish()


# ABORT WITH THE LAST BEAT HELD


@cocotb.test()
async def uci_abort_last_beat(dut):
    """CTRL.ABORT with a retired UCI job's last beat held. The abort completes with no job held, the job keeps OK,
    the packet ends with tlast on release, and the job left in the ring runs once ENABLE is set again."""
    env = await start_env(dut, seed=707)
    rng = np.random.default_rng(707)
    stop = {"beats": HOLD_FOREVER}
    driver = ReadyDriver(env, hold_at(lambda: stop["beats"]))
    e = 777
    beats = (e + 31) // 32
    stop["beats"] = beats - 1
    await env.enable()
    held = await post_uci_raw(env, 0x7700, random_payload(rng, 12), e)
    await wait_until(env, lambda: len(env.open_packet) == beats - 1
                     and driver.stalled.get((0, beats - 1), 0) > 8, "last beat offered")
    await wait_low(env, 1, "held job")
    behind = await post_uci_raw(env, 0x7701, random_payload(rng, 600), 1000)
    await env.write("CTRL", REGS["CTRL_ENABLE"] | REGS["CTRL_ABORT"])
    for _ in range(64):
        if not await env.read("CTRL") & REGS["CTRL_ENABLE"]:
            break
    else:
        env.mismatches.append("the abort did not complete with no job held")
    irq = await env.read("IRQ_STATUS")
    if not irq & REGS["IRQ_ABORT_DONE"]:
        env.mismatches.append(f"IRQ_STATUS 0x{irq:x} without ABORT_DONE")
    status = await env.read("STATUS")
    if status != REGS["STATUS_UCI_ACTIVE"]:
        env.mismatches.append(f"STATUS 0x{status:x} after the abort with the last beat held")
    await ClockCycles(dut.clk, 200)
    stop["beats"] = HOLD_FOREVER
    await wait_until(env, lambda: env.uci_packets, "held packet ends")
    await ClockCycles(dut.clk, 200)
    if env.fetched(behind) is not None:
        env.mismatches.append(f"{behind.label}: fetched at {env.fetched(behind)} after the abort cleared ENABLE")
    await env.enable()
    await run_and_check(env, [held, behind], "abort with the last beat held")
    check_tails(env, [held, behind])
    env.finish()


# MODEL AGAINST PY3GPP


def test_uci_spec_peer_cases():
    """Every OK case of this file, the model against the py3gpp chain, without simulation, and two-block codes with
    and without an explicit N in the sweep."""
    rng = np.random.default_rng(700)
    sweep = sweep_cases(random.Random(709))
    segmented = [n for a, e, n in sweep if uci_blocks(a, e) == 2]
    assert len(segmented) == 6 and 0 < segmented.count(0) < 6, sweep[-6:]
    cases = [(a, e, 0) for a, e in TAIL_CASES + LAYOUT_CASES] + [case[:3] for case in TRIANGULAR_CASES] + sweep
    cases += [case[:3] for case in EXPLICIT_N_CASES] + [(40, 270, 0), (12, 513, 0), (100, 1000, 0), (19, 333, 0),
                                                        (200, 650, 0), (1012, 1060, 0), (1000, 1030, 0),
                                                        (1706, 8192, 0)]
    for a, e, n in cases:
        payload = random_payload(rng, a)
        assert J.job_check({"mode": J.MODE_CODE_UCI, "a": a, "e": e, "n": n}, 1) == J.JOB_OK, (a, e, n)
        code, bits = encode_uci(payload, e, n or None)
        want, length, _ = peer_uci_bits(payload, e, n)
        assert code.n == length and np.array_equal(bits, want), (a, e, n)


# ABORT DURING ENCODING


@cocotb.test()
async def uci_abort_in_encoding(dut):
    """CTRL.ABORT a quarter of the way from the last payload beat to the first coded beat, as measured on the same
    job run before, for the largest code and the largest A of one code block, and three quarters of the way for the
    largest A and E of two. The job ends ABORTED with its header alone and no beat, and the next job runs once ENABLE
    is set again."""
    env = await start_env(dut, seed=708)
    rng = np.random.default_rng(708)
    ReadyDriver(env, lambda driver, packet, beat: 1)
    cases = ((12, 8192, 1024, 1), (1012, 1087, 0, 1), (300, 1000, 0, 1), (1706, 8192, 0, 3))
    for case, (a, e, n, quarters) in enumerate(cases):
        payload = random_payload(rng, a)
        beats = (a + 63) // 64

        # reference run
        await env.enable()
        packets = len(env.uci_packets)
        reference = await post_uci_raw(env, 0x7800 + 16 * case, payload, e, n)
        await run_and_check(env, [job for job in env.jobs if job.expected.status == J.JOB_OK], "reference")
        reads = [c for c, address, _ in env.read_log if reference.read_addr <= address < reference.read_addr + 8 * beats]
        span = env.uci_packets[packets][0][0] - max(reads)
        cocotb.log.info(f"{reference.label}: {span} cycles from the last payload beat to the first coded beat")

        # the same job aborted in its encoding
        aborted = await post_uci_raw(env, 0x7801 + 16 * case, payload, e, n)
        start = env.cycle
        while len([c for c, address, _ in env.read_log if c >= start
                   and aborted.read_addr <= address < aborted.read_addr + 8 * beats]) < beats:
            if env.cycle - start > 20_000:
                raise env.failure(f"{aborted.label}: payload never read")
            await ClockCycles(dut.clk, 1)
        read_end = env.cycle
        await ClockCycles(dut.clk, max(0, span * quarters // 4 - 6))
        await env.write("CTRL", REGS["CTRL_ENABLE"] | REGS["CTRL_ABORT"])
        written = env.cycle - read_end
        assert written < span * (quarters + 1) // 4, \
            f"{aborted.label}: abort written {written} cycles after the payload, span {span}"
        for _ in range(200):
            if not await env.read("CTRL") & REGS["CTRL_ENABLE"]:
                break
        else:
            env.mismatches.append(f"{aborted.label}: the abort never completed")
        aborted.expected = J.Result(tag=aborted.expected.tag, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
        aborted.bits = None
        await ClockCycles(dut.clk, span + 200)
        status = await env.read("STATUS")
        if status:
            env.mismatches.append(f"{aborted.label}: STATUS 0x{status:x} after the abort")
        if len(env.uci_packets) != packets + 1 or env.open_packet:
            env.mismatches.append(f"{aborted.label}: beats on the port after an abort {written} cycles into encoding")
        cocotb.log.info(f"{aborted.label}: abort written {written} cycles after the last payload beat")

        # next job
        await env.enable()
        follow = await post_uci_raw(env, 0x7802 + 16 * case, random_payload(rng, 25), 500)
        await run_and_check(env, [job for job in env.jobs if job.expected.status == J.JOB_OK] + [aborted],
                            f"after the abort of {aborted.label}")
    env.finish()


# PYTEST


TESTS = ["uci_tail_beats", "uci_code_sweep", "uci_code_shapes", "uci_payload_layout", "uci_stall_positions", "uci_reset_streaming",
         "uci_malformed_then_good", "uci_abort_last_beat", "uci_abort_in_encoding"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_spec_uci(name):
    run_top("test_top_spec_uci", name)
