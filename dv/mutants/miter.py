#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutate import build_files  # noqa: E402

DESIGNS = ("gold", "gate")
STATE_CELLS = re.compile(r"^\$(_DFF|_SDFF|_DLATCH|_SR|_ALDFF|_FF_|ff$|dff|sdff|adff|aldff|dlatch|sr$|mem)")


# NETLISTS
def netlist(tree, module, params, name, out):
    files = " ".join(str(path) for path in build_files(tree))
    script = out / f"{name}.ys"
    script.write_text(
        f"read_slang -D SYNTHESIS {files} --top {module} {' '.join(params)}\n"
        f"prep -top {module}\nmemory_map\nopt_clean\nflatten\nasync2sync\ndffunmap\nopt_clean\n"
        f"rename {module} {name}\nwrite_json {out / (name + '.json')}\n")
    log = out / f"{name}_yosys.log"
    with log.open("w") as handle:
        code = subprocess.call(["yosys", "-m", "slang", "-s", str(script)], cwd=out,
                               stdout=handle, stderr=subprocess.STDOUT)
    if code != 0:
        raise SystemExit(f"miter: yosys failed on the {name} design, see {log}")
    return json.loads((out / f"{name}.json").read_text())["modules"][name]


def wire_rank(name):
    return (name.startswith("$"), name.count("."), len(name), name)


def evert(module, clock):
    """Turn every flip-flop into a state input and a next-state output.

    Each state bit is named after the most readable wire that carries it, so
    the two designs pair up by name.
    """
    clock_bits = module["ports"][clock]["bits"]
    names = {}
    for net, info in module["netnames"].items():
        for offset, bit in enumerate(info["bits"]):
            if isinstance(bit, int):
                names.setdefault(bit, []).append((net, offset))
    state = {}
    for cell_name, cell in list(module["cells"].items()):
        kind = cell["type"]
        if kind != "$dff":
            if STATE_CELLS.match(kind):
                raise SystemExit(f"miter: cannot evert {kind} cell {cell_name}")
            continue
        if cell["connections"]["CLK"] != clock_bits or int(cell["parameters"]["CLK_POLARITY"], 2) != 1:
            raise SystemExit(f"miter: {cell_name} is not clocked on the rising edge of {clock}")
        for q_bit, d_bit in zip(cell["connections"]["Q"], cell["connections"]["D"]):
            net, offset = min(names[q_bit], key=lambda item: wire_rank(item[0]))
            state.setdefault(net, {})[offset] = (q_bit, d_bit)
        del module["cells"][cell_name]

    registers = {}
    for net, bits in state.items():
        label = re.sub(r"\W+", "_", net).strip("_")
        if label in registers:
            raise SystemExit(f"miter: two state wires map to {label}")
        offsets = sorted(bits)
        module["ports"][f"q__{label}"] = {"direction": "input", "bits": [bits[o][0] for o in offsets]}
        module["ports"][f"d__{label}"] = {"direction": "output", "bits": [bits[o][1] for o in offsets]}
        registers[label] = len(offsets)
    return registers


# WRAPPER
def read_helpers(path):
    helpers = {}
    if path is None:
        return helpers
    for line in Path(path).read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            label, _, guard = line.partition(" ")
            helpers[label] = guard.strip()
    return helpers


def declare(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def wrapper(module, registers, helpers, clock, reset):
    ports = {name: info for name, info in module["ports"].items() if not name.startswith(("q__", "d__"))}
    inputs = [name for name, info in ports.items() if info["direction"] == "input"]
    outputs = [name for name, info in ports.items() if info["direction"] == "output"]
    lines = ["module miter ("]
    lines.append(",\n".join(f"    input logic {declare(len(ports[name]['bits']))}{name}" for name in inputs))
    lines.append(");")
    lines.append("")
    lines.append("  logic first = 1'b1;")
    for design in DESIGNS:
        for name in outputs:
            lines.append(f"  logic {declare(len(ports[name]['bits']))}{design}_{name};")
        for label, width in registers.items():
            lines.append(f"  logic {declare(width)}{design}_{label};")
            lines.append(f"  logic {declare(width)}{design}_{label}_next;")
    lines.append("")

    for design in DESIGNS:
        connections = [f".{name}({name})" for name in inputs]
        connections += [f".{name}({design}_{name})" for name in outputs]
        for label in registers:
            connections += [f".q__{label}({design}_{label})", f".d__{label}({design}_{label}_next)"]
        lines.append(f"  {design} u_{design} (")
        lines.append(",\n".join(f"      {item}" for item in connections))
        lines.append("  );")
        lines.append("")

    lines.append(f"  always @(posedge {clock}) begin")
    lines.append("    first <= 1'b0;")
    for design in DESIGNS:
        for label in registers:
            lines.append(f"    {design}_{label} <= {design}_{label}_next;")
    lines.append("  end")
    lines.append("")

    # Both designs start from one arbitrary state, with reset asserted
    lines.append("  always @* begin")
    lines.append("    if (first) begin")
    lines.append(f"      assume (!{reset});")
    for label in registers:
        lines.append(f"      assume (gold_{label} == gate_{label});")
    lines.append("    end")
    for name in outputs:
        lines.append(f"    assert (gold_{name} == gate_{name});")
    for label in registers:
        guard = helpers.get(label)
        lines.append(f"    assert (gold_{label} == gate_{label}" + (f" || ({guard}));" if guard else ");"))
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Prove a mutated module equal to the original from reset.")
    parser.add_argument("--gold", required=True, help="tree with the original RTL")
    parser.add_argument("--gate", required=True, help="tree with the mutated RTL")
    parser.add_argument("--module", required=True)
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE")
    parser.add_argument("--helpers", help="state that may differ, one 'label guard' a line")
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--reset", default="i_rst_n", help="active-low reset input")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    params = [f"-G{item}" for item in args.param]
    modules = {}
    registers = {}
    for design, tree in zip(DESIGNS, (args.gold, args.gate)):
        modules[design] = netlist(Path(tree).resolve(), args.module, params, design, out)
        registers[design] = evert(modules[design], args.clock)
        (out / f"{design}_evert.json").write_text(json.dumps({"modules": {design: modules[design]}}))
    if registers["gold"] != registers["gate"]:
        only = set(registers["gold"].items()) ^ set(registers["gate"].items())
        raise SystemExit(f"miter: the designs hold different state: {sorted(only)}")

    helpers = read_helpers(args.helpers)
    unknown = set(helpers) - set(registers["gold"])
    if unknown:
        raise SystemExit(f"miter: helpers name unknown state {sorted(unknown)}")
    (out / "miter.sv").write_text(wrapper(modules["gold"], registers["gold"], helpers, args.clock, args.reset))

    (out / "miter.sby").write_text(
        f"[options]\nmode prove\ndepth {args.depth}\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n"
        "read_json gold_evert.json\nread_json gate_evert.json\n"
        "read_verilog -sv -formal miter.sv\nprep -top miter\n\n"
        "[files]\ngold_evert.json\ngate_evert.json\nmiter.sv\n")
    code = subprocess.call(["sby", "-f", "miter.sby"], cwd=out)
    status = (out / "miter" / "status").read_text().split()[0] if (out / "miter" / "status").exists() else "ERROR"
    print(f"miter: {status} at {' '.join(args.param) or 'default parameters'}, {len(registers['gold'])} state wires")
    return 0 if code == 0 and status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
