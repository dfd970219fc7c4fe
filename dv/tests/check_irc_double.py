#!/usr/bin/env python3
"""Check the model's double-precision MMSE-IRC path against numpy.linalg, and
the bit-accurate IRC path against the double path for the IRC accuracy targets,
on the interference sets."""

import argparse
import ctypes
import math
import pathlib
import sys

import numpy as np

from check_irc_rejection import (
    Measure,
    enabled_of,
    irc_filter,
    load_cases,
    loaded_covariance,
    sample_covariance,
)

REPO = pathlib.Path(__file__).resolve().parents[2]

DFLAG_SINGULAR = 0x1
FLAG_NEAR_SINGULAR = 0x1
FLAG_COV_MISSING = 0x80

DOUBLE_TOLERANCE = 1e-9

# Targets of the Arithmetic chapter, section Interference-rejection combining
EQ_ERROR_TARGET_DB = -40.0
SINR_TARGET_DB = 0.3
SINR_RANGE_DB = 30.0
CONDITION_RANGE_DB = 30.0
REJECTION_TARGET_DB = 10.0
HOT_TARGET_DB = 0.5
REJECTION_SET = "irc_rej_rayleigh_a32_l4_i1_s30.txt"
LOAD_FACTORS = (1, 2, 4)

OUT_SHIFT = 12
DET_FLOOR = 16
NANT_LIMIT = 32
NLAYER_LIMIT = 8
RAW_WORDS = 544
EXP_MIN = -16
EXP_MAX = 15
MANTISSA_MAX = 32767

IntArray = ctypes.POINTER(ctypes.c_int)
UintArray = ctypes.POINTER(ctypes.c_uint32)
DoubleArray = ctypes.POINTER(ctypes.c_double)
IntRef = ctypes.POINTER(ctypes.c_int)

ENTRY_POINTS = (
    "dn_d_granule_irc",
    "dn_d_equalize",
    "dn_c_cov_invert",
    "dn_c_granule_irc",
    "dn_c_granule",
    "dn_c_equalize",
)


def load_library(path):
    """Load the model and declare the functions used here, or return the missing names."""
    lib = ctypes.CDLL(str(path))
    missing = [name for name in ENTRY_POINTS if not hasattr(lib, name)]
    if missing:
        return None, missing
    lib.dn_d_granule_irc.restype = ctypes.c_uint32
    lib.dn_d_granule_irc.argtypes = [ctypes.c_int] * 3 + [ctypes.c_uint32] * 2 + [
        UintArray,
        IntArray,
        DoubleArray,
        DoubleArray,
        DoubleArray,
    ]
    lib.dn_d_equalize.restype = None
    lib.dn_d_equalize.argtypes = [ctypes.c_int, ctypes.c_int, DoubleArray, IntArray, DoubleArray]
    lib.dn_c_cov_invert.restype = None
    lib.dn_c_cov_invert.argtypes = [ctypes.c_int] + [ctypes.c_uint32] * 3 + [
        IntArray,
        IntRef,
        IntArray,
        IntRef,
        IntRef,
    ]
    lib.dn_c_granule_irc.restype = None
    lib.dn_c_granule_irc.argtypes = (
        [ctypes.c_int] * 3
        + [ctypes.c_uint32] * 2
        + [IntArray, IntArray, ctypes.c_int, ctypes.c_int, ctypes.c_int]
        + [IntRef, IntArray, IntRef, IntRef, IntArray, IntRef, IntRef]
        + [IntArray, IntArray, IntArray, IntArray, IntArray, IntRef]
    )
    lib.dn_c_granule.restype = None
    lib.dn_c_granule.argtypes = [ctypes.c_int] * 3 + [ctypes.c_uint32] * 3 + [IntArray] * 11
    lib.dn_c_equalize.restype = None
    lib.dn_c_equalize.argtypes = [
        ctypes.c_int,
        ctypes.c_int,
        IntArray,
        IntArray,
        ctypes.c_int,
        IntArray,
        IntArray,
    ]
    return lib, []


def int_array(values, size, kind=ctypes.c_int):
    array = (kind * size)()
    for i, v in enumerate(values):
        array[i] = int(v)
    return array


def exponents_of(r):
    """Per-antenna exponents that bring each diagonal of R within 16-bit mantissas."""
    nant = r.shape[0]
    dexp = np.zeros(nant, dtype=int)
    for k in range(nant):
        power = max(np.real(r[k, k]), 0.0)
        d = EXP_MIN
        while d < EXP_MAX and power * 2.0 ** (-2 * d) > MANTISSA_MAX:
            d += 1
        dexp[k] = d
    return dexp


def encode_entry(r):
    """Covariance entry beats of R = D M D as raw[16 * beat + lane], and the R they carry."""
    nant = r.shape[0]
    dexp = exponents_of(r)
    raw = np.zeros(RAW_WORDS, dtype=np.uint32)
    for k in range(nant):
        raw[k // 2] |= np.uint32((int(dexp[k]) & 31) << (16 * (k % 2)))
    carried = np.zeros_like(r)
    for i in range(nant):
        for j in range(i, nant):
            value = r[i, j] * 2.0 ** (-(dexp[i] + dexp[j]))
            re = int(np.clip(np.rint(value.real), -MANTISSA_MAX, MANTISSA_MAX))
            im = 0 if i == j else int(np.clip(np.rint(value.imag), -MANTISSA_MAX, MANTISSA_MAX))
            e = i * nant - i * (i - 1) // 2 + (j - i)
            raw[16 + e] = np.uint32((re & 0xFFFF) | ((im & 0xFFFF) << 16))
            carried[i, j] = complex(re, im) * 2.0 ** (dexp[i] + dexp[j])
            carried[j, i] = np.conj(carried[i, j])
    return raw, carried


class Group:
    """One covariance group as the model sees it at a given mask and load."""

    def __init__(self, lib, case, entry, mask, load):
        self.r = sample_covariance(entry["residuals"])
        self.raw, self.carried = encode_entry(self.r)
        self.raw_c = int_array(self.raw, RAW_WORDS, ctypes.c_uint32)
        self.raw_int = int_array([int(np.int32(np.uint32(v).view(np.int32))) for v in self.raw],
                                 RAW_WORDS)
        self.csh = ctypes.c_int()
        self.q = (ctypes.c_int * 2048)()
        self.qexp = ctypes.c_int()
        self.singular = ctypes.c_int()
        lib.dn_c_cov_invert(case["nant"], mask, load, DET_FLOOR, self.raw_int,
                            ctypes.byref(self.csh), self.q, ctypes.byref(self.qexp),
                            ctypes.byref(self.singular))


def double_irc(lib, case, group, granule, mask, load):
    """The model's double MMSE-IRC on the Rl of the entry: flags, weights, beta, SINR, outputs."""
    nant = case["nant"]
    layers = case["layers"]
    w = (ctypes.c_double * (2 * NLAYER_LIMIT * NANT_LIMIT))()
    beta = (ctypes.c_double * NLAYER_LIMIT)()
    sinr = (ctypes.c_double * NLAYER_LIMIT)()
    h = int_array(granule["h_flat"], 2 * nant * layers)
    flags = lib.dn_d_granule_irc(nant, layers, layers, mask, load, group.raw_c, h, w, beta, sinr)
    weights = np.array(w[:]).reshape(NLAYER_LIMIT, NANT_LIMIT, 2)
    weights = weights[:layers, :nant, 0] + 1j * weights[:layers, :nant, 1]
    outputs = []
    for y in granule["y"]:
        out = (ctypes.c_double * (2 * NLAYER_LIMIT))()
        lib.dn_d_equalize(nant, layers, w, int_array(y, 2 * NANT_LIMIT), out)
        outputs.append(np.array(out[0 : 2 * layers : 2]) + 1j * np.array(out[1 : 2 * layers : 2]))
    return flags, weights, np.array(beta[:layers]), np.array(sinr[:layers]), outputs


def fixed_irc(lib, case, group, granule, mask):
    """The bit-accurate IRC granule: flags, SINR codes and outputs in symbol units."""
    nant = case["nant"]
    layers = case["layers"]
    h = int_array(granule["h_flat"], 512)
    hexp, sb, uexp, aexp, one_m, flags = (ctypes.c_int() for _ in range(6))
    bm = (ctypes.c_int * 512)()
    a24 = (ctypes.c_int * 128)()
    inv_blk = (ctypes.c_int * 128)()
    inv_bexp = (ctypes.c_int * 16)()
    w = (ctypes.c_int * 512)()
    wexp = (ctypes.c_int * 8)()
    sinr = (ctypes.c_int * 8)()
    lib.dn_c_granule_irc(
        nant, layers, layers, mask, DET_FLOOR, h, group.q, group.qexp.value,
        group.singular.value, 0, ctypes.byref(hexp), bm, ctypes.byref(sb), ctypes.byref(uexp),
        a24, ctypes.byref(aexp), ctypes.byref(one_m), inv_blk, inv_bexp, w, wexp, sinr,
        ctypes.byref(flags),
    )
    outputs = equalize(lib, case, granule, w, wexp)
    return flags.value & 0xFFFFFFFF, [sinr[l] for l in range(layers)], outputs


def fixed_mmse(lib, case, granule, mask, noise_var):
    """The bit-accurate MMSE granule: outputs in symbol units."""
    nant = case["nant"]
    layers = case["layers"]
    h = int_array(granule["h_flat"], 512)
    hexp, aexp, sigma_m, flags = (ctypes.c_int() for _ in range(4))
    a24 = (ctypes.c_int * 128)()
    inv_blk = (ctypes.c_int * 128)()
    inv_bexp = (ctypes.c_int * 16)()
    w = (ctypes.c_int * 512)()
    wexp = (ctypes.c_int * 8)()
    sinr = (ctypes.c_int * 8)()
    lib.dn_c_granule(
        nant, layers, layers, mask, noise_var, DET_FLOOR, h, ctypes.byref(hexp), a24,
        ctypes.byref(aexp), ctypes.byref(sigma_m), inv_blk, inv_bexp, w, wexp, sinr,
        ctypes.byref(flags),
    )
    return equalize(lib, case, granule, w, wexp)


def equalize(lib, case, granule, w, wexp):
    layers = case["layers"]
    outputs = []
    for y in granule["y"]:
        out = (ctypes.c_int * 16)()
        lib.dn_c_equalize(case["nant"], layers, w, wexp, OUT_SHIFT, int_array(y, 64), out)
        outputs.append(
            (np.array(out[0 : 2 * layers : 2]) + 1j * np.array(out[1 : 2 * layers : 2]))
            / 2.0**OUT_SHIFT
        )
    return outputs


def sinr_decode(code):
    exponent = code >> 11
    if exponent == 0:
        return 0.0
    return (2048 + (code & 0x7FF)) * 2.0 ** (exponent - 27)


def relative_error(got, expected):
    norm = np.linalg.norm(expected)
    diff = np.linalg.norm(got - expected)
    if norm == 0:
        return 0.0 if diff == 0 else math.inf
    return diff / norm


def check_double(lib, case, load_factor):
    """Worst relative difference of the model's double IRC path from numpy over a set."""
    mask = case["mask"]
    load = case["noise_var"] * load_factor
    worst = 0.0
    for entry in case["groups"]:
        group = Group(lib, case, entry, mask, load)
        rl = loaded_covariance(group.carried, mask, load)
        for granule in entry["granules"]:
            flags, weights, beta, sinr, outputs = double_irc(lib, case, group, granule, mask, load)
            if flags & DFLAG_SINGULAR:
                return math.inf
            w_ref, beta_ref, sinr_ref = irc_filter(granule["h"], rl, mask)
            for l in range(case["layers"]):
                worst = max(worst, relative_error(weights[l], w_ref[l]))
                worst = max(worst, abs(beta[l] - beta_ref[l]) / abs(beta_ref[l]))
                worst = max(worst, abs(sinr[l] - sinr_ref[l]) / sinr_ref[l])
            for y, out in zip(granule["y"], outputs):
                samples = (y[0::2] + 1j * y[1::2]) * enabled_of(mask, case["nant"])
                worst = max(worst, relative_error(out, w_ref @ samples))
    return worst


def gram_condition_db(h, rl, mask):
    """2-norm condition number in dB of the IRC Gram matrix A = H^H Rl^-1 H + I."""
    enabled = enabled_of(mask, h.shape[0])
    hm = h * enabled[:, None]
    a = hm.conj().T @ np.linalg.solve(rl, hm) + np.eye(h.shape[1])
    return 10.0 * math.log10(np.linalg.cond(a))


class Figures:
    """Equalized error and SINR error over a set of granules."""

    def __init__(self):
        self.error_power = 0.0
        self.ref_power = 0.0
        self.sinr_worst = 0.0
        self.sinr_count = 0
        self.granules = 0

    def error_db(self):
        if self.error_power == 0:
            return -math.inf
        return 10 * math.log10(self.error_power / self.ref_power)


def check_accuracy(lib, case, load_factor):
    """Figures of the bit-accurate path against the double path, for the granules whose IRC
    Gram condition number is within the range of the targets and for the others."""
    mask = case["mask"]
    load = case["noise_var"] * load_factor
    inside = Figures()
    outside = Figures()
    for entry in case["groups"]:
        group = Group(lib, case, entry, mask, load)
        rl = loaded_covariance(group.carried, mask, load)
        for granule in entry["granules"]:
            _, sinr_codes, outputs = fixed_irc(lib, case, group, granule, mask)
            _, _, _, sinr, reference = double_irc(lib, case, group, granule, mask, load)
            in_range = gram_condition_db(granule["h"], rl, mask) <= CONDITION_RANGE_DB
            figures = inside if in_range else outside
            figures.granules += 1
            for out, ref in zip(outputs, reference):
                figures.error_power += float(np.sum(np.abs(out - ref) ** 2))
                figures.ref_power += float(np.sum(np.abs(ref) ** 2))
            for l, code in enumerate(sinr_codes):
                if not 0 < sinr[l] <= 10.0 ** (SINR_RANGE_DB / 10.0):
                    continue
                got = sinr_decode(code)
                diff = math.inf if got <= 0 else abs(10 * math.log10(got / sinr[l]))
                figures.sinr_worst = max(figures.sinr_worst, diff)
                figures.sinr_count += 1
    return inside, outside


def measured(lib, case, mode, mask, load):
    """Measured output SINR per layer of the bit-accurate path, or of numpy on unquantized R."""
    measure = Measure(case["layers"])
    for entry in case["groups"]:
        group = Group(lib, case, entry, mask, load) if mode == "irc" else None
        rl = loaded_covariance(sample_covariance(entry["residuals"]), mask, load)
        for granule in entry["granules"]:
            if mode == "irc":
                _, _, outputs = fixed_irc(lib, case, group, granule, mask)
            elif mode == "mmse":
                outputs = fixed_mmse(lib, case, granule, mask, load)
            else:
                w, _, _ = irc_filter(granule["h"], rl, mask)
                enabled = enabled_of(mask, case["nant"])
                outputs = [w @ ((y[0::2] + 1j * y[1::2]) * enabled) for y in granule["y"]]
            for out, sent in zip(outputs, granule["s"]):
                measure.add(out, sent)
    return measure.db()


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def judge(self, ok, text):
        print(f"  {'ok  ' if ok else 'FAIL'} {text}")
        self.passed += bool(ok)
        self.failed += not ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default=str(REPO / "build" / "model" / "libdn_model.so"))
    parser.add_argument("--cases", default=str(REPO / "dv" / "tests" / "cases"))
    args = parser.parse_args()
    tally = Tally()

    # Library and sets
    lib_path = pathlib.Path(args.lib)
    if not lib_path.exists():
        print(f"model library {lib_path} not found, build it first")
        print("0 passed, 1 failed")
        return 1
    lib, missing = load_library(lib_path)
    if lib is None:
        print(f"model library has no {', '.join(missing)}")
        print("0 passed, 1 failed")
        return 1
    cases, unread = load_cases(pathlib.Path(args.cases) / "irc")
    tally.failed += unread
    if not cases:
        print("no interference sets found")
        print("0 passed, 1 failed")
        return 1
    accuracy_sets = [c for c in cases if c["name"].startswith("irc_acc_")]
    unjudged = []

    # Double IRC path against numpy.linalg on the same Rl
    print(f"double IRC path against numpy.linalg, {len(accuracy_sets)} sets")
    for case in accuracy_sets:
        worst = check_double(lib, case, 1)
        tally.judge(worst <= DOUBLE_TOLERANCE, f"{case['name']}: worst relative error {worst:.3g}")

    # Bit-accurate path against the double path, at every load factor
    print("bit-accurate IRC path against the double path")
    for factor in LOAD_FACTORS:
        for case in accuracy_sets:
            inside, outside = check_accuracy(lib, case, factor)
            name = f"{case['name']} NOISE_VAR x{factor}"
            if inside.granules:
                error_db = inside.error_db()
                tally.judge(error_db <= EQ_ERROR_TARGET_DB,
                            f"{name}: equalized error {error_db:.1f} dB over {inside.granules} "
                            f"granules, target {EQ_ERROR_TARGET_DB} dB")
            if inside.sinr_count:
                tally.judge(inside.sinr_worst <= SINR_TARGET_DB,
                            f"{name}: SINR error {inside.sinr_worst:.3f} dB over "
                            f"{inside.sinr_count} layers, target {SINR_TARGET_DB} dB")
            if outside.granules:
                print(f"  not judged, {name}: {outside.granules} granules above "
                      f"{CONDITION_RANGE_DB} dB, equalized error {outside.error_db():.1f} dB, "
                      f"SINR error {outside.sinr_worst:.3f} dB over {outside.sinr_count} layers")
                unjudged.append(name)

    # Interference rejection of the bit-accurate path over its MMSE mode
    print("interference rejection, bit-accurate IRC over bit-accurate MMSE")
    for case in cases:
        if case["name"] != REJECTION_SET:
            continue
        irc_db = measured(lib, case, "irc", case["mask"], case["noise_var"])
        mmse_db = measured(lib, case, "mmse", case["mask"], case["noise_var"])
        for l in range(case["layers"]):
            gain = irc_db[l] - mmse_db[l]
            tally.judge(gain >= REJECTION_TARGET_DB,
                        f"{case['name']} layer {l}: IRC {irc_db[l]:.2f} dB, MMSE {mmse_db[l]:.2f} dB, "
                        f"{gain:.2f} dB above, target {REJECTION_TARGET_DB} dB")
    if not any(c["name"] == REJECTION_SET for c in cases):
        tally.judge(False, f"{REJECTION_SET} not found")

    # Hot chain, enabled and masked, against numpy on the unquantized R
    print("hot receive chain, bit-accurate IRC against double MMSE-IRC on the unquantized R")
    for case in cases:
        if case["hot"] < 0:
            continue
        for label, mask in (("enabled", case["mask"]),
                            ("masked", case["mask"] & ~(1 << case["hot"]))):
            got = measured(lib, case, "irc", mask, case["noise_var"])
            want = measured(lib, case, "double", mask, case["noise_var"])
            worst = float(np.max(np.abs(got - want)))
            tally.judge(worst <= HOT_TARGET_DB,
                        f"{case['name']} chain {case['hot']} {label}: measured {got.min():.2f} dB, "
                        f"double {want.min():.2f} dB, worst layer {worst:.3f} dB apart, "
                        f"target {HOT_TARGET_DB} dB")

    # Rank-deficient R with NOISE_VAR = 0: flagged, and finite
    print("rank-deficient R with NOISE_VAR 0")
    for case in cases:
        if not case["name"].startswith("irc_rank_"):
            continue
        for index, entry in enumerate(case["groups"]):
            group = Group(lib, case, entry, case["mask"], 0)
            flags = 0
            finite = True
            for granule in entry["granules"]:
                granule_flags, codes, outputs = fixed_irc(lib, case, group, granule, case["mask"])
                flags |= granule_flags
                finite = finite and all(np.all(np.isfinite(o)) for o in outputs)
            tally.judge(group.singular.value != 0 and flags & FLAG_NEAR_SINGULAR and finite,
                        f"{case['name']} group {index}: {len(entry['residuals'])} residuals, "
                        f"group flag {group.singular.value}, granule flags {flags:#x}")

    if unjudged:
        print(f"{len(unjudged)} set runs hold granules outside the condition range of the targets")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
