#!/usr/bin/env python3
"""Replace the parameterized black-box RAMs of a netlist by Liberty cells with a registered read."""
import re
import sys

PORTS = {
    "btn_ram_1r1w": [("i_clk", "clock", "1"), ("i_wr_en", "in", "1"), ("i_wr_addr", "in", "A"),
                     ("i_wr_data", "in", "W"), ("i_rd_en", "in", "1"), ("i_rd_addr", "in", "A"),
                     ("o_rd_data", "out", "W")],
    "btn_ram_1p": [("i_clk", "clock", "1"), ("i_en", "in", "1"), ("i_we", "in", "1"),
                   ("i_addr", "in", "A"), ("i_wdata", "in", "W"), ("o_rdata", "out", "W")],
}
# Read access and setup of the platform's fakeram7 macros, in ns
CLK_TO_Q = 0.218
SETUP = 0.050

netlist, out_netlist, out_lib = sys.argv[1:4]
text = open(netlist).read()
inst = re.compile(r"(btn_ram_1r1w|btn_ram_1p) #\(.*?\)\s*(\\?\S+)\s*\((.*?)\);", re.S)
cells = {}


def bits(connection):
    items = connection.strip().strip("{}").split(",")
    return sum(int(m.group(1)) if (m := re.match(r"\s*(\d+)'", item)) else 1 for item in items)


# Every parameterization shares one black-box module, so port widths are taken
# from the connections rather than from the parameters.
def rename(match):
    ports = dict(re.findall(r"\.(\w+)\((.*?)\)(?=,\s*\.|\s*$)", match.group(3), re.S))
    width = bits(ports["o_rd_data" if match.group(1) == "btn_ram_1r1w" else "o_rdata"])
    addr = bits(ports["i_rd_addr" if match.group(1) == "btn_ram_1r1w" else "i_addr"])
    name = f"{match.group(1)}_{width}w{addr}a"
    cells[name] = (match.group(1), width, addr)
    return f"{name} {match.group(2)} ({match.group(3)});"


open(out_netlist, "w").write(inst.sub(rename, text))

lib = ['library (btn_ram_bbox) {', '  delay_model : table_lookup;', '  time_unit : "1ns";',
       '  voltage_unit : "1V";', '  current_unit : "1uA";', '  capacitive_load_unit (1,pf);',
       '  pulling_resistance_unit : "1kohm";', '  leakage_power_unit : "1uW";',
       '  nom_process : 1;', '  nom_temperature : 25;', '  nom_voltage : 0.7;']
widths = sorted({w for _, w, _ in cells.values()} | {a for _, _, a in cells.values()})
for w in widths:
    lib.append(f"  type (bus{w}) {{ base_type : array; data_type : bit; bit_width : {w}; "
               f"bit_from : {w - 1}; bit_to : 0; downto : true; }}")
arc_in = ('timing () { related_pin : "i_clk"; timing_type : setup_rising; '
          f'rise_constraint (scalar) {{ values ("{SETUP}"); }} '
          f'fall_constraint (scalar) {{ values ("{SETUP}"); }} }}')
arc_out = ('timing () { related_pin : "i_clk"; timing_type : rising_edge; '
           f'cell_rise (scalar) {{ values ("{CLK_TO_Q}"); }} '
           f'cell_fall (scalar) {{ values ("{CLK_TO_Q}"); }} '
           'rise_transition (scalar) { values ("0.02"); } '
           'fall_transition (scalar) { values ("0.02"); } }')
for name, (module, width, addr) in sorted(cells.items()):
    lib.append(f"  cell ({name}) {{")
    for port, kind, size in PORTS[module]:
        bits = {"1": 1, "W": width, "A": addr}[size]
        head = f"pin ({port}) {{" if bits == 1 else f"bus ({port}) {{ bus_type : bus{bits};"
        if kind == "clock":
            lib.append(f"    {head} direction : input; clock : true; capacitance : 0.001; }}")
        elif kind == "in":
            lib.append(f"    {head} direction : input; capacitance : 0.001; {arc_in} }}")
        else:
            lib.append(f"    {head} direction : output; {arc_out} }}")
    lib.append("  }")
lib.append("}")
open(out_lib, "w").write("\n".join(lib) + "\n")
