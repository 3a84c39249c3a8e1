#!/usr/bin/env python3
"""Check the channel filter and the interpolator dumped by hmp_sim against
scipy.signal.upfirdn, and both coefficient tables against their specified
responses.

Each table must keep its passband gain within the specified ripple of its
nominal value (1 for the channel filter, 5 for the interpolator) up to the
passband edge, and attenuate by at least the specified stopband attenuation,
relative to that gain, from the stopband edge to half its sample rate.
DIR holds in0.iq16, in1.iq16 and composite.iq16 at 30.72 Msample/s and
interp.iq16 at 153.6 Msample/s. The interpolator output must equal
upfirdn(INTERP_COEF, composite, up=5) / 2^17 within 0.5 LSB, or sit at
+-32767 where that value saturates. With carrier 1 silent, the composite must
equal upfirdn(CHAN_COEF, in0) / 2^17, turned by the NCO phasor of frequency
word 0 and scaled by the carrier gain, within 1 LSB plus the truncation and
rounding of the filter output through the phasor. The first outputs that depend on samples
before the dump are not compared. Any failed or impossible check exits
nonzero.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

import numpy as np
from scipy.signal import freqz, upfirdn

FULL_SCALE = 32767
COEF_FRAC = 17
TRIG_FRAC = 15
GAIN_FRAC = 14
TRUNC_BIT = 10
NCO_FIELD = 15
TABLES = ("chancoef", "interpcoef", "ncooctant")

# specified responses (interface specification, Coefficient tables): sample rate,
# passband and stopband edges in Hz, ripple and attenuation in dB, nominal gain
RESPONSES = (
    ("chancoef", "channel filter", 30.72e6, 9.0e6, 11.0e6, 0.05, 60.0, 1),
    ("interpcoef", "interpolator", 153.6e6, 10.5e6, 20.22e6, 0.05, 70.0, 5),
)
ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
DEFAULT_TABLES = (os.path.join(ROOT, "dv", "model", "hmp_coef.h"), os.path.join(ROOT, "rtl", "hmp_coef_pkg.sv"))


def parse_tables(path):
    """Integer tables of a C header or a SystemVerilog package, by name."""
    with open(path) as handle:
        text = handle.read()
    tables = {}
    for match in re.finditer(r"(\w+)\s*\[\s*\w*\s*\]\s*=\s*'?\{([^}]*)\}", text):
        key = match.group(1).replace("_", "").lower()
        if key.startswith("k") and key[1:] in TABLES:
            key = key[1:]
        if key not in TABLES:
            continue
        values = []
        for token in match.group(2).split(","):
            token = token.strip()
            if not token:
                continue
            number = re.fullmatch(r"(-)?\s*(?:\d+'s?[dD])?(\d+)", token)
            if number is None:
                raise ValueError(f"{path}: cannot read {token!r} in {match.group(1)}")
            values.append(-int(number.group(2)) if number.group(1) else int(number.group(2)))
        tables[key] = np.array(values, dtype=np.int64)
    missing = [name for name in TABLES if name not in tables]
    if missing:
        raise ValueError(f"{path}: no table {', '.join(missing)}")
    return tables


def load_tables(path):
    if path:
        return parse_tables(path), path
    for candidate in DEFAULT_TABLES:
        if os.path.exists(candidate):
            return parse_tables(candidate), candidate
    raise FileNotFoundError("no coefficient table file found")


def read_iq16(path):
    raw = np.fromfile(path, dtype="<i2").astype(np.int64)
    if raw.size % 2:
        raise ValueError(f"{path}: odd number of int16 values")
    return raw[0::2] + 1j * raw[1::2]


def write_iq16(path, x):
    raw = np.empty(2 * x.size, dtype="<i2")
    raw[0::2] = np.real(x)
    raw[1::2] = np.imag(x)
    raw.tofile(path)


def clip(x):
    return np.clip(x.real, -FULL_SCALE, FULL_SCALE) + 1j * np.clip(x.imag, -FULL_SCALE, FULL_SCALE)


def compare(name, actual, expected, bound, skip):
    """One result line; expected is exact before saturation."""
    length = min(actual.size, expected.size)
    if length <= skip:
        print(f"FAIL {name}: only {length} samples, {skip} needed to settle")
        return False
    actual = actual[skip:length]
    expected = expected[skip:length]
    failures = 0
    worst = 0.0
    for part in (np.real, np.imag):
        value = part(expected)
        got = part(actual)
        saturated = np.abs(value) > FULL_SCALE
        error = np.abs(got - np.clip(value, -FULL_SCALE, FULL_SCALE))
        failures += int(np.count_nonzero(error[~saturated] > bound))
        failures += int(np.count_nonzero(got[saturated] != np.sign(value[saturated]) * FULL_SCALE))
        if (~saturated).any():
            worst = max(worst, float(error[~saturated].max()))
    verdict = "ok  " if failures == 0 else "FAIL"
    print(f"{verdict} {name}: {length - skip} samples, worst error {worst:.4f} LSB, bound {bound:.4f}, "
          f"{failures} beyond")
    return failures == 0


def check_responses(tables, quiet=False):
    """One result line per filter unless quiet; every table must meet its response."""
    ok = True
    for key, name, rate, pass_edge, stop_edge, ripple_limit, stop_limit, gain in RESPONSES:
        coef = tables[key].astype(np.float64) / (gain * 2**COEF_FRAC)
        _, passband = freqz(coef, worN=np.linspace(0.0, pass_edge, 4096), fs=rate)
        _, stopband = freqz(coef, worN=np.linspace(stop_edge, rate / 2, 16384), fs=rate)
        ripple = float(np.abs(20 * np.log10(np.abs(passband))).max())
        attenuation = float(-20 * np.log10(np.abs(stopband).max()))
        passed = ripple <= ripple_limit and attenuation >= stop_limit
        if not quiet:
            print(f"{'ok  ' if passed else 'FAIL'} {name} response: passband ripple {ripple:.4f} dB "
                  f"to {pass_edge / 1e6:g} MHz, limit {ripple_limit:g} dB; stopband {attenuation:.2f} dB "
                  f"from {stop_edge / 1e6:g} MHz, limit {stop_limit:g} dB")
        ok &= passed
    return ok


def csd_digits(value):
    """Bit positions of the nonzero digits of the non-adjacent form."""
    value = int(value)
    positions = []
    bit = 0
    while value:
        if value & 1:
            positions.append(bit)
            value -= 1 if (value & 3) == 1 else -1
        value >>= 1
        bit += 1
    return positions


def truncation_bound(chan):
    """Largest error of the truncated filter sum, in output LSBs."""
    half = (chan.size + 1) // 2
    digits = sum(1 for value in chan[:half] for bit in csd_digits(value) if bit < TRUNC_BIT)
    return digits * 2.0**TRUNC_BIT / 2**COEF_FRAC


def word_zero_phasor(octant):
    """Sine and cosine of angle 0, from the first octant entry."""
    word = int(octant[0])
    return word & ((1 << NCO_FIELD) - 1), word >> NCO_FIELD


def check(directory, tables_path, gain):
    tables, source = load_tables(tables_path)
    chan = tables["chancoef"]
    interp_coef = tables["interpcoef"]
    octant = tables["ncooctant"]
    print(f"tables from {source}: {chan.size} channel taps, {interp_coef.size} interpolator taps")
    if interp_coef.size % 5 or chan.size % 2 == 0 or octant.size != 512:
        print("FAIL table sizes do not match the specification")
        return False
    ok = check_responses(tables)

    files = {}
    for name in ("in0", "in1", "composite", "interp"):
        path = os.path.join(directory, name + ".iq16")
        if not os.path.exists(path):
            print(f"FAIL missing {path}")
            return False
        files[name] = read_iq16(path)

    # interpolator
    expected = upfirdn(interp_coef.astype(np.float64), files["composite"], up=5) / 2**COEF_FRAC
    ok &= compare("interp against upfirdn(INTERP_COEF, composite, up=5)", files["interp"], expected, 0.5,
                  5 * (interp_coef.size // 5 - 1))

    # channel filter through the mixer at frequency word 0
    if np.any(files["in1"] != 0):
        print("note composite not compared: carrier 1 is active, and the check needs one carrier at word 0")
    elif not np.any(files["in0"] != 0):
        print("FAIL in0 holds no samples")
        ok = False
    else:
        filtered = clip(upfirdn(chan.astype(np.float64), files["in0"]) / 2**COEF_FRAC)
        sin_value, cos_value = word_zero_phasor(octant)
        phasor = (cos_value + 1j * sin_value) / 2**TRIG_FRAC
        mixed = clip(filtered * phasor)
        expected = mixed * gain / 2**GAIN_FRAC
        # filter truncation and rounding through the phasor and gain, mixer rounding, sum rounding
        scale = abs(gain) / 2**GAIN_FRAC
        filter_error = 0.5 + truncation_bound(chan)
        bound = (filter_error * (abs(cos_value) + abs(sin_value)) / 2**TRIG_FRAC + 0.5) * scale
        bound += 0.0 if gain == 2**GAIN_FRAC else 0.5
        ok &= compare("composite against upfirdn(CHAN_COEF, in0), word 0", files["composite"], expected, bound,
                      chan.size - 1)
    return ok


def synthesize(directory, tables, seed):
    """Files as the chain would write them, one carrier at word 0, unity gain."""
    rng = np.random.default_rng(seed)
    length = 4000
    in0 = np.round(rng.normal(0, 9000, length)) + 1j * np.round(rng.normal(0, 9000, length))
    in0 = np.clip(in0.real, -32768, 32767) + 1j * np.clip(in0.imag, -32768, 32767)
    # a full-scale square wave overshoots in both filters
    square = np.where(np.arange(400) % 8 < 4, 32767, -32768)
    in0[2000:2400] = square + 1j * square

    def round_shift(value, shift):
        return (value + (1 << (shift - 1))) >> shift

    def sat(value):
        return np.clip(value, -FULL_SCALE, FULL_SCALE)

    chan = tables["chancoef"]
    interp_coef = tables["interpcoef"]
    a_i = sat(round_shift(np.convolve(in0.real.astype(np.int64), chan)[:length], COEF_FRAC))
    a_q = sat(round_shift(np.convolve(in0.imag.astype(np.int64), chan)[:length], COEF_FRAC))
    sin_value, cos_value = word_zero_phasor(tables["ncooctant"])
    m_i = sat(round_shift(a_i * cos_value - a_q * sin_value, TRIG_FRAC))
    m_q = sat(round_shift(a_i * sin_value + a_q * cos_value, TRIG_FRAC))
    s_i = sat(round_shift(m_i * 2**GAIN_FRAC, GAIN_FRAC))
    s_q = sat(round_shift(m_q * 2**GAIN_FRAC, GAIN_FRAC))

    up_i = np.zeros(5 * length, dtype=np.int64)
    up_q = np.zeros(5 * length, dtype=np.int64)
    up_i[0::5] = s_i
    up_q[0::5] = s_q
    y_i = sat(round_shift(np.convolve(up_i, interp_coef)[:5 * length], COEF_FRAC))
    y_q = sat(round_shift(np.convolve(up_q, interp_coef)[:5 * length], COEF_FRAC))

    write_iq16(os.path.join(directory, "in0.iq16"), in0)
    write_iq16(os.path.join(directory, "in1.iq16"), np.zeros(length, dtype=complex))
    write_iq16(os.path.join(directory, "composite.iq16"), s_i + 1j * s_q)
    write_iq16(os.path.join(directory, "interp.iq16"), y_i + 1j * y_q)
    saturated = int(np.count_nonzero(np.abs(y_i) == FULL_SCALE) + np.count_nonzero(np.abs(a_i) == FULL_SCALE))
    return saturated


def run_self(arguments):
    result = subprocess.run([sys.executable, os.path.abspath(__file__)] + arguments, capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


def selftest(tables_path):
    tables, source = load_tables(tables_path)
    other = [path for path in DEFAULT_TABLES if os.path.exists(path) and path != source]
    results = []

    if other:
        same = all(np.array_equal(tables[name], parse_tables(other[0])[name]) for name in TABLES)
        results.append(("tables read alike from " + os.path.basename(source) + " and " + os.path.basename(other[0]),
                        same))

    results.append(("tables meet their specified responses", check_responses(tables)))
    for key, index, delta in (("interpcoef", 2, 600), ("interpcoef", 27, 2000), ("chancoef", 0, 300),
                              ("chancoef", 23, 1000)):
        corrupted = {name: table.copy() for name, table in tables.items()}
        corrupted[key][index] += delta
        results.append((f"{key}[{index}] off by {delta} fails its response",
                        not check_responses(corrupted, quiet=True)))

    with tempfile.TemporaryDirectory() as directory:
        saturated = synthesize(directory, tables, 1)
        results.append((f"synthesized files hold {saturated} saturated values", saturated > 0))
        status, output = run_self([directory, "--tables", source])
        results.append(("clean files pass", status == 0))

        for name, index, delta in (("interp", 4000, 1), ("composite", 700, 2), ("composite", 701, 1j * 2)):
            path = os.path.join(directory, name + ".iq16")
            clean = read_iq16(path)
            corrupted = clean.copy()
            corrupted[index] += delta
            write_iq16(path, corrupted)
            status, output = run_self([directory, "--tables", source])
            results.append((f"{name} off by {delta} at {index} fails", status != 0))
            write_iq16(path, clean)

        os.remove(os.path.join(directory, "interp.iq16"))
        status, output = run_self([directory, "--tables", source])
        results.append(("missing interp.iq16 fails", status != 0))

    for name, passed in results:
        print(f"{'ok  ' if passed else 'FAIL'} selftest {name}")
    return all(passed for _, passed in results)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("directory", nargs="?", help="dump directory of hmp_sim")
    parser.add_argument("--tables", help="hmp_coef.h or hmp_coef_pkg.sv (the repository's own by default)")
    parser.add_argument("--gain0", type=int, default=2**GAIN_FRAC, help="carrier 0 gain of the run (16384)")
    parser.add_argument("--selftest", action="store_true", help="check this script on synthesized files")
    args = parser.parse_args()

    try:
        if args.selftest:
            return 0 if selftest(args.tables) else 1
        if args.directory is None:
            parser.error("DIR is required")
        return 0 if check(args.directory, args.tables, args.gain0) else 1
    except (OSError, ValueError) as error:
        print(f"FAIL {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
