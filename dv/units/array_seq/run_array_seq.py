#!/usr/bin/env python3
"""Build the sequencer testbench and run one mode on a list of seeds."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
import simlib  # noqa: E402

MODES = {"random": 0, "rate": 1, "fail": 2, "abort": 3}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=sorted(MODES))
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--jobs", type=int, default=12)
    parser.add_argument("--stall", type=int, default=20)
    parser.add_argument("--latency", type=int, default=60)
    parser.add_argument("--solve", type=int, default=400)
    parser.add_argument("--iter", type=int, default=0,
                        help="iterative jobs: 0 none, 1 all, 2 alternate from direct, "
                             "3 alternate from iterative, 4 random")
    parser.add_argument("--iters", type=int, default=0, help="ITERS of every job, 0 for random, -1 for 4 and 1 in turn")
    parser.add_argument("--block", type=int, default=-1, help="BLOCK code of every job")
    parser.add_argument("--time", type=int, default=-1, help="TIME_MODE of every job")
    parser.add_argument("--stale-x", action="store_true",
                        help="hold iter_x_ready high from a group command to its MF pass")
    parser.add_argument("--handover", action="store_true",
                        help="direct 64 x 8 jobs of 13 held groups per item, iterative 64 x 16")
    parser.add_argument("--cost", action="store_true",
                        help="jobs of one 64 x 16 item of one PRB and one data symbol, no stalls; "
                             "print the hand-over cost")
    parser.add_argument("--covers", type=int, default=0,
                        help="bit mask of the sequencer checker's covers that each run must reach")
    parser.add_argument("--tight", action="store_true",
                        help="pass_done in the cycle after each pass's last booked cycle; report "
                             "how soon a released H register is loaded again")
    parser.add_argument("--slice", type=int, default=0,
                        help="cut every job into slices of this many PRBs, rounded up to whole "
                             "blocks; -1 for a random length per job")
    parser.add_argument("--prbs", type=int, default=0, help="PRB_COUNT of every job")
    parser.add_argument("--ant", type=int, default=0, help="ANTENNAS of every job")
    parser.add_argument("--abort-kind", type=int, default=-1,
                        help="abort mode: wait for a pass of this type in flight (5: FILTER and ITER)")
    args = parser.parse_args()

    binary = simlib.build("array_seq", "tb_array_seq",
                          ["rtl/vmd_array_seq.f", "dv/checkers/vmd_array_seq.f",
                           "dv/units/array_seq/tb_array_seq.sv"])
    failed = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        print(f"seed {seed}: mode {args.mode}", flush=True)
        code = simlib.run(binary, [f"+mode={MODES[args.mode]}", f"+jobs={args.jobs}",
                                   f"+stall={args.stall}", f"+latency={args.latency}",
                                   f"+solve={args.solve}", f"+iter={args.iter}",
                                   f"+iters={args.iters}", f"+block={args.block}",
                                   f"+time={args.time}", f"+stale_x={int(args.stale_x)}",
                                   f"+handover={int(args.handover)}",
                                   f"+cost={int(args.cost)}", f"+covers={args.covers}",
                                   f"+abort_kind={args.abort_kind}", f"+tight={int(args.tight)}",
                                   f"+slice={args.slice}", f"+prbs={args.prbs}", f"+ant={args.ant}"],
                           seed=seed)
        failed += code != 0
    if failed:
        print(f"FAIL: {failed} runs of mode {args.mode} failed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
