#!/usr/bin/env python3
"""Find NTT-friendly primes and roots for each build and ring dimension."""

import argparse
import random

import galois

BUILDS = {
    "small": {"log_n": (8, 9), "modulus_bits": 24, "montgomery_bits": 24},
    "large": {"log_n": (8, 9, 10), "modulus_bits": 31, "montgomery_bits": 31},
}

PRIMES_PER_CASE = 3
PRIME_SEED = "ondangwa-primes"


def largest_prime(n, limit):
    """Largest prime p < limit with p = 1 mod 2n."""
    step = 2 * n
    p = ((limit - 2) // step) * step + 1
    while not galois.is_prime(p):
        p -= step
    return p


def random_prime(n, low, high, rng):
    """A random prime p in [low, high) with p = 1 mod 2n."""
    step = 2 * n
    while True:
        k = rng.randrange(low // step + 1, high // step)
        p = k * step + 1
        if low <= p < high and galois.is_prime(p):
            return p


def find_psi(p, n):
    """Primitive 2n-th root of unity from the smallest primitive root.

    galois.ntt takes omega from the same primitive root, so psi^2 is the
    omega that galois.ntt uses for size n.
    """
    g = galois.primitive_root(p)
    psi = pow(g, (p - 1) // (2 * n), p)
    if pow(psi, n, p) != p - 1:
        raise ValueError(f"psi^n is not -1 for p = {p}, n = {n}")
    return psi


def montgomery_constant(p, bits):
    """-p^-1 mod R with R = 2^bits."""
    radix = 1 << bits
    return (-pow(p, -1, radix)) % radix


def find_cases(build):
    """Cases of one build as dicts: n, p, psi, p_inv_neg."""
    spec = BUILDS[build]
    limit = 1 << spec["modulus_bits"]
    rng = random.Random(f"{PRIME_SEED}-{build}")
    cases = []
    for log_n in spec["log_n"]:
        n = 1 << log_n
        primes = [largest_prime(n, limit)]
        # Other primes well below the limit, one in the lower half of the range
        while len(primes) < PRIMES_PER_CASE:
            low = limit >> (2 + 3 * (len(primes) - 1))
            candidate = random_prime(n, low, limit >> 1, rng)
            if candidate not in primes:
                primes.append(candidate)
        for p in primes:
            cases.append(
                {
                    "build": build,
                    "n": n,
                    "log_n": log_n,
                    "p": p,
                    "psi": find_psi(p, n),
                    "p_inv_neg": montgomery_constant(p, spec["montgomery_bits"]),
                }
            )
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    args = parser.parse_args()
    for build in args.build or sorted(BUILDS):
        for case in find_cases(build):
            print(
                f"{build} n={case['n']:5d} p={case['p']:#010x} ({case['p'].bit_length()} bits)"
                f" psi={case['psi']:#010x} p_inv_neg={case['p_inv_neg']:#010x}"
            )


if __name__ == "__main__":
    main()
