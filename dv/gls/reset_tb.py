#!/usr/bin/env python3
"""Write an Icarus testbench that takes a unit netlist out of reset from unknown state.

Usage: reset_tb.py <netlist> <unit> <testbench out> [<reset list>]

Every register and macro starts at X. The inputs are held at zero (no request, no data) through
RESET_CYCLES cycles of reset and SETTLE_CYCLES cycles after it. Then every output is read in each
of the watched cycles (one unless the reset list sets more). A control output (handshakes, status,
interrupts, counts, see CONTROL) that holds an X or Z bit in any of them fails the check. Data
outputs with unknown bits in the last cycle are listed and do not fail it. An output that travels
with a valid output of the same stem (o_err_slot beside o_err_valid, o_done beside o_done_valid) is
data, whatever its name.

A reset list names netlist wires to watch as well, one rule a line:

  watch <cycles>     cycles read after the settling cycles
  known <regex>      every matching wire must be known in every watched cycle
  report <regex>     the last watched cycle in which a matching wire was unknown is printed
"""
import re
import sys

RESET_CYCLES = 16
SETTLE_CYCLES = 4
CONTROL = re.compile(r"valid|ready|irq|cause|busy|idle|done|halt|init|kill|err|abort|"
                     r"overrun|underrun|stat_|level|count|slots|queued|prod|cons|status|enable|inject")


def module_body(text, unit, netlist):
    start = re.search(rf"^module {re.escape(unit)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"reset_tb: module {unit} not found in {netlist}")
    return text[start.end():text.index("endmodule", start.end())]


def ports(body, unit):
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\S+);", body, re.M):
        direction, _, msb, lsb, name = match.groups()
        width = int(msb) - int(lsb) + 1 if msb else 1
        found.append((direction, name, width))
    if not found:
        sys.exit(f"reset_tb: no ports read from {unit}")
    return found


def read_rules(path, body):
    watch = 1
    wires = {"known": [], "report": []}
    if path in (None, "-"):
        return watch, wires
    declared = re.findall(r"^\s*wire\s+(?:\[\d+:\d+\]\s+)?\\(\S+)\s*;", body, re.M)
    for number, raw in enumerate(open(path).read().splitlines(), 1):
        fields = raw.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 2 or fields[0] not in ("watch", "known", "report"):
            sys.exit(f"reset_tb: rule line {number} not understood: {raw}")
        if fields[0] == "watch":
            watch = int(fields[1])
            continue
        matches = [name for name in declared if re.search(fields[1], name)]
        if not matches:
            sys.exit(f"reset_tb: no netlist wire matches {fields[1]}")
        wires[fields[0]] += matches
    return watch, wires


def is_control(name, names):
    stem = name.rsplit("_", 1)[0]
    if f"{stem}_valid" in names and name != f"{stem}_valid":
        return False
    if f"{name}_valid" in names:
        return False
    return bool(CONTROL.search(name))


def main():
    netlist, unit, out = sys.argv[1:4]
    text = open(netlist).read()
    body = module_body(text, unit, netlist)
    port_list = ports(body, unit)
    watch, wires = read_rules(sys.argv[4] if len(sys.argv) > 4 else None, body)
    names = {name for _, name, _ in port_list}
    if "i_clk" not in names or "i_rst_n" not in names:
        sys.exit(f"reset_tb: {unit} has no i_clk or i_rst_n")
    control = [name for direction, name, _ in port_list
               if direction == "output" and is_control(name, names)]
    data = [name for direction, name, _ in port_list
            if direction == "output" and not is_control(name, names)]
    known = [(f"dut.\\{wire} ", wire) for wire in wires["known"]]
    report = [(f"dut.\\{wire} ", wire) for wire in wires["report"]]
    checked = [(name, name) for name in control] + known

    lines = ["`timescale 1ns / 1ps", "", "module tb_gls_reset;", "",
             "  reg i_clk = 1'b0;", "  reg i_rst_n = 1'b0;",
             "  always #1.252 i_clk = ~i_clk;", ""]
    for direction, name, width in port_list:
        if name in ("i_clk", "i_rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        init = " = '0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{init};")
    lines += ["", f"  {unit} dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in port_list))
    lines += ["  );", "",
              f"  integer unknown_cycles [0:{len(checked)}];",
              f"  integer first_unknown [0:{len(checked)}];",
              f"  integer last_report [0:{len(report)}];",
              "  integer unknown_control = 0;", "  integer unknown_internal = 0;",
              "  integer unknown_data = 0;", "  integer cycle;", "",
              "  initial begin",
              f"    for (cycle = 0; cycle <= {len(checked)}; cycle = cycle + 1) begin",
              "      unknown_cycles[cycle] = 0;", "      first_unknown[cycle] = -1;", "    end",
              f"    for (cycle = 0; cycle <= {len(report)}; cycle = cycle + 1) last_report[cycle] = -1;",
              f"    repeat ({RESET_CYCLES}) @(posedge i_clk);",
              "    #0.5 i_rst_n = 1'b1;",
              f"    repeat ({SETTLE_CYCLES}) @(posedge i_clk);",
              f"    for (cycle = 0; cycle < {watch}; cycle = cycle + 1) begin",
              "      #0.5;"]
    for index, (expression, _) in enumerate(checked):
        lines += [f"      if ((^{expression}) === 1'bx) begin",
                  f"        if (first_unknown[{index}] < 0) first_unknown[{index}] = cycle;",
                  f"        unknown_cycles[{index}] = unknown_cycles[{index}] + 1;",
                  "      end"]
    for index, (expression, _) in enumerate(report):
        lines.append(f"      if ((^{expression}) === 1'bx) last_report[{index}] = cycle;")
    lines += ["      @(posedge i_clk);", "    end", "    #0.5;"]
    for index, (_, name) in enumerate(checked):
        kind = "control output" if index < len(control) else "internal wire"
        counter = "unknown_control" if index < len(control) else "unknown_internal"
        lines += [f"    if (unknown_cycles[{index}] != 0) begin",
                  f"      $display(\"ERROR {kind} {name} unknown in %0d of {watch} cycles, "
                  f"first in cycle %0d\", unknown_cycles[{index}], first_unknown[{index}]);",
                  f"      {counter} = {counter} + 1;",
                  "    end"]
    for index, (_, name) in enumerate(report):
        lines.append(f"    $display(\"reported wire {name} last unknown in cycle %0d of {watch}\", "
                     f"last_report[{index}]);")
    for name in data:
        lines += [f"    if ((^{name}) === 1'bx) begin",
                  f"      $display(\"data output {name} unknown\");",
                  "      unknown_data = unknown_data + 1;",
                  "    end"]
    lines += [f"    $display(\"{len(control)} control outputs read in {watch} cycles, %0d unknown; "
              f"{len(known)} internal wires, %0d unknown; %0d data outputs unknown\", "
              "unknown_control, unknown_internal, unknown_data);",
              "    if (unknown_control == 0 && unknown_internal == 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED\");",
              "    $finish;", "  end", "", "endmodule", ""]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
