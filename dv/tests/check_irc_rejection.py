#!/usr/bin/env python3
"""Check the interference rejection of MMSE-IRC against MMSE in floating point
on the interference sets, with numpy.linalg alone."""

import argparse
import math
import pathlib
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]

# Target of the Arithmetic chapter, section Interference-rejection combining
REJECTION_TARGET_DB = 10.0
REJECTION_SET = "irc_rej_rayleigh_a32_l4_i1_s30.txt"

HEADER_FIELDS = 16


def read_irc_case(path):
    """Parse one interference set written by gen_interference.py."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("#"):
        raise ValueError(f"{path.name}: missing comment line")
    fields = [int(v) for v in lines[1].split()]
    if len(fields) != HEADER_FIELDS:
        raise ValueError(f"{path.name}: header has {len(fields)} fields")
    (nant, layers, mask, noise_var, granules, res, qam, _, snr, cond, kind, group, interferers,
     inr, residuals, hot) = fields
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
        group=group,
        interferers=interferers,
        inr=inr,
        residuals=residuals,
        hot=hot,
        groups=[],
    )

    def row_values(row, count):
        values = np.array([int(v) for v in lines[row].split()], dtype=np.int64)
        if values.size != count:
            raise ValueError(f"{path.name}: line {row + 1} has {values.size} values, not {count}")
        return values

    row = 2
    for first in range(0, granules, group):
        prbs = min(group, granules - first)
        entry = dict(residuals=[], granules=[])

        # Residuals of the group
        for _ in range(prbs * residuals):
            values = row_values(row, 2 * nant)
            entry["residuals"].append(values[0::2] + 1j * values[1::2])
            row += 1

        # Granules of the group
        for _ in range(prbs):
            values = row_values(row, 2 * nant * layers)
            h = (values[0::2] + 1j * values[1::2]).reshape(nant, layers)
            row += 1
            samples = []
            symbols = []
            for _ in range(res):
                values = row_values(row, 2 * nant + 2 * layers)
                samples.append(values[: 2 * nant])
                symbols.append((values[2 * nant :: 2] + 1j * values[2 * nant + 1 :: 2]) / scale)
                row += 1
            entry["granules"].append(dict(h=h, h_flat=values_of(h), y=samples, s=symbols))
        entry["residuals"] = np.array(entry["residuals"])
        case["groups"].append(entry)
    if row != len(lines):
        raise ValueError(f"{path.name}: {len(lines) - row} lines left over")
    return case


def values_of(h):
    """Flatten an estimate matrix to interleaved I and Q, antenna-major."""
    flat = np.empty(2 * h.size, dtype=np.int64)
    flat[0::2] = h.real.reshape(-1)
    flat[1::2] = h.imag.reshape(-1)
    return flat


def enabled_of(mask, nant):
    return np.array([(mask >> k) & 1 for k in range(nant)], dtype=bool)


def sample_covariance(residuals):
    """R of the channel estimator: the mean of r r^H over the residuals of a group."""
    return residuals.T @ residuals.conj() / len(residuals)


def loaded_covariance(r, mask, load):
    """Rl = R + load I, with masked antennas replaced by the identity."""
    nant = r.shape[0]
    enabled = enabled_of(mask, nant)
    rl = r + load * np.eye(nant)
    rl[~enabled, :] = 0
    rl[:, ~enabled] = 0
    rl[~enabled, ~enabled] = 1.0
    return rl


def unbiased_rows(g, beta):
    """Rows G_l / beta_l, zero where the gain is not positive."""
    w = np.zeros_like(g)
    for l in range(g.shape[0]):
        if beta[l] > 0:
            w[l] = g[l] / beta[l]
    return w


def irc_filter(h, rl, mask):
    """Unbiased MMSE-IRC weights (H^H Rl^-1 H + I)^-1 H^H Rl^-1, gain and SINR."""
    enabled = enabled_of(mask, h.shape[0])
    hm = h * enabled[:, None]
    b = np.linalg.solve(rl, hm)
    a = hm.conj().T @ b + np.eye(h.shape[1])
    g = np.linalg.solve(a, b.conj().T)
    beta = 1.0 - np.real(np.diag(np.linalg.inv(a)))
    sinr = np.array([bl / (1.0 - bl) if bl < 1.0 else math.inf for bl in beta])
    return unbiased_rows(g, beta), beta, sinr


def mmse_filter(h, mask, noise_var):
    """Unbiased MMSE weights (H^H H + noise_var I)^-1 H^H, gain and SINR."""
    enabled = enabled_of(mask, h.shape[0])
    hm = h * enabled[:, None]
    a = hm.conj().T @ hm + noise_var * np.eye(h.shape[1])
    g = np.linalg.solve(a, hm.conj().T)
    beta = np.real(np.diag(g @ hm))
    sinr = np.array([bl / (1.0 - bl) if bl < 1.0 else math.inf for bl in beta])
    return unbiased_rows(g, beta), beta, sinr


class Measure:
    """Output SINR against the symbols sent, per layer."""

    def __init__(self, layers):
        self.signal = np.zeros(layers)
        self.error = np.zeros(layers)

    def add(self, out, sent):
        self.signal += np.abs(sent) ** 2
        self.error += np.abs(out - sent) ** 2

    def db(self):
        return 10.0 * np.log10(self.signal / self.error)


def measure_case(case, mode, mask=None, load=None):
    """Measured output SINR per layer of one set in IRC or MMSE mode."""
    mask = case["mask"] if mask is None else mask
    load = case["noise_var"] if load is None else load
    measure = Measure(case["layers"])
    enabled = enabled_of(mask, case["nant"])
    for entry in case["groups"]:
        rl = loaded_covariance(sample_covariance(entry["residuals"]), mask, load)
        for granule in entry["granules"]:
            if mode == "irc":
                w, _, _ = irc_filter(granule["h"], rl, mask)
            else:
                w, _, _ = mmse_filter(granule["h"], mask, load)
            for y, sent in zip(granule["y"], granule["s"]):
                samples = (y[0::2] + 1j * y[1::2]) * enabled
                measure.add(w @ samples, sent)
    return measure.db()


def load_cases(folder):
    cases = []
    failed = 0
    for path in sorted(pathlib.Path(folder).glob("irc_*.txt")):
        try:
            cases.append(read_irc_case(path))
        except ValueError as error:
            print(f"  FAIL {error}")
            failed += 1
    return cases, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", help="model library, not used by this check")
    parser.add_argument("--cases", default=str(REPO / "dv" / "tests" / "cases"))
    args = parser.parse_args()

    folder = pathlib.Path(args.cases) / "irc"
    print(f"reading interference sets in {folder}")
    cases, failed = load_cases(folder)
    passed = 0
    if not cases:
        print("no interference sets found")
        print("0 passed, 1 failed")
        return 1

    # Measured output SINR of every set, IRC and MMSE on the same samples
    print(f"{'set':44} {'layers':>6} {'IRC dB':>8} {'MMSE dB':>8} {'gain dB':>8}")
    found = False
    for case in cases:
        irc_db = measure_case(case, "irc")
        mmse_db = measure_case(case, "mmse")
        gain = irc_db - mmse_db
        print(f"{case['name']:44} {case['layers']:6d} {irc_db.min():8.2f} {mmse_db.min():8.2f} "
              f"{gain.min():8.2f}")
        if not np.all(np.isfinite(irc_db)):
            print(f"  FAIL {case['name']}: IRC output not finite")
            failed += 1
        if case["name"] != REJECTION_SET:
            continue

        # Rejection target on every layer
        found = True
        for l in range(case["layers"]):
            ok = gain[l] >= REJECTION_TARGET_DB
            print(f"  {'ok  ' if ok else 'FAIL'} layer {l}: IRC {irc_db[l]:.2f} dB, MMSE "
                  f"{mmse_db[l]:.2f} dB, {gain[l]:.2f} dB above, target {REJECTION_TARGET_DB} dB")
            passed += ok
            failed += not ok
    if not found:
        print(f"  FAIL {REJECTION_SET} not found")
        failed += 1

    # The hot chain, for information, as the bit-accurate path is judged in check_irc_double
    for case in cases:
        if case["hot"] < 0:
            continue
        masked = case["mask"] & ~(1 << case["hot"])
        hot_db = measure_case(case, "irc")
        masked_db = measure_case(case, "irc", mask=masked)
        mmse_db = measure_case(case, "mmse")
        print(f"  {case['name']}: IRC {hot_db.min():.2f} dB with the hot chain, "
              f"{masked_db.min():.2f} dB with it masked, MMSE {mmse_db.min():.2f} dB")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
