#!/usr/bin/env python3
"""Write case folders from case definitions or seeds."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vmd_model import casegen  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")


def load(name, unsupported=()):
    if name.startswith("ctx_sweep:"):
        fields = name.split(":")
        return casegen.ctx_sweep_case(int(fields[1]), int(fields[2]) if len(fields) > 2 else None)
    if name.startswith("sweep:"):
        fields = name.split(":")
        return casegen.sweep_case(int(fields[1]), int(fields[2]) if len(fields) > 2 else None)
    if name.startswith(("random:", "built:")):
        fields = name.split(":")
        jobs = int(fields[2]) if len(fields) > 2 else None
        avoid = unsupported if name.startswith("built:") else ()
        return casegen.random_case(int(fields[1]), jobs, avoid)
    path = name if os.path.exists(name) else os.path.join(CASES, name + ".txt")
    return casegen.parse_case(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="+", help="case file name in dv/tests/cases, random:<seed>[:<jobs>], built:<seed>[:<jobs>] "
                        "for a random slot that draws only features the build supports, or "
                        "sweep:<seed>[:<jobs>] for jobs drawn across the whole parameter range, or "
                        "ctx_sweep:<seed>[:<jobs>] for such jobs over several contexts")
    parser.add_argument("--unsupported", default=None,
                        help="comma-separated features the build rejects, replacing each case's list")
    parser.add_argument("--out", default=os.path.join(os.environ.get("VMD_BUILD", os.path.join(ROOT, "build")), "cases"))
    args = parser.parse_args()
    unsupported = None if args.unsupported is None else [f for f in args.unsupported.split(",") if f]
    for name in args.names:
        folder = os.path.join(args.out, name.replace(":", "_"))
        print(f"case {name} -> {os.path.relpath(folder, ROOT) if folder.startswith(ROOT) else folder}", flush=True)
        case = load(name, unsupported or ())
        if unsupported is not None:
            case["unsupported"] = unsupported
        casegen.generate(case, folder)
    print(f"PASS: {len(args.names)} case folders written")


if __name__ == "__main__":
    main()
