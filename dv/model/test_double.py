#!/usr/bin/env python3
# =============================================================================
# test_double.py
# Double path against NumPy's Cholesky and inverse
# =============================================================================

import ctypes
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
BUILD = ROOT / "build" / "model"

DESCRIPTOR_ADDR = 0x1000
ESTIMATE_BASE = 0x800000
TOLERANCE = 1e-9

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
    model.mtn_mem_read_word.argtypes = [ctypes.c_uint32]
    model.mtn_mem_read_word.restype = ctypes.c_uint32
    model.mtn_noise_field_for_snr.restype = ctypes.c_uint32
    return model


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------


def make_words(antenna_code, layers, subcarriers, es, noise):
    antennas = 16 << antenna_code
    template = (ctypes.c_uint32 * 8)()
    template[0] = antenna_code << 1 | layers << 3 | 4 << 8 | 2 << 12
    template[1] = 0xFFFFFFFF
    template[2] = es
    template[3] = noise
    template[6] = 256
    descriptor = (ctypes.c_uint32 * 16)()
    descriptor[0] = subcarriers << 16
    descriptor[1] = 1
    descriptor[2] = 0x100000
    descriptor[3] = subcarriers * 4 * antennas
    descriptor[4] = ESTIMATE_BASE
    descriptor[5] = 64 * antennas
    descriptor[6] = 0x1000000
    descriptor[7] = (subcarriers * 8 * layers + 63) // 64 * 64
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
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
