#!/usr/bin/env python3
"""Write an Icarus testbench that takes a unit netlist out of reset from unknown state.

Usage: reset_tb.py <netlist> <unit> <testbench out>

Every register and macro starts at X. The inputs are held at zero (no request, no data) through
RESET_CYCLES cycles of reset and SETTLE_CYCLES cycles after it. Then every output is read. A
control output (handshakes, status, interrupts, counts, see CONTROL) that holds an X or Z bit fails
the check. Data outputs with unknown bits are listed and do not fail it. An output that travels
with a valid output of the same stem (o_err_slot beside o_err_valid) is data, whatever its name.
"""
import re
import sys

RESET_CYCLES = 16
SETTLE_CYCLES = 4
CONTROL = re.compile(r"valid|ready|irq|cause|busy|idle|done|halt|init|kill|err|abort|"
                     r"overrun|underrun|stat_|level|count|slots|queued|prod|cons|status|enable|inject")


def ports(netlist, unit):
    text = open(netlist).read()
    start = re.search(rf"^module {re.escape(unit)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"reset_tb: module {unit} not found in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\S+);", body, re.M):
        direction, _, msb, lsb, name = match.groups()
        width = int(msb) - int(lsb) + 1 if msb else 1
        found.append((direction, name, width))
    if not found:
        sys.exit(f"reset_tb: no ports read from {unit}")
    return found


def is_control(name, names):
    stem = name.rsplit("_", 1)[0]
    if f"{stem}_valid" in names and name != f"{stem}_valid":
        return False
    return bool(CONTROL.search(name))


def main():
    netlist, unit, out = sys.argv[1:4]
    port_list = ports(netlist, unit)
    names = {name for _, name, _ in port_list}
    if "i_clk" not in names or "i_rst_n" not in names:
        sys.exit(f"reset_tb: {unit} has no i_clk or i_rst_n")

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
    lines += ["  );", "", "  integer unknown_control = 0;", "  integer unknown_data = 0;", "",
              "  initial begin",
              f"    repeat ({RESET_CYCLES}) @(posedge i_clk);",
              "    #0.5 i_rst_n = 1'b1;",
              f"    repeat ({SETTLE_CYCLES}) @(posedge i_clk);",
              "    #0.5;"]
    for direction, name, _ in port_list:
        if direction != "output":
            continue
        if is_control(name, names):
            lines += [f"    if ((^{name}) === 1'bx) begin",
                      f"      $display(\"ERROR control output {name} unknown: %b\", {name});",
                      "      unknown_control = unknown_control + 1;",
                      "    end"]
        else:
            lines += [f"    if ((^{name}) === 1'bx) begin",
                      f"      $display(\"data output {name} unknown\");",
                      "      unknown_data = unknown_data + 1;",
                      "    end"]
    count = sum(1 for direction, name, _ in port_list
                if direction == "output" and is_control(name, names))
    lines += [f"    $display(\"{count} control outputs read, %0d unknown; "
              "%0d data outputs unknown\", unknown_control, unknown_data);",
              "    if (unknown_control == 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED\");",
              "    $finish;", "  end", "", "endmodule", ""]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
