"""Copy a synthesized netlist with the D input of one register tied high or low, for a planted-fault run."""

import argparse
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\($")
MODULE = re.compile(r"^module\s+(\w+)")
D_PIN = re.compile(r"^(\s*\.D\()([^)]*)(\),?\s*)$")


def plant(source, target, module, register, level):
    """Write source to target with D of the register's flip-flop in module set to level; returns the old net."""
    wanted = register if register.startswith("\\") else "\\" + register
    current = None
    inside = False
    found = []
    with open(source) as lines, open(target, "w") as out:
        for line in lines:
            match = MODULE.match(line)
            if match:
                current = match.group(1)
            match = INSTANCE.match(line)
            if match:
                inside = current == module and match.group(2) == wanted
            elif inside:
                pin = D_PIN.match(line)
                if pin:
                    found.append(pin.group(2))
                    line = f"{pin.group(1)}1'b{level}{pin.group(3)}"
                elif line.strip().startswith(");"):
                    inside = False
            out.write(line)
    if len(found) != 1:
        Path(target).unlink()
        sys.exit(f"netlist_fault: {len(found)} D pins of {register} in module {module}, expected one")
    return found[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("copy")
    parser.add_argument("module", help="module that holds the register, slv_lane in the netlist with the lanes kept")
    parser.add_argument("register", help="instance name as written in the netlist, without the backslash")
    parser.add_argument("--level", type=int, choices=(0, 1), default=1)
    args = parser.parse_args()
    if Path(args.copy).resolve() == Path(args.netlist).resolve():
        sys.exit("netlist_fault: the copy must not overwrite the netlist")
    net = plant(args.netlist, args.copy, args.module, args.register, args.level)
    print(f"netlist_fault: D of {args.register} in {args.module} was {net}, now 1'b{args.level}, in {args.copy}")


if __name__ == "__main__":
    main()
