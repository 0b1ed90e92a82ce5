#!/usr/bin/env python3
# RAM macro timing models

import argparse
import re
import sys

# Figures of the ASAP7 fakeregfile macros, in ps and fF
CLOCK_TO_OUTPUT = 218
SETUP = 50
HOLD = 13
INPUT_CAPACITANCE = 5
CLOCK_CAPACITANCE = 25
OUTPUT_TRANSITION = 10


def timing_group(values):
    lines = []
    for name in values:
        lines.append(f"        {name} (scalar) {{ values (\"{values[name]}\"); }}")
    return lines


def pin_lines(name, width, body):
    if width == 1:
        header = f"    pin ({name}) {{"
    else:
        header = f"    bus ({name}) {{\n      bus_type : bus_{width};"
    return [header] + body + ["    }"]


def read_modules(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*module\s+(\S+)\s*\(", line)
            if match:
                current = modules.setdefault(match.group(1), {})
                continue
            match = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;", line)
            if match and current is not None:
                width = abs(int(match.group(2) or 0) - int(match.group(3) or 0)) + 1
                current[match.group(4)] = {"direction": match.group(1), "width": width}
            if re.match(r"\s*endmodule", line):
                current = None
    return modules


def write_cell(cell, ports, widths, out):
    out.append(f"  cell ({cell}) {{")
    out.append("    area : 0;")
    out.append("    dont_touch : true;")
    out.append("    dont_use : true;")
    for name, port in ports.items():
        width = port["width"]
        widths.add(width)
        direction = port["direction"]
        if name == "clk_i":
            body = [
                "      direction : input;",
                "      clock : true;",
                f"      capacitance : {CLOCK_CAPACITANCE};",
            ]
        elif direction == "input":
            body = [
                "      direction : input;",
                f"      capacitance : {INPUT_CAPACITANCE};",
                "      timing () {",
                "        related_pin : \"clk_i\";",
                "        timing_type : setup_rising;",
            ]
            body += timing_group({"rise_constraint": SETUP, "fall_constraint": SETUP})
            body += ["      }", "      timing () {",
                     "        related_pin : \"clk_i\";",
                     "        timing_type : hold_rising;"]
            body += timing_group({"rise_constraint": HOLD, "fall_constraint": HOLD})
            body += ["      }"]
        elif direction == "output":
            body = [
                "      direction : output;",
                "      timing () {",
                "        related_pin : \"clk_i\";",
                "        timing_type : rising_edge;",
                "        timing_sense : non_unate;",
            ]
            body += timing_group({
                "cell_rise": CLOCK_TO_OUTPUT,
                "cell_fall": CLOCK_TO_OUTPUT,
                "rise_transition": OUTPUT_TRANSITION,
                "fall_transition": OUTPUT_TRANSITION,
            })
            body += ["      }"]
        else:
            sys.exit(f"ram_liberty: port {cell}.{name} has direction {direction}")
        out.extend(pin_lines(name, width, body))
    out.append("  }")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ports", help="Verilog of the black-boxed RAM modules")
    parser.add_argument("liberty", help="Liberty file to write")
    args = parser.parse_args()

    # Read the black boxes
    modules = read_modules(args.ports)
    cells = []
    widths = set()
    for name in sorted(modules):
        if "_macro_" not in name:
            continue
        if "clk_i" not in modules[name]:
            sys.exit(f"ram_liberty: {name} has no clk_i")
        write_cell(name, modules[name], widths, cells)

    # Write the library
    out = [
        "library (plw_ram_macros) {",
        "  delay_model : table_lookup;",
        "  time_unit : \"1ps\";",
        "  voltage_unit : \"1V\";",
        "  current_unit : \"1mA\";",
        "  capacitive_load_unit (1, ff);",
        "  pulling_resistance_unit : \"1kohm\";",
        "  nom_process : 1;",
        "  nom_voltage : 0.63;",
        "  nom_temperature : 100;",
    ]
    for width in sorted(widths):
        if width > 1:
            out += [
                f"  type (bus_{width}) {{",
                "    base_type : array;",
                "    data_type : bit;",
                f"    bit_width : {width};",
                f"    bit_from : {width - 1};",
                "    bit_to : 0;",
                "    downto : true;",
                "  }",
            ]
    out += cells
    out.append("}")
    with open(args.liberty, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"ram_liberty: {len(modules)} macro models in {args.liberty}")


if __name__ == "__main__":
    main()
