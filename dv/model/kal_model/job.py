from dataclasses import dataclass, field

import numpy as np

from .construction import MODE_PBCH, MODE_PDCCH, build_code, select_log2_n, select_rm_mode, subblock_pattern
from .encoder import encode_uci, is_power_of_two_in, uci_fields_legal, uci_layout
from .frontend import CCE_LLRS, READ_ALL_ZERO, READ_ERASED, candidate_readout, descramble, gold_sequence, \
    pdcch_c_init, rate_recover
from .scl import ABS_MAX, STATUS, Attempt, decode

# CODES
MODE_CODE_PDCCH, MODE_CODE_PBCH, MODE_CODE_UCI = 1, 2, 3
JOB_OK, JOB_MALFORMED, JOB_STALE_SLOT, JOB_AXI_ERROR, JOB_ABORTED = range(5)
ATT = STATUS
ATT_STATUS_COUNT = 11
LIST_SIZES = {1: 2, 2: 4, 3: 8}
LIST_CODES = {2: 1, 4: 2, 8: 3}

# SIZES
DESC_BYTES = 64
CAND_BYTES = 8
HEADER_BYTES = 32
ATTEMPT_BYTES = 16
HIT_BYTES = 32
HIT_PAYLOAD_BYTES = 24
CAND_MAX = 48
RNTI_MAX = 8
A_MAX_DCI = 140
CCES_PER_BANK = 128
BANK_LLRS = CCES_PER_BANK * CCE_LLRS
LLRS_PER_BEAT = 8
BANK_BEATS = BANK_LLRS // LLRS_PER_BEAT
PBCH_A, PBCH_E, PBCH_N, PBCH_CCES = 32, 864, 512, 8

# Attempt statuses that are final as soon as preparation finds them
PREPARE_FINAL = (ATT["MALFORMED"], ATT["ALL_ZERO"], ATT["ERASED"])
DECODED = (ATT["HIT"], ATT["DUPLICATE"], ATT["NO_HIT"], ATT["EARLY_STOP"], ATT["GATED"])

# 3GPP TS 38.212 Table 7.1.1-1
PBCH_INTERLEAVER = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4, 9, 11, 12, 13, 14, 15, 19, 20, 21, 22,
                    25, 26, 27, 28, 29, 31)


def _u(raw, offset, size):
    return int.from_bytes(bytes(raw[offset:offset + size]), "little")


def _put(buffer, offset, size, value):
    buffer[offset:offset + size] = (int(value) & ((1 << (8 * size)) - 1)).to_bytes(size, "little")


def pack_bits(bits, size=HIT_PAYLOAD_BYTES):
    out = bytearray(size)
    for i, bit in enumerate(bits):
        if bit:
            out[i >> 3] |= 1 << (i & 7)
    return bytes(out)


def unpack_bits(raw, count):
    return np.array([(raw[i >> 3] >> (i & 7)) & 1 for i in range(count)], dtype=np.int64)


# DESCRIPTORS AND CANDIDATES


@dataclass
class Candidate:
    first_cce: int
    al_code: int
    a: int
    scramble: int = 0
    e: int = 0
    n: int = 0

    @property
    def al(self):
        return 1 << (self.al_code & 7)

    def pack(self):
        raw = bytearray(CAND_BYTES)
        _put(raw, 0, 1, self.first_cce)
        _put(raw, 1, 1, self.al_code)
        _put(raw, 2, 1, self.a)
        _put(raw, 3, 1, self.scramble)
        _put(raw, 4, 2, self.e)
        _put(raw, 6, 2, self.n)
        return bytes(raw)

    @classmethod
    def unpack(cls, raw):
        return cls(first_cce=raw[0], al_code=raw[1], a=raw[2], scramble=raw[3], e=_u(raw, 4, 2), n=_u(raw, 6, 2))


@dataclass
class PdcchJob:
    tag: int
    rntis: tuple
    cands: list
    list_size: int = 8
    slot: int = 0
    scramble: tuple = ((0, 0),)  # (n_ID, n_RNTI) per identity
    result_addr: int = 0
    cand_addr: int = 0
    mode: int = MODE_CODE_PDCCH
    list_code: int = None  # raw LIST byte, from list_size when None
    rnti_count: int = None
    cand_count: int = None

    def pack(self, filler=None):
        raw = bytearray(filler if filler is not None else bytes(DESC_BYTES))
        _put(raw, 0, 4, self.tag)
        _put(raw, 4, 1, self.mode if filler is None else (raw[4] & 0xF0) | (self.mode & 0x0F))
        list_code = LIST_CODES[self.list_size] if self.list_code is None else self.list_code
        _put(raw, 5, 1, list_code if filler is None else (raw[5] & 0xFC) | (list_code & 3))
        _put(raw, 6, 1, len(self.rntis) if self.rnti_count is None else self.rnti_count)
        _put(raw, 7, 1, len(self.cands) if self.cand_count is None else self.cand_count)
        _put(raw, 8, 8, self.result_addr)
        _put(raw, 16, 8, self.cand_addr)
        _put(raw, 24, 2, self.slot)
        for r, value in enumerate(self.rntis[:RNTI_MAX]):
            _put(raw, 32 + 2 * r, 2, value)
        for s, (n_id, n_rnti) in enumerate(self.scramble[:4]):
            _put(raw, 48 + 4 * s, 2, n_id)
            _put(raw, 50 + 4 * s, 2, n_rnti)
        return bytes(raw)

    def pack_candidates(self, fillers=None):
        out = b""
        for c, cand in enumerate(self.cands):
            raw = bytearray(cand.pack())
            if fillers is not None:
                # reserved bits of AL_CODE and SCRAMBLE carry junk that must be ignored
                raw[1] |= fillers[c] & 0xF8
                raw[3] |= (fillers[c] >> 8) & 0xFC
            out += bytes(raw)
        return out


@dataclass
class PbchJob:
    tag: int
    first_cce: int
    n_id_cell: int
    ssb_index: int = 0
    l_max: int = 8
    list_size: int = 8
    slot: int = 0
    result_addr: int = 0
    mode: int = MODE_CODE_PBCH
    list_code: int = None

    def pack(self, filler=None):
        raw = bytearray(filler if filler is not None else bytes(DESC_BYTES))
        _put(raw, 0, 4, self.tag)
        _put(raw, 4, 1, self.mode if filler is None else (raw[4] & 0xF0) | (self.mode & 0x0F))
        list_code = LIST_CODES[self.list_size] if self.list_code is None else self.list_code
        _put(raw, 5, 1, list_code if filler is None else (raw[5] & 0xFC) | (list_code & 3))
        _put(raw, 6, 1, self.first_cce)
        _put(raw, 7, 1, self.l_max)
        _put(raw, 8, 8, self.result_addr)
        _put(raw, 16, 2, self.slot)
        _put(raw, 18, 2, self.n_id_cell)
        ssb = self.ssb_index if filler is None else (raw[20] & 0xF8) | (self.ssb_index & 7)
        _put(raw, 20, 1, ssb)
        return bytes(raw)


@dataclass
class UciJob:
    tag: int
    payload: np.ndarray
    e: int
    n: int = 0
    result_addr: int = 0
    payload_addr: int = 0
    mode: int = MODE_CODE_UCI
    a: int = None  # raw A field, from the payload length when None

    def pack(self, filler=None):
        raw = bytearray(filler if filler is not None else bytes(DESC_BYTES))
        _put(raw, 0, 4, self.tag)
        _put(raw, 4, 1, self.mode if filler is None else (raw[4] & 0xF0) | (self.mode & 0x0F))
        _put(raw, 8, 8, self.result_addr)
        _put(raw, 16, 8, self.payload_addr)
        _put(raw, 24, 2, len(self.payload) if self.a is None else self.a)
        _put(raw, 26, 2, self.e)
        _put(raw, 28, 2, self.n)
        return bytes(raw)

    def pack_payload(self):
        a = len(self.payload)
        return pack_bits(self.payload, 8 * ((a + 63) // 64))


def parse_descriptor(raw):
    """Field values of a descriptor as the block reads them, reserved bits dropped."""
    raw = bytes(raw)
    d = {"tag": _u(raw, 0, 4), "mode": raw[4] & 0x0F, "list": raw[5] & 3, "result_addr": _u(raw, 8, 8) & 0xFF_FFFF_FFF8}
    if d["mode"] == MODE_CODE_PDCCH:
        d.update(rnti_count=raw[6], cand_count=raw[7], cand_addr=_u(raw, 16, 8) & 0xFF_FFFF_FFF8, slot=_u(raw, 24, 2),
                 rntis=tuple(_u(raw, 32 + 2 * r, 2) for r in range(RNTI_MAX)),
                 scramble=tuple((_u(raw, 48 + 4 * s, 2), _u(raw, 50 + 4 * s, 2)) for s in range(4)))
    elif d["mode"] == MODE_CODE_PBCH:
        d.update(first_cce=raw[6], l_max=raw[7], slot=_u(raw, 16, 2), n_id_cell=_u(raw, 18, 2), ssb_index=raw[20])
    elif d["mode"] == MODE_CODE_UCI:
        d.update(payload_addr=_u(raw, 16, 8) & 0xFF_FFFF_FFF8, a=_u(raw, 24, 2), e=_u(raw, 26, 2), n=_u(raw, 28, 2))
    return d


def job_check(d, ring):
    """Job status of the job-level checks (JOB_OK when they pass). ring is 0 high, 1 low."""
    mode = d["mode"]
    if mode not in (MODE_CODE_PDCCH, MODE_CODE_PBCH, MODE_CODE_UCI):
        return JOB_MALFORMED
    if (mode == MODE_CODE_UCI) != (ring == 1):
        return JOB_MALFORMED
    if mode in (MODE_CODE_PDCCH, MODE_CODE_PBCH) and d["list"] == 0:
        return JOB_MALFORMED
    if mode == MODE_CODE_PDCCH:
        if not 1 <= d["rnti_count"] <= RNTI_MAX or d["cand_count"] > CAND_MAX:
            return JOB_MALFORMED
    elif mode == MODE_CODE_PBCH:
        if d["first_cce"] > 120 or d["l_max"] not in (4, 8, 64) or d["n_id_cell"] > 1007:
            return JOB_MALFORMED
    elif not uci_fields_legal(d["a"], d["e"], d["n"]):
        return JOB_MALFORMED
    return JOB_OK


# LLR PACKETS AND BANKS


@dataclass
class LlrPacket:
    """One slot's packet at the port. llrs holds the port values of the beats (8 per beat, two's complement)."""
    slot: int
    llrs: np.ndarray
    keep: np.ndarray = None  # per LLR, 0 stores +0

    @property
    def beats(self):
        return len(self.llrs) // LLRS_PER_BEAT

    @property
    def cces(self):
        return min(CCES_PER_BANK, (LLRS_PER_BEAT * self.beats) // CCE_LLRS)

    @property
    def dropped(self):
        return max(0, self.beats - BANK_BEATS)

    def beat_words(self):
        """(tdata, tkeep) per beat."""
        values = np.asarray(self.llrs, dtype=np.int64).reshape(-1, LLRS_PER_BEAT) & 0xFF
        keep = np.ones_like(values) if self.keep is None else np.asarray(self.keep).reshape(-1, LLRS_PER_BEAT)
        words = []
        for b in range(values.shape[0]):
            data = sum(int(values[b, i]) << (8 * i) for i in range(LLRS_PER_BEAT))
            mask = sum(int(keep[b, i] != 0) << i for i in range(LLRS_PER_BEAT))
            words.append((data, mask))
        return words

    def bank(self):
        return Bank.from_packet(self)


@dataclass
class Bank:
    """Stored contents of one bank after a packet: signed values of the sign-magnitude words."""
    slot: int
    llrs: np.ndarray  # BANK_LLRS values, -127..127
    cces: int

    @classmethod
    def from_packet(cls, packet):
        stored = np.zeros(BANK_LLRS, dtype=np.int64)
        count = min(len(packet.llrs), BANK_LLRS)
        values = np.maximum(np.asarray(packet.llrs[:count], dtype=np.int64), -127)
        if packet.keep is not None:
            values = np.where(np.asarray(packet.keep[:count]) != 0, values, 0)
        stored[:count] = values
        return cls(slot=packet.slot & 0xFFFF, llrs=stored, cces=packet.cces)

    def cce_block(self, first, count):
        return self.llrs[CCE_LLRS * first:CCE_LLRS * (first + count)].reshape(count, CCE_LLRS)

    def sums(self):
        return np.abs(self.llrs.reshape(CCES_PER_BANK, CCE_LLRS)).sum(axis=1)


EMPTY, FILLING, READY, EXPIRED = range(4)


def slot_later(bank_slot, job_slot):
    return 1 <= (bank_slot - job_slot) % (1 << 16) <= 32767


class BankSet:
    """Bank pick, READY, expiry and matching in the order events reach the ports."""

    def __init__(self, deadline_ticks=1):
        self.state = [EMPTY, EMPTY]
        self.slot = [0, 0]
        self.cces = [0, 0]
        self.contents = [None, None]
        self.ticks_left = [0, 0]
        self.in_use = [False, False]
        self.filled_last = 1  # so that bank 0 is picked first after reset
        self.completed = [0, 0]  # completion order stamp
        self.stamp = 0
        self.deadline_ticks = deadline_ticks
        self.dropped = 0
        self.overflows = 0

    def pick(self):
        free = [b for b in (0, 1) if self.state[b] in (EMPTY, EXPIRED) and not self.in_use[b]]
        if len(free) == 2:
            return 1 - self.filled_last
        if free:
            return free[0]
        ready = [b for b in (0, 1) if self.state[b] == READY]
        if len(ready) == 2:
            older = min(ready, key=lambda b: self.completed[b])
            return None if self.in_use[older] else older
        return None

    def packet_start(self, slot):
        bank = self.pick()
        if bank is None:
            return None
        self.state[bank] = FILLING
        self.slot[bank] = slot & 0xFFFF
        self.ticks_left[bank] = 0
        self.cces[bank] = 0
        self.filled_last = bank
        return bank

    def packet_end(self, bank, packet):
        self.state[bank] = READY
        self.cces[bank] = packet.cces
        self.contents[bank] = packet.bank()
        self.ticks_left[bank] = self.deadline_ticks
        self.stamp += 1
        self.completed[bank] = self.stamp
        if packet.dropped:
            self.dropped += packet.dropped
            self.overflows += 1

    def packet(self, packet):
        bank = self.packet_start(packet.slot)
        if bank is not None:
            self.packet_end(bank, packet)
        return bank

    def tick(self):
        expired = []
        for b in (0, 1):
            if self.state[b] == READY:
                self.ticks_left[b] -= 1
                if self.ticks_left[b] == 0:
                    self.state[b] = EXPIRED
                    expired.append(b)
        return expired

    def match(self, slot):
        ready = [b for b in (0, 1) if self.state[b] == READY and self.slot[b] == slot & 0xFFFF]
        if not ready:
            return None
        return max(ready, key=lambda b: self.completed[b])

    def later_slot_seen(self, slot):
        return any(self.state[b] in (FILLING, READY) and slot_later(self.slot[b], slot) for b in (0, 1))

    def status_word(self, b):
        ticks = self.ticks_left[b] if self.state[b] == READY else 0
        return (self.slot[b] | self.state[b] << 16 | int(self.in_use[b]) << 18 | ticks << 20
                | self.cces[b] << 24)


# RESULT RECORDS


@dataclass
class AttemptRecord:
    status: int
    multi: bool = False
    shadowed: bool = False
    path: int = 0
    rnti: int = 0
    dup_of: int = 0
    leaves: int = 0
    metric: int = 0
    e: int = 0
    n: int = 0
    cycles: int = 0
    # not in the record
    payload: np.ndarray = None
    a: int = 0
    rnti_value: int = 0

    def pack(self):
        raw = bytearray(ATTEMPT_BYTES)
        raw[0] = (self.status & 0xF) | int(self.multi) << 4 | int(self.shadowed) << 5
        raw[1] = (self.path & 7) | (self.rnti & 7) << 3
        raw[2] = self.dup_of
        raw[3] = self.leaves
        _put(raw, 4, 4, self.metric & ABS_MAX)
        _put(raw, 8, 2, self.e)
        _put(raw, 10, 2, self.n)
        _put(raw, 12, 2, min(self.cycles, 0xFFFF))
        return bytes(raw)


@dataclass
class Result:
    tag: int
    status: int
    mode: int
    attempts: list = field(default_factory=list)
    e: int = 0
    n: int = 0
    cycles: int = 0
    blocks: int = 0
    k: int = 0

    @property
    def hits(self):
        return [i for i, att in enumerate(self.attempts) if att.status == ATT["HIT"]]

    def counts(self):
        counts = [0] * ATT_STATUS_COUNT
        for att in self.attempts:
            counts[att.status] += 1
        return counts

    def pack(self):
        hits = self.hits
        raw = bytearray(HEADER_BYTES)
        _put(raw, 0, 4, self.tag)
        raw[4] = self.status & 7
        raw[5] = self.mode & 0xF
        raw[6] = len(self.attempts)
        raw[7] = len(hits)
        raw[8:8 + ATT_STATUS_COUNT] = bytes(self.counts())
        _put(raw, 20, 4, self.cycles)
        _put(raw, 24, 2, self.e)
        _put(raw, 26, 2, self.n)
        raw[28] = self.blocks
        _put(raw, 30, 2, self.k)
        body = b"".join(att.pack() for att in self.attempts)
        for index in hits:
            att = self.attempts[index]
            entry = bytearray(HIT_BYTES)
            entry[0] = index
            entry[1] = att.rnti
            _put(entry, 2, 2, att.a)
            _put(entry, 4, 4, att.metric & ABS_MAX)
            entry[8:] = pack_bits(att.payload)
            body += bytes(entry)
        return bytes(raw) + body

    def mask(self):
        """Byte mask of the packed record: 0 where a byte is a timing measurement."""
        length = HEADER_BYTES + ATTEMPT_BYTES * len(self.attempts) + HIT_BYTES * len(self.hits)
        mask = bytearray(b"\xff" * length)
        mask[20:24] = bytes(4)
        for i, att in enumerate(self.attempts):
            base = HEADER_BYTES + ATTEMPT_BYTES * i
            mask[base + 12:base + 14] = bytes(2)
            if att.status in (ATT["ABORTED"], ATT["WATCHDOG"]):
                mask[base + 3] = 0
        return bytes(mask)


def record_length(raw_header):
    return HEADER_BYTES + ATTEMPT_BYTES * raw_header[6] + HIT_BYTES * raw_header[7]


def unpack_result(raw):
    """Field view of a result record for mismatch reports."""
    raw = bytes(raw)
    out = {"tag": _u(raw, 0, 4), "status": raw[4], "mode": raw[5], "attempts": raw[6], "hits": raw[7],
           "count": list(raw[8:19]), "cycles": _u(raw, 20, 4), "e": _u(raw, 24, 2), "n": _u(raw, 26, 2),
           "blocks": raw[28], "k": _u(raw, 30, 2), "reserved": raw[19] | raw[29] << 8}
    records = []
    for i in range(raw[6]):
        r = raw[HEADER_BYTES + ATTEMPT_BYTES * i:HEADER_BYTES + ATTEMPT_BYTES * (i + 1)]
        if len(r) < ATTEMPT_BYTES:
            break  # a record longer than the expected one is cut to its length for the comparison
        records.append({"status": r[0] & 0xF, "multi": r[0] >> 4 & 1, "shadowed": r[0] >> 5 & 1, "flags_rsv": r[0] >> 6,
                        "path": r[1] & 7, "rnti": r[1] >> 3 & 7, "path_rsv": r[1] >> 6, "dup_of": r[2],
                        "leaves": r[3], "metric": _u(r, 4, 4), "e": _u(r, 8, 2), "n": _u(r, 10, 2),
                        "cycles": _u(r, 12, 2), "reserved": _u(r, 14, 2)})
    out["records"] = records
    hits = []
    base = HEADER_BYTES + ATTEMPT_BYTES * raw[6]
    for h in range(raw[7]):
        r = raw[base + HIT_BYTES * h:base + HIT_BYTES * (h + 1)]
        if len(r) < HIT_BYTES:
            break
        hits.append({"attempt": r[0], "rnti": r[1], "a": _u(r, 2, 2), "metric": _u(r, 4, 4), "payload": r[8:].hex()})
    out["hit_entries"] = hits
    return out


def compare_result(expected, got):
    """Differences between an expected Result and the bytes read back, CYCLES and timed LEAVES masked."""
    want = expected.pack()
    mask = expected.mask()
    got = bytes(got[:len(want)])
    if len(got) < len(want):
        return [f"record is {len(got)} bytes, expected {len(want)}"]
    bad = [i for i in range(len(want)) if (want[i] ^ got[i]) & mask[i]]
    if not bad:
        return []
    masked_want = bytes(w & m for w, m in zip(want, mask))
    masked_got = bytes(g & m for g, m in zip(got, mask))
    exp_view, got_view = unpack_result(masked_want), unpack_result(masked_got)
    diffs = [f"byte offsets {bad[:12]}{' ...' if len(bad) > 12 else ''}"]
    for key in ("tag", "status", "mode", "attempts", "hits", "count", "e", "n", "blocks", "k", "reserved"):
        if exp_view[key] != got_view[key]:
            diffs.append(f"header {key}: expected {exp_view[key]} got {got_view[key]}")
    for i, (x, y) in enumerate(zip(exp_view["records"], got_view["records"])):
        fields = {k: (x[k], y[k]) for k in x if x[k] != y[k]}
        if fields:
            diffs.append(f"attempt {i}: " + ", ".join(f"{k} expected {v[0]} got {v[1]}" for k, v in fields.items()))
    for h, (x, y) in enumerate(zip(exp_view["hit_entries"], got_view["hit_entries"])):
        fields = {k: (x[k], y[k]) for k in x if x[k] != y[k]}
        if fields:
            diffs.append(f"hit {h}: " + ", ".join(f"{k} expected {v[0]} got {v[1]}" for k, v in fields.items()))
    return diffs


# ATTEMPTS


@dataclass
class Config:
    metric_thr: int = 512
    erase_thr: int = 1
    norm_target: int = 8
    shadow_margin: int = 16

    def gate(self, e):
        return (self.metric_thr * e) >> 8


def pdcch_attempt_check(cand, bank_cces):
    al_code = cand.al_code & 7
    if al_code > 4:
        return False
    al = 1 << al_code
    if cand.a == 0 or cand.a > A_MAX_DCI:
        return False
    k = cand.a + 24
    if (cand.e if cand.e != 0 else CCE_LLRS * al) < k or cand.e > CCE_LLRS * al:
        return False
    if cand.n != 0 and (not is_power_of_two_in(cand.n, 32, 512) or cand.n < k):
        return False
    if cand.first_cce + al > CCES_PER_BANK or cand.first_cce + al > bank_cces:
        return False
    return True


@dataclass
class _RateCode:
    """Just enough of a code for rate recovery, when construction is not reached."""
    n: int
    k: int
    e: int
    rm_mode: int
    pattern: np.ndarray


def front_end(block, e, k, n, sequence, config):
    """Read-out, descrambling and rate recovery. Returns (prepare status or None, channel LLRs)."""
    read_status, llr = candidate_readout(block, e, config.erase_thr, config.norm_target)
    if int(read_status) == READ_ALL_ZERO:
        return ATT["ALL_ZERO"], None
    if int(read_status) == READ_ERASED:
        return ATT["ERASED"], None
    code = _RateCode(n=n, k=k, e=e, rm_mode=select_rm_mode(e, k, n), pattern=subblock_pattern(n))
    chan, nz = rate_recover(descramble(llr, sequence), code)
    if int(nz) < k:
        return ATT["ERASED"], None
    return None, chan


def decoded_record(code, chan, list_size, rntis, config):
    out = decode(chan, code, Attempt(list_size, tuple(rntis), gate=config.gate(code.e),
                                         shadow_margin=config.shadow_margin)).frame(0)
    return AttemptRecord(status=out["status"], multi=out["multi"], shadowed=out["shadowed"], path=out["path"],
                         rnti=out["rnti_idx"], leaves=out["leaves"], metric=out["abs_metric"], e=code.e, n=code.n,
                         payload=out["payload"], a=code.a)


def pdcch_attempt(cand, bank, desc, config):
    if not pdcch_attempt_check(cand, bank.cces):
        return AttemptRecord(status=ATT["MALFORMED"])
    al = cand.al
    k = cand.a + 24
    e = cand.e or CCE_LLRS * al
    n = cand.n or 1 << select_log2_n(e, k, 9)
    n_id, n_rnti = desc["scramble"][cand.scramble & 3]
    sequence = gold_sequence(pdcch_c_init(n_rnti, n_id), e)
    prepared, chan = front_end(bank.cce_block(cand.first_cce, al), e, k, n, sequence, config)
    if prepared is not None:
        return AttemptRecord(status=prepared, e=e, n=n)
    code = build_code(cand.a, e, MODE_PDCCH, n=n)
    rntis = desc["rntis"][:desc["rnti_count"]]
    record = decoded_record(code, chan, LIST_SIZES[desc["list"]], rntis, config)
    record.rnti_value = rntis[record.rnti]
    return record


def pbch_payload(bits, n_id_cell, l_max):
    """38.212 clauses 7.1.2 and 7.1.1 undone: decoded a_0..a_31 to the payload before interleaving."""
    g = PBCH_INTERLEAVER
    a = np.asarray(bits, dtype=np.int64).copy()
    v = 2 * a[g[7]] + a[g[8]]
    m = PBCH_A - 3 if l_max in (4, 8) else PBCH_A - 6
    plain = {g[10], g[7], g[8]} | ({g[11], g[12], g[13]} if l_max == 64 else set())
    sequence = gold_sequence(n_id_cell, PBCH_A, offset=int(v) * m)
    j = 0
    for i in range(PBCH_A):
        if i in plain:
            continue
        a[i] ^= sequence[j]
        j += 1

    out = np.zeros(PBCH_A, dtype=np.int64)
    j_sfn, j_ssb, j_other = 0, 11, 14
    a_bar = 24
    for i in range(PBCH_A):
        if 1 <= i <= 6 or a_bar <= i <= a_bar + 3:
            out[i] = a[g[j_sfn]]
            j_sfn += 1
        elif i == a_bar + 4:
            out[i] = a[g[10]]
        elif a_bar + 5 <= i <= a_bar + 7:
            out[i] = a[g[j_ssb]]
            j_ssb += 1
        else:
            out[i] = a[g[j_other]]
            j_other += 1
    return out


def pbch_attempt(desc, bank, config):
    first = desc["first_cce"]
    if first + PBCH_CCES > bank.cces:
        return AttemptRecord(status=ATT["MALFORMED"])
    k = PBCH_A + 24
    v = desc["ssb_index"] & (3 if desc["l_max"] == 4 else 7)
    sequence = gold_sequence(desc["n_id_cell"], PBCH_E, offset=v * PBCH_E)
    prepared, chan = front_end(bank.cce_block(first, PBCH_CCES), PBCH_E, k, PBCH_N, sequence, config)
    if prepared is not None:
        return AttemptRecord(status=prepared, e=PBCH_E, n=PBCH_N)
    code = build_code(PBCH_A, PBCH_E, MODE_PBCH, n=PBCH_N)
    record = decoded_record(code, chan, LIST_SIZES[desc["list"]], (0,), config)
    record.payload = pbch_payload(record.payload, desc["n_id_cell"], desc["l_max"])
    return record


# JOBS


def dedup(attempts):
    """Marks repeated hits DUPLICATE of the best member of their group, in place."""
    groups = {}
    for i, att in enumerate(attempts):
        if att.status == ATT["HIT"]:
            key = (att.a, tuple(int(b) for b in att.payload), att.rnti_value)
            groups.setdefault(key, []).append(i)
    for members in groups.values():
        best = members[0]
        for i in members[1:]:
            m_i, e_i = attempts[i].metric, attempts[i].e
            m_b, e_b = attempts[best].metric, attempts[best].e
            if m_i * e_b < m_b * e_i:
                best = i
        for i in members:
            if i != best:
                attempts[i].status = ATT["DUPLICATE"]
                attempts[i].dup_of = best


@dataclass
class Stop:
    """A job that ended before its last attempt: the deadline or CTRL.ABORT.

    Attempts from first_skipped on are SKIPPED, the attempt `aborted` (if any) is ABORTED and the others keep
    their outcome.
    """
    first_skipped: int
    aborted: int = None
    job_status: int = JOB_OK


def attempt_count(d):
    if d["mode"] == MODE_CODE_PDCCH:
        return d["cand_count"]
    if d["mode"] == MODE_CODE_PBCH:
        return 1
    return 0


def all_skipped(raw_desc, job_status):
    """Result of a decode job that ended before any attempt: STALE_SLOT, or ABORTED while waiting or fetching."""
    d = parse_descriptor(raw_desc)
    return Result(tag=d["tag"], status=job_status, mode=d["mode"],
                  attempts=[AttemptRecord(status=ATT["SKIPPED"]) for _ in range(attempt_count(d))])


def outcomes(raw_desc, raw_cands, bank, config):
    """Attempt records of a full run, before dedup."""
    d = parse_descriptor(raw_desc)
    if d["mode"] == MODE_CODE_PBCH:
        return [pbch_attempt(d, bank, config)]
    cands = [Candidate.unpack(raw_cands[CAND_BYTES * c:CAND_BYTES * (c + 1)]) for c in range(d["cand_count"])]
    return [pdcch_attempt(cand, bank, d, config) for cand in cands]


def decode_job(raw_desc, raw_cands, bank, config=None, stop=None, ring=0, full=None):
    """Expected result of a PDCCH or PBCH job that runs on `bank`.

    full may hold the records of outcomes() for the same inputs, to save recomputing them.
    """
    config = config or Config()
    d = parse_descriptor(raw_desc)
    status = job_check(d, ring)
    if status != JOB_OK:
        return Result(tag=d["tag"], status=status, mode=d["mode"])
    if full is None:
        full = outcomes(raw_desc, raw_cands, bank, config)
    attempts = [AttemptRecord(**{k: getattr(a, k) for k in a.__dataclass_fields__}) for a in full]
    job_status = JOB_OK
    if stop is not None:
        job_status = stop.job_status
        for i, att in enumerate(attempts):
            if i >= stop.first_skipped:
                attempts[i] = AttemptRecord(status=ATT["SKIPPED"])
            elif i == stop.aborted:
                attempts[i] = AttemptRecord(status=ATT["ABORTED"], e=att.e, n=att.n)
    dedup(attempts)
    return Result(tag=d["tag"], status=job_status, mode=d["mode"], attempts=attempts)


def legal_stop(full, stop):
    """Whether a stop is one the specification allows: after the aborted decode only prepared outcomes remain."""
    if stop.aborted is not None:
        if stop.aborted >= stop.first_skipped or full[stop.aborted].status not in DECODED:
            return False
        start = stop.aborted + 1
    else:
        start = stop.first_skipped
    return all(full[i].status in PREPARE_FINAL for i in range(start, stop.first_skipped))


def infer_stop(raw_got, job_status=JOB_OK):
    """The stop point that a read-back record shows, for checking it against the model."""
    view = unpack_result(raw_got)
    statuses = [r["status"] for r in view["records"]]
    aborted = [i for i, s in enumerate(statuses) if s == ATT["ABORTED"]]
    live = [i for i, s in enumerate(statuses) if s != ATT["SKIPPED"]]
    first_skipped = live[-1] + 1 if live else 0
    return Stop(first_skipped=first_skipped, aborted=aborted[0] if len(aborted) == 1 else None,
                job_status=job_status)


def empty_job(raw_desc, ring=0):
    """Expected result of a job that needs no bank: malformed or a PDCCH job without candidates."""
    d = parse_descriptor(raw_desc)
    status = job_check(d, ring)
    return Result(tag=d["tag"], status=status, mode=d["mode"])


def uci_job(raw_desc, payload_bytes):
    """Expected result and coded bits of a UCI job. The bits are None unless the status is OK."""
    d = parse_descriptor(raw_desc)
    status = job_check(d, 1)
    if status != JOB_OK:
        return Result(tag=d["tag"], status=status, mode=d["mode"]), None
    layout = uci_layout(d["a"], d["e"], d["n"])
    _, bits = encode_uci(unpack_bits(payload_bytes, d["a"]), d["e"], n=d["n"] or None)
    return Result(tag=d["tag"], status=JOB_OK, mode=d["mode"], e=layout.e, n=layout.n, blocks=layout.blocks,
                  k=layout.k), bits


def uci_beats(bits):
    """(tdata, tkeep) per beat of the UCI packet."""
    bits = np.asarray(bits, dtype=np.int64)
    words = []
    for b in range(0, len(bits), 32):
        chunk = bits[b:b + 32]
        data = sum(int(bit) << j for j, bit in enumerate(chunk))
        keep = (1 << ((len(chunk) + 7) // 8)) - 1
        words.append((data, keep))
    return words
