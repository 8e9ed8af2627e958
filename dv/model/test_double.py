#!/usr/bin/env python3
# =============================================================================
# test_double.py
# Double path against NumPy's Cholesky and inverse
# =============================================================================

import ctypes
import os
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
BUILD = ROOT / os.environ.get("BUILD", "build") / "model"

DESCRIPTOR_ADDR = 0x1000
ESTIMATE_BASE = 0x800000
COVARIANCE_BASE = 0x2000000
SPAN_STRIDE = 0x4000
TOLERANCE = 1e-9

MATCHED, NEUMANN, CHOLESKY, AUTO = range(4)
COLLINEAR = 1
COV_ESTIMATED, COV_NOISE, COV_TRUE = range(3)

# -----------------------------------------------------------------------------
# Model library
# -----------------------------------------------------------------------------


def build_library():
    BUILD.mkdir(parents=True, exist_ok=True)
    library = BUILD / "libmtn_model.so"
    sources = sorted(str(path) for path in MODEL.glob("*.c"))
    command = ["gcc", "-std=c99", "-O2", "-fPIC", "-shared", "-I", str(MODEL),
               "-o", str(library)] + sources + ["-lm"]
    subprocess.run(command, check=True)
    model = ctypes.CDLL(str(library))
    words = ctypes.POINTER(ctypes.c_uint32)
    doubles = ctypes.POINTER(ctypes.c_double)
    model.mtn_scenario_build.argtypes = [ctypes.c_uint32, words, words, ctypes.c_uint32,
                                         ctypes.c_int, ctypes.c_int]
    model.mtn_scenario_double_group.argtypes = [ctypes.c_int, ctypes.c_int, doubles, doubles,
                                                doubles]
    model.mtn_scenario_double_filter.argtypes = [ctypes.c_int, ctypes.c_int, doubles, doubles,
                                                 doubles, doubles]
    integers = ctypes.POINTER(ctypes.c_int)
    model.mtn_scenario_double_route.argtypes = [ctypes.c_int, ctypes.c_int, doubles, integers,
                                                integers, integers]
    model.mtn_scenario_double_precoder.argtypes = [ctypes.c_int, ctypes.c_int, doubles, doubles]
    model.mtn_scenario_span_covariance.argtypes = [ctypes.c_int, ctypes.c_int, doubles]
    model.mtn_scenario_true_covariance.argtypes = [ctypes.c_int, ctypes.c_int, doubles]
    model.mtn_scenario_true_sinr.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                             ctypes.c_int, doubles]
    model.mtn_mem_read_word.argtypes = [ctypes.c_uint32]
    model.mtn_mem_read_word.restype = ctypes.c_uint32
    model.mtn_noise_field_for_snr.restype = ctypes.c_uint32
    return model


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------


def make_words(antenna_code, layers, subcarriers, es, noise, mode=CHOLESKY, terms=2,
               fallback=0, level=0, tau=0, direction=0, target=0, span_length=0):
    antennas = 16 << antenna_code
    template = (ctypes.c_uint32 * 9)()
    template[0] = (direction | antenna_code << 1 | layers << 3 | 4 << 8 | mode << 12
                   | terms << 15 | fallback << 17)
    template[1] = 0xFFFFFFFF
    template[2] = es
    template[3] = noise
    template[5] = level | tau << 16
    template[6] = 256
    template[7] = target
    if span_length:
        template[8] = 1 | span_length << 8
    descriptor = (ctypes.c_uint32 * 16)()
    descriptor[0] = subcarriers << 16
    descriptor[1] = 1
    descriptor[2] = 0x100000
    descriptor[3] = subcarriers * (64 if direction else 4 * antennas)
    descriptor[4] = ESTIMATE_BASE
    descriptor[5] = 64 * antennas
    descriptor[6] = 0x1000000
    descriptor[7] = (subcarriers * 8 * layers + 63) // 64 * 64
    descriptor[9] = COVARIANCE_BASE
    descriptor[10] = SPAN_STRIDE
    return template, descriptor


def channel(model, group, antennas, layers):
    h = np.zeros((antennas, layers), dtype=complex)
    for n in range(antennas):
        for m in range(layers):
            word = model.mtn_mem_read_word(ESTIMATE_BASE + group * 64 * antennas + 64 * n + 4 * m)
            re = (word & 0xFFFF) - ((word & 0x8000) << 1)
            im = (word >> 16) - ((word & 0x80000000) >> 15)
            h[n, m] = complex(re, im)
    return h


def relative(actual, expected):
    return np.linalg.norm(actual - expected) / np.linalg.norm(expected)


def check_case(model, seed, antenna_code, layers, es, snr_centi_db):
    antennas = 16 << antenna_code
    noise = model.mtn_noise_field_for_snr(snr_centi_db)
    template, descriptor = make_words(antenna_code, layers, 12, es, noise)
    model.mtn_mem_reset()
    handle = model.mtn_scenario_build(seed, template, descriptor, DESCRIPTOR_ADDR, 0, snr_centi_db)
    if handle < 0:
        print(f"FAIL: scenario N={antennas} M={layers} refused")
        return False
    worst = 0.0
    ok = True
    for group in range(3):
        size = 2 * layers * layers
        a = (ctypes.c_double * size)()
        l = (ctypes.c_double * size)()
        inverse = (ctypes.c_double * size)()
        if model.mtn_scenario_double_group(handle, group, a, l, inverse) != layers:
            print(f"FAIL: double path of group {group} not available")
            ok = False
            continue
        as_matrix = lambda buffer: (np.array(buffer[0::2]) + 1j * np.array(buffer[1::2])).reshape(
            layers, layers)
        h = channel(model, group, antennas, layers)
        expected_a = (es / 2**15) * (h.conj().T @ h) + (noise / 2**8) * np.eye(layers)
        errors = [
            relative(as_matrix(a), expected_a),
            relative(as_matrix(l), np.linalg.cholesky(expected_a)),
            relative(as_matrix(inverse), np.linalg.inv(expected_a)),
        ]
        worst = max(worst, max(errors))
        ok = ok and max(errors) < TOLERANCE
    model.mtn_scenario_release(handle)
    print(f"{'PASS' if ok else 'FAIL'}: N={antennas} M={layers} es={es} "
          f"SNR={snr_centi_db / 100:.1f} dB, worst relative error {worst:.2e}")
    return ok


def as_matrix(buffer, rows, columns):
    values = np.array(buffer[0::2]) + 1j * np.array(buffer[1::2])
    return values.reshape(rows, columns)


def expected_route(a, antennas, layers, mode, terms, fallback, level, tau):
    d = np.real(np.diag(a))
    e = a - np.diag(np.diag(a))
    phi = float(np.sum(np.abs(e) ** 2 / d[:, None] ** 2))
    bound = 2 * layers**2 * (antennas + 1) / (antennas - 4) ** 2
    if mode == MATCHED:
        used, used_terms = MATCHED, 1
    elif mode == NEUMANN:
        used, used_terms = NEUMANN, max(terms, 2)
    elif mode == AUTO and bound <= tau / 2**16 * level / 2**8 and phi < 1 and phi <= level / 2**8:
        used, used_terms = NEUMANN, max(terms, 2)
    else:
        used, used_terms = CHOLESKY, 0
    took_fallback = 0
    if mode in (MATCHED, NEUMANN) and fallback and phi >= 1:
        used, used_terms, took_fallback = CHOLESKY, 0, 1
    return phi, used, used_terms, took_fallback


def series_inverse(a, terms):
    d_inverse = np.diag(1 / np.real(np.diag(a)))
    step = -d_inverse @ (a - np.diag(np.diag(a)))
    power = np.eye(a.shape[0])
    total = np.zeros_like(a)
    for _ in range(terms):
        total = total + power @ d_inverse
        power = step @ power
    return total


def check_mode_case(model, seed, antenna_code, layers, snr_centi_db, mode, terms, fallback,
                    level, tau, kind=0):
    antennas = 16 << antenna_code
    es = 32768
    noise = model.mtn_noise_field_for_snr(snr_centi_db)
    template, descriptor = make_words(antenna_code, layers, 48, es, noise, mode, terms, fallback,
                                      level, tau)
    model.mtn_mem_reset()
    handle = model.mtn_scenario_build(seed, template, descriptor, DESCRIPTOR_ADDR, kind,
                                      snr_centi_db)
    if handle < 0:
        print(f"FAIL: scenario N={antennas} M={layers} mode {mode} refused")
        return False
    worst = 0.0
    ok = True
    routes = []
    for group in range(12):
        h = channel(model, group, antennas, layers)
        g = h.conj().T @ h
        a = g + (noise / 2**8) * np.eye(layers)
        phi, used, used_terms, took_fallback = expected_route(a, antennas, layers, mode, terms,
                                                              fallback, level, tau)
        phi_c = ctypes.c_double()
        mode_c, terms_c, fallback_c = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
        model.mtn_scenario_double_route(handle, group, phi_c, mode_c, terms_c, fallback_c)
        route_ok = ((mode_c.value, terms_c.value, fallback_c.value)
                    == (used, used_terms, took_fallback) and abs(phi_c.value - phi) <= 1e-9 * phi)
        routes.append(used)
        if used == CHOLESKY:
            x = np.linalg.inv(a)
        else:
            x = series_inverse(a, used_terms)
        w = x @ h.conj().T
        k = x @ g
        noise_power = noise / 2**8 * np.sum(np.abs(w) ** 2, axis=1)
        signal = np.abs(np.diag(k)) ** 2
        interference = np.sum(np.abs(k) ** 2, axis=1) - signal
        sinr = signal / (interference + noise_power)
        size = 2 * layers * layers
        inverse = (ctypes.c_double * size)()
        gain = (ctypes.c_double * size)()
        filter_w = (ctypes.c_double * (2 * layers * antennas))()
        sinr_c = (ctypes.c_double * layers)()
        if model.mtn_scenario_double_filter(handle, group, inverse, gain, filter_w,
                                            sinr_c) != layers:
            print(f"FAIL: double filter of group {group} not available")
            ok = False
            continue
        errors = [
            relative(as_matrix(inverse, layers, layers), x),
            relative(as_matrix(gain, layers, layers), k),
            relative(as_matrix(filter_w, layers, antennas), w),
            relative(np.array(sinr_c[:]), sinr),
        ]
        worst = max(worst, max(errors))
        ok = ok and route_ok and max(errors) < TOLERANCE
    model.mtn_scenario_release(handle)
    names = {MATCHED: "MF", NEUMANN: "Neumann", CHOLESKY: "Cholesky", AUTO: "auto"}
    used_text = ",".join(names[used][0] for used in routes)
    print(f"{'PASS' if ok else 'FAIL'}: {names[mode]} k={terms} fallback={fallback} "
          f"a={level / 256:.2f} tau={tau / 65536:.2f} channel {kind} N={antennas} "
          f"M={layers} SNR={snr_centi_db / 100:.1f} dB, routes {used_text}, "
          f"worst relative error {worst:.2e}")
    return ok


def check_downlink_case(model, seed, antenna_code, layers, alpha, target, mode, terms):
    antennas = 16 << antenna_code
    template, descriptor = make_words(antenna_code, layers, 24, 12345, alpha, mode, terms,
                                      direction=1, target=target)
    model.mtn_mem_reset()
    handle = model.mtn_scenario_build(seed, template, descriptor, DESCRIPTOR_ADDR, 0, 20000)
    if handle < 0:
        print(f"FAIL: downlink scenario N={antennas} M={layers} refused")
        return False
    worst = 0.0
    ok = True
    for group in range(6):
        h = channel(model, group, antennas, layers)
        a_dl = h.T @ h.conj() + (alpha / 2**8) * np.eye(layers)
        if mode == CHOLESKY:
            p = h.conj() @ np.linalg.inv(a_dl)
        else:
            # The series approximates A_dl^-1 the same way, around its diagonal
            p = h.conj() @ series_inverse(a_dl, terms)
        beta = np.sqrt(target / np.sum(np.abs(p) ** 2))
        precoder = (ctypes.c_double * (2 * antennas * layers))()
        beta_c = ctypes.c_double()
        if model.mtn_scenario_double_precoder(handle, group, precoder, beta_c) != layers:
            print(f"FAIL: double precoder of group {group} not available")
            ok = False
            continue
        errors = [relative(as_matrix(precoder, antennas, layers), p),
                  abs(beta_c.value / beta - 1)]
        worst = max(worst, max(errors))
        ok = ok and max(errors) < TOLERANCE
    model.mtn_scenario_release(handle)
    print(f"{'PASS' if ok else 'FAIL'}: downlink {'Cholesky' if mode == CHOLESKY else 'Neumann'} "
          f"k={terms} N={antennas} M={layers} alpha={alpha / 256:.1f}, P = conj(H) A_dl^-1 and "
          f"beta, worst relative error {worst:.2e}")
    return ok


def signed16(value):
    return (value & 0xFFFF) - ((value & 0x8000) << 1)


def read_covariance(model, span, antennas):
    """The covariance of a span from its beats, in squared sample units"""
    r = np.zeros((antennas, antennas), dtype=complex)
    address = COVARIANCE_BASE + span * SPAN_STRIDE
    exponent = model.mtn_mem_read_word(address + 60) & 0xFF
    exponent -= (exponent & 0x80) << 1
    for n in range(antennas):
        for k in range(n + 1):
            word = model.mtn_mem_read_word(address + 4 * k)
            r[n, k] = complex(signed16(word), 0 if k == n else signed16(word >> 16))
            r[k, n] = np.conj(r[n, k])
        address += 64 * (n // 16 + 1)
    return r * 2.0**exponent, exponent


def check_irc_case(model, seed, antenna_code, layers, snr_centi_db, interferers, inr_centi_db,
                   cov_kind, span_length, mode=CHOLESKY, terms=2):
    antennas = 16 << antenna_code
    es = 32768
    noise = model.mtn_noise_field_for_snr(snr_centi_db)
    template, descriptor = make_words(antenna_code, layers, 48, es, noise, mode, terms,
                                      span_length=span_length)
    model.mtn_mem_reset()
    model.mtn_scenario_set_irc(interferers, inr_centi_db, cov_kind)
    handle = model.mtn_scenario_build(seed, template, descriptor, DESCRIPTOR_ADDR, 0, snr_centi_db)
    if handle < 0:
        print(f"FAIL: IRC scenario N={antennas} M={layers} refused")
        return False
    ok = True
    worst = 0.0
    spans = (12 + span_length - 1) // span_length
    for span in range(spans):
        r, exponent = read_covariance(model, span, antennas)
        read_back = (ctypes.c_double * (2 * antennas * antennas))()
        model.mtn_scenario_span_covariance(handle, span, read_back)
        if np.max(np.abs(as_matrix(read_back, antennas, antennas) - r)) != 0:
            print(f"FAIL: covariance of span {span} read back differently")
            ok = False
        first = span * span_length
        truth = np.zeros((antennas, antennas), dtype=complex)
        groups = range(first, min(first + span_length, 12))
        for group in groups:
            buffer = (ctypes.c_double * (2 * antennas * antennas))()
            model.mtn_scenario_true_covariance(handle, group, buffer)
            truth += as_matrix(buffer, antennas, antennas) / len(groups)
        quantum = 2.0**exponent
        if cov_kind == COV_TRUE:
            expected = truth
        elif cov_kind == COV_NOISE:
            expected = noise / 2**8 * np.eye(antennas)
        else:
            expected = None
        if expected is not None:
            error = np.abs(r - expected)
            error[np.eye(antennas, dtype=bool)] = np.abs(np.real(r - expected))[
                np.eye(antennas, dtype=bool)]
            if np.max(error) > 0.75 * quantum:
                print(f"FAIL: covariance of span {span} off by {np.max(error) / quantum:.2f} LSB")
                ok = False
        elif np.linalg.norm(r - truth) > 0.9 * np.linalg.norm(truth):
            print(f"FAIL: estimated covariance of span {span} far from the truth")
            ok = False
        for group in groups:
            h = channel(model, group, antennas, layers)
            factor = np.linalg.cholesky(r)
            white = np.linalg.solve(factor, h)
            g = white.conj().T @ white
            a = es / 2**15 * g + np.eye(layers)
            phi, used, used_terms, _ = expected_route(a, antennas, layers, mode, terms, 0, 0, 0)
            x = np.linalg.inv(a) if used == CHOLESKY else series_inverse(a, used_terms)
            w = es / 2**15 * x @ h.conj().T @ np.linalg.inv(r)
            k = es / 2**15 * x @ g
            signal = es / 2**15 * np.abs(np.diag(k)) ** 2
            interference = es / 2**15 * (np.sum(np.abs(k) ** 2, axis=1) - np.abs(np.diag(k)) ** 2)
            output_noise = np.real(np.einsum("in,nk,ik->i", w, r, w.conj()))
            sinr = signal / (interference + output_noise)
            size = 2 * layers * layers
            inverse = (ctypes.c_double * size)()
            gain = (ctypes.c_double * size)()
            filter_w = (ctypes.c_double * (2 * layers * antennas))()
            sinr_c = (ctypes.c_double * layers)()
            if model.mtn_scenario_double_filter(handle, group, inverse, gain, filter_w,
                                                sinr_c) != layers:
                print(f"FAIL: double IRC filter of group {group} not available")
                ok = False
                continue
            w_c = as_matrix(filter_w, layers, antennas)

            # SINR of the applied filter against the true covariance
            buffer = (ctypes.c_double * (2 * antennas * antennas))()
            model.mtn_scenario_true_covariance(handle, group, buffer)
            true_r = as_matrix(buffer, antennas, antennas)
            u = w_c @ h
            true_noise = np.real(np.einsum("in,nk,ik->i", w_c, true_r, w_c.conj()))
            true_sinr = np.abs(np.diag(u)) ** 2 / (
                np.sum(np.abs(u) ** 2, axis=1) - np.abs(np.diag(u)) ** 2 + true_noise)
            true_c = (ctypes.c_double * layers)()
            model.mtn_scenario_true_sinr(handle, group, 0, 0, true_c)
            errors = [
                relative(as_matrix(inverse, layers, layers), x),
                relative(as_matrix(gain, layers, layers), k),
                relative(w_c, w),
                relative(np.array(sinr_c[:]), sinr),
                relative(np.array(true_c[:]), true_sinr),
            ]
            worst = max(worst, max(errors))
            ok = ok and max(errors) < TOLERANCE
    model.mtn_scenario_release(handle)
    kinds = {COV_ESTIMATED: "estimated", COV_NOISE: "N0 I", COV_TRUE: "true"}
    names = {MATCHED: "MF", NEUMANN: "Neumann", CHOLESKY: "Cholesky"}
    print(f"{'PASS' if ok else 'FAIL'}: IRC {names[mode]} N={antennas} M={layers} "
          f"SNR={snr_centi_db / 100:.1f} dB, {interferers} interferers at "
          f"{inr_centi_db / 100:.1f} dB, {kinds[cov_kind]} covariance, spans of {span_length}, "
          f"worst relative error {worst:.2e}")
    return ok


def main():
    model = build_library()
    cases = [
        (1, 2, 1, 32768, 2000),
        (2, 2, 8, 32768, 2000),
        (3, 1, 16, 16384, 3500),
        (4, 2, 16, 32768, 0),
        (5, 0, 4, 24576, 1000),
    ]
    results = [check_case(model, *case) for case in cases]
    mode_cases = [
        (11, 2, 4, 2000, MATCHED, 2, 0, 0, 0),
        (12, 2, 8, 2000, NEUMANN, 2, 0, 0, 0),
        (13, 1, 4, 3500, NEUMANN, 3, 0, 0, 0),
        (14, 2, 8, 2000, NEUMANN, 3, 1, 0, 0),
        (15, 0, 4, 1000, MATCHED, 2, 1, 0, 0),
        (16, 2, 8, 2000, AUTO, 2, 0, 256, 0x8000),
        (17, 1, 4, 2000, AUTO, 3, 0, 360, 0xFFFF),
        (19, 2, 4, 2000, AUTO, 3, 0, 160, 0xFFFF, COLLINEAR),
        (18, 2, 16, 2000, AUTO, 2, 0, 0xFFFF, 0xFFFF),
    ]
    results += [check_mode_case(model, *case) for case in mode_cases]
    downlink_cases = [
        (21, 2, 8, 0, 64 * 4096**2, CHOLESKY, 2),
        (22, 1, 4, 40000, 32 * 2048**2, CHOLESKY, 2),
        (23, 2, 16, 250000, 1 << 31, CHOLESKY, 2),
        (24, 2, 4, 10000, 64 * 4096**2, NEUMANN, 3),
    ]
    results += [check_downlink_case(model, *case) for case in downlink_cases]
    irc_cases = [
        (31, 2, 4, 1000, 2, 2000, COV_ESTIMATED, 4),
        (32, 1, 8, 2000, 1, 1000, COV_TRUE, 3),
        (33, 0, 4, 3000, 4, 2000, COV_TRUE, 12, NEUMANN, 3),
        (34, 2, 16, 2000, 0, 0, COV_NOISE, 5),
        (35, 1, 2, 1500, 2, 1500, COV_ESTIMATED, 1, MATCHED, 1),
    ]
    results += [check_irc_case(model, *case) for case in irc_cases]
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
