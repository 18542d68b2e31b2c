#!/usr/bin/env python3
"""Reset-from-X testbench for a gate netlist"""

import re
import sys

RESET_CYCLES = 8
CHECK_CYCLES = 64
HANDSHAKE = r"(ready|valid)_o$|^irq_o$"

# Outputs that reset defines, as (port pattern, phase, value). A value of None asks only that
# every bit be 0 or 1. A top that is not listed gets the default rules.
RULES = {
    "default": [
        (HANDSHAKE, "in reset", None),
        (HANDSHAKE, "after reset", None),
    ],
    "abz_top": [
        (HANDSHAKE, "in reset", 0),
        (HANDSHAKE, "after reset", None),
        (r"^m_axi_(aw|w|ar)valid_o$", "after reset", 0),
        (r"^s_axil_(b|r)valid_o$", "after reset", 0),
        (r"^irq_o$", "after reset", 0),
    ],
    "abz_integrity": [
        (r"^(corr|uncorr)_cnt_o$", "in reset", 0),
        (r"^(corr|uncorr)_cnt_o$", "after reset", 0),
        (r"^inj_o$", "after reset", None),
    ],
    "abz_cksum": [
        (r"^crc32_o$", "after reset", 0x00000000),
        (r"^adler32_o$", "after reset", 0x00000001),
    ],
}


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


def select_checks(top, ports):
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    checks = []
    for pattern, phase, value in RULES.get(top, RULES["default"]):
        for width, name in outputs:
            if re.search(pattern, name):
                checks.append((phase, width, name, value))
    return checks


def check_lines(checks, phase):
    lines = []
    for check_phase, width, name, value in checks:
        if check_phase != phase:
            continue
        if value is None:
            condition = f"(^{name}) === 1'bx"
            wanted = "known"
        else:
            condition = f"{name} !== {width}'h{value:x}"
            wanted = f"{width}'h{value:x}"
        lines.append(f"""      if ({condition}) report("{name}", "{wanted}", {name});""")
    return "\n".join(lines) if lines else "      ;"


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: make_reset_tb.py NETLIST TOP OUTPUT")
    netlist, top, output = sys.argv[1:]
    ports = read_ports(netlist, top)
    names = [name for _, _, name in ports]
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            sys.exit(f"make_reset_tb: {top} has no {needed}")

    # Refuse a netlist with nothing to check, which would otherwise pass
    checks = select_checks(top, ports)
    if not checks:
        sys.exit(f"make_reset_tb: {top} has no output that its reset defines")
    for phase in ("in reset", "after reset"):
        listed = [f"{name}" + ("" if value is None else f"={value:#x}")
                  for check_phase, _, name, value in checks if check_phase == phase]
        print(f"make_reset_tb: {phase}: {' '.join(listed) or 'nothing'}")
    check_bits = sum(width for _, width, _, _ in checks)

    lines = ["// Reset from X", "", "`timescale 1ns / 1ps", "", "module tb_reset_x;", ""]

    # Declare one signal per port
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        range_text = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {kind} {range_text}{name};")
    lines.append("")

    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines.append("  );")

    # Drive every other input to zero with rst_ni low
    drives = "\n".join(f"    {name} = 0;" for direction, _, name in ports
                       if direction == "input" and name not in ("clk_i", "rst_ni"))
    lines.append(f"""
  integer errors;
  integer checks;
  integer cycle;
  reg [127:0] phase;

  task report(input [255:0] name, input [127:0] wanted, input [1023:0] value);
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("reset_x: %0s is %0h %0s, expected %0s (cycle %0d)", name, value, phase, wanted,
                 cycle);
      end
    end
  endtask

  task check_in_reset;
    begin
      phase = "in reset";
      checks = checks + 1;
{check_lines(checks, "in reset")}
    end
  endtask

  task check_after_reset;
    begin
      phase = "after reset";
      checks = checks + 1;
{check_lines(checks, "after reset")}
    end
  endtask

  initial clk_i = 1'b0;
  always #1.5 clk_i = ~clk_i;

  initial begin
    errors = 0;
    checks = 0;
    rst_ni = 1'b0;
{drives}
    $display("reset_x: {top}, {len(checks)} checks over {check_bits} output bits");
    $display("reset_x: rst_ni low for {RESET_CYCLES} cycles");
    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) @(negedge clk_i);
    check_in_reset;

    rst_ni = 1'b1;
    $display("reset_x: rst_ni released, checking {CHECK_CYCLES} cycles");
    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin
      @(negedge clk_i);
      check_after_reset;
    end

    if (errors == 0 && checks == {CHECK_CYCLES + 1}) begin
      $display("reset_x: every checked output as expected in %0d cycles", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d wrong or unknown outputs over %0d cycles", errors, checks);
    end
    $finish;
  end

endmodule""")
    with open(output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"make_reset_tb: {len(ports)} ports, {check_bits} output bits checked, wrote {output}")


if __name__ == "__main__":
    main()
