import numpy as np

from .encoder import encode_dci
from .frontend import CCE_LLRS, gold_sequence, pdcch_c_init
from .job import LlrPacket

PBCH_E = 864


def port_values(bits, rng, amplitude, sigma):
    """BPSK port LLRs of coded bits (positive means bit 0), rounded and clipped to 8 bits."""
    values = amplitude * (1 - 2 * np.asarray(bits, dtype=np.float64))
    if sigma:
        values = values + rng.normal(0.0, sigma, values.shape)
    return np.clip(np.round(values), -128, 127).astype(np.int64)


class SlotBuilder:
    """Port LLRs of one slot: background noise with DCIs and PBCH blocks placed on CCEs."""

    def __init__(self, rng, cces=128, background=8.0):
        self.rng = rng
        self.cces = cces
        self.llrs = np.clip(np.round(rng.normal(0.0, background, cces * CCE_LLRS)), -128, 127).astype(np.int64) \
            if background else np.zeros(cces * CCE_LLRS, dtype=np.int64)

    def place(self, first_cce, values):
        start = CCE_LLRS * first_cce
        self.llrs[start:start + len(values)] = values

    def dci(self, cand, payload, rnti, scramble_pair, amplitude=24.0, sigma=0.0):
        """Places a DCI for a candidate entry and returns its coded bits before scrambling."""
        e = cand.e or CCE_LLRS * cand.al
        _, bits = encode_dci(np.asarray(payload, dtype=np.int64), rnti, e, n=cand.n or None)
        n_id, n_rnti = scramble_pair
        sequence = gold_sequence(pdcch_c_init(n_rnti, n_id), e)
        self.place(cand.first_cce, port_values(bits ^ sequence, self.rng, amplitude, sigma))
        return bits

    def pbch(self, first_cce, coded, n_id_cell, ssb_index, l_max, amplitude=24.0, sigma=0.0, sequence=None):
        """Places 864 coded PBCH bits after the scrambling of 38.211 clause 7.3.3.1."""
        if sequence is None:
            v = ssb_index & (3 if l_max == 4 else 7)
            sequence = gold_sequence(n_id_cell, PBCH_E, offset=v * PBCH_E)
        self.place(first_cce, port_values(np.asarray(coded) ^ sequence, self.rng, amplitude, sigma))

    def zero(self, cce, count=1):
        self.llrs[CCE_LLRS * cce:CCE_LLRS * (cce + count)] = 0

    def noise(self, cce, count=1, sigma=8.0):
        values = np.round(self.rng.normal(0.0, sigma, count * CCE_LLRS))
        self.llrs[CCE_LLRS * cce:CCE_LLRS * (cce + count)] = np.clip(values, -128, 127)

    def packet(self, slot, beats=None, keep=None):
        """Packet of `beats` beats (the whole slot rounded up to a beat when None), zero past the slot."""
        if beats is None:
            beats = -(-len(self.llrs) // 8)
        llrs = np.zeros(8 * beats, dtype=np.int64)
        count = min(len(llrs), len(self.llrs))
        llrs[:count] = self.llrs[:count]
        if count < len(llrs):
            # beats past the bank's 1,728 carry noise so that a wrong store would show
            llrs[count:] = self.rng.integers(-128, 128, len(llrs) - count)
        return LlrPacket(slot=slot, llrs=llrs, keep=keep)


def random_payload(rng, a):
    return rng.integers(0, 2, a).astype(np.int64)

