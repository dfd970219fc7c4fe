#!/usr/bin/env python3
"""Compare the C model's bit-accurate arithmetic with a second implementation
in Python integers, on random unit operands and on every channel set of one or
two layers."""

import argparse
import ctypes
import pathlib
import random
import sys

import check_double

REPO = pathlib.Path(__file__).resolve().parents[2]

RANDOM_VECTORS = 2000
SEED = 7
DET_FLOOR = 16
OUT_SHIFT = 12
FULL = (1 << 23) - 1


# Helpers as the Arithmetic chapter defines them


def rhaz(x, k):
    if k <= 0:
        return x * (1 << -k)
    magnitude = (abs(x) + (1 << (k - 1))) >> k
    return -magnitude if x < 0 else magnitude


def trunc(x, k):
    return x >> k if k > 0 else x << -k


def sat(x, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, x))


def blocknorm(values, width):
    largest = max(abs(v) for v in values)
    if largest == 0:
        return list(values), 0
    shift = largest.bit_length() - (width - 1)
    return [sat(rhaz(v, shift), width) for v in values], shift


def rsb(x):
    return 15 - (x if x >= 0 else -x - 1).bit_length()


SEEDS = [(2**32 + (129 + 2 * i)) // (2 * (129 + 2 * i)) for i in range(64)]


def recip(x):
    y = SEEDS[(x >> 17) & 63]
    for _ in range(2):
        p = (x * y) >> 23
        y = (y * ((1 << 25) - p)) >> 24
    return y


# Inverter units


def inv2(a, b, d, exponent, floor):
    fm = min(rhaz(floor, exponent), FULL)
    ap, dp = max(a, fm), max(d, fm)
    det = ap * dp - (b.real**2 + b.imag**2)
    flag = a < fm or d < fm
    if det < fm << 23:
        det = fm << 23
        flag = True
    k = det.bit_length() - 24
    r = recip(trunc(det, k))
    values, shift = blocknorm([dp * r, -b.real * r, -b.imag * r, ap * r], 24)
    return values, -47 - k - exponent + shift, int(flag)


def block_finish(values, base):
    values, shift = blocknorm(values, 24)
    if not any(values):
        return [0] * 8, -512
    exponent = base + shift
    if exponent < -511:
        return [0] * 8, -512
    if exponent > 511:
        return [FULL if v > 0 else (-FULL if v < 0 else 0) for v in values], 511
    return values, exponent


class Z:
    """Exact complex integer."""

    def __init__(self, real, imag=0):
        self.real, self.imag = real, imag

    def __mul__(self, other):
        return Z(self.real * other.real - self.imag * other.imag,
                 self.real * other.imag + self.imag * other.real)

    def __add__(self, other):
        return Z(self.real + other.real, self.imag + other.imag)

    def conj(self):
        return Z(self.real, -self.imag)


def block_op(m, op):
    entries = [[Z(m[0], m[1]), Z(m[2], m[3])], [Z(m[4], m[5]), Z(m[6], m[7])]]
    if op & 1:
        entries = [[entries[j][i].conj() for j in range(2)] for i in range(2)]
    if op & 2:
        entries = [[Z(-e.real, -e.imag) for e in row] for row in entries]
    return entries


def mul2(x, xe, xop, y, ye, yop):
    a, b = block_op(x, xop), block_op(y, yop)
    out = []
    for i in range(2):
        for j in range(2):
            z = a[i][0] * b[0][j] + a[i][1] * b[1][j]
            out += [z.real, z.imag]
    return block_finish(out, xe + ye)


def add2(operands):
    used = [(m, e, s) for m, e, s in operands if s != 0 and any(m)]
    if not used:
        return [0] * 8, -512
    top = max(e for _, e, _ in used)
    total = [0] * 8
    for m, e, s in used:
        for i in range(8):
            total[i] += s * rhaz(m[i] << 24, top - e)
    return block_finish(total, top - 24)


# One granule at P = 2


def granule(h, nant, layers, mask, noise_var, floor):
    hm = [[h[k][l] if (mask >> k) & 1 else Z(0) for l in range(layers)] for k in range(nant)]
    s = min([15] + [rsb(v) for row in hm for z in row for v in (z.real, z.imag)])
    hn = [[Z(z.real << s, z.imag << s) for z in row] for row in hm]

    # Gram, upper triangle
    sigma_n = noise_var << (2 * s)
    upper = {}
    for i in range(layers):
        for j in range(i, layers):
            acc = Z(0)
            for k in range(nant):
                acc = acc + hn[k][i].conj() * hn[k][j]
            if i == j:
                acc = acc + Z(sigma_n)
            upper[i, j] = acc
    largest = max(max(abs(z.real), abs(z.imag)) for z in upper.values())
    t = largest.bit_length() - 23 if largest else 0
    a24 = {key: Z(sat(rhaz(z.real, t), 24), sat(rhaz(z.imag, t), 24)) for key, z in upper.items()}
    sigma_m = min(rhaz(sigma_n, t), FULL)

    # INV2 on the padded block
    a = a24[0, 0].real
    b = a24[0, 1] if layers == 2 else Z(0)
    d = a24[1, 1].real if layers == 2 else 1 << 22
    (oa, obr, obi, od), eo, flag = inv2(a, b, d, 0, floor)
    mi = [[Z(oa), Z(obr, obi)], [Z(obr, -obi), Z(od)]]

    sinr, weights, wexp = [], [], []
    for l in range(layers):
        row = []
        for k in range(nant):
            acc = Z(0)
            for j in range(layers):
                acc = acc + mi[l][j] * hn[k][j].conj()
            row.append(acc)
        flat, sg = blocknorm([v for z in row for v in (z.real, z.imag)], 24)
        gm = [Z(flat[2 * k], flat[2 * k + 1]) for k in range(nant)]
        bw = sum(gm[k].real * hn[k][l].real - gm[k].imag * hn[k][l].imag for k in range(nant))
        ow = sigma_m * mi[l][l].real

        if bw <= 0:
            vb, xb, flag = 1 << 23, -16, 1
        else:
            n = bw.bit_length()
            vb, xb = trunc(bw, n - 24), sg + eo - t + n - 24 + 23
            if xb < -16:
                vb, xb, flag = 1 << 23, -16, 1
        if ow <= 0:
            vo, xo = 1 << 23, -24
        else:
            n = ow.bit_length()
            vo, xo = trunc(ow, n - 24), eo + n - 24 + 23
            if xo < -24:
                vo, xo = 1 << 23, -24
            elif xo >= 0:
                vo, xo = 1 << 23, 0
        rb, ro = recip(vb), recip(vo)

        ps = vb * ro
        q = ps.bit_length()
        mm = rhaz(ps, q - 12)
        if mm == 1 << 12:
            mm, q = 1 << 11, q + 1
        e = q - 1 + xb - xo - 47 + 16
        sinr.append(0 if e <= 0 else (0xFFFF if e >= 32 else (e << 11) | (mm - 2048)))

        wp = [v * rb for v in flat]
        wm, sw = blocknorm(wp, 18)
        weights.append(wm)
        wexp.append(max(-128, min(127, sw + sg + eo - t - 24 - xb + s)) if any(wp) else 0)

    return dict(hexp=s, aexp=t, sigma_m=sigma_m, inv=(oa, obr, obi, od), inv_exp=eo,
                flags=flag, sinr=sinr, w=weights, wexp=wexp)


def equalize(weights, wexp, nant, layers, y):
    out = []
    for l in range(layers):
        acc = Z(0)
        for k in range(nant):
            acc = acc + Z(weights[l][2 * k], weights[l][2 * k + 1]) * Z(y[2 * k], y[2 * k + 1])
        shift = -(wexp[l] + OUT_SHIFT)
        out += [sat(rhaz(acc.real, shift), 16), sat(rhaz(acc.imag, shift), 16)]
    return out


# Comparison with the C model


def c_granule(lib, case, flat):
    nant, layers = case["nant"], case["layers"]
    h = check_double.int_array(flat, 512)
    scalars = [ctypes.c_int() for _ in range(5)]
    hexp, aexp, sigma_m, inv_exp, flags = scalars
    a24, inv = (ctypes.c_int * 128)(), (ctypes.c_int * 128)()
    w, wexp, sinr = (ctypes.c_int * 512)(), (ctypes.c_int * 8)(), (ctypes.c_int * 8)()
    lib.dn_c_granule(nant, layers, layers, case["mask"], case["noise_var"], DET_FLOOR, h,
                     ctypes.byref(hexp), a24, ctypes.byref(aexp), ctypes.byref(sigma_m), inv,
                     ctypes.byref(inv_exp), w, wexp, sinr, ctypes.byref(flags))
    got = dict(hexp=hexp.value, aexp=aexp.value, sigma_m=sigma_m.value,
               inv=(inv[0], inv[2], inv[3], inv[18]), inv_exp=inv_exp.value,
               flags=flags.value & 1, sinr=list(sinr[:layers]),
               w=[list(w[64 * l: 64 * l + 2 * nant]) for l in range(layers)],
               wexp=list(wexp[:layers]))
    return got, w, wexp


def compare_sets(lib, cases):
    passed = failed = 0
    for case in cases:
        if case["layers"] > 2:
            continue
        nant, layers = case["nant"], case["layers"]
        bad = 0
        for index, g in enumerate(case["granules"]):
            h = [[Z(int(g["h"][k][l].real), int(g["h"][k][l].imag)) for l in range(layers)]
                 for k in range(nant)]
            expected = granule(h, nant, layers, case["mask"], case["noise_var"], DET_FLOOR)
            got, w, wexp = c_granule(lib, case, g["h_flat"])
            mismatch = [key for key in expected if expected[key] != got[key]]
            for y in g["y"]:
                out = (ctypes.c_int * 16)()
                lib.dn_c_equalize(nant, layers, w, wexp, OUT_SHIFT,
                                  check_double.int_array(y, 64), out)
                if list(out[: 2 * layers]) != equalize(expected["w"], expected["wexp"], nant,
                                                       layers, [int(v) for v in y]):
                    mismatch.append("equalized")
            if mismatch:
                bad += 1
                print(f"  FAIL {case['name']} granule {index}: {', '.join(sorted(set(mismatch)))}")
        print(f"  {case['name']}: {len(case['granules']) - bad} granules bit-exact")
        passed += len(case["granules"]) - bad
        failed += bad
    return passed, failed


def random_mantissa(rng):
    width = rng.choice([1, 4, 12, 20, 24])
    return rng.randint(-(1 << (width - 1)) + 1, (1 << (width - 1)) - 1)


def compare_units(lib):
    rng = random.Random(SEED)
    passed = failed = 0
    ints = lambda values: check_double.int_array(values, len(values))

    for _ in range(RANDOM_VECTORS):
        # INV2 on a Hermitian block, positive diagonal or not
        # A floor that rounds to zero is left out, because the chapter leaves it undefined.
        a, d = rng.randint(-1000, FULL), rng.randint(-1000, FULL)
        b = Z(random_mantissa(rng), random_mantissa(rng))
        exponent = rng.randint(-30, 30)
        floor = rng.randint(1, FULL)
        expected = inv2(a, b, d, exponent, floor)
        out = [ctypes.c_int() for _ in range(6)]
        lib.dn_c_inv2(a, b.real, b.imag, d, exponent, floor, *[ctypes.byref(o) for o in out])
        got = ([o.value for o in out[:4]], out[4].value, out[5].value & 1)
        if min(rhaz(floor, exponent), FULL) > 0:
            ok = got == (expected[0], expected[1], expected[2])
            passed += ok
            failed += not ok
            if not ok:
                print(f"  FAIL inv2 {a} {b.real} {b.imag} {d} {exponent} {floor}: {got}")

        # MUL2 and ADD2
        x = [random_mantissa(rng) for _ in range(8)]
        y = [random_mantissa(rng) for _ in range(8)]
        w = [random_mantissa(rng) for _ in range(8)]
        xe, ye, we = (rng.randint(-300, 300) for _ in range(3))
        xop, yop = rng.randint(0, 3), rng.randint(0, 3)
        z, ze = (ctypes.c_int * 8)(), ctypes.c_int()
        lib.dn_c_mul2(ints(x), xe, xop, ints(y), ye, yop, z, ctypes.byref(ze))
        ok = (list(z), ze.value) == mul2(x, xe, xop, y, ye, yop)
        passed += ok
        failed += not ok
        if not ok:
            print(f"  FAIL mul2 {x} {xe} {xop} {y} {ye} {yop}")

        signs = [rng.choice([-1, 0, 1]) for _ in range(3)]
        xe, ye, we = (rng.randint(-40, 40) for _ in range(3))
        lib.dn_c_add2(ints(x), xe, signs[0], ints(y), ye, signs[1], ints(w), we, signs[2], z,
                      ctypes.byref(ze))
        ok = (list(z), ze.value) == add2([(x, xe, signs[0]), (y, ye, signs[1]), (w, we, signs[2])])
        passed += ok
        failed += not ok
        if not ok:
            print(f"  FAIL add2 {x} {xe} {y} {ye} {w} {we} {signs}")
    # Exponents at the edges of the clamp range
    half = [1 << 22, 0, 0, 0, 0, 0, -(1 << 22), 1 << 21]
    z, ze = (ctypes.c_int * 8)(), ctypes.c_int()
    for total in (488, 489, 490, -533, -534, -535):
        lib.dn_c_mul2(ints(half), total // 2, 0, ints(half), total - total // 2, 0, z,
                      ctypes.byref(ze))
        ok = (list(z), ze.value) == mul2(half, total // 2, 0, half, total - total // 2, 0)
        passed += ok
        failed += not ok
        if not ok:
            print(f"  FAIL mul2 exponent edge {total}: {list(z)} {ze.value}")
    for exponent in (510, 511, -511):
        lib.dn_c_add2(ints(half), exponent, 1, ints(half), exponent, 1, ints(half), 0, 0, z,
                      ctypes.byref(ze))
        ok = (list(z), ze.value) == add2([(half, exponent, 1), (half, exponent, 1)])
        passed += ok
        failed += not ok
        if not ok:
            print(f"  FAIL add2 exponent edge {exponent}: {list(z)} {ze.value}")

    print(f"  {RANDOM_VECTORS} random and 9 edge INV2, MUL2 and ADD2 vectors, {failed} mismatches")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default=str(REPO / "build" / "model" / "libdn_model.so"))
    parser.add_argument("--cases", default=str(REPO / "dv" / "tests" / "cases"))
    args = parser.parse_args()

    lib_path = pathlib.Path(args.lib)
    if not lib_path.exists():
        print(f"model library {lib_path} not found, build it first")
        print("0 passed, 1 failed")
        return 1
    lib = check_double.load_library(lib_path)
    for name in ("dn_c_inv2", "dn_c_mul2", "dn_c_add2"):
        getattr(lib, name).restype = None

    print("unit operations against the Python arithmetic")
    passed, failed = compare_units(lib)

    print("granules of one and two layers against the Python arithmetic")
    files = sorted(pathlib.Path(args.cases).glob("*.txt"))
    if not files:
        print(f"no channel sets in {args.cases}")
        failed += 1
    cases = [check_double.read_case(path) for path in files]
    set_passed, set_failed = compare_sets(lib, cases)

    passed += set_passed
    failed += set_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
