#!/usr/bin/env python3
"""Build the compression corpus from installed files and synthetic data."""

import argparse
import os
import sys
import zlib

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.dont_write_bytecode = True

import synth_data  # noqa: E402

SOURCES = os.path.join(HERE, "corpus_files.txt")
PACKAGES = os.path.join(HERE, "packages.txt")
SMALL_PIECE = 4096
LARGE_PIECE = 65536


def read_sources():
    entries = []
    with open(SOURCES, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 3 or fields[1] not in ("text", "source", "binary"):
                sys.exit(f"{SOURCES}:{number}: cannot parse '{line}'")
            entries.append(tuple(fields))
    return entries


def read_packages():
    with open(PACKAGES, encoding="ascii") as handle:
        lines = (line.split("#")[0].strip() for line in handle)
        return {line for line in lines if line}


def raw_level1_size(data):
    packer = zlib.compressobj(1, zlib.DEFLATED, -15)
    return len(packer.compress(data) + packer.flush())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", nargs="?", help="folder that receives the corpus")
    parser.add_argument("--list-packages", action="store_true",
                        help="print the packages that carry the installed files and exit")
    args = parser.parse_args()

    sources = read_sources()

    # Every package that carries a corpus file must be in the install list
    missing_packages = sorted({package for package, _, _ in sources} - read_packages())
    if missing_packages:
        print(f"make_corpus: {PACKAGES} lacks {' '.join(missing_packages)}", file=sys.stderr)
        return 1
    if args.list_packages:
        print(" ".join(sorted({package for package, _, _ in sources})))
        return 0
    if not args.outdir:
        parser.error("an output folder is required")

    # Check every installed file before writing anything
    missing = [path for _, _, path in sources if not os.path.isfile(path)]
    if missing:
        for path in missing:
            print(f"make_corpus: missing {path}", file=sys.stderr)
        return 1

    # Collect whole files and pieces
    items = []
    for package, kind, path in sources:
        with open(path, "rb") as handle:
            data = handle.read()
        stem = f"{kind}_{package}_{os.path.basename(path)}".replace(".", "_")
        items.append((stem, "whole", kind, data))
        if len(data) >= SMALL_PIECE:
            items.append((stem + "_4k_a", "piece4k", kind, data[:SMALL_PIECE]))
        if len(data) >= 2 * SMALL_PIECE:
            middle = (len(data) // 2) & ~0xFFF
            items.append((stem + "_4k_b", "piece4k", kind, data[middle:middle + SMALL_PIECE]))
        if len(data) >= LARGE_PIECE:
            items.append((stem + "_64k", "piece64k", kind, data[:LARGE_PIECE]))
    print(f"make_corpus: {len(sources)} installed files read")

    for name, data in synth_data.all_items():
        items.append((name, "whole", "synthetic", data))
        print(f"make_corpus: generated {name} ({len(data)} bytes)")

    # Write the files and the manifest
    os.makedirs(args.outdir, exist_ok=True)
    total = 0
    manifest = os.path.join(args.outdir, "manifest.txt")
    with open(manifest, "w", encoding="ascii") as listing:
        listing.write("# name size cut class crc32 zlib_level1_raw_size\n")
        for name, cut, kind, data in items:
            with open(os.path.join(args.outdir, name + ".bin"), "wb") as handle:
                handle.write(data)
            crc = zlib.crc32(data) & 0xFFFFFFFF
            listing.write(f"{name}.bin {len(data)} {cut} {kind} {crc:08x} "
                          f"{raw_level1_size(data)}\n")
            total += len(data)
    print(f"make_corpus: wrote {len(items)} files, {total} bytes, manifest {manifest}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
