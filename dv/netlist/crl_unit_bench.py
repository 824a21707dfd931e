#!/usr/bin/env python3
# ============================================================================
# crl_unit_bench.py
# Writes the Icarus reset bench of one unit netlist
# ============================================================================

import argparse
import re
import sys

PERIOD_PS = 1876
RESET_CYCLES = 16

PORT = re.compile(r"\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([A-Za-z_][\w$]*)\s*;")


def fail(text):
    print(f"FAIL  {text}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Netlist ports
# ----------------------------------------------------------------------------

def read_ports(path, module):
    try:
        text = open(path).read()
    except OSError as error:
        fail(f"cannot read the netlist: {error}")
    start = re.search(rf"^\s*module\s+{re.escape(module)}\b", text, re.M)
    if start is None:
        fail(f"no module {module} in {path}")
    end = text.find("endmodule", start.end())
    ports = {}
    for line in text[start.end():end].splitlines():
        match = PORT.match(line)
        if match is None and re.match(r"\s*(input|output|inout)\b", line):
            fail(f"port declaration of {module} not parsed: {line.strip()}")
        if match:
            direction, msb, lsb, name = match.groups()
            if msb is not None and int(lsb) != 0:
                fail(f"port {name} of {module} does not start at bit 0")
            ports[name] = (direction, int(msb) + 1 if msb is not None else 1)
    if not ports:
        fail(f"no port declarations in module {module} of {path}")
    if any(direction == "inout" for direction, _ in ports.values()):
        fail(f"{module} has an inout port")
    return ports


# ----------------------------------------------------------------------------
# Control bits
# ----------------------------------------------------------------------------

def select_bits(name, width, words):
    if words == ["all"]:
        return list(range(width))
    if len(words) == 2 and words[0] == "bits":
        bits = [int(bit) for bit in words[1].split(",")]
    elif len(words) == 4 and words[0] == "each" and words[2] == "at":
        size, bit = int(words[1]), int(words[3])
        if width % size != 0:
            fail(f"{name} is {width} bits wide, not a multiple of {size}")
        bits = [element * size + bit for element in range(width // size)]
    elif len(words) == 2 and words[0] == "high":
        bits = list(range(width - int(words[1]), width))
    else:
        fail(f"cannot read the bits of {name}: {' '.join(words)}")
    if not bits or min(bits) < 0 or max(bits) >= width:
        fail(f"bits of {name} outside its {width} bits: {' '.join(words)}")
    return bits


def read_controls(path, unit, ports):
    controls = []
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read the control list: {error}")
    for number, line in enumerate(lines, 1):
        words = line.split("#", 1)[0].split()
        if not words or words[0] != unit:
            continue
        if len(words) < 4:
            fail(f"line {number} of {path} not parsed: {line}")
        name, width = words[1], words[2]
        if name not in ports or ports[name][0] != "output":
            fail(f"{unit} has no output {name} (line {number} of {path})")
        actual = ports[name][1]
        if width != "-" and int(width) != actual:
            fail(f"{name} is {actual} bits wide in the netlist, {width} in {path}")
        controls += [(name, bit, actual) for bit in select_bits(name, actual, words[3:])]
    if not controls:
        fail(f"no control outputs of {unit} in {path}")
    return controls


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

def write_bench(out, module, ports, controls, check_cycles):
    inputs = [name for name, (direction, _) in ports.items()
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    for name in ("clk_i", "rst_ni"):
        if ports.get(name, ("", 0))[0] != "input":
            fail(f"{module} has no input {name}")

    def vector(name):
        width = ports[name][1]
        return f"[{width - 1}:0] " if width > 1 else ""

    def select(name, bit, width):
        return name if width == 1 else f"{name}[{bit}]"

    lines = ["`timescale 1ps / 1ps", "", "module tb_netlist_unit_reset;", ""]
    lines += [f"  localparam integer Period      = {PERIOD_PS};",
              f"  localparam integer ResetCycles = {RESET_CYCLES};",
              f"  localparam integer CheckCycles = {check_cycles};",
              f"  localparam integer Controls    = {len(controls)};", ""]
    lines += ["  reg clk;", "  reg rst_n;"]
    lines += [f"  wire {vector(name)}{name};" for name in ports
              if name not in ("clk_i", "rst_ni")]
    lines += [""]
    lines += [f"  assign {name} = {ports[name][1]}'b0;" for name in inputs]
    lines += ["", f"  {module} u_dut ("]
    connections = [f"    .{name}({'clk' if name == 'clk_i' else 'rst_n' if name == 'rst_ni' else name})"
                   for name in ports]
    lines += [",\n".join(connections), "  );", ""]
    lines += ["  wire [Controls-1:0] control;", ""]
    lines += [f"  assign control[{index}] = {select(name, bit, width)};"
              for index, (name, bit, width) in enumerate(controls)]
    lines += ["", "  function [8*48-1:0] control_name;", "    input integer index;",
              "    case (index)"]
    lines += [f"      {index}: control_name = \"{select(name, bit, width)}\";"
              for index, (name, bit, width) in enumerate(controls)]
    lines += ["      default: control_name = \"?\";", "    endcase", "  endfunction", ""]
    lines += """\
  integer cycle;
  integer unknown;
  integer index;

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Reset asserts on a falling edge and releases after a rising edge, as the
  // engine testbench drives it. The release trails the edge by a quarter
  // period because a zero-delay netlist would otherwise race it.
  initial begin
    rst_n   = 1'bx;
    unknown = 0;
    @(negedge clk) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(Period / 4) rst_n = 1'b1;

    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      for (index = 0; index < Controls; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          unknown = unknown + 1;
          if (unknown <= 16)
            $display("ERROR: %0s is %b %0d cycles after reset", control_name(index),
                     control[index], cycle);
        end
      end
    end

    if (unknown == 0)
      $display("NETLIST RESET PASSED: %0d control outputs known for %0d cycles after reset",
               Controls, CheckCycles);
    else $display("ERROR: %0d unknown control output samples after reset", unknown);
    $finish;
  end

endmodule""".splitlines()
    with open(out, "w") as bench:
        bench.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--controls", required=True)
    parser.add_argument("--cycles", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    module = f"crl_{args.unit}"
    ports = read_ports(args.netlist, module)
    controls = read_controls(args.controls, args.unit, ports)
    write_bench(args.out, module, ports, controls, args.cycles)
    names = sorted({name for name, _, _ in controls})
    print(f"      {len(controls)} control bits of {module}: {' '.join(names)}")


if __name__ == "__main__":
    main()
