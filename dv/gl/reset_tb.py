import re
import sys

# Every reset input (a name ending in rst_n) is held low for RESET_CYCLES with
# the other inputs at zero, then released. The control outputs, every one-bit
# output and every output named as a valid, ready, last or pop vector, must
# be known on every cycle of CHECK_CYCLES after the release. The other outputs
# are data and are only counted.
RESET_CYCLES = 4
CHECK_CYCLES = 32
CONTROL_NAME = re.compile(r"valid|ready|last|pop")


def read_ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^\s*module\s+" + re.escape(top) + r"\b", text, re.M)
    if not start:
        sys.exit(f"module {top} not found in {netlist}")
    end = text.index("endmodule", start.end())
    body = text[start.end():end]
    ports = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;", body, re.M):
        direction, _, msb, lsb, name = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        sys.exit(f"no ports read from {top}")
    return ports


def main():
    netlist, top, out_path = sys.argv[1:4]
    ports = read_ports(netlist, top)
    names = [name for _, name, _ in ports]
    if "clk" not in names:
        sys.exit(f"{top} has no clk port")
    resets = [name for direction, name, _ in ports if direction == "input" and name.endswith("rst_n")]
    if not resets:
        sys.exit(f"{top} has no reset input")
    inputs = [(n, w) for d, n, w in ports if d == "input" and n != "clk" and n not in resets]
    controls = [n for d, n, w in ports if d == "output" and (w == 1 or CONTROL_NAME.search(n))]
    data = [(n, w) for d, n, w in ports if d == "output" and n not in controls]
    if not controls:
        sys.exit(f"{top} has no control output")

    lines = ["`timescale 1ns / 1ps", "", "module tb_gl_reset;", ""]
    lines.append("  logic clk = 1'b0;")
    for name in resets:
        lines.append(f"  logic {name};")
    for name, width in inputs:
        lines.append(f"  logic [{width - 1}:0] {name};")
    for direction, name, width in ports:
        if direction == "output":
            lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  int unsigned unknown_controls = 0;")
    lines.append("  int unsigned unknown_data = 0;")
    lines += ["", "  always #1.5 clk = ~clk;", ""]

    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", ""]

    lines.append("  initial begin")
    for name in resets:
        lines.append(f"    {name} = 1'b0;")
    for name, width in inputs:
        lines.append(f"    {name} = '0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    #0.5;")
    for name in resets:
        lines.append(f"    {name} = 1'b1;")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append("      @(negedge clk);")
    for name in controls:
        lines.append(f"      if ($isunknown({name})) begin")
        lines.append("        unknown_controls++;")
        lines.append(f"        $display(\"unknown control output {name} at %0t\", $time);")
        lines.append("      end")
    for name, _ in data:
        lines.append(f"      if ($isunknown({name})) unknown_data++;")
    lines.append("    end")
    lines.append(f"    $display(\"{len(controls)} control outputs, %0d unknown samples; "
                 f"{len(data)} data outputs, %0d unknown samples\", unknown_controls, unknown_data);")
    lines.append("    if (unknown_controls == 0) $display(\"TEST PASSED\");")
    lines.append("    else $error(\"a control output is unknown after reset\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines += ["", "endmodule", ""]
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
