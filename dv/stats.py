import argparse
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent / "model"))

import kal_model as km  # noqa: E402
from kal_model.construction import build_code  # noqa: E402
from kal_model.float_scl import crc_select  # noqa: E402
from kal_model.frontend import READ_OK, attempt_channel  # noqa: E402
from kal_model.scl import ABS_MAX  # noqa: E402
from kal_model.stimulus import float_recover  # noqa: E402

CCE_LLRS = 108
METRIC_THR = 512
SHADOW_MARGIN = 16
ERASE_THR = 1
NORM_TARGET = 8
PORT_SCALE = 24.0  # port LLR per unit of received amplitude
RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
N_ID = 617
HIT = km.STATUS["HIT"]
NAMES = {value: name for name, value in km.STATUS.items()}
CATEGORIES = ("noise", "all-zero", "saturated", "wrong-rnti", "near-rnti", "sparse")


def port_llrs(received):
    return np.clip(np.round(PORT_SCALE * received), -128, 127).astype(np.int64)


def decoder_settings(args):
    return {"metric_thr": args.metric_thr, "norm_target": args.norm_target, "gate": not args.no_gate,
            "shadow": not args.no_shadow, "shadow_margin": args.shadow_margin, "shadow_scale": args.shadow_scale}


def shadow_need(settings, e):
    if settings["shadow_scale"]:
        return (settings["shadow_scale"] * e) >> 8
    return settings["shadow_margin"]


def fixed_decode(port, code, scramble, rntis, settings, list_size=8):
    """Fixed-point attempts over port LLRs (B, AL, 108). Returns the read-out status and the decoder outcome."""
    read_status, chan = attempt_channel(port, code, scramble, ERASE_THR, settings["norm_target"])
    gate = min((settings["metric_thr"] * code.e) >> 8, ABS_MAX) if settings["gate"] else ABS_MAX
    out = km.decode(chan, code, km.Attempt(list_size, rntis, gate=gate, shadow=settings["shadow"],
                                           shadow_margin=shadow_need(settings, code.e)))
    status = np.where(read_status == READ_OK, out.status,
                      np.where(read_status == 1, km.STATUS["ALL_ZERO"], km.STATUS["ERASED"]))
    return status, out


def rule_pass(abs_metric, gap, e, metric_thr, margin, scale):
    """Pass decision of a winner under a gate and shadow rule, from a run with both disabled."""
    need = (scale * e) >> 8 if scale else margin
    shadowed = (gap >= 0) & ((need <= 0) | (gap >= need))
    return ~shadowed & (abs_metric <= ((metric_thr * e) >> 8))


# ACCURACY

def accuracy_point(task):
    al, erased, es_n0_db, frames, chunk, seed, settings = task
    rng = np.random.default_rng([seed, al, erased, int(round(es_n0_db * 100)) + 10000])
    a_len, rnti = 40, RNTIS[0]
    e = CCE_LLRS * al
    code = build_code(a_len, e)
    scramble = km.gold_sequence(km.pdcch_c_init(rnti, N_ID), e)
    sigma = np.sqrt(1.0 / 10 ** (es_n0_db / 10))
    record = {name: [] for name in ("status", "correct", "abs", "gap", "shadowed", "float_ok")}
    start_time = time.time()
    for start in range(0, frames, chunk):
        count = min(chunk, frames - start)
        payload = rng.integers(0, 2, (count, a_len))
        bits = np.stack([km.encode_dci(p, rnti, e)[1] for p in payload]) ^ scramble
        received = (1 - 2 * bits) + rng.normal(0, sigma, bits.shape)
        if erased:
            lost = np.zeros((count, al), dtype=bool)
            for row in lost:
                row[rng.choice(al, erased, replace=False)] = True
            received = np.where(np.repeat(lost, CCE_LLRS, axis=1), 0.0, received)

        status, out = fixed_decode(port_llrs(received).reshape(count, al, CCE_LLRS), code, scramble, (rnti,),
                                   settings)
        record["status"].append(status)
        record["correct"].append((out.payload == payload).all(axis=1) & (out.rnti_idx == 0))
        record["abs"].append(out.abs_metric)
        record["gap"].append(out.shadow_gap)
        record["shadowed"].append(out.shadowed)

        chan = float_recover(received * (1 - 2 * scramble), code)
        info, pm = km.float_scl_decode(chan, code, 8)
        found, got_float, _ = crc_select(code, info, pm, [rnti])
        record["float_ok"].append(found & (got_float == payload).all(axis=1))
    record = {name: np.concatenate(value) for name, value in record.items()}
    record["seconds"] = time.time() - start_time
    return record


def error_detail(record):
    status, shadowed = record["status"], record["shadowed"]
    wrong = ~((status == HIT) & record["correct"])
    counts = {}
    for value, flag in zip(status[wrong], shadowed[wrong]):
        name = "SHADOWED" if flag else ("WRONG_HIT" if value == HIT else NAMES[int(value)])
        counts[name] = counts.get(name, 0) + 1
    return wrong.mean(), counts


def rule_detail(record, e, metric_thr, margin, scale):
    """BLER and error split under a rule, from a run with gate and shadow disabled."""
    status = record["status"]
    winner = status == HIT
    need = (scale * e) >> 8 if scale else margin
    shadowed = winner & (record["gap"] >= 0) & ((need <= 0) | (record["gap"] >= need))
    gated = winner & ~shadowed & (record["abs"] > ((metric_thr * e) >> 8))
    ok = winner & ~shadowed & ~gated & record["correct"]
    counts = {"NO_HIT": int((~winner).sum()), "SHADOWED": int(shadowed.sum()), "GATED": int(gated.sum()),
              "WRONG_HIT": int((winner & ~shadowed & ~gated & ~record["correct"]).sum())}
    return 1 - ok.mean(), {key: value for key, value in counts.items() if value}


def snr_at(points, bler, target=0.01):
    """Es/N0 where BLER crosses the target, interpolated in log BLER; None when not bracketed."""
    for i in range(len(points) - 1):
        b0, b1 = bler[i], bler[i + 1]
        if b0 >= target > b1:
            l0, l1 = np.log10(max(b0, 1e-9)), np.log10(max(b1, 1e-9))
            return points[i] + (np.log10(target) - l0) / (l1 - l0) * (points[i + 1] - points[i])
    return None


def gap_line(points, fixed, floating, limit):
    at_fixed, at_float = snr_at(points, fixed), snr_at(points, floating)
    if at_fixed is None or at_float is None:
        return None, "1% BLER not bracketed by the sweep"
    gap = at_fixed - at_float
    verdict = "meets" if gap <= limit else "misses"
    return gap, f"1% BLER at {at_fixed:.2f} dB fixed, {at_float:.2f} dB float, gap {gap:.2f} dB, {verdict} {limit} dB"


def accuracy(args):
    settings = decoder_settings(args)
    sweeps = {2: np.arange(-2.5, 0.51, 0.5), 8: np.arange(-8.5, -5.49, 0.5)}
    cases = {"2": (2, 0, 0.3), "8": (8, 0, 0.3), "8e": (8, 2, 0.5)}
    chosen = [cases[name] for name in args.cases.split(",")]
    if args.points_2:
        sweeps[2] = np.array(args.points_2)
    if args.points_8:
        sweeps[8] = np.array(args.points_8)
    scans = [(thr, margin, 0) for thr in args.scan_thr for margin in args.scan_margin]
    scans += [(thr, 0, scale) for thr in args.scan_thr for scale in args.scan_scale]
    if scans and (settings["gate"] or settings["shadow"]):
        print("scans need --no-gate and --no-shadow")
        return 1

    tasks = []
    for al, erased, _ in chosen:
        for point in sweeps[al] + (1.5 if erased else 0.0):
            tasks.append((al, erased, float(point), args.frames, args.chunk, args.seed, settings))
    with Pool(args.jobs) as pool:
        records = pool.map(accuracy_point, tasks, chunksize=1)
    results = dict(zip([(task[0], task[1], task[2]) for task in tasks], records))

    print(f"settings {settings}, seed {args.seed}, {args.frames} frames per point")
    failed = False
    for al, erased, limit in chosen:
        points = [float(point) for point in sweeps[al] + (1.5 if erased else 0.0)]
        rows = [results[(al, erased, point)] for point in points]
        floating = [1 - row["float_ok"].mean() for row in rows]
        print(f"AL {al}, {erased} of {al} CCEs erased")
        fixed = []
        for point, row, bler_float in zip(points, rows, floating):
            bler_fixed, counts = error_detail(row)
            fixed.append(bler_fixed)
            detail = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
            print(f"  Es/N0 {point:5.1f} dB  BLER fixed {bler_fixed:.4f}  float {bler_float:.4f}"
                  f"  ({row['seconds']:.0f} s)  fixed errors: {detail or 'none'}")
        gap, line = gap_line(points, fixed, floating, limit)
        print("  " + line)
        failed |= gap is None or gap > limit

        e = CCE_LLRS * al
        for thr, margin, scale in scans:
            split = [rule_detail(row, e, thr, margin, scale) for row in rows]
            rule = f"METRIC_THR {thr}, " + (f"shadow scale {scale}" if scale else f"shadow margin {margin}")
            gap, line = gap_line(points, [value for value, _ in split], floating, limit)
            print(f"  rule {rule}: " + line)
            for point, (value, counts) in zip(points, split):
                detail = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
                print(f"    Es/N0 {point:5.1f} dB  BLER {value:.4f}  errors: {detail or 'none'}")
    if args.gaps:
        for al, erased, _ in chosen:
            for point in sweeps[al] + (1.5 if erased else 0.0):
                row = results[(al, erased, float(point))]
                edges = [0, 1, 2, 4, 8, 16, 32, 64, 128, 256, 512, 4096]
                for name, pick in (("correct", row["correct"]), ("wrong", ~row["correct"])):
                    found = row["gap"][(row["status"] == HIT) & (row["gap"] >= 0) & pick]
                    counts = np.histogram(found, edges)[0]
                    bins = ", ".join(f"{low}-{high - 1}: {count}" for low, high, count in
                                     zip(edges[:-1], edges[1:], counts) if count)
                    print(f"  shadow gaps AL {al} erased {erased} Es/N0 {point:5.1f} {name} winner: {bins or 'none'}")
    return 1 if failed else 0


# FALSE DETECTION

def false_chunk(category, chunk_index, chunk, seed, near_bits):
    """Stimulus of one chunk of attempts. Every chunk draws from its own seed and always draws a whole chunk, so an
    attempt is found again from the seed, category, chunk size and attempt number alone."""
    rng = np.random.default_rng([seed, CATEGORIES.index(category), chunk_index])
    al = int(rng.choice([1, 2, 4, 8, 16]))
    a_len = int(rng.integers(12, 141)) if al > 1 else int(rng.integers(12, 60))
    e = CCE_LLRS * al
    n_rnti = int(rng.integers(0, 1 << 16))
    rntis = tuple(int(r) for r in rng.choice(1 << 16, 8, replace=False))
    shape = (chunk, al, CCE_LLRS)
    stimulus = {"al": al, "a": a_len, "e": e, "n_rnti": n_rnti, "rntis": rntis, "sent": -1, "sigma": 0.0,
                "density": 0.0}

    if category == "noise":
        port = np.clip(np.round(rng.normal(0, 30, shape)), -128, 127).astype(np.int64)
    elif category == "all-zero":
        port = np.zeros(shape, dtype=np.int64)
    elif category == "saturated":
        port = rng.choice([-128, 127], shape)
    elif category == "sparse":
        stimulus["density"] = rng.uniform(0.02, 0.6)
        port = np.where(rng.random(shape) < stimulus["density"], rng.choice([-127, -40, 40, 127], shape), 0)
    else:
        if category == "wrong-rnti":
            sent = int(rng.integers(0, 1 << 16))
            while sent in rntis:
                sent = int(rng.integers(0, 1 << 16))
        else:
            # another terminal's RNTI a few low bits away from a listed one, or one bit anywhere (near_bits 0)
            if near_bits:
                sent = rntis[int(rng.integers(0, 8))] ^ int(rng.integers(1, 1 << near_bits))
            else:
                sent = rntis[int(rng.integers(0, 8))] ^ (1 << int(rng.integers(0, 16)))
            while sent in rntis:
                sent ^= 1 << int(rng.integers(0, near_bits or 16))
        scramble = km.gold_sequence(km.pdcch_c_init(n_rnti, N_ID), e)
        payload = rng.integers(0, 2, (chunk, a_len))
        bits = np.stack([km.encode_dci(p, sent, e)[1] for p in payload]) ^ scramble
        stimulus["sigma"] = rng.uniform(0.05, 1.2)
        received = (1 - 2 * bits) + rng.normal(0, stimulus["sigma"], bits.shape)
        port = port_llrs(received).reshape(shape)
        stimulus["sent"] = sent
    return port, stimulus


def false_task(task):
    category, chunk_index, count, chunk, seed, near_bits, settings = task
    port, stimulus = false_chunk(category, chunk_index, chunk, seed, near_bits)
    code = build_code(stimulus["a"], stimulus["e"])
    scramble = km.gold_sequence(km.pdcch_c_init(stimulus["n_rnti"], N_ID), stimulus["e"])
    status, out = fixed_decode(port[:count], code, scramble, stimulus["rntis"], settings)
    statuses = {}
    for value in status:
        statuses[NAMES[int(value)]] = statuses.get(NAMES[int(value)], 0) + 1
    passes = []
    for index in np.flatnonzero(status == HIT):
        passes.append(dict(stimulus, category=category, attempt=chunk_index * chunk + int(index),
                           rnti_idx=int(out.rnti_idx[index]), abs=int(out.abs_metric[index]),
                           gap=int(out.shadow_gap[index]), payload=out.payload[index].tolist()))
    return category, count, passes, int(out.shadowed[:count].sum()), statuses


def pass_line(entry, args):
    listed = " ".join(f"{rnti:#06x}" for rnti in entry["rntis"])
    sent = f"{entry['sent']:#06x}" if entry["sent"] >= 0 else "none"
    payload = "".join(str(bit) for bit in entry["payload"])
    return (f"  false pass: {entry['category']} attempt {entry['attempt']} AL {entry['al']} A {entry['a']}"
            f" n_RNTI {entry['n_rnti']:#06x} RNTIs {listed} hit index {entry['rnti_idx']} sent {sent}"
            f" sigma {entry['sigma']:.3f} density {entry['density']:.3f} metric {entry['abs']}"
            f" shadow gap {entry['gap']} payload {payload}\n"
            f"    replay: python dv/stats.py false-detection {replay_flags(args)}"
            f" --replay {entry['category']}:{entry['attempt']}")


def replay_flags(args):
    flags = [f"--seed {args.seed}", f"--chunk {args.chunk}", f"--near-bits {args.near_bits}",
             f"--metric-thr {args.metric_thr}", f"--norm-target {args.norm_target}",
             f"--shadow-margin {args.shadow_margin}", f"--shadow-scale {args.shadow_scale}"]
    flags += ["--no-gate"] * args.no_gate + ["--no-shadow"] * args.no_shadow
    return " ".join(flags)


def false_replay(args, settings):
    """Decode one attempt again and write its port LLRs, (AL, 108) int8, to --save."""
    category, _, attempt = args.replay.partition(":")
    if category not in CATEGORIES or not attempt.isdigit():
        print(f"--replay needs CATEGORY:ATTEMPT with a category of {', '.join(CATEGORIES)}")
        return 1
    chunk_index, index = divmod(int(attempt), args.chunk)
    port, stimulus = false_chunk(category, chunk_index, args.chunk, args.seed, args.near_bits)
    code = build_code(stimulus["a"], stimulus["e"])
    scramble = km.gold_sequence(km.pdcch_c_init(stimulus["n_rnti"], N_ID), stimulus["e"])
    status, out = fixed_decode(port[index:index + 1], code, scramble, stimulus["rntis"], settings)
    print(f"settings {settings}")
    print(f"{category} attempt {attempt}: AL {stimulus['al']} A {stimulus['a']} E {stimulus['e']}"
          f" n_RNTI {stimulus['n_rnti']:#06x} RNTIs {' '.join(f'{r:#06x}' for r in stimulus['rntis'])}"
          f" sent {stimulus['sent'] if stimulus['sent'] < 0 else hex(stimulus['sent'])} sigma {stimulus['sigma']:.3f} density {stimulus['density']:.3f}")
    print(f"status {NAMES[int(status[0])]} RNTI index {int(out.rnti_idx[0])} metric {int(out.abs_metric[0])}"
          f" shadow gap {int(out.shadow_gap[0])} shadowed {bool(out.shadowed[0])}"
          f" payload {''.join(str(int(bit)) for bit in out.payload[0])}")
    if args.save:
        np.save(args.save, port[index].astype(np.int8))
        print(f"port LLRs written to {args.save}")
    return 0


def false_detection(args):
    settings = decoder_settings(args)
    if args.replay:
        return false_replay(args, settings)
    categories = args.categories.split(",")
    unknown = [category for category in categories if category not in CATEGORIES]
    if unknown or args.chunk < 1:
        print(f"unknown categories {unknown}, choose from {', '.join(CATEGORIES)}" if unknown else "--chunk below 1")
        return 1

    # Every category gets the same count, rounded up so the total is never below --attempts
    per_category = -(-args.attempts // len(categories))
    tasks = []
    for category in categories:
        for chunk_index in range(-(-per_category // args.chunk)):
            count = min(args.chunk, per_category - chunk_index * args.chunk)
            tasks.append((category, chunk_index, count, args.chunk, args.seed, args.near_bits, settings))
    start_time = time.time()
    with Pool(args.jobs) as pool:
        blocks = list(pool.imap_unordered(false_task, tasks, chunksize=1))
    seconds = time.time() - start_time

    print(f"settings {settings}, seed {args.seed}, chunk {args.chunk}, near-RNTI bits {args.near_bits}")
    total = 0
    every_pass = []
    for category in categories:
        mine = [block for block in blocks if block[0] == category]
        done = sum(block[1] for block in mine)
        passes = sorted((entry for block in mine for entry in block[2]), key=lambda entry: entry["attempt"])
        shadowed = sum(block[3] for block in mine)
        statuses = {}
        for block in mine:
            for name, count in block[4].items():
                statuses[name] = statuses.get(name, 0) + count
        for entry in passes:
            print(pass_line(entry, args))
        if passes:
            print(f"  shadow gaps of the false passes: {sorted({entry['gap'] for entry in passes})}")
        detail = ", ".join(f"{name} {count}" for name, count in sorted(statuses.items()))
        print(f"{category}: {done} attempts, {len(passes)} false passes, {shadowed} shadowed ({detail})", flush=True)
        total += done
        every_pass += passes

    failed = len(every_pass) * 50000 > total or total < args.attempts
    print(f"total: {total} attempts, {len(every_pass)} false passes in {seconds:.0f} s with {args.jobs} processes,"
          f" {'fails' if failed else 'meets'} the target of at most 1 in 50,000")
    if args.scan_thr:
        if settings["gate"] or settings["shadow"]:
            print("scans need --no-gate and --no-shadow")
            return 1
        rules = [(margin, 0) for margin in args.scan_margin] + [(0, scale) for scale in args.scan_scale]
        for thr in args.scan_thr:
            for margin, scale in rules:
                counts = {category: 0 for category in categories}
                for entry in every_pass:
                    if rule_pass(entry["abs"], entry["gap"], entry["e"], thr, margin, scale):
                        counts[entry["category"]] += 1
                rule = f"shadow scale {scale}" if scale else f"shadow margin {margin}"
                detail = ", ".join(f"{category} {count}" for category, count in counts.items())
                print(f"  rule METRIC_THR {thr}, {rule}: {sum(counts.values())} false passes ({detail})")
    return 1 if failed else 0


def float_list(text):
    return [float(value) for value in text.split(",")] if text else []


def int_list(text):
    return [int(value) for value in text.split(",")] if text else []


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    runs = [sub.add_parser("accuracy"), sub.add_parser("false-detection")]
    runs[0].add_argument("--frames", type=int, default=20000)
    runs[0].add_argument("--chunk", type=int, default=2000)
    runs[0].add_argument("--seed", type=int, default=1)
    runs[0].add_argument("--cases", default="2,8,8e", help="AL 2, AL 8, AL 8 with 2 CCEs erased")
    runs[0].add_argument("--gaps", action="store_true", help="print the shadow gaps of every winner")
    runs[0].add_argument("--points-2", type=float_list, default=[], help="Es/N0 points at AL 2")
    runs[0].add_argument("--points-8", type=float_list, default=[], help="Es/N0 points at AL 8 (1.5 dB up when erased)")
    runs[1].add_argument("--attempts", type=int, default=50000)
    runs[1].add_argument("--chunk", type=int, default=50, help="attempts that share AL, A and RNTIs")
    runs[1].add_argument("--seed", type=int, default=2)
    runs[1].add_argument("--categories", default=",".join(CATEGORIES))
    runs[1].add_argument("--near-bits", type=int, default=4, help="near RNTIs differ in these low bits, 0 for one bit anywhere")
    runs[1].add_argument("--replay", help="decode one attempt again, given as CATEGORY:ATTEMPT")
    runs[1].add_argument("--save", help="with --replay, the .npy file for the attempt's port LLRs")
    for run in runs:
        run.add_argument("--jobs", type=int, default=4)
        run.add_argument("--metric-thr", type=int, default=METRIC_THR)
        run.add_argument("--norm-target", type=int, default=NORM_TARGET)
        run.add_argument("--no-gate", action="store_true")
        run.add_argument("--no-shadow", action="store_true")
        run.add_argument("--shadow-margin", type=int, default=SHADOW_MARGIN,
                         help="shadow only when PM_w - PM_q is at least this, 0 for always")
        run.add_argument("--shadow-scale", type=int, default=0, help="margin (scale x E) >> 8 instead")
        run.add_argument("--scan-thr", type=int_list, default=[], help="gate thresholds to evaluate afterwards")
        run.add_argument("--scan-margin", type=int_list, default=[0], help="shadow margins to evaluate afterwards")
        run.add_argument("--scan-scale", type=int_list, default=[], help="E-scaled shadow margins to evaluate")
    args = parser.parse_args()
    return accuracy(args) if args.command == "accuracy" else false_detection(args)


if __name__ == "__main__":
    sys.exit(main())
