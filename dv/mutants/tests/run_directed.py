#!/usr/bin/env python3
"""Build and run one directed testbench of this folder."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
import simlib  # noqa: E402

# Testbench name: sources besides the testbench itself
BENCHES = {
    "tb_diag_flush": ["rtl/vmd_ldl_mul.v", "rtl/vmd_ldl_partial.v", "rtl/vmd_ldl_diag.v"],
    "tb_realign_flush": ["rtl/vmd_rd_realign.v"],
    "tb_stage_reset": ["rtl/vmd_common.f", "rtl/vmd_wr_lane.v", "rtl/vmd_wr_stage.v"],
    "tb_axi_idle": ["rtl/vmd_common.f", "rtl/vmd_wr_resp.v", "rtl/vmd_wr_axi.v"],
    "tb_gram_flush": ["rtl/vmd_iter_gram.v"],
    "tb_gram_grant": ["rtl/vmd_seq_job_fields.v", "rtl/vmd_seq_gram.v"],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("bench", choices=sorted(BENCHES))
    parser.add_argument("--seeds", default="1")
    args = parser.parse_args()
    sources = BENCHES[args.bench] + [f"dv/mutants/tests/{args.bench}.sv"]
    binary = simlib.build("mutants_" + args.bench, args.bench, sources)
    failures = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        code = simlib.run(binary, seed=seed)
        print(f"seed {seed}: {args.bench} exited with {code}", flush=True)
        if code != 0:
            failures += 1
    if failures:
        print(f"FAIL: {args.bench} failed on {failures} seeds")
        return 1
    print(f"PASS: {args.bench}, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
