import numpy as np

from .construction import RM_PUNCTURE, RM_REPEAT, RM_SHORTEN, build_code
from .crc import dci_crc_attach
from .encoder import encode_dci, place_bits, polar_encode
from .frontend import descramble, gold_sequence, pdcch_c_init, rate_recover

SHORTENED_FLOAT = 1e3


def float_recover(received, code):
    """Float rate recovery (unsaturated repetition sum) of descrambled soft values."""
    received = np.asarray(received, dtype=np.float64)
    n, e = code.n, code.e
    y = np.zeros(received.shape[:-1] + (n,))
    if code.rm_mode == RM_REPEAT:
        for j in range(e):
            y[..., j % n] += received[..., j]
    elif code.rm_mode == RM_PUNCTURE:
        y[..., n - e:] = received
    else:
        y[..., :e] = received
        y[..., e:] = SHORTENED_FLOAT
    chan = np.zeros_like(y)
    chan[..., code.pattern] = y
    return chan


def dci_frames(rng, payloads, rnti, e, sigma, scale=8.0, n_id=41, n_rnti=0, erase=None):
    """QPSK/AWGN frames (per-dimension noise sigma, unit amplitude) through scrambling and the read-out limits.

    Returns the code, the fixed-point channel LLRs, the float channel LLRs and the nonzero counts.
    `erase` is a boolean mask over the E LLRs that are read out as zero (erased CCEs).
    """
    payloads = np.atleast_2d(payloads)
    code = build_code(payloads.shape[1], e)
    bits = np.stack([encode_dci(p, rnti, e)[1] for p in payloads])
    scramble = gold_sequence(pdcch_c_init(n_rnti, n_id), e)
    received = (1 - 2 * (bits ^ scramble)) + rng.normal(0, sigma, bits.shape)
    if erase is not None:
        received = np.where(erase, 0.0, received)
    llr = np.clip(np.round(scale * received), -31, 31).astype(np.int64)
    fixed, nz = rate_recover(descramble(llr, scramble), code)
    floating = float_recover(received * (1 - 2 * scramble), code)
    return code, fixed, floating, nz


def codeword(code, payload, rnti):
    return polar_encode(place_bits(code, dci_crc_attach(payload, rnti)))


def near_pair_channel(code, payload, rnti_sent, rnti_other, strong=40, weak=3):
    """Channel LLRs that favour the codeword of rnti_sent only slightly over the one of rnti_other."""
    first = codeword(code, payload, rnti_sent)
    second = codeword(code, payload, rnti_other)
    magnitude = np.where(first == second, strong, weak)
    return np.where(first == 1, -magnitude, magnitude)


def noise_channel(rng, code, frames, spread=8.0):
    llr = np.clip(np.round(rng.normal(0, spread, (frames, code.e))), -31, 31).astype(np.int64)
    return rate_recover(llr, code)[0]
