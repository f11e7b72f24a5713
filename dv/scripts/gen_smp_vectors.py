#!/usr/bin/env python3
"""Write the masked sampler's vector files under dv/tests/cases/sampler."""

import argparse
import hashlib
import pathlib

CASES_DIR = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases" / "sampler"
BANNER = "// Written by dv/scripts/gen_smp_vectors.py, regenerate rather than edit\n"

# PRF seeds, 32 bytes each
SEEDS = {
    "basalt": "3f6a1c0e9b2d48f7a5c3e1d09f8b7a6c5d4e3f2a1b0c9d8e7f6a5b4c3d2e1f00",
    "cedar": "a1b2c3d4e5f60718293a4b5c6d7e8f90123456789abcdef0fedcba9876543210",
    "delta": "00112233445566778899aabbccddeeff0123456789abcdeffedcba9876543210",
}

MODULI = {
    "q17": 17,
    "q3329": 3329,
    "q2147483647": 2**31 - 1,
}

# (seed name, nonce) of each random stream, per n and eta
STREAMS = {
    (256, 2): ("basalt", 0),
    (256, 3): ("basalt", 1),
    (512, 2): ("cedar", 0),
    (512, 3): ("cedar", 1),
    (1024, 2): ("delta", 0),
    (1024, 3): ("delta", 1),
}

BEAT_BYTES = 8


def prf(seed_name, nonce, length):
    """SHAKE256(seed || nonce), the PRF of FIPS 203."""
    shake = hashlib.shake_256()
    shake.update(bytes.fromhex(SEEDS[seed_name]) + bytes([nonce]))
    return shake.digest(length)


def stream_bytes(n, eta):
    return 2 * eta * n // 8


def cbd(stream, n, eta, q):
    """SamplePolyCBD of FIPS 203: bit 8k+m of the stream is bit m of byte k."""
    bits = [(stream[k] >> m) & 1 for k in range(len(stream)) for m in range(8)]
    coefficients = []
    for i in range(n):
        x = sum(bits[2 * i * eta + j] for j in range(eta))
        y = sum(bits[2 * i * eta + eta + j] for j in range(eta))
        coefficients.append((x - y) % q)
    return coefficients


def cbd_from_integer(stream, n, eta, q):
    """The same distribution read from the stream as one little-endian integer."""
    value = int.from_bytes(stream, "little")
    mask = (1 << eta) - 1
    coefficients = []
    for i in range(n):
        group = value >> (2 * eta * i)
        a = bin(group & mask).count("1")
        b = bin((group >> eta) & mask).count("1")
        coefficients.append((a - b) % q)
    return coefficients


def write_case(path, n, eta, q, stream, coefficients):
    beats = [
        int.from_bytes(stream[offset : offset + BEAT_BYTES], "little")
        for offset in range(0, len(stream), BEAT_BYTES)
    ]
    text = BANNER
    text += f"{n:08x}\n{eta:08x}\n{q:08x}\n"
    text += "".join(f"{beat:016x}\n" for beat in beats)
    text += "".join(f"{value:08x}\n" for value in coefficients)
    path.write_text(text)


def cases():
    """Every case as (file name, n, eta, q, stream)."""
    for (n, eta), (seed_name, nonce) in STREAMS.items():
        stream = prf(seed_name, nonce, stream_bytes(n, eta))
        for q_name, q in MODULI.items():
            yield f"smp_n{n}_eta{eta}_{q_name}_{seed_name}{nonce}.hex", n, eta, q, stream
    for eta in (2, 3):
        for q_name in ("q17", "q3329"):
            length = stream_bytes(256, eta)
            yield f"smp_n256_eta{eta}_{q_name}_zeros.hex", 256, eta, MODULI[q_name], bytes(length)
            yield f"smp_n256_eta{eta}_{q_name}_ones.hex", 256, eta, MODULI[q_name], b"\xff" * length


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=CASES_DIR)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    names = []
    for name, n, eta, q, stream in cases():
        coefficients = cbd(stream, n, eta, q)
        if coefficients != cbd_from_integer(stream, n, eta, q):
            raise AssertionError(f"the two CBD readings disagree on {name}")
        if any(not 0 <= value < q for value in coefficients):
            raise AssertionError(f"coefficient out of range in {name}")
        write_case(args.out / name, n, eta, q, stream, coefficients)
        names.append(name)
        print(f"{name}: n = {n}, eta = {eta}, q = {q}")
    (args.out / "cases_sampler.txt").write_text(BANNER + "".join(f"{x}\n" for x in names))


if __name__ == "__main__":
    main()
