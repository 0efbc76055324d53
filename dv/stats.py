import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent / "model"))

import kal_model as km  # noqa: E402
from kal_model.construction import build_code  # noqa: E402
from kal_model.float_scl import crc_select  # noqa: E402
from kal_model.frontend import READ_OK, attempt_channel  # noqa: E402
from kal_model.stimulus import float_recover  # noqa: E402

CCE_LLRS = 108
METRIC_THR = 384
ERASE_THR = 1
NORM_TARGET = 8
PORT_SCALE = 24.0  # port LLR per unit of received amplitude
RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
N_ID = 617
HIT = km.STATUS["HIT"]


def port_llrs(received):
    return np.clip(np.round(PORT_SCALE * received), -128, 127).astype(np.int64)


def fixed_decode(port, code, scramble, rntis, list_size=8, metric_thr=METRIC_THR):
    """Fixed-point attempts over port LLRs (B, AL, 108). Returns status and payload."""
    read_status, chan = attempt_channel(port, code, scramble, ERASE_THR, NORM_TARGET)
    gate = min((metric_thr * code.e) >> 8, (1 << 20) - 1)
    out = km.decode(chan, code, km.Attempt(list_size, rntis, gate=gate))
    status = np.where(read_status == READ_OK, out.status,
                      np.where(read_status == 1, km.STATUS["ALL_ZERO"], km.STATUS["ERASED"]))
    return status, out.payload, out.rnti_idx


# ACCURACY

def accuracy_point(rng, al, es_n0_db, frames, erased_cces, chunk, metric_thr, outcomes):
    a_len, rnti = 40, RNTIS[0]
    e = CCE_LLRS * al
    code = build_code(a_len, e)
    scramble = km.gold_sequence(km.pdcch_c_init(rnti, N_ID), e)
    sigma = np.sqrt(1.0 / 10 ** (es_n0_db / 10))
    errors_fixed = errors_float = 0
    for start in range(0, frames, chunk):
        count = min(chunk, frames - start)
        payload = rng.integers(0, 2, (count, a_len))
        bits = np.stack([km.encode_dci(p, rnti, e)[1] for p in payload]) ^ scramble
        received = (1 - 2 * bits) + rng.normal(0, sigma, bits.shape)
        if erased_cces:
            lost = np.zeros((count, al), dtype=bool)
            for row in lost:
                row[rng.choice(al, erased_cces, replace=False)] = True
            received = np.where(np.repeat(lost, CCE_LLRS, axis=1), 0.0, received)

        status, got, rnti_idx = fixed_decode(port_llrs(received).reshape(count, al, CCE_LLRS), code, scramble,
                                             (rnti,), metric_thr=metric_thr)
        wrong = ~((status == HIT) & (got == payload).all(axis=1) & (rnti_idx == 0))
        for value in status[wrong]:
            outcomes[int(value)] = outcomes.get(int(value), 0) + 1
        errors_fixed += int((~((status == HIT) & (got == payload).all(axis=1) & (rnti_idx == 0))).sum())

        chan = float_recover(received * (1 - 2 * scramble), code)
        info, pm = km.float_scl_decode(chan, code, 8)
        found, got_float, _ = crc_select(code, info, pm, [rnti])
        errors_float += int((~(found & (got_float == payload).all(axis=1))).sum())
    return errors_fixed / frames, errors_float / frames


def snr_at(points, bler, target=0.01):
    """Es/N0 where BLER crosses the target, interpolated in log BLER; None when not bracketed."""
    for i in range(len(points) - 1):
        b0, b1 = bler[i], bler[i + 1]
        if b0 >= target > b1:
            l0, l1 = np.log10(max(b0, 1e-9)), np.log10(max(b1, 1e-9))
            return points[i] + (np.log10(target) - l0) / (l1 - l0) * (points[i + 1] - points[i])
    return None


def accuracy(args):
    rng = np.random.default_rng(args.seed)
    sweeps = {2: np.arange(-2.5, 0.51, 0.5), 8: np.arange(-8.5, -5.49, 0.5)}
    cases = [(2, 0, 0.3), (8, 0, 0.3), (8, 2, 0.5)]
    failed = False
    for al, erased, limit in cases:
        points = sweeps[al] + (1.5 if erased else 0.0)
        fixed, floating = [], []
        print(f"AL {al}, {erased} of {al} CCEs erased, {args.frames} frames per point")
        for point in points:
            start = time.time()
            outcomes = {}
            bler_fixed, bler_float = accuracy_point(rng, al, point, args.frames, erased, args.chunk,
                                                    args.metric_thr, outcomes)
            fixed.append(bler_fixed)
            floating.append(bler_float)
            names = {value: name for name, value in km.STATUS.items()}
            detail = ", ".join(f"{names[key]} {count}" for key, count in sorted(outcomes.items()))
            print(f"  Es/N0 {point:5.1f} dB  BLER fixed {bler_fixed:.4f}  float {bler_float:.4f}"
                  f"  ({time.time() - start:.0f} s)  fixed errors: {detail or 'none'}", flush=True)
        at_fixed, at_float = snr_at(points, fixed), snr_at(points, floating)
        if at_fixed is None or at_float is None:
            print("  1% BLER not bracketed by the sweep")
            failed = True
            continue
        gap = at_fixed - at_float
        verdict = "meets" if gap <= limit else "misses"
        print(f"  1% BLER at {at_fixed:.2f} dB fixed, {at_float:.2f} dB float, gap {gap:.2f} dB, {verdict} {limit} dB")
        failed |= gap > limit
    return 1 if failed else 0


# FALSE DETECTION

def false_detection(args):
    rng = np.random.default_rng(args.seed)
    categories = ("noise", "all-zero", "saturated", "wrong-rnti", "near-rnti", "sparse")
    per_category = args.attempts // len(categories)
    false_passes = 0
    total = 0
    for category in categories:
        done = 0
        passes = 0
        while done < per_category:
            al = int(rng.choice([1, 2, 4, 8, 16]))
            a_len = int(rng.integers(12, 141)) if al > 1 else int(rng.integers(12, 60))
            e = CCE_LLRS * al
            code = build_code(a_len, e)
            count = min(args.chunk, per_category - done)
            n_rnti = int(rng.integers(0, 1 << 16))
            scramble = km.gold_sequence(km.pdcch_c_init(n_rnti, N_ID), e)
            rntis = tuple(int(r) for r in rng.choice(1 << 16, 8, replace=False))
            shape = (count, al, CCE_LLRS)

            if category == "noise":
                port = np.clip(np.round(rng.normal(0, 30, shape)), -128, 127).astype(np.int64)
            elif category == "all-zero":
                port = np.zeros(shape, dtype=np.int64)
            elif category == "saturated":
                port = rng.choice([-128, 127], shape)
            elif category == "sparse":
                port = np.where(rng.random(shape) < rng.uniform(0.02, 0.6),
                                rng.choice([-127, -40, 40, 127], shape), 0)
            else:
                if category == "wrong-rnti":
                    sent = int(rng.integers(0, 1 << 16))
                    while sent in rntis:
                        sent = int(rng.integers(0, 1 << 16))
                else:
                    # another terminal's RNTI one to three low bits away from a listed one
                    sent = rntis[int(rng.integers(0, 8))] ^ int(rng.integers(1, 8))
                    while sent in rntis:
                        sent ^= 1 << int(rng.integers(0, 3))
                payload = rng.integers(0, 2, (count, a_len))
                bits = np.stack([km.encode_dci(p, sent, e)[1] for p in payload]) ^ scramble
                sigma = rng.uniform(0.05, 1.2)
                received = (1 - 2 * bits) + rng.normal(0, sigma, bits.shape)
                port = port_llrs(received).reshape(shape)

            status, _, rnti_idx = fixed_decode(port, code, scramble, rntis)
            for index in np.flatnonzero(status == HIT):
                print(f"  false pass: {category} attempt {done + index} AL {al} A {a_len} "
                      f"RNTI index {rnti_idx[index]} seed {args.seed}")
                passes += 1
            done += count
        print(f"{category}: {done} attempts, {passes} false passes", flush=True)
        false_passes += passes
        total += done
    print(f"total: {total} attempts, {false_passes} false passes (target at most 1 in 50,000)")
    return 1 if false_passes * 50000 > max(total, 1) else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("accuracy")
    run.add_argument("--frames", type=int, default=20000)
    run.add_argument("--chunk", type=int, default=2000)
    run.add_argument("--seed", type=int, default=1)
    run.add_argument("--metric-thr", type=int, default=METRIC_THR)
    run = sub.add_parser("false-detection")
    run.add_argument("--attempts", type=int, default=50000)
    run.add_argument("--chunk", type=int, default=500)
    run.add_argument("--seed", type=int, default=2)
    args = parser.parse_args()
    return accuracy(args) if args.command == "accuracy" else false_detection(args)


if __name__ == "__main__":
    sys.exit(main())
