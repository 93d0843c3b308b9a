#!/usr/bin/env python3
"""Write the gate-level stand-in for atc_slc from the RTL's port list.

The stand-in keeps the name and ports of atc_slc, so tb_slc runs on it
unchanged. Inside, the netlist (renamed atc_slc_gates) drives the ports and an
RTL copy (renamed atc_slc_rtl) runs in lockstep on the same inputs. The RTL
copy gives the lookup trace that the testbench reads at dut.s3_*, because the
netlist has no such nets.
"""

import argparse
import re
import sys

TRACE = ("s3_valid", "s3_op", "s3_cls", "s3_laddr", "s3_kind", "s3_way", "s3_evict",
         "s3_evict_dirty", "s3_evict_laddr", "s3_inst_resp")
CONTROL = re.compile(r"(valid|ready|last|room|pslverr)$|^irq$")
OUTPUT = re.compile(r"^\s*output\s+(?:wire|reg)?\s*(\[[^\]]+\])?\s*(\w+)\s*,?\s*$")


def read_header(path):
    lines = open(path).read().splitlines()
    start = next((i for i, line in enumerate(lines) if line.startswith("module atc_slc")), None)
    if start is None:
        sys.exit(f"wrap: no module atc_slc in {path}")
    end = next((i for i in range(start, len(lines)) if lines[i].strip() == ");"), None)
    if end is None:
        sys.exit(f"wrap: no end of the port list in {path}")
    header = [line for line in lines[start:end + 1]
              if line.strip() and not line.strip().startswith(("//", "/*"))]
    outputs = []
    for line in header:
        match = OUTPUT.match(line)
        if match:
            outputs.append((match.group(1) or "", match.group(2)))
        elif line.strip().startswith("output"):
            sys.exit(f"wrap: cannot read '{line.strip()}'")
    return header, outputs


def renamed(source, target, name):
    # Only the module line of atc_slc changes
    pattern = re.compile(r"^module\s+atc_slc\b")
    found = False
    with open(source) as reader, open(target, "w") as writer:
        for line in reader:
            if not found and pattern.match(line):
                line = pattern.sub(f"module {name}", line)
                found = True
            writer.write(line)
    if not found:
        sys.exit(f"wrap: no module atc_slc in {source}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", required=True, help="RTL of atc_slc")
    parser.add_argument("--netlist", required=True, help="netlist of atc_slc")
    parser.add_argument("--out", required=True, help="folder for the three files")
    args = parser.parse_args()
    renamed(args.rtl, f"{args.out}/atc_slc_rtl.v", "atc_slc_rtl")
    renamed(args.netlist, f"{args.out}/atc_slc_gates.v", "atc_slc_gates")
    header, outputs = read_header(args.rtl)
    control = [name for _, name in outputs if CONTROL.search(name)]
    if not control:
        sys.exit("wrap: no control outputs found")

    names = [name for _, name in outputs]
    widest = 512
    text = ["// Gate-level stand-in for atc_slc, written by dv/gls/wrap.py", ""]
    text += header
    text.append("")
    for width, name in outputs:
        text.append(f"  wire {width + ' ' if width else ''}{name}_rtl;")
    text.append("")
    text.append("  atc_slc_gates gates (.*);")
    text.append("")
    text.append("  atc_slc_rtl #(")
    text.append("      .SET_W(SET_W)")
    text.append("  ) shadow (")
    text.append("      .*,")
    text.append(",\n".join(f"      .{name}({name}_rtl)" for name in names))
    text.append("  );")
    text.append("")
    text.append("  // Lookup trace of the RTL copy")
    text += [f"  wire [63:0] {name} = shadow.{name};" for name in TRACE]
    text.append("")
    text.append("  // Checks after reset")
    text.append("  // Every control output must be known from the first cycle after reset,")
    text.append("  // and every output bit that the RTL copy knows must match it.")
    text.append(f"  function automatic bit differs(input logic [{widest - 1}:0] gates_value,")
    text.append(f"                                 input logic [{widest - 1}:0] rtl_value);")
    text.append(f"    for (int i = 0; i < {widest}; i++)")
    text.append("      if (!$isunknown(rtl_value[i]) && gates_value[i] !== rtl_value[i]) return 1'b1;")
    text.append("    return 1'b0;")
    text.append("  endfunction")
    text.append("")
    text.append("  int cycles_out_of_reset = 0;")
    text.append("  int control_errors = 0;")
    text.append("  int lockstep_errors = 0;")
    text.append("  int unknown_in_reset = 0;")
    text.append("")
    text.append("  always @(posedge clk) begin")
    text.append("    cycles_out_of_reset <= (rst_n === 1'b1) ? cycles_out_of_reset + 1 : 0;")
    text.append("  end")
    text.append("")
    text.append("  always @(negedge clk) begin")
    text.append(f"    if (rst_n !== 1'b1 && $isunknown({{{', '.join(control)}}})) unknown_in_reset++;")
    text.append("    if (cycles_out_of_reset > 0) begin")
    for name in control:
        text.append(f"      if ($isunknown({name})) begin")
        text.append("        control_errors++;")
        text.append(f"        if (control_errors <= 10) $error(\"gate level: {name} unknown after reset\");")
        text.append("      end")
    for name in names:
        text.append(f"      if (differs({name}, {name}_rtl)) begin")
        text.append("        lockstep_errors++;")
        text.append("        if (lockstep_errors <= 10)")
        text.append(f"          $error(\"gate level: {name} is %h, the RTL has %h\", {name}, {name}_rtl);")
        text.append("      end")
    text.append("    end")
    text.append("  end")
    text.append("")
    text.append("  final begin")
    text.append("    $display(\"gate level: %0d cycles out of reset, %0d cycles in reset with control outputs unknown\",")
    text.append("             cycles_out_of_reset, unknown_in_reset);")
    text.append(f"    $display(\"gate level: {len(control)} control outputs, %0d unknown values after reset, %0d lockstep mismatches\",")
    text.append("             control_errors, lockstep_errors);")
    text.append("  end")
    text.append("endmodule")
    with open(f"{args.out}/atc_slc_gls.sv", "w") as handle:
        handle.write("\n".join(text) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
