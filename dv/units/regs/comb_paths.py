#!/usr/bin/env python3
"""Fail when a combinational path runs from an input port to an output port of a module."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))

# Cut every state element and every clocked memory read, so only combinational cones remain
CUT = ("delete t:$*dff* t:$*dlatch* t:$sr t:$memwr* t:$meminit* t:$mem t:$mem_v2 "
       "t:$memrd* r:CLK_ENABLE=1 %i\n")


def yosys(script_path, log_path):
    result = subprocess.run(["yosys", "-q", "-l", log_path, "-s", script_path], cwd=ROOT,
                            env=dict(os.environ, TMPDIR="/tmp"), stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


def sections(text, module):
    """Split the listing into named sections of port names."""
    found, name = {}, None
    for line in text.splitlines():
        line = line.strip()
        heading = re.fullmatch(r"=== (\S+) ===", line)
        if heading:
            name = heading.group(1)
            found[name] = []
        elif line.startswith(f"{module}/") and name is not None:
            found[name].append(line[len(module) + 1:])
        elif line:
            raise ValueError(f"unparsed yosys line: {line}")
    return found


def listing(handle, title, selection):
    handle.write(f"tee -q -o /dev/stdout log === {title} ===\n")
    handle.write(f"tee -o /dev/stdout select -list {selection}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE override of a top-level parameter")
    parser.add_argument("--allow", action="append", default=[],
                        help="input:output pair that may stay combinational, * allowed")
    args = parser.parse_args()

    folder = os.path.join(BUILD, "comb_paths", args.top)
    os.makedirs(folder, exist_ok=True)
    files = " ".join(f"-f {name}" for name in args.filelist)
    files += "".join(f" -G {item}" for item in args.param)
    sources = f"i:* w:{args.clock} %d"

    # Elaborate, cut the state and find the outputs reached from an input
    print(f"comb_paths: elaborating {args.top} from {' '.join(args.filelist)}", flush=True)
    script = os.path.join(folder, "cones.ys")
    with open(script, "w") as handle:
        handle.write(f"read_slang -Irtl {files} --top {args.top}\n")
        handle.write(f"hierarchy -check -top {args.top}\nproc\nflatten\nopt_clean\n{CUT}")
        handle.write(f"write_rtlil {os.path.join(folder, 'cut.il')}\n")
        listing(handle, "outputs", f"{sources} %co* o:* %i")
    code, text = yosys(script, os.path.join(folder, "cones.log"))
    try:
        outputs = sections(text, args.top).get("outputs")
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1
    if code != 0 or outputs is None:
        print(text)
        print(f"FAIL: yosys stopped with code {code} on {args.top}")
        return 1
    print(f"comb_paths: {len(outputs)} outputs reached from an input", flush=True)

    # Name the inputs behind each output reached
    pairs = []
    if outputs:
        script = os.path.join(folder, "inputs.ys")
        with open(script, "w") as handle:
            handle.write(f"read_rtlil {os.path.join(folder, 'cut.il')}\n")
            for output in outputs:
                listing(handle, output, f"o:{output} %ci* {sources} %i")
        code, text = yosys(script, os.path.join(folder, "inputs.log"))
        try:
            found = sections(text, args.top)
        except ValueError as error:
            print(f"FAIL: {error}")
            return 1
        for output in outputs:
            if code != 0 or not found.get(output):
                print(text)
                print(f"FAIL: no input found behind {output} (yosys code {code})")
                return 1
            pairs += [(name, output) for name in found[output]]

    # Report each path against the allowed list
    patterns = [item.split(":", 1) for item in args.allow]
    unexpected = 0
    for source, sink in sorted(pairs):
        allowed = any(fnmatch.fnmatchcase(source, a) and fnmatch.fnmatchcase(sink, b)
                      for a, b in patterns)
        unexpected += not allowed
        print(f"comb_paths: {source} -> {sink} {'allowed' if allowed else 'not allowed'}")
    if unexpected:
        print(f"FAIL: {unexpected} combinational input-to-output paths in {args.top}")
        return 1
    print(f"PASS: no combinational input-to-output path in {args.top}"
          + (f" besides {len(pairs)} allowed" if pairs else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
