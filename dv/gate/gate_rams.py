#!/usr/bin/env python3
"""List the fakeram7 and CAM macro instances of a netlist as bench hook lines."""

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
# Image access of the ROM macros and the fault hook of the CAM macros, one
# case item per ROM or CAM, numbered as the generate loops number them
ROM_PUT = "    {index}: {path}.mem[row] = data;"
ROM_GET = "    {index}: return {path}.mem[row];"
CAM_HOOK = """    {index}: begin
      {path}.fault_kind  = kind;
      {path}.fault_entry = entry;
      {path}.fault_bit   = bit_pos;
      {path}.fault_value = value;
    end"""
ROM_LOOP = re.compile(r"g_rom\[(\d+)\]")
CAM_LOOP = re.compile(r"g_cam\[(\d+)\]")
SHAPE = re.compile(r"fakeram7_(\d+)x(\d+)$")
CAM_MACRO = "abr_cam_macro"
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
    roms = {}
    cams = {}

    def number(loop, path, kind):
        match = loop.search(path)
        if match is None:
            sys.exit(f"gate_rams: {kind} {path} is not inside a numbered loop")
        return int(match.group(1))

    def walk(module, path):
        for cell, name in children.get(module, []):
            here = path + "." + ref(name)
            if cell.startswith("fakeram7_"):
                rams.append(here)
                if ROM_LOOP.search(here):
                    roms.setdefault(number(ROM_LOOP, here, "ROM"), []).append((cell, here))
            elif cell == CAM_MACRO:
                cams.setdefault(number(CAM_LOOP, here, "CAM"), []).append(here)
            elif cell in children:
                walk(cell, here)

    walk(args.top, "dut")
    if not rams:
        sys.exit(f"gate_rams: no fakeram7 instance under {args.top}")
    for kind, found in (("ROM", roms), ("CAM", cams)):
        if not found or sorted(found) != list(range(len(found))) or \
                any(len(macros) != 1 for macros in found.values()):
            sys.exit(f"gate_rams: {kind} macros numbered {sorted(found)}, one each from 0 expected")
    shapes = {SHAPE.match(macros[0][0]).groups() for macros in roms.values()}
    if len(shapes) != 1:
        sys.exit(f"gate_rams: ROM macros of {len(shapes)} shapes")

    print(f"localparam int NumRams = {len(rams)};")
    for index, path in enumerate(rams):
        print(HOOK.format(index=index, path=path))

    rows, width = shapes.pop()
    print(f"localparam int NumRomMacros = {len(roms)};")
    print(f"localparam int RomRows = {rows};")
    print(f"localparam int RomRowBits = {width};")
    print("task automatic rom_put(input int rom, input int row, input logic [RomRowBits-1:0] data);")
    print("  case (rom)")
    for index in sorted(roms):
        print(ROM_PUT.format(index=index, path=roms[index][0][1]))
    print("    default: ;")
    print("  endcase")
    print("endtask")
    print("function automatic logic [RomRowBits-1:0] rom_get(input int rom, input int row);")
    print("  case (rom)")
    for index in sorted(roms):
        print(ROM_GET.format(index=index, path=roms[index][0][1]))
    print("    default: return 'x;")
    print("  endcase")
    print("endfunction")

    print(f"localparam int NumCamMacros = {len(cams)};")
    print("task automatic cam_hook(input int cam, input int kind, input int entry, input int bit_pos,")
    print("                        input logic value);")
    print("  case (cam)")
    for index in sorted(cams):
        print(CAM_HOOK.format(index=index, path=cams[index][0]))
    print("    default: ;")
    print("  endcase")
    print("endtask")


if __name__ == "__main__":
    main()
