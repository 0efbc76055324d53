from dataclasses import dataclass, field

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

RELIABILITY = np.asarray(frozen_pos_table, dtype=np.int64)

LEAF_FROZEN = 0
LEAF_MIXED = 1
LEAF_INFO = 2

RM_REPEAT = 0
RM_PUNCTURE = 1
RM_SHORTEN = 2

MODE_PDCCH = 0
MODE_PBCH = 1
MODE_NOCRC = 2


def ceil_log2(value):
    return int(value - 1).bit_length()


def select_log2_n(e, k, n_max):
    log_e = ceil_log2(e)
    if 8 * e <= 9 * (1 << (log_e - 1)) and 16 * k < 9 * e:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, n_max), 5)


def select_rm_mode(e, k, n):
    if e >= n:
        return RM_REPEAT
    if 16 * k <= 7 * e:
        return RM_PUNCTURE
    return RM_SHORTEN


def subblock_pattern(n):
    return np.asarray(subblock_interleaving(np.arange(n)), dtype=np.int64)


def reliability_order(n):
    return RELIABILITY[RELIABILITY < n]


def row_weight(index):
    return 1 << bin(int(index)).count("1")


@dataclass
class Code:
    n: int
    k: int
    e: int
    a: int
    mode: int
    rm_mode: int
    frozen: np.ndarray  # bool per u index, PC bits included
    pc: np.ndarray  # bool per u index
    info_pos: np.ndarray  # non-frozen u indices, ascending
    crc_idx: np.ndarray  # natural CRC-chain index per info bit, decoding order
    leaf_class: np.ndarray
    pattern: np.ndarray = field(repr=False)  # sub-block interleaver J

    @property
    def log2_n(self):
        return self.n.bit_length() - 1

    @property
    def leaves(self):
        return self.n // 4

    def leaf_frozen_bits(self, q):
        return self.frozen[4 * q:4 * q + 4]


def frozen_set(n, k, e, n_pc=0, n_pc_wm=0):
    pattern = subblock_pattern(n)
    pre_frozen = np.zeros(n, dtype=bool)
    if e < n:
        if 16 * k <= 7 * e:
            pre_frozen[pattern[:n - e]] = True
            if 4 * e >= 3 * n:
                limit = -(-(3 * n - 2 * e) // 4)
            else:
                limit = -(-(9 * n - 4 * e) // 16)
            pre_frozen[:limit] = True
        else:
            pre_frozen[pattern[e:]] = True

    order = reliability_order(n)
    candidates = order[~pre_frozen[order]]
    if len(candidates) < k + n_pc:
        raise ValueError("code cannot carry K + n_PC bits")
    info_rel = candidates[len(candidates) - (k + n_pc):]  # ascending reliability

    frozen = np.ones(n, dtype=bool)
    frozen[info_rel] = False
    pc = np.zeros(n, dtype=bool)
    if n_pc:
        pc[info_rel[:n_pc - n_pc_wm]] = True
        if n_pc_wm:
            most_reliable = info_rel[n_pc:]
            weights = np.array([row_weight(i) for i in most_reliable])
            best = most_reliable[weights == weights.min()]
            pc[best[-1]] = True
    return frozen, pc, pattern


def leaf_classes(frozen_or_pc):
    groups = frozen_or_pc.reshape(-1, 4)
    classes = np.full(len(groups), LEAF_MIXED, dtype=np.int64)
    classes[groups.all(axis=1)] = LEAF_FROZEN
    classes[~groups.any(axis=1)] = LEAF_INFO
    return classes


def build_code(a, e, mode=MODE_PDCCH, n=None, k=None, uplink=False, n_pc=0, n_pc_wm=0):
    """Decode or encode construction. K = A + 24 for PDCCH and PBCH, K given for NOCRC and UCI."""
    if k is None:
        k = a + 24 if mode in (MODE_PDCCH, MODE_PBCH) else a
    if n is None:
        n = 1 << select_log2_n(e, k, 10 if uplink else 9)
    frozen, pc, pattern = frozen_set(n, k, e, n_pc, n_pc_wm)
    frozen_all = frozen | pc
    info_pos = np.flatnonzero(~frozen_all)
    if mode in (MODE_PDCCH, MODE_PBCH) and not uplink:
        crc_idx = polar_precode_interleave(k).astype(np.int64)
    else:
        crc_idx = np.arange(k, dtype=np.int64)
    return Code(n=n, k=k, e=e, a=a, mode=mode, rm_mode=select_rm_mode(e, k, n), frozen=frozen_all, pc=pc,
                info_pos=info_pos, crc_idx=crc_idx, leaf_class=leaf_classes(frozen_all), pattern=pattern)


def custom_code(n, info_pos, mode=MODE_NOCRC, a=None):
    """Decoder-core construction with a given information set, for codes no 38.212 rule yields."""
    frozen = np.ones(n, dtype=bool)
    frozen[np.asarray(info_pos)] = False
    k = int((~frozen).sum())
    if a is None:
        a = k if mode == MODE_NOCRC else k - 24
    crc_idx = np.arange(k, dtype=np.int64) if mode == MODE_NOCRC else polar_precode_interleave(k).astype(np.int64)
    return Code(n=n, k=k, e=n, a=a, mode=mode, rm_mode=RM_REPEAT, frozen=frozen, pc=np.zeros(n, dtype=bool),
                info_pos=np.flatnonzero(~frozen), crc_idx=crc_idx, leaf_class=leaf_classes(frozen),
                pattern=subblock_pattern(n))
