from dataclasses import dataclass, field

import numpy as np

from .construction import LEAF_FROZEN, MODE_NOCRC, MODE_PBCH, MODE_PDCCH
from .crc import crc24c_row, syndrome_seed

PM_MAX = 4095
ABS_MAX = (1 << 20) - 1
MAG_MAX = 127
KEY_INVALID = 1 << 20

STATUS = {"HIT": 0, "DUPLICATE": 1, "NO_HIT": 2, "EARLY_STOP": 3, "GATED": 4, "ALL_ZERO": 5, "ERASED": 6,
          "MALFORMED": 7, "SKIPPED": 8, "ABORTED": 9, "WATCHDOG": 10}
RUNNING = -1

# Leaf codewords x = u G4 per pattern p = 8u0 + 4u1 + 2u2 + u3
PATTERN_U = np.array([[(p >> (3 - i)) & 1 for i in range(4)] for p in range(16)], dtype=np.int64)
PATTERN_X = np.stack([PATTERN_U[:, 0] ^ PATTERN_U[:, 1] ^ PATTERN_U[:, 2] ^ PATTERN_U[:, 3],
                      PATTERN_U[:, 1] ^ PATTERN_U[:, 3], PATTERN_U[:, 2] ^ PATTERN_U[:, 3], PATTERN_U[:, 3]],
                     axis=1)


@dataclass
class Attempt:
    list_size: int = 8
    rnti: tuple = ()  # up to eight 16-bit values, index = RNTI index
    gate: object = ABS_MAX  # scalar or one per frame
    gate_stop: bool = True
    gate_stop_last_leaf: bool = False
    shadow: bool = True
    shadow_margin: object = 0  # PM_w - PM_q needed to shadow, scalar or one per frame


@dataclass
class Outcome:
    status: np.ndarray
    leaves: np.ndarray
    path: np.ndarray
    rnti_idx: np.ndarray
    multi: np.ndarray
    shadowed: np.ndarray
    abs_metric: np.ndarray
    payload: np.ndarray
    trace: list = field(default_factory=list)
    shadow_gap: object = None  # largest PM_w - PM_q over matching shadow paths, -1 when none

    def frame(self, b):
        return {"status": int(self.status[b]), "leaves": int(self.leaves[b]), "path": int(self.path[b]),
                "rnti_idx": int(self.rnti_idx[b]), "multi": bool(self.multi[b]), "shadowed": bool(self.shadowed[b]),
                "abs_metric": int(self.abs_metric[b]), "payload": self.payload[b].copy(),
                "trace": [{key: (value[b].copy() if isinstance(value, np.ndarray) else value)
                           for key, value in entry.items()} for entry in self.trace if entry["leaf"] < self.leaves[b]]}


def f_op(a, b):
    mag = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -mag, mag)


def g_op(a, b, beta):
    return np.clip(b + np.where(beta != 0, -a, a), -MAG_MAX, MAG_MAX)


def lowest_bit(mask):
    result = np.zeros(mask.shape, dtype=np.int64)
    for r in range(7, -1, -1):
        result = np.where((mask >> r) & 1, r, result)
    return result


def popcount8(mask):
    return sum((mask >> r) & 1 for r in range(8))


class _Decoder:

    def __init__(self, chan, code, att, trace):
        chan = np.asarray(chan, dtype=np.int64)
        if chan.ndim == 1:
            chan = chan[None, :]
        self.chan = chan
        self.code = code
        self.att = att
        self.want_trace = trace
        self.batch = chan.shape[0]
        self.paths = att.list_size
        b, l = self.batch, self.paths
        n = code.log2_n
        self.rows = np.arange(b)[:, None]
        self.identity = np.broadcast_to(np.arange(l), (b, l))

        self.llr = [None] * (n + 1)
        self.psum = [None] * (n + 1)
        self.llr_ptr = np.zeros((b, l, n + 1), dtype=np.int64)
        self.psum_ptr = np.zeros((b, l, n + 1), dtype=np.int64)

        self.pm = np.zeros((b, l), dtype=np.int64)
        self.active = np.zeros((b, l), dtype=bool)
        self.active[:, 0] = True
        self.offset = np.zeros(b, dtype=np.int64)

        self.crc = code.mode in (MODE_PDCCH, MODE_PBCH)
        self.unmasked_bits = 24 if code.mode == MODE_PBCH else 8
        ones_prefix = code.mode == MODE_PDCCH
        self.syndrome = np.full((b, l), syndrome_seed(code.a, ones_prefix), dtype=np.int64)
        if code.mode == MODE_PBCH:
            rntis = (0,)
        else:
            rntis = tuple(att.rnti)
        self.rnti = rntis
        self.alive = np.full((b, l), (1 << len(rntis)) - 1, dtype=np.int64)
        self.failed = np.zeros((b, l), dtype=bool)
        self.unmasked_ok = np.ones((b, l), dtype=bool)
        self.rows_a = [crc24c_row(code.a - 1 - i) for i in range(code.a)]

        self.gate = np.broadcast_to(np.asarray(att.gate, dtype=np.int64), (b,)).copy()
        self.status = np.full(b, RUNNING, dtype=np.int64)
        self.stop_path = np.zeros(b, dtype=np.int64)
        self.stop_rnti = np.zeros(b, dtype=np.int64)
        self.stop_abs = np.zeros(b, dtype=np.int64)
        self.stop_multi = np.zeros(b, dtype=bool)
        self.leaves_done = np.zeros(b, dtype=np.int64)
        self.hist_parent = []
        self.hist_pattern = []
        self.trace = []
        self.leaf = 0
        self.info_count = 0

    # TREE

    def read(self, s):
        if s == self.code.log2_n:
            return np.broadcast_to(self.chan[:, None, :], (self.batch, self.paths, self.chan.shape[1]))
        return self.llr[s][self.rows, self.llr_ptr[:, :, s]]

    def write(self, s, values):
        self.llr[s] = values
        self.llr_ptr[:, :, s] = self.identity

    def node(self, s):
        if s == 2:
            return self.leaf_update()
        half = 1 << (s - 1)

        src = self.read(s)
        self.write(s - 1, f_op(src[..., :half], src[..., half:]))
        left = self.node(s - 1)
        self.psum[s - 1] = left
        self.psum_ptr[:, :, s - 1] = self.identity

        src = self.read(s)
        beta = self.psum[s - 1][self.rows, self.psum_ptr[:, :, s - 1]]
        self.write(s - 1, g_op(src[..., :half], src[..., half:], beta))
        right = self.node(s - 1)

        left = self.psum[s - 1][self.rows, self.psum_ptr[:, :, s - 1]]
        return np.concatenate([left ^ right, right], axis=-1)

    # LEAF

    def leaf_update(self):
        code, q = self.code, self.leaf
        b, l = self.batch, self.paths
        llr = self.llr[2][self.rows, self.llr_ptr[:, :, 2]]
        sign = (llr < 0).astype(np.int64)
        mag = np.abs(llr)
        metric = (mag[:, :, None, :] * (PATTERN_X[None, None, :, :] ^ sign[:, :, None, :])).sum(axis=-1)
        frozen_bits = code.leaf_frozen_bits(q)
        is_frozen = code.leaf_class[q] == LEAF_FROZEN

        if is_frozen:
            parent = self.identity.copy()
            pattern = np.zeros((b, l), dtype=np.int64)
            self.pm = np.where(self.active, np.minimum(PM_MAX, self.pm + metric[:, :, 0]), self.pm)
        else:
            valid_pattern = ~(PATTERN_U[:, frozen_bits].any(axis=1))
            ext = np.minimum(PM_MAX, self.pm[:, :, None] + metric)
            valid = self.active[:, :, None] & valid_pattern[None, None, :]
            key = (ext << 7) | (np.arange(l)[None, :, None] << 4) | np.arange(16)[None, None, :]
            key = np.where(valid, key, KEY_INVALID).reshape(b, l * 16)
            ranked = np.sort(key, axis=1)[:, :l]
            survive = ranked < KEY_INVALID
            parent = np.where(survive, (ranked >> 4) & 7, 0)
            pattern = np.where(survive, ranked & 15, 0)
            self.pm = np.where(survive, ranked >> 7, 0)
            self.active = survive
            for name in ("syndrome", "alive", "failed", "unmasked_ok"):
                setattr(self, name, getattr(self, name)[self.rows, parent])
            self.llr_ptr = self.llr_ptr[self.rows, parent]
            self.psum_ptr = self.psum_ptr[self.rows, parent]
            for i in range(4):
                if not frozen_bits[i]:
                    self.crc_bit(PATTERN_U[pattern, i])

        self.hist_parent.append(parent)
        self.hist_pattern.append(pattern)

        big = np.iinfo(np.int64).max
        minimum = np.where(self.active, self.pm, big).min(axis=1)
        self.pm = np.where(self.active, self.pm - minimum[:, None], 0)
        self.offset = np.minimum(ABS_MAX, self.offset + minimum)

        running = self.status == RUNNING
        self.leaves_done[running] = q + 1
        last = q == code.leaves - 1
        unfailed = self.active & ~self.failed
        all_failed = ~unfailed.any(axis=1)
        absolute = np.minimum(ABS_MAX, self.pm + self.offset[:, None])
        best = np.where(unfailed, absolute, big).min(axis=1)
        gate_exceeded = best > self.gate

        if self.want_trace:
            self.trace.append({"leaf": q, "frozen": bool(is_frozen), "active": self.active.copy(),
                               "parent": parent.copy(), "pattern": pattern.copy(), "pm": self.pm.copy(),
                               "offset": self.offset.copy(), "failed": self.failed.copy(),
                               "alive": self.alive.copy()})

        stop_all = running & all_failed
        stop_gate = np.zeros(b, dtype=bool)
        if self.att.gate_stop and (not last or self.att.gate_stop_last_leaf):
            stop_gate = running & ~all_failed & gate_exceeded
        if (stop_all | stop_gate).any():
            rows = np.arange(b)
            winner = np.where(stop_gate, best_path(self.pm, unfailed), 0)
            mask = np.where(stop_gate, self.alive[rows, winner], 0)
            self.stop_path = np.where(stop_all | stop_gate, winner, self.stop_path)
            self.stop_rnti = np.where(stop_all | stop_gate, lowest_bit(mask), self.stop_rnti)
            self.stop_abs = np.where(stop_all | stop_gate, absolute[rows, winner], self.stop_abs)
            self.stop_multi = np.where(stop_gate, (unfailed.sum(axis=1) > 1) | (popcount8(mask) > 1),
                                       np.where(stop_all, False, self.stop_multi))
        self.status[stop_all] = STATUS["NO_HIT"] if last else STATUS["EARLY_STOP"]
        self.status[stop_gate] = STATUS["GATED"]

        self.leaf += 1
        return PATTERN_X[pattern]

    # CRC

    def crc_bit(self, bit):
        code = self.code
        index = code.crc_idx[self.info_count]
        self.info_count += 1
        if not self.crc:
            return
        if index < code.a:
            self.syndrome ^= np.where(bit == 1, self.rows_a[index], 0)
            return
        k = index - code.a
        expected = (self.syndrome >> (23 - k)) & 1
        mismatch = (bit ^ expected).astype(bool)
        if k < self.unmasked_bits:
            self.failed |= mismatch
            self.unmasked_ok &= ~mismatch
            self.alive = np.where(mismatch, 0, self.alive)
            return
        ones = sum(1 << r for r, value in enumerate(self.rnti) if (value >> (15 - (k - 8))) & 1)
        self.alive = np.where(mismatch, self.alive & ones, self.alive & ~ones & 0xFF)
        self.failed |= self.alive == 0

    # END OF ATTEMPT

    def decided_bits(self, path):
        """Info bits in decoding order of logical path `path` (one per frame) after the last leaf."""
        code = self.code
        cur = np.asarray(path, dtype=np.int64).copy()
        rows = np.arange(self.batch)
        u = np.zeros((self.batch, code.n), dtype=np.int64)
        for q in range(len(self.hist_pattern) - 1, -1, -1):
            u[:, 4 * q:4 * q + 4] = PATTERN_U[self.hist_pattern[q][rows, cur]]
            cur = self.hist_parent[q][rows, cur]
        return u[:, code.info_pos]

    def finish(self):
        code, b, l = self.code, self.batch, self.paths
        rows = np.arange(b)
        running = self.status == RUNNING
        unfailed = self.active & ~self.failed
        eligible = unfailed & (self.alive != 0) if self.crc else self.active.copy()
        winner = best_path(self.pm, eligible)
        has_winner = eligible.any(axis=1)
        absolute = np.minimum(ABS_MAX, self.pm + self.offset[:, None])
        win_abs = absolute[rows, winner]
        win_mask = self.alive[rows, winner]

        info = self.decided_bits(winner)
        natural = np.zeros((b, code.k), dtype=np.int64)
        natural[:, code.crc_idx] = info
        payload = natural[:, :code.a]

        shadowed = np.zeros(b, dtype=bool)
        shadow_gap = np.full(b, -1, dtype=np.int64)
        if self.crc:
            compare = code.crc_idx < code.a + 8
            win_pm = self.pm[rows, winner]
            for q in range(l):
                ahead = (self.pm[:, q] < win_pm) | ((self.pm[:, q] == win_pm) & (q < winner))
                candidate = ahead & self.active[:, q] & self.unmasked_ok[:, q] & (self.alive[:, q] == 0)
                if candidate.any():
                    other = self.decided_bits(np.full(b, q))
                    same = candidate & (other[:, compare] == info[:, compare]).all(axis=1)
                    margin = win_pm - self.pm[:, q]
                    shadow_gap = np.where(same, np.maximum(shadow_gap, margin), shadow_gap)
                    need = np.asarray(self.att.shadow_margin)
                    shadowed |= same & ((need <= 0) | (margin >= need))
        shadowed &= running & has_winner & self.att.shadow
        shadow_gap = np.where(running & has_winner, shadow_gap, -1)

        multi = ((unfailed.sum(axis=1) > 1) | (popcount8(win_mask) > 1)) & has_winner
        status = self.status.copy()
        final = running & has_winner
        status[final & shadowed] = STATUS["NO_HIT"]
        # a saturated winner has lost its order against the other unfailed paths
        saturated = self.pm[rows, winner] == PM_MAX
        status[final & ~shadowed & ~saturated & (win_abs <= self.gate)] = STATUS["HIT"]
        status[final & ~shadowed & (saturated | (win_abs > self.gate))] = STATUS["GATED"]
        status[running & ~has_winner] = STATUS["NO_HIT"]

        # path 0 stands in for the winner when there is none
        path = np.where(has_winner, winner, 0)
        rnti_idx = np.where(has_winner, lowest_bit(win_mask), 0)
        abs_metric = absolute[rows, path]
        stopped = ~running
        path = np.where(stopped, self.stop_path, path)
        rnti_idx = np.where(stopped, self.stop_rnti, rnti_idx)
        abs_metric = np.where(stopped, self.stop_abs, abs_metric)
        multi = np.where(stopped, self.stop_multi, multi)
        return Outcome(status=status, leaves=self.leaves_done, path=path, rnti_idx=rnti_idx, multi=multi,
                       shadowed=shadowed, abs_metric=abs_metric, payload=payload, trace=self.trace,
                       shadow_gap=shadow_gap)


def best_path(pm, eligible):
    """Eligible path with the smallest metric per frame, the lower index winning a tie; 0 when none is."""
    big = np.iinfo(np.int64).max
    return np.argmin(np.where(eligible, pm, big), axis=1)


def decode(chan, code, att, trace=False):
    """Fixed-point SCL decode of a batch of channel LLR vectors (signed values of 8-bit sign-magnitude words)."""
    decoder = _Decoder(chan, code, att, trace)
    decoder.node(code.log2_n)
    return decoder.finish()
