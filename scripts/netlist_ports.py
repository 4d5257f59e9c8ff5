#!/usr/bin/env python3
import argparse
import re
import sys

DECLARATION = re.compile(r"\s*(input|output|inout)\b")


def main():
    parser = argparse.ArgumentParser(
        description="Writes the ports of one module of a netlist as an empty module, so that lint "
        "can check a testbench's instance of it without reading the cells.")
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("out")
    args = parser.parse_args()

    start = re.compile(r"module\s+" + re.escape(args.module) + r"\s*\(")
    header = []
    with open(args.netlist, errors="replace") as netlist:
        for line in netlist:
            if not header:
                if start.match(line):
                    header.append(line)
                continue
            # The port list runs to its closing ";", and the declarations follow it
            if not header[-1].rstrip().endswith(";") or DECLARATION.match(line):
                header.append(line)
            else:
                break
    if not header:
        sys.exit(f"{args.netlist}: no module {args.module}")
    declared = sum(1 for line in header if DECLARATION.match(line))
    if declared == 0:
        sys.exit(f"{args.netlist}: module {args.module} declares no port")
    with open(args.out, "w") as out:
        out.write("".join(header) + "endmodule\n")
    print(f"{args.module}: {declared} port declarations from {args.netlist}")


if __name__ == "__main__":
    main()
