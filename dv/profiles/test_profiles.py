#!/usr/bin/env python3
"""Checks of the committed profile tables."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
from pathlib import Path

import galois
import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import hv_profiles as hp  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
REGEN_DIR = ROOT / "build" / "profiles" / "regen"
GF2 = galois.GF2
outcomes = []


def check(name, passed, detail=""):
    outcomes.append(passed)
    print(f"{'PASS' if passed else 'FAIL'}  {name}{'  ' + detail if detail else ''}", flush=True)


def load_tables():
    rows = hp.read_manifest()
    tables = []
    for row in rows:
        table = hp.Table.from_hex(hp.OUT_DIR / f"{row['name']}.hex", row["build"])
        tables.append((row, table))
    return tables


def check_table(row, table):
    name = row["name"]
    fields = (table.enable, table.K, table.M, table.offset)
    expected = (1, int(row["K"]), int(row["M"]), int(row["offset"]))
    check(f"{name} fields", fields == expected, f"enable, K, M, offset = {fields}")
    failures = hp.rule_failures(table)
    check(f"{name} rules", not failures, f"failing rules {failures}" if failures else "")
    check(f"{name} image", table.hex_text() == (hp.OUT_DIR / f"{name}.hex").read_text(), "words are canonical")


def external_encode(command, path, table, N, S, B):
    """Run an encoder command on the B unit vectors and pack its slots like hp.encode."""
    lines = "".join(hp.bits_hex(np.eye(1, B, b, dtype=np.uint8)[0]) + "\n" for b in range(B))
    result = subprocess.run(shlex.split(command) + [str(path), str(N), str(S), str(table.Z)],
                            input=lines, capture_output=True, text=True, check=True)
    slots = result.stdout.split()
    if len(slots) != B * N:
        raise ValueError(f"encoder printed {len(slots)} slots, expected {B * N}")
    bits = np.array([hp.hex_bits(text, table.Z) for text in slots], dtype=np.uint8).reshape(B, N, table.Z)
    code = np.zeros((N * table.Z, (B + 63) // 64), dtype=np.uint64)
    for b in range(B):
        code[:, b // 64] |= bits[b].reshape(-1).astype(np.uint64) << np.uint64(b % 64)
    return code


def info_positions(table, D):
    """Symbol index (slot * Z + symbol) of every information bit of the D data slots."""
    symbols = [k * table.delta + lane for k in table.info_columns for lane in range(table.delta)]
    return np.array([t * table.Z + s for t in range(D) for s in symbols])


def unpack(code, rows):
    """Generator rows as a dense bit matrix from packed columns."""
    words = np.arange(rows[0] // 64, rows[-1] // 64 + 1)
    bits = np.unpackbits(np.ascontiguousarray(code[:, words]).view(np.uint8), axis=-1, bitorder="little")
    return bits[:, rows - 64 * words[0]].T


def check_generator(row, table, N, S, encoder):
    name = f"{row['name']} N={N} S={S}"
    D = max(N - (table.M - 1), 0)
    B = D * table.k_slot - S
    if encoder:
        try:
            code = external_encode(encoder, hp.OUT_DIR / f"{row['name']}.hex", table, N, S, B)
        except (OSError, ValueError, subprocess.CalledProcessError) as error:
            check(f"{name} encoder", False, str(error))
            return
    else:
        code = hp.encode(table, N, S, hp.unit_info(range(B), B)).reshape(N * table.Z, -1)

    # Every check at slots 0..N-1 on every generator row, packed 64 rows to a word
    positions = hp.check_positions(table, N)
    padded = np.vstack([code, np.zeros((1, code.shape[1]), dtype=np.uint64)])
    syndrome = np.bitwise_xor.reduce(padded[positions], axis=1)
    check(f"{name} orthogonal", not syndrome.any(), f"{len(positions)} checks x {B} rows")

    # Information positions carry the identity, forced positions zero
    expected = hp.unit_info(range(B), D * table.k_slot)
    carried = code[info_positions(table, D)]
    check(f"{name} systematic", np.array_equal(carried, expected), f"rank {B} = B")

    # The same product and the rank in galois for the last k_slot information bits
    rows = np.arange(max(B - table.k_slot, 0), B)
    generator = GF2(unpack(code, rows))
    padded = np.hstack([generator, GF2.Zeros((len(rows), 1))])
    product = padded[:, positions].sum(axis=-1)
    rank = np.linalg.matrix_rank(generator[:, info_positions(table, D)[rows[0]:]])
    check(f"{name} galois", not product.any() and rank == len(rows), f"H G^T over {len(rows)} rows, rank {rank}")


def check_frame_end(row, table):
    end = hp.frame_end_figures(table)
    four, six = hp.cycle_counts(table)
    name = row["name"]
    check(f"{name} frame end", min(end["single"], end["pair"]) >= hp.FRAME_END_MINIMUM,
          f"single {end['single']}, pair {end['pair']}, minimum {hp.FRAME_END_MINIMUM}")
    check(f"{name} mid-frame", end["mid_equal"], "frame-end weights equal the mid-frame codeword cut at the same distance")
    print(f"      {name}: 4-cycles {four}, 6-cycles {six} per slot")


def regenerate():
    names = [spec.name for spec in hp.SPECS]
    with concurrent.futures.ProcessPoolExecutor(max_workers=min(len(names), os.cpu_count() or 1)) as pool:
        results = list(pool.map(hp.build, hp.SPECS))
    REGEN_DIR.mkdir(parents=True, exist_ok=True)
    for spec, (table, _, _, _) in zip(hp.SPECS, results):
        fresh = table.hex_text()
        (REGEN_DIR / f"{spec.name}.hex").write_text(fresh)
        check(f"{spec.name} regenerated", fresh == (hp.OUT_DIR / f"{spec.name}.hex").read_text())
    manifest = hp.manifest_text(list(zip(hp.SPECS, results)))
    check("manifest regenerated", manifest == (hp.OUT_DIR / "manifest.tsv").read_text())
    committed = sorted(path.stem for path in hp.OUT_DIR.glob("*.hex"))
    check("no stray tables", committed == sorted(names), " ".join(sorted(set(committed) ^ set(names))))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--encoder", help="external encoder command (see README)")
    parser.add_argument("--profiles", nargs="+", help="check only these profiles, without regenerating")
    parser.add_argument("--no-regenerate", action="store_true", help="leave out the regeneration check")
    args = parser.parse_args()

    try:
        tables = load_tables()
    except (OSError, ValueError, KeyError, IndexError) as error:
        check("load tables", False, str(error))
        tables = []
    if args.profiles:
        missing = set(args.profiles) - {row["name"] for row, _ in tables}
        check("selected profiles exist", not missing, " ".join(sorted(missing)))
        tables = [(row, table) for row, table in tables if row["name"] in args.profiles]
    for row, table in tables:
        check_table(row, table)
        check_frame_end(row, table)
        for S in (0, table.k_slot + 5):
            check_generator(row, table, 2 * table.M + 8, S, args.encoder)
    if not args.no_regenerate and not args.profiles:
        regenerate()

    failed = outcomes.count(False)
    print(f"{len(outcomes) - failed} passed, {failed} failed")
    return 1 if failed or not outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
