#!/usr/bin/env python3
"""Reset-from-X testbench for a gate netlist"""

import re
import sys

RESET_CYCLES = 8
CHECK_CYCLES = 64
CONTROL = re.compile(r"(ready|valid)_o$|^irq_o$")


def read_ports(netlist, top):
    text = open(netlist, encoding="utf-8", errors="replace").read()
    match = re.search(rf"^module {re.escape(top)}\s*\((.*?)^endmodule", text, re.M | re.S)
    if not match:
        sys.exit(f"make_reset_tb: no module {top} in {netlist}")
    ports = []
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*)\s*;",
        match.group(1),
        re.M,
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, width, name))
    return ports


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: make_reset_tb.py NETLIST TOP OUTPUT")
    netlist, top, output = sys.argv[1:]
    ports = read_ports(netlist, top)
    names = [name for _, _, name in ports]
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            sys.exit(f"make_reset_tb: {top} has no {needed}")
    control = [(width, name) for direction, width, name in ports
               if direction == "output" and CONTROL.search(name)]
    if not control:
        sys.exit(f"make_reset_tb: {top} has no ready, valid or irq_o output")
    control_bits = sum(width for width, _ in control)

    lines = ["// Reset from X, written by dv/gate/make_reset_tb.py", "",
             "`timescale 1ns / 1ps", "", "module tb_reset_x;", ""]

    # Declare one signal per port
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        range_text = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {kind} {range_text}{name};")
    lines.append("")

    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines.append("  );")
    lines.append("")
    lines.append(f"  wire [{control_bits - 1}:0] control = {{")
    lines.append(",\n".join(f"      {name}" for _, name in control))
    lines.append("  };")

    # Drive every other input to zero with rst_ni low
    drives = "\n".join(f"    {name} = 0;" for direction, _, name in ports
                       if direction == "input" and name not in ("clk_i", "rst_ni"))
    lines.append(f"""
  integer errors;
  integer checks;
  integer cycle;

  task check_known(input [127:0] phase);
    integer bit_index;
    begin
      checks = checks + 1;
      for (bit_index = 0; bit_index < {control_bits}; bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $display("reset_x: control bit %0d is %b %0s (cycle %0d)", bit_index,
                     control[bit_index], phase, cycle);
          end
        end
      end
    end
  endtask

  initial clk_i = 1'b0;
  always #1.5 clk_i = ~clk_i;

  initial begin
    errors = 0;
    checks = 0;
    rst_ni = 1'b0;
{drives}
    $display("reset_x: {top}, {control_bits} control bits: {' '.join(name for _, name in control)}");
    $display("reset_x: rst_ni low for {RESET_CYCLES} cycles");
    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) @(negedge clk_i);
    check_known("in reset");

    rst_ni = 1'b1;
    $display("reset_x: rst_ni released, checking {CHECK_CYCLES} cycles");
    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin
      @(negedge clk_i);
      check_known("after reset");
    end

    if (errors == 0 && checks == {CHECK_CYCLES + 1}) begin
      $display("reset_x: every control bit known in %0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control bits over %0d checks", errors, checks);
    end
    $finish;
  end

endmodule""")
    with open(output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"make_reset_tb: {len(ports)} ports, {control_bits} control bits, wrote {output}")


if __name__ == "__main__":
    main()
