#!/usr/bin/env python3
"""Bit-serial Trivium model of the sampler's mask generator.

Checks itself against published eSTREAM vectors, then writes the seed and
keystream files that the mask generator's unit test compares the RTL with.
"""

import argparse
import random
import sys
from pathlib import Path

WARMUP_STEPS = 1152
INSTANCES = 4
BITS_PER_CYCLE = 64
SEED_WORDS = 5
KEY_BITS = 80

# eSTREAM Trivium 80-bit vectors (key, IV, first 16 bytes of the keystream)
ESTREAM_VECTORS = {
    "estream_set1_vector0": ("80000000000000000000", "00000000000000000000",
                             "38EB86FF730D7A9CAF8DF13A4420540D"),
    "estream_set2_vector0": ("00000000000000000000", "00000000000000000000",
                             "FBE0BF265859051B517A2E4E239FC97F"),
    "estream_set6_vector0": ("0053A6F94C9FF24598EB", "0D74DB42A91077DE45AC",
                             "F4CD954A717F26A7D6930830C4E7CF08"),
    "estream_set6_vector3": ("0F62B5085BAE0154A7FA", "288FF65DC42B92F960C7",
                             "A4386C6D7624983FEA8DBE7314E5FE1F"),
}

# Random seeds of the unit test, by name
RANDOM_SEEDS = {"amber": 11, "basalt": 23, "cobalt": 37, "dune": 41}


class Trivium:
    """State list index i holds s(i+1) of the specification."""

    def __init__(self, key_bits, iv_bits):
        self.s = [0] * 288
        self.s[0:80] = key_bits
        self.s[93:173] = iv_bits
        self.s[285] = self.s[286] = self.s[287] = 1
        for _ in range(WARMUP_STEPS):
            self.step()

    def step(self):
        s = self.s
        t1 = s[65] ^ s[92]
        t2 = s[161] ^ s[176]
        t3 = s[242] ^ s[287]
        z = t1 ^ t2 ^ t3
        t1 ^= (s[90] & s[91]) ^ s[170]
        t2 ^= (s[174] & s[175]) ^ s[263]
        t3 ^= (s[285] & s[286]) ^ s[68]
        self.s = [t3] + s[0:92] + [t1] + s[93:176] + [t2] + s[177:287]
        return z


def published_bits(text):
    """Bits s1, s2, ... of a key or IV as printed in the eSTREAM vector files.

    The files print the last byte first and each byte from its top bit, so s1
    is bit 7 of the last byte.
    """
    data = bytes.fromhex(text)[::-1]
    return [(byte >> (7 - j)) & 1 for byte in data for j in range(8)]


def bits_to_bytes(bits):
    """Keystream bit 8i+j is bit j of output byte i."""
    return bytes(sum(bits[8 * i + j] << j for j in range(8)) for i in range(len(bits) // 8))


def bits_to_int(bits):
    return sum(bit << j for j, bit in enumerate(bits))


def int_to_bits(value, width):
    return [(value >> j) & 1 for j in range(width)]


def self_check():
    failures = 0
    for name, (key, iv, expected) in ESTREAM_VECTORS.items():
        cipher = Trivium(published_bits(key), published_bits(iv))
        stream = bits_to_bytes([cipher.step() for _ in range(8 * 16)]).hex().upper()
        if stream != expected:
            print(f"FAIL {name}: {stream} expected {expected}")
            failures += 1
    return failures


def seed_from_key_iv(key_bits, iv_bits):
    """Entropy words whose key field holds s1..s80 and IV field s94..s173."""
    value = bits_to_int(key_bits) | (bits_to_int(iv_bits) << KEY_BITS)
    return [(value >> (32 * w)) & 0xFFFFFFFF for w in range(SEED_WORDS)]


def generator_stream(words, cycles):
    """256-bit words of the mask generator, instance i in bits 64i+63..64i.

    Entropy word w fills bits 32w+31..32w of a 160-bit seed. Its low 80 bits
    are the key (bit j loads s(j+1)) and its high 80 bits the IV (bit j loads
    s(j+94)). Instance i takes the IV XOR i.
    """
    value = sum(word << (32 * w) for w, word in enumerate(words))
    key = value & ((1 << KEY_BITS) - 1)
    iv = value >> KEY_BITS
    ciphers = [Trivium(int_to_bits(key, KEY_BITS), int_to_bits(iv ^ index, KEY_BITS))
               for index in range(INSTANCES)]
    lines = []
    for _ in range(cycles):
        word = 0
        for index, cipher in enumerate(ciphers):
            bits = [cipher.step() for _ in range(BITS_PER_CYCLE)]
            word |= bits_to_int(bits) << (BITS_PER_CYCLE * index)
        lines.append(word)
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, help="folder for the seed and stream files")
    parser.add_argument("--cycles", type=int, default=8, help="keystream cycles a seed")
    args = parser.parse_args()

    failures = self_check()
    if failures:
        print(f"0 passed, {failures} failed")
        return 1
    print(f"{len(ESTREAM_VECTORS)} passed, 0 failed")
    if args.out is None:
        return 0

    seeds = []
    for name, (key, iv, _) in ESTREAM_VECTORS.items():
        seeds.append((name, seed_from_key_iv(published_bits(key), published_bits(iv))))
    for name, value in RANDOM_SEEDS.items():
        generator = random.Random(value)
        seeds.append((name, [generator.getrandbits(32) for _ in range(SEED_WORDS)]))

    header = "// Written by dv/scripts/smp_trivium.py, do not edit\n"
    with open(args.out / "smp_prng_seeds.hex", "w") as seed_file, \
            open(args.out / "smp_prng_stream.hex", "w") as stream_file:
        seed_file.write(header)
        stream_file.write(header)
        for name, words in seeds:
            seed_file.write(f"// {name}\n")
            seed_file.writelines(f"{word:08x}\n" for word in words)
            stream_file.write(f"// {name}\n")
            stream_file.writelines(f"{word:064x}\n"
                                   for word in generator_stream(words, args.cycles))
    return 0


if __name__ == "__main__":
    sys.exit(main())
