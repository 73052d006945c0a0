#!/usr/bin/env python3
# ============================================================================
# gen_waves.py : two-carrier NR-like test waveforms
# ============================================================================
"""Write two-carrier NR-like test waveforms for the transmit path.

usage: gen_waves.py OUT_DIR [--samples N] [--seed S] [--backoff DB]
                    [--case NAME ...]

Each case is written to OUT_DIR/NAME/ as two plain-text files.

input.txt   One sample per line, "I Q", two's complement 16-bit integers at
            368.64 MS/s.

config.txt  One setting per line, "key value [value ...]":
              samples        number of samples in input.txt
              rms            complex RMS of input.txt in LSB
              thresh1        stage 1 threshold A (CFR_THRESH1)
              thresh2        stage 2 threshold A (CFR_THRESH2)
              carN_enable    1 (CAR_CTRL[N].ENABLE)
              carN_freq      frequency word F, signed (CAR_FREQ[N])
              carN_weight    budget weight b (CAR_WEIGHT[N])
              carN_proto     hp[0] .. hp[24], signed Q1.15 (CAR_PROTO[N][k])
              carN_centre_hz carrier centre, F * 368.64 MHz / 2^16
              carN_bw_hz     channel bandwidth
              carN_occ_hz    occupied bandwidth (resource blocks x 12 x SCS)
              carN_mod       modulation
              carN_budget    EVM budget in percent

Carriers are 3GPP NR downlink resource grids at 30 kHz subcarrier spacing
with every resource element filled with random data symbols (py3gpp), OFDM
modulated at the carrier's FFT rate, resampled to 368.64 MS/s and shifted to
their centre. Carrier power is set for equal power spectral density, and the
sum is scaled to the requested back-off below full scale (32768) before
rounding to int16.

The prototype of each carrier is a Kaiser-windowed sinc of 49 taps with its
cut-off at half the occupied bandwidth, scaled to unit DC gain in Q1.15.
Unit DC gain makes the centre tap proportional to the bandwidth, so with
equal power spectral density the budget weights place the cancellation noise
in each carrier in proportion to its budget.

Thresholds are set in dB above the RMS of the case (--thresh1-db,
--thresh2-db). The random generator is seeded (--seed), so the output is
reproducible.
"""

import argparse
import os
import sys

import numpy as np
from py3gpp import nrCarrierConfig, nrOFDMModulate, nrResourceGrid, nrSymbolModulate
from scipy.signal import resample_poly

FS = 368.64e6
SCS_KHZ = 30
FULL_SCALE = 32768.0

# ----------------------------------------------------------------------------
# Carrier and case tables
# ----------------------------------------------------------------------------
# Bandwidth (MHz) : (resource blocks, FFT size) at 30 kHz
NR_GRID = {
    40: (106, 2048),
    100: (273, 4096),
}

MODULATION = {
    "256QAM": (8, 3.5, 3500),
    "QPSK": (2, 17.5, 17500),
}

CASES = {
    "nr100q256_nr40qpsk": [
        {"bw": 100, "mod": "256QAM", "centre": -30e6},
        {"bw": 40, "mod": "QPSK", "centre": 40e6},
    ],
    "nr40q256_nr40qpsk": [
        {"bw": 40, "mod": "256QAM", "centre": -20e6},
        {"bw": 40, "mod": "QPSK", "centre": 20e6},
    ],
}


# ----------------------------------------------------------------------------
# Waveform pieces
# ----------------------------------------------------------------------------
def freq_word(centre_hz):
    return int(round(centre_hz * 65536 / FS))


def carrier_waveform(rng, bw, mod, samples):
    n_rb, nfft = NR_GRID[bw]
    bits_per_symbol = MODULATION[mod][0]
    carrier = nrCarrierConfig()
    carrier.SubcarrierSpacing = SCS_KHZ
    carrier.NSizeGrid = n_rb

    rate = nfft * SCS_KHZ * 1e3
    up = int(round(FS / rate))
    wave = np.zeros(0, dtype=complex)
    slot = 0
    while len(wave) * up < samples + 64:
        carrier.NSlot = slot
        grid = nrResourceGrid(carrier)
        bits = rng.integers(0, 2, grid.size * bits_per_symbol)
        grid[:] = np.reshape(nrSymbolModulate(bits, mod), grid.shape, order="F")
        wave = np.concatenate([wave, nrOFDMModulate(carrier, grid)[0]])
        slot += 1

    wave = resample_poly(wave, up, 1)[:samples]
    return wave / np.sqrt(np.mean(np.abs(wave) ** 2)), n_rb * 12 * SCS_KHZ * 1e3


def prototype(occupied_hz):
    k = np.arange(-24, 25)
    cutoff = occupied_hz / 2 / FS
    taps = 2 * cutoff * np.sinc(2 * cutoff * k) * np.kaiser(49, 6.0)
    taps = taps / np.sum(taps)
    return np.round(taps[24:] * FULL_SCALE).astype(int)


# ----------------------------------------------------------------------------
# Case writer
# ----------------------------------------------------------------------------
def write_case(out_dir, name, carriers, args, rng):
    total = np.zeros(args.samples, dtype=complex)
    settings = []
    n = np.arange(args.samples)
    for index, car in enumerate(carriers):
        wave, occupied = carrier_waveform(rng, car["bw"], car["mod"], args.samples)
        word = freq_word(car["centre"])
        centre = word * FS / 65536
        # Equal power spectral density
        total += np.sqrt(occupied) * wave * np.exp(2j * np.pi * word * n / 65536)
        settings.append((index, car, word, centre, occupied))

    scale = FULL_SCALE * 10 ** (-args.backoff / 20) / np.sqrt(np.mean(np.abs(total) ** 2))
    total *= scale
    i_part = np.clip(np.round(total.real), -32768, 32767).astype(int)
    q_part = np.clip(np.round(total.imag), -32768, 32767).astype(int)
    clipped = int(np.sum(np.abs(total.real) > 32767) + np.sum(np.abs(total.imag) > 32767))
    rms = float(np.sqrt(np.mean(i_part.astype(float) ** 2 + q_part.astype(float) ** 2)))

    case_dir = os.path.join(out_dir, name)
    os.makedirs(case_dir, exist_ok=True)
    np.savetxt(os.path.join(case_dir, "input.txt"), np.column_stack([i_part, q_part]), fmt="%d")

    thresh1 = int(round(rms * 10 ** (args.thresh1_db / 20)))
    thresh2 = int(round(rms * 10 ** (args.thresh2_db / 20)))
    with open(os.path.join(case_dir, "config.txt"), "w") as f:
        f.write(f"samples {args.samples}\n")
        f.write(f"rms {rms:.3f}\n")
        f.write(f"thresh1 {min(thresh1, 32767)}\n")
        f.write(f"thresh2 {min(thresh2, 32767)}\n")
        for index, car, word, centre, occupied in settings:
            _, budget, weight = MODULATION[car["mod"]]
            proto = prototype(occupied)
            f.write(f"car{index}_enable 1\n")
            f.write(f"car{index}_freq {word}\n")
            f.write(f"car{index}_weight {weight}\n")
            f.write(f"car{index}_proto {' '.join(str(v) for v in proto)}\n")
            f.write(f"car{index}_centre_hz {centre:.1f}\n")
            f.write(f"car{index}_bw_hz {car['bw'] * 1e6:.1f}\n")
            f.write(f"car{index}_occ_hz {occupied:.1f}\n")
            f.write(f"car{index}_mod {car['mod']}\n")
            f.write(f"car{index}_budget {budget}\n")

    peak = np.max(np.abs(i_part + 1j * q_part))
    print(f"{name}: {args.samples} samples, rms {rms:.1f}, peak {20 * np.log10(peak / rms):.2f} dB "
          f"above rms, {clipped} components clipped, thresholds {thresh1} {thresh2}")


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("out_dir")
    parser.add_argument("--samples", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=20260)
    parser.add_argument("--backoff", type=float, default=12.0, help="RMS below full scale, dB")
    parser.add_argument("--thresh1-db", type=float, default=6.0, help="stage 1 threshold above RMS, dB")
    parser.add_argument("--thresh2-db", type=float, default=6.5, help="stage 2 threshold above RMS, dB")
    parser.add_argument("--case", action="append", choices=sorted(CASES), help="default: every case")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    for name in args.case or sorted(CASES):
        write_case(args.out_dir, name, CASES[name], args, rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())
