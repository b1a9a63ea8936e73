#!/usr/bin/env python3
"""Gate-level reset check of one unit netlist in Icarus."""

import argparse
import os
import re
import subprocess
import sys

# Last word of a port name that marks a control port
CONTROL_WORDS = {
    "valid", "ready", "offer", "wait", "credit", "busy", "done", "pending", "start",
    "commit", "disable", "rd", "enable", "tvalid", "tready", "psel", "penable",
    "pready", "pslverr", "irq", "bubble",
}
READY_WORDS = {"ready", "tready"}
# Selects come from reset registers, so they are held known like control inputs
HELD_WORDS = CONTROL_WORDS | {"sel"}
RESET_CYCLES = 4
IDLE_CYCLES = 16
FLUSH_CYCLES = 8


def read_ports(netlist, module):
    """Ports of module in declaration order, as (direction, width, name)."""
    header = re.compile(r"^\s*module\s+(\\\S+|\w+)\s*\(")
    port = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;")
    ports = []
    inside = False
    with open(netlist, encoding="utf-8", errors="replace") as text:
        for line in text:
            match = header.match(line)
            if match:
                if inside:
                    break
                inside = match.group(1) == module
                continue
            if inside:
                match = port.match(line)
                if match:
                    high, low = match.group(2), match.group(3)
                    width = abs(int(high) - int(low)) + 1 if high is not None else 1
                    ports.append((match.group(1), width, match.group(4)))
                elif line.strip().startswith("endmodule"):
                    break
    return ports


def extract(netlist, module, path):
    """Copies the module and the netlist modules below it, so a unit of a
    whole-chip netlist compiles on its own."""
    header = re.compile(r"^\s*module\s+(\\\S+|\w+)")
    instance = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(")
    blocks = {}
    name = None
    with open(netlist, encoding="utf-8", errors="replace") as text:
        for line in text:
            if name is None:
                match = header.match(line)
                if match:
                    name = match.group(1)
                    blocks[name] = [line]
                continue
            blocks[name].append(line)
            if line.strip().startswith("endmodule"):
                name = None
    wanted = [module]
    for current in wanted:
        for line in blocks.get(current, []):
            match = instance.match(line)
            if match and match.group(1) in blocks and match.group(1) not in wanted:
                wanted.append(match.group(1))
    with open(path, "w", encoding="utf-8") as out:
        for current in wanted:
            out.writelines(blocks.get(current, []))


def is_control(name):
    return name.rsplit("_", 1)[-1] in CONTROL_WORDS


def testbench(module, ports):
    label = module.lstrip("\\").replace("\\", "/").replace('"', "")
    names = {name for _, _, name in ports}
    has_reset = "rst_n" in names
    inputs = [p for p in ports if p[0] == "input" and p[2] not in ("clk", "rst_n")]
    outputs = [p for p in ports if p[0] == "output"]
    checked = [p for p in outputs if is_control(p[2])] if has_reset else outputs
    if not checked:
        raise SystemExit(f"gate_reset {module}: no output to check")
    lines = ["`timescale 1ns / 10ps", "module sj_gate_reset_tb;", ""]
    lines.append("  logic clk = 1'b0;")
    if has_reset:
        lines.append("  logic rst_n = 1'bx;")
    for _, width, name in inputs:
        value = "'0" if has_reset and name.rsplit("_", 1)[-1] in HELD_WORDS else "'x"
        lines.append(f"  logic [{width - 1}:0] {name} = {value};")
    for _, width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines += ["", f"  {module} u_dut ("]
    connections = [f"      .{name}({name})" for _, _, name in ports]
    lines.append(",\n".join(connections))
    lines += ["  );", "", "  always #1 clk = !clk;", ""]
    total = sum(width for _, width, _ in checked)
    lines.append(f"  wire [{total - 1}:0] checked = {{{', '.join(n for _, _, n in checked)}}};")
    lines += [
        "  int checks = 0;",
        "",
        "  task automatic fail(string message);",
        f'    $display("FAIL gate_reset {label}: %s at %0.1f ns", message, $realtime);',
        "    $fatal(1);",
        "  endtask",
        "",
    ]
    if has_reset:
        ready = [n for _, _, n in inputs if n.rsplit("_", 1)[-1] in READY_WORDS]
        lines += [
            "  initial begin",
            "    #0.25;",
            '    rst_n = $test$plusargs("no_reset") ? 1\'b1 : 1\'b0;',
            f"    repeat ({RESET_CYCLES}) @(negedge clk);",
            "    rst_n = 1'b1;",
            f"    repeat ({IDLE_CYCLES}) @(negedge clk);",
            f'    $display("PASS gate_reset {label} (%0d checks, {len(checked)} control outputs)",'
            " checks);",
            "    $finish;",
            "  end",
            "",
            "  // Ready inputs change at random, other control inputs stay idle",
            "  always @(negedge clk) begin",
        ]
        lines += [f"    {n} = $urandom;" for n in ready]
        lines += [
            "    #0.5;",
            "    if ($time > 2) begin",
            "      checks++;",
            '      if ($isunknown(checked)) fail($sformatf("control outputs %b, reset %b",'
            " checked, rst_n));",
            "    end",
            "  end",
        ]
    else:
        lines += [
            "  // No reset: known inputs must flush every output",
            "  always @(negedge clk) begin",
        ]
        for _, width, name in inputs:
            words = (width + 31) // 32
            value = ", ".join(["$urandom"] * words)
            lines.append(f"    {name} = {width}'({{{value}}});")
        lines += [
            "  end",
            "",
            "  initial begin",
            f"    repeat ({FLUSH_CYCLES}) @(negedge clk);",
            f"    repeat ({IDLE_CYCLES}) begin",
            "      #0.5;",
            "      checks++;",
            '      if ($isunknown(checked)) fail("outputs unknown after known inputs");',
            "      @(negedge clk);",
            "    end",
            f'    $display("PASS gate_reset {label} (%0d checks, {len(checked)} outputs flushed)",'
            " checks);",
            "    $finish;",
            "  end",
        ]
    lines += ["", "endmodule", ""]
    return "\n".join(lines), checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("out", help="run folder, outside the repository")
    parser.add_argument("--no-reset", action="store_true", help="never assert the reset")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    cells = os.path.join(os.environ["FLOW_HOME"], "platforms/asap7/verilog/stdcell")
    os.makedirs(args.out, exist_ok=True)
    ports = read_ports(args.netlist, args.module)
    if not ports:
        print(f"FAIL gate_reset {args.module}: no such module in {args.netlist}")
        return 1
    text, checked = testbench(args.module, ports)
    netlist = os.path.join(args.out, "gate_reset_netlist.v")
    extract(args.netlist, args.module, netlist)
    tb = os.path.join(args.out, "gate_reset_tb.sv")
    with open(tb, "w", encoding="utf-8") as out:
        out.write(text)
    with open(os.path.join(args.out, "gate_reset_ports.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(f"{d} {w} {n}" for d, w, n in ports) + "\n")

    models = sorted(os.path.join(root, "syn/models", f)
                    for f in os.listdir(os.path.join(root, "syn/models")))
    stdcells = sorted(os.path.join(cells, f) for f in os.listdir(cells) if "RVT" in f)
    vvp = os.path.join(args.out, "gate_reset.vvp")
    log = os.path.join(args.out, "gate_reset.log")
    compile_cmd = ["iverilog", "-g2012", "-o", vvp, "-s", "sj_gate_reset_tb", tb, netlist,
                   *stdcells, os.path.join(cells, "empty.v"), *models]
    run_cmd = ["vvp", "-n", vvp] + (["+no_reset"] if args.no_reset else [])
    with open(log, "w", encoding="utf-8") as out:
        status = subprocess.call(compile_cmd, stdout=out, stderr=subprocess.STDOUT)
        if status == 0:
            status = subprocess.call(run_cmd, stdout=out, stderr=subprocess.STDOUT)
    with open(log, encoding="utf-8", errors="replace") as text:
        result = [line.rstrip() for line in text if line.startswith(("PASS", "FAIL"))]
    if status == 0 and result and result[-1].startswith("PASS"):
        print(result[-1])
        return 0
    print(result[-1] if result else f"FAIL gate_reset {args.module}: see {log}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
