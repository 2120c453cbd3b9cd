#!/usr/bin/env python3
"""Writes LEF and liberty views of a module that a unit run keeps as a black box."""

import argparse
import json
from pathlib import Path

PIN_PITCH = 0.144
PIN_ROWS = 200


def read_ports(json_path, module):
    modules = json.loads(Path(json_path).read_text())["modules"]
    matches = [body for name, body in modules.items() if name == module]
    if not matches:
        raise SystemExit(f"{module} not in {json_path}")
    ports = []
    for name, port in matches[0]["ports"].items():
        ports.append((name, port["direction"], len(port["bits"])))
    return ports


def bit_names(name, width):
    if width == 1:
        return [name]
    return [f"{name}[{bit}]" for bit in range(width)]


def write_lef(path, module, ports):
    bits = [(bit, direction) for name, direction, width in ports for bit in bit_names(name, width)]
    columns = (len(bits) + PIN_ROWS - 1) // PIN_ROWS
    width = round((columns + 2) * PIN_PITCH * 4, 3)
    height = round((PIN_ROWS + 2) * PIN_PITCH, 3)
    lines = [
        "VERSION 5.7 ;",
        'BUSBITCHARS "[]" ;',
        f"MACRO {module}",
        f"  FOREIGN {module} 0 0 ;",
        "  SYMMETRY X Y R90 ;",
        f"  SIZE {width:.3f} BY {height:.3f} ;",
        "  CLASS BLOCK ;",
    ]
    for index, (bit, direction) in enumerate(bits):
        x = (index // PIN_ROWS + 1) * PIN_PITCH * 4
        y = (index % PIN_ROWS + 1) * PIN_PITCH
        lines += [
            f"  PIN {bit}",
            f"    DIRECTION {direction.upper()} ;",
            "    USE CLOCK ;" if bit == "i_clk" else "    USE SIGNAL ;",
            "    PORT",
            "      LAYER M4 ;",
            f"      RECT {x:.3f} {y:.3f} {x + 0.024:.3f} {y + 0.024:.3f} ;",
            "    END",
            f"  END {bit}",
        ]
    lines += [f"END {module}", "END LIBRARY", ""]
    Path(path).write_text("\n".join(lines))


def timing_group(direction, budget, hold):
    # Every pin takes the port budgets of a unit run, so a path through the black box is timed in
    # two halves like a path between two units. An input must hold until the minimum input delay,
    # and an output may change from the minimum delay that the unit's own run keeps it for.
    if direction == "input":
        return [
            "    timing() {",
            "      related_pin : i_clk;",
            "      timing_type : setup_rising;",
            f'      rise_constraint(scalar) {{ values ("{budget:.5f}"); }}',
            f'      fall_constraint(scalar) {{ values ("{budget:.5f}"); }}',
            "    }",
            "    timing() {",
            "      related_pin : i_clk;",
            "      timing_type : hold_rising;",
            f'      rise_constraint(scalar) {{ values ("{hold:.5f}"); }}',
            f'      fall_constraint(scalar) {{ values ("{hold:.5f}"); }}',
            "    }",
        ]
    lines = []
    for delay in (budget, hold):
        lines += [
            "    timing() {",
            "      related_pin : i_clk;",
            "      timing_type : rising_edge;",
            f'      cell_rise(scalar) {{ values ("{delay:.5f}"); }}',
            f'      cell_fall(scalar) {{ values ("{delay:.5f}"); }}',
            '      rise_transition(scalar) { values ("0.0200"); }',
            '      fall_transition(scalar) { values ("0.0200"); }',
            "    }",
        ]
    return lines


def write_lib(path, module, ports, budget, hold):
    widths = sorted({width for _, _, width in ports if width > 1})
    lines = [
        f"library({module}) {{",
        "  delay_model : table_lookup;",
        '  time_unit : "1ns";',
        '  voltage_unit : "1V";',
        '  current_unit : "1uA";',
        '  leakage_power_unit : "1uW";',
        '  pulling_resistance_unit : "1kohm";',
        "  capacitive_load_unit (1,pf);",
        "  nom_process : 1;",
        "  nom_temperature : 25.000;",
        "  nom_voltage : 0.7;",
        "  default_max_transition : 0.227;",
    ]
    for width in widths:
        lines += [
            f"  type (bits_{width}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from : {width - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    lines += [f"  cell({module}) {{", "    area : 1.0;", "    interface_timing : true;"]
    for name, direction, width in ports:
        if width == 1:
            lines.append(f"  pin({name}) {{")
        else:
            lines += [f"  bus({name}) {{", f"    bus_type : bits_{width};"]
        lines.append(f"    direction : {direction};")
        if direction == "input":
            lines.append("    capacitance : 0.001;")
        if name == "i_clk":
            lines.append("    clock : true;")
        else:
            lines += timing_group(direction, budget, hold)
        lines.append("  }")
    lines += ["  }", "}", ""]
    Path(path).write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("json")
    parser.add_argument("module")
    parser.add_argument("budget_ns", type=float)
    parser.add_argument("lef")
    parser.add_argument("lib")
    parser.add_argument("--hold-ns", type=float, default=0.0,
                        help="minimum input and output delay of the unit run")
    parser.add_argument("--name", help="cell name of the views, the module name if not given")
    args = parser.parse_args()
    ports = read_ports(args.json, args.module)
    name = args.name or args.module
    write_lef(args.lef, name, ports)
    write_lib(args.lib, name, ports, args.budget_ns, args.hold_ns)


if __name__ == "__main__":
    main()
