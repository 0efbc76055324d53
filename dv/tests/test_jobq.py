import itertools
import logging
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

import kal_sim

CLOCK_NS = 10
RAM_SIZE = 1 << 20
HIGH, LOW = 0, 1

# CODES OF THE SPECIFICATION
MODE_PDCCH, MODE_PBCH, MODE_UCI = 1, 2, 3
JOB_OK, JOB_MALFORMED, JOB_STALE_SLOT, JOB_AXI_ERROR, JOB_ABORTED = range(5)
ATT_HIT, ATT_DUPLICATE, ATT_NO_HIT, ATT_EARLY_STOP, ATT_GATED = range(5)
ATT_SKIPPED, ATT_ABORTED = 8, 9
ATT_STATUSES = 11
BANK_EMPTY, BANK_FILLING, BANK_READY, BANK_EXPIRED = range(4)

RING_BASE = {HIGH: 0x10000, LOW: 0x18000}
CONFIG_FIELDS = ("metric_thr", "erase_thr", "norm_target", "shadow_margin")  # sampled at job start
AXI_CACHE, AXI_PROT = 0b0011, 0b010


# DESCRIPTORS


def pdcch_desc(tag, result, cand_addr, cand_count, slot, list_code=3, rnti_count=2, rntis=None, scrambles=None,
               mode=MODE_PDCCH):
    rntis = rntis or [0x1000 + r for r in range(8)]
    scrambles = scrambles or [(0x100 + s, 0x200 + s) for s in range(4)]
    head = struct.pack("<IBBBBQQH6x", tag, mode, list_code, rnti_count, cand_count, result, cand_addr, slot)
    body = struct.pack("<8H", *rntis) + b"".join(struct.pack("<HH", n_id, n_rnti) for n_id, n_rnti in scrambles)
    return head + body


def pbch_desc(tag, result, slot, first_cce=16, l_max=8, cell=501, ssb=5, list_code=3, mode=MODE_PBCH):
    return struct.pack("<IBBBBQHHB43x", tag, mode, list_code, first_cce, l_max, result, slot, cell, ssb)


def uci_desc(tag, result, payload_addr, a, e, n=0, mode=MODE_UCI):
    return struct.pack("<IBBxxQQHHH34x", tag, mode, 0, result, payload_addr, a, e, n)


def uci_k(a):
    return a + (6 if a <= 19 else 11)


def uci_block(a, e):
    """C, and K and E of one code block, of a UCI descriptor whose A passes."""
    if a >= 1013 or (a >= 360 and e >= 1088):
        return 2, (a + (a & 1)) // 2 + 11, e // 2
    return 1, uci_k(a), e


def uci_checks(a, e, n):
    """Job status of a UCI descriptor by the malformed rules."""
    if not 12 <= a <= 1706:
        return JOB_MALFORMED
    blocks, k, _ = uci_block(a, e)
    if blocks == 2:
        e_min, n_min = 2 * k, k
    else:
        e_min = n_min = k + (3 if a <= 19 else 0)
    if e < e_min or e > 8192:
        return JOB_MALFORMED
    if n != 0 and (n not in (32, 64, 128, 256, 512, 1024) or n < n_min):
        return JOB_MALFORMED
    return JOB_OK


def ceil_log2(value):
    return (value - 1).bit_length()


def uci_log2_n(a, e, n):
    """log2 N of each code block."""
    if n:
        return n.bit_length() - 1
    _, k, e = uci_block(a, e)
    log_e = ceil_log2(e)
    n1 = log_e - 1 if 8 * e <= 9 * (1 << (log_e - 1)) and 16 * k < 9 * e else log_e
    return max(5, min(n1, ceil_log2(8 * k), 10))


def uci_fields(a, e, n=0):
    """E, N, BLOCKS and K of the result header of a UCI job with status OK."""
    blocks, k, e_block = uci_block(a, e)
    return {"e": e_block, "n": 1 << uci_log2_n(a, e, n), "blocks": blocks, "k": k}


def header_bytes(tag, status, mode, attempts, hits, counts, cycles, e=0, n=0, blocks=0, k=0):
    return struct.pack("<IBBBB11BxIHHBxH", tag, status, mode, attempts, hits, *counts, cycles, e, n, blocks, k)


def skipped_counts(attempts):
    counts = [0] * ATT_STATUSES
    counts[ATT_SKIPPED] = attempts
    return counts


# STAND-INS FOR KAL_SRCH, KAL_ENC, THE LOCK PORT AND KAL_REGS


class Search:
    """kal_srch stand-in: reads the candidate list, runs for a while and serves records and hits."""

    def __init__(self, env):
        self.env = env
        self.busy = False
        self.done_pulse = False
        self.records = []
        self.hits = []
        self.status = JOB_OK
        self.cand_read = []
        self.jobs = []
        self.rec_out = 0
        self.hit_out = 0
        self.cand_idx = 0
        self.hold = False
        self.counts = [0] * ATT_STATUSES

    def start(self, job):
        self.busy = True
        self.job = job
        self.job["start_cycle"] = self.env.cycle
        self.remaining = 30 + 4 * job["cand_count"] + self.env.rng.randrange(20)
        self.cand_idx = 0
        self.cand_read = []
        self.deadline = False
        self.aborted = False
        self.jobs.append(job)

    def finish(self, statuses, status):
        rng = self.env.rng
        self.records = []
        self.hits = []
        for status_code in statuses:
            record = bytearray(rng.randbytes(16))
            record[0] = status_code | (record[0] & 0x30)
            self.records.append(bytes(record))
            if status_code == ATT_HIT:
                self.hits.append(rng.randbytes(32))
        self.status = status
        self.counts = [statuses.count(s) for s in range(ATT_STATUSES)]
        self.busy = False
        self.done_pulse = True
        self.job["end_cycle"] = self.env.cycle
        self.job["records"] = self.records
        self.job["hits"] = self.hits
        self.job["status"] = status

    def drive(self, dut):
        dut.i_srch_idle.value = int(not self.busy)
        dut.i_srch_done.value = int(self.done_pulse)
        dut.i_srch_cand_idx.value = self.cand_idx
        dut.i_srch_status.value = self.status
        dut.i_srch_att_count.value = len(self.records)
        dut.i_srch_hit_count.value = len(self.hits)
        dut.i_srch_status_count.value = sum(c << (7 * s) for s, c in enumerate(self.counts))
        dut.i_srch_rec.value = int.from_bytes(self.records[self.rec_out], "little") if self.rec_out < len(
            self.records) else 0
        dut.i_srch_hit.value = int.from_bytes(self.hits[self.hit_out], "little") if self.hit_out < len(
            self.hits) else 0

    def sample(self, dut):
        self.done_pulse = False
        self.rec_out = int(dut.o_srch_rec_idx.value)
        self.hit_out = int(dut.o_srch_hit_idx.value)
        if int(dut.o_srch_start.value):
            assert not self.busy
            self.start(self.env.unpack_job(int(dut.o_srch_job.value)))
            self.job["bank"] = int(dut.o_srch_bank.value)
            self.job["bank_cces"] = int(dut.o_srch_bank_cces.value)
            if self.env.config_after_start:
                self.env.set_config(*self.env.config_after_start.pop(0))
            return
        if not self.busy:
            return
        held = self.env.unpack_job(int(dut.o_srch_job.value))
        for name in CONFIG_FIELDS:
            assert held[name] == self.job[name], f"{name} changed during the job"
        count = self.job["cand_count"] if self.job["mode"] == MODE_PDCCH else 0
        if self.cand_idx > 0 and len(self.cand_read) < self.cand_idx:
            self.cand_read.append(int(dut.o_srch_cand_entry.value))
        if self.cand_idx < count:
            self.cand_idx += 1
        elif count and len(self.cand_read) == count:
            self.job["cand_read"] = self.cand_read
        if int(dut.o_srch_deadline.value):
            self.deadline = True
        if int(dut.o_srch_abort.value):
            self.aborted = True
        attempts = self.job["cand_count"]
        rng = self.env.rng
        if self.aborted or self.deadline:
            done = rng.randrange(attempts + 1)
            statuses = [rng.choice([ATT_HIT, ATT_NO_HIT, ATT_GATED]) for _ in range(done)]
            if done < attempts:
                statuses.append(ATT_ABORTED)
            statuses += [ATT_SKIPPED] * (attempts - len(statuses))
            self.job["deadline_seen"] = self.deadline
            self.finish(statuses, JOB_ABORTED if self.aborted else JOB_OK)
            return
        if self.hold:
            return
        self.remaining -= 1
        if self.remaining == 0:
            statuses = [rng.choice([ATT_HIT, ATT_HIT, ATT_DUPLICATE, ATT_NO_HIT, ATT_EARLY_STOP, ATT_GATED, 5, 6, 7])
                        for _ in range(attempts)]
            self.job["deadline_seen"] = False
            self.finish(statuses, JOB_OK)


class Encoder:
    """kal_enc stand-in: reads the payload buffer, reports the packet buffered, then drains it."""

    def __init__(self, env):
        self.env = env
        self.busy = False
        self.done_pulse = False
        self.drain = 0
        self.idx = 0
        self.words = []
        self.stalled = False
        self.started = []
        self.done_cycle = None

    @property
    def idle(self):
        return not self.busy and self.drain == 0 and not self.stalled

    def drive(self, dut):
        dut.i_uci_idle.value = int(self.idle)
        dut.i_uci_done.value = int(self.done_pulse)
        dut.i_uci_pay_idx.value = self.idx

    def sample(self, dut):
        self.done_pulse = False
        if self.drain:
            self.drain -= 1
        if int(dut.o_uci_start.value):
            assert self.idle, "UCI start while the previous packet is active"
            self.busy = True
            self.job = {"a": int(dut.o_uci_a.value), "e": int(dut.o_uci_e.value),
                        "two_blocks": int(dut.o_uci_two_blocks.value), "log2_n": int(dut.o_uci_log2_n.value),
                        "words": [], "start_cycle": self.env.cycle}
            self.started.append(self.job)
            self.idx = 0
            self.remaining = 40 + self.env.rng.randrange(20)
            return
        if not self.busy:
            return
        if int(dut.o_uci_abort.value):
            self.busy = False
            self.job["aborted"] = True
            return
        for name in ("a", "e", "two_blocks", "log2_n"):
            assert int(getattr(dut, f"o_uci_{name}").value) == self.job[name], f"o_uci_{name} changed during the job"
        nwords = (self.job["a"] + 63) // 64
        if self.idx > 0 and len(self.job["words"]) < self.idx:
            self.job["words"].append(int(dut.o_uci_pay_word.value))
        if self.idx < nwords:
            self.idx += 1
        self.remaining -= 1
        if self.remaining <= 0 and len(self.job["words"]) == nwords:
            self.busy = False
            self.done_pulse = True
            self.done_cycle = self.env.cycle
            self.job["end_cycle"] = self.env.cycle
            self.drain = 10


class Banks:
    """Lock port of kal_llr_in: banks set by the test, a lock granted the cycle after a matching request and dropped
    the cycle after a grant that came with its bank's expiry, and a stale answer for every bank with a later slot,
    match or not, that leaves out a bank whose expiry comes with it."""

    def __init__(self):
        self.state = [BANK_EMPTY, BANK_EMPTY]
        self.slot = [0, 0]
        self.cces = [0, 0]
        self.completed = [0, 0]
        self.order = 0
        self.lock_valid = 0
        self.lock_new = False
        self.lock_bank = 0
        self.later = [0, 0]
        self.expire = [0, 0]
        self.expire_next = [0, 0]
        self.expire_at_grant = set()  # banks whose next grant comes with their expiry pulse

    def ready(self, bank, slot, cces=128):
        self.order += 1
        self.state[bank], self.slot[bank], self.cces[bank], self.completed[bank] = BANK_READY, slot, cces, self.order

    def filling(self, bank, slot):
        self.state[bank], self.slot[bank] = BANK_FILLING, slot

    def expire_bank(self, bank):
        self.expire_next[bank] = 1

    @property
    def stale(self):
        return int(any(self.later[b] and not self.expire[b] for b in range(2)))

    def drive(self, dut):
        dut.i_lock_valid.value = self.lock_valid
        dut.i_lock_bank.value = self.lock_bank
        dut.i_lock_cces.value = self.cces[self.lock_bank]
        dut.i_lock_stale.value = self.stale
        dut.i_bank_expire.value = self.expire[0] | self.expire[1] << 1

    def sample(self, dut):
        for bank in range(2):
            if self.expire[bank] and self.state[bank] == BANK_READY:
                self.state[bank] = BANK_EXPIRED
        req = int(dut.o_lock_req.value)
        slot = int(dut.o_lock_slot.value)
        expire_next = self.expire_next
        lock_new = False
        if not req or (self.lock_new and self.expire[self.lock_bank]):
            self.lock_valid = 0
            self.later = [0, 0]
        elif not self.lock_valid:
            matches = [b for b in range(2) if self.state[b] == BANK_READY and self.slot[b] == slot
                       and not self.expire[b]]
            self.later = [int(self.state[b] in (BANK_FILLING, BANK_READY) and
                              1 <= (self.slot[b] - slot) % 65536 <= 32767) for b in range(2)]
            if matches:
                self.lock_valid = 1
                lock_new = True
                self.lock_bank = max(matches, key=lambda b: self.completed[b])
                if self.lock_bank in self.expire_at_grant:
                    self.expire_at_grant.discard(self.lock_bank)
                    expire_next[self.lock_bank] = 1
        else:
            self.later = [0, 0]
        self.lock_new = lock_new
        self.expire = expire_next
        self.expire_next = [0, 0]


class Env:
    """Per-cycle driver of every side port: inputs are driven at the falling edge, outputs sampled after it."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.search = Search(self)
        self.encoder = Encoder(self)
        self.banks = Banks()
        self.enable = 0
        self.abort = 0
        self.size = {HIGH: 4, LOW: 4}
        self.producer = {HIGH: 0, LOW: 0}
        self.consumer = {HIGH: 0, LOW: 0}
        self.wait_ticks = 2
        self.wait_timer = 0
        self.wait_expire = 0
        self.tick = 0
        self.cycle = 0
        self.events = []
        self.retired = []
        self.fetch_errors = []
        self.steps = {HIGH: 0, LOW: 0}
        self.abort_done = 0
        self.lock_requests = []  # o_lock_req per cycle, index cycle - 1
        self.reads = []
        self.writes = []
        self.errors = []
        self.axi_pending = {}
        self.set_config(512, 1, 8, 64)
        self.config_after_start = []  # register values written right after each job start
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=RAM_SIZE)
        for interface in (self.ram.read_if, self.ram.write_if):
            interface.log.setLevel(logging.WARNING)
        self.read_errors = set()
        self.write_errors = set()
        self.ram.read_if._read = self._ram_read
        self.ram.write_if._write = self._ram_write

    async def _ram_read(self, address, length):
        if address in self.read_errors:
            raise IOError("injected read error")
        return self.ram.read(address % RAM_SIZE, length)

    async def _ram_write(self, address, data):
        if address in self.write_errors:
            raise IOError("injected write error")
        self.ram.write(address % RAM_SIZE, data)

    def set_pauses(self, probability):
        channels = [self.ram.read_if.ar_channel, self.ram.read_if.r_channel, self.ram.write_if.aw_channel,
                    self.ram.write_if.w_channel, self.ram.write_if.b_channel]
        for index, channel in enumerate(channels):
            if probability:
                rng = random.Random(100 + index)
                channel.set_pause_generator(iter(lambda rng=rng: rng.random() < probability, None))
            else:
                channel.set_pause_generator(None)
                channel.pause = False

    def set_config(self, metric_thr, erase_thr, norm_target, shadow_margin):
        self.metric_thr, self.erase_thr, self.norm_target, self.shadow_margin = (metric_thr, erase_thr, norm_target,
                                                                                 shadow_margin)

    def unpack_job(self, value):
        fields = [("shadow_margin", 12), ("norm_target", 5), ("erase_thr", 14), ("metric_thr", 16), ("ssb", 3),
                  ("cell", 10), ("l_max", 7), ("first_cce", 7), ("cand_count", 7)]
        job = {}
        for name, width in fields:
            job[name] = value & ((1 << width) - 1)
            value >>= width
        job["scramble"] = []
        for _ in range(4):
            job["scramble"].append((value >> 16 & 0xFFFF, value & 0xFFFF))
            value >>= 32
        job["rnti"] = [(value >> (16 * r)) & 0xFFFF for r in range(8)]
        value >>= 128
        job["rnti_count"] = value & 0xF
        job["list"] = value >> 4 & 3
        job["mode"] = value >> 6 & 0xF
        return job

    def drive(self):
        dut = self.dut
        dut.i_enable.value = self.enable
        dut.i_abort.value = self.abort
        dut.i_metric_thr.value = self.metric_thr
        dut.i_erase_thr.value = self.erase_thr
        dut.i_norm_target.value = self.norm_target
        dut.i_shadow_margin.value = self.shadow_margin
        dut.i_ring_base.value = RING_BASE[HIGH] | RING_BASE[LOW] << 40
        dut.i_ring_size.value = self.size[HIGH] | self.size[LOW] << 4
        dut.i_ring_producer.value = self.producer[HIGH] | self.producer[LOW] << 12
        dut.i_ring_consumer.value = self.consumer[HIGH] | self.consumer[LOW] << 12
        dut.i_wait_expire.value = self.wait_expire
        self.search.drive(dut)
        self.encoder.drive(dut)
        self.banks.drive(dut)

    def sample(self):
        dut = self.dut
        self.abort = 0
        self.cycle += 1
        self.lock_requests.append(int(dut.o_lock_req.value))
        if not int(dut.rst_n.value):
            for name in ("m_axi_arvalid", "m_axi_rready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready"):
                if int(getattr(dut, name).value):
                    self.errors.append(f"{name} high in reset")
            self.axi_pending = {}
            return
        self.check_axi()
        step = int(dut.o_consumer_step.value)
        for ring in (HIGH, LOW):
            if step >> ring & 1:
                self.consumer[ring] = (self.consumer[ring] + 1) % (1 << self.size[ring])
                self.steps[ring] += 1
        retire = int(dut.o_job_retire.value)
        fetch_error = int(dut.o_fetch_error.value)
        if retire and int(dut.o_job_status.value) > JOB_ABORTED:
            self.errors.append(f"reserved job status {int(dut.o_job_status.value)} at cycle {self.cycle}")
        if retire:
            self.retired.append({"ring": int(dut.o_job_ring.value), "status": int(dut.o_job_status.value),
                                 "deadline": int(dut.o_job_deadline.value), "cycles": int(dut.o_job_cycles.value),
                                 "result_error": int(dut.o_job_result_error.value),
                                 "result_error_addr": int(dut.o_job_result_error_addr.value), "cycle": self.cycle})
        if fetch_error:
            self.fetch_errors.append({"ring": int(dut.o_fetch_error_ring.value),
                                      "index": int(dut.o_fetch_error_index.value),
                                      "addr": int(dut.o_fetch_error_addr.value), "cycle": self.cycle})
        if step and retire + fetch_error != 1:
            self.errors.append(f"consumer step without exactly one report at cycle {self.cycle}")
        if (retire or fetch_error) and not step:
            self.errors.append(f"report without a consumer step at cycle {self.cycle}")
        if int(dut.o_abort_done.value):
            self.abort_done += 1
            self.enable = 0
        self.wait_expire = 0
        if int(dut.o_wait_start.value):
            self.wait_timer = self.wait_ticks
        elif int(dut.o_wait_stop.value):
            self.wait_timer = 0
        elif self.tick and self.wait_timer:
            self.wait_timer -= 1
            self.wait_expire = int(self.wait_timer == 0)
        self.tick = 0
        self.search.sample(dut)
        self.encoder.sample(dut)
        self.banks.sample(dut)

    def check_axi(self):
        dut = self.dut
        for prefix, log in (("ar", self.reads), ("aw", self.writes)):
            valid = int(getattr(dut, f"m_axi_{prefix}valid").value)
            ready = int(getattr(dut, f"m_axi_{prefix}ready").value)
            payload = tuple(int(getattr(dut, f"m_axi_{prefix}{f}").value)
                            for f in ("addr", "len", "size", "burst", "cache", "prot", "lock", "qos", "id"))
            if prefix in self.axi_pending and (not valid or payload != self.axi_pending[prefix]):
                self.errors.append(f"{prefix} dropped or changed before ready at cycle {self.cycle}")
            self.axi_pending.pop(prefix, None)
            if not valid:
                continue
            addr, length, size, burst, cache, prot, lock, qos, ident = payload
            if length > 15 or (addr & 0xFFF) + 8 * (length + 1) > 0x1000 or addr & 7:
                self.errors.append(f"{prefix} burst {addr:#x} len {length} breaks the burst rules")
            if (size, burst, cache, prot, lock, qos, ident) != (3, 1, AXI_CACHE, AXI_PROT, 0, 0, 0):
                self.errors.append(f"{prefix} attributes {payload[2:]} differ from the specification")
            if ready:
                log.append((addr, length + 1, self.cycle))
            else:
                self.axi_pending[prefix] = payload
        wvalid = int(dut.m_axi_wvalid.value)
        if "w" in self.axi_pending:
            if not wvalid or (int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value)) != self.axi_pending["w"]:
                self.errors.append(f"w dropped or changed before ready at cycle {self.cycle}")
            del self.axi_pending["w"]
        if wvalid:
            if int(dut.m_axi_wstrb.value) != 0xFF:
                self.errors.append("wstrb is not all ones")
            if not int(dut.m_axi_wready.value):
                self.axi_pending["w"] = (int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value))

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=20000, label="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        state = {name: int(getattr(self.dut, name).value) for name in ("o_busy", "o_running", "o_waiting",
                                                                       "m_axi_arvalid", "m_axi_awvalid",
                                                                       "m_axi_wvalid", "m_axi_rready", "m_axi_bready")}
        raise AssertionError(f"timeout waiting for {label}: {state}, consumer {self.consumer}, "
                             f"producer {self.producer}")

    # Software side of the rings
    def post(self, ring, desc):
        index = self.producer[ring]
        self.ram.write(RING_BASE[ring] + 64 * index, desc)
        self.producer[ring] = (index + 1) % (1 << self.size[ring])
        return index

    async def drain(self, limit=40000):
        await self.until(lambda: all(self.consumer[r] == self.producer[r] for r in (HIGH, LOW)) and
                         not int(self.dut.o_busy.value), limit, "rings to drain")

    def finish_checks(self):
        assert not self.errors, "\n".join(self.errors[:20])


async def start(dut, seed=1, size=4):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    env = Env(dut, seed)
    env.size = {HIGH: size, LOW: size}
    env.drive()
    cocotb.start_soon(env.run())
    await env.cycles(4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return env


def write_cands(env, addr, count, rng):
    entries = [rng.randbytes(8) for _ in range(count)]
    env.ram.write(addr, b"".join(entries))
    return [int.from_bytes(e, "little") for e in entries]


def engine_cycles(job):
    """CYCLES of a job from the stand-in's timeline: its start cycle to the cycle in which it drives its done pulse."""
    return job["end_cycle"] + 1 - job["start_cycle"]


def check_decode_result(env, job, tag, mode, result, retired):
    """The result record of a decode job run by the stand-in: header from the specification, records and hits."""
    records, hits = job["records"], job["hits"]
    counts = [sum(1 for r in records if r[0] & 0xF == s) for s in range(ATT_STATUSES)]
    assert retired["status"] == job["status"]
    assert retired["cycles"] == engine_cycles(job), f"tag {tag:#x}: CYCLES {retired['cycles']}, the stand-in ran " \
        f"{engine_cycles(job)} cycles"
    expected = header_bytes(tag, job["status"], mode, len(records), len(hits), counts, retired["cycles"])
    expected += b"".join(records) + b"".join(hits)
    got = env.ram.read(result, len(expected))
    assert got == expected, f"result of tag {tag:#x} differs from the expected record"
    assert retired["cycles"] > 0


def check_header_only(env, tag, status, mode, result, attempts=0, e=0, n=0, blocks=0, k=0, cycles=0):
    expected = header_bytes(tag, status, mode, attempts, 0, skipped_counts(attempts), cycles, e, n, blocks, k)
    expected += b"".join(bytes([ATT_SKIPPED]) + bytes(15) for _ in range(attempts))
    got = env.ram.read(result, len(expected))
    assert got == expected, f"result of tag {tag:#x}: {got.hex()} expected {expected.hex()}"


# TESTS


@cocotb.test()
async def jobq_every_mode(dut):
    """PDCCH, PBCH, an empty PDCCH list and UCI jobs run with the fields of their descriptors."""
    env = await start(dut, seed=2)
    rng = random.Random(2)
    env.banks.ready(0, slot=7, cces=100)
    env.banks.ready(1, slot=9, cces=128)
    cands = write_cands(env, 0x20000, 5, rng)
    env.post(HIGH, pdcch_desc(0xA1, 0x40000, 0x20000, 5, slot=7, list_code=2, rnti_count=3))
    env.post(HIGH, pbch_desc(0xA2, 0x41000, slot=9, first_cce=40, l_max=64, cell=1007, ssb=6))
    env.post(HIGH, pdcch_desc(0xA3, 0x42000, 0x20000, 0, slot=7))
    payload = rng.randbytes(27 * 8)
    env.ram.write(0x30000, payload)
    env.post(LOW, uci_desc(0xB1, 0x43000, 0x30000, a=300, e=1000))
    env.post(LOW, uci_desc(0xB2, 0x44000, 0x30000, a=12, e=21, n=32))
    env.config_after_start = [(700, 2, 9, 5)]
    env.enable = 1
    await env.drain()

    assert len(env.search.jobs) == 2, f"{len(env.search.jobs)} search jobs started, expected the PDCCH and PBCH jobs"
    pdcch, pbch = env.search.jobs
    assert pdcch["mode"] == MODE_PDCCH and pdcch["list"] == 2 and pdcch["rnti_count"] == 3
    assert pdcch["cand_count"] == 5 and pdcch["rnti"] == [0x1000 + r for r in range(8)]
    assert pdcch["scramble"] == [(0x100 + s, 0x200 + s) for s in range(4)]
    assert tuple(pdcch[name] for name in CONFIG_FIELDS) == (512, 1, 8, 64)
    assert tuple(pbch[name] for name in CONFIG_FIELDS) == (700, 2, 9, 5), "the next job samples the new registers"
    assert pdcch["bank"] == 0 and pdcch["bank_cces"] == 100
    assert pdcch["cand_read"] == cands, "candidate entries read back differ from memory"
    assert pbch["mode"] == MODE_PBCH and pbch["cand_count"] == 1 and pbch["first_cce"] == 40
    assert (pbch["l_max"], pbch["cell"], pbch["ssb"], pbch["bank"]) == (64, 1007, 6, 1)

    high = [entry for entry in env.retired if entry["ring"] == HIGH]
    low = [entry for entry in env.retired if entry["ring"] == LOW]
    assert (len(high), len(low)) == (3, 2), f"{len(high)} high-ring and {len(low)} low-ring results, expected 3 and 2"
    check_decode_result(env, pdcch, 0xA1, MODE_PDCCH, 0x40000, high[0])
    check_decode_result(env, pbch, 0xA2, MODE_PBCH, 0x41000, high[1])
    check_header_only(env, 0xA3, JOB_OK, MODE_PDCCH, 0x42000)

    started = len(env.encoder.started)
    assert started == 2, f"{started} UCI encodes started, expected 2 (low-ring statuses {[r['status'] for r in low]})"
    first, second = env.encoder.started
    assert (first["a"], first["e"], first["log2_n"]) == (300, 1000, uci_log2_n(300, 1000, 0))
    assert (second["a"], second["e"], second["log2_n"]) == (12, 21, 5)
    assert first["words"] == [int.from_bytes(payload[8 * w:8 * w + 8], "little") for w in range(5)]
    # A UCI job starts on the engine with its payload read, so its CYCLES lies between the cycles from that read and
    # from its descriptor read to the encoder's done pulse.
    for index, (retired, job) in enumerate(zip(low, env.encoder.started)):
        descriptor = [r[2] for r in env.reads if r[0] == RING_BASE[LOW] + 64 * index][0]
        payload_read = [r[2] for r in env.reads if r[0] == 0x30000 and r[2] > descriptor][0]
        shortest, longest = job["end_cycle"] + 1 - payload_read, job["end_cycle"] + 1 - descriptor
        assert shortest <= retired["cycles"] <= longest, f"UCI job {index}: CYCLES {retired['cycles']}, the " \
            f"payload read and the descriptor read were {shortest} and {longest} cycles before the encoder's done pulse"
    check_header_only(env, 0xB1, JOB_OK, MODE_UCI, 0x43000, **uci_fields(300, 1000), cycles=low[0]["cycles"])
    check_header_only(env, 0xB2, JOB_OK, MODE_UCI, 0x44000, e=21, n=32, blocks=1, k=18, cycles=low[1]["cycles"])
    assert all(r["status"] == JOB_OK for r in env.retired) and low[0]["cycles"] > 0
    assert env.steps == {HIGH: 3, LOW: 2} and not env.fetch_errors
    env.finish_checks()


@cocotb.test()
async def jobq_malformed(dut):
    """Every job-level check of the specification, with passing neighbours, ends the job with a header."""
    env = await start(dut, seed=3, size=6)
    env.banks.ready(0, slot=1)
    cases = [
        (HIGH, pdcch_desc(1, 0, 0x20000, 1, 1, mode=4), JOB_MALFORMED, 4),
        (HIGH, pdcch_desc(2, 0, 0x20000, 1, 1, mode=MODE_UCI), JOB_MALFORMED, MODE_UCI),
        (HIGH, pdcch_desc(3, 0, 0x20000, 1, 1, list_code=0), JOB_MALFORMED, MODE_PDCCH),
        (HIGH, pdcch_desc(4, 0, 0x20000, 1, 1, rnti_count=0), JOB_MALFORMED, MODE_PDCCH),
        (HIGH, pdcch_desc(5, 0, 0x20000, 1, 1, rnti_count=9), JOB_MALFORMED, MODE_PDCCH),
        (HIGH, pdcch_desc(6, 0, 0x20000, 49, 1), JOB_MALFORMED, MODE_PDCCH),
        (HIGH, pbch_desc(7, 0, 1, first_cce=121), JOB_MALFORMED, MODE_PBCH),
        (HIGH, pbch_desc(8, 0, 1, l_max=16), JOB_MALFORMED, MODE_PBCH),
        (HIGH, pbch_desc(9, 0, 1, cell=1008), JOB_MALFORMED, MODE_PBCH),
        (HIGH, pbch_desc(10, 0, 1, list_code=0), JOB_MALFORMED, MODE_PBCH),
        (HIGH, pbch_desc(11, 0, 1, first_cce=120, l_max=4, cell=0), JOB_OK, MODE_PBCH),
        (HIGH, pdcch_desc(12, 0, 0x20000, 48, 1, rnti_count=8, list_code=1), JOB_OK, MODE_PDCCH),
        (HIGH, pdcch_desc(13, 0, 0x20000, 1, 1) [:4] + bytes([0xF1]) + pdcch_desc(13, 0, 0x20000, 1, 1)[5:], JOB_OK,
         MODE_PDCCH),
        (LOW, pbch_desc(20, 0, 1), JOB_MALFORMED, MODE_PBCH),
    ]
    for a, e, n in [(11, 100, 0), (1707, 100, 0), (12, 20, 0), (12, 21, 0), (19, 28, 0), (20, 30, 0), (20, 31, 0),
                    (100, 8193, 0), (100, 8192, 0), (100, 200, 48), (100, 200, 2048), (100, 200, 64),
                    (100, 200, 128), (1013, 2000, 0), (1012, 1087, 0), (360, 1088, 0), (359, 1088, 0),
                    (1706, 10, 0), (12, 21, 16), (30, 41, 32), (30, 41, 64)]:
        cases.append((LOW, uci_desc(100 + len(cases), 0, 0x30000, a, e, n), uci_checks(a, e, n), MODE_UCI))
    expected = {HIGH: [], LOW: []}
    for number, (ring, desc, status, mode) in enumerate(cases):
        result = 0x50000 + 0x1000 * number
        desc = desc[:8] + struct.pack("<Q", result) + desc[16:]
        env.post(ring, desc)
        expected[ring].append((int.from_bytes(desc[:4], "little"), status, mode, result, desc))
    env.ram.write(0x20000, bytes(48 * 8))
    env.ram.write(0x30000, bytes(27 * 8))
    env.enable = 1
    await env.drain(80000)
    got = {HIGH: [r for r in env.retired if r["ring"] == HIGH], LOW: [r for r in env.retired if r["ring"] == LOW]}
    for ring in (HIGH, LOW):
        assert [r["status"] for r in got[ring]] == [e[1] for e in expected[ring]], f"ring {ring} statuses"
        for (tag, status, mode, result, desc), retired in zip(expected[ring], got[ring]):
            if status == JOB_MALFORMED:
                check_header_only(env, tag, status, mode, result)
            elif ring == LOW:
                a, e, n = struct.unpack("<HHH", desc[24:30])
                check_header_only(env, tag, status, mode, result, **uci_fields(a, e, n),
                                  cycles=retired["cycles"])
    assert len(env.search.jobs) == 3
    env.finish_checks()


@cocotb.test()
async def jobq_two_blocks(dut):
    """UCI jobs at the bounds of the two-block decision and of its checks run in ring order, each with its block fields
    on the encoder port and in the result header, and the ring goes on after every MALFORMED job."""
    env = await start(dut, seed=25, size=6)
    payload = random.Random(25).randbytes(27 * 8)
    env.ram.write(0x30000, payload)

    # A, E, N, then the status with BLOCKS, K, E and N of one block worked out by hand from the specification
    cases = [
        (359, 1087, 0, JOB_OK, 1, 370, 1087, 1024),
        (359, 1088, 0, JOB_OK, 1, 370, 1088, 1024),
        (360, 1087, 0, JOB_OK, 1, 371, 1087, 1024),
        (360, 1088, 0, JOB_OK, 2, 191, 544, 512),
        (1012, 1087, 0, JOB_OK, 1, 1023, 1087, 1024),
        (1012, 1088, 0, JOB_OK, 2, 517, 544, 1024),
        (1013, 1087, 0, JOB_OK, 2, 518, 543, 1024),
        (361, 1091, 0, JOB_OK, 2, 192, 545, 512),
        (1013, 1035, 0, JOB_MALFORMED, 0, 0, 0, 0),
        (1013, 1036, 0, JOB_OK, 2, 518, 518, 1024),
        (1013, 1030, 0, JOB_MALFORMED, 0, 0, 0, 0),
        (1706, 1727, 0, JOB_MALFORMED, 0, 0, 0, 0),
        (1706, 1728, 0, JOB_OK, 2, 864, 864, 1024),
        (1003, 2000, 512, JOB_MALFORMED, 0, 0, 0, 0),
        (1001, 2000, 512, JOB_OK, 2, 512, 1000, 512),
        (491, 1088, 256, JOB_MALFORMED, 0, 0, 0, 0),
        (490, 1088, 256, JOB_OK, 2, 256, 544, 256),
        (1020, 2000, 1024, JOB_OK, 2, 521, 1000, 1024),
        (1013, 2000, 1024, JOB_OK, 2, 518, 1000, 1024),
        (1706, 8193, 0, JOB_MALFORMED, 0, 0, 0, 0),
        (1706, 8192, 0, JOB_OK, 2, 864, 4096, 1024),
        (1500, 9000, 1024, JOB_MALFORMED, 0, 0, 0, 0),
        (12, 21, 32, JOB_OK, 1, 18, 21, 32),
    ]
    for number, (a, e, n, status, blocks, k, e_block, n_block) in enumerate(cases):
        assert uci_checks(a, e, n) == status, f"the model disagrees on the status of A {a}, E {e}, N {n}"
        if status == JOB_OK:
            fields = {"e": e_block, "n": n_block, "blocks": blocks, "k": k}
            assert uci_fields(a, e, n) == fields, f"the model disagrees on the fields of A {a}, E {e}, N {n}"
        env.post(LOW, uci_desc(0x700 + number, 0xB0000 + 0x1000 * number, 0x30000, a, e, n))
    env.enable = 1
    await env.drain(80000)

    got = [r["status"] for r in env.retired]
    assert got == [case[3] for case in cases], f"statuses {got}"
    started = iter(env.encoder.started)
    for number, ((a, e, n, status, blocks, k, e_block, n_block), retired) in enumerate(zip(cases, env.retired)):
        tag, result = 0x700 + number, 0xB0000 + 0x1000 * number
        if status != JOB_OK:
            check_header_only(env, tag, status, MODE_UCI, result)
            continue
        job = next(started)
        port = (job["a"], job["e"], job["two_blocks"], 1 << job["log2_n"])
        assert port == (a, e, int(blocks == 2), n_block), f"A {a}, E {e}: encoder port {port}"
        words = (a + 63) // 64
        assert job["words"] == [int.from_bytes(payload[8 * w:8 * w + 8], "little") for w in range(words)]
        check_header_only(env, tag, JOB_OK, MODE_UCI, result, e=e_block, n=n_block, blocks=blocks, k=k,
                          cycles=retired["cycles"])
    assert next(started, None) is None, "a MALFORMED job reached the encoder"
    assert env.steps[LOW] == len(cases) and not env.fetch_errors
    env.finish_checks()


@cocotb.test()
async def jobq_split_4k(dut):
    """Candidate list and result writes split at 4 KB boundaries and at 16 beats."""
    env = await start(dut, seed=4)
    rng = random.Random(4)
    env.banks.ready(0, slot=3)
    cand_addr = 0x21000 - 8 * 20
    cands = write_cands(env, cand_addr, 48, rng)
    result = 0x46000 - 8 * 37
    env.post(HIGH, pdcch_desc(0xC1, result | 0xAB_0000_0000 | 5, cand_addr, 48, slot=3))
    env.enable = 1
    await env.drain()
    job = env.search.jobs[0]
    assert job["cand_read"] == cands
    check_decode_result(env, job, 0xC1, MODE_PDCCH, result, env.retired[0])
    cand_bursts = [(a, n) for a, n, _ in env.reads if 0x20000 <= a < 0x22000]
    assert cand_bursts == [(cand_addr, 16), (cand_addr + 128, 4), (0x21000, 16), (0x21080, 12)], cand_bursts
    total = 4 + 2 * 48 + 4 * len(job["hits"])
    bursts, addr, left = [], result | 0xAB_0000_0000, total
    while left:
        beats = min(16, left, (0x1000 - (addr & 0xFFF)) // 8)
        bursts.append((addr, beats))
        addr, left = addr + 8 * beats, left - beats
    assert [(a, n) for a, n, _ in env.writes] == bursts
    env.finish_checks()


@cocotb.test()
async def jobq_fetch_error_each_beat(dut):
    """A read error on any descriptor beat writes nothing, logs the descriptor, and the ring moves on."""
    env = await start(dut, seed=5)
    env.banks.ready(1, slot=2)
    env.ram.write(0x20000, bytes(64))
    for beat in range(8):
        ring = HIGH if beat % 2 == 0 else LOW
        result = 0x60000 + 0x1000 * beat
        env.ram.write(result, b"\xEE" * 64)
        index = env.post(ring, pdcch_desc(0xD0 + beat, result, 0x20000, 2, slot=2) if ring == HIGH else
                         uci_desc(0xD0 + beat, result, 0x30000, 40, 100))
        desc_addr = RING_BASE[ring] + 64 * index
        env.read_errors = {desc_addr + 8 * beat}
        env.enable = 1
        await env.until(lambda: env.consumer[ring] == env.producer[ring] and not int(dut.o_busy.value))
        env.enable = 0
        error = env.fetch_errors[-1]
        assert (error["ring"], error["index"], error["addr"]) == (ring, index, desc_addr)
        assert env.ram.read(result, 64) == b"\xEE" * 64, "a failed descriptor wrote memory"
    assert len(env.fetch_errors) == 8 and not env.retired
    env.read_errors = set()
    env.post(HIGH, pdcch_desc(0xDF, 0x6F000, 0x20000, 2, slot=2))
    env.enable = 1
    await env.drain()
    assert [r["status"] for r in env.retired] == [JOB_OK]
    assert env.steps[HIGH] + env.steps[LOW] == 9
    env.finish_checks()


@cocotb.test()
async def jobq_job_read_errors(dut):
    """An error on a candidate-list or payload beat ends the job AXI_ERROR with skipped attempts."""
    env = await start(dut, seed=6)
    env.banks.ready(0, slot=4)
    env.ram.write(0x20000, bytes(8 * 20))
    env.ram.write(0x30000, bytes(8 * 20))
    env.read_errors = {0x20000 + 8 * 17, 0x30000 + 8 * 3}
    env.post(HIGH, pdcch_desc(0xE1, 0x70000, 0x20000, 20, slot=4))
    env.post(LOW, uci_desc(0xE2, 0x71000, 0x30000, 300, 600))
    env.enable = 1
    await env.drain()
    high = [r for r in env.retired if r["ring"] == HIGH][0]
    low = [r for r in env.retired if r["ring"] == LOW][0]
    assert high["status"] == JOB_AXI_ERROR and low["status"] == JOB_AXI_ERROR
    check_header_only(env, 0xE1, JOB_AXI_ERROR, MODE_PDCCH, 0x70000, attempts=20)
    check_header_only(env, 0xE2, JOB_AXI_ERROR, MODE_UCI, 0x71000, cycles=low["cycles"])
    assert not env.search.jobs and not env.encoder.started
    env.finish_checks()


@cocotb.test()
async def jobq_result_write_error(dut):
    """An error response on one result burst keeps writing, retires the job and names the first failing burst."""
    env = await start(dut, seed=7)
    env.banks.ready(0, slot=4)
    write_cands(env, 0x20000, 30, random.Random(7))
    result = 0x72000 - 8 * 6
    env.write_errors = {result + 8 * 30, result + 8 * 50}
    env.post(HIGH, pdcch_desc(0xF1, result, 0x20000, 30, slot=4))
    env.enable = 1
    await env.drain()
    retired = env.retired[0]
    assert retired["status"] == JOB_OK and retired["result_error"] == 1
    assert retired["result_error_addr"] == 0x72000 + 8 * 16, hex(retired["result_error_addr"])
    job = env.search.jobs[0]
    expected = header_bytes(0xF1, JOB_OK, MODE_PDCCH, 30, len(job["hits"]),
                            [sum(1 for r in job["records"] if r[0] & 0xF == s) for s in range(ATT_STATUSES)],
                            retired["cycles"]) + b"".join(job["records"])
    assert env.ram.read(result, 8 * 6) == expected[:48], "the burst before the failing one is written"
    assert env.steps[HIGH] == 1
    env.finish_checks()


@cocotb.test()
async def jobq_stale_slot(dut):
    """A waiting job ends STALE_SLOT after WAIT_TICKS ticks or at a later slot, while UCI jobs use the engine."""
    env = await start(dut, seed=8)
    env.ram.write(0x30000, bytes(8 * 4))
    env.post(HIGH, pdcch_desc(0x11, 0x73000, 0x20000, 3, slot=10))
    env.ram.write(0x20000, bytes(24))
    env.post(LOW, uci_desc(0x12, 0x74000, 0x30000, 100, 300))
    env.enable = 1
    await env.until(lambda: int(dut.o_waiting.value), label="job to wait")
    await env.until(lambda: len(env.retired) == 1, label="UCI job while the decode job waits")
    assert env.retired[0]["ring"] == LOW and int(dut.o_waiting.value) == 1
    for _ in range(2):
        await env.cycles(30)
        env.tick = 1
    await env.until(lambda: len(env.retired) == 2)
    assert env.retired[1]["status"] == JOB_STALE_SLOT
    check_header_only(env, 0x11, JOB_STALE_SLOT, MODE_PDCCH, 0x73000, attempts=3)

    env.post(HIGH, pbch_desc(0x13, 0x75000, slot=0xFFF0))
    await env.until(lambda: int(dut.o_waiting.value), label="second job to wait")
    await env.cycles(20)
    env.banks.filling(1, slot=0x0005)
    await env.until(lambda: len(env.retired) == 3)
    assert env.retired[2]["status"] == JOB_STALE_SLOT
    check_header_only(env, 0x13, JOB_STALE_SLOT, MODE_PBCH, 0x75000, attempts=1)

    env.post(HIGH, pbch_desc(0x14, 0x76000, slot=0x0009))
    await env.until(lambda: int(dut.o_waiting.value), label="job behind the filling slot to wait")
    await env.cycles(60)
    assert len(env.retired) == 3, "an earlier slot in a bank is not a later slot"
    for _ in range(2):
        await env.cycles(30)
        env.tick = 1
    await env.until(lambda: len(env.retired) == 4)
    assert env.retired[3]["status"] == JOB_STALE_SLOT

    env.banks.state[1] = BANK_EMPTY
    env.post(HIGH, pbch_desc(0x15, 0x77000, slot=0x0020))
    await env.until(lambda: int(dut.o_waiting.value), label="third job to wait")
    await env.cycles(15)
    env.banks.ready(0, slot=0x0020)
    await env.drain()
    assert env.retired[4]["status"] == JOB_OK and len(env.search.jobs) == 1
    env.finish_checks()


@cocotb.test()
async def jobq_deadline(dut):
    """A locked bank that expires before or during the job reaches kal_srch as a deadline."""
    env = await start(dut, seed=9)
    env.banks.ready(0, slot=5)
    write_cands(env, 0x20000, 10, random.Random(9))
    env.search.hold = True
    env.post(HIGH, pdcch_desc(0x21, 0x78000, 0x20000, 10, slot=5))
    env.enable = 1
    await env.until(lambda: env.search.busy, label="search start")
    await env.cycles(20)
    env.banks.expire_bank(0)
    await env.drain()
    assert env.retired[0]["status"] == JOB_OK
    assert env.retired[0]["deadline"] == int(any(r[0] & 0xF in (ATT_SKIPPED, ATT_ABORTED)
                                                 for r in env.search.jobs[0]["records"]))
    assert env.search.jobs[0]["deadline_seen"]
    env.finish_checks()


@cocotb.test()
async def jobq_expiry_at_wait_lock(dut):
    """A waiting job whose bank expires in the cycle its lock is granted does not match. It goes on waiting and ends
    STALE_SLOT at the WAIT_TICKS-th tick without a search job."""
    env = await start(dut, seed=18)
    write_cands(env, 0x20000, 6, random.Random(18))
    env.post(HIGH, pdcch_desc(0x22, 0x78800, 0x20000, 6, slot=12))
    env.enable = 1
    await env.until(lambda: int(dut.o_waiting.value), label="job to wait")
    await env.cycles(10)

    # The packet ends and the first tick comes one cycle later, so the lock and the expiry pulse share a cycle
    env.banks.ready(0, slot=12)
    env.banks.expire_bank(0)
    await env.cycles(40)
    assert env.banks.state[0] == BANK_EXPIRED
    assert not env.search.jobs, "the job ran on the bank that expired with its grant"
    assert int(dut.o_waiting.value), "the job left the wait after the refused grant"
    for _ in range(2):
        env.tick = 1
        await env.cycles(30)
    await env.drain()
    assert not env.search.jobs, "the job ran on the bank that expired with its grant"
    assert [r["status"] for r in env.retired] == [JOB_STALE_SLOT]
    check_header_only(env, 0x22, JOB_STALE_SLOT, MODE_PDCCH, 0x78800, attempts=6)
    env.finish_checks()


@cocotb.test()
async def jobq_expiry_after_abort(dut):
    """A bank that expires after CTRL.ABORT has stopped the running job does not make it a DEADLINE job."""
    env = await start(dut, seed=21)
    env.banks.ready(0, slot=5)
    write_cands(env, 0x20000, 12, random.Random(21))
    env.search.hold = True
    env.post(HIGH, pdcch_desc(0x23, 0x78C00, 0x20000, 12, slot=5))
    env.enable = 1
    await env.until(lambda: env.search.busy, label="search start")
    await env.cycles(10)

    # The abort reaches kal_srch one cycle ahead of the expiry pulse, before the job has reported its end
    env.abort = 1
    env.banks.expire_bank(0)
    await env.until(lambda: env.abort_done == 1, label="abort done")
    job = env.search.jobs[0]
    assert not job["deadline_seen"] and job["status"] == JOB_ABORTED
    stopped = [r for r in job["records"] if r[0] & 0xF in (ATT_SKIPPED, ATT_ABORTED)]
    assert stopped, "the stand-in left no attempt to skip"
    assert env.retired[0]["status"] == JOB_ABORTED
    assert env.retired[0]["deadline"] == 0, "DEADLINE raised for attempts that the abort stopped"
    env.finish_checks()


@cocotb.test()
async def jobq_expiry_with_abort(dut):
    """A bank that expires in the cycle CTRL.ABORT reaches the running job does not make it a DEADLINE job."""
    env = await start(dut, seed=22)
    env.banks.ready(0, slot=6)
    write_cands(env, 0x20000, 12, random.Random(22))
    env.search.hold = True
    env.post(HIGH, pdcch_desc(0x24, 0x78E00, 0x20000, 12, slot=6))
    env.enable = 1
    await env.until(lambda: env.search.busy, label="search start")
    await env.cycles(10)

    # The expiry pulse is driven one cycle after expire_bank, together with the abort
    env.banks.expire_bank(0)
    await env.cycles(1)
    env.abort = 1
    await env.until(lambda: env.abort_done == 1, label="abort done")
    job = env.search.jobs[0]
    assert job["status"] == JOB_ABORTED and job["deadline_seen"], "the scenario needs both in one cycle"
    assert any(r[0] & 0xF in (ATT_SKIPPED, ATT_ABORTED) for r in job["records"])
    assert env.retired[0]["status"] == JOB_ABORTED
    assert env.retired[0]["deadline"] == 0, "DEADLINE raised for an expiry in the cycle of the abort"
    env.finish_checks()


@cocotb.test()
async def jobq_expiry_at_first_lock(dut):
    """A grant that comes with its bank's expiry is refused at a job's first lock request too. The job waits and
    either ends STALE_SLOT or takes another READY bank of its slot after the refused bank's lock is released."""
    env = await start(dut, seed=23)
    write_cands(env, 0x20000, 4, random.Random(23))
    env.banks.ready(0, slot=8)
    env.banks.expire_at_grant = {0}
    env.post(HIGH, pdcch_desc(0x25, 0x79400, 0x20000, 4, slot=8))
    env.enable = 1
    await env.until(lambda: int(dut.o_waiting.value), label="job to wait after the refused grant")
    refused = len(env.lock_requests)
    await env.cycles(20)
    assert env.banks.state[0] == BANK_EXPIRED and not env.search.jobs
    assert 0 in env.lock_requests[refused - 2:refused + 4], "the lock request never dropped to release the bank"
    assert env.lock_requests[-1] == 1 and not env.banks.lock_valid, "the waiting job holds the expired bank"
    for _ in range(2):
        env.tick = 1
        await env.cycles(30)
    await env.drain()
    assert [r["status"] for r in env.retired] == [JOB_STALE_SLOT] and not env.search.jobs
    check_header_only(env, 0x25, JOB_STALE_SLOT, MODE_PDCCH, 0x79400, attempts=4)

    # Two READY banks of the slot: the newer one is refused, the older one is locked after the release
    env.banks.ready(1, slot=9)
    env.banks.ready(0, slot=9)
    env.banks.expire_at_grant = {0}
    env.post(HIGH, pdcch_desc(0x26, 0x79800, 0x20000, 4, slot=9))
    await env.drain()
    assert [r["status"] for r in env.retired] == [JOB_STALE_SLOT, JOB_OK]
    job = env.search.jobs[0]
    assert job["bank"] == 1 and not job["deadline_seen"] and env.retired[1]["deadline"] == 0
    check_decode_result(env, job, 0x26, MODE_PDCCH, 0x79800, env.retired[1])
    env.finish_checks()


@cocotb.test()
async def jobq_wait_answer_order(dut):
    """A waiting job's answers meet in one cycle: the WAIT_TICKS expiry wins over a grant, and a grant over a later
    slot, as at the first lock request."""
    env = await start(dut, seed=24)
    write_cands(env, 0x20000, 5, random.Random(24))

    # First request: own bank READY and a later slot FILLING
    env.banks.ready(0, slot=40)
    env.banks.filling(1, slot=41)
    env.post(HIGH, pdcch_desc(0x27, 0x7A400, 0x20000, 5, slot=40))
    env.enable = 1
    await env.until(lambda: len(env.retired) == 1, label="first job")
    assert env.retired[0]["status"] == JOB_OK and len(env.search.jobs) == 1

    # Waiting: the bank becomes READY in the cycle a later slot starts
    env.banks.state = [BANK_EMPTY, BANK_EMPTY]
    env.post(HIGH, pdcch_desc(0x28, 0x7A800, 0x20000, 5, slot=50))
    await env.until(lambda: int(dut.o_waiting.value), label="second job to wait")
    await env.cycles(10)
    env.banks.ready(0, slot=50)
    env.banks.filling(1, slot=51)
    await env.until(lambda: len(env.retired) == 2, label="second job")
    assert env.retired[1]["status"] == JOB_OK and len(env.search.jobs) == 2, "the later slot won over the grant"
    check_decode_result(env, env.search.jobs[1], 0x28, MODE_PDCCH, 0x7A800, env.retired[1])

    # Waiting: the grant comes in the cycle of the WAIT_TICKS expiry
    env.banks.state = [BANK_EMPTY, BANK_EMPTY]
    env.post(HIGH, pdcch_desc(0x29, 0x7AC00, 0x20000, 5, slot=60))
    await env.until(lambda: int(dut.o_waiting.value), label="third job to wait")
    env.tick = 1
    await env.cycles(20)
    assert env.wait_timer == 1
    env.tick = 1
    env.banks.ready(0, slot=60)
    await env.drain()
    assert env.retired[2]["status"] == JOB_STALE_SLOT and len(env.search.jobs) == 2, "the grant won over the expiry"
    check_header_only(env, 0x29, JOB_STALE_SLOT, MODE_PDCCH, 0x7AC00, attempts=5)
    env.finish_checks()


@cocotb.test()
async def jobq_wait_grant_before_uci(dut):
    """A waiting job goes ahead of a low-ring descriptor that becomes pending in the cycle its grant arrives."""
    env = await start(dut, seed=25)
    write_cands(env, 0x20000, 3, random.Random(25))
    env.ram.write(0x30000, bytes(8 * 4))
    env.post(HIGH, pdcch_desc(0x2A, 0x7B400, 0x20000, 3, slot=70))
    env.enable = 1
    await env.until(lambda: int(dut.o_waiting.value), label="job to wait")
    await env.cycles(10)
    env.banks.ready(0, slot=70)
    await env.cycles(1)
    posted = env.cycle
    env.post(LOW, uci_desc(0x2B, 0x7B800, 0x30000, 100, 300))
    await env.drain()
    uci_read = [r[2] for r in env.reads if r[0] == RING_BASE[LOW]][0]
    started = env.search.jobs[0]["start_cycle"]
    assert started < uci_read, f"UCI descriptor read at cycle {uci_read} before the decode job started at {started}"
    assert started - posted <= 3, f"decode job started {started - posted} cycles after its grant"
    assert [r["status"] for r in env.retired] == [JOB_OK, JOB_OK]
    env.finish_checks()


@cocotb.test()
async def jobq_locked_behind_uci(dut):
    """A job whose bank becomes READY while a UCI job holds the engine keeps the bank locked until kal_srch reports
    it done, and an expiry while it waits for the engine reaches kal_srch with the job's start."""
    env = await start(dut, seed=26)
    write_cands(env, 0x20000, 8, random.Random(26))
    env.ram.write(0x30000, bytes(8 * 27))
    env.post(HIGH, pdcch_desc(0x2C, 0x7BC00, 0x20000, 8, slot=80))
    env.enable = 1
    await env.until(lambda: int(dut.o_waiting.value), label="job to wait")
    env.post(LOW, uci_desc(0x2D, 0x7C400, 0x30000, 300, 1000))
    await env.until(lambda: env.encoder.busy, label="UCI encode start")
    env.banks.ready(0, slot=80)
    await env.until(lambda: env.banks.lock_valid, limit=5, label="grant")
    granted = env.cycle
    await env.cycles(5)
    assert not int(dut.o_waiting.value) and int(dut.o_lock_req.value) and not env.search.jobs
    env.banks.expire_bank(0)
    await env.cycles(5)
    assert env.encoder.busy, "the UCI job ended before the expiry"
    await env.drain()

    job = env.search.jobs[0]
    done = [r["cycle"] for r in env.retired if r["ring"] == HIGH][0]
    assert job["start_cycle"] > env.encoder.done_cycle and job["deadline_seen"]
    held = env.lock_requests[granted - 1:job["end_cycle"]]
    assert all(held), "the lock request dropped between the grant and the end of the job"
    assert not any(env.lock_requests[job["end_cycle"] + 1:done]), "the lock was kept after kal_srch reported done"
    high = [r for r in env.retired if r["ring"] == HIGH][0]
    assert high["status"] == JOB_OK
    assert high["deadline"] == int(any(r[0] & 0xF in (ATT_SKIPPED, ATT_ABORTED) for r in job["records"]))
    env.finish_checks()


@cocotb.test()
async def jobq_abort_running(dut):
    """CTRL.ABORT ends the running decode job and completes once its result has retired."""
    env = await start(dut, seed=10)
    env.banks.ready(0, slot=5)
    write_cands(env, 0x20000, 12, random.Random(10))
    env.search.hold = True
    env.post(HIGH, pdcch_desc(0x31, 0x79000, 0x20000, 12, slot=5))
    env.post(HIGH, pdcch_desc(0x32, 0x7A000, 0x20000, 12, slot=5))
    env.enable = 1
    await env.until(lambda: env.search.busy, label="search start")
    await env.cycles(10)
    env.abort = 1
    await env.until(lambda: env.abort_done == 1, label="abort done")
    assert [r["status"] for r in env.retired] == [JOB_ABORTED]
    assert env.search.jobs[0]["records"] and not int(dut.o_busy.value)
    env.enable = 0
    await env.cycles(200)
    assert env.consumer[HIGH] == 1, "no descriptor is fetched while ENABLE is 0"
    env.search.hold = False
    env.enable = 1
    await env.drain()
    assert [r["status"] for r in env.retired] == [JOB_ABORTED, JOB_OK]
    env.finish_checks()


@cocotb.test()
async def jobq_abort_waiting(dut):
    """CTRL.ABORT ends a waiting decode job and a running UCI job, each with its result."""
    env = await start(dut, seed=11)
    env.ram.write(0x30000, bytes(8 * 4))
    env.ram.write(0x20000, bytes(8 * 6))
    env.post(HIGH, pdcch_desc(0x41, 0x7B000, 0x20000, 6, slot=10))
    env.post(LOW, uci_desc(0x42, 0x7C000, 0x30000, 100, 300))
    env.encoder.stalled = False
    env.enable = 1
    await env.until(lambda: env.encoder.busy, label="UCI encode start")
    assert int(dut.o_waiting.value) == 1
    env.abort = 1
    await env.until(lambda: env.abort_done == 1, label="abort done")
    statuses = {r["ring"]: r["status"] for r in env.retired}
    assert statuses == {HIGH: JOB_ABORTED, LOW: JOB_ABORTED}, statuses
    check_header_only(env, 0x41, JOB_ABORTED, MODE_PDCCH, 0x7B000, attempts=6)
    low = [r for r in env.retired if r["ring"] == LOW][0]
    check_header_only(env, 0x42, JOB_ABORTED, MODE_UCI, 0x7C000, cycles=low["cycles"])
    assert env.encoder.started[0].get("aborted")

    env.abort = 1
    await env.until(lambda: env.abort_done == 2, limit=5, label="abort with no job held")
    env.finish_checks()


@cocotb.test()
async def jobq_uci_stall(dut):
    """A UCI packet that has not left the port holds back the low ring but never the decode jobs."""
    env = await start(dut, seed=14)
    env.banks.ready(0, slot=3)
    env.ram.write(0x30000, bytes(8 * 4))
    write_cands(env, 0x20000, 4, random.Random(14))
    env.encoder.stalled = True
    env.post(LOW, uci_desc(0x61, 0x7D000, 0x30000, 100, 300))
    env.post(HIGH, pdcch_desc(0x62, 0x7E000, 0x20000, 4, slot=3))
    env.enable = 1
    await env.until(lambda: len(env.retired) == 1, label="decode job")
    await env.cycles(100)
    assert env.retired[0]["ring"] == HIGH and env.consumer[LOW] == 0
    assert not [r for r in env.reads if RING_BASE[LOW] <= r[0] < RING_BASE[LOW] + 0x1000]
    env.encoder.stalled = False
    await env.drain()
    assert [r["ring"] for r in env.retired] == [HIGH, LOW] and env.retired[1]["status"] == JOB_OK
    env.finish_checks()


@cocotb.test()
async def jobq_low_result_turn(dut):
    """A final UCI result waits for one high-ring result at most, while malformed high-ring jobs keep ending and every
    write response is slow."""
    env = await start(dut, seed=16, size=6)
    b_channel = env.ram.write_if.b_channel
    b_channel.pause = True
    env.ram.write(0x30000, bytes(8 * 4))
    high_jobs = 40
    high_tags = [0x300 + number for number in range(high_jobs)]
    env.post(HIGH, pdcch_desc(high_tags[0], 0xA0000, 0x20000, 1, 1, rnti_count=0))
    env.post(LOW, uci_desc(0x3FF, 0xD0000, 0x30000, 100, 300))
    env.enable = 1
    await env.until(lambda: env.encoder.busy, label="UCI encode start")
    for number in range(1, high_jobs):
        env.post(HIGH, pdcch_desc(high_tags[number], 0xA0000 + 0x1000 * number, 0x20000, 1, 1, rnti_count=0))
    await env.until(lambda: env.encoder.done_cycle is not None, label="UCI packet buffered")
    await env.cycles(100)
    assert not env.retired, "a result retired while every write response was held"
    assert any(r[0] == RING_BASE[HIGH] + 64 for r in env.reads), "the next high-ring job was not fetched"

    # One write response every b_gap + 1 cycles from here on
    b_gap = 40
    release = env.cycle
    b_channel.set_pause_generator(itertools.cycle([True] * b_gap + [False]))
    await env.until(lambda: any(r["ring"] == LOW for r in env.retired), limit=4 * high_jobs * (b_gap + 1),
                    label="UCI result")
    uci = [r for r in env.retired if r["ring"] == LOW][0]
    ahead = [r for r in env.retired if r["ring"] == HIGH and r["cycle"] < uci["cycle"]]
    dut._log.info("UCI result %d cycles after the release, %d high-ring results ahead", uci["cycle"] - release,
                  len(ahead))
    assert len(ahead) <= 1, f"{len(ahead)} high-ring results retired ahead of the final UCI job"
    assert uci["cycle"] - release <= 2 * (b_gap + 1) + 20, f"UCI result {uci['cycle'] - release} cycles after release"
    assert env.steps[HIGH] < high_jobs - 10, "the high ring ran dry before the UCI result"

    b_channel.set_pause_generator(None)
    b_channel.pause = False
    await env.drain()
    assert uci["status"] == JOB_OK
    check_header_only(env, 0x3FF, JOB_OK, MODE_UCI, 0xD0000, **uci_fields(100, 300),
                      cycles=uci["cycles"])
    high = [r for r in env.retired if r["ring"] == HIGH]
    assert [r["status"] for r in high] == [JOB_MALFORMED] * high_jobs
    for number, tag in enumerate(high_tags):
        check_header_only(env, tag, JOB_MALFORMED, MODE_PDCCH, 0xA0000 + 0x1000 * number)
    env.finish_checks()


@cocotb.test()
async def jobq_high_result_turn(dut):
    """After a low-ring result the writer serves a final high-ring job ahead of a final low-ring job again."""
    env = await start(dut, seed=17, size=4)
    b_channel = env.ram.write_if.b_channel
    b_channel.pause = True
    env.ram.write(0x30000, bytes(8 * 4))
    high_tags, low_tags = [0x310, 0x311], [0x3F0, 0x3F1]
    env.post(HIGH, pdcch_desc(high_tags[0], 0xA0000, 0x20000, 1, 1, rnti_count=0))
    env.post(LOW, uci_desc(low_tags[0], 0xD0000, 0x30000, 100, 300))
    env.enable = 1
    await env.until(lambda: env.encoder.done_cycle is not None, label="first UCI packet buffered")
    env.post(HIGH, pdcch_desc(high_tags[1], 0xA1000, 0x20000, 1, 1, rnti_count=0))
    env.post(LOW, uci_desc(low_tags[1], 0xD1000, 0x30000, 100, 300))
    await env.cycles(200)
    assert not env.retired, "a result retired while every write response was held"
    assert any(r[0] == RING_BASE[HIGH] + 64 for r in env.reads), "the second high-ring job was not fetched"

    # First record out, then hold the UCI record until the second UCI job is final too
    b_channel.pause = False
    await env.until(lambda: env.retired, label="first result")
    b_channel.pause = True
    await env.until(lambda: len(env.encoder.started) == 2 and not env.encoder.busy, label="second UCI packet buffered")
    await env.cycles(100)
    assert len(env.retired) == 1, f"{len(env.retired)} results retired while the UCI record was held"

    b_channel.pause = False
    await env.drain()
    rings = [r["ring"] for r in env.retired]
    assert rings == [HIGH, LOW, HIGH, LOW], f"results retired from rings {rings}, expected high, low, high, low"
    assert [r["status"] for r in env.retired] == [JOB_MALFORMED, JOB_OK, JOB_MALFORMED, JOB_OK]
    for number, tag in enumerate(high_tags):
        check_header_only(env, tag, JOB_MALFORMED, MODE_PDCCH, 0xA0000 + 0x1000 * number)
    for number, tag in enumerate(low_tags):
        check_header_only(env, tag, JOB_OK, MODE_UCI, 0xD0000 + 0x1000 * number, **uci_fields(100, 300),
                          cycles=env.retired[1 + 2 * number]["cycles"])
    env.finish_checks()


@cocotb.test()
async def jobq_backpressure(dut):
    """Many mixed jobs with random stalls on every AXI4 channel keep ring order and exact results."""
    env = await start(dut, seed=12, size=3)
    rng = random.Random(12)
    env.set_pauses(0.4)
    env.banks.ready(0, slot=1)
    env.banks.ready(1, slot=2)
    expected = {HIGH: [], LOW: []}
    env.enable = 1
    for number in range(24):
        if rng.random() < 0.6:
            count = rng.randrange(0, 49)
            cand = 0x20000 + 0x400 * number
            cands = write_cands(env, cand, count, rng)
            desc = pdcch_desc(0x100 + number, 0x80000 + 0x2000 * number - 8 * rng.randrange(40), cand, count,
                              slot=rng.choice([1, 2]))
            ring = HIGH
        else:
            # Any A and E that pass, one or two code blocks
            a, e = rng.randrange(12, 1707), rng.randrange(1, 8193)
            while uci_checks(a, e, 0) != JOB_OK:
                a, e = rng.randrange(12, 1707), rng.randrange(1, 8193)
            env.ram.write(0x30000 + 0x400 * number, rng.randbytes(27 * 8))
            desc = uci_desc(0x100 + number, 0x80000 + 0x2000 * number, 0x30000 + 0x400 * number, a, e)
            cands, ring = None, LOW
        await env.until(lambda: (env.producer[ring] + 1) % 8 != env.consumer[ring], label="ring space")
        env.post(ring, desc)
        expected[ring].append((desc, cands))
    await env.drain(200000)
    for ring in (HIGH, LOW):
        retired = [r for r in env.retired if r["ring"] == ring]
        assert len(retired) == len(expected[ring]) and all(r["status"] == JOB_OK for r in retired)
    search_jobs = iter(env.search.jobs)
    for (desc, cands), retired in zip(expected[HIGH], [r for r in env.retired if r["ring"] == HIGH]):
        tag, result, count = int.from_bytes(desc[:4], "little"), struct.unpack("<Q", desc[8:16])[0], desc[7]
        if count == 0:
            check_header_only(env, tag, JOB_OK, MODE_PDCCH, result)
            continue
        job = next(search_jobs)
        assert job.get("cand_read") == cands
        check_decode_result(env, job, tag, MODE_PDCCH, result, retired)
    assert len(env.encoder.started) == len(expected[LOW])
    kinds = [job["two_blocks"] for job in env.encoder.started]
    assert 0 in kinds and 1 in kinds, f"code blocks of the UCI jobs {kinds}, the seed needs both kinds"
    for (desc, _), retired, job in zip(expected[LOW], [r for r in env.retired if r["ring"] == LOW], env.encoder.started):
        tag, result = int.from_bytes(desc[:4], "little"), struct.unpack("<Q", desc[8:16])[0]
        a, e = struct.unpack("<HH", desc[24:28])
        fields = uci_fields(a, e)
        port = (job["a"], job["e"], job["two_blocks"] + 1, 1 << job["log2_n"])
        assert port == (a, e, fields["blocks"], fields["n"]), f"A {a}, E {e}: encoder port {port}"
        check_header_only(env, tag, JOB_OK, MODE_UCI, result, **fields, cycles=retired["cycles"])
    assert env.steps[HIGH] == len(expected[HIGH]) and env.steps[LOW] == len(expected[LOW])
    env.finish_checks()


@cocotb.test()
async def jobq_reset(dut):
    """Reset alone keeps the port quiet, reset in mid-burst abandons it, and a job starts the cycle after reset."""
    env = await start(dut, seed=13)
    env.set_pauses(0.3)
    env.banks.ready(0, slot=1)
    write_cands(env, 0x20000, 48, random.Random(13))
    env.post(HIGH, pdcch_desc(0x51, 0x90000, 0x20000, 48, slot=1))
    env.enable = 1
    await env.until(lambda: int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value), label="result write")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.cycles(5)
    for name in ("m_axi_arvalid", "m_axi_rready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "o_busy",
                 "o_consumer_step", "o_job_retire", "o_lock_req"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    # kal_regs clears its indices with the block, and the job is posted again
    env.consumer = {HIGH: 0, LOW: 0}
    env.producer = {HIGH: 0, LOW: 0}
    env.retired.clear()
    env.search = Search(env)
    env.set_pauses(0)
    env.post(HIGH, pdcch_desc(0x52, 0x91000, 0x20000, 48, slot=1))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    reset_cycle = env.cycle
    await env.drain()
    first_read = [r for r in env.reads if r[2] > reset_cycle][0]
    assert first_read[0] == RING_BASE[HIGH] and first_read[2] - reset_cycle <= 3, first_read
    check_decode_result(env, env.search.jobs[0], 0x52, MODE_PDCCH, 0x91000, env.retired[0])
    env.finish_checks()


def test_jobq():
    kal_sim.run("kal_jobq", "kal_jobq", "test_jobq", filelists=["kal_jobq"],
                sources=[kal_sim.REPO / "dv" / "formal" / "kal_jobq_props.sv"])
