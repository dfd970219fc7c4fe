#!/usr/bin/env python3
"""Check the model's double-precision MMSE path against numpy.linalg, and the
bit-accurate path against the double path for the accuracy targets."""

import argparse
import ctypes
import math
import pathlib
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]

DFLAG_SINGULAR = 0x1
DFLAG_ZERO_GAIN = 0x2
GFLAG_NEAR_SINGULAR = 0x1

DOUBLE_TOLERANCE = 1e-9
SINGULAR_CONDITION = 1e11
ZERO_GAIN = 1e-12

# Targets of the Arithmetic chapter
EQ_ERROR_TARGET_DB = -40.0
SINR_TARGET_DB = 0.3
SINR_RANGE_DB = 30.0
OUT_SHIFT = 12
DET_FLOOR = 16

NANT_LIMIT = 32
NLAYER_LIMIT = 8

IntArray = ctypes.POINTER(ctypes.c_int)
DoubleArray = ctypes.POINTER(ctypes.c_double)


def load_library(path):
    """Load the model and declare the functions used here."""
    lib = ctypes.CDLL(str(path))
    lib.dn_d_granule.restype = ctypes.c_uint32
    lib.dn_d_granule.argtypes = [ctypes.c_int] * 3 + [ctypes.c_uint32] * 2 + [
        IntArray,
        DoubleArray,
        DoubleArray,
        DoubleArray,
    ]
    lib.dn_d_equalize.restype = None
    lib.dn_d_equalize.argtypes = [ctypes.c_int, ctypes.c_int, DoubleArray, IntArray, DoubleArray]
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
    lib.dn_c_residual.restype = ctypes.c_double
    lib.dn_c_residual.argtypes = [ctypes.c_int, IntArray, IntArray, IntArray, ctypes.c_uint32,
                                  DoubleArray, IntArray]
    return lib


def read_case(path):
    """Parse one channel set written by gen_channels.py."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("#"):
        raise ValueError(f"{path.name}: missing comment line")
    fields = [int(v) for v in lines[1].split()]
    if len(fields) != 11:
        raise ValueError(f"{path.name}: header has {len(fields)} fields")
    nant, layers, mask, noise_var, granules, res, qam, _, snr, cond, kind = fields
    scale = math.sqrt(2.0) if qam == 4 else math.sqrt(10.0)
    case = dict(
        name=path.name,
        nant=nant,
        layers=layers,
        mask=mask,
        noise_var=noise_var,
        snr=snr,
        cond=cond,
        kind=kind,
        granules=[],
    )
    row = 2
    for _ in range(granules):
        values = np.array([int(v) for v in lines[row].split()], dtype=np.int64)
        if values.size != 2 * nant * layers:
            raise ValueError(f"{path.name}: line {row + 1} has {values.size} values")
        h = (values[0::2] + 1j * values[1::2]).reshape(nant, layers)
        row += 1
        samples = []
        symbols = []
        for _ in range(res):
            values = np.array([int(v) for v in lines[row].split()], dtype=np.int64)
            if values.size != 2 * nant + 2 * layers:
                raise ValueError(f"{path.name}: line {row + 1} has {values.size} values")
            samples.append(values[: 2 * nant])
            symbols.append((values[2 * nant :: 2] + 1j * values[2 * nant + 1 :: 2]) / scale)
            row += 1
        case["granules"].append(dict(h=h, h_flat=values_of(h), y=samples, s=symbols))
    if row != len(lines):
        raise ValueError(f"{path.name}: {len(lines) - row} lines left over")
    return case


def values_of(h):
    """Flatten an estimate matrix to interleaved I and Q, antenna-major."""
    flat = np.empty(2 * h.size, dtype=np.int64)
    flat[0::2] = h.real.reshape(-1)
    flat[1::2] = h.imag.reshape(-1)
    return flat


def int_array(values, size):
    """Return a ctypes int array of the given size holding the values."""
    array = (ctypes.c_int * size)()
    for i, v in enumerate(values):
        array[i] = int(v)
    return array


def numpy_mmse(h, mask, noise_var):
    """Unbiased MMSE weights, gain and SINR, or None when A is singular."""
    nant, layers = h.shape
    enabled = np.array([(mask >> k) & 1 for k in range(nant)], dtype=float)
    hm = h * enabled[:, None]
    a = hm.conj().T @ hm + noise_var * np.eye(layers)
    if np.linalg.cond(a) > SINGULAR_CONDITION:
        return None
    g = np.linalg.inv(a) @ hm.conj().T
    beta = np.real(np.diag(g @ hm))
    w = np.zeros_like(g)
    sinr = np.zeros(layers)
    for l in range(layers):
        if beta[l] <= ZERO_GAIN:
            continue
        w[l] = g[l] / beta[l]
        sinr[l] = beta[l] / (1.0 - beta[l]) if beta[l] < 1.0 else math.inf
    return w, beta, sinr


def relative_error(got, expected):
    """Frobenius norm of the difference over the norm of the expected value."""
    norm = np.linalg.norm(expected)
    diff = np.linalg.norm(got - expected)
    if norm == 0:
        return 0.0 if diff == 0 else math.inf
    return diff / norm


def double_path(lib, case, granule):
    """Run the model's double path on one granule."""
    nant = case["nant"]
    layers = case["layers"]
    w = (ctypes.c_double * (2 * NLAYER_LIMIT * NANT_LIMIT))()
    beta = (ctypes.c_double * NLAYER_LIMIT)()
    sinr = (ctypes.c_double * NLAYER_LIMIT)()
    h = int_array(granule["h_flat"], 2 * nant * layers)
    flags = lib.dn_d_granule(nant, layers, layers, case["mask"], case["noise_var"], h, w, beta, sinr)
    weights = np.array(w[:]).reshape(NLAYER_LIMIT, NANT_LIMIT, 2)
    weights = weights[:layers, :nant, 0] + 1j * weights[:layers, :nant, 1]
    outputs = []
    for y in granule["y"]:
        out = (ctypes.c_double * (2 * NLAYER_LIMIT))()
        lib.dn_d_equalize(nant, layers, w, int_array(y, 2 * NANT_LIMIT), out)
        outputs.append(np.array(out[0 : 2 * layers : 2]) + 1j * np.array(out[1 : 2 * layers : 2]))
    return flags, weights, np.array(beta[:layers]), np.array(sinr[:layers]), outputs


def check_double_granule(lib, case, granule):
    """Compare one granule's double path with numpy. Return (ok, worst error, note)."""
    flags, weights, beta, sinr, outputs = double_path(lib, case, granule)
    reference = numpy_mmse(granule["h"], case["mask"], case["noise_var"])

    # Singular A must be reported by both
    if reference is None:
        ok = bool(flags & DFLAG_SINGULAR)
        return ok, 0.0, "" if ok else "numpy finds A singular, model does not"
    if flags & DFLAG_SINGULAR:
        return False, math.inf, "model finds A singular, numpy does not"

    w_ref, beta_ref, sinr_ref = reference
    worst = 0.0
    for l in range(case["layers"]):
        zero_ref = beta_ref[l] <= ZERO_GAIN
        if zero_ref:
            if not flags & DFLAG_ZERO_GAIN or np.any(weights[l] != 0):
                return False, math.inf, f"layer {l} has zero gain in numpy only"
            continue
        worst = max(worst, relative_error(weights[l], w_ref[l]))
        worst = max(worst, abs(beta[l] - beta_ref[l]) / abs(beta_ref[l]))
        if math.isinf(sinr_ref[l]) or math.isinf(sinr[l]):
            if not (math.isinf(sinr_ref[l]) and math.isinf(sinr[l])):
                worst = max(worst, 1.0 / DOUBLE_TOLERANCE) if case["noise_var"] else worst
        else:
            worst = max(worst, abs(sinr[l] - sinr_ref[l]) / sinr_ref[l])

    for y, out in zip(granule["y"], outputs):
        y_complex = y[0::2] + 1j * y[1::2]
        worst = max(worst, relative_error(out, w_ref @ y_complex))
    return worst <= DOUBLE_TOLERANCE, worst, ""


def sinr_decode(code):
    """Value of a 16-bit SINR code."""
    exponent = code >> 11
    if exponent == 0:
        return 0.0
    return (2048 + (code & 0x7FF)) * 2.0 ** (exponent - 27)


def fixed_path(lib, case, granule):
    """Run the bit-accurate path on one granule and return SINR codes and outputs."""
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
        nant, layers, layers, case["mask"], case["noise_var"], DET_FLOOR, h,
        ctypes.byref(hexp), a24, ctypes.byref(aexp), ctypes.byref(sigma_m), inv_blk,
        inv_bexp, w, wexp, sinr, ctypes.byref(flags),
    )
    outputs = []
    for y in granule["y"]:
        out = (ctypes.c_int * 16)()
        lib.dn_c_equalize(nant, layers, w, wexp, OUT_SHIFT, int_array(y, 64), out)
        outputs.append(
            (np.array(out[0 : 2 * layers : 2]) + 1j * np.array(out[1 : 2 * layers : 2]))
            / 2.0**OUT_SHIFT
        )
    return flags.value & 0xFFFFFFFF, [sinr[l] for l in range(layers)], outputs


def check_accuracy(lib, case):
    """Equalized error and SINR of the bit-accurate path against the double path.

    Returns a list of (name, ok, figure) and whether the set was run."""
    error_power = 0.0
    count = 0
    sinr_worst = 0.0
    sinr_count = 0
    for granule in case["granules"]:
        flags, sinr_codes, outputs = fixed_path(lib, case, granule)
        _, _, beta, sinr, reference = double_path(lib, case, granule)
        for out, ref in zip(outputs, reference):
            error_power += float(np.sum(np.abs(out - ref) ** 2))
            count += len(ref)
        for l, code in enumerate(sinr_codes):
            if not 0 < sinr[l] <= 10.0 ** (SINR_RANGE_DB / 10.0):
                continue
            got = sinr_decode(code)
            diff = math.inf if got <= 0 else abs(10 * math.log10(got / sinr[l]))
            sinr_worst = max(sinr_worst, diff)
            sinr_count += 1

    results = []
    error_db = 10 * math.log10(error_power / count) if error_power > 0 else -math.inf
    results.append(("equalized error", error_db <= EQ_ERROR_TARGET_DB, f"{error_db:.1f} dB"))
    if sinr_count:
        results.append(
            ("SINR", sinr_worst <= SINR_TARGET_DB, f"{sinr_worst:.3f} dB over {sinr_count} layers")
        )
    return results


RESIDUAL_KAPPA_LIMIT = 1000.0
RESIDUAL_SCALE = 2.0**-20


def padded_size(layers):
    return 2 if layers <= 2 else (4 if layers <= 4 else 8)


def assembled_inverse(inv_blk, inv_bexp, layers):
    """Minv in the scale of A24, rows aligned as the filter reads the upper blocks."""
    def block(r, c):
        b = 4 * min(r, c) + max(r, c)
        return inv_blk[8 * b: 8 * b + 8], inv_bexp[b]

    def rhaz(x, k):
        if k <= 0:
            return x * (1 << -k)
        magnitude = (abs(x) + (1 << (k - 1))) >> k
        return -magnitude if x < 0 else magnitude

    def nonzero(r, c):
        m, _ = block(r, c)
        return any(m[i] for i in (0, 2, 3, 6)) if r == c else any(m)

    minv = np.zeros((layers, layers), dtype=complex)
    for l in range(layers):
        r = l // 2
        exponents = [block(r, c)[1] for c in range(4) if 2 * c < layers and nonzero(r, c)]
        if not exponents:
            continue
        row_exp = max(exponents)
        for j in range(layers):
            i0, j0 = min(l, j), max(l, j)
            m, e = block(i0 // 2, j0 // 2)
            if not nonzero(i0 // 2, j0 // 2):
                continue
            index = 2 * (2 * (i0 % 2) + j0 % 2)
            re, im = m[index], 0 if i0 == j0 else m[index + 1]
            if l > j:
                im = -im
            minv[l, j] = complex(rhaz(re, row_exp - e), rhaz(im, row_exp - e)) * 2.0**row_exp
    return minv


def check_residual(lib, case, granule):
    """Inverse residual of one granule in numpy and in the model's helper.

    Returns (bound applies, residual over bound, helper agrees)."""
    layers = case["layers"]
    psize = padded_size(layers)
    h = int_array(granule["h_flat"], 512)
    hexp, aexp, sigma_m, flags = (ctypes.c_int() for _ in range(4))
    a24 = (ctypes.c_int * 128)()
    inv_blk = (ctypes.c_int * 128)()
    inv_bexp = (ctypes.c_int * 16)()
    w = (ctypes.c_int * 512)()
    wexp = (ctypes.c_int * 8)()
    sinr = (ctypes.c_int * 8)()
    lib.dn_c_granule(
        case["nant"], layers, layers, case["mask"], case["noise_var"], DET_FLOOR, h,
        ctypes.byref(hexp), a24, ctypes.byref(aexp), ctypes.byref(sigma_m), inv_blk,
        inv_bexp, w, wexp, sinr, ctypes.byref(flags),
    )
    a = np.array([complex(a24[2 * (8 * i + j)], a24[2 * (8 * i + j) + 1])
                  for i in range(psize) for j in range(psize)]).reshape(psize, psize)
    kappa = np.linalg.cond(a)
    minv = assembled_inverse(list(inv_blk), list(inv_bexp), layers)
    residual = np.max(np.abs(a[:layers, :layers] @ minv - np.eye(layers)))

    # The helper recomputes the flag from A24 alone, without the filter's gain clamp
    helper_kappa = ctypes.c_double()
    helper_flags = ctypes.c_int()
    helper = lib.dn_c_residual(layers, a24, inv_blk, inv_bexp, DET_FLOOR,
                               ctypes.byref(helper_kappa), ctypes.byref(helper_flags))
    inverter_flag = helper_flags.value & GFLAG_NEAR_SINGULAR
    # Far above the kappa limit the two eigenvalue solvers need not agree
    if kappa > 1e6:
        kappa_agrees = helper_kappa.value > RESIDUAL_KAPPA_LIMIT
    else:
        kappa_agrees = abs(helper_kappa.value - kappa) <= 1e-6 * kappa
    agrees = kappa_agrees and abs(helper - residual) <= 1e-9 * residual + 1e-15
    applies = not inverter_flag and kappa <= RESIDUAL_KAPPA_LIMIT
    return applies, residual / (kappa * RESIDUAL_SCALE), agrees


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default=str(REPO / "build" / "model" / "libdn_model.so"))
    parser.add_argument("--cases", default=str(REPO / "dv" / "tests" / "cases"))
    args = parser.parse_args()

    passed = 0
    failed = 0
    lib_path = pathlib.Path(args.lib)
    if not lib_path.exists():
        print(f"model library {lib_path} not found, build it first")
        print("0 passed, 1 failed")
        return 1
    lib = load_library(lib_path)
    files = sorted(pathlib.Path(args.cases).glob("*.txt"))
    if not files:
        print(f"no channel sets in {args.cases}")
        print("0 passed, 1 failed")
        return 1

    # Double path against numpy.linalg, every granule of every set
    print(f"double path against numpy.linalg, {len(files)} channel sets")
    worst = 0.0
    worst_name = ""
    cases = []
    for path in files:
        try:
            case = read_case(path)
        except ValueError as error:
            print(f"  FAIL {error}")
            failed += 1
            continue
        cases.append(case)
        set_failed = 0
        for index, granule in enumerate(case["granules"]):
            ok, error, note = check_double_granule(lib, case, granule)
            if error > worst:
                worst, worst_name = error, case["name"]
            if ok:
                passed += 1
            else:
                failed += 1
                set_failed += 1
                print(f"  FAIL {case['name']} granule {index}: error {error:.3g} {note}")
        print(f"  {case['name']}: {len(case['granules']) - set_failed} granules match")
    print(f"worst relative error {worst:.3g} ({worst_name})")

    # Bit-accurate path against the double path, full-rank sets with noise
    print("bit-accurate path against the double path")
    for case in cases:
        if case["kind"] >= 2 or case["noise_var"] == 0:
            continue
        for name, ok, figure in check_accuracy(lib, case):
            print(f"  {'ok  ' if ok else 'FAIL'} {case['name']} {name} {figure}")
            passed += ok
            failed += not ok

    # Inverse residual bound on every granule where it applies
    print("inverse residual against kappa 2^-20")
    for case in cases:
        applied = 0
        worst = 0.0
        for index, granule in enumerate(case["granules"]):
            applies, ratio, agrees = check_residual(lib, case, granule)
            if not agrees:
                failed += 1
                print(f"  FAIL {case['name']} granule {index}: residual helper differs from numpy")
            else:
                passed += 1
            if applies:
                applied += 1
                worst = max(worst, ratio)
                ok = ratio <= 1.0
                passed += ok
                failed += not ok
                if not ok:
                    print(f"  FAIL {case['name']} granule {index}: residual {ratio:.3g} of the bound")
        print(f"  {case['name']}: bound applies to {applied} granules, worst {worst:.3g} of the bound")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
