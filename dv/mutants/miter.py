#!/usr/bin/env python3
# Usage: miter.py NETLIST.json CONTEXT PARAMETERS REGISTERS INVARIANTS OUT.sv

import json
import re
import sys

FF_TYPES = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe",
            "$dffsr", "$dffsre", "$ff"}


def main():
    netlist_path, context, parameters, registers, invariants, out_path = sys.argv[1:7]
    design = json.load(open(netlist_path))
    if context not in design["modules"]:
        sys.exit(f"module {context} not in {netlist_path}")
    module = design["modules"][context]

    # The registers of REGISTERS may differ between the copies, and only the
    # row's invariants constrain them.
    free = set() if registers in ("", "-") else set(registers.split(","))

    ports = []
    for name, port in module["ports"].items():
        ports.append((name, port["direction"], len(port["bits"])))
    if not any(name == "i_rst_n" and direction == "input" for name, direction, _ in ports):
        sys.exit(f"{context} has no input i_rst_n")
    if not any(name == "i_clk" and direction == "input" for name, direction, _ in ports):
        sys.exit(f"{context} has no input i_clk")

    # State of the flattened context, by the path of its variable
    state = set()
    memories = set()
    for cell_name, cell in module["cells"].items():
        if cell["type"] in FF_TYPES:
            match = re.fullmatch(r"\$driver\$(.+?)(\$\d+)?", cell_name)
            if not match:
                sys.exit(f"register cell {cell_name} is not named after its variable")
            state.add(match.group(1))
        elif cell["type"] == "$mem_v2":
            memories.add(cell["parameters"]["MEMID"].lstrip("\\"))
        elif cell["type"] in ("$dlatch", "$adlatch", "$dlatchsr", "$sr"):
            sys.exit(f"latch {cell_name} left after the clock gates were taken apart")
    # A variable of a struct or array type is kept apart with all its fields.
    unknown = {name for name in free - memories
               if not any(path == name or path.startswith((name + ".", name + "[")) for path in state)}
    if unknown:
        sys.exit("registers listed for the row are not in the netlist: " + ", ".join(sorted(unknown)))

    overrides = ""
    if parameters not in ("", "-"):
        pairs = [item.split("=", 1) for item in parameters.split(",")]
        overrides = " #(" + ", ".join(f".{key}({value})" for key, value in pairs) + ")"

    lines = [
        "// Miter of one mutant proof, written by miter.py.",
        "module tw_miter (",
    ]
    declarations = []
    for name, direction, width in ports:
        if direction == "input":
            declarations.append(f"    input logic [{width - 1}:0] {name}")
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")
    for name, direction, width in ports:
        if direction == "output":
            lines.append(f"  logic [{width - 1}:0] gold_{name};")
            lines.append(f"  logic [{width - 1}:0] gate_{name};")
    lines.append("")
    for copy, suffix in (("gold", ""), ("gate", "_mutant")):
        connections = []
        for name, direction, _ in ports:
            connections.append(f"      .{name}({name if direction == 'input' else copy + '_' + name})")
        lines.append(f"  {context}{suffix}{overrides} u_{copy} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")

    lines += [
        "  // RESET AND CYCLE COUNT",
        "  logic start_r = 1'b1;",
        "  logic [7:0] since_reset_r;  // cycles since reset, saturating",
        "",
        "  always_ff @(posedge i_clk) begin",
        "    start_r <= 1'b0;",
        "    if (!i_rst_n) begin",
        "      since_reset_r <= '0;",
        "    end else if (since_reset_r != '1) begin",
        "      since_reset_r <= since_reset_r + 1'b1;",
        "    end",
        "  end",
        "",
        "  // SAME START, SAME OUTPUTS, SAME STATE",
        "  always_comb begin",
        "    if (start_r) begin",
        "      assume (!i_rst_n);",
    ]
    for path in sorted(free):
        lines.append(f"      assume (u_gold.{path} == u_gate.{path});")
    lines.append("    end")
    for name, direction, _ in ports:
        if direction == "output":
            lines.append(f"    assert (gold_{name} == gate_{name});")
    lines.append("  end")
    if invariants not in ("", "-"):
        lines += ["", "  // ROW INVARIANTS"] + open(invariants).read().rstrip("\n").split("\n") + [""]
    lines.append("endmodule")
    open(out_path, "w").write("\n".join(lines) + "\n")
    print(f"{len(state)} registers, {len(memories)} memories, {len(free)} left to the row's invariants")


if __name__ == "__main__":
    main()
