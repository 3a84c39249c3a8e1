#!/usr/bin/env python3
"""Check one adaptation iteration against numpy.linalg.lstsq.

The directory holds what hmp_sim read back after a run of one iteration:
ref.iq16 (the reference capture v), obs.iq16 (the aligned observation y')
and coef.json (MEM_DEPTH, LAMBDA, ALIGN_RANGE, PRESCALE, the coefficient
vectors and, if read, the Gram RAM words).

The basis is built as the interface specification gives it, with
r = floor(sqrt(I^2 + Q^2)) on the integer y', over the rows n with
n - M >= n_first and n <= n_last. The reference solution solves the basis
matrix stacked with the loading rows sqrt(2^-LAMBDA G_ii) against v stacked
with zeros. The check fails when |c_ls - c_ref|^2 > 10^-4 |c_ref|^2 (-40 dB)
or when a PRESCALE field breaks its range rule.

The COEF_RANGE outcome is predicted from c_ref. Every c_ls within the
-40 dB bound of c_ref is tried against the 32-bit coefficient format, and
so is the damped update from c_prior (c_cur before the iteration) with MU.
The prediction is 1 when each of them rejects, 0 when none does, and 2
otherwise. An accepted iteration fails on 1. With "rejected" set in
coef.json the iteration ended with COEF_RANGE, c_ls still holds an earlier
solution and is not compared, and the check fails on 0.

The Gram RAM and cross vector, when read, are compared with the same sums
in double precision and printed only, so that a failing solve can be told
from a failing accumulation. The accumulation's unit testbench checks every
word bit for bit. The smallest pivot of the loaded problem over its loading
term is printed as well.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

LIMIT_DB = -40.0
ORDERS = 4
COEF_FRAC = 24
CROSS_WORD = 528
COEF_LOW = -(2 ** 31)
COEF_HIGH = 2 ** 31 - 1
# largest scaled basis component of a power, and the rounding of the Gram and cross-vector words
BASIS_LOW = 17
BASIS_HIGH = 19
GRAM_ROUND = 4
CROSS_ROUND = 2


def read_iq16(path):
    raw = np.fromfile(path, dtype="<i2").astype(np.int64)
    if raw.size == 0 or raw.size % 2:
        raise ValueError(f"{path}: empty or odd number of int16 values")
    return raw[0::2], raw[1::2]


def magnitude(i, q):
    power = i * i + q * q
    r = np.floor(np.sqrt(power.astype(np.float64))).astype(np.int64)
    r = np.where(r * r > power, r - 1, r)
    r = np.where((r + 1) * (r + 1) <= power, r + 1, r)
    return r


def basis_powers(depth):
    """Power of r in every basis column, diagonal branches first."""
    return [order for _ in range(depth) for order in range(ORDERS)] + \
           [order + 1 for _ in range(depth) for order in range(ORDERS)]


def basis(i, q, depth, rows):
    y = i.astype(np.float64) + 1j * q.astype(np.float64)
    r = magnitude(i, q).astype(np.float64) / 32768.0
    columns = []
    for m in range(depth):
        for order in range(ORDERS):
            columns.append(y[rows - m] * r[rows - m] ** order)
    for j in range(depth):
        for order in range(ORDERS):
            columns.append(y[rows] * r[rows - j - 1] ** (order + 1))
    return np.stack(columns, axis=1)


def regularized_lstsq(phi, v, loading_log2):
    diagonal = np.sum(np.abs(phi) ** 2, axis=0)
    loading = np.diag(np.sqrt(diagonal * 2.0 ** -loading_log2)).astype(np.complex128)
    matrix = np.vstack((phi, loading))
    target = np.concatenate((v, np.zeros(phi.shape[1], dtype=np.complex128)))
    solution, _, _, _ = np.linalg.lstsq(matrix, target, rcond=None)
    return solution


def pivot_ratio(phi, loading_log2):
    """Smallest pivot of the LDL^H of the loaded Gram matrix over its loading term."""
    gram = phi.conj().T @ phi
    loading = np.diag(gram).real * 2.0 ** -loading_log2
    if np.min(loading) <= 0:
        return float("nan")
    try:
        factor = np.linalg.cholesky(gram + np.diag(loading))
    except np.linalg.LinAlgError:
        return float("nan")
    return float(np.min(np.abs(np.diag(factor)) ** 2 / loading))


def coefficients(pairs):
    values = np.asarray(pairs, dtype=np.float64)
    return (values[:, 0] + 1j * values[:, 1]) / 2.0 ** COEF_FRAC


def error_db(value, reference):
    power = np.vdot(reference, reference).real
    if power <= 0:
        return float("inf")
    error = np.vdot(value - reference, value - reference).real
    return 10 * np.log10(max(error, 1e-300) / power)


def coef_range(c_ref, c_prior, mu, limit_db):
    """COEF_RANGE prediction: 0 every allowed c_ls fits, 1 every one rejects, 2 either."""
    slack = np.sqrt(np.vdot(c_ref, c_ref).real * 10 ** (limit_db / 10)) * 2.0 ** COEF_FRAC + 1.0
    surely_out = False
    maybe_out = False

    def classify(low, high):
        nonlocal surely_out, maybe_out
        surely_out |= high < COEF_LOW or low > COEF_HIGH
        maybe_out |= low < COEF_LOW or high > COEF_HIGH

    for index, value in enumerate(c_ref):
        for part in range(2):
            centre = (value.real if part == 0 else value.imag) * 2.0 ** COEF_FRAC
            low = np.floor(centre - slack)
            high = np.ceil(centre + slack)
            classify(low, high)
            if c_prior is None or index >= len(c_prior):
                continue
            current = float(c_prior[index][part])
            gain = mu / 32768.0
            classify(current + np.floor((low - current) * gain) - 1, current + np.ceil((high - current) * gain) + 1)
    if surely_out:
        return 1
    return 2 if maybe_out else 0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def gram_word(slices):
    word = slices[0] | (slices[1] << 32) | (slices[2] << 64)
    return complex(signed(word, 48), signed(word >> 48, 48))


def prescale_ok(phi_all, powers, prescale, label):
    """Every PRESCALE field puts the largest scaled component of its power in [2^17, 2^19) where it can."""
    failures = []
    for power in range(ORDERS + 1):
        exponent = (prescale >> (4 * power)) & 0xF
        columns = [index for index, value in enumerate(powers) if value == power]
        largest = max(np.max(np.abs(phi_all[:, columns].real)), np.max(np.abs(phi_all[:, columns].imag)))
        scaled = largest * 2.0 ** exponent
        fits = 2.0 ** BASIS_LOW <= scaled < 2.0 ** BASIS_HIGH
        fits |= exponent == 15 and scaled < 2.0 ** BASIS_HIGH
        fits |= exponent == 0 and scaled >= 2.0 ** BASIS_LOW
        if not fits:
            failures.append(f"power {power}: E {exponent} scales the largest component {largest:.4g} "
                            f"of the {label} to {scaled:.4g}")
    return failures


def check(directory, limit_db):
    directory = Path(directory)
    meta = json.loads((directory / "coef.json").read_text())
    depth = int(meta["mem_depth"])
    loading_log2 = int(meta["lambda"])
    first = int(meta["n_first"])
    last = int(meta["n_last"])
    v_i, v_q = read_iq16(directory / "ref.iq16")
    y_i, y_q = read_iq16(directory / "obs.iq16")
    length = v_i.size
    if y_i.size != length:
        raise ValueError("captures of different lengths")
    if not 0 <= first <= last < length:
        raise ValueError(f"ALIGN_RANGE {first} to {last} outside the capture of {length}")
    rows = np.arange(max(first + depth, depth), last + 1)
    columns = 8 * depth
    if rows.size <= columns:
        raise ValueError(f"{rows.size} rows for {columns} coefficients")

    phi = basis(y_i, y_q, depth, rows)
    v = v_i[rows].astype(np.float64) + 1j * v_q[rows].astype(np.float64)
    c_ref = regularized_lstsq(phi, v, loading_log2)
    rejected = bool(meta.get("rejected", False))
    c_prior = meta.get("c_prior")
    expected_range = coef_range(c_ref, c_prior, int(meta.get("mu", 0)), limit_db)
    peak = max(np.max(np.abs(c_ref.real)), np.max(np.abs(c_ref.imag)))
    print(f"rows {rows.size}")
    print(f"c_ref_peak {peak:.4f}")
    print(f"coef_range_expected {expected_range}")
    print(f"pivot_ratio {pivot_ratio(phi, loading_log2):.4g}")
    c_ref_text = " ".join(f"{value.real:.6f}{value.imag:+.6f}j" for value in c_ref[:4])
    print(f"# c_ref[0..3] {c_ref_text}")
    failures = []
    if rejected:
        if expected_range == 0:
            failures.append(f"COEF_RANGE reject, but every c_ls within {limit_db} dB of the regularized lstsq solution "
                            f"(largest component {peak:.4f}) and its damped update fit the coefficient format")
    else:
        c_ls = coefficients(meta["c_ls"])[:columns]
        coef_db = error_db(c_ls, c_ref)
        print(f"coef_error_db {coef_db:.2f}")
        if not coef_db <= limit_db:
            failures.append(f"c_ls differs from the regularized lstsq solution by {coef_db:.2f} dB, limit {limit_db} dB")
        if expected_range == 1:
            failures.append(f"accepted, but the regularized lstsq solution (largest component {peak:.4f}) or its "
                            f"damped update leaves the coefficient format by more than the bound")

    powers = basis_powers(depth)
    if "prescale" in meta:
        prescale = int(meta["prescale"])
        found = prescale_ok(phi, powers, prescale, "used rows")
        if found:
            every = np.arange(depth, length)
            if not prescale_ok(basis(y_i, y_q, depth, every), powers, prescale, "whole capture"):
                found = []
        failures += found
        print(f"prescale_ok {0 if found else 1}")

        if "gram" in meta:
            words = [gram_word(entry) for entry in meta["gram"]]
            scale = np.array([2.0 ** ((prescale >> (4 * power)) & 0xF) for power in powers])
            scaled = phi * scale
            gram = scaled.conj().T @ scaled / 2.0 ** GRAM_ROUND
            cross = scaled.conj().T @ v / 2.0 ** CROSS_ROUND
            seen = np.zeros_like(gram)
            for p in range(columns):
                for q in range(p, columns):
                    seen[p, q] = words[p * columns - p * (p - 1) // 2 + (q - p)]
            upper = np.triu_indices(columns)
            seen_cross = np.array([words[CROSS_WORD + p] for p in range(columns)])
            print(f"gram_error_db {error_db(seen[upper], gram[upper]):.2f}")
            print(f"cross_error_db {error_db(seen_cross, cross):.2f}")

    for failure in failures:
        print(f"error {failure}", file=sys.stderr)
    return 1 if failures else 0


def gram_slices(value):
    word = (int(round(value.real)) & ((1 << 48) - 1)) | ((int(round(value.imag)) & ((1 << 48) - 1)) << 48)
    return [word & 0xFFFFFFFF, (word >> 32) & 0xFFFFFFFF, (word >> 64) & 0xFFFFFFFF]


def selftest():
    """Known answers on synthetic captures, one that must pass and some that must fail."""
    import contextlib
    import io
    import tempfile

    random = np.random.default_rng(7)
    depth = 2
    length = 2048
    loading_log2 = 14
    amplitude = 6000.0
    y = (random.normal(size=length) + 1j * random.normal(size=length)) * amplitude
    y_i = np.clip(np.round(y.real), -32767, 32767).astype(np.int64)
    y_q = np.clip(np.round(y.imag), -32767, 32767).astype(np.int64)
    first, last = 3, length - 5
    rows = np.arange(first + depth, last + 1)

    # an independent loop for a few basis values
    phi = basis(y_i, y_q, depth, rows)
    for row, n in ((0, rows[0]), (100, rows[100])):
        for column in (1, 6, 11, 15):
            if column < 4 * depth:
                m, order = divmod(column, ORDERS)
                tap = n - m
                value = complex(y_i[tap], y_q[tap]) * (int(np.sqrt(y_i[tap] ** 2 + y_q[tap] ** 2)) / 32768) ** order
            else:
                j, order = divmod(column - 4 * depth, ORDERS)
                lag = n - j - 1
                value = complex(y_i[n], y_q[n]) * (int(np.sqrt(y_i[lag] ** 2 + y_q[lag] ** 2)) / 32768) ** (order + 1)
            if abs(phi[row, column] - value) > 1e-9 * max(1.0, abs(value)):
                print(f"selftest: basis row {row} column {column} is {phi[row, column]}, expected {value}")
                return 1

    c_true = np.zeros(8 * depth, dtype=np.complex128)
    c_true[0] = 1.02 - 0.03j
    c_true[1] = 0.2 + 0.1j
    c_true[4] = -0.05 + 0.02j
    c_true[8] = 0.08 - 0.04j
    full = basis(y_i, y_q, depth, np.arange(depth, length))
    v = full @ c_true + (random.normal(size=full.shape[0]) + 1j * random.normal(size=full.shape[0])) * 0.5
    v_full = np.zeros(length, dtype=np.complex128)
    v_full[depth:] = v
    v_i = np.clip(np.round(v_full.real), -32767, 32767).astype(np.int64)
    v_q = np.clip(np.round(v_full.imag), -32767, 32767).astype(np.int64)

    # with negligible loading the solution finds the coefficients that made v
    v_rows = v_i[rows] + 1j * v_q[rows]
    unloaded = regularized_lstsq(phi, v_rows, 60)
    if error_db(unloaded, c_true) > -25:
        print(f"selftest: the solution is {error_db(unloaded, c_true):.1f} dB from the coefficients that made v")
        return 1
    c_ref = regularized_lstsq(phi, v_rows, loading_log2)

    # the normal equations of the loaded problem give the same answer
    gram = phi.conj().T @ phi
    loaded = gram + np.diag(np.diag(gram).real * 2.0 ** -loading_log2)
    direct = np.linalg.solve(loaded, phi.conj().T @ v_rows)
    if error_db(direct, c_ref) > -100:
        print("selftest: lstsq and the loaded normal equations disagree")
        return 1

    powers = basis_powers(depth)
    prescale = 0
    for power in range(ORDERS + 1):
        columns = [index for index, value in enumerate(powers) if value == power]
        largest = max(np.max(np.abs(phi[:, columns].real)), np.max(np.abs(phi[:, columns].imag)))
        exponent = int(np.clip(np.floor(np.log2(2.0 ** BASIS_HIGH / largest)), 0, 15))
        prescale |= exponent << (4 * power)
    scale = np.array([2.0 ** ((prescale >> (4 * power)) & 0xF) for power in powers])
    scaled = phi * scale
    scaled_gram = scaled.conj().T @ scaled / 2.0 ** GRAM_ROUND
    words = [[0, 0, 0]] * (CROSS_WORD + 8 * depth)
    for p in range(8 * depth):
        for q in range(p, 8 * depth):
            words[p * 8 * depth - p * (p - 1) // 2 + (q - p)] = gram_slices(scaled_gram[p, q])
        words[CROSS_WORD + p] = gram_slices((scaled.conj().T @ v_rows)[p] / 2.0 ** CROSS_ROUND)

    def fixed(values):
        return [[int(round(value.real * 2 ** COEF_FRAC)), int(round(value.imag * 2 ** COEF_FRAC))] for value in values]

    def run(c_ls, prescale_value, expected, extra=None, observation=(y_i, y_q)):
        with tempfile.TemporaryDirectory() as name:
            directory = Path(name)
            np.stack((v_i, v_q), axis=1).astype("<i2").tofile(directory / "ref.iq16")
            np.stack(observation, axis=1).astype("<i2").tofile(directory / "obs.iq16")
            meta = {"mem_depth": depth, "lambda": loading_log2, "n_first": first, "n_last": last,
                    "c_ls": fixed(c_ls)}
            if prescale_value is not None:
                meta.update({"prescale": prescale_value, "gram": words})
            meta.update(extra or {})
            (directory / "coef.json").write_text(json.dumps(meta))
            with contextlib.redirect_stdout(io.StringIO()), contextlib.redirect_stderr(io.StringIO()):
                status = check(directory, LIMIT_DB)
        if status != expected:
            print(f"selftest: check returned {status}, expected {expected}")
            return False
        return True

    wrong = c_ref.copy()
    wrong[1] *= 1.1
    ok = run(c_ref, prescale, 0)
    ok &= run(c_ref * (1 + 0.005), prescale, 0)
    ok &= run(c_ref * (1 + 0.02), prescale, 1)
    ok &= run(wrong, prescale, 1)
    ok &= run(c_ref, prescale + 2, 1)

    # COEF_RANGE: an observation 150 times weaker than v needs a linear coefficient of about 150
    small = (np.round(y_i / 150.0).astype(np.int64), np.round(y_q / 150.0).astype(np.int64))
    small_ref = regularized_lstsq(basis(*small, depth, rows), v_rows, loading_log2)
    if np.max(np.abs(small_ref[0])) < 140:
        print(f"selftest: the weak observation gives a linear coefficient of {abs(small_ref[0]):.1f}")
        return 1
    ok &= run(c_ref, None, 0, {"rejected": True}, small)
    ok &= run(c_ref, None, 1, {}, small)
    ok &= run(c_ref, None, 1, {"rejected": True})

    # COEF_RANGE of the damped update from c_cur near -128 at MU near two, and no reject at MU one half
    prior = fixed(np.zeros(8 * depth))
    prior[0][0] = -127 * 2 ** COEF_FRAC
    ok &= run(c_ref, None, 0, {"rejected": True, "c_prior": prior, "mu": 0xFFFF})
    ok &= run(c_ref, None, 1, {"rejected": True, "c_prior": prior, "mu": 0x4000})
    ok &= run(c_ref, None, 1, {"c_prior": prior, "mu": 0xFFFF})
    ok &= run(c_ref, None, 0, {"c_prior": prior, "mu": 0x4000})
    print("selftest " + ("passed" if ok else "failed"))
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("directory", nargs="?", help="files of one iteration")
    parser.add_argument("--limit-db", type=float, default=LIMIT_DB, help="largest normalized error (-40)")
    parser.add_argument("--selftest", action="store_true", help="check the script on synthetic captures")
    args = parser.parse_args()
    if args.selftest:
        return selftest()
    if args.directory is None:
        parser.error("give the directory of an iteration")
    try:
        return check(args.directory, args.limit_db)
    except (OSError, ValueError, KeyError) as error:
        print(f"error {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
