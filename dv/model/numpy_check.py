#!/usr/bin/env python3
# ============================================================================
# numpy_check.py : pooled outputs against a float64 NumPy sum
# ============================================================================

import ctypes
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
SEED = 20261220
BAGS_PER_KIND = 500
MAX_ROWS = 256

# ============================================================================
# Model build
# ============================================================================


def load_model(folder):
    library = os.path.join(folder, "libevn_model.so")
    subprocess.run(["gcc", "-std=gnu11", "-O2", "-shared", "-fPIC",
                    os.path.join(HERE, "evn_model.c"), "-o", library, "-lm"],
                   check=True)
    model = ctypes.CDLL(library)
    model.evn_model_bag_begin.argtypes = [ctypes.c_uint32]
    model.evn_model_bag_row.argtypes = [ctypes.c_uint16, ctypes.c_uint16, ctypes.c_uint16,
                                        ctypes.POINTER(ctypes.c_uint32)]
    model.evn_model_bag_result.argtypes = [ctypes.c_uint32]
    model.evn_model_bag_result.restype = ctypes.c_uint16
    return model


def model_bag(model, dim, weights, scales, biases, nibbles):
    model.evn_model_bag_begin(dim)
    shifts = (4 * (np.arange(dim) % 8)).astype(np.uint64)
    for row in range(len(weights)):
        words = np.zeros(64, dtype=np.uint64)
        np.add.at(words, np.arange(dim) // 8, nibbles[row].astype(np.uint64) << shifts)
        packed = (ctypes.c_uint32 * 64)(*words.astype(np.uint32).tolist())
        model.evn_model_bag_row(int(weights[row].view(np.uint16)),
                                int(scales[row].view(np.uint16)),
                                int(biases[row].view(np.uint16)), packed)
    bits = np.array([model.evn_model_bag_result(i) for i in range(dim)], dtype=np.uint16)
    return bits.view(np.float16)


# ============================================================================
# References
# ============================================================================


def float64_sum(weights, scales, biases, nibbles):
    w = weights.astype(np.float64)[:, None]
    s = scales.astype(np.float64)[:, None]
    b = biases.astype(np.float64)[:, None]
    if len(weights) == 0:
        return np.zeros(nibbles.shape[1])
    return np.sum(w * s * nibbles.astype(np.float64) + w * b, axis=0)


def float32_sum(weights, scales, biases, nibbles):
    total = np.zeros(nibbles.shape[1], dtype=np.float32)
    for row in range(len(weights)):
        a = np.float32(weights[row]) * np.float32(scales[row])
        c = np.float32(weights[row]) * np.float32(biases[row])
        total = total + (a * nibbles[row].astype(np.float32) + c)
    return total


def ulp16(value):
    magnitude = abs(value)
    exponent = -14 if magnitude < 2.0 ** -14 else max(math.floor(math.log2(magnitude)), -14)
    return 2.0 ** (exponent - 10)


def within_one_ulp(result, reference):
    result = float(result)
    if math.isinf(result):
        return math.copysign(1.0, result) == math.copysign(1.0, reference) and \
            abs(reference) >= 65504.0
    if math.isnan(result):
        return False
    return abs(result - reference) <= ulp16(reference)


def exact_fp16(weights, scales, biases, nibbles, counts):
    """FP16 of the exact sum per element, rounded to nearest even."""
    a = weights.astype(np.float64) * scales.astype(np.float64)
    c = weights.astype(np.float64) * biases.astype(np.float64)
    terms = np.concatenate([a[:, None] * nibbles, np.broadcast_to(c[:, None], nibbles.shape)])
    results = []
    for element, column in enumerate(terms.T.tolist()):
        total = math.fsum(column)
        rounded = np.float16(total)
        if math.isfinite(float(rounded)) and total != float(rounded):
            half = ulp16(float(rounded)) / 2
            if total in (float(rounded) - half, float(rounded) + half):
                rounded, tie = resolve_midpoint(a, c, nibbles[:, element], total, half)
                counts["ties"] += tie
        results.append(np.float16(0.0) if total == 0.0 else rounded)
    return results


def resolve_midpoint(a, c, nibbles, midpoint, half):
    """fsum landed on an FP16 midpoint: decide from the exact integer sum."""
    scale = 2 ** 48
    exact = sum(int(a[row] * scale) * int(nibbles[row]) + int(c[row] * scale)
                for row in range(len(a)))
    target = int(midpoint * scale)
    below = np.float16(midpoint - half)
    above = np.float16(midpoint + half)
    if exact < target:
        return below, 0
    if exact > target:
        return above, 0
    even_below = int(np.array([below]).view(np.uint16)[0]) % 2 == 0
    return (below if even_below else above), 1


# ============================================================================
# Stimulus
# ============================================================================


def random_fp16(rng, count, low_exp, high_exp, signed):
    exponent = rng.integers(low_exp, high_exp + 1, size=count)
    mantissa = rng.integers(0, 1024, size=count)
    values = np.ldexp(1.0 + mantissa / 1024.0, exponent)
    if signed:
        values *= rng.choice([-1.0, 1.0], size=count)
    return values.astype(np.float16)


def random_weights(rng, count):
    weights = rng.random(count).astype(np.float16)
    special = rng.random(count)
    weights[special < 0.05] = np.float16(0.0)
    weights[special > 0.95] = np.float16(1.0)
    return weights


def plain_bag(rng, dim, rows, signed):
    weights = random_weights(rng, rows)
    scales = random_fp16(rng, rows, -14, 12, signed)
    biases = random_fp16(rng, rows, -14, 12, signed)
    nibbles = rng.integers(0, 16, size=(rows, dim))
    return weights, scales, biases, nibbles


def cancelling_bag(rng, dim, rows):
    """Large rows followed later by their negations around small rows."""
    large = max(rows // 3, 1)
    small = max(rows - 2 * large, 0)
    weights = random_weights(rng, large)
    scales = random_fp16(rng, large, 8, 15, True)
    biases = random_fp16(rng, large, 8, 15, True)
    nibbles = rng.integers(0, 16, size=(large, dim))
    small_weights = random_weights(rng, small)
    small_scales = random_fp16(rng, small, -24 + 10, 0, True)
    small_biases = random_fp16(rng, small, -14, 0, True)
    small_nibbles = rng.integers(0, 16, size=(small, dim))
    all_weights = np.concatenate([weights, small_weights, weights])
    all_scales = np.concatenate([scales, small_scales, -scales])
    all_biases = np.concatenate([biases, small_biases, -biases])
    all_nibbles = np.concatenate([nibbles, small_nibbles, nibbles])
    order = rng.permutation(len(all_weights))
    return all_weights[order], all_scales[order], all_biases[order], all_nibbles[order]


def tie_bag(rng, dim):
    """Odd nibbles put the sum halfway between two FP16 values."""
    exponent = int(rng.integers(-13, 15))
    base = np.float16(np.ldexp(1.0 + int(rng.integers(0, 1024)) / 1024.0, exponent))
    step = np.float16(np.ldexp(1.0, exponent - 11))
    weight = np.float16(rng.choice([1.0, 0.5])) if exponent > -12 else np.float16(1.0)
    weights = np.array([weight, weight], dtype=np.float16)
    scales = np.array([0.0, step * rng.choice([-1, 1])], dtype=np.float16)
    biases = np.array([base * rng.choice([-1, 1]), 0.0], dtype=np.float16)
    nibbles = rng.integers(0, 16, size=(2, dim))
    return weights, scales, biases, nibbles


def review_bag(dim):
    weights = np.full(9, np.float16(1.0))
    scales = np.zeros(9, dtype=np.float16)
    biases = np.zeros(9, dtype=np.float16)
    nibbles = np.zeros((9, dim), dtype=np.int64)
    scales[0] = biases[0] = np.float16(32768.0)
    nibbles[0, :] = 15
    biases[4] = np.array([0x3C03], dtype=np.uint16).view(np.float16)[0]
    scales[8] = biases[8] = np.float16(-32768.0)
    nibbles[8, :] = 15
    return weights, scales, biases, nibbles


# ============================================================================
# Checks
# ============================================================================


def check_bag(model, dim, bag, counts, kind):
    weights, scales, biases, nibbles = bag
    result = model_bag(model, dim, weights, scales, biases, nibbles)
    reference = float64_sum(weights, scales, biases, nibbles)
    single = float32_sum(weights, scales, biases, nibbles) if len(weights) else None
    exact_all = exact_fp16(weights, scales, biases, nibbles, counts[kind]) if len(weights) \
        else [np.float16(0.0)] * dim
    for i in range(dim):
        counts[kind]["elements"] += 1
        if not within_one_ulp(result[i], reference[i]):
            counts[kind]["misses"] += 1
            if counts[kind]["misses"] <= 5:
                print(f"  miss {kind}: rows {len(weights)} element {i} model "
                      f"{float(result[i])!r} float64 {reference[i]!r}")
        exact = exact_all[i]
        if result.view(np.uint16)[i] != np.array([exact]).view(np.uint16)[0]:
            counts[kind]["inexact"] += 1
            if counts[kind]["inexact"] <= 5:
                print(f"  not correctly rounded {kind}: element {i} model "
                      f"{float(result[i])!r} exact {float(exact)!r}")
        if single is not None and not within_one_ulp(np.float16(single[i]), reference[i]):
            counts[kind]["fp32_misses"] += 1


def main():
    np.seterr(over="ignore")
    rng = np.random.default_rng(SEED)
    kinds = ["directed", "ties", "plain", "signed", "cancelling"]
    counts = {kind: {"bags": 0, "elements": 0, "misses": 0, "inexact": 0, "ties": 0,
                     "fp32_misses": 0} for kind in kinds}
    failures = 0
    with tempfile.TemporaryDirectory() as folder:
        model = load_model(folder)

        # Review case and an empty bag
        for dim in (32, 128):
            check_bag(model, dim, review_bag(dim), counts, "directed")
            counts["directed"]["bags"] += 1
        result = model_bag(model, 32, *review_bag(32))
        if not np.all(result.view(np.uint16) == 0x3C03):
            print("review case: expected 0x3C03 in every element")
            failures += 1
        empty = model_bag(model, 64, np.zeros(0, np.float16), np.zeros(0, np.float16),
                          np.zeros(0, np.float16), np.zeros((0, 64), np.int64))
        counts["directed"]["bags"] += 1
        counts["directed"]["elements"] += 64
        if not np.all(empty.view(np.uint16) == 0):
            print("empty bag: expected +0.0 in every element")
            failures += 1

        # Exact ties
        for _ in range(200):
            dim = int(rng.choice([32, 64]))
            check_bag(model, dim, tie_bag(rng, dim), counts, "ties")
            counts["ties"]["bags"] += 1

        # Random bags
        for kind in ("plain", "signed", "cancelling"):
            for _ in range(BAGS_PER_KIND):
                dim = int(rng.choice([32, 64, 128]))
                rows = int(rng.integers(1, MAX_ROWS + 1))
                if kind == "cancelling":
                    bag = cancelling_bag(rng, dim, rows)
                else:
                    bag = plain_bag(rng, dim, rows, kind == "signed")
                check_bag(model, dim, bag, counts, kind)
                counts[kind]["bags"] += 1

    print(f"{'kind':<12}{'bags':>8}{'elements':>10}{'misses':>8}{'inexact':>9}{'ties':>6}"
          f"{'fp32 misses':>13}")
    for kind in kinds:
        row = counts[kind]
        print(f"{kind:<12}{row['bags']:>8}{row['elements']:>10}{row['misses']:>8}"
              f"{row['inexact']:>9}{row['ties']:>6}{row['fp32_misses']:>13}")
        failures += row["misses"] + row["inexact"]
    if counts["ties"]["ties"] == 0:
        print("no exact ties were reached, so rounding to even is untested")
        failures += 1
    if counts["cancelling"]["fp32_misses"] == 0:
        print("cancelling data never defeats FP32 accumulation, so it proves nothing")
        failures += 1
    print("numpy check " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
