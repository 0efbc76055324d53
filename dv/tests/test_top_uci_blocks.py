import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from kal_pytest import run_top
from kal_model import job as J
from kal_model.encoder import encode_uci
from kal_model.job_stim import random_payload
from kal_rings_env import RingsEnv, check_service_order, peer_uci_bits, rate_matching_class, uci_code_length
from kal_top_env import REGS, read_header
from test_top import raw_read_first_cycle
from test_top_spec_uci import HOLD_FOREVER, ReadyDriver, hold_at

WATCHDOG_CYCLES = 1_500_000
HOLD = 1500  # cycles of a long tready stall
LOW_SIZE = 6
RESERVED_IRQ = 1 << 10  # former UNSUPPORTED cause
RESERVED_COUNTER = 0x0E0
LARGEST = (1706, 8192)
SINGLE = (359, 4096)  # one block at the N = 1,024 and E_r of the largest job
FOLLOW = (361, 1091)  # block boundary at bit 1 of beat 17

# SPECIFICATION


def block_layout(a, e, n_field=0):
    """(C, K, E, N) of one code block by the rules of section Two code blocks, independent of the model."""
    if a >= 1013 or (a >= 360 and e >= 1088):
        half = (a + 1) // 2
        return 2, half + 11, e // 2, uci_code_length(half, e // 2, n_field)
    k = a + (6 if a <= 19 else 11)
    return 1, k, e, uci_code_length(a, e, n_field)


def two_block_peer(payload, e, n_field=0):
    """Coded bits of a two-block job from the py3gpp chain of each block, with the filler and the odd-E zero."""
    payload = np.asarray(payload, dtype=np.int64)
    padded = np.concatenate([np.zeros(len(payload) & 1, dtype=np.int64), payload])
    half = len(padded) // 2
    parts = [peer_uci_bits(padded[r * half:(r + 1) * half], e // 2, n_field, blocks=1)[0] for r in (0, 1)]
    return np.concatenate(parts + [np.zeros(e & 1, dtype=np.int64)])


# (A, E, N field) of the size test: threshold, odd E and a block boundary inside a beat, then the ends of A
SIZE_CASES = [(a, e, 0) for a in (360, 361) for e in (1087, 1088, 1089, 1090)]
SIZE_CASES += [(1012, 1023, 0), (1012, 8192, 0), (1013, 1036, 0), (1013, 8192, 0), (1706, 8192, 0)]

# (A, E, N field, N, rate matching) with two blocks
CLASS_CASES = [
    (400, 4000, 0, 1024, "repetition"),
    (401, 4000, 0, 1024, "repetition"),
    (360, 1088, 0, 512, "repetition"),
    (555, 3001, 512, 512, "repetition"),
    (400, 4000, 256, 256, "repetition"),  # selection gives 1,024
    (489, 2000, 256, 256, "repetition"),  # N = K_r
    (490, 2001, 256, 256, "repetition"),
    (500, 1800, 0, 1024, "puncturing"),  # 4 E_r above 3N
    (501, 1801, 0, 1024, "puncturing"),
    (361, 1091, 1024, 1024, "puncturing"),  # 4 E_r below 3N, selection gives 512
    (700, 1400, 0, 1024, "shortening"),
    (701, 1402, 0, 1024, "shortening"),
    (1013, 1036, 0, 1024, "shortening"),  # E_r = K_r
    (600, 1201, 1024, 1024, "shortening"),
]

# (A, E, N field) failing a two-block check, each followed by a good two-block job
MALFORMED_CASES = [
    (1013, 1035, 0),  # E = 2 K_r - 1
    (1014, 1035, 0),
    (1706, 1727, 0),
    (491, 2000, 256),  # N below K_r = 257
    (1013, 8192, 512),
    (1013, 8193, 0),
    (360, 1088, 7),
    (800, 3000, 768),
    (800, 3000, 2048),
]
GOOD_AFTER = [(1013, 1036, 0), (489, 2000, 256), (1706, 8192, 0), (361, 1091, 0), (1012, 8192, 1024)]


# ENVIRONMENT


async def start_env(dut, seed):
    env = RingsEnv(dut, seed=seed, watchdog_cycles=WATCHDOG_CYCLES)
    await env.start()
    await env.setup_rings(high_size=3, low_size=LOW_SIZE)
    env.offers = []  # cycles in which m_axis_uci_tvalid rose
    cocotb.start_soon(watch_offers(env))
    return env


async def watch_offers(env):
    dut = env.dut
    previous = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        valid = int(dut.rst_n.value) and int(dut.m_axis_uci_tvalid.value)
        if valid and not previous:
            env.offers.append(env.cycle)
        previous = valid


def low_jobs(env):
    return [job for job in env.jobs if job.ring == 1]


async def post(env, tag, a, e, n=0, rng=None, label=None):
    payload = random_payload(rng, a)
    return await env.post_uci(tag, payload, e, n, label=label or f"UCI 0x{tag:x} A={a} E={e} N={n}")


async def drain(env, timeout=300_000):
    await env.wait_consumer(1, len(low_jobs(env)) % (1 << LOW_SIZE), timeout=timeout, poll=32)
    await env.wait_idle(timeout=timeout)
    await env.wait_uci_sent(timeout=timeout)


async def job_start(env, job, timeout=50_000):
    """Cycle of the first payload beat read for the job, polled every cycle."""
    beats = (J.parse_descriptor(job.raw)["a"] + 63) // 64
    begin = env.cycle
    while (start := env.first_read(job.read_addr, 8 * beats, job.posted or 0)) is None:
        if env.cycle - begin > timeout:
            raise env.failure(f"{job.label}: payload never read")
        await ClockCycles(env.dut.clk, 1)
    return start


def payload_end(env, job, start):
    beats = (J.parse_descriptor(job.raw)["a"] + 63) // 64
    reads = [c for c, address, _ in env.read_log
             if c >= start and job.read_addr <= address < job.read_addr + 8 * beats]
    return max(reads)


def check_header(env, job):
    """E, N, BLOCKS, reserved and K of the header from the specification's rules, CYCLES 0 for a job that never
    started."""
    raw = env.read_result(job.result_addr)
    got = J.unpack_result(raw)
    fields = (int.from_bytes(raw[24:26], "little"), int.from_bytes(raw[26:28], "little"), raw[28], raw[29],
              int.from_bytes(raw[30:32], "little"))
    d = J.parse_descriptor(job.raw)
    if job.expected.status == J.JOB_OK:
        blocks, k, e, n = block_layout(d["a"], d["e"], d["n"])
        want = (e, n, blocks, 0, k)
    else:
        want = (0, 0, 0, 0, 0)
    if fields != want:
        env.mismatches.append(f"{job.label}: header E, N, BLOCKS, reserved, K {fields}, expected {want}")
    if job.expected.status == J.JOB_MALFORMED and got["cycles"]:
        env.mismatches.append(f"{job.label}: MALFORMED with CYCLES {got['cycles']}")
    return got


def check_all(env, jobs=None):
    """Every job's record and header fields, and every packet bit for bit, tkeep, tlast and beat count."""
    jobs = low_jobs(env) if jobs is None else jobs
    env.check_results(jobs)
    env.check_uci_stream(jobs, peer=False)
    for job in jobs:
        check_header(env, job)


def cycles_bound(env, job, start, first_offer):
    """CYCLES of an OK job lies between the payload read and the first coded beat offered."""
    cycles = J.unpack_result(env.read_result(job.result_addr))["cycles"]
    low, high = payload_end(env, job, start) - start, first_offer - start + 16
    if not low <= cycles <= high:
        env.mismatches.append(f"{job.label}: CYCLES {cycles} outside {low} to {high} from the ports")
    return cycles


# SIZES AND CLASSES


@cocotb.test()
async def uci_blocks_sizes(dut):
    """One and two blocks at the E threshold of A = 360 and 361, odd E, a block boundary inside a beat, and the
    smallest legal E and E = 8,192 at A = 1,012 and 1,013, then A = 1,706 at E = 8,192, timed at the ports."""
    env = await start_env(dut, seed=1101)
    rng = np.random.default_rng(1101)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    await env.enable()
    timed = []
    for c, (a, e, n) in enumerate(SIZE_CASES):
        blocks = block_layout(a, e, n)[0]
        job = await post(env, 0xB100 + c, a, e, n, rng)
        assert job.expected.status == J.JOB_OK, job.label
        assert job.expected.blocks == blocks, f"{job.label}: the model has {job.expected.blocks} blocks"
        offers = len(env.offers)
        start = await job_start(env, job)
        await drain(env)
        packet = env.uci_packets[-1]
        timed.append((job, start, env.offers[offers], packet[-1][0]))
    check_all(env)
    for job, start, first_offer, last in timed:
        cycles = cycles_bound(env, job, start, first_offer)
        cocotb.log.info(f"{job.label}: CYCLES {cycles}, {first_offer - start} cycles from the first payload read "
                        f"to the first beat and {last - start} to the last beat")
    env.finish()


@cocotb.test()
async def uci_blocks_classes(dut):
    """Two blocks with odd and even A, selected and explicit N from 256 to 1,024, in each rate-matching class,
    back to back."""
    env = await start_env(dut, seed=1102)
    rng = np.random.default_rng(1102)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    await env.enable()
    for c, (a, e, n, length, mode) in enumerate(CLASS_CASES):
        blocks, k, e_r, got_length = block_layout(a, e, n)
        assert (blocks, got_length, rate_matching_class(k, e_r, got_length)) == (2, length, mode), (a, e, n)
        job = await post(env, 0xB200 + c, a, e, n, rng, label=f"UCI A={a} E={e} N={n} ({mode} at N={length})")
        assert job.expected.status == J.JOB_OK and job.expected.n == length, job.label
    await drain(env)
    check_all(env)
    env.finish()


# MALFORMED


@cocotb.test()
async def uci_blocks_malformed(dut):
    """E = 2 K_r - 1, explicit N below K_r and the other two-block checks end MALFORMED with the header alone and
    CYCLES 0, each followed by a good two-block job. Neither the reserved cause bit nor its counter moves."""
    env = await start_env(dut, seed=1103)
    rng = np.random.default_rng(1103)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    await env.write("IRQ_ENABLE", REGS["IRQ_ALL"] | RESERVED_IRQ)
    await env.enable()
    for c, (a, e, n) in enumerate(MALFORMED_CASES):
        job = await post(env, 0xB300 + c, a, e, n, rng)
        assert job.expected.status == J.JOB_MALFORMED, job.label
        good = await post(env, 0xB380 + c, *GOOD_AFTER[c % len(GOOD_AFTER)], rng=rng)
        assert good.expected.status == J.JOB_OK and good.expected.blocks == 2, good.label
    await drain(env)
    check_all(env)

    for name, want in (("ERR_COUNT_MALFORMED", len(MALFORMED_CASES)), (RESERVED_COUNTER, 0)):
        got = await env.read(name)
        if got != want:
            env.mismatches.append(f"register {name}: {got}, expected {want}")
    irq = await env.read("IRQ_STATUS")
    want = REGS["IRQ_DONE_LOW"] | REGS["IRQ_MALFORMED"]
    if irq != want:
        env.mismatches.append(f"IRQ_STATUS 0x{irq:x}, expected 0x{want:x}")
    if await env.read("IRQ_ENABLE") & RESERVED_IRQ:
        env.mismatches.append("IRQ_ENABLE bit 10 reads 1")
    env.finish()


# ABORT


async def measure(env, rng, tag, size=LARGEST):
    """Runs a job, the largest unless told, with STATUS polled from its start. Returns the job and its timing at the
    ports: the first payload read, the last one, the last STATUS read without UCI_ACTIVE, the first with it, the first
    beat offered and the last beat."""
    offers = len(env.offers)
    job = await post(env, tag, *size, rng=rng, label=f"UCI A={size[0]} E={size[1]} timed")
    start = await job_start(env, job)
    before = start
    while True:
        access = await env.axil.finish(env.axil.read_access(REGS["STATUS"]))
        edge = access.address_window + 1
        if access.rdata & REGS["STATUS_UCI_ACTIVE"]:
            break
        before = edge
        if env.cycle - start > 400_000:
            raise env.failure(f"{job.label}: STATUS.UCI_ACTIVE never set")
    await drain(env)
    timing = {"start": start, "read_end": payload_end(env, job, start), "before": before, "buffered": edge,
              "offer": env.offers[offers], "last": env.uci_packets[-1][-1][0]}
    return job, timing


async def abort_at(env, target):
    """Writes CTRL.ABORT so that it takes effect near cycle `target`. Returns the cycle in which it takes effect: the
    end of the cycle after the write's last handshake."""
    await ClockCycles(env.dut.clk, max(0, target - env.cycle - 3))
    access = await env.axil.finish(env.axil.write_access(REGS["CTRL"], REGS["CTRL_ENABLE"] | REGS["CTRL_ABORT"]))
    return access.accepted + 2


async def abort_complete(env, label, timeout=20_000):
    start = env.cycle
    while await env.read("CTRL") & REGS["CTRL_ENABLE"]:
        if env.cycle - start > timeout:
            raise env.failure(f"{label}: the abort did not complete in {timeout} cycles")
    irq = await env.read("IRQ_STATUS")
    if not irq & REGS["IRQ_ABORT_DONE"]:
        env.mismatches.append(f"{label}: IRQ_STATUS 0x{irq:x} without ABORT_DONE")
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])


@cocotb.test()
async def uci_blocks_abort(dut):
    """CTRL.ABORT swept over the largest two-block job, timed from its payload read with the encode time this test
    measures: in the payload read and across the encoding, where the job ends ABORTED with its header alone and no
    beat, and after the packet is buffered, held or streaming, where it keeps OK and its packet runs to tlast. The
    next two-block job after ENABLE is set again is checked each time."""
    env = await start_env(dut, seed=1104)
    rng = np.random.default_rng(1104)
    env.uci.set_pause_generator(None)
    env.uci.pause = False
    await env.enable()
    _, timing = await measure(env, rng, 0xB400)
    start = timing["start"]
    span = {name: cycle - start for name, cycle in timing.items()}
    cocotb.log.info(f"A={LARGEST[0]} E={LARGEST[1]}: cycles from the first payload read: {span}")
    encode = timing["before"] - timing["read_end"]
    assert encode > 100, f"encoding takes {encode} cycles from the last payload read to the packet buffered"

    # Block 1 ends the encoding. Its length is taken as the shorter of half the encoding and one block encoded alone
    # at the N and E_r of each block of the largest job.
    _, single = await measure(env, rng, 0xB401, SINGLE)
    block = single["before"] - single["read_end"]
    block_one = span["before"] - min(block, encode // 2)
    cocotb.log.info(f"encoding {encode} cycles, one block of A={SINGLE[0]} E={SINGLE[1]} {block} cycles, block 1 "
                    f"taken from {block_one} cycles after the start")

    # (offset from the start, tready held until the abort is complete)
    points = [(1, False), (span["read_end"] + encode // 4, False)]
    points += [(block_one + int(f * (span["before"] - block_one)), False) for f in (0.1, 0.4, 0.7, 0.95)]
    points += [(span["buffered"] + 8, True), (span["offer"] + 100, False)]
    outcomes = []
    for p, (offset, hold) in enumerate(points):
        label = f"abort {offset} cycles after the start"
        env.uci.pause = hold
        packets = len(env.uci_packets)
        offers = len(env.offers)
        job = await post(env, 0xB410 + p, *LARGEST, rng=rng, label=label)
        start = await job_start(env, job)
        effect = await abort_at(env, start + offset) - start
        await abort_complete(env, label)
        await env.wait_consumer(1, len(low_jobs(env)) % (1 << LOW_SIZE), timeout=50_000, poll=32)
        status = J.unpack_result(env.read_result(job.result_addr))["status"]
        if hold:
            await ClockCycles(dut.clk, 200)
            env.uci.pause = False
        await drain(env)
        outcomes.append((effect, status))
        if await env.read("STATUS"):
            env.mismatches.append(f"{label}: STATUS 0x{await env.read('STATUS'):x} once every job has retired")
        cocotb.log.info(f"{label}: takes effect at {effect}, job status {status}")

        if status == J.JOB_ABORTED:
            job.expected = J.Result(tag=job.expected.tag, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
            job.bits = None
            if len(env.uci_packets) != packets or len(env.offers) != offers:
                env.mismatches.append(f"{label}: ABORTED, but a beat was offered at {env.offers[offers:][:1]}")
            cycles = J.unpack_result(env.read_result(job.result_addr))["cycles"]
            written = env.result_cycle(job, start) - start
            if not 0 < cycles <= written:
                env.mismatches.append(f"{label}: ABORTED after its start with CYCLES {cycles}, result written "
                                      f"{written} cycles after the start")
        elif status != J.JOB_OK:
            env.mismatches.append(f"{label}: job status {status}, neither ABORTED nor OK")
        if effect <= span["read_end"] + encode - 4 and status != J.JOB_ABORTED:
            env.mismatches.append(f"{label}: took effect {effect} cycles after the start, before the packet was "
                                  f"buffered ({span['before']} to {span['buffered']}), yet the job ended {status}")
        if effect >= span["buffered"] + 4 and status != J.JOB_OK:
            env.mismatches.append(f"{label}: took effect {effect} cycles after the start with the packet buffered "
                                  f"at {span['buffered']}, yet the job ended {status}")

        await env.enable()
        await post(env, 0xB480 + p, *FOLLOW, rng=rng, label=f"two-block job after the {label}")
        await drain(env)
    check_all(env)

    in_block_one = [effect for effect, status in outcomes if status == J.JOB_ABORTED and effect > block_one]
    if len(in_block_one) < 2:
        env.mismatches.append(f"only {len(in_block_one)} aborts ended the job after {block_one} cycles, in block 1: "
                              f"{outcomes}")
    env.finish()


# RESET


@cocotb.test()
async def uci_blocks_reset(dut):
    """Reset in the encoding of the second block and at the block boundary of the packet, each followed by a
    register read in the first cycle after reset and a two-block job checked bit for bit."""
    env = await start_env(dut, seed=1105)
    rng = np.random.default_rng(1105)
    stop = {"beat": HOLD_FOREVER}
    driver = ReadyDriver(env, hold_at(lambda: stop["beat"]))
    await env.enable()
    _, timing = await measure(env, rng, 0xB500)
    check_all(env)
    encode = timing["before"] - timing["read_end"]
    boundary = LARGEST[1] // 2 // 32  # first beat of block 1

    for case, where in enumerate(("encoding", "packet")):
        env.jobs = []
        env.uci_packets = []
        driver.stalled.clear()
        await env.enable()
        job = await post(env, 0xB510 + case, *LARGEST, rng=rng, label=f"reset in the {where}")
        start = await job_start(env, job)
        if where == "encoding":
            target = timing["read_end"] - timing["start"] + int(0.75 * encode)
            await ClockCycles(dut.clk, max(0, start + target - env.cycle))
        else:
            stop["beat"] = boundary
            begin = env.cycle
            while driver.stalled.get((0, boundary), 0) < 20:
                if env.cycle - begin > 100_000:
                    raise env.failure(f"{job.label}: beat {boundary} never offered")
                await ClockCycles(dut.clk, 1)
        label = f"reset in the {where}, {env.cycle - start} cycles after the start"

        # reset, and STATUS read in the first cycle with rst_n high, driven by hand while the manager is paused
        env.axil.pause = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        reset_at = env.cycle
        ready, value, resp, responses = await raw_read_first_cycle(dut, REGS["STATUS"])
        env.axil.pause = False
        env.producer = {0: 0, 1: 0}
        env.ring_base, env.ring_size = {}, {}
        if (ready, value, resp, responses) != (1, 0, 0, 1):
            env.mismatches.append(f"{label}: first-cycle STATUS read gave arready {ready}, data {value}, response "
                                  f"{resp}, {responses} responses")
        if await env.read("ID") != REGS["ID_VALUE"]:
            env.mismatches.append(f"{label}: ID read after the first-cycle read")

        sent, env.open_packet = env.open_packet, []
        want = J.uci_beats(job.bits)
        if [(data, keep) for _, data, keep, _ in sent] != want[:len(sent)] or any(beat[3] for beat in sent):
            env.mismatches.append(f"{label}: the {len(sent)} beats before the reset differ from the model's")
        if where == "encoding":
            if sent or env.offers and env.offers[-1] > start:
                env.mismatches.append(f"{label}: a beat was offered before the reset")
            if env.peek(job.result_addr, J.HEADER_BYTES) != b"\xa5" * J.HEADER_BYTES:
                env.mismatches.append(f"{label}: result written for a job reset in its encoding")
        elif len(sent) != boundary:
            env.mismatches.append(f"{label}: {len(sent)} beats before the reset, expected {boundary}")
        stop["beat"] = HOLD_FOREVER
        await ClockCycles(dut.clk, 200)
        status = await env.read("STATUS")
        late = [c for c, *_ in env.uci_beats if c > reset_at] + [c for c in env.offers if c > reset_at]
        if status or await env.read("LOW_CONSUMER") or late:
            env.mismatches.append(f"{label}: STATUS 0x{status:x}, beats or offers at {late[:4]} after the reset")

        env.jobs = []
        await env.setup_rings(high_size=3, low_size=LOW_SIZE)
        await env.enable()
        await post(env, 0xB520 + case, *FOLLOW, rng=rng, label=f"two-block job after the {label}")
        await post(env, 0xB530 + case, *LARGEST, rng=rng, label=f"largest job after the {label}")
        await drain(env)
        check_all(env)
    env.finish()


# TREADY STALLS


@cocotb.test()
async def uci_blocks_stalls(dut):
    """Random tready stalls on two-block packets back to back, and holds of 1,500 cycles with the first beat, the
    beat of the block boundary and the last beat offered. No packet is fetched before the previous one has left."""
    env = await start_env(dut, seed=1106)
    rng = np.random.default_rng(1106)
    draw = random.Random(1106)
    cases = [(1706, 8192, 0), (361, 1091, 0), (1013, 1036, 0), (800, 5001, 0), (1012, 8192, 1024), (360, 1089, 0)]
    holds = {p: {0, e // 2 // 32, (e - 1) // 32} if p % 2 == 0 else set() for p, (_, e, _) in enumerate(cases)}

    def rule(driver, packet, beat):
        if beat in holds.get(packet, ()):
            return driver.stalled.get((packet, beat), 0) >= HOLD
        return draw.random() >= 0.6

    driver = ReadyDriver(env, rule)
    await env.enable()
    for c, (a, e, n) in enumerate(cases):
        job = await post(env, 0xB600 + c, a, e, n, rng)
        assert job.expected.blocks == 2, job.label
    await drain(env, timeout=600_000)
    check_all(env)
    short = {(p, b): driver.stalled.get((p, b), 0) for p, beats in holds.items() for b in beats
             if driver.stalled.get((p, b), 0) != HOLD}
    if short:
        env.mismatches.append(f"beats held for other than {HOLD} cycles: {short}")
    _, _, problems = check_service_order(env, low_jobs(env))
    env.mismatches += problems
    env.finish()


# PYTEST


TESTS = ["uci_blocks_sizes", "uci_blocks_classes", "uci_blocks_malformed", "uci_blocks_abort", "uci_blocks_reset",
         "uci_blocks_stalls"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_uci_blocks(name):
    run_top("test_top_uci_blocks", name)


def test_uci_blocks_model():
    """Every case of this file: the model's header fields against the rules of section Two code blocks, its bits
    against the py3gpp chain of each block, and its job checks."""
    rng = np.random.default_rng(1100)
    cases = SIZE_CASES + [case[:3] for case in CLASS_CASES] + GOOD_AFTER + [(800, 5001, 0), (360, 1089, 0)]
    for a, e, n in cases:
        payload = random_payload(rng, a)
        uci = J.UciJob(0, payload, e=e, n=n)
        expected, bits = J.uci_job(uci.pack(), uci.pack_payload())
        blocks, k, e_r, length = block_layout(a, e, n)
        assert expected.status == J.JOB_OK, (a, e, n)
        assert (expected.blocks, expected.k, expected.e, expected.n) == (blocks, k, e_r, length), (a, e, n)
        _, direct = encode_uci(payload, e, n or None)
        assert np.array_equal(bits, direct), (a, e, n)
        want = two_block_peer(payload, e, n) if blocks == 2 else peer_uci_bits(payload, e, n)[0]
        assert len(bits) == e and np.array_equal(bits, want), (a, e, n)
    for a, e, n in MALFORMED_CASES:
        assert J.job_check({"mode": J.MODE_CODE_UCI, "a": a, "e": e, "n": n}, 1) == J.JOB_MALFORMED, (a, e, n)

    # the example of section Two code blocks
    payload = random_payload(rng, 361)
    bits = two_block_peer(payload, 1091)
    assert block_layout(361, 1091) == (2, 192, 545, 512) and bits[-1] == 0
    padded = np.concatenate([[0], payload])
    assert np.array_equal(bits[545:545 + 545], peer_uci_bits(padded[181:], 545)[0])


def test_read_header_comments(tmp_path):
    """Comments in and around #define bodies are dropped, and a define that does not evaluate raises."""
    header = tmp_path / "regs.h"
    header.write_text("#ifndef KAL_GUARD_H\n#define KAL_GUARD_H\n/* #define KAL_HIDDEN 1u */\n"
                      "#define KAL_A 0x10u /* sixteen */\n#define KAL_B (KAL_A << 1) // twice\n"
                      "#define KAL_C /* a\n   b */ 3u\n#define KAL_D (KAL_A | \\\n  1u)\n#define KAL_F(x) ((x) + 1u)\n")
    assert read_header(header) == {"A": 16, "B": 32, "C": 3, "D": 17}
    for body in ("(uint32_t)5", "KAL_MISSING", "5u /* open", '"text"'):
        header.write_text(f"#define KAL_A 1u\n#define KAL_BAD {body}\n")
        with pytest.raises(ValueError, match="KAL_BAD"):
            read_header(header)
