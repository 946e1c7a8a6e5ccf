#!/usr/bin/env python3
"""Copy a gate netlist with the reset of the register behind one output port removed."""

import re
import sys

# Cells passed through on the way back from the port to its register
PASS_CELLS = re.compile(r"^(INV|BUF|HB)x\w+_ASAP7_75t_R$")
REGISTER_CELLS = re.compile(r"^DFFASRHQN\w+_ASAP7_75t_R$")
OUTPUT_PINS = ("Y", "QN", "Q")

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*?)\),?\s*$")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: drop_reset.py NETLIST PORT OUTPUT")
    netlist, port, output = sys.argv[1:]
    with open(netlist) as handle:
        lines = handle.readlines()

    # Index every cell instance by the net on its output pin
    drivers = {}
    instance = None
    for number, line in enumerate(lines):
        match = INSTANCE.match(line)
        if match:
            instance = {"cell": match.group(1), "name": match.group(2), "pins": {}}
            continue
        if instance is None:
            continue
        match = PIN.match(line)
        if match:
            instance["pins"][match.group(1)] = (match.group(2).strip(), number)
        if line.strip() == ");":
            for pin in OUTPUT_PINS:
                if pin in instance["pins"]:
                    drivers[instance["pins"][pin][0]] = instance
            instance = None

    # Walk back from the port through buffers and inverters to its register
    net = port
    for _ in range(16):
        driver = drivers.get(net)
        if driver is None:
            sys.exit(f"drop_reset.py: no cell drives {net}")
        print(f"drop_reset.py: {net} is driven by {driver['cell']} {driver['name']}")
        if REGISTER_CELLS.match(driver["cell"]):
            break
        if not PASS_CELLS.match(driver["cell"]) or "A" not in driver["pins"]:
            sys.exit(f"drop_reset.py: {driver['cell']} is neither a buffer nor a register with reset")
        net = driver["pins"]["A"][0]
    else:
        sys.exit(f"drop_reset.py: no register with reset found behind {port}")

    # Tie its asynchronous reset and set inactive
    for pin in ("RESETN", "SETN"):
        value, number = driver["pins"][pin]
        lines[number] = lines[number].replace(f".{pin}({value})", f".{pin}(1'b1)")
        print(f"drop_reset.py: {driver['name']}.{pin} tied high, was {value}")

    with open(output, "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
