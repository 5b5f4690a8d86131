"""Command line and verdict of a unit's comparison with a double-precision model."""

import argparse

LIMIT = 1.0


def arguments(description, contents):
    """The dump and the test named on the command line."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("dump", help=f"{contents} written by the testbench with +dump")
    parser.add_argument("--test", default="", help="testbench test that wrote the dump")
    return parser.parse_args()


def dump_path(description, contents):
    """The dump named on the command line."""
    return arguments(description, contents).dump


def verdict(worst, unit):
    """Exit code for the worst error in LSB at 12 bits."""
    if worst > LIMIT:
        print(f"FAIL: worst error {worst:.4f} LSB is above {LIMIT} LSB")
        return 1
    print(f"PASS: {unit} within 1 LSB at 12 bits")
    return 0
