#!/usr/bin/env python3
"""Reset net check on the flat Yosys netlist of plw_top."""

import json
import os
import sys

# Asynchronous reset pins of the Yosys flop cells
RESET_PINS = {
    "$adff": {"ARST"},
    "$adffe": {"ARST"},
    "$aldff": {"ALOAD"},
    "$aldffe": {"ALOAD"},
    "$dffsr": {"SET", "CLR"},
    "$dffsre": {"SET", "CLR"},
}

# Every module is checked, plw_top and the wrappers included. The synchronizer passes as any
# unit does, because the port reset reaches only its stage flops. The clock gate wrapper may
# use the reset as logic, because it holds the decoder clock open in reset.
ALLOWED_MODULES = {"plw_clock_gate"}


def source_module(cell):
    # One module per file, so the source file names the module
    source = cell.get("attributes", {}).get("src", "")
    if not source:
        return "unknown module", "no source location"
    location = source.split("|")[0]
    path = location.split(":")[0]
    line = location.split(":")[1].split(".")[0] if ":" in location else "?"
    return os.path.splitext(os.path.basename(path))[0], f"{path}:{line}"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_reset.py <netlist.json>")
    print(f"reset check: reading {sys.argv[1]}", flush=True)
    try:
        with open(sys.argv[1]) as handle:
            design = json.load(handle)
    except (OSError, ValueError) as error:
        sys.exit(f"reset check: cannot read the netlist: {error}")

    top = design.get("modules", {}).get("plw_top")
    if top is None:
        sys.exit("reset check: no plw_top in the netlist")
    if len(design["modules"]) != 1:
        sys.exit("reset check: the netlist is not flat, so cells cannot be traced to their units")

    # Collect the reset nets: the block's reset, each module's reset port and every net
    # that drives an asynchronous reset pin
    nets = top["netnames"]
    port = top["ports"].get("rst_ni")
    if port is None:
        sys.exit("reset check: plw_top has no rst_ni port")
    reset_bits = {bit for bit in port["bits"] if isinstance(bit, int)}
    unit_ports = [name for name in nets if name.endswith(".rst_ni")]
    if not unit_ports:
        sys.exit("reset check: no unit has an rst_ni port, so the internal reset was not found")
    for name in unit_ports:
        reset_bits.update(bit for bit in nets[name]["bits"] if isinstance(bit, int))

    cells = top["cells"]
    for cell in cells.values():
        for pin in RESET_PINS.get(cell["type"], ()):
            reset_bits.update(bit for bit in cell["connections"].get(pin, []) if isinstance(bit, int))

    # Check every load of the reset nets
    reset_pins = 0
    allowed = []
    errors = []
    for name, cell in sorted(cells.items()):
        for pin, bits in sorted(cell["connections"].items()):
            if cell["port_directions"].get(pin) != "input":
                continue
            if not any(bit in reset_bits for bit in bits):
                continue
            if pin in RESET_PINS.get(cell["type"], ()):
                reset_pins += 1
                continue
            module, location = source_module(cell)
            use = f"cell {name} ({cell['type']}, pin {pin}) at {location}"
            if module in ALLOWED_MODULES:
                allowed.append(f"{module}: {use}")
            else:
                errors.append(f"{module}: the reset drives {use}, not a flop's asynchronous reset")

    # A unit output that is the reset itself has no cell of its own
    for name, output in sorted(top["ports"].items()):
        if name != "rst_ni" and any(bit in reset_bits for bit in output["bits"]):
            errors.append(f"plw_top: port {name} carries the reset")

    print(f"reset check: {len(unit_ports)} module reset ports, {reset_pins} asynchronous reset pins")
    for use in allowed:
        print(f"reset check: allowed in {use}")
    if reset_pins == 0:
        sys.exit("reset check: the reset drives no asynchronous reset pin, so it was not found")
    if errors:
        for error in errors:
            print(f"reset check: {error}")
        sys.exit(f"reset check: {len(errors)} use(s) of the reset outside asynchronous reset pins")
    print("reset check: the reset drives only asynchronous reset pins")


if __name__ == "__main__":
    main()
