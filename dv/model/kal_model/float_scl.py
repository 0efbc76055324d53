import numpy as np

from .crc import crc_bits


def _f(a, b):
    return (1 - 2 * (a < 0)) * (1 - 2 * (b < 0)) * np.minimum(np.abs(a), np.abs(b))


class _FloatDecoder:

    def __init__(self, chan, code, list_size):
        self.chan = np.asarray(chan, dtype=np.float64)
        if self.chan.ndim == 1:
            self.chan = self.chan[None, :]
        self.code = code
        self.batch = self.chan.shape[0]
        self.paths = list_size
        b, l = self.batch, self.paths
        n = code.log2_n
        self.rows = np.arange(b)[:, None]
        self.identity = np.broadcast_to(np.arange(l), (b, l))
        self.llr = [None] * (n + 1)
        self.psum = [None] * (n + 1)
        self.llr_ptr = np.zeros((b, l, n + 1), dtype=np.int64)
        self.psum_ptr = np.zeros((b, l, n + 1), dtype=np.int64)
        self.pm = np.full((b, l), np.inf)
        self.pm[:, 0] = 0.0
        self.hist_parent = []
        self.hist_bit = []
        self.index = 0

    def read(self, s):
        if s == self.code.log2_n:
            return np.broadcast_to(self.chan[:, None, :], (self.batch, self.paths, self.chan.shape[1]))
        return self.llr[s][self.rows, self.llr_ptr[:, :, s]]

    def node(self, s):
        if s == 0:
            return self.bit(self.read(0)[:, :, 0])[:, :, None]
        half = 1 << (s - 1)
        src = self.read(s)
        self.llr[s - 1] = _f(src[..., :half], src[..., half:])
        self.llr_ptr[:, :, s - 1] = self.identity
        left = self.node(s - 1)
        self.psum[s - 1] = left
        self.psum_ptr[:, :, s - 1] = self.identity

        src = self.read(s)
        beta = self.psum[s - 1][self.rows, self.psum_ptr[:, :, s - 1]]
        self.llr[s - 1] = src[..., half:] + (1 - 2 * beta) * src[..., :half]
        self.llr_ptr[:, :, s - 1] = self.identity
        right = self.node(s - 1)
        left = self.psum[s - 1][self.rows, self.psum_ptr[:, :, s - 1]]
        return np.concatenate([left ^ right, right], axis=-1)

    def bit(self, llr):
        b, l = self.batch, self.paths
        if self.code.frozen[self.index]:
            self.pm = self.pm + np.where(llr < 0, np.abs(llr), 0.0)
            parent = self.identity.copy()
            decided = np.zeros((b, l), dtype=np.int64)
        else:
            cost0 = self.pm + np.where(llr < 0, np.abs(llr), 0.0)
            cost1 = self.pm + np.where(llr >= 0, np.abs(llr), 0.0)
            costs = np.stack([cost0, cost1], axis=2).reshape(b, 2 * l)
            order = np.argsort(costs, axis=1, kind="stable")[:, :l]
            parent = order // 2
            decided = order % 2
            self.pm = np.take_along_axis(costs, order, axis=1)
            self.llr_ptr = self.llr_ptr[self.rows, parent]
            self.psum_ptr = self.psum_ptr[self.rows, parent]
        self.hist_parent.append(parent)
        self.hist_bit.append(decided)
        self.index += 1
        return decided

    def paths_info(self):
        code = self.code
        b, l = self.batch, self.paths
        cur = np.broadcast_to(np.arange(l), (b, l)).copy()
        u = np.zeros((b, l, code.n), dtype=np.int64)
        for i in range(code.n - 1, -1, -1):
            u[:, :, i] = np.take_along_axis(self.hist_bit[i], cur, axis=1)
            cur = np.take_along_axis(self.hist_parent[i], cur, axis=1)
        return u[:, :, code.info_pos]


def float_scl_decode(chan, code, list_size):
    """Min-sum CA-SCL on float LLRs. Returns info bits in decoding order (B, L, K), paths best first, and their metrics."""
    decoder = _FloatDecoder(chan, code, list_size)
    decoder.node(code.log2_n)
    return decoder.paths_info(), decoder.pm


def crc_select(code, info, pm, rntis, ones_prefix=True):
    """Best-metric path whose CRC passes with any RNTI. Returns (found, payload, RNTI index)."""
    b, l, _ = info.shape
    natural = np.zeros(info.shape[:2] + (code.k,), dtype=np.int64)
    natural[:, :, code.crc_idx] = info
    found = np.zeros(b, dtype=bool)
    payload = np.zeros((b, code.a), dtype=np.int64)
    rnti_idx = np.full(b, -1, dtype=np.int64)
    prefix = np.ones(24, dtype=np.int64) if ones_prefix else np.zeros(0, dtype=np.int64)
    for frame in range(b):
        for path in range(l):
            if not np.isfinite(pm[frame, path]):
                continue
            bits = natural[frame, path]
            parity = crc_bits(np.concatenate([prefix, bits[:code.a]]), "24C") ^ bits[code.a:]
            if parity[:8].any():
                continue
            value = int("".join(str(v) for v in parity[8:]), 2)
            if value in rntis:
                found[frame] = True
                payload[frame] = bits[:code.a]
                rnti_idx[frame] = rntis.index(value)
                break
        if found[frame]:
            continue
    return found, payload, rnti_idx
