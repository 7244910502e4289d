#!/usr/bin/env python3
"""List the fakeram7 instances of a netlist as bench hook lines."""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(")
# Write probe, stuck-bit hook and weak-cell read hook of one macro, as the
# bench expects them
HOOK = """always @(posedge clk_i) begin
  if (probe_on && {path}.ce_in === 1'b1 && {path}.we_in === 1'b1)
    probe_hit({index}, {path}.addr_in, 39'({path}.wd_in));
  if (fault_on && fault_ram == {index}) begin
    #0.1;
    {path}.mem[fault_addr][fault_bit] = 1'b1;
  end
end
always @(posedge clk_i) begin : weak_{index}
  int hit;
  hit = -1;
  if (weak_on && {path}.ce_in === 1'b1 && {path}.we_in === 1'b0)
    hit = weak_cell({index}, {path}.addr_in);
  if (hit >= 0) begin
    #0.1;
    {path}.rd_out[weak_bit[hit]] = weak_value[hit];
  end
end"""
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "always", "initial"}


def ref(name):
    # An escaped identifier ends at white space, so it needs one before the dot.
    return name + " " if name.startswith("\\") else name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", default="abr_top")
    args = parser.parse_args()

    children = {}
    current = None
    with open(args.netlist, encoding="utf-8") as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                current = match.group(1)
                children[current] = []
                continue
            if current is None or line.lstrip().startswith("endmodule"):
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                children[current].append((match.group(1), match.group(2)))

    if args.top not in children:
        sys.exit(f"gate_rams: module {args.top} not in {args.netlist}")

    rams = []

    def walk(module, path):
        for cell, name in children.get(module, []):
            here = path + "." + ref(name)
            if cell.startswith("fakeram7_"):
                rams.append(here)
            elif cell in children:
                walk(cell, here)

    walk(args.top, "dut")
    if not rams:
        sys.exit(f"gate_rams: no fakeram7 instance under {args.top}")
    print(f"localparam int NumRams = {len(rams)};")
    for index, path in enumerate(rams):
        print(HOOK.format(index=index, path=path))


if __name__ == "__main__":
    main()
