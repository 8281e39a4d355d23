#!/usr/bin/env python3
"""Put a unit netlist under a wrapper with the unit's name and the RTL registers its test reads.

Usage: wrap.py <netlist> <unit> <probe list or -> <netlist out> <wrapper out> [<unit RTL>]

The netlist module is renamed <unit>_gate. The wrapper has the same ports and adds, under their
RTL names, the registers that the unit test reads through the hierarchy, each taken from the
outputs of the flip-flops that synthesis named after its bits. A probe list has one register a
line:

  bits <name> <width>        a register of width bits
  onehot <name> <states>     a state register, reset to state 0, that synthesis recoded one-hot
  port <name> <instance.port>  a net read from the output of a module that synthesis kept
  struct <name> <width> <type>  a packed array of a packed structure declared in the unit's RTL

A structure probe takes the typedef of <type> from the unit's RTL, with the module's local
parameters declared before it, and gives the register that type, so that a test can read its
fields. It needs the unit's RTL.

Synthesis numbers the one-hot bits in its own order, so such a register reads as 0 in its reset
state and as 1 in every other state, which is all that a comparison with the reset state needs.
The wrapper checks that a clock edge in reset leaves bit 0 alone set.

Given the unit's RTL, the wrapper takes its package imports and parameters, so that an instance
that sets them (mh_bdm sets N_REQ of mh_bus) elaborates. The netlist was synthesized with the
default values, and the wrapper stops the simulation when an instance sets another value.

Given the unit's RTL, a port that the RTL declares with a named type (a structure or an enum)
keeps that type on the wrapper, so that a testbench can read its fields through the hierarchy
(the top-level testbench reads o_bits.last of mh_tdec). The netlist has such a port as a plain
vector of the same width, which the wrapper checks.
"""
import re
import sys


def read_ports(text, unit):
    start = re.search(rf"^module {re.escape(unit)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"wrap: module {unit} not found")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    for match in re.finditer(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\S+);", body, re.M):
        direction, width, name = match.groups()
        ports.append((direction, (width or "").strip(), name))
    return ports


def flop_output(text, name, index):
    """Net driven by the flip-flop that synthesis named after bit index of register name."""
    pattern = (r"DFFHQx4_ASAP7_75t_R \\" + re.escape(f"{name}[{index}]") +
               r"\$_\w+\s*\(\s*\.CLK\([^)]*\),\s*\.D\([^)]*\),\s*\.Q\(([^)]*)\)")
    matches = re.findall(pattern, text)
    if len(matches) != 1:
        sys.exit(f"wrap: {len(matches)} flip-flops found for {name}[{index}]")
    return matches[0].strip() + " "


def port_lines(name, path, text):
    """Net name taken from an output of an instance that synthesis kept as its own module."""
    instance, _, port = path.rpartition(".")
    starts = [m.end() for m in re.finditer(rf"^\s*\\?\S+\s+{re.escape(instance)}\s*\(", text, re.M)]
    if len(starts) != 1 or f".{port}(" not in text[starts[0]:text.index(");", starts[0])]:
        sys.exit(f"wrap: no single kept instance {instance} with port {port}")
    return [f"  logic {name};", f"  assign {name} = gate.{instance}.{port};"]


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def after_module(path, unit):
    """The unit's RTL from its module name on, without comments."""
    text = strip_comments(open(path).read())
    head = re.search(rf"^module {re.escape(unit)}\b", text, re.M)
    if not head:
        sys.exit(f"wrap: module {unit} not found in {path}")
    return text[head.end():]


def rtl_header(path, unit):
    """Package imports and parameter declarations (type, name, default) of the unit's RTL."""
    rest = after_module(path, unit)
    imports = re.findall(r"^\s*(import\s+\w+::\*;)", rest[:rest.index("(")], re.M)
    params = []
    block = re.match(r"(?:\s*import\s+\w+::\*;)*\s*#\((.*?)\)\s*\(", rest, re.S)
    if block:
        for decl in block.group(1).split(","):
            found = re.match(r"\s*parameter\s+(.*?)\s*(\w+)\s*=\s*(.+?)\s*$", decl, re.S)
            if not found:
                sys.exit(f"wrap: parameter not understood in {path}: {decl.strip()}")
            params.append(found.groups())
    return imports, params


def rtl_port_types(path, unit):
    """Named type of each port of the unit's RTL that is not declared as logic."""
    rest = after_module(path, unit)
    block = re.match(r"(?:\s*import\s+\w+::\*;)*\s*(?:#\(.*?\)\s*)?\((.*?)\);", rest, re.S)
    if not block:
        sys.exit(f"wrap: port list of {unit} not found in {path}")
    types = {}
    for decl in block.group(1).split(","):
        found = re.match(r"\s*(input|output)\s+(.*?)\s*(\w+)\s*$", decl, re.S)
        if not found:
            sys.exit(f"wrap: port not understood in {path}: {decl.strip()}")
        kind = " ".join(found.group(2).split())
        if not kind or re.match(r"(logic|wire|bit)\b|\[", kind):
            continue
        if not re.fullmatch(r"(\w+::)?\w+(\s*\[[^\]]+\])*", kind):
            sys.exit(f"wrap: port type not understood in {path}: {kind}")
        types[found.group(3)] = kind
    return types


def rtl_struct(path, unit, type_name):
    """Typedef of a packed structure of the unit's RTL and the local parameters declared before it."""
    if not path:
        sys.exit(f"wrap: the structure {type_name} needs the unit's RTL")
    text = re.sub(r"//[^\n]*", "", open(path).read())
    head = re.search(rf"^module {re.escape(unit)}\b", text, re.M)
    found = re.search(r"typedef\s+struct\s+packed\s*\{[^{}]*\}\s*" + re.escape(type_name) + r"\s*;",
                      text[head.end():] if head else "")
    if not found:
        sys.exit(f"wrap: no packed structure {type_name} in {path}")
    before = text[head.end():head.end() + found.start()]
    params = [" ".join(line.split()) for line in re.findall(r"^\s*localparam\b[^;]*;", before, re.M)]
    return params + [" ".join(found.group(0).split())]


def probe_lines(spec, text, rtl=None, unit=None):
    lines = []
    declared = set()
    for number, raw in enumerate(spec.splitlines(), 1):
        fields = raw.split()
        if not fields or fields[0].startswith("#"):
            continue
        known = fields[0] in ("bits", "onehot", "port") and len(fields) == 3
        if not (known or (fields[0] == "struct" and len(fields) == 4)):
            sys.exit(f"wrap: probe line {number} not understood: {raw}")
        if fields[0] == "port":
            lines += port_lines(fields[1], fields[2], text)
            continue
        if fields[0] == "struct":
            name, count, type_name = fields[1], int(fields[2]), fields[3]
            for line in rtl_struct(rtl, unit, type_name):
                if line not in declared:
                    declared.add(line)
                    lines.append(f"  {line}")
            nets = [flop_output(text, name, i) for i in range(count)]
            lines.append(f"  logic [{count - 1}:0] {name}_bits;")
            lines += [f"  assign {name}_bits[{i}] = gate.{net};" for i, net in enumerate(nets)]
            lines.append(f"  {type_name} [{count} / $bits({type_name}) - 1:0] {name};")
            lines.append(f"  assign {name} = {name}_bits;")
            lines.append("  initial begin")
            lines.append(f"    if ({count} % $bits({type_name}) != 0) $fatal(1, \"{name}: {count} bits are no "
                         f"whole number of {type_name}\");")
            lines.append("  end")
            continue
        kind, name, count = fields[0], fields[1], int(fields[2])
        scope, _, leaf = name.rpartition(".")
        nets = [flop_output(text, name, i) for i in range(count)]
        if kind == "bits":
            body = [f"logic [{count - 1}:0] {leaf};"]
            body += [f"assign {leaf}[{i}] = gate.{net};" for i, net in enumerate(nets)]
        else:
            width = max(1, (count - 1).bit_length())
            body = [f"logic [{count - 1}:0] {leaf}_code;", f"logic [{width - 1}:0] {leaf};"]
            body += [f"assign {leaf}_code[{i}] = gate.{net};" for i, net in enumerate(nets)]
            body += [f"assign {leaf} = {width}'({leaf}_code != {count}'d1);",
                     "logic in_reset = 1'b0;",
                     "always @(posedge i_clk) begin",
                     f"  if (in_reset && {leaf}_code != {count}'d1) begin",
                     f"    $error(\"{name} left reset as %b, not state 0\", {leaf}_code);",
                     "  end",
                     "  in_reset <= !i_rst_n;",
                     "end"]
        if scope:
            lines.append(f"  if (1) begin : {scope}")
            lines += [f"    {line}" for line in body]
            lines.append("  end")
        else:
            lines += [f"  {line}" for line in body]
    return lines


def main():
    netlist, unit, probes, netlist_out, wrapper_out = sys.argv[1:6]
    imports, params = rtl_header(sys.argv[6], unit) if len(sys.argv) > 6 else ([], [])
    types = rtl_port_types(sys.argv[6], unit) if len(sys.argv) > 6 else {}
    text = open(netlist).read()
    ports = read_ports(text, unit)
    missing = set(types) - {name for _, _, name in ports}
    if missing:
        sys.exit(f"wrap: ports of the RTL not in the netlist: {' '.join(sorted(missing))}")
    renamed, count = re.subn(rf"^module {re.escape(unit)}(\s*\()", rf"module {unit}_gate\1", text,
                             flags=re.M)
    if count != 1:
        sys.exit(f"wrap: {count} definitions of {unit}")
    spec = "" if probes == "-" else open(probes).read()

    lines = [f"module {unit}"] + [f"  {line}" for line in imports]
    if params:
        lines.append("#(")
        lines.append(",\n".join(f"    parameter {kind} {name} = {value}" for kind, name, value in params))
        lines.append(") (")
    elif imports:
        lines.append("(")
    else:
        lines[-1] += " ("
    lines.append(",\n".join("    " + " ".join(part for part in (direction, types.get(name) or "wire",
                                                                  "" if name in types else width, name) if part)
                             for direction, width, name in ports))
    lines.append(");")

    # typed outputs through a vector of the netlist's width
    typed_outputs = [(width, name) for direction, width, name in ports
                     if direction == "output" and name in types]
    if typed_outputs:
        lines.append("")
    for width, name in typed_outputs:
        cast = f"{types[name]}'({name}_gate)" if "[" not in types[name] else f"{name}_gate"
        lines += [f"  wire {width + ' ' if width else ''}{name}_gate;", f"  assign {name} = {cast};"]

    lines += ["", f"  {unit}_gate gate ("]
    lines.append(",\n".join(f"      .{name}({name}_gate)" if (width, name) in typed_outputs else
                             f"      .{name}({name})" for _, width, name in ports))
    lines += ["  );", ""]
    for direction, width, name in ports:
        if name in types:
            msb, lsb = map(int, width[1:-1].split(":")) if width else (0, 0)
            bits = abs(msb - lsb) + 1
            lines += ["  initial begin",
                      f"    if ($bits({name}) != {bits}) $fatal(1, \"{unit}: {name} has {bits} bits in "
                      f"the netlist\");",
                      "  end"]
    for kind, name, value in params:
        lines += ["  initial begin",
                  f"    if ({name} != ({value})) $fatal(1, \"{unit}: the netlist holds {name} = {value}\");",
                  "  end"]
    lines += probe_lines(spec, text, sys.argv[6] if len(sys.argv) > 6 else None, unit)
    lines += ["", "endmodule", ""]
    with open(netlist_out, "w") as out:
        out.write(renamed)
    with open(wrapper_out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
