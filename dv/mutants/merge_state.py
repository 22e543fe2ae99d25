#!/usr/bin/env python3
# Usage: merge_state.py IN.il OUT.il KEEP
#
# Every register and RAM of the mutated copy (u_gate) of tw_miter is merged
# into its partner in the original (u_gold), except the registers of KEEP.
# The merge is sound because it asserts in every cycle that both copies
# compute the same next value of each merged register and write the same
# words: from an equal start, separate state would then stay equal.

import re
import sys


def parse(lines):
    items = []
    pending = []
    index = 0
    while index < len(lines):
        line = lines[index]
        stripped = line.strip()
        if stripped.startswith("attribute "):
            pending.append(line)
            index += 1
            continue
        if stripped.startswith("cell "):
            block = [line]
            index += 1
            while lines[index].strip() != "end":
                block.append(lines[index])
                index += 1
            block.append(lines[index])
            items.append({"kind": "cell", "attributes": pending, "lines": block})
        elif stripped.startswith(("process ", "switch ")):
            sys.exit("processes left in the miter")
        else:
            kind = stripped.split(" ", 1)[0] if stripped else "blank"
            items.append({"kind": kind, "attributes": pending, "lines": [line]})
        pending = []
        index += 1
    return items, pending


def cell_info(item):
    header = item["lines"][0].split()
    info = {"type": header[1], "name": header[2], "parameters": {}, "ports": {}}
    for line in item["lines"][1:-1]:
        words = line.strip().split(" ", 2)
        if words[0] == "parameter":
            info["parameters"][words[1]] = words[2]
        elif words[0] == "connect":
            info["ports"][words[1]] = words[2]
    return info


class Builder:
    def __init__(self):
        self.wires = []
        self.cells = []
        self.connects = []
        self.count = 0

    def fresh(self, width=1):
        self.count += 1
        name = f"$merge${self.count}"
        self.wires.append(f"  wire width {width} {name}")
        return name

    def cell(self, kind, parameters, ports):
        self.count += 1
        block = [f"  cell {kind} $merge$cell${self.count}"]
        block += [f"    parameter {key} {value}" for key, value in parameters.items()]
        block += [f"    connect {key} {value}" for key, value in ports.items()]
        block.append("  end")
        self.cells += block

    def binary(self, kind, left, right, width, out_width=1):
        out = self.fresh(out_width)
        self.cell(kind, {"\\A_SIGNED": "0", "\\B_SIGNED": "0", "\\A_WIDTH": str(width),
                         "\\B_WIDTH": str(width), "\\Y_WIDTH": str(out_width)},
                  {"\\A": left, "\\B": right, "\\Y": out})
        return out

    def unary(self, kind, value, width):
        out = self.fresh()
        self.cell(kind, {"\\A_SIGNED": "0", "\\A_WIDTH": str(width), "\\Y_WIDTH": "1"},
                  {"\\A": value, "\\Y": out})
        return out

    def check(self, condition, name):
        block = [f"  cell $assert \\{name}", f"    connect \\A {condition}", "    connect \\EN 1'1", "  end"]
        self.cells += block


def main():
    source, target, keep_list = sys.argv[1:4]
    keep = set() if keep_list in ("", "-") else set(keep_list.split(","))
    text = open(source).read().split("\n")
    start = next(i for i, line in enumerate(text) if line.startswith("module \\tw_miter"))
    stop = next(i for i in range(start, len(text)) if text[i] == "end")
    items, trailing = parse(text[start + 1:stop])

    registers = {}
    reads = []
    writes = {}
    memories = {}
    for item in items:
        if item["kind"] == "cell":
            info = cell_info(item)
            item["info"] = info
            if info["type"] in ("$dff", "$ff"):
                match = re.fullmatch(r"\$driver\$u_(gold|gate)\.(.+)", info["name"])
                if match:
                    registers[(match.group(1), match.group(2))] = item
                elif "u_gold." in info["name"] or "u_gate." in info["name"]:
                    sys.exit(f"register {info['name']} is not named after a variable of a copy")
            elif "dff" in info["type"] or "latch" in info["type"] or info["type"] in ("$sr", "$anyinit"):
                sys.exit(f"register {info['name']} of type {info['type']} is not handled")
            elif info["type"] == "$memrd_v2":
                reads.append(item)
            elif info["type"] == "$memwr_v2":
                memid = info["parameters"]["\\MEMID"].strip('"')
                writes[(memid, info["parameters"]["\\PORTID"])] = item
            elif info["type"] not in ("$assert", "$assume", "$check", "$anyseq", "$anyconst",
                                      "$initstate") and "mem" in info["type"]:
                sys.exit(f"memory cell {info['name']} of type {info['type']} is not handled")
        elif item["kind"] == "memory":
            memories[item["lines"][0].split()[-1]] = item

    builder = Builder()
    removed = set()
    merged = 0
    for (copy, path), item in sorted(registers.items()):
        if copy != "gate":
            continue
        gold = registers.get(("gold", path))
        if gold is None:
            sys.exit(f"register {path} of the mutated copy has no partner")
        if any(path == name or path.startswith(name + ".") or path.startswith(name + "[")
               for name in keep):
            continue
        gate_info, gold_info = item["info"], gold["info"]
        width = gate_info["parameters"]["\\WIDTH"]
        if width != gold_info["parameters"]["\\WIDTH"]:
            sys.exit(f"register {path} differs in width between the copies")
        gate_ports, gold_ports = gate_info["ports"], gold_info["ports"]
        builder.connects.append("  connect " + gate_ports["\\Q"] + " " + gold_ports["\\Q"])
        same = builder.binary("$eq", gold_ports["\\D"], gate_ports["\\D"], int(width))
        builder.check(same, f"same_next.{path}")
        removed.add(id(item))
        merged += 1
    for (copy, path), item in registers.items():
        if copy == "gold" and ("gate", path) not in registers:
            sys.exit(f"register {path} of the original has no partner")

    # RAMs: the copy's reads go to the original's array, and its writes must
    # equal the original's.
    rams = 0
    for name, item in memories.items():
        if not name.startswith("\\u_gate."):
            continue
        partner = "\\u_gold." + name[len("\\u_gate."):]
        if partner not in memories:
            sys.exit(f"memory {name} has no partner")
        if name[len("\\u_gate."):] in keep:
            sys.exit(f"memory {name} cannot be kept apart")
        removed.add(id(item))
        rams += 1
    for item in reads:
        info = item["info"]
        memid = info["parameters"]["\\MEMID"]
        if memid.startswith('"\\\\u_gate.'):
            new = memid.replace('"\\\\u_gate.', '"\\\\u_gold.', 1)
            item["lines"] = [line.replace(f"parameter \\MEMID {memid}", f"parameter \\MEMID {new}")
                             for line in item["lines"]]
    for (memid, port), item in writes.items():
        if not memid.startswith("\\\\u_gate."):
            continue
        gold = writes.get(("\\\\u_gold." + memid[len("\\\\u_gate."):], port))
        if gold is None:
            sys.exit(f"write port {port} of {memid} has no partner")
        gate_ports, gold_ports = item["info"]["ports"], gold["info"]["ports"]
        width = int(item["info"]["parameters"]["\\WIDTH"])
        abits = int(item["info"]["parameters"]["\\ABITS"])
        same_enable = builder.binary("$eq", gold_ports["\\EN"], gate_ports["\\EN"], width)
        idle = builder.unary("$logic_not", gold_ports["\\EN"], width)
        same_address = builder.binary("$eq", gold_ports["\\ADDR"], gate_ports["\\ADDR"], abits)
        same_data = builder.binary("$eq", gold_ports["\\DATA"], gate_ports["\\DATA"], width)
        same_word = builder.binary("$logic_and", same_address, same_data, 1)
        harmless = builder.binary("$logic_or", idle, same_word, 1)
        name = memid[len("\\\\u_gate."):]
        builder.check(builder.binary("$logic_and", same_enable, harmless, 1), f"same_write.{name}.{port}")
        removed.add(id(item))

    body = []
    for item in items:
        if id(item) in removed:
            continue
        body += item["attributes"] + item["lines"]
    out = text[:start + 1] + builder.wires + body + trailing + builder.cells + builder.connects + text[stop:]
    open(target, "w").write("\n".join(out))
    print(f"{merged} registers and {rams} memories merged, {len(keep)} kept apart")


if __name__ == "__main__":
    main()
