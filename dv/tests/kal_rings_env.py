import numpy as np
import py3gpp
from py3gpp.helper import frozen_pos_table
from py3gpp.nrRateMatchPolar import subblock_interleaving

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from kal_model import job as J
from kal_model.job import PdcchJob, UciJob
from kal_top_env import REGS, TopEnv

UCI_DRAIN_CYCLES = 8_192  # 32 cycles a beat for the longest packet of 256 beats under consumer stalls

# PY3GPP PEER OF THE UCI CHAIN


def uci_crc_name(a):
    return "6" if a <= 19 else "11"


def uci_blocks(a, e):
    """Number of code blocks, from A and the E field before any check."""
    return 2 if a >= 1013 or (a >= 360 and e >= 1088) else 1


def uci_code_length(a, e, n_field, blocks=None):
    """N of section N selection, with K = A plus the CRC length and n_max = 10, or K_r and E_r for two blocks."""
    if n_field:
        return n_field
    if (blocks or uci_blocks(a, e)) == 2:
        a, e = (a + 1) // 2, e // 2
    k = a + int(uci_crc_name(a))
    log_e = (e - 1).bit_length()
    if 8 * e <= 9 * (1 << (log_e - 1)) and 16 * k < 9 * e:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = (8 * k - 1).bit_length()
    return 1 << max(5, min(n1, n2, 10))


def rate_matching_class(k, e, n):
    if e >= n:
        return "repetition"
    return "puncturing" if 16 * k <= 7 * e else "shortening"


def channel_interleave(bits):
    """Triangular channel interleaver of 38.212 clause 5.4.1.3, written from the clause."""
    length = len(bits)
    t = 0
    while t * (t + 1) // 2 < length:
        t += 1
    grid = {}
    k = 0
    for i in range(t):
        for j in range(t - i):
            if k < length:
                grid[i, j] = bits[k]
            k += 1
    out = [grid[i, j] for j in range(t) for i in range(t - j) if (i, j) in grid]
    return np.asarray(out, dtype=np.int64)


def row_weight(index):
    return 1 << bin(int(index)).count("1")


def peer_u(c, n, e, n_pc, n_pc_wm, pattern):
    """u vector of 38.212 clause 5.3.1.2 over the py3gpp reliability sequence, with pre-freezing and PC bits."""
    k = len(c)
    pre_frozen = set()
    if e < n:
        if 16 * k <= 7 * e:
            pre_frozen |= {int(pattern[j]) for j in range(n - e)}
            if 4 * e >= 3 * n:
                limit = -(-(3 * n - 2 * e) // 4)
            else:
                limit = -(-(9 * n - 4 * e) // 16)
            pre_frozen |= set(range(limit))
        else:
            pre_frozen |= {int(pattern[j]) for j in range(e, n)}
    usable = [int(i) for i in frozen_pos_table if i < n and int(i) not in pre_frozen]
    info = usable[len(usable) - (k + n_pc):]  # ascending reliability
    pc = set(info[:n_pc - n_pc_wm])
    if n_pc_wm:
        reliable = info[n_pc:]
        lightest = min(row_weight(i) for i in reliable)
        pc.add([i for i in reliable if row_weight(i) == lightest][-1])

    u = np.zeros(n, dtype=np.int64)
    info_set = set(info)
    shift = [0] * 5
    j = 0
    for index in range(n):
        shift = shift[1:] + shift[:1]
        if index not in info_set:
            continue
        if index in pc:
            u[index] = shift[0]
        else:
            u[index] = c[j]
            j += 1
            shift[0] ^= int(u[index])
    return u


def peer_uci_bits(payload, e, n_field=0, blocks=None):
    """Coded bits f_0 to f_(E-1) of a UCI job from py3gpp parts.

    nrCRCEncode attaches the CRC. Without PC bits and under repetition nrPolarEncode and nrRateMatchPolar do the
    rest. Otherwise u is built here and nrPolarEncode runs with K = N (every index carries u, so it returns u G_N),
    and the sub-block interleaver is py3gpp's. nrRateMatchPolar is only called with E >= N.

    py3gpp has no code-block segmentation, so two blocks are split and joined here as in clauses 5.2.1 and 6.3.1.5.
    """
    payload = np.asarray(payload, dtype=np.int64)
    a = len(payload)
    if (blocks or uci_blocks(a, e)) == 2:
        padded = np.concatenate([np.zeros(a % 2, dtype=np.int64), payload])
        half = len(padded) // 2
        n = uci_code_length(a, e, n_field, 2)
        coded = [peer_uci_bits(padded[r * half:(r + 1) * half], e // 2, n, 1)[0] for r in (0, 1)]
        filler = np.zeros(e % 2, dtype=np.int64)
        return np.concatenate(coded + [filler]), n, rate_matching_class(half + 11, e // 2, n)
    c = py3gpp.nrCRCEncode(payload, uci_crc_name(a))[:, 0].astype(np.int64)
    k = len(c)
    n = uci_code_length(a, e, n_field, blocks)
    n_pc = 3 if a <= 19 else 0
    n_pc_wm = 1 if n_pc and e - k + 3 > 192 else 0
    log2_n = n.bit_length() - 1
    mode = rate_matching_class(k, e, n)
    if not n_pc and mode == "repetition":
        x = py3gpp.nrPolarEncode(c, e, nmax=log2_n)
    else:
        pattern = np.asarray(subblock_interleaving(np.arange(n)), dtype=np.int64)
        x = py3gpp.nrPolarEncode(peer_u(c, n, e, n_pc, n_pc_wm, pattern), n, nmax=log2_n)
    x = np.asarray(x, dtype=np.int64)
    if mode == "repetition":
        assert e >= n
        y = py3gpp.nrRateMatchPolar(x, k, e)
    else:
        d = x[np.asarray(subblock_interleaving(np.arange(n)), dtype=np.int64)]
        y = d[n - e:] if mode == "puncturing" else d[:e]
    return channel_interleave(np.asarray(y, dtype=np.int64)), n, mode


# JOBS AND EVENTS


class PostedJob:
    """One posted descriptor with what the test knows about it and what the ports showed."""

    def __init__(self, env, ring, index, raw, label, result_addr, expected, read_addr=None, bits=None):
        self.ring = ring
        self.index = index
        self.raw = raw
        self.label = label
        self.desc_addr = env.ring_base[ring] + J.DESC_BYTES * index
        self.result_addr = result_addr
        self.read_addr = read_addr  # candidate list or UCI payload
        self.expected = expected
        self.bits = bits  # UCI coded bits when the status is OK
        self.posted = None  # cycle after PRODUCER was written
        self.ready = None  # cycle after its bank was READY, decode jobs only

    @property
    def mode(self):
        return self.raw[4] & 0xF

    def eligible(self):
        if self.posted is None:
            return None
        if self.mode == J.MODE_CODE_UCI or not self.needs_bank():
            return self.posted
        return None if self.ready is None else max(self.posted, self.ready)

    def needs_bank(self):
        d = J.parse_descriptor(self.raw)
        if J.job_check(d, self.ring) != J.JOB_OK:
            return False
        return not (d["mode"] == J.MODE_CODE_PDCCH and d["cand_count"] == 0)


class RingsEnv(TopEnv):
    """TopEnv with a cycle-level UCI stream monitor and per-job event lookup from the AXI logs."""

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, **kwargs)
        self.uci_beats = []  # (cycle, tdata, tkeep, tlast)
        self.uci_packets = []  # list of beat lists, closed by tlast
        self.open_packet = []
        self.jobs = []

    async def start(self, reset_cycles=5):
        await super().start(reset_cycles)
        cocotb.start_soon(self._uci_beat_monitor())

    async def _uci_beat_monitor(self):
        dut = self.dut
        held = None  # beat offered and not taken in the previous cycle
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value:
                held = None
                continue
            valid = int(dut.m_axis_uci_tvalid.value)
            ready = int(dut.m_axis_uci_tready.value)
            beat = None
            if valid:
                beat = (int(dut.m_axis_uci_tdata.value), int(dut.m_axis_uci_tkeep.value),
                        int(dut.m_axis_uci_tlast.value))
            if held is not None and beat != held:
                self.mismatches.append(f"m_axis_uci changed a stalled beat at cycle {self.cycle}: offered {held}, "
                                       f"now {beat}")
            held = beat if valid and not ready else None
            if valid and ready:
                self.uci_beats.append((self.cycle,) + beat)
                self.open_packet.append((self.cycle,) + beat)
                if beat[2]:
                    self.uci_packets.append(self.open_packet)
                    self.open_packet = []

    # POSTING

    async def post_job(self, ring, raw, label, result_addr, expected, read_addr=None, bits=None, publish=True):
        index = await self.post(ring, raw, publish=publish)
        job = PostedJob(self, ring, index, raw, label, result_addr, expected, read_addr, bits)
        if publish:
            job.posted = self.cycle
        self.jobs.append(job)
        return job

    async def post_uci(self, tag, payload, e, n=0, label=None, publish=True):
        uci = UciJob(tag, np.asarray(payload, dtype=np.int64), e=e, n=n)
        payload_raw = uci.pack_payload()
        payload_addr = self.place(payload_raw)
        result_addr = self.result_slot(0)
        uci.payload_addr = payload_addr | self.rng.randrange(8)
        uci.result_addr = result_addr | self.rng.randrange(1 << 24) << 40
        raw = uci.pack(bytes(self.rng.randrange(256) for _ in range(J.DESC_BYTES)))
        expected, bits = J.uci_job(raw, payload_raw)
        job = await self.post_job(1, raw, label or f"UCI 0x{tag:x} A={len(payload)} E={e} N={n}", result_addr,
                                  expected, payload_addr, bits, publish)
        job.payload = uci.payload
        return job

    async def post_decode(self, job, bank, config, label, publish=True):
        """Posts a PDCCH or PBCH job on the high ring. bank is None when its packet has not been sent."""
        cand_addr = None
        cand_raw = b""
        if isinstance(job, PdcchJob):
            result_addr = self.result_slot(max(1, len(job.cands)))
            cand_raw = job.pack_candidates()
            cand_addr = self.place(cand_raw) if cand_raw else self.alloc(8)
            job.cand_addr = cand_addr
        else:
            result_addr = self.result_slot(1)
        job.result_addr = result_addr
        raw = job.pack()
        d = J.parse_descriptor(raw)
        if J.job_check(d, 0) != J.JOB_OK or d["mode"] == J.MODE_CODE_PDCCH and d["cand_count"] == 0:
            expected = J.empty_job(raw, 0)
        else:
            expected = J.decode_job(raw, cand_raw, bank, config) if bank is not None else None
        posted = await self.post_job(0, raw, label, result_addr, expected, cand_addr if cand_raw else None,
                                     publish=publish)
        posted.cand_raw = cand_raw
        posted.config = config
        return posted

    async def publish_jobs(self, ring):
        await self.publish(ring)
        for job in self.jobs:
            if job.ring == ring and job.posted is None:
                job.posted = self.cycle

    def bank_ready(self, slot_jobs, bank):
        """Marks the decode jobs of a packet just completed as READY and fills in their expected results."""
        for job in slot_jobs:
            job.ready = self.cycle
            if job.expected is None:
                job.expected = J.decode_job(job.raw, job.cand_raw, bank, job.config)

    async def send_held(self, packet):
        """Starts a packet and holds its tlast beat until release_held(), so the bank stays FILLING."""
        dut = self.dut
        beats = packet.beats
        self.held_done = None

        async def watch():
            count = 0
            while count < beats:
                await RisingEdge(dut.clk)
                await ReadOnly()
                if dut.rst_n.value and dut.s_axis_llr_tvalid.value and dut.s_axis_llr_tready.value:
                    count += 1
                    # the source has already driven the next beat, so the pause holds the one after it
                    if count == beats - 2:
                        self.llr.pause = True
            self.held_done = self.cycle

        cocotb.start_soon(watch())
        await self.llr.send(self.llr_frame(packet))
        while not self.llr.pause:
            await ClockCycles(dut.clk, 8)
        await ClockCycles(dut.clk, 8)
        assert self.held_done is None, "the held packet ended"

    async def release_held(self):
        self.llr.pause = False
        await self.llr.wait()
        while self.held_done is None:
            await ClockCycles(self.dut.clk, 1)

    # EVENTS

    def first_read(self, address, length, after=0):
        cycles = [c for c, a, _ in self.read_log if address <= a < address + length and c >= after]
        return min(cycles) if cycles else None

    def result_writes(self, job, after=0):
        return [c for c, a, _ in self.write_log if job.result_addr <= a < job.result_addr + 64 and c >= after]

    def fetched(self, job, after=0):
        return self.first_read(job.desc_addr, J.DESC_BYTES, after)

    def result_cycle(self, job, after=0):
        writes = self.result_writes(job, after)
        return min(writes) if writes else None

    async def wait_status(self, mask, value=None, timeout=50_000, poll=16):
        value = mask if value is None else value
        start = self.cycle
        while (await self.read("STATUS")) & mask != value:
            if self.cycle - start > timeout:
                raise self.failure(f"STATUS & 0x{mask:x} never read 0x{value:x} in {timeout} cycles")
            await ClockCycles(self.dut.clk, poll)

    async def wait_uci_sent(self, timeout=UCI_DRAIN_CYCLES):
        """Waits for STATUS.UCI_ACTIVE to clear. A UCI job buffers its packet before it retires, so once STATUS.BUSY
        has cleared this means that every packet has left m_axis_uci."""
        await self.wait_status(REGS["STATUS_UCI_ACTIVE"], 0, timeout=timeout)

    async def wait_read(self, address, length, after=0, timeout=50_000):
        start = self.cycle
        while self.first_read(address, length, after) is None:
            if self.cycle - start > timeout:
                raise self.failure(f"no read of 0x{address:x} in {timeout} cycles")
            await ClockCycles(self.dut.clk, 4)

    # CHECKS

    def check_results(self, jobs=None):
        for job in jobs if jobs is not None else self.jobs:
            if job.expected is None:
                self.mismatches.append(f"{job.label}: no expected result (its bank was never sent)")
                continue
            self.check(job.expected, job.result_addr, job.label)

    def check_packet(self, job, packet, peer=True):
        """Compares one UCI packet with the model's bits, and the model's bits with the py3gpp peer."""
        label = job.label
        words = J.uci_beats(job.bits)
        if len(packet) != len(words):
            self.mismatches.append(f"{label}: packet of {len(packet)} beats, expected {len(words)}")
        for b, ((cycle, data, keep, last), (want, want_keep)) in enumerate(zip(packet, words)):
            if data != want or keep != want_keep:
                bits = [32 * b + j for j in range(32) if (data ^ want) >> j & 1]
                self.mismatches.append(f"{label}: beat {b} at cycle {cycle}: tdata 0x{data:08x} tkeep 0x{keep:x}, "
                                       f"expected 0x{want:08x} 0x{want_keep:x} (coded bits {bits[:8]} differ)")
                break
            if last != (b == len(words) - 1):
                self.mismatches.append(f"{label}: beat {b} tlast {last}")
                break
        if peer:
            d = J.parse_descriptor(job.raw)
            want, n, mode = peer_uci_bits(job.payload, d["e"], d["n"])
            if not np.array_equal(np.asarray(job.bits), want):
                first = int(np.flatnonzero(np.asarray(job.bits) != want)[0])
                self.mismatches.append(f"{label}: model differs from the py3gpp chain ({mode}, N={n}) from coded bit "
                                       f"{first}")
            a, e = d["a"], d["e"]
            blocks = uci_blocks(a, e)
            k = (a + 1) // 2 + 11 if blocks == 2 else a + int(uci_crc_name(a))
            header = (job.expected.blocks, job.expected.k, job.expected.e, job.expected.n)
            if header != (blocks, k, e // blocks, n):
                self.mismatches.append(f"{label}: model header BLOCKS, K, E, N {header}, expected "
                                       f"{(blocks, k, e // blocks, n)}")

    def check_uci_stream(self, uci_jobs, peer=True):
        """Every OK UCI job has one packet, in ring order, and nothing else left the port."""
        sending = [job for job in uci_jobs if job.expected.status == J.JOB_OK]
        if len(self.uci_packets) != len(sending):
            self.mismatches.append(f"{len(self.uci_packets)} UCI packets for {len(sending)} OK UCI jobs")
        for job, packet in zip(sending, self.uci_packets):
            self.check_packet(job, packet, peer)
        if self.open_packet:
            self.mismatches.append(f"UCI packet of {len(self.open_packet)} beats without tlast")



# SERVICE ORDER

SLACK = 8  # cycles from a PRODUCER write or tlast returning to the test until every decision sees it


def check_service_order(env, jobs):
    """Order of service against the specification's rules. Returns the observed order, the priority-rule problems
    and the other order problems.

    A high-ring job is eligible once it is posted, its bank is READY (if it needs one) and every earlier job of its
    ring is eligible. A UCI job whose descriptor is read more than SLACK cycles after a high-ring job became
    eligible must come after it: that job's result write starts before the UCI job's payload read. A UCI job's
    descriptor is read only after the previous UCI packet has left the port. Jobs of one ring retire in ring order.
    """
    problems = []
    priority = []
    high = [job for job in jobs if job.ring == 0]
    low = [job for job in jobs if job.ring == 1]
    for job in jobs:
        job.fetch = env.fetched(job, job.posted or 0)
        job.result = env.result_cycle(job, job.fetch or 0)
        job.start = env.first_read(job.read_addr, 8, job.fetch or 0) if job.read_addr is not None else None
        if job.fetch is None or job.result is None:
            problems.append(f"{job.label}: descriptor read at {job.fetch}, result at {job.result}")

    # eligibility along ring order
    previous = 0
    for job in high:
        own = job.eligible()
        job.eligible_cycle = None if own is None or previous is None else max(own, previous)
        previous = job.eligible_cycle

    for ring_jobs in (high, low):
        for first, second in zip(ring_jobs, ring_jobs[1:]):
            if None not in (first.result, second.result) and not first.result < second.result:
                problems.append(f"ring order: {second.label} result at {second.result} before {first.label} at "
                                f"{first.result}")

    for uci in low:
        if uci.fetch is None:
            continue
        served_at = uci.start if uci.start is not None else uci.result
        for job in high:
            if job.eligible_cycle is None or job.eligible_cycle + SLACK >= uci.fetch:
                continue
            if job.result is None or served_at is None or not job.result < served_at:
                priority.append(f"priority: {uci.label} fetched at {uci.fetch} and served at {served_at}, but "
                                f"{job.label} was eligible from {job.eligible_cycle} and wrote its result at "
                                f"{job.result}")

    sending = [job for job in low if job.expected is not None and job.expected.status == J.JOB_OK]
    ends = {id(job): packet[-1][0] for job, packet in zip(sending, env.uci_packets)}
    last_end = None
    for uci in low:
        if uci.fetch is not None and last_end is not None and not uci.fetch > last_end:
            problems.append(f"UCI packet rule: {uci.label} fetched at {uci.fetch}, previous packet left at "
                            f"{last_end}")
        if id(uci) in ends:
            last_end = ends[id(uci)]

    order = sorted((job for job in jobs if job.result is not None), key=lambda job: job.result)
    return order, priority, problems
