#!/usr/bin/env python3
# Check of the Liberty cell models against the PDK Verilog cell models

import argparse
import re
import sys

EXHAUSTIVE_INPUTS = 10
RANDOM_STEPS = 2000


def modules_of(text):
    found = {}
    for name, body in re.findall(r"^module\s+(\w+)\s*\(.*?\);(.*?)^endmodule", text, re.S | re.M):
        ports = re.findall(r"^\s*(input|output)\s+(\w+)\s*;", body, re.M)
        found[name] = ([p for d, p in ports if d == "input"], [p for d, p in ports if d == "output"])
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cells", required=True, help="cell models written by cell_models.tcl")
    parser.add_argument("--pdk", nargs="+", required=True, help="PDK Verilog cell models")
    parser.add_argument("--library", required=True, help="renamed cell models to write")
    parser.add_argument("--output", required=True, help="testbench to write")
    args = parser.parse_args()

    text = open(args.cells).read()
    cells = modules_of(text)
    pdk = set()
    for path in args.pdk:
        pdk |= set(re.findall(r"^module\s+(\w+)", open(path).read(), re.M))

    # Rename the Liberty models so that both sets compile side by side
    renamed = re.sub(r"^module\s+(\w+)", r"module \1_lib", text, flags=re.M)
    open(args.library, "w").write(renamed)

    missing = sorted(name for name in cells if name not in pdk)
    if missing:
        sys.exit(f"cell_check: no PDK model of {', '.join(missing)}")

    lines = []
    out = lines.append
    out("// Liberty cell models against the PDK cell models")
    out("")
    out("module tb_cell_check;")
    out("")
    out("  int unsigned compared = 0;")
    out("  int unsigned mismatches = 0;")
    out("  int unsigned cells_done = 0;")
    out("")
    for index, (name, (inputs, outputs)) in enumerate(sorted(cells.items())):
        width = len(inputs)
        out(f"  // {name}")
        out(f"  logic [{max(width, 1) - 1}:0] in_{index} = 'x;")
        for port in outputs:
            out(f"  wire pdk_{index}_{port}, lib_{index}_{port};")
        for prefix, module in (("pdk", name), ("lib", name + "_lib")):
            connections = [f".{p}(in_{index}[{i}])" for i, p in enumerate(inputs)]
            connections += [f".{p}({prefix}_{index}_{p})" for p in outputs]
            out(f"  {module} u_{prefix}_{index} ({', '.join(connections)});")
        exhaustive = "CLK" not in inputs
        if exhaustive and width > EXHAUSTIVE_INPUTS:
            sys.exit(f"cell_check: {name} has {width} inputs, too many to try every value")
        steps = (1 << width) if exhaustive else RANDOM_STEPS
        out("  initial begin")
        out("    #1;")
        out(f"    for (int step = 0; step < {steps}; step++) begin")
        if exhaustive:
            out(f"      in_{index} = {max(width, 1)}'(step);")
        else:
            # Toggle the clock and change the other inputs in separate steps, so that no
            # input races a clock edge
            clock = inputs.index("CLK")
            out("      if (step % 2 == 1) begin")
            out(f"        in_{index}[{clock}] = !in_{index}[{clock}];")
            out("      end else begin")
            out(f"        logic [{width - 1}:0] value = {width}'($urandom());")
            out(f"        value[{clock}] = step == 0 ? 1'b0 : in_{index}[{clock}];")
            out(f"        in_{index} = value;")
            out("      end")
        out("      #1;")
        for port in outputs:
            out(f"      if (pdk_{index}_{port} !== 1'bx) begin")
            out("        compared++;")
            out(f"        if (lib_{index}_{port} !== pdk_{index}_{port}) begin")
            out("          mismatches++;")
            out("          if (mismatches <= 20)")
            out(f'            $display("cell_check: {name}.{port} inputs %b, pdk %b, liberty %b",')
            out(f"                     in_{index}, pdk_{index}_{port}, lib_{index}_{port});")
            out("        end")
            out("      end")
        out("    end")
        out("    cells_done++;")
        out("  end")
        out("")
    out("  initial begin")
    out(f"    wait (cells_done == {len(cells)});")
    out(f'    $display("cell_check: {len(cells)} cells, %0d known outputs compared, %0d mismatches",')
    out("             compared, mismatches);")
    out("    if (mismatches != 0 || compared == 0) begin")
    out('      $display("cell_check: 0 passed, 1 failed");')
    out('      $fatal(1, "cell_check: FAILED");')
    out("    end")
    out('    $display("cell_check: 1 passed, 0 failed");')
    out("    $finish;")
    out("  end")
    out("")
    out("endmodule")
    open(args.output, "w").write("\n".join(lines) + "\n")
    print(f"cell_check: {len(cells)} cells paired with their PDK models")


if __name__ == "__main__":
    main()
