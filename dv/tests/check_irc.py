#!/usr/bin/env python3
"""Compare the C model's IRC arithmetic with a second implementation in Python
integers, and its double MMSE-IRC path with numpy.linalg."""

import argparse
import ctypes
import math
import pathlib
import random
import sys

import numpy as np

import check_arith
import check_double
from check_arith import Z, blocknorm, psize_of, rhaz, sat, trunc

REPO = pathlib.Path(__file__).resolve().parents[2]

SEED = 11
GROUPS = 100
STRESS_GROUPS = 40
NANT_LIMIT = 32
NLAYER_LIMIT = 8
LANES = 16
WORDS = 544
LAYER_POWER = 524288.0
DOUBLE_TOLERANCE = 1e-9


# Covariance arithmetic as the Arithmetic chapter defines it


def bitlen(v):
    return v.bit_length()


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


RSEED = {i: (math.isqrt((1 << 56) // (2 * i + 1)) + 1) // 2 for i in range(32, 128)}


def rsqrt(p):
    assert p >= 1 << 21
    b = bitlen(p) - 1
    e = (b - 22) // 2
    pm = trunc(p, 2 * e)
    y = RSEED[pm >> 17]
    for _ in range(2):
        t = trunc(y * y, 24)
        v = trunc(pm * t, 22)
        y = trunc(y * (3 * (1 << 24) - v), 25)
    return y, e


def unpack(nant, raw):
    d = [sext(raw[k // 2] >> (16 * (k % 2)), 5) for k in range(nant)]
    m = {}
    entry = 0
    for i in range(nant):
        for j in range(i, nant):
            word = raw[LANES + entry] & 0xFFFFFFFF
            m[i, j] = Z(sext(word, 16), sext(word >> 16, 16))
            entry += 1
    return d, m


def cov_invert(nant, mask, noise_var, floor, raw):
    d, m = unpack(nant, raw)
    on = [(mask >> k) & 1 for k in range(nant)]

    # Shift c and working matrix X
    um = [2 * d[i] + bitlen(max(m[i, i].real, 0)) for i in range(nant) if on[i]]
    u = max(um + [bitlen(noise_var)]) + 1
    c = u - 22
    x = {}
    for i in range(nant):
        for j in range(i, nant):
            if i == j and on[i]:
                v = Z(sat(rhaz(m[i, i].real, c - 2 * d[i]) + rhaz(noise_var, c), 24))
            elif i == j:
                v = Z(1 << 22)
            elif on[i] and on[j]:
                shift = c - d[i] - d[j]
                v = Z(sat(rhaz(m[i, j].real, shift), 24), sat(rhaz(m[i, j].imag, shift), 24))
            else:
                v = Z(0)
            x[i, j] = v
            x[j, i] = v.conj()

    # Cholesky with the pivot floor
    pf = floor << 21
    l, y, e, pivot = {}, [0] * nant, [0] * nant, [0] * nant
    floored = False
    for j in range(nant):
        a = {}
        for i in range(j, nant):
            acc = Z(x[i, j].real << 22, x[i, j].imag << 22)
            for k in range(j):
                p = l[i, k] * l[j, k].conj()
                acc = Z(acc.real - p.real, acc.imag - p.imag)
            a[i] = acc
        pivot[j] = a[j].real
        if pivot[j] < pf:
            pivot[j], floored = pf, True
        y[j], e[j] = rsqrt(pivot[j])
        pm = trunc(pivot[j], 2 * e[j])
        l[j, j] = Z(rhaz(pm * y[j], 35 - e[j]))
        for i in range(j + 1, nant):
            am = Z(sat(rhaz(a[i].real, e[j] + 10), 26), sat(rhaz(a[i].imag, e[j] + 10), 26))
            l[i, j] = Z(sat(rhaz(am.real * y[j], 25), 24), sat(rhaz(am.imag * y[j], 25), 24))

    # Triangular inverse
    gv = max(bitlen(y[i]) - 35 - e[i] for i in range(nant)) - 19
    v = {}
    clamped = False
    for i in range(nant):
        v[i, i] = Z(rhaz(y[i], 35 + e[i] + gv))
    for i in range(1, nant):
        for j in range(i):
            s = Z(0)
            for k in range(j, i):
                s = s + l[i, k] * v[k, j]
            parts = []
            for part in (s.real, s.imag):
                r = rhaz(part, e[i] + 9)
                sr = sat(r, 28)
                w = rhaz(-sr * y[i], 26)
                clamped |= sr != r or sat(w, 24) != w
                parts.append(sat(w, 24))
            v[i, j] = Z(*parts)

    # Q = V^H V, upper triangle
    keys = [(i, j) for i in range(nant) for j in range(i, nant)]
    qw = []
    for i, j in keys:
        acc = Z(0)
        for k in range(j, nant):
            acc = acc + v[k, i].conj() * v[k, j]
        qw += [acc.real, acc.imag]
    flat, sq = blocknorm(qw, 24)
    q = {key: Z(flat[2 * n], flat[2 * n + 1]) for n, key in enumerate(keys)}
    qexp = 2 * gv + sq + 22 - c
    return dict(c=c, x=x, l=l, y=y, e=e, pivot=pivot, gv=gv, v=v, sq=sq, q=q, qexp=qexp,
                singular=int(floored or clamped))


def whiten(nant, nlayer, q, qexp, hn, s):
    def qf(k, m):
        return q[k, m] if k <= m else q[m, k].conj()

    bw = []
    for k in range(nant):
        for l in range(nlayer):
            acc = Z(0)
            for m in range(nant):
                acc = acc + qf(k, m) * hn[m][l]
            bw += [acc.real, acc.imag]
    flat, sb = blocknorm(bw, 16)
    bm = [[Z(flat[2 * (k * nlayer + l)], flat[2 * (k * nlayer + l) + 1]) for l in range(nlayer)]
          for k in range(nant)]
    return bm, sb, 2 * s - sb - qexp


def irc_filter(bm, nant, layers, t, one_m, s, blocks):
    """Filter rows from bm, gain from the complement, as in MMSE mode otherwise."""
    mi, er = check_arith.filter_rows(blocks, layers)
    flag = 0
    sinr, weights, wexp = [], [], []
    for l in range(layers):
        row = []
        for k in range(nant):
            acc = Z(0)
            for j in range(layers):
                acc = acc + mi[l][j] * bm[k][j].conj()
            row.append(acc)
        flat, sg = blocknorm([v for z in row for v in (z.real, z.imag)], 24)
        ow = one_m * mi[l][l].real
        if ow <= 0:
            vo, xo = 1 << 23, -24
        else:
            n = ow.bit_length()
            vo, xo = trunc(ow, n - 24), er[l] + n - 24 + 23
            if xo < -24:
                vo, xo = 1 << 23, -24
            elif xo >= 0:
                vo, xo = 1 << 23, 0
        bi = (1 << 47) - (vo << (xo + 24))
        if bi <= 0:
            vb, xb, flag = 1 << 23, -16, 1
        else:
            n = bi.bit_length()
            vb, xb = trunc(bi, n - 24), -47 + n - 24 + 23
            if xb < -16:
                vb, xb, flag = 1 << 23, -16, 1
        rb, ro = check_arith.recip(vb), check_arith.recip(vo)

        ps = vb * ro
        qn = ps.bit_length()
        mm = rhaz(ps, qn - 12)
        if mm == 1 << 12:
            mm, qn = 1 << 11, qn + 1
        e = qn - 1 + xb - xo - 47 + 16
        sinr.append(0 if e <= 0 else (0xFFFF if e >= 32 else (e << 11) | (mm - 2048)))

        wp = [v * rb for v in flat]
        wm, sw = blocknorm(wp, 18)
        weights.append(wm)
        wexp.append(max(-128, min(127, sw + sg + er[l] - t - 24 - xb + s)) if any(wp) else 0)
    return dict(sinr=sinr, w=weights, wexp=wexp), flag


def granule_irc(h, nant, nlayer, layers, mask, floor, cov, missing):
    hm = [[h[k][l] if (mask >> k) & 1 and l < layers else Z(0) for l in range(nlayer)]
          for k in range(nant)]
    s = min([15] + [check_arith.rsb(v) for row in hm for z in row for v in (z.real, z.imag)])
    hn = [[Z(z.real << s, z.imag << s) for z in row] for row in hm]
    if missing:
        bm, sb, uexp = [[Z(0)] * nlayer for _ in range(nant)], 0, 0
    else:
        bm, sb, uexp = whiten(nant, nlayer, cov["q"], cov["qexp"], hn, s)

    # IRC Gram, shift from the largest diagonal
    one_n = 1 << min(max(uexp, 0), 61)
    upper = {}
    for i in range(layers):
        for j in range(i, layers):
            acc = Z(0)
            for k in range(nant):
                acc = acc + hn[k][i].conj() * bm[k][j]
            upper[i, j] = Z(acc.real + one_n) if i == j else acc
    largest = max(abs(upper[i, i].real) for i in range(layers))
    t = largest.bit_length() - 23 if largest else 0
    a24 = {key: Z(sat(rhaz(z.real, t), 24), sat(rhaz(z.imag, t), 24)) for key, z in upper.items()}
    one_m = min(rhaz(one_n, t), check_arith.FULL)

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
    blocks, flag = check_arith.invert(a, psize, floor)
    result, filter_flag = irc_filter(bm, nant, layers, t, one_m, s, blocks)
    flags = flag | filter_flag | (cov["singular"] if not missing else 0)
    if missing:
        flags = 0x80
        result["sinr"] = [0] * layers
    bm_flat = [0] * 512
    for k in range(nant):
        for l in range(nlayer):
            bm_flat[2 * (k * nlayer + l)] = bm[k][l].real
            bm_flat[2 * (k * nlayer + l) + 1] = bm[k][l].imag
    result.update(hexp=s, sb=sb, uexp=uexp, aexp=t, one_m=one_m, flags=flags, bm=bm_flat)
    return result


# Test covariances


def scene(rng, nant, correlated, interferers, inr_db, residuals, snr_db=30.0):
    """Entry words of a covariance estimated from residuals, and the noise power."""
    noise = LAYER_POWER * 10.0 ** (-snr_db / 10)
    index = np.arange(nant)
    corr = 0.7 ** np.abs(index[:, None] - index[None, :]) if correlated else np.eye(nant)
    root = np.linalg.cholesky(corr)

    def vectors(power, count):
        white = rng.normal(size=(nant, count)) + 1j * rng.normal(size=(nant, count))
        return root @ white * math.sqrt(power / 2)

    g = vectors(noise * 10.0 ** (inr_db / 10), interferers)
    def gaussian(rows):
        return rng.normal(size=(rows, residuals)) + 1j * rng.normal(size=(rows, residuals))

    r = g @ gaussian(interferers) / math.sqrt(2) + gaussian(nant) * math.sqrt(noise / 2)
    cov = r @ r.conj().T / residuals
    return pack(cov), noise, vectors


def pack(cov):
    nant = cov.shape[0]
    raw = [0] * WORDS
    d = []
    for k in range(nant):
        dk = -16
        while dk < 15 and cov[k, k].real * 2.0 ** (-2 * dk) > 32767:
            dk += 1
        d.append(dk)
        raw[k // 2] |= (dk & 0x1F) << (16 * (k % 2))
    entry = 0
    for i in range(nant):
        for j in range(i, nant):
            m = cov[i, j] * 2.0 ** (-(d[i] + d[j]))
            re = max(-32767, min(32767, int(round(m.real))))
            im = 0 if i == j else max(-32767, min(32767, int(round(m.imag))))
            raw[LANES + entry] = (re & 0xFFFF) | ((im & 0xFFFF) << 16)
            entry += 1
    return raw


def random_entry(rng, nant):
    """Entry words with random exponents, header bits and mantissas, not a covariance."""
    raw = [0] * WORDS
    for lane in range(LANES):
        raw[lane] = rng.getrandbits(32)
    for n in range(nant * (nant + 1) // 2):
        raw[LANES + n] = rng.getrandbits(32)
    return raw


# Comparison with the C model


def signed_words(raw):
    return check_double.int_array([sext(w, 32) for w in raw], WORDS)


def c_cov(lib, nant, mask, noise_var, floor, raw):
    ints = ctypes.c_int
    csh, qexp, singular, gv, sq = (ints() for _ in range(5))
    q, x, l, v = ((ints * 2048)() for _ in range(4))
    y, e = (ints * 32)(), (ints * 32)()
    pivot = (ctypes.c_longlong * 32)()
    words = signed_words(raw)
    lib.dn_c_cov_invert(nant, mask, noise_var, floor, words, ctypes.byref(csh), q,
                        ctypes.byref(qexp), ctypes.byref(singular))
    lib.dn_c_cov_detail(nant, mask, noise_var, floor, words, x, l, y, e, pivot,
                        ctypes.byref(gv), v, ctypes.byref(sq))
    return dict(c=csh.value, q=list(q), qexp=qexp.value, singular=singular.value, x=list(x),
                l=list(l), y=list(y[:nant]), e=list(e[:nant]), pivot=list(pivot[:nant]),
                gv=gv.value, v=list(v), sq=sq.value)


def flat_matrix(m, nant, lower=None, upper=None):
    flat = [0] * 2048
    for (i, j), z in m.items():
        if (lower and j > i) or (upper and j < i):
            continue
        flat[2 * (32 * i + j)] = z.real
        flat[2 * (32 * i + j) + 1] = z.imag
    return flat


def compare_cov(lib, nant, mask, noise_var, floor, raw):
    expected = cov_invert(nant, mask, noise_var, floor, raw)
    got = c_cov(lib, nant, mask, noise_var, floor, raw)
    want = dict(c=expected["c"], q=flat_matrix(expected["q"], nant, upper=True),
                qexp=expected["qexp"], singular=expected["singular"],
                x=flat_matrix(expected["x"], nant), l=flat_matrix(expected["l"], nant, lower=True),
                y=expected["y"], e=expected["e"], pivot=expected["pivot"], gv=expected["gv"],
                v=flat_matrix(expected["v"], nant, lower=True), sq=expected["sq"])
    mismatch = [key for key in want if want[key] != got[key]]
    widths = fits(expected["c"], 8) and fits(expected["qexp"], 10) and fits(expected["gv"], 8)
    if not widths:
        mismatch.append("width of c, gv or qexp")
    return mismatch, expected


def c_granule_irc(lib, nant, nlayer, layers, mask, floor, h_flat, cov, missing):
    ints = ctypes.c_int
    hexp, sb, uexp, aexp, one_m, flags = (ints() for _ in range(6))
    bm, w = (ints * 512)(), (ints * 512)()
    a24, inv_blk, inv_bexp = (ints * 128)(), (ints * 128)(), (ints * 16)()
    wexp, sinr = (ints * 8)(), (ints * 8)()
    q = check_double.int_array(flat_matrix(cov["q"], nant, upper=True), 2048)
    lib.dn_c_granule_irc(nant, nlayer, layers, mask, floor, check_double.int_array(h_flat, 512), q,
                         cov["qexp"], cov["singular"], int(missing), ctypes.byref(hexp), bm,
                         ctypes.byref(sb), ctypes.byref(uexp), a24, ctypes.byref(aexp),
                         ctypes.byref(one_m), inv_blk, inv_bexp, w, wexp, sinr,
                         ctypes.byref(flags))
    return dict(hexp=hexp.value, sb=sb.value, uexp=uexp.value, aexp=aexp.value,
                one_m=one_m.value, flags=flags.value & 0xFFFFFFFF, bm=list(bm),
                sinr=list(sinr[:layers]), wexp=list(wexp[:layers]),
                w=[list(w[64 * l: 64 * l + 2 * nant]) for l in range(layers)]), dict(
                    inv_blk=list(inv_blk), inv_bexp=list(inv_bexp), aexp=aexp.value,
                    one_m=one_m.value, hexp=hexp.value)


def compare_units(lib, nant, nlayer, layers, mask, cov, hz, got):
    """dn_c_whiten and dn_c_filter_irc on their own, against the Python arithmetic."""
    ints = ctypes.c_int
    s = got["hexp"]
    hn = [[Z(z.real << s, z.imag << s) if (mask >> k) & 1 and l < layers else Z(0)
           for l, z in enumerate(row)] for k, row in enumerate(hz)]
    hn_flat = [0] * 512
    for k in range(nant):
        for l in range(nlayer):
            hn_flat[2 * (k * nlayer + l)] = hn[k][l].real
            hn_flat[2 * (k * nlayer + l) + 1] = hn[k][l].imag
    bm, sb, uexp = (ints * 512)(), ints(), ints()
    q = check_double.int_array(flat_matrix(cov["q"], nant, upper=True), 2048)
    lib.dn_c_whiten(nant, nlayer, q, cov["qexp"], check_double.int_array(hn_flat, 512), s, bm,
                    ctypes.byref(sb), ctypes.byref(uexp))
    expected_bm, expected_sb, expected_uexp = whiten(nant, nlayer, cov["q"], cov["qexp"], hn, s)
    mismatch = []
    for k in range(nant):
        for l in range(nlayer):
            if (bm[2 * (k * nlayer + l)], bm[2 * (k * nlayer + l) + 1]) != (
                    expected_bm[k][l].real, expected_bm[k][l].imag):
                mismatch.append("whiten bm")
    if (sb.value, uexp.value) != (expected_sb, expected_uexp):
        mismatch.append("whiten sb or uexp")

    # Filter from the granule's own inverse, bm at antenna * 8 + layer
    bm8 = [0] * 512
    for k in range(nant):
        for l in range(layers):
            bm8[2 * (8 * k + l)] = expected_bm[k][l].real
            bm8[2 * (8 * k + l) + 1] = expected_bm[k][l].imag
    w, wexp, sinr, flags = (ints * 512)(), (ints * 8)(), (ints * 8)(), ints()
    lib.dn_c_filter_irc(nant, layers, check_double.int_array(bm8, 512), s,
                        check_double.int_array(got["inv_blk"], 128),
                        check_double.int_array(got["inv_bexp"], 16), got["aexp"], got["one_m"],
                        w, wexp, sinr, ctypes.byref(flags))
    blocks = {}
    for r in range(4):
        for c in range(r, 4):
            b = 4 * r + c
            if got["inv_bexp"][b] != -512 or any(got["inv_blk"][8 * b: 8 * b + 8]):
                blocks[r, c] = (got["inv_blk"][8 * b: 8 * b + 8], got["inv_bexp"][b])
    expected, _ = irc_filter(expected_bm, nant, layers, got["aexp"], got["one_m"], s, blocks)
    if list(sinr[:layers]) != expected["sinr"] or list(wexp[:layers]) != expected["wexp"]:
        mismatch.append("filter sinr or wexp")
    if [list(w[64 * l: 64 * l + 2 * nant]) for l in range(layers)] != expected["w"]:
        mismatch.append("filter w")
    return mismatch


def numpy_irc(h, rl, mask, layers):
    nant = h.shape[0]
    enabled = np.array([(mask >> k) & 1 for k in range(nant)], dtype=float)
    hm = h[:, :layers] * enabled[:, None]
    b = np.linalg.solve(rl, hm)
    a = hm.conj().T @ b + np.eye(layers)
    g = np.linalg.solve(a, b.conj().T)
    beta = np.real(np.diag(g @ hm))
    w = g / beta[:, None]
    return w, beta, beta / (1.0 - beta)


def loaded(nant, mask, noise_var, raw):
    d, m = unpack(nant, raw)
    rl = np.eye(nant, dtype=complex)
    for i in range(nant):
        for j in range(i, nant):
            if not ((mask >> i) & 1 and (mask >> j) & 1):
                continue
            scale = 2.0 ** (d[i] + d[j])
            if i == j:
                rl[i, i] = m[i, i].real * scale + noise_var
            else:
                rl[i, j] = complex(m[i, j].real, m[i, j].imag) * scale
                rl[j, i] = np.conj(rl[i, j])
    return rl


def c_double_irc(lib, nant, nlayer, layers, mask, noise_var, raw, h_flat):
    w = (ctypes.c_double * (2 * NLAYER_LIMIT * NANT_LIMIT))()
    beta = (ctypes.c_double * NLAYER_LIMIT)()
    sinr = (ctypes.c_double * NLAYER_LIMIT)()
    words = (ctypes.c_uint32 * WORDS)(*raw)
    flags = lib.dn_d_granule_irc(nant, nlayer, layers, mask, noise_var, words,
                                 check_double.int_array(h_flat, 512), w, beta, sinr)
    weights = np.array(w[:]).reshape(NLAYER_LIMIT, NANT_LIMIT, 2)
    weights = weights[:layers, :nant, 0] + 1j * weights[:layers, :nant, 1]
    return flags, weights, np.array(beta[:layers]), np.array(sinr[:layers])


def load(path):
    lib = check_double.load_library(path)
    for name in ("dn_c_cov_invert", "dn_c_cov_detail", "dn_c_granule_irc", "dn_c_whiten",
                 "dn_c_filter_irc"):
        getattr(lib, name).restype = None
    lib.dn_d_granule_irc.restype = ctypes.c_uint32
    lib.dn_d_granule_irc.argtypes = [ctypes.c_int] * 3 + [ctypes.c_uint32] * 2 + [
        ctypes.POINTER(ctypes.c_uint32), ctypes.POINTER(ctypes.c_int)] + [
        ctypes.POINTER(ctypes.c_double)] * 3
    return lib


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
    lib = load(lib_path)
    rng = random.Random(SEED)
    nrng = np.random.default_rng(SEED)
    passed = failed = 0

    def record(ok, label):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"  FAIL {label}")

    print("rsqrt seeds against the formula in doubles")
    for i in range(32, 128):
        record(RSEED[i] == math.floor(2.0 ** 35 / math.sqrt((i + 0.5) * 2.0 ** 17) + 0.5),
               f"seed {i}")

    print("covariance groups against the Python arithmetic")
    worst_double = 0.0
    compared = 0
    granules = 0
    groups = []
    for n in range(GROUPS):
        nant = (8, 16, 24, 32)[n % 4]
        full = (1 << nant) - 1
        mask = full if n % 3 else full & ~rng.getrandbits(nant) | 1
        floor = rng.choice([1, 16, 4096, (1 << 23) - 1]) if n % 5 == 4 else 16
        if n >= GROUPS - STRESS_GROUPS:
            raw, noise, vectors = scene(nrng, nant, n % 2, 1 + n % 4, rng.uniform(30, 50), 96)
            noise_var = int(round(noise)) >> rng.choice([0, 4, 8])
        elif n % 6 == 5:
            raw, noise_var = random_entry(rng, nant), rng.getrandbits(rng.choice([0, 8, 32]))
            noise = 0.0
            vectors = None
        else:
            residuals = 96 if n % 7 else nant // 2
            raw, noise, vectors = scene(nrng, nant, n % 2, 1 + n % 4, rng.uniform(0, 20), residuals)
            noise_var = 0 if residuals < nant else int(round(noise))
        mismatch, cov = compare_cov(lib, nant, mask, noise_var, floor, raw)
        record(not mismatch, f"group {n} n{nant}: {', '.join(mismatch)}")
        groups.append((nant, mask, noise_var, floor, raw, cov, vectors))
    print(f"  {len(groups)} groups compared ({STRESS_GROUPS} at 30 to 50 dB INR), "
          f"{sum(g[5]['singular'] for g in groups)} flagged")

    print("IRC granules against the Python arithmetic and the double path against numpy")
    for n, (nant, mask, noise_var, floor, raw, cov, vectors) in enumerate(groups):
        nlayer = rng.randint(1, 8)
        layers = rng.randint(1, nlayer)
        if vectors is not None:
            h = vectors(LAYER_POWER, nlayer)
            h = np.clip(np.round(h.real), -32767, 32767) + 1j * np.clip(
                np.round(h.imag), -32767, 32767)
        else:
            h = np.array([[complex(rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                           for _ in range(nlayer)] for _ in range(nant)])
        h_flat = check_double.values_of(h)
        hz = [[Z(int(h[k, l].real), int(h[k, l].imag)) for l in range(nlayer)] for k in range(nant)]
        for missing in (False, True) if n % 10 == 0 else (False,):
            expected = granule_irc(hz, nant, nlayer, layers, mask, floor, cov, missing)
            got, inverse = c_granule_irc(lib, nant, nlayer, layers, mask, floor, h_flat, cov,
                                         missing)
            mismatch = [key for key in got if expected[key] != got[key]]
            if not missing:
                mismatch += compare_units(lib, nant, nlayer, layers, mask, cov, hz, inverse)
            record(not mismatch, f"granule {n} n{nant} l{layers}/{nlayer} missing {missing}: "
                   f"{', '.join(mismatch)}")
            granules += 1

        # Double path on the same loaded covariance of the groups drawn with noise loading at
        # INR up to 20 dB, where Rl stays positive definite
        if vectors is None or noise_var == 0 or n >= GROUPS - STRESS_GROUPS:
            continue
        rl = loaded(nant, mask, noise_var, raw)
        flags, w, beta, sinr = c_double_irc(lib, nant, nlayer, layers, mask, noise_var, raw, h_flat)
        w_ref, beta_ref, sinr_ref = numpy_irc(h, rl, mask, layers)
        error = max(check_double.relative_error(w[l], w_ref[l]) for l in range(layers))
        error = max([error] + list(np.abs(beta - beta_ref) / np.abs(beta_ref))
                    + list(np.abs(sinr - sinr_ref) / np.abs(sinr_ref)))
        worst_double = max(worst_double, error)
        compared += 1
        record(flags == 0 and error <= DOUBLE_TOLERANCE,
               f"double granule {n} n{nant} l{layers}: flags {flags}, error {error:.3g}")
    print(f"  {granules} granules compared, with dn_c_whiten and dn_c_filter_irc on each "
          "granule of a present group")
    print(f"  double MMSE-IRC worst relative error against numpy {worst_double:.3g} "
          f"over {compared} granules")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
