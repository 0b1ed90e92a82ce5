#!/usr/bin/env python3
# Write the vector directory of one top-level case

import argparse
import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)


def main():
    parser = argparse.ArgumentParser(description="write top-level test vectors")
    parser.add_argument("--case", required=True, help="case name in dv/tests/cases")
    parser.add_argument("--out", required=True, help="vector directory")
    parser.add_argument("--seed", type=int, help="seed of a case that draws its scenario")
    parser.add_argument("--list-max", type=int, default=8,
                        help="LIST_MAX of the build, for a case that does not set its own")
    parser.add_argument("--queue-depth", type=int, default=8,
                        help="OCC_QUEUE_DEPTH of the build")
    parser.add_argument("--dec-cores", type=int, default=2, choices=(1, 2),
                        help="DEC_CORES of the build")
    parser.add_argument("--cores", type=int, default=None, choices=(1, 2),
                        help="GLOBAL.CORES that the case writes, DEC_CORES unless given")
    args = parser.parse_args()
    cores = args.dec_cores if args.cores is None else args.cores

    import plw_vectors
    plw_vectors.BUILD_LIST_MAX = args.list_max
    plw_vectors.BUILD_QUEUE_DEPTH = args.queue_depth
    plw_vectors.BUILD_DEC_CORES = args.dec_cores
    plw_vectors.BUILD_CORES = cores

    cases = os.path.join(HERE, "..", "tests", "cases")
    sys.path.insert(0, cases)
    path = os.path.join(cases, f"{args.case}.py")
    spec = importlib.util.spec_from_file_location(f"case_{args.case}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)

    build = f"queue depth {args.queue_depth}, {args.dec_cores} decoder cores, {cores} in use"
    if args.seed is None:
        print(f"building case {args.case} for {build}")
        scenario = module.build()
    else:
        print(f"building case {args.case} for {build} with seed {args.seed}")
        scenario = module.build(seed=args.seed)
    scenario.finish(args.out)
    print(f"vectors written to {args.out}")


if __name__ == "__main__":
    main()
