# Command-line entry

import argparse
import sys
import time


def log(text):
    print(text, flush=True)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m nblmodel", description="Kamsack-LDPC reference model")
    commands = parser.add_subparsers(dest="command", required=True)

    cases = commands.add_parser("cases", help="regenerate the committed test cases")
    cases.add_argument("--out", required=True)
    cases.add_argument("--only", nargs="*", help="case names (default: all)")

    frames = commands.add_parser("frames", help="write replay frames for one code and Eb/N0")
    frames.add_argument("--code", default="g64_r56")
    frames.add_argument("--ebn0", type=float, default=3.5)
    frames.add_argument("--frames", type=int, default=200)
    frames.add_argument("--seed", type=int, default=7)
    frames.add_argument("--et", type=int, default=1)
    frames.add_argument("--max-iter", type=int, default=10)
    frames.add_argument("--punct", type=int, default=0)
    frames.add_argument("--short", type=int, default=0)
    frames.add_argument("--nm", type=int, default=16)
    frames.add_argument("--trace", action="store_true", help="also write app0.hex and iter_dec.hex")
    frames.add_argument("--out", required=True)

    codes_cmd = commands.add_parser("codes", help="write the code tables")
    codes_cmd.add_argument("--out", required=True)

    commands.add_parser("cyclic", help="print the table of the cyclic reference codes")

    schedule = commands.add_parser("schedule", help="edge orders and cycle prediction")
    schedule.add_argument("--code", default="g64_r56")
    schedule.add_argument("--lanes", type=int, default=8)
    schedule.add_argument("--p1", type=int, default=16)
    schedule.add_argument("--p2", type=int, default=20)
    schedule.add_argument("--basis", type=int, default=44)
    schedule.add_argument("--iterations", type=int, default=10)
    schedule.add_argument("--orders", action="store_true", help="print the phase orders")
    schedule.add_argument("--pipes", type=int, default=2,
                          help="decode cores sharing one front end, for the steady-state line (1 leaves it out)")
    schedule.add_argument("--read-latency", type=int, default=40, help="read round trip of the LLR staging")

    accuracy = commands.add_parser("accuracy", help="fixed-point against floating-point FER")
    accuracy.add_argument("--code", default="g64_r56")
    accuracy.add_argument("--ebn0", type=float, nargs="+", default=[3.0, 3.25, 3.5, 3.75, 4.0])
    accuracy.add_argument("--frames", type=int, default=5000)
    accuracy.add_argument("--max-iter", type=int, default=10)
    accuracy.add_argument("--punct", type=int, default=0)
    accuracy.add_argument("--short", type=int, default=0)
    accuracy.add_argument("--scale", type=float, default=None)
    accuracy.add_argument("--models", nargs="+", default=["fixed", "float"],
                          help="float, fixed (the specification) or fixed:<variant bits>; on a cyclic code "
                               "mlgd, mlgd_full, mlgd_real or one of them with options (mlgd:width=3)")
    accuracy.add_argument("--nm", type=int, default=16)
    accuracy.add_argument("--max-errors", type=int, default=0, help="stop a point after this many errors")
    accuracy.add_argument("--processes", type=int, default=0, help="default: one per core")
    accuracy.add_argument("--seed", type=int, default=11)
    accuracy.add_argument("--out", default=None, help="write the results as CSV")

    args = parser.parse_args(argv)
    start = time.time()

    if args.command == "cases":
        from . import cases as cases_module

        cases_module.write_cases(args.out, args.only, log=log)
    elif args.command == "frames":
        from . import cases as cases_module

        log(f"frames: {args.frames} on {args.code} at {args.ebn0} dB, seed {args.seed}")
        cases_module.write_frames(args.code, args.ebn0, args.frames, args.seed, args.out, args.et,
                                  args.max_iter, args.punct, args.short, args.nm, args.trace, log)
    elif args.command == "codes":
        from . import codes

        from . import cyclic

        for code in codes.family() + cyclic.family():
            code.write(args.out)
            log(f"code {code.name}")
    elif args.command == "cyclic":
        from . import cyclic

        log(cyclic.table_rst())
    elif args.command == "schedule":
        from . import schedule as schedule_module

        schedule_module.report(args.code, args.lanes, args.p1, args.p2, args.basis, args.iterations,
                               args.orders, log, args.pipes, args.read_latency)
    elif args.command == "accuracy":
        from . import accuracy as accuracy_module

        _, _, passed = accuracy_module.run(args, log)
        if not passed:
            log(f"done in {time.time() - start:.1f} s")
            return 1
    log(f"done in {time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
