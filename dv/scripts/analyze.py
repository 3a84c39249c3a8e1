#!/usr/bin/env python3
"""ACLR, EVM and CCDF of an .iq16 sample file.

ACLR follows the E-UTRA definition: a carrier of occupied bandwidth B sits in
a channel of bandwidth B / 0.9, and each adjacent channel is measured over B
at an offset of B / 0.9 from the carrier centre (18 MHz at +-20 MHz for the
18 MHz carrier, 9 MHz at +-10 MHz for a 9 MHz one). With several carriers the
lower adjacent channel of the lowest carrier and the upper adjacent channel of
the highest are measured, each against the power of its own carrier. The
figure printed is the worse of the two, in dBc, from a Welch estimate (Hann,
4096 points, half overlap).

EVM aligns the file to --ref by the integer lag of the cross-correlation peak,
a parabolic fractional lag and a least-squares complex gain, and prints the
rms error over the rms reference in percent.

PAPR is the level in dB above the mean power that the CCDF of the
instantaneous power reaches at 1e-4 (0.01%), which needs at least 100,000
samples.

With --tone K the file holds a whole number of periods of one complex tone,
K cycles over the file length. Its FFT without a window puts the tone in bin
K and every spur exactly in a bin, and the largest other bin relative to the
tone is printed as the spur level in dBc.

Output is one `key value` line per figure. The exit status is nonzero when a
requested figure cannot be computed.
"""

import argparse
import sys
from fractions import Fraction

import numpy as np
from scipy import signal

WELCH_POINTS = 4096
CCDF_LEVEL = 1e-4
CCDF_MIN_SAMPLES = 100_000
MAX_LAG = 4096


def read_iq16(path):
    raw = np.fromfile(path, dtype="<i2")
    if raw.size == 0 or raw.size % 2:
        raise ValueError(f"{path}: empty or odd number of int16 values")
    return raw[0::2].astype(np.float64) + 1j * raw[1::2].astype(np.float64)


def parse_carrier(text):
    offset, width = (float(part) for part in text.replace(":", ",").split(","))
    if width <= 0:
        raise argparse.ArgumentTypeError("bandwidth must be positive")
    return offset, width


def band_power(freqs, psd, low, high):
    mask = (freqs >= low) & (freqs <= high)
    if not mask.any():
        raise ValueError(f"no bins between {low:g} and {high:g} Hz")
    return psd[mask].sum()


def aclr(x, rate, carriers):
    if x.size < 4 * WELCH_POINTS:
        raise ValueError(f"ACLR needs at least {4 * WELCH_POINTS} samples, got {x.size}")
    freqs, psd = signal.welch(x, fs=rate, window="hann", nperseg=WELCH_POINTS, noverlap=WELCH_POINTS // 2,
                              return_onesided=False, detrend=False, scaling="spectrum")
    order = sorted(carriers)
    low_offset, low_width = order[0]
    high_offset, high_width = order[-1]
    results = {}
    for name, offset, width, sign in (("lower", low_offset, low_width, -1), ("upper", high_offset, high_width, 1)):
        centre = offset + sign * width / 0.9
        if abs(centre) + width / 2 > rate / 2:
            raise ValueError(f"{name} adjacent channel at {centre / 1e6:g} MHz lies beyond the sample rate")
        carrier = band_power(freqs, psd, offset - width / 2, offset + width / 2)
        adjacent = band_power(freqs, psd, centre - width / 2, centre + width / 2)
        if carrier <= 0:
            raise ValueError("no carrier power")
        results[name] = 10 * np.log10(max(adjacent, 1e-30) / carrier)
    return results


def align(x, ref):
    length = min(x.size, ref.size)
    size = 1 << int(np.ceil(np.log2(2 * length)))
    corr = np.fft.ifft(np.fft.fft(x[:length], size) * np.conj(np.fft.fft(ref[:length], size)))
    lags = np.concatenate((np.arange(0, MAX_LAG + 1), np.arange(-MAX_LAG, 0)))
    values = np.abs(corr[lags % size])
    best = int(np.argmax(values))
    lag = int(lags[best])
    left = values[(best - 1) % values.size]
    right = values[(best + 1) % values.size]
    centre = values[best]
    denominator = left - 2 * centre + right
    fraction = 0.5 * (left - right) / denominator if denominator != 0 else 0.0
    return lag, float(np.clip(fraction, -0.5, 0.5))


def fractional_shift(x, delay):
    size = x.size
    freqs = np.fft.fftfreq(size)
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * freqs * delay))


def evm(x, ref, skip):
    lag, fraction = align(x, ref)
    if lag >= 0:
        measured, reference = x[lag:], ref
    else:
        measured, reference = x, ref[-lag:]
    length = min(measured.size, reference.size)
    measured = measured[:length]
    reference = reference[:length]
    if fraction != 0.0:
        measured = fractional_shift(measured, -fraction)
    measured = measured[skip:length - skip]
    reference = reference[skip:length - skip]
    if measured.size < 1000:
        raise ValueError("fewer than 1000 aligned samples for EVM")
    ref_power = np.vdot(reference, reference).real
    if ref_power <= 0:
        raise ValueError("silent reference")
    gain = np.vdot(measured, reference) / np.vdot(measured, measured).real
    error = gain * measured - reference
    return 100 * np.sqrt(np.vdot(error, error).real / ref_power), lag + fraction


def papr(x):
    if x.size < CCDF_MIN_SAMPLES:
        raise ValueError(f"PAPR at 1e-4 needs at least {CCDF_MIN_SAMPLES} samples, got {x.size}")
    power = np.abs(x) ** 2
    mean = power.mean()
    if mean <= 0:
        raise ValueError("silent signal")
    level = np.quantile(power, 1 - CCDF_LEVEL, method="higher")
    return 10 * np.log10(level / mean)


def tone_spur(x, cycles):
    size = x.size
    if size < 1024 or size & (size - 1):
        raise ValueError(f"the tone record must be a power of two of at least 1024 samples, got {size}")
    power = np.abs(np.fft.fft(x)) ** 2
    carrier = cycles % size
    if int(np.argmax(power)) != carrier:
        raise ValueError(f"the largest bin is {int(np.argmax(power))}, the tone should be in bin {carrier}")
    others = power.copy()
    others[carrier] = 0.0
    spur = int(np.argmax(others))
    level = 10 * np.log10(max(others[spur], 1e-30) / power[carrier])
    tone_dbfs = 10 * np.log10(power[carrier] / size ** 2 / 32767 ** 2)
    return level, spur if spur < size // 2 else spur - size, tone_dbfs


def aclr_list(listing, rate, carriers):
    try:
        with open(listing) as handle:
            paths = [line.strip() for line in handle if line.strip()]
    except OSError as error:
        print(f"error {error}", file=sys.stderr)
        return 2
    if not paths:
        print(f"error {listing}: no sample files", file=sys.stderr)
        return 2
    for path in paths:
        try:
            result = aclr(read_iq16(path), rate, carriers)
        except (OSError, ValueError) as error:
            print(f"error {path}: {error}", file=sys.stderr)
            return 1
        print(f"aclr {path} {max(result.values()):.2f}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("file", nargs="?", help="samples, int16 I and Q interleaved")
    parser.add_argument("--in", dest="input", help="samples, the same as FILE")
    parser.add_argument("--rate", type=float, default=153.6e6, help="sample rate of FILE in Hz (153.6e6)")
    parser.add_argument("--carrier", type=parse_carrier, action="append", metavar="OFFSET_HZ:BW_HZ",
                        help="carrier centre and occupied bandwidth, repeatable (0,18e6)")
    parser.add_argument("--ref", help="reference samples for EVM")
    parser.add_argument("--ref-rate", type=float, help="sample rate of REF, resampled to --rate (same as --rate)")
    parser.add_argument("--skip", type=int, default=0, help="samples dropped from FILE's start before any figure")
    parser.add_argument("--evm-edge", type=int, default=256, help="aligned samples dropped at each end for EVM")
    parser.add_argument("--no-aclr", action="store_true", help="skip ACLR")
    parser.add_argument("--no-papr", action="store_true", help="skip PAPR")
    parser.add_argument("--tone", type=int, metavar="K", help="spur level of a tone of K cycles over the file")
    parser.add_argument("--aclr-list", metavar="LIST",
                        help="only the ACLR of every sample file named in LIST, one path a line, as 'aclr PATH dBc'")
    # a carrier below 0 Hz would read as an option
    argv = sys.argv[1:]
    for index in range(len(argv) - 1):
        if argv[index] == "--carrier":
            argv[index:index + 2] = ["--carrier=" + argv[index + 1], ""]
    args = parser.parse_args([word for word in argv if word != ""])
    carriers = args.carrier or [(0.0, 18e6)]
    if args.aclr_list:
        return aclr_list(args.aclr_list, args.rate, carriers)
    path = args.input or args.file
    if path is None or (args.input and args.file):
        parser.error("give the samples once, as FILE or --in")

    status = 0
    try:
        x = read_iq16(path)[args.skip:]
    except (OSError, ValueError) as error:
        print(f"error {error}", file=sys.stderr)
        return 2

    print(f"samples {x.size}")
    if x.size:
        print(f"rms_dbfs {10 * np.log10(max(np.mean(np.abs(x) ** 2), 1e-30) / 32767 ** 2):.3f}")

    if args.tone is not None:
        try:
            level, spur, tone_dbfs = tone_spur(x, args.tone)
            print(f"tone_dbfs {tone_dbfs:.3f}")
            print(f"spur_bin {spur}")
            print(f"spur_dbc {level:.2f}")
        except ValueError as error:
            print(f"error tone: {error}", file=sys.stderr)
            status = 1

    if not args.no_aclr:
        try:
            result = aclr(x, args.rate, carriers)
            print(f"aclr_lower_db {result['lower']:.2f}")
            print(f"aclr_upper_db {result['upper']:.2f}")
            print(f"aclr_db {max(result.values()):.2f}")
        except ValueError as error:
            print(f"error aclr: {error}", file=sys.stderr)
            status = 1

    if args.ref:
        try:
            ref = read_iq16(args.ref)
            ref_rate = args.ref_rate or args.rate
            if ref_rate != args.rate:
                ratio = Fraction(args.rate / ref_rate).limit_denominator(1000)
                ref = signal.resample_poly(ref, ratio.numerator, ratio.denominator)
            value, delay = evm(x, ref, args.evm_edge)
            print(f"evm_delay {delay:.3f}")
            print(f"evm_pct {value:.3f}")
        except (OSError, ValueError) as error:
            print(f"error evm: {error}", file=sys.stderr)
            status = 1

    if not args.no_papr:
        try:
            print(f"ccdf_papr_db {papr(x):.3f}")
        except ValueError as error:
            print(f"error papr: {error}", file=sys.stderr)
            status = 1

    return status


if __name__ == "__main__":
    sys.exit(main())
