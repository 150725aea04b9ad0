#!/usr/bin/env python3
import argparse
import sys
from decimal import Decimal, getcontext
from pathlib import Path

import ml_dtypes
import numpy as np

CASE_FILES = ("q", "k", "v", "k_scale", "v_scale", "softmax_scale", "n", "out", "lse")
ULP_BINS = (0.5, 1.0, 1.5, 2.0)


def load_case(folder):
    case = {name: np.load(folder / f"{name}.npy") for name in CASE_FILES}
    if (folder / "part_len.npy").exists():
        case["part_len"] = np.load(folder / "part_len.npy")
    return case


def find_cases(root):
    return sorted(path.parent for path in Path(root).glob("**/out.npy"))


def decode_query(bits):
    # the block flushes subnormal Q values, so the reference sees the same Q
    bits = bits.astype(np.uint16)
    bits = np.where((bits & 0x7F80) == 0, bits & 0x8000, bits).astype(np.uint16)
    return bits.view(ml_dtypes.bfloat16).astype(np.float64)


def decode_bf16(bits):
    return bits.astype(np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def decode_e4m3(codes):
    values = codes.astype(np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return np.where(np.isnan(values), 0.0, values)


def bf16_ulp(values):
    _, exponent = np.frexp(np.abs(values))
    ulp = np.ldexp(1.0, np.maximum(exponent - 1, -126) - 7)
    return np.where(values == 0, 2.0**-133, ulp)


def fp32_ulp(values):
    _, exponent = np.frexp(np.abs(values))
    return np.ldexp(1.0, np.maximum(exponent - 1, -126) - 23)


def masked_scores(case):
    n = int(case["n"])
    rows = 8 * n
    q = decode_query(case["q"])[:rows]
    k = decode_e4m3(case["k"]) * case["k_scale"].astype(np.float64)[:, None]
    length = k.shape[0]
    scores = (q @ k.T) * float(case["softmax_scale"])
    token = np.arange(rows) // 8
    masked = np.arange(length)[None, :] > (length - n + token)[:, None]
    scores[masked] = -np.inf
    return scores


def attention(case, scores):
    v = decode_e4m3(case["v"]) * case["v_scale"].astype(np.float64)[:, None]
    top = scores.max(axis=1, keepdims=True)
    weights = np.exp(scores - top)
    total = weights.sum(axis=1, keepdims=True)
    return (weights @ v) / total, top[:, 0] + np.log(total[:, 0])


def floored_attention(case, scores):
    # A token more than 320 below the running reference maximum of its partition
    # adds nothing in the block. This reference drops the same tokens, to tell that
    # loss apart from an arithmetic fault.
    v = decode_e4m3(case["v"]) * case["v_scale"].astype(np.float64)[:, None]
    length = scores.shape[1]
    part_len = int(case["part_len"]) if "part_len" in case else length
    log2_scores = scores / np.log(2.0)
    keep = np.zeros(scores.shape, dtype=bool)
    with np.errstate(invalid="ignore"):
        for start in range(0, length, part_len):
            part = log2_scores[:, start:start + part_len]
            running = np.ceil(np.maximum.accumulate(part, axis=1))
            keep[:, start:start + part_len] = np.isfinite(part) & (part - running >= -320)
    top = scores.max(axis=1, keepdims=True)
    weights = np.where(keep, np.exp(scores - top), 0.0)
    return (weights @ v) / weights.sum(axis=1, keepdims=True)


def check_float64(root):
    cases = find_cases(root)
    if not cases:
        print(f"{root}: no cases found")
        return False

    errors = []
    floored_errors = []
    lse_abs = []
    lse_ulps = []
    for folder in cases:
        case = load_case(folder)
        scores = masked_scores(case)
        reference, lse_reference = attention(case, scores)
        rows = reference.shape[0]
        out = decode_bf16(case["out"])[:rows]
        error = np.abs(out - reference) / bf16_ulp(reference)
        errors.append(np.where(np.isfinite(error), error, np.inf).ravel())
        floored = floored_attention(case, scores)
        error = np.abs(out - floored) / bf16_ulp(floored)
        floored_errors.append(np.where(np.isfinite(error), error, np.inf).ravel())
        lse = case["lse"].astype(np.float64)[:rows]
        lse_abs.append(np.abs(lse - lse_reference))
        lse_ulps.append(np.abs(lse - lse_reference) / fp32_ulp(lse_reference))
    errors = np.concatenate(errors)
    floored_errors = np.concatenate(floored_errors)
    lse_abs = np.concatenate(lse_abs)
    lse_ulps = np.concatenate(lse_ulps)

    total = errors.size
    print(f"{root}: {len(cases)} cases, {total} output elements against float64 attention")
    print("  error in BF16 ulps of the reference")
    counts = np.bincount(np.searchsorted(ULP_BINS, errors, side="left"), minlength=len(ULP_BINS) + 1)
    labels = [f"up to {ULP_BINS[0]}"] + [f"{a} to {b}" for a, b in zip(ULP_BINS, ULP_BINS[1:])]
    labels.append(f"above {ULP_BINS[-1]}")
    for label, count in zip(labels, counts):
        print(f"    {label:>12} {int(count):9d} {100.0 * count / total:9.4f}%")
    within_one = np.count_nonzero(errors <= 1.0) / total
    worst = float(errors.max())
    print(f"  maximum {worst:.6f} ulp, {100.0 * within_one:.4f}% within 1 ulp")
    print(f"  log-sum-exp: maximum error {lse_abs.max():.3e}, {lse_ulps.max():.3f} FP32 ulps")
    beyond = errors > 1.0
    if np.any(beyond):
        explained = int(np.count_nonzero(beyond & (floored_errors <= 1.0)))
        print(f"  {explained} of the {int(np.count_nonzero(beyond))} elements beyond 1 ulp are within 1 ulp of "
              "attention that drops tokens below the 2^-320 probability floor")

    ok = worst <= 2.0 and within_one >= 0.999
    if not ok:
        print("  FAIL: every element must be within 2 ulps and 99.9% within 1 ulp")
    return ok


def ordered(bits):
    bits = bits.astype(np.int64)
    return np.where(bits & 0x8000, -(bits & 0x7FFF), bits)


def check_split(root, other):
    cases = find_cases(root)
    if not cases:
        print(f"{root}: no cases found")
        return False

    distances = []
    for folder in cases:
        twin = Path(other) / folder.relative_to(root)
        if not (twin / "out.npy").exists():
            print(f"{twin}: missing")
            return False
        rows = 8 * int(np.load(folder / "n.npy"))
        a = np.load(folder / "out.npy")[:rows]
        b = np.load(twin / "out.npy")[:rows]
        distances.append(np.abs(ordered(a) - ordered(b)).ravel())
    distances = np.concatenate(distances)

    total = distances.size
    print(f"{root} against {other}: {total} output elements")
    for label, count in (("equal", np.count_nonzero(distances == 0)), ("1 ulp", np.count_nonzero(distances == 1)),
                         ("more", np.count_nonzero(distances > 1))):
        print(f"    {label:>12} {int(count):9d} {100.0 * count / total:9.4f}%")
    worst = int(distances.max())
    print(f"  maximum {worst} ulp")
    if worst > 1:
        print("  FAIL: split and unsplit outputs must be within 1 ulp")
    return worst <= 1


def round_half_up(value):
    return int((value + Decimal("0.5")).to_integral_value(rounding="ROUND_FLOOR"))


def check_tables(folder):
    getcontext().prec = 60
    ln2 = Decimal(2).ln()
    exp2 = [round_half_up((Decimal(i) / 64 * ln2).exp() * 2**31) for i in range(64)]
    recip = [(2**42 + d) // (2 * d) for d in (513 + 2 * i for i in range(256))]
    log = [round_half_up((Decimal(2**32) / r).ln() / ln2 * 2**50) for r in recip]

    ok = True
    for name, expected in (("exp2", exp2), ("recip", recip), ("log", log)):
        table = np.load(Path(folder) / f"{name}.npy").astype(object)
        wrong = [i for i, (a, b) in enumerate(zip(table, expected)) if int(a) != b]
        if len(table) != len(expected) or wrong:
            print(f"table {name}: entries {wrong} differ from the formula")
            ok = False
        else:
            print(f"table {name}: {len(table)} entries match the formula")
    return ok


def main():
    parser = argparse.ArgumentParser(description="Float64 attention check of BF16 outputs")
    parser.add_argument("cases", nargs="?", help="folder searched for case folders")
    parser.add_argument("--split", metavar="OTHER", help="compare outputs with the same cases under OTHER")
    parser.add_argument("--tables", metavar="FOLDER", help="check exp2.npy, recip.npy and log.npy against the formulas")
    args = parser.parse_args()
    if not args.cases and not args.tables:
        parser.error("nothing to check")

    results = []
    if args.tables:
        results.append(check_tables(args.tables))
    if args.cases:
        results.append(check_float64(args.cases))
    if args.cases and args.split:
        results.append(check_split(args.cases, args.split))

    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
