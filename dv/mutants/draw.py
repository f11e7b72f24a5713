#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table.

These are deliberate test bugs: each row is applied to a copy of the RTL and
run against the test named in the row. Rows are only ever added.
"""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# unit: (source globs, test that should catch a fault there)
UNITS = {
    "scratchpad": (["rtl/scratchpad/*.sv", "rtl/common/ond_secded_*.sv", "rtl/common/ond_residue.sv"],
                   "unit_tb_scratchpad"),
    "twiddle": (["rtl/twiddle/*.sv"], "unit_tb_twiddle"),
    "butterfly": (["rtl/butterfly/*.sv", "rtl/common/ond_mont_mul.sv"], "unit_tb_ond_bfly_array"),
    "param_gen": (["rtl/sequencer/ond_param_gen.sv", "rtl/common/ond_fifo.sv"], "unit_tb_param_gen"),
    "agen": (["rtl/sequencer/ond_seq_agen*.sv"], "unit_tb_agen"),
    "sequencer": (["rtl/sequencer/ond_seq.sv", "rtl/sequencer/ond_seq_ctrl*.sv",
                   "rtl/sequencer/ond_seq_flow.sv", "rtl/sequencer/ond_seq_checker.sv",
                   "rtl/sequencer/ond_seq_account.sv", "rtl/sequencer/ond_seq_pipe.sv"],
                  "top_param_and_multiply"),
    "dma": (["rtl/dma/*.sv"], "unit_tb_dma"),
    "host": (["rtl/regs/*.sv"], "unit_tb_host"),
    "checker": (["rtl/checker/*.sv"], "unit_tb_checker"),
}

# The sampler's units, drawn apart from the engine's (--block sampler)
SAMPLER_UNITS = {
    "smp_regs": (["rtl/sampler/ond_smp_regs.sv"], "sampler_top_registers"),
    "smp_prng": (["rtl/sampler/ond_smp_prng.sv", "rtl/sampler/ond_smp_trivium.sv"], "sampler_unit_prng"),
    "smp_uniform": (["rtl/sampler/ond_smp_uniform.sv"], "sampler_unit_uniform"),
    "smp_unpack": (["rtl/sampler/ond_smp_unpack.sv"], "sampler_top_vectors"),
    "smp_popcount": (["rtl/sampler/ond_smp_popcount.sv", "rtl/sampler/ond_smp_and.sv"], "sampler_top_vectors"),
    "smp_b2a": (["rtl/sampler/ond_smp_b2a.sv"], "sampler_top_vectors"),
    "smp_top": (["rtl/sampler/ond_smp_top.sv"], "sampler_top_vectors"),
}
# The elliptic-curve engine's units (--block ec); the multiplier has a bench
# of its own, the others are caught at the block's top level
EC_UNITS = {
    "ec_regs": (["rtl/ec/ond_ec_regs.sv"], "ec_top_registers"),
    "ec_rf": (["rtl/ec/ond_ec_rf*.sv"], "ec_top_ops_x25519_ecdh"),
    "ec_seq": (["rtl/ec/ond_ec_seq*.sv"], "ec_top_ops_x25519_ecdh"),
    "ec_mul": (["rtl/ec/ond_ec_mul*.sv"], "ec_unit_mul"),
    "ec_add": (["rtl/ec/ond_ec_add*.sv"], "ec_top_ops_x25519_ecdh"),
    "ec_rng": (["rtl/ec/ond_ec_rng.sv"], "ec_top_ops_x25519_keygen"),
    "ec_check": (["rtl/ec/ond_ec_check*.sv"], "ec_top_fault_retry"),
}
BLOCKS = {"engine": UNITS, "sampler": SAMPLER_UNITS, "ec": EC_UNITS}

# Fixed operator list, tried in an order shuffled for each line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-:])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("xor_to_or", r"(?<![\^~])\^(?![\^~])", "|"),
    ("less_to_greater", r"(?<![<])<(?![<=])", ">"),
]

CONTROL = re.compile(r"\bif\s*\(|state|valid|ready|_en\b|last|done|busy|abort|count|ptr|credit")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|logic\b"
                  r"|function|endfunction|assert|cover|\$)")


def candidates(units):
    rows = []
    for unit, (globs, test) in units.items():
        for pattern in globs:
            for path in sorted(ROOT.glob(pattern)):
                text = path.read_text().splitlines()
                depth = 0  # open parentheses of an assertion or cover macro
                for number, line in enumerate(text, start=1):
                    code = line.split("//", 1)[0]
                    if depth > 0 or "OND_ASSERT" in code or "OND_COVER" in code:
                        depth = max(0, depth + code.count("(") - code.count(")"))
                        continue
                    if not code.strip() or SKIP.match(code):
                        continue
                    if not any(re.search(op, code) for _, op, _ in OPERATORS):
                        continue
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((unit, str(path.relative_to(ROOT)), number, kind, line, test))
    return rows


def shuf(items, count, seed_name):
    source = ROOT / "build" / "mutants" / f"{seed_name}.seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(hashlib.sha256(seed_name.encode()).digest() * 4096)
    listing = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def mutate(line, key):
    order = shuf([name for name, _, _ in OPERATORS], len(OPERATORS), key)
    code = line.split("//", 1)[0]
    for name in order:
        _, pattern, replacement = next(op for op in OPERATORS if op[0] == name)
        match = re.search(pattern, code)
        if match:
            return line[:match.start()] + replacement + line[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-name", default="first-draw")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--spread", action="store_true", help="at least one line from each unit")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            lines = [line for line in handle if not line.startswith("#")]
            existing = list(csv.DictReader(lines, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    pool = [row for row in candidates(BLOCKS[args.block]) if (row[1], str(row[2])) not in taken]
    keyed = {f"{row[1]}:{row[2]}": row for row in pool}
    drawn = []
    if args.spread:
        # One line from each unit first, kinds taken in turn, then the rest
        for index, unit in enumerate(sorted(BLOCKS[args.block])):
            kind = ("control", "data")[index % 2]
            keys = [key for key, row in keyed.items() if row[0] == unit and row[3] == kind]
            keys = keys or [key for key, row in keyed.items() if row[0] == unit]
            drawn += shuf(keys, 1, f"{args.seed_name}-{unit}")
    remaining = args.count - len(drawn)
    for kind in ("control", "data"):
        keys = [key for key, row in keyed.items() if row[3] == kind and key not in drawn]
        share = (remaining + (kind == "control")) // 2
        drawn += shuf(keys, share, f"{args.seed_name}-{kind}")

    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the\n"
                         "# product, and run against its test, which must fail.\n")
            writer.writeheader()
        for key in drawn:
            unit, path, number, kind, line, test = keyed[key]
            new = mutate(line, f"{args.seed_name}-{key}")
            if new is None:
                continue
            writer.writerow({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                             "kind": kind, "old": line.strip(), "new": new.strip(), "test": test})
            next_id += 1


if __name__ == "__main__":
    main()
