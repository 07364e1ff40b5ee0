#!/usr/bin/env python3
"""Cross-check of the C component code against galois at m = 8 and m = 6."""

import argparse
import ctypes
import os
import pathlib
import subprocess
import sys

# One JIT thread: galois compiles its kernels on first use, and parallel
# compilation beside the other tests took twice as long
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

import galois  # noqa: E402
import numpy as np  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"

PRIMITIVE_POLY = {8: "x^8 + x^4 + x^3 + x^2 + 1", 6: "x^6 + x + 1"}
DECIDE_ZERO, DECIDE_FLIP, DECIDE_REJECT = 0, 1, 2


class Decision(ctypes.Structure):
    _fields_ = [
        ("outcome", ctypes.c_int),
        ("count", ctypes.c_int),
        ("position", ctypes.c_int * 2),
    ]


# C LIBRARY
def build_library(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libcfec_code.so"
    subprocess.run(
        [
            "cc",
            "-O2",
            "-shared",
            "-fPIC",
            "-I",
            str(MODEL),
            str(MODEL / "cfec_code.c"),
            "-o",
            str(library),
        ],
        check=True,
    )
    lib = ctypes.CDLL(str(library))
    lib.cfec_code_size.restype = ctypes.c_ulong
    lib.cfec_code_init.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.cfec_encode_row.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.c_char_p]
    lib.cfec_syndrome.argtypes = [ctypes.c_void_p, ctypes.c_char_p]
    lib.cfec_syndrome.restype = ctypes.c_uint32
    lib.cfec_decide.argtypes = [ctypes.c_void_p, ctypes.c_uint32]
    lib.cfec_decide.restype = Decision
    return lib


class CCode:
    def __init__(self, lib, n):
        self.lib = lib
        self.handle = ctypes.create_string_buffer(lib.cfec_code_size())
        if lib.cfec_code_init(self.handle, n) != 0:
            raise RuntimeError(f"cfec_code_init failed for N={n}")
        self.length = 2 * n

    def encode(self, info):
        codeword = ctypes.create_string_buffer(self.length)
        self.lib.cfec_encode_row(self.handle, bytes(info.astype(np.uint8)), codeword)
        return np.frombuffer(codeword.raw, dtype=np.uint8).copy()

    def decide(self, word):
        syndrome = self.lib.cfec_syndrome(self.handle, bytes(word.astype(np.uint8)))
        decision = self.lib.cfec_decide(self.handle, syndrome)
        if decision.outcome == DECIDE_FLIP:
            return DECIDE_FLIP, tuple(sorted(decision.position[: decision.count]))
        return decision.outcome, ()


# REFERENCE DECISION
def reference_decisions(bch, words):
    """Decision of each word from galois on the BCH part plus the overall parity."""
    received = galois.GF2(words[:, :-1])
    corrected, corrections = bch.decode(received, output="codeword", errors=True)
    corrected = np.asarray(corrected, dtype=np.uint8)
    result = []
    for word, fixed, count in zip(words, corrected, np.atleast_1d(corrections)):
        if count < 0:
            result.append((DECIDE_REJECT, ()))
            continue
        flips = list(np.nonzero(fixed != word[:-1])[0])
        if (int(fixed.sum()) + int(word[-1])) % 2:
            flips.append(len(word) - 1)
        if not flips:
            result.append((DECIDE_ZERO, ()))
        elif len(flips) <= 2:
            result.append((DECIDE_FLIP, tuple(sorted(int(p) for p in flips))))
        else:
            result.append((DECIDE_REJECT, ()))
    return result


def extended_encode(bch, messages):
    codewords = np.asarray(bch.encode(galois.GF2(messages)), dtype=np.uint8)
    parity = codewords.sum(axis=1, keepdims=True) % 2
    return np.concatenate([codewords, parity], axis=1).astype(np.uint8)


# CHECKS
def check_field(m, lib, rng, count):
    n = 1 << (m - 1)
    length = 2 * n
    field = galois.GF(2**m, irreducible_poly=PRIMITIVE_POLY[m])
    bch = galois.BCH(length - 1, length - 1 - 2 * m, extension_field=field)
    code = CCode(lib, n)
    failures = 0

    # Encoder
    messages = rng.integers(0, 2, size=(count, bch.k), dtype=np.uint8)
    expected = extended_encode(bch, messages)
    for message, reference in zip(messages, expected):
        if not np.array_equal(code.encode(message), reference):
            failures += 1
    print(f"m={m}: encoder {count} messages, {failures} mismatches")

    # Decision on error patterns of weight 0 to 4 and on random words
    codewords = expected
    for weight in (0, 1, 2, 3, 4, None):
        words = codewords.copy()
        for word in words:
            if weight is None:
                word[:] = rng.integers(0, 2, size=length)
            else:
                word[rng.choice(length, size=weight, replace=False)] ^= 1
        reference = reference_decisions(bch, words)
        mismatches = 0
        distance_faults = 0
        for word, original, wanted in zip(words, codewords, reference):
            seen = code.decide(word)
            if seen != wanted:
                mismatches += 1
            if weight is not None and weight <= 2 and seen[0] != DECIDE_REJECT:
                fixed = word.copy()
                fixed[list(seen[1])] ^= 1
                if not np.array_equal(fixed, original):
                    mismatches += 1
            if weight is not None and weight <= 2 and seen[0] == DECIDE_REJECT:
                mismatches += 1
            if weight == 3 and seen[0] != DECIDE_REJECT:
                distance_faults += 1
        label = "random words" if weight is None else f"weight {weight}"
        print(
            f"m={m}: {label}, {count} words, {mismatches} mismatches"
            + (f", {distance_faults} decoded beyond distance 2" if weight == 3 else "")
        )
        failures += mismatches + distance_faults
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "py"))
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()

    lib = build_library(pathlib.Path(args.build_dir))
    rng = np.random.default_rng(args.seed)
    failures = sum(check_field(m, lib, rng, args.count) for m in (8, 6))
    print("PASS" if failures == 0 else f"FAIL: {failures} mismatches")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
