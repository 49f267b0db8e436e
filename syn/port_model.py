#!/usr/bin/env python3
# Writes a Liberty cell of a unit from the port figures of sta.tcl: an
# output is a clock-to-output arc of its worst arrival, an input a setup
# constraint of its worst delay. Constant and unconnected ports have no arc.

import re
import sys


def main():
    unit, ports_file, lib_file = sys.argv[1:4]
    ports = []
    with open(ports_file) as file:
        for line in file:
            fields = line.split()
            name, direction, kind, value = fields[:4]
            slew = fields[4] if len(fields) > 4 else "0"
            ports.append((name, direction, kind, value, slew))

    buses = {}
    for name, direction, *_ in ports:
        match = re.fullmatch(r"(\w+)\[(\d+)\]", name)
        if match:
            low, high = buses.get(match.group(1), (int(match.group(2)), int(match.group(2))))
            buses[match.group(1)] = (min(low, int(match.group(2))), max(high, int(match.group(2))))

    lines = [f"library ({unit}_ports) {{",
             "  delay_model : table_lookup;",
             "  time_unit : \"1ns\";",
             "  capacitive_load_unit (1,pF);",
             "  voltage_unit : \"1V\";",
             "  current_unit : \"1uA\";",
             "  input_threshold_pct_rise : 50;",
             "  input_threshold_pct_fall : 50;",
             "  output_threshold_pct_rise : 50;",
             "  output_threshold_pct_fall : 50;",
             "  slew_lower_threshold_pct_rise : 20;",
             "  slew_lower_threshold_pct_fall : 20;",
             "  slew_upper_threshold_pct_rise : 80;",
             "  slew_upper_threshold_pct_fall : 80;"]
    for bus, (low, high) in sorted(buses.items()):
        lines += [f"  type ({bus}) {{", "    base_type : array;", "    data_type : bit;",
                  f"    bit_width : {high - low + 1};", f"    bit_from : {high};", f"    bit_to : {low};", "  }"]
    lines += [f"  cell ({unit}) {{", "    pin (clk) {", "      direction : input;", "      clock : true;",
              "      capacitance : 0;", "    }"]

    def pin(name, direction, kind, value, slew, indent):
        text = [f"{indent}pin (\"{name}\") {{", f"{indent}  direction : {direction};", f"{indent}  capacitance : 0;"]
        if value != "-" and kind not in ("const", "open"):
            text.append(f"{indent}  timing () {{")
            text.append(f"{indent}    related_pin : \"clk\";")
            if direction == "output":
                text.append(f"{indent}    timing_type : rising_edge;")
                for table in ("cell_rise", "cell_fall"):
                    text.append(f"{indent}    {table} (scalar) {{ values (\"{value}\"); }}")
                for table in ("rise_transition", "fall_transition"):
                    text.append(f"{indent}    {table} (scalar) {{ values (\"{slew}\"); }}")
            else:
                text.append(f"{indent}    timing_type : setup_rising;")
                for table in ("rise_constraint", "fall_constraint"):
                    text.append(f"{indent}    {table} (scalar) {{ values (\"{value}\"); }}")
            text.append(f"{indent}  }}")
        text.append(f"{indent}}}")
        return text

    written = set()
    for name, direction, kind, value, slew in ports:
        match = re.fullmatch(r"(\w+)\[(\d+)\]", name)
        if not match:
            lines += pin(name, direction, kind, value, slew, "    ")
            continue
        bus = match.group(1)
        if bus in written:
            continue
        written.add(bus)
        lines += [f"    bus (\"{bus}\") {{", f"      bus_type : {bus};", f"      direction : {direction};"]
        for other in ports:
            other_match = re.fullmatch(r"(\w+)\[(\d+)\]", other[0])
            if other_match and other_match.group(1) == bus:
                lines += pin(*other, "      ")
        lines.append("    }")
    lines += ["  }", "}"]
    with open(lib_file, "w") as file:
        file.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
