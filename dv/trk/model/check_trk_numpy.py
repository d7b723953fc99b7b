#!/usr/bin/env python3
# =============================================================================
# check_trk_numpy.py : NumPy cross-check of the double-mode correlator sums
# =============================================================================
import sys
from pathlib import Path

import numpy as np

CODE_LEN = 1023
BLOCK = 2048
LFSR_SEED = 0xACE12468
LFSR_MASK = 0x80200003
G2_DELAY_PRN17 = 469
PRN = 17
TABLE_AMPLITUDE = 7.0
ATOL = 1e-4
RTOL = 1e-9


# -----------------------------------------------------------------------------
# Code and dither
# -----------------------------------------------------------------------------
def g2_for_delay(delay):
    """G2 register after 1023 - delay steps from all ones (bit i-1 is stage i)."""
    reg = [1] * 10
    for _ in range(CODE_LEN - delay):
        fb = reg[1] ^ reg[2] ^ reg[5] ^ reg[7] ^ reg[8] ^ reg[9]
        reg = [fb] + reg[:9]
    return sum(bit << i for i, bit in enumerate(reg))


def gold_values(g2_init):
    """Chip values, +1 for bit 0 and -1 for bit 1, from chip 0."""
    g1 = [1] * 10
    g2 = [(g2_init >> i) & 1 for i in range(10)]
    out = np.empty(CODE_LEN)
    for c in range(CODE_LEN):
        out[c] = -1.0 if g1[9] ^ g2[9] else 1.0
        f1 = g1[2] ^ g1[9]
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return out


def dither(block, chan, channels):
    state = LFSR_SEED
    for _ in range(12 * (channels * block + chan + 1)):
        state = (state >> 1) ^ (LFSR_MASK if state & 1 else 0)
    return (state & 0xFFF) - 2048


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 2:
        print("usage: check_trk_numpy.py BUILD_DIR")
        return 1
    d = Path(sys.argv[1])
    start = (d / "numpy_start.txt").read_text().split()
    chan, n_start, frac, _, _, g2, channels = (int(v) for v in start)
    samples = np.fromfile(d / "numpy_samples.bin", dtype=np.uint8)
    trace = np.loadtxt(d / "numpy_trace.txt", ndmin=2)
    ints = np.loadtxt(d / "numpy_ints.txt", ndmin=2)
    ints = ints[ints[:, 0] == chan]
    failures = []

    if g2 != g2_for_delay(G2_DELAY_PRN17):
        failures.append(f"G2 {g2:#x} is not the state of PRN {PRN}")
    if len(ints) < 10:
        failures.append(f"only {len(ints)} integrations in the dump")

    # blocks of the channel: contiguous from the start block, dither from the LFSR
    blocks = trace[:, 0].astype(np.int64)
    starts = trace[:, 1].astype(np.int64)
    if np.any(np.diff(blocks) != 1) or np.any(np.diff(starts) != BLOCK):
        failures.append("trace blocks are not contiguous")
    for row in trace:
        ref = dither(int(row[0]), chan, channels)
        if int(row[2]) != ref:
            failures.append(f"block {int(row[0])}: dither {int(row[2])}, LFSR gives {ref}")
            break

    # per-sample words from the start sample on
    first = int(starts[0])
    stop = int(starts[-1]) + BLOCK
    n = np.arange(n_start, min(stop, len(samples)))
    b = (n - first) // BLOCK
    carr_inc = trace[b, 4] / 2.0**32
    code_inc = trace[b, 5] / 2.0**32
    spacing = trace[b, 3] / 16.0
    dith = trace[b, 2] / 65536.0

    # Phases restart from a reduced base at every block, so the sums keep full
    # precision: a running float sum over many blocks would drift by 1e-6 cycle.
    base_n = np.empty(len(trace), dtype=np.int64)
    carr_base = np.empty(len(trace))
    chip_base = np.empty(len(trace), dtype=np.int64)
    frac_base = np.empty(len(trace))
    carr, chip, cfrac, at = 0.0, 0, frac / 2.0**32, n_start
    for i in range(len(trace)):
        base_n[i], carr_base[i], chip_base[i], frac_base[i] = at, carr, chip, cfrac
        nxt = int(starts[i]) + BLOCK
        carr = (carr + (nxt - at) * trace[i, 4] / 2.0**32) % 1.0
        cfrac += (nxt - at) * trace[i, 5] / 2.0**32
        chip += int(np.floor(cfrac))
        cfrac -= np.floor(cfrac)
        at = nxt
    k = (n - base_n[b]).astype(np.float64)
    phase = carr_base[b] + k * carr_inc
    rel = frac_base[b] + k * code_inc

    def chips_at(offset):
        return (chip_base[b] + np.floor(rel + offset).astype(np.int64)) % CODE_LEN

    code = gold_values(g2)
    chip_e = code[chips_at(dith + spacing)]
    chip_p = code[chips_at(dith)]
    chip_l = code[chips_at(dith - spacing)]

    s = samples[n].astype(np.int64)
    si = np.where(s & 8, -1.0, 1.0) * np.where(s & 4, 3.0, 1.0)
    sq = np.where(s & 2, -1.0, 1.0) * np.where(s & 1, 3.0, 1.0)
    mixed = (si + 1j * sq) * TABLE_AMPLITUDE * np.exp(-2j * np.pi * phase)

    # epoch e starts at the first sample whose undithered position reaches 1023 e
    epoch_of = (chip_base[b] + np.floor(rel).astype(np.int64)) // CODE_LEN
    worst = 0.0
    for row in ints:
        e = int(row[1])
        sel = epoch_of == e - 1
        if not sel.any() or (epoch_of == e).sum() == 0:
            failures.append(f"epoch {e} not covered by the trace")
            continue
        ref = np.array([
            np.sum(mixed[sel].real * chip_e[sel]), np.sum(mixed[sel].imag * chip_e[sel]),
            np.sum(mixed[sel].real * chip_p[sel]), np.sum(mixed[sel].imag * chip_p[sel]),
            np.sum(mixed[sel].real * chip_l[sel]), np.sum(mixed[sel].imag * chip_l[sel]),
        ])
        got = row[2:8]
        err = np.abs(got - ref)
        worst = max(worst, float(np.max(err)))
        if np.any(err > ATOL + RTOL * np.abs(ref)):
            failures.append(f"epoch {e}: model {got.tolist()} NumPy {ref.tolist()}")

    for f in failures[:10]:
        print("FAIL " + f)
    if failures:
        print(f"FAIL trk_numpy: {len(failures)} mismatches")
        return 1
    print(f"PASS trk_numpy: {len(ints)} integrations of channel {chan}, "
          f"largest difference {worst:.3g}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
