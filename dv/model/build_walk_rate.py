#!/usr/bin/env python3
# ============================================================================
# build_walk_rate.py : lane-slot rate of the list builder walk
# ============================================================================
"""Lane-slot rate of the list builder walk on the water box."""

import argparse
import sys

from vmd_model import build
from vmd_model import system as water

BUILDS = {"large": 32, "small": 8}
POLICIES = (build.POLICY_ONE_RANGE, build.POLICY_NEXT_RANGE)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--atoms", type=int, default=4096)
    parser.add_argument("--cutoff", type=float, default=0.9, help="list cutoff, nm")
    parser.add_argument("--reach", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--min-rate", type=float, default=0.70)
    args = parser.parse_args(argv)

    box = water.water_box(args.atoms, seed=args.seed)
    dims = build.water_grid_dims(box, args.cutoff, args.reach)
    layout = build.cell_layout(box.frac, dims, args.reach)
    cells = layout.cells()
    print(f"water box: {args.atoms} atoms, list cutoff {args.cutoff} nm, R = {args.reach}, "
          f"{dims[0]} x {dims[1]} x {dims[2]} cells")

    best = {}
    for name, num_banks in BUILDS.items():
        for policy in POLICIES:
            walk = build.walk_cycles(layout.grid, cells, num_banks, policy)
            best[name] = max(best.get(name, 0.0), walk.rate)
            print(f"{name:5s} {num_banks:2d} lanes {policy:10s}: lane slots {100 * walk.rate:.1f}% "
                  f"({walk.cycles} cycles: {walk.chunks} chunks, {walk.i_only} i reads alone, "
                  f"{walk.fill} fill), {walk.candidates / len(layout.order):.0f} candidates per atom")
    status = 0
    for name, rate in best.items():
        if rate < args.min_rate:
            print(f"{name} build below {100 * args.min_rate:.0f}% with either policy")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
