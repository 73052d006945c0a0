#!/usr/bin/env python3
# ============================================================================
# metrics.py : PAPR, per-carrier EVM and ACLR of path outputs
# ============================================================================
"""Measure the crest factor and carrier quality of a path output.

usage: metrics.py CASE_DIR OUTPUT [OUTPUT ...] [--papr-target DB]

CASE_DIR is a case written by gen_waves.py (input.txt and config.txt).
Each OUTPUT is a plain-text file with one DAC beat per line, "I0 Q0 I1 Q1"
(integers or reals, sample 0 the earlier), one beat per input sample in
input order.

PAPR   The complex DAC-rate sequence (I0 Q0 then I1 Q1 of every beat) is
       taken. Its PAPR is the level L, relative to the mean power, such that
       at most 0.01 % of the samples have |v|^2 above L (the 0.01 % point of
       the CCDF of the instantaneous power). The input PAPR printed beside
       it is taken on the 368.64 MS/s input by the same rule.

EVM    The error is the output sample 0 of each beat minus the input sample
       of the same index, at 368.64 MS/s. This is the crest reduction output,
       which sample 0 carries exactly while the predistortion bank is not
       valid. The error and the input are transformed by one FFT over the
       whole record and summed over the bins within half the occupied
       bandwidth of the carrier's centre. EVM = sqrt(error power / input
       power) in that band, in percent, and is compared with the carrier's
       budget from config.txt.

ACLR   aclr() gives the power in a channel of equal bandwidth at +/- one
       channel bandwidth from the carrier relative to the carrier's own
       channel power, from a Welch estimate of the power spectral density.
       It is not part of the pass criteria yet.

The script prints one line per output and ends with PASS or FAIL per output.
It exits with 1 when any output fails or cannot be read, and with 2 on a
usage error.
"""

import argparse
import sys

import numpy as np
from scipy.signal import welch

FS = 368.64e6
PAPR_TARGET_DB = 7.5
CCDF_POINT = 1e-4


# ----------------------------------------------------------------------------
# File readers
# ----------------------------------------------------------------------------
def read_config(path):
    config = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) < 2:
                raise ValueError(f"{path}:{number}: no value for {fields[0]}")
            config[fields[0]] = fields[1:]
    return config


def read_input(path, samples):
    data = np.loadtxt(path, ndmin=2)
    if data.shape != (samples, 2):
        raise ValueError(f"{path}: expected {samples} lines of 2 values, got {data.shape}")
    return data[:, 0] + 1j * data[:, 1]


def read_output(path, samples):
    data = np.loadtxt(path, ndmin=2)
    if data.shape != (samples, 4):
        raise ValueError(f"{path}: expected {samples} lines of 4 values, got {data.shape}")
    lane0 = data[:, 0] + 1j * data[:, 1]
    lane1 = data[:, 2] + 1j * data[:, 3]
    dac = np.empty(2 * samples, dtype=complex)
    dac[0::2] = lane0
    dac[1::2] = lane1
    return lane0, dac


# ----------------------------------------------------------------------------
# Metrics
# ----------------------------------------------------------------------------
def papr_db(x, point=CCDF_POINT):
    power = np.sort(np.abs(x) ** 2)
    above = int(np.floor(len(power) * point))
    level = power[len(power) - above - 1]
    return 10 * np.log10(level / np.mean(power))


def band_mask(n, centre_hz, occupied_hz, fs=FS):
    freqs = np.fft.fftfreq(n, 1 / fs)
    return np.abs(freqs - centre_hz) <= occupied_hz / 2


def evm_percent(output, reference, centre_hz, occupied_hz, fs=FS):
    mask = band_mask(len(reference), centre_hz, occupied_hz, fs)
    error = np.fft.fft(output - reference)[mask]
    signal = np.fft.fft(reference)[mask]
    return 100 * np.sqrt(np.sum(np.abs(error) ** 2) / np.sum(np.abs(signal) ** 2))


def aclr_db(x, centre_hz, bw_hz, fs=FS):
    freqs, psd = welch(x, fs=fs, nperseg=4096, return_onesided=False, detrend=False)

    def channel(centre):
        return np.sum(psd[np.abs(freqs - centre) <= bw_hz / 2])

    own = channel(centre_hz)
    return (10 * np.log10(channel(centre_hz - bw_hz) / own), 10 * np.log10(channel(centre_hz + bw_hz) / own))


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def carriers(config):
    index = 0
    found = []
    while f"car{index}_enable" in config:
        if config[f"car{index}_enable"][0] == "1":
            found.append({
                "index": index,
                "centre": float(config[f"car{index}_centre_hz"][0]),
                "occupied": float(config[f"car{index}_occ_hz"][0]),
                "mod": config[f"car{index}_mod"][0],
                "budget": float(config[f"car{index}_budget"][0]),
            })
        index += 1
    if not found:
        raise ValueError("no enabled carrier in config.txt")
    return found


def measure(case_dir, output_path, papr_target):
    config = read_config(f"{case_dir}/config.txt")
    samples = int(config["samples"][0])
    reference = read_input(f"{case_dir}/input.txt", samples)
    lane0, dac = read_output(output_path, samples)

    ok = True
    papr_in = papr_db(reference)
    papr_out = papr_db(dac)
    papr_ok = papr_out <= papr_target
    ok &= papr_ok
    parts = [f"PAPR in {papr_in:.2f} dB out {papr_out:.2f} dB (target {papr_target:.2f}, "
             f"{'ok' if papr_ok else 'over'})"]
    for car in carriers(config):
        evm = evm_percent(lane0, reference, car["centre"], car["occupied"])
        evm_ok = evm <= car["budget"]
        ok &= evm_ok
        parts.append(f"carrier {car['index']} {car['mod']} EVM {evm:.2f} % (budget {car['budget']:.2f}, "
                     f"{'ok' if evm_ok else 'over'})")
    print(f"{output_path}: " + ", ".join(parts) + f": {'PASS' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("case_dir")
    parser.add_argument("outputs", nargs="+")
    parser.add_argument("--papr-target", type=float, default=PAPR_TARGET_DB)
    args = parser.parse_args()

    all_ok = True
    for path in args.outputs:
        try:
            all_ok &= measure(args.case_dir, path, args.papr_target)
        except (OSError, ValueError, KeyError, IndexError) as err:
            print(f"{path}: cannot measure: {err}: FAIL")
            all_ok = False
    return 0 if all_ok else 1


if __name__ == "__main__":
    sys.exit(main())
