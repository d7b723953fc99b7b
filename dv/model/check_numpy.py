#!/usr/bin/env python3
# =============================================================================
# check_numpy.py : NumPy cross-check of the reference model
# =============================================================================
import ctypes
import sys
import time

import numpy as np

N = 2048
CODE_LEN = 1023
BIN_STEP = 1 << 20
G2_DELAYS = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257,
             258, 469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516,
             859, 860, 861, 862]

failures = []
checks = 0


def check(cond, text):
    global checks
    checks += 1
    if not cond:
        failures.append(text)
        if len(failures) <= 20:
            print("  mismatch: " + text)


def s32(v):
    v &= 0xFFFFFFFF
    return v - (1 << 32) if v >= (1 << 31) else v


# -----------------------------------------------------------------------------
# Library binding
# -----------------------------------------------------------------------------
def load(path):
    lib = ctypes.CDLL(path)
    i, d = ctypes.c_int, ctypes.c_double
    ip, dp = ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_double)
    signatures = {
        "ga_sig_init": (None, [i, d, d]),
        "ga_sig_add": (None, [i, d, d, d, i]),
        "ga_sig_next": (i, []),
        "ga_mdl_reset": (None, []),
        "ga_mdl_fe_config": (None, [i, i, i, i]),
        "ga_mdl_set_fe_mode": (None, [i]),
        "ga_mdl_capture_begin": (None, [i]),
        "ga_mdl_port_sample": (None, [i]),
        "ga_mdl_capture_done": (i, []),
        "ga_mdl_cap_sample": (i, [i]),
        "ga_mdl_cap_write": (None, [i, i]),
        "ga_mdl_cap_set_len": (None, [i]),
        "ga_mdl_replay_point": (i, [i, i, i]),
        "ga_mdl_job": (i, [i, i, i, i, i, i]),
        "ga_mdl_result": (None, [ip] * 6),
        "ga_mdl_result_real": (None, [dp] * 3),
        "ga_mdl_bin_result": (None, [i] + [ip] * 4),
        "ga_mdl_keep_acc": (None, [i]),
        "ga_mdl_acc_word": (i, [i, i, i]),
        "ga_mdl_acc_exp": (i, [i, i]),
        "ga_mdl_corr_real": (None, [i, i, i]),
        "ga_mdl_corr_real_point": (None, [i, dp, dp]),
        "ga_mdl_g2_for_prn": (i, [i]),
        "ga_mdl_code_chip": (i, [i, i]),
        "ga_mdl_fft_set_input": (None, [i, i, i]),
        "ga_mdl_fft_set_cs": (None, [i, i, i]),
        "ga_mdl_fft_corr": (None, []),
        "ga_mdl_code_program": (None, [i]),
        "ga_mdl_fft_shift": (i, [i]),
        "ga_mdl_fft_point": (i, [i, i]),
        "ga_mdl_fft_exp": (i, []),
        "ga_mdl_code_cs": (i, [i]),
        "ga_mdl_code_exp": (i, []),
        "ga_mdl_overflows": (i, []),
    }
    for name, (res, args) in signatures.items():
        fn = getattr(lib, name)
        fn.restype = res
        fn.argtypes = args
    return lib


def result(lib):
    vals = [ctypes.c_int() for _ in range(6)]
    lib.ga_mdl_result(*[ctypes.byref(v) for v in vals])
    reals = [ctypes.c_double() for _ in range(3)]
    lib.ga_mdl_result_real(*[ctypes.byref(v) for v in reals])
    return [v.value for v in vals], [v.value for v in reals]


def unpack16(w):
    w &= 0xFFFFFFFF
    re, im = w & 0xFFFF, w >> 16
    return (re - 65536 if re >= 32768 else re), (im - 65536 if im >= 32768 else im)


# -----------------------------------------------------------------------------
# Independent implementation: codes, tables and sample values
# -----------------------------------------------------------------------------
def g2_state(prn):
    stages = [1] * 10
    for _ in range(CODE_LEN - G2_DELAYS[prn - 1]):
        fb = stages[1] ^ stages[2] ^ stages[5] ^ stages[7] ^ stages[8] ^ stages[9]
        stages = [fb] + stages[:9]
    return sum(bit << k for k, bit in enumerate(stages))


def code_chips(g2_init):
    g1 = [1] * 10
    g2 = [(g2_init >> k) & 1 for k in range(10)]
    chips = []
    for _ in range(CODE_LEN):
        chips.append(g1[9] ^ g2[9])
        f1 = g1[2] ^ g1[9]
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return np.array(chips, dtype=np.int64)


def code_sample_bits(g2_init):
    return code_chips(g2_init)[(np.arange(N) * CODE_LEN) // N]


def round_away(x):
    return (np.sign(x) * np.floor(np.abs(x) + 0.5)).astype(np.int64)


MIX_COS = round_away(7 * np.cos(2 * np.pi * np.arange(16) / 16))
MIX_SIN = round_away(7 * np.sin(2 * np.pi * np.arange(16) / 16))
WIPE_COS = round_away(2047 * np.cos(2 * np.pi * np.arange(1024) / 1024))
WIPE_SIN = round_away(2047 * np.sin(2 * np.pi * np.arange(1024) / 1024))
TW_RE = round_away(16384 * np.cos(2 * np.pi * np.arange(1024) / 2048))
TW_IM = round_away(16384 * np.sin(2 * np.pi * np.arange(1024) / 2048))


def values(two_bits):
    two_bits = np.asarray(two_bits, dtype=np.int64)
    v = np.where(two_bits & 1, 3, 1)
    return np.where(two_bits & 2, -v, v)


def carrier_phase(freq):
    return (np.arange(N, dtype=np.uint64) * np.uint64(freq)) % np.uint64(1 << 32)


# -----------------------------------------------------------------------------
# Independent implementation: bit-exact front end, replay and transform
# -----------------------------------------------------------------------------
def front_end_exact(port, step, dec, thresh, count):
    k = np.arange(len(port), dtype=np.uint64)
    t = ((k * np.uint64(step)) % np.uint64(1 << 32)) >> np.uint64(28)
    t = t.astype(np.int64)
    vi, vq = values(port >> 2), values(port)
    mi = vi * MIX_COS[t] + vq * MIX_SIN[t]
    mq = vq * MIX_COS[t] - vi * MIX_SIN[t]
    carries = ((k + np.uint64(1)) * np.uint64(dec)) >> np.uint64(32)
    ends = np.nonzero(np.diff(np.concatenate(([0], carries.astype(np.int64)))))[0]
    ends = ends[:count]
    cum_i, cum_q = np.cumsum(mi), np.cumsum(mq)
    sum_i = np.diff(np.concatenate(([0], cum_i[ends])))
    sum_q = np.diff(np.concatenate(([0], cum_q[ends])))
    assert np.all(np.abs(sum_i) < 1024) and np.all(np.abs(sum_q) < 1024)
    nib_i = ((sum_i < 0).astype(np.int64) << 1) | (np.abs(sum_i) >= thresh)
    nib_q = ((sum_q < 0).astype(np.int64) << 1) | (np.abs(sum_q) >= thresh)
    return (nib_i << 2) | nib_q, int(ends[-1]) + 1


def replay_exact(cap, freq, ms):
    u = (carrier_phase(freq) >> np.uint64(22)).astype(np.int64)
    nib = cap[ms * N:(ms + 1) * N]
    vi, vq = values(nib >> 2), values(nib)
    re = vi * WIPE_COS[u] + vq * WIPE_SIN[u]
    im = vq * WIPE_COS[u] - vi * WIPE_SIN[u]
    return re, im


def rnd(x, s):
    if s == 0:
        return x
    return (x + (1 << (s - 1)) - 1 + ((x >> s) & 1)) >> s


def bits(m):
    return int(m).bit_length()


def max_abs(re, im):
    return int(max(np.abs(re).max(), np.abs(im).max()))


def forward_stage(re, im, s):
    h = 1 << (11 - s)
    idx = np.arange(N)
    top = idx[(idx & h) == 0]
    k = (top % h) << (s - 1)
    ar, ai, br, bi = re[top], im[top], re[top + h], im[top + h]
    dr, di = ar - br, ai - bi
    wr, wi = TW_RE[k], -TW_IM[k]
    re, im = re.copy(), im.copy()
    re[top], im[top] = ar + br, ai + bi
    re[top + h] = rnd(dr * wr - di * wi, 14)
    im[top + h] = rnd(dr * wi + di * wr, 14)
    return re, im


def inverse_stage(re, im, s):
    h = 1 << (s - 1)
    idx = np.arange(N)
    top = idx[(idx & h) == 0]
    k = (top % h) << (11 - s)
    ar, ai, br, bi = re[top], im[top], re[top + h], im[top + h]
    wr, wi = TW_RE[k], TW_IM[k]
    tr = rnd(br * wr - bi * wi, 14)
    ti = rnd(br * wi + bi * wr, 14)
    re, im = re.copy(), im.copy()
    re[top], im[top] = ar + tr, ai + ti
    re[top + h], im[top + h] = ar - tr, ai - ti
    return re, im


def middle_pass(re, im, cs_re, cs_im):
    ar, ai, br, bi = re[0::2], im[0::2], re[1::2], im[1::2]
    ur, ui, vr, vi = ar + br, ai + bi, ar - br, ai - bi
    c0r, c0i, c1r, c1i = cs_re[0::2], cs_im[0::2], cs_re[1::2], cs_im[1::2]
    uur, uui = rnd(ur * c0r - ui * c0i, 11), rnd(ur * c0i + ui * c0r, 11)
    vvr, vvi = rnd(vr * c1r - vi * c1i, 11), rnd(vr * c1i + vi * c1r, 11)
    out_re, out_im = np.empty(N, np.int64), np.empty(N, np.int64)
    out_re[0::2], out_im[0::2] = uur + vvr, uui + vvi
    out_re[1::2], out_im[1::2] = uur - vvr, uui - vvi
    return out_re, out_im


def corr_program(re, im, cs_re, cs_im):
    passes, shifts, m = [], [], 0
    for p in range(21):
        if p == 0:
            sh = 0
        elif p == 10:
            sh = min(3, max(0, bits(m) - 12))
        else:
            sh = min(2, max(0, bits(m) - 13))
        re, im = rnd(re, sh), rnd(im, sh)
        if p < 10:
            re, im = forward_stage(re, im, p + 1)
        elif p == 10:
            re, im = middle_pass(re, im, cs_re, cs_im)
        else:
            re, im = inverse_stage(re, im, p - 9)
        m = max_abs(re, im)
        assert m <= 32768
        passes.append((re, im))
        shifts.append(sh)
    return passes, shifts


def code_program(g2_init):
    re = np.where(code_sample_bits(g2_init) == 1, -8191, 8191).astype(np.int64)
    im = np.zeros(N, np.int64)
    passes, shifts = [(re, im)], [0]
    m = max_abs(re, im)
    for s in range(1, 11):
        sh = min(2, max(0, bits(m) - 13))
        re, im = forward_stage(rnd(re, sh), rnd(im, sh), s)
        m = max_abs(re, im)
        passes.append((re, im))
        shifts.append(sh)
    sh = min(6, max(0, bits(m) - 10))
    re, im = rnd(re, sh), rnd(im, sh)
    cs_re, cs_im = np.empty(N, np.int64), np.empty(N, np.int64)
    cs_re[0::2] = np.clip(re[0::2] + re[1::2], -2047, 2047)
    cs_im[0::2] = -np.clip(im[0::2] + im[1::2], -2047, 2047)
    cs_re[1::2] = np.clip(re[0::2] - re[1::2], -2047, 2047)
    cs_im[1::2] = -np.clip(im[0::2] - im[1::2], -2047, 2047)
    passes.append((cs_re, cs_im))
    shifts.append(sh)
    return passes, shifts


def magnitude(re, im):
    a, b = np.abs(re), np.abs(im)
    return (30 * np.maximum(a, b) + 15 * np.minimum(a, b)) >> 6


def outside_exclusion(phase):
    d = np.abs(np.arange(N) - phase)
    return np.minimum(d, N - d) > 2


def job_exact(cap, g2_init, centre, bins, length, thresh):
    passes, shifts = code_program(g2_init)
    cs_re, cs_im = passes[-1]
    ec = sum(shifts)
    best, snapshots = None, {}
    for k in range(bins):
        freq = (centre + (k - bins // 2) * BIN_STEP) % (1 << 32)
        for ms in range(length):
            re, im = replay_exact(cap, freq, ms)
            cell, cell_shifts = corr_program(re, im, cs_re, cs_im)
            em = ec + sum(cell_shifts)
            mag = magnitude(*cell[-1])
            if ms == 0:
                acc, e_acc = mag, em
            else:
                e = max(e_acc, em)
                old = acc >> (e - e_acc) if e - e_acc < 18 else 0 * acc
                new = mag >> (e - em) if e - em < 18 else 0 * mag
                acc, e_acc = old + new, e
            assert acc.max() < (1 << 18)
            snapshots[(k, ms)] = (acc.copy(), e_acc)
        phase = int(np.argmax(acc))
        peak1 = int(acc[phase])
        peak2 = int(acc[outside_exclusion(phase)].max())
        if best is None or (peak1 << e_acc) > (best[1] << best[4]):
            best = (k, peak1, peak2, phase, e_acc)
    k, peak1, peak2, phase, e_acc = best
    detect = int(peak1 != 0 and 16 * peak1 >= thresh * peak2)
    return [detect, k, phase, peak1, peak2, e_acc], snapshots


# -----------------------------------------------------------------------------
# Independent implementation: double search
# -----------------------------------------------------------------------------
def replay_double(cap, freq, ms):
    a = 2 * np.pi * carrier_phase(freq).astype(np.float64) / 2.0 ** 32
    nib = cap[ms * N:(ms + 1) * N]
    return (values(nib >> 2) + 1j * values(nib)) * 2047.0 * np.exp(-1j * a)


def corr_double(x, code):
    return np.fft.ifft(np.fft.fft(x) * np.conj(np.fft.fft(code)))


def job_double(cap, g2_init, centre, bins, length, thresh):
    code = np.where(code_sample_bits(g2_init) == 1, -1.0, 1.0)
    best = None
    for k in range(bins):
        freq = (centre + (k - bins // 2) * BIN_STEP) % (1 << 32)
        acc = np.zeros(N)
        for ms in range(length):
            y = corr_double(replay_double(cap, freq, ms), code)
            a, b = np.abs(y.real), np.abs(y.imag)
            acc += np.maximum(a, b) * 15 / 16 + np.minimum(a, b) * 15 / 32
        phase = int(np.argmax(acc))
        keep = outside_exclusion(phase)
        entry = (k, phase, acc[phase], acc[keep].max(), acc[keep].mean())
        if best is None or entry[2] > best[2]:
            best = entry
    k, phase, peak1, peak2, noise = best
    detect = int(peak1 > 0 and 16 * peak1 >= thresh * peak2)
    return k, phase, peak1, peak2, noise, detect


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def model_capture(lib, length):
    return np.array([lib.ga_mdl_cap_sample(s) for s in range(length * N)], dtype=np.int64)


def load_capture(lib, cap, length):
    for s, v in enumerate(cap):
        lib.ga_mdl_cap_write(s, int(v))
    lib.ga_mdl_cap_set_len(length)


def check_codes(lib):
    for prn in range(1, 33):
        g2 = g2_state(prn)
        check(lib.ga_mdl_g2_for_prn(prn) == g2, "PRN %d G2 state" % prn)
        chips = code_chips(g2)
        model = [lib.ga_mdl_code_chip(g2, c) for c in range(CODE_LEN)]
        check(list(chips) == model, "PRN %d chips" % prn)
    first = lambda prn: int("".join(str(c) for c in code_chips(g2_state(prn))[:10]), 2)
    check(first(1) == 0o1440 and first(2) == 0o1620, "first chips of PRN 1 and 2")


def check_correlation(lib, rng):
    worst = 0.0
    for trial in range(12):
        cap = rng.integers(0, 16, 2 * N)
        load_capture(lib, cap, 2)
        freq = int(rng.integers(0, 1 << 32))
        g2 = g2_state(int(rng.integers(1, 33)))
        ms = trial % 2
        lib.ga_mdl_corr_real(s32(freq), ms, g2)
        re, im = ctypes.c_double(), ctypes.c_double()
        model = np.empty(N, np.complex128)
        for n in range(N):
            lib.ga_mdl_corr_real_point(n, ctypes.byref(re), ctypes.byref(im))
            model[n] = complex(re.value, im.value)
        code = np.where(code_sample_bits(g2) == 1, -1.0, 1.0)
        ref = corr_double(replay_double(cap, freq, ms), code)
        err = np.abs(model - ref).max() / np.abs(ref).max()
        worst = max(worst, err)
        check(err <= 1e-9, "correlation trial %d: relative error %.3g" % (trial, err))
    print("     double correlation: worst relative error %.2e" % worst)


def generator_capture(lib, seed, prn, doppler, phase, cn0, length):
    lib.ga_sig_init(seed, 4.092e6, 1.0)
    lib.ga_sig_add(g2_state(prn), doppler, phase, cn0, -1)
    lib.ga_mdl_reset()
    lib.ga_mdl_fe_config(1 << 30, 0, s32(0x20080201), 37)
    lib.ga_mdl_capture_begin(length)
    port = []
    while not lib.ga_mdl_capture_done():
        v = lib.ga_sig_next()
        port.append(v)
        lib.ga_mdl_port_sample(v)
    return np.array(port, dtype=np.int64)


def check_front_end(lib):
    port = generator_capture(lib, 11, 9, 2000.0, 300.0, 44.0, 2)
    cap, used = front_end_exact(port, 1 << 30, 0x20080201, 37, 2 * N)
    check(used == len(port), "capture used %d port samples, expected %d" % (len(port), used))
    check(np.array_equal(cap, model_capture(lib, 2)), "captured samples differ")
    # unaligned oscillator step with an offset
    lib.ga_mdl_fe_config(s32(0x4123_4567), s32(0xFFF0_0000), s32(0x1FF0_0000), 20)
    lib.ga_mdl_capture_begin(1)
    port = []
    while not lib.ga_mdl_capture_done():
        v = lib.ga_sig_next()
        port.append(v)
        lib.ga_mdl_port_sample(v)
    port = np.array(port, dtype=np.int64)
    cap, used = front_end_exact(port, 0x4113_4567, 0x1FF0_0000, 20, N)
    check(used == len(port), "offset capture length")
    check(np.array_equal(cap, model_capture(lib, 1)), "offset capture samples differ")


def check_transform(lib, rng):
    for trial in range(3):
        g2 = g2_state(int(rng.integers(1, 33)))
        passes, shifts = code_program(g2)
        lib.ga_mdl_code_program(g2)
        for p, (re, im) in enumerate(passes):
            pid = 32 + p
            check(lib.ga_mdl_fft_shift(pid) == shifts[p], "code pass %d shift" % pid)
            model = np.array([unpack16(lib.ga_mdl_fft_point(pid, x)) for x in range(N)])
            check(np.array_equal(model[:, 0], re) and np.array_equal(model[:, 1], im),
                  "code pass %d points" % pid)
        check(lib.ga_mdl_code_exp() == sum(shifts), "E_c")
        cs_re, cs_im = passes[-1]
        packed = [lib.ga_mdl_code_cs(p) & 0xFFFFFF for p in range(N)]
        expect = [((int(i) & 0xFFF) << 12) | (int(r) & 0xFFF) for r, i in zip(cs_re, cs_im)]
        check(packed == expect, "code RAM packing")

        cap = rng.integers(0, 16, N)
        freq = int(rng.integers(0, 1 << 32))
        re, im = replay_exact(cap, freq, 0)
        if trial == 2:
            re = rng.integers(-8685, 8686, N)
            im = rng.integers(-8685, 8686, N)
        for n in range(N):
            lib.ga_mdl_fft_set_input(n, int(re[n]), int(im[n]))
        cell, cell_shifts = corr_program(re, im, cs_re, cs_im)
        lib.ga_mdl_fft_corr()
        for p, (pre, pim) in enumerate(cell):
            check(lib.ga_mdl_fft_shift(p) == cell_shifts[p], "pass %d shift" % p)
            model = np.array([unpack16(lib.ga_mdl_fft_point(p, x)) for x in range(N)])
            check(np.array_equal(model[:, 0], pre) and np.array_equal(model[:, 1], pim),
                  "pass %d points" % p)
        check(lib.ga_mdl_fft_exp() == sum(shifts) + sum(cell_shifts), "E_m")

        load_capture(lib, cap, 1)
        model = np.array([unpack16(lib.ga_mdl_replay_point(s32(freq), 0, n)) for n in range(N)])
        ref_re, ref_im = replay_exact(cap, freq, 0)
        check(np.array_equal(model[:, 0], ref_re) and np.array_equal(model[:, 1], ref_im),
              "replayed points")


def check_jobs(lib):
    cases = [
        (21, 5, 1500.0, 700.0, 42.0, 3, 5, 2, 0x30),
        (22, 17, -2500.0, 1900.0, 36.0, 2, 7, 4, 0x28),
        (23, 30, 750.0, 64.0, 30.0, 3, 4, 3, 0x20),
        (24, 1, -4000.0, 1023.5, 52.0, 8, 41, -2, 0x30),
    ]
    for seed, prn, doppler, phase, cn0, length, bins, centre_bins, thresh in cases:
        generator_capture(lib, seed, prn, doppler, phase, cn0, length)
        cap = model_capture(lib, length)
        g2 = g2_state(prn)
        centre = (centre_bins * BIN_STEP + 12345) % (1 << 32)

        lib.ga_mdl_keep_acc(1)
        check(lib.ga_mdl_job(0, g2, s32(centre), bins, length, thresh) == 0, "exact status")
        got, _ = result(lib)
        expect, snapshots = job_exact(cap, g2, centre, bins, length, thresh)
        check(got == expect, "seed %d exact result %s, expected %s" % (seed, got, expect))
        exps = sorted(set(e for _, e in snapshots.values()))
        checked_bins = {0, 1, bins - 1, expect[1]}
        for (k, ms), (acc, e_acc) in snapshots.items():
            if k not in checked_bins:
                continue
            words = [lib.ga_mdl_acc_word(k, ms, x) for x in range(N)]
            check(words == list(acc), "seed %d bin %d ms %d accumulator" % (seed, k, ms))
            check(lib.ga_mdl_acc_exp(k, ms) == e_acc, "seed %d bin %d ms %d E_acc" % (seed, k, ms))
        lib.ga_mdl_keep_acc(0)

        check(lib.ga_mdl_job(1, g2, s32(centre), bins, length, thresh) == 0, "double status")
        got, reals = result(lib)
        k, ph, p1, p2, noise, detect = job_double(cap, g2, centre, bins, length, thresh)
        check(got[0] == detect and got[1] == k and got[2] == ph,
              "seed %d double detect, bin, phase %s, expected %s" % (seed, got[:3], [detect, k, ph]))
        for name, a, b in (("peak1", reals[0], p1), ("peak2", reals[1], p2), ("noise", reals[2], noise)):
            check(abs(a - b) <= 1e-9 * abs(b), "seed %d double %s %.9g, expected %.9g" % (seed, name, a, b))
        print("     job seed %d: exact %s, E_acc %d to %d, double bin %d phase %d peak1/peak2 %.2f"
              % (seed, expect, exps[0], exps[-1], k, ph, p1 / p2))

    lib.ga_mdl_cap_set_len(2)
    check(lib.ga_mdl_job(0, g2_state(1), 0, 3, 3, 0x20) == 1, "NO_CAPTURE status")
    got, _ = result(lib)
    check(got == [0] * 6, "NO_CAPTURE fields %s" % got)


def main():
    if len(sys.argv) != 2:
        print("usage: check_numpy.py libga_model.so")
        print("FAIL model_numpy")
        return 1
    start = time.time()
    lib = load(sys.argv[1])
    rng = np.random.default_rng(20260)
    lib.ga_mdl_reset()

    for name, fn in (("codes", lambda: check_codes(lib)),
                     ("double correlation", lambda: check_correlation(lib, rng)),
                     ("front end", lambda: check_front_end(lib)),
                     ("transform passes", lambda: check_transform(lib, rng)),
                     ("jobs", lambda: check_jobs(lib))):
        before_checks, before_fail = checks, len(failures)
        fn()
        status = "ok" if len(failures) == before_fail and checks > before_checks else "FAIL"
        print("%-4s %-20s %d checks, %d failed" % (status, name, checks - before_checks,
                                                   len(failures) - before_fail))
        if checks == before_checks:
            failures.append(name + ": no checks ran")

    check(lib.ga_mdl_overflows() == 0, "model counted %d overflows" % lib.ga_mdl_overflows())
    print("%d checks, %d failed, %.1f s" % (checks, len(failures), time.time() - start))
    print("%s model_numpy" % ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
