#!/usr/bin/env python3
"""Compare the C model's bit-accurate arithmetic with a second implementation
in Python integers, on random unit operands, on random filter inputs and on
every channel set."""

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


def clamp(values, exponent):
    if exponent < -511:
        return [0] * len(values), -512
    if exponent > 511:
        return [FULL if v > 0 else (-FULL if v < 0 else 0) for v in values], 511
    return values, exponent


def inv2(a, b, d, exponent, floor):
    fm = max(1, min(rhaz(floor, exponent), FULL))
    ap, dp = max(a, fm), max(d, fm)
    det = ap * dp - (b.real**2 + b.imag**2)
    flag = a < fm or d < fm
    if det < fm << 23:
        det = fm << 23
        flag = True
    k = det.bit_length() - 24
    r = recip(trunc(det, k))
    values, shift = blocknorm([dp * r, -b.real * r, -b.imag * r, ap * r], 24)
    values, eo = clamp(values, -47 - k - exponent + shift)
    return values, eo, int(flag)


def block_finish(values, base):
    values, shift = blocknorm(values, 24)
    if not any(values):
        return [0] * 8, -512
    return clamp(values, base + shift)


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


# Inverter programs on blocks held as (mantissas, exponent)

HERM, NEG = 1, 2


def inv2_block(block, floor):
    m, e = block
    (oa, obr, obi, od), eo, flag = inv2(m[0], Z(m[2], m[3]), m[6], e, floor)
    return ([oa, 0, obr, obi, obr, -obi, od, 0], eo), flag


def mul(x, xop, y, yop):
    return mul2(x[0], x[1], xop, y[0], y[1], yop)


def add(*terms):
    return add2([(m, e, sign) for sign, (m, e) in terms])


def chain(w11, w12, w22, floor):
    c1, f1 = inv2_block(w11, floor)
    c2 = mul(w12, HERM, c1, 0)
    c3 = mul(c2, 0, w12, 0)
    c4 = add((1, w22), (-1, c3))
    c5, f5 = inv2_block(c4, floor)
    m6 = mul(c2, HERM, c5, NEG)
    c7 = mul(m6, 0, c2, 0)
    c8 = add((1, c1), (-1, c7))
    return {(0, 0): c8, (0, 1): m6, (1, 1): c5}, f1 | f5


def invert(a, psize, floor):
    """Upper inverse blocks {(r, c): block} of the padded matrix a (dict of blocks)."""
    if psize == 2:
        block, flag = inv2_block(a[0, 0], floor)
        return {(0, 0): block}, flag
    if psize == 4:
        return chain(a[0, 0], a[0, 1], a[1, 1], floor)

    c1, flag = chain(a[0, 0], a[0, 1], a[1, 1], floor)

    def c1_at(i, j):
        return (c1[0, 1], HERM) if (i, j) == (1, 0) else (c1[i, j], 0)

    # C2 = W12^H C1
    c2 = {}
    for i in range(2):
        for j in range(2):
            products = [mul(a[m, 2 + i], HERM, *c1_at(m, j)) for m in range(2)]
            c2[i, j] = add((1, products[0]), (1, products[1]))

    # C4 = W22 - C2 W12
    c4 = {}
    for i, j in ((0, 0), (0, 1), (1, 1)):
        products = [mul(c2[i, m], 0, a[m, 2 + j], 0) for m in range(2)]
        c4[i, j] = add((-1, products[0]), (-1, products[1]), (1, a[2 + i, 2 + j]))

    c5, f5 = chain(c4[0, 0], c4[0, 1], c4[1, 1], floor)

    def c5_at(i, j):
        return (c5[0, 1], HERM) if (i, j) == (1, 0) else (c5[i, j], 0)

    # N6 = -C2^H C5
    n6 = {}
    for i in range(2):
        for j in range(2):
            products = [mul(c2[m, i], HERM, *c5_at(m, j)) for m in range(2)]
            n6[i, j] = add((-1, products[0]), (-1, products[1]))

    # C8 = C1 - N6 C2
    out = {}
    for i, j in ((0, 0), (0, 1), (1, 1)):
        products = [mul(n6[i, m], 0, c2[m, j], 0) for m in range(2)]
        out[i, j] = add((-1, products[0]), (-1, products[1]), (1, c1[i, j]))
    for i in range(2):
        for j in range(2):
            out[i, 2 + j] = n6[i, j]
    for (i, j), block in c5.items():
        out[2 + i, 2 + j] = block
    return out, flag | f5


def filter_rows(blocks, layers):
    """Rows of the inverse aligned as the filter reads them: (Mi, Er)."""
    def block(r, c):
        return blocks.get((min(r, c), max(r, c)), ([0] * 8, -512))

    def nonzero(r, c):
        m, _ = block(r, c)
        return any(m[i] for i in (0, 2, 3, 6)) if r == c else any(m)

    mi = [[Z(0)] * layers for _ in range(layers)]
    er = [-512] * layers
    for l in range(layers):
        r = l // 2
        exponents = [block(r, c)[1] for c in range(4) if 2 * c < layers and nonzero(r, c)]
        if not exponents:
            continue
        er[l] = max(exponents)
        for j in range(layers):
            i0, j0 = min(l, j), max(l, j)
            m, e = block(i0 // 2, j0 // 2)
            if not nonzero(i0 // 2, j0 // 2):
                continue
            index = 2 * (2 * (i0 % 2) + j0 % 2)
            re, im = m[index], 0 if i0 == j0 else m[index + 1]
            if l > j:
                im = -im
            mi[l][j] = Z(rhaz(re, er[l] - e), rhaz(im, er[l] - e))
    return mi, er


def filter_granule(hn, nant, layers, t, sigma_m, s, blocks):
    mi, er = filter_rows(blocks, layers)
    flag = 0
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
            vb, xb = trunc(bw, n - 24), sg + er[l] - t + n - 24 + 23
            if xb < -16:
                vb, xb, flag = 1 << 23, -16, 1
        if ow <= 0:
            vo, xo = 1 << 23, -24
        else:
            n = ow.bit_length()
            vo, xo = trunc(ow, n - 24), er[l] + n - 24 + 23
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
        wexp.append(max(-128, min(127, sw + sg + er[l] - t - 24 - xb + s)) if any(wp) else 0)
    return dict(sinr=sinr, w=weights, wexp=wexp), flag


# One granule


def psize_of(layers):
    return 2 if layers <= 2 else (4 if layers <= 4 else 8)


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

    # Pad and split into blocks of exponent 0
    psize = psize_of(layers)

    def entry(i, j):
        if i < layers and j < layers:
            return a24[i, j] if i <= j else a24[j, i].conj()
        return Z(1 << 22 if i == j else 0)

    a = {}
    for r in range(psize // 2):
        for c in range(psize // 2):
            m = []
            for e in range(4):
                z = entry(2 * r + e // 2, 2 * c + e % 2)
                m += [z.real, z.imag]
            a[r, c] = (m, 0)

    blocks, flag = invert(a, psize, floor)
    result, filter_flag = filter_granule(hn, nant, layers, t, sigma_m, s, blocks)
    inv_blk = [0] * 128
    inv_bexp = [-512] * 16
    for (r, c), (m, e) in blocks.items():
        inv_blk[8 * (4 * r + c): 8 * (4 * r + c) + 8] = m
        inv_bexp[4 * r + c] = e
    result.update(hexp=s, aexp=t, sigma_m=sigma_m, inv_blk=inv_blk, inv_bexp=inv_bexp,
                  flags=flag | filter_flag)
    return result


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
    hexp, aexp, sigma_m, flags = (ctypes.c_int() for _ in range(4))
    a24, inv_blk, inv_bexp = (ctypes.c_int * 128)(), (ctypes.c_int * 128)(), (ctypes.c_int * 16)()
    w, wexp, sinr = (ctypes.c_int * 512)(), (ctypes.c_int * 8)(), (ctypes.c_int * 8)()
    lib.dn_c_granule(nant, layers, layers, case["mask"], case["noise_var"], DET_FLOOR, h,
                     ctypes.byref(hexp), a24, ctypes.byref(aexp), ctypes.byref(sigma_m), inv_blk,
                     inv_bexp, w, wexp, sinr, ctypes.byref(flags))

    # The monitor's inverter entry point must give the same blocks from A24 alone
    alone_blk, alone_bexp = (ctypes.c_int * 128)(), (ctypes.c_int * 16)()
    lib.dn_c_invert(layers, a24, DET_FLOOR, alone_blk, alone_bexp)

    got = dict(hexp=hexp.value, aexp=aexp.value, sigma_m=sigma_m.value,
               inv_blk=list(inv_blk), inv_bexp=list(inv_bexp), flags=flags.value,
               inverse_from_a24=(list(alone_blk), list(alone_bexp)),
               sinr=list(sinr[:layers]),
               w=[list(w[64 * l: 64 * l + 2 * nant]) for l in range(layers)],
               wexp=list(wexp[:layers]))
    return got, w, wexp


def c_filter(lib, nant, layers, hn, hexp, inv_blk, inv_bexp, aexp, sigma_m):
    flat = [0] * 512
    for k in range(nant):
        for l in range(layers):
            flat[2 * (8 * k + l)] = hn[k][l].real
            flat[2 * (8 * k + l) + 1] = hn[k][l].imag
    ints = check_double.int_array
    w, wexp, sinr, flags = (ctypes.c_int * 512)(), (ctypes.c_int * 8)(), (ctypes.c_int * 8)(), ctypes.c_int()
    lib.dn_c_filter(nant, layers, ints(flat, 512), hexp, ints(inv_blk, 128), ints(inv_bexp, 16),
                    aexp, sigma_m, w, wexp, sinr, ctypes.byref(flags))
    return dict(sinr=list(sinr[:layers]), w=[list(w[64 * l: 64 * l + 2 * nant]) for l in range(layers)],
                wexp=list(wexp[:layers])), flags.value, list(w), list(wexp), list(sinr)


def compare_sets(lib, cases):
    passed = failed = 0
    for case in cases:
        nant, layers = case["nant"], case["layers"]
        bad = 0
        for index, g in enumerate(case["granules"]):
            h = [[Z(int(g["h"][k][l].real), int(g["h"][k][l].imag)) for l in range(layers)]
                 for k in range(nant)]
            expected = granule(h, nant, layers, case["mask"], case["noise_var"], DET_FLOOR)
            expected["inverse_from_a24"] = (expected["inv_blk"], expected["inv_bexp"])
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
        # INV2 on a Hermitian block, positive diagonal or not, at any exponent
        a, d = rng.randint(-1000, FULL), rng.randint(-1000, FULL)
        b = Z(random_mantissa(rng), random_mantissa(rng))
        exponent = rng.choice([rng.randint(-30, 30), rng.randint(-512, 511)])
        floor = rng.randint(1, FULL)
        expected = inv2(a, b, d, exponent, floor)
        out = [ctypes.c_int() for _ in range(6)]
        lib.dn_c_inv2(a, b.real, b.imag, d, exponent, floor, *[ctypes.byref(o) for o in out])
        got = ([o.value for o in out[:4]], out[4].value, out[5].value & 1)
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


FILTER_VECTORS = 300


def compare_filter(lib):
    """Random inverse blocks, with spread and zero exponents, through the filter."""
    rng = random.Random(SEED + 1)
    passed = failed = 0
    for index in range(FILTER_VECTORS):
        layers = rng.randint(1, 8)
        nant = rng.choice([1, 4, 8, 16, 32])
        psize = psize_of(layers)
        hexp = rng.randint(0, 6)
        hn = [[Z(rng.randint(-32767, 32767) >> 3, rng.randint(-32767, 32767) >> 3)
               for _ in range(layers)] for _ in range(nant)]
        blocks = {}
        base = rng.randint(-60, -20)
        for r in range(psize // 2):
            for c in range(r, psize // 2):
                if rng.random() < 0.1:
                    continue
                m = [random_mantissa(rng) for _ in range(8)]
                if r == c and rng.random() < 0.1:
                    m[0] = m[2] = m[3] = m[6] = 0
                elif r == c:
                    m[0], m[6] = abs(m[0]) + 1, abs(m[6]) + 1
                blocks[r, c] = (m, base + rng.randint(-12, 12))
        inv_blk = [0] * 128
        inv_bexp = [-512] * 16
        for (r, c), (m, e) in blocks.items():
            inv_blk[8 * (4 * r + c): 8 * (4 * r + c) + 8] = m
            inv_bexp[4 * r + c] = e
        aexp = rng.randint(-10, 30)
        sigma_m = rng.randint(0, FULL)

        expected, flag = filter_granule(hn, nant, layers, aexp, sigma_m, hexp, blocks)
        got, got_flags, w, wexp, sinr = c_filter(lib, nant, layers, hn, hexp, inv_blk, inv_bexp,
                                                 aexp, sigma_m)
        unused = any(w[64 * l + i] for l in range(8) for i in range(64) if l >= layers or i >= 2 * nant)
        unused |= any(wexp[layers:]) or any(sinr[layers:])
        ok = got == expected and got_flags == flag and not unused
        passed += ok
        failed += not ok
        if not ok:
            print(f"  FAIL filter vector {index}: {layers} layers, {nant} antennas")
    print(f"  {FILTER_VECTORS} random filter vectors of 1 to 8 layers, {failed} mismatches")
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
    for name in ("dn_c_inv2", "dn_c_mul2", "dn_c_add2", "dn_c_filter"):
        getattr(lib, name).restype = None

    print("unit operations against the Python arithmetic")
    passed, failed = compare_units(lib)

    print("filter against the Python arithmetic")
    filter_passed, filter_failed = compare_filter(lib)
    passed += filter_passed
    failed += filter_failed

    print("granules of 1 to 8 layers against the Python arithmetic")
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
