#!/usr/bin/env python3
# Lockstep testbench of a unit and its gate-level model

import argparse
import re
import sys


def ports_of(model, name):
    text = open(model).read()
    body = re.search(r"^module\s+" + re.escape(name) + r"\b(.*?)^endmodule", text, re.S | re.M)
    if not body:
        sys.exit(f"compare_tb: no module {name} in {model}")
    ports = []
    for direction, width, port in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;", body.group(1), re.M
    ):
        ports.append((direction, int(width) + 1 if width else 1, port))
    return ports


def pairs(items, what):
    result = {}
    for item in items:
        if "=" not in item:
            sys.exit(f"compare_tb: {what} {item} is not port=value")
        key, value = item.split("=", 1)
        result[key] = value
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--gate", required=True)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("--mask", action="append", default=[], help="input=and-mask")
    parser.add_argument("--qualify", action="append", default=[], help="output=valid output")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    ports = ports_of(args.model, args.gate)
    masks = pairs(args.mask, "mask")
    qualifiers = pairs(args.qualify, "qualifier")
    names = {port for _, _, port in ports}
    for port in list(masks) + list(qualifiers) + list(qualifiers.values()):
        if port not in names:
            sys.exit(f"compare_tb: {args.gate} has no port {port}")
    for port in (args.clock, args.reset):
        if port not in names:
            sys.exit(f"compare_tb: {args.gate} has no port {port}")

    inputs = [(w, p) for d, w, p in ports if d == "input" and p not in (args.clock, args.reset)]
    outputs = [(w, p) for d, w, p in ports if d == "output"]
    lines = []
    out = lines.append

    out(f"// Lockstep check of {args.unit} against its gate-level model")
    out("")
    out(f"module tb_compare_{args.unit};")
    out("")
    out("  logic clk = 1'b0;")
    out("  logic rst_n = 1'b0;")
    for width, port in inputs:
        out(f"  logic [{width - 1}:0] {port} = '0;")
    for width, port in outputs:
        out(f"  logic [{width - 1}:0] rtl_{port}, gate_{port};")
    out("")
    for prefix, module in (("rtl", args.unit), ("gate", args.gate)):
        connections = [f".{args.clock}(clk)", f".{args.reset}(rst_n)"]
        connections += [f".{port}({port})" for _, port in inputs]
        connections += [f".{port}({prefix}_{port})" for _, port in outputs]
        out(f"  {module} u_{prefix} (")
        out("      " + ",\n      ".join(connections))
        out("  );")
        out("")
    out("  always #2 clk = !clk;")
    out("")
    out("  int unsigned cycles = 0;")
    out("  int unsigned mismatches = 0;")
    out("")
    out("  // Compare each output just before the inputs change")
    out("  task automatic compare();")
    for width, port in outputs:
        condition = f"rtl_{port} !== gate_{port}"
        if port in qualifiers:
            valid = qualifiers[port]
            condition = f"rtl_{valid} === 1'b1 && ({condition})"
        out(f"    if ({condition}) begin")
        out("      mismatches++;")
        out("      if (mismatches <= 10)")
        out(f'        $display("compare: cycle %0d, {port} rtl %h gate %h", cycles, rtl_{port}, gate_{port});')
        out("    end")
    out("  endtask")
    out("")
    out("  // Draw new inputs on the falling edge")
    out("  task automatic draw();")
    for width, port in inputs:
        words = (width + 31) // 32
        value = "{" + ", ".join(["$urandom()"] * words) + "}"
        value = f"{width}'({value})"
        if port in masks:
            value = f"{value} & {width}'({masks[port]})"
        out(f"    {port} = {value};")
    out("  endtask")
    out("")
    out("  initial begin")
    out("    int unsigned seed;")
    out('    if (!$value$plusargs("seed=%d", seed)) seed = 1;')
    out("    void'($urandom(seed));")
    out(f'    $display("compare: {args.unit} against {args.gate}, seed %0d, {args.cycles} cycles", seed);')
    out("    repeat (8) begin")
    out("      @(negedge clk);")
    out("      draw();")
    out("    end")
    out("    rst_n = 1'b1;")
    out('    $display("compare: reset released");')
    out(f"    repeat ({args.cycles}) begin")
    out("      @(negedge clk);")
    out("      cycles++;")
    out("      compare();")
    out("      draw();")
    out(f"      if (cycles % {max(args.cycles // 4, 1)} == 0)")
    out('        $display("compare: %0d cycles, %0d mismatches", cycles, mismatches);')
    out("    end")
    out("    if (mismatches != 0) begin")
    out('      $display("compare: 0 passed, 1 failed");')
    out('      $fatal(1, "compare: %0d mismatches", mismatches);')
    out("    end")
    out('    $display("compare: 1 passed, 0 failed");')
    out("    $finish;")
    out("  end")
    out("")
    out("endmodule")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"compare_tb: {len(inputs)} inputs, {len(outputs)} outputs of {args.gate} in {args.output}")


if __name__ == "__main__":
    main()
