#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from the RTL files of the named units, half of
them from control logic, and each line's fault is the first operator of the
fixed list below that applies to it. A later draw can be limited to some
files of the units and to the lines changed since the commit of the previous
draw. New draws only append rows; a row is removed by hand when its line is
gone from the RTL or it does not build.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import simlib  # noqa: E402
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<![<])<=(?!=)", "<"),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("invert-drop", r"~(?=[\w(])", ""),
    ("not-drop", r"!(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("shl-to-shr", r"<<(?!<)", ">>"),
    ("shr-to-shl", r"(?<!>)>>(?!>)", "<<"),
]

CONTROL = re.compile(r"valid|ready|state|count|credit|last|done|busy|full|empty|flush|abort|"
                     r"start|enable|_en\b|ptr|pending|grant|slot|release|issue")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|endmodule|"
                  r"assign\s+\w+\s*=\s*[\w']+\s*;|end\b|begin\b|else\s*$|case|default|endcase|"
                  r"always|initial|genvar|integer|function|endfunction|for\b|\))")


def unit_files(unit, patterns):
    files = [os.path.relpath(path, ROOT)
             for path in simlib.read_filelist(os.path.join("rtl", unit + ".f"))
             if path.endswith(".v") and "fakeram" not in path]
    if patterns:
        files = [f for f in files if any(fnmatch.fnmatch(os.path.basename(f), p) for p in patterns)]
    return files


def changed_lines(path, since):
    """Line numbers of the file that differ from the given commit, or None for every line."""
    if not since:
        return None
    result = subprocess.run(["git", "diff", "-U0", "--no-color", since, "--", path], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


# A nonblocking assignment's "<=" is not a comparison; it is masked before the
# operators are matched and restored afterwards, also behind an "if (...)" on
# the same line.
ASSIGN = re.compile(r"^(\s*(?:(?:else\s+)?if\s*\(.*\)\s*)?[A-Za-z_][\w.\[\]:+\-*`' ]*?)\s<=\s")
MASK = "\x00"


def mask_assignment(text):
    return ASSIGN.sub(lambda m: m.group(1) + " " + MASK + " ", text, count=1)


def candidates(units, patterns, since):
    rows = []
    for unit in units:
        for path in unit_files(unit, patterns):
            fresh = changed_lines(path, since)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    if fresh is not None and number not in fresh:
                        continue
                    body = text.split("//")[0]
                    if not body.strip() or SKIP.match(body):
                        continue
                    body = mask_assignment(body)
                    for name, pattern, replacement in OPERATORS:
                        if re.search(pattern, body):
                            kind = "control" if CONTROL.search(body) else "data"
                            rows.append((unit, path, number, kind, name, pattern, replacement, text.rstrip("\n")))
                            break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True).stdout
    seedfile = os.path.join(ROOT, "build", "mutant-seed.bin")
    os.makedirs(os.path.dirname(seedfile), exist_ok=True)
    with open(seedfile, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + seedfile],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="comma-separated unit names, e.g. vmd_regs")
    parser.add_argument("--tests", required=True,
                        help="comma-separated unit=test or file.v=test pairs; a file entry wins")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="velletri")
    parser.add_argument("--files", default="",
                        help="comma-separated file name patterns that limit the units' files")
    parser.add_argument("--since", default="",
                        help="draw only lines changed since this commit, the previous draw's")
    args = parser.parse_args()
    tests = dict(pair.split("=", 1) for pair in args.tests.split(","))

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [l for l in handle.read().splitlines() if l and not l.startswith("#")]
    # Skip lines already in the table, by place or by text, since lines move
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing[1:]}
    taken |= {(r.split("\t")[2], r.split("\t")[6]) for r in existing[1:]}

    patterns = [p for p in args.files.split(",") if p]
    pool = [r for r in candidates(args.units.split(","), patterns, args.since)
            if (r[1], str(r[2])) not in taken and (r[1], r[7].strip()) not in taken]
    keys = [f"{i}" for i in range(len(pool))]
    control = [k for k in keys if pool[int(k)][3] == "control"]
    data = [k for k in keys if pool[int(k)][3] == "data"]
    half = args.count // 2
    picked = shuf(control, half, args.seed + "-control") + shuf(data, args.count - half, args.seed + "-data")

    header = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest"
    # Number after the highest id, since rows whose line is gone leave the table
    next_id = max([int(r.split("\t")[0][1:]) + 1 for r in existing[1:]], default=0)
    new_rows = []
    for key in picked:
        unit, path, number, kind, name, pattern, replacement, text = pool[int(key)]
        mutated = re.sub(pattern, replacement, mask_assignment(text), count=1).replace(MASK, "<=")
        new_rows.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind, name,
                                   text.strip(), mutated.strip(),
                                   tests.get(os.path.basename(path), tests[unit])]))
        next_id += 1
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n"
                     "# repository and run against the named test, which must fail. Drawn by\n"
                     "# dv/mutants/draw.py. New draws append rows, and a row leaves only when its\n"
                     "# line is gone from the RTL or it does not build.\n")
        handle.write("\n".join(([header] if not existing else existing) + new_rows) + "\n")
    print(f"added {len(new_rows)} rows")


if __name__ == "__main__":
    main()
