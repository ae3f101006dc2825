#!/usr/bin/env python3
"""Timing model of the RAM wrappers."""

import argparse
import json
import sys

# Timing of the platform's fakeram7 macros, for every size
CLOCK_TO_OUTPUT_PS = 218.0
SETUP_PS = 50.0
HOLD_PS = 50.0
INPUT_CAPACITANCE_FF = 1.0
OUTPUT_TRANSITION_PS = 20.0

# Abstract of the RAM cells for OpenROAD
LEF_PIN_LAYER = "M4"
LEF_PIN_PITCH_UM = 0.048
LEF_PIN_SIZE_UM = 0.024
LEF_WIDTH_UM = 10.0

HEADER = """library (nbl_rams) {
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  leakage_power_unit : "1nW";
  capacitive_load_unit (1, ff);
  pulling_resistance_unit : "1kohm";
  nom_process : 1;
  nom_temperature : 100;
  nom_voltage : 0.63;
  operating_conditions (PVT_0P63V_100C) {
    process : 1;
    temperature : 100;
    voltage : 0.63;
  }
  default_operating_conditions : PVT_0P63V_100C;
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 10;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_upper_threshold_pct_fall : 90;
  slew_derate_from_library : 1;
"""


# Write one Liberty cell per black-boxed RAM wrapper of a Yosys JSON netlist
def scalar(name, value):
    return f'{name} (scalar) {{ values ("{value:.1f}"); }}'


def bus_type(width):
    return (
        f"  type (bus{width}) {{ base_type : array; data_type : bit; "
        f"bit_width : {width}; bit_from : {width - 1}; bit_to : 0; downto : true; }}\n"
    )


def input_pin(name):
    return (
        f"      direction : input;\n"
        f"      capacitance : {INPUT_CAPACITANCE_FF};\n"
        f"      timing () {{ related_pin : \"clk\"; timing_type : setup_rising;\n"
        f"        {scalar('rise_constraint', SETUP_PS)}\n"
        f"        {scalar('fall_constraint', SETUP_PS)} }}\n"
        f"      timing () {{ related_pin : \"clk\"; timing_type : hold_rising;\n"
        f"        {scalar('rise_constraint', HOLD_PS)}\n"
        f"        {scalar('fall_constraint', HOLD_PS)} }}\n"
    )


def output_pin():
    return (
        "      direction : output;\n"
        "      timing () { related_pin : \"clk\"; timing_type : rising_edge;\n"
        f"        {scalar('cell_rise', CLOCK_TO_OUTPUT_PS)}\n"
        f"        {scalar('cell_fall', CLOCK_TO_OUTPUT_PS)}\n"
        f"        {scalar('rise_transition', OUTPUT_TRANSITION_PS)}\n"
        f"        {scalar('fall_transition', OUTPUT_TRANSITION_PS)} }}\n"
    )


def cell(name, ports):
    text = [f'  cell ("{name}") {{\n    area : 0;\n    dont_use : true;\n']
    if "clk" not in ports:
        sys.exit(f"ram_lib: {name} has no clk port")
    for port, info in ports.items():
        width = len(info["bits"])
        direction = info["direction"]
        if port == "clk":
            text.append('    pin (clk) {\n      direction : input;\n      clock : true;\n')
            text.append(f"      capacitance : {INPUT_CAPACITANCE_FF};\n    }}\n")
            continue
        body = output_pin() if direction == "output" else input_pin(port)
        if width == 1:
            text.append(f"    pin ({port}) {{\n{body}    }}\n")
        else:
            text.append(f"    bus ({port}) {{\n      bus_type : bus{width};\n{body}    }}\n")
    text.append("  }\n")
    return "".join(text)


# Write one LEF macro per RAM cell, because OpenROAD links only cells with a LEF master. The pins are stacked on
# one edge at the pin pitch, as the netlist is timed unplaced and the geometry is never used.
def lef_macro(name, ports):
    pins = []
    for port, info in ports.items():
        width = len(info["bits"])
        bits = [port] if width == 1 else [f"{port}[{bit}]" for bit in range(width)]
        pins.extend((pin, info["direction"].upper()) for pin in bits)
    height = (len(pins) + 1) * LEF_PIN_PITCH_UM
    text = [
        f"MACRO {name}\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n",
        f"  SIZE {LEF_WIDTH_UM:.3f} BY {height:.3f} ;\n",
    ]
    for index, (pin, direction) in enumerate(pins):
        bottom = index * LEF_PIN_PITCH_UM
        text.append(
            f"  PIN {pin}\n    DIRECTION {direction} ;\n    USE SIGNAL ;\n    PORT\n      LAYER {LEF_PIN_LAYER} ;\n"
            f"        RECT 0 {bottom:.3f} {LEF_PIN_SIZE_UM:.3f} {bottom + LEF_PIN_SIZE_UM:.3f} ;\n"
            f"    END\n  END {pin}\n"
        )
    text.append(f"END {name}\n")
    return "".join(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist", help="Yosys JSON of the black-boxed RAM wrappers")
    parser.add_argument("liberty", help="Liberty file to write")
    parser.add_argument("lef", nargs="?", help="LEF file to write")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = json.load(handle)["modules"]
    rams = {name: body for name, body in modules.items() if name.startswith("nbl_ram_")}

    # Declare every bus width once
    widths = sorted(
        {len(info["bits"]) for body in rams.values() for info in body["ports"].values()} - {1}
    )
    text = [HEADER]
    text.extend(bus_type(width) for width in widths)
    for name in sorted(rams):
        text.append(cell(name, rams[name]["ports"]))
        print(f"ram_lib: {name} modelled")
    text.append("}\n")

    with open(args.liberty, "w") as handle:
        handle.write("".join(text))

    if args.lef:
        text = ['VERSION 5.8 ;\nBUSBITCHARS "[]" ;\nDIVIDERCHAR "/" ;\n']
        text.extend(lef_macro(name, rams[name]["ports"]) for name in sorted(rams))
        text.append("END LIBRARY\n")
        with open(args.lef, "w") as handle:
            handle.write("".join(text))
        print(f"ram_lib: {len(rams)} LEF macros written to {args.lef}")

    # Sum the bits of the arrays, one per wrapper, as each wrapper of the netlist has one instance
    bits = 0
    for name in sorted(rams):
        memories = rams[name].get("memories", {})
        if len(memories) != 1:
            sys.exit(f"ram_lib: {name} has {len(memories)} arrays, not one")
        memory = next(iter(memories.values()))
        bits += memory["width"] * memory["size"]
    print(f"ram_lib: {len(rams)} RAM cells written to {args.liberty}, {bits:,} bits of SRAM in all")


if __name__ == "__main__":
    main()
