#!/usr/bin/env python3
"""Elaborate the two-port RAM wrapper at and above the flop limit."""

import pathlib
import subprocess
import sys

TOP = """module tb_ram_limit;
  logic clk;
  logic we;
  logic re;
  logic [{aw}:0] waddr;
  logic [{aw}:0] raddr;
  logic [{w}:0] wdata;
  logic [{w}:0] rdata;

  klt_ram_1r1w #(
      .DEPTH({depth}),
      .WIDTH({width})
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );
endmodule
"""

CASES = [(64, 64, True), (64, 65, False), (1024, 35, False)]


def elaborate(depth, width, out):
    top = out / f"tb_ram_limit_{depth}x{width}.sv"
    top.write_text(TOP.format(aw=(depth - 1).bit_length() - 1, w=width - 1, depth=depth,
                              width=width))
    result = subprocess.run(["slang", "--top", "tb_ram_limit", "rtl/common/klt_ram_1r1w.sv",
                             str(top)], capture_output=True, text=True, check=False)
    return result.returncode == 0, result.stdout + result.stderr


def main():
    out = pathlib.Path("build/ram_limit")
    out.mkdir(parents=True, exist_ok=True)
    failures = 0
    for depth, width, accepted in CASES:
        passed, log = elaborate(depth, width, out)
        refused_here = "exceeds the flop limit" in log
        ok = passed if accepted else (not passed and refused_here)
        print(f"{depth} x {width} ({depth * width} bits): "
              f"{'accepted' if passed else 'refused'}, expected "
              f"{'accepted' if accepted else 'refused'}")
        if not ok:
            print(log)
            failures += 1
    if failures:
        print(f"FAIL: {failures} cases")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
