#!/usr/bin/env python3
import os
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 16
CHECK_CYCLES = 8
# Payload travels beside a valid: AXI and APB payload fields, and any X with an X_valid output
AXI_PAYLOAD = re.compile(r"^o_([ms]_)?(aw|w|b|ar|r)"
                         r"(id|addr|len|size|burst|user|data|strb|resp|last)$"
                         r"|^o_(prdata|pslverr)$")
# Unit ports whose payload is qualified elsewhere: the qualifier must be known instead
NUM_BANKS = 4
QUALIFIER = {
    "o_aw_fire_entry": lambda width: "o_aw_fire",
    "o_ram_entry": lambda width: "o_ram_req",
    "o_ctx": lambda width: "o_iop_valid",
    # valid, the top bit of an error record
    "o_err": lambda width: f"o_err[{width - 1}]",
    # valid, the top bit of a hold release
    "o_hold_rel": lambda width: f"o_hold_rel[{width - 1}]",
    # active flag, the top bit of each bank's record
    "o_restrict": lambda width: "{" + ", ".join(
        f"o_restrict[{width * (bank + 1) // NUM_BANKS - 1}]" for bank in range(NUM_BANKS)) + "}",
}
PORT = re.compile(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+);")


def main():
    synth, top = Path(sys.argv[1]), sys.argv[2]
    root = Path(__file__).resolve().parent.parent
    netlist = synth / "flow/results/asap7/gybe_l2/base/1_2_yosys.v"
    if not netlist.is_file():
        command = "make synth" if top == "gyb_l2_top" else f"make synth UNIT={top}"
        sys.exit(f"FAIL gate-reset: no netlist at {netlist}; run {command} first")
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*.v"))
    if not models:
        sys.exit(f"FAIL gate-reset: no cell models in {cells}")

    # Top-level ports from the netlist
    text = netlist.read_text()
    start = text.find(f"module {top}(")
    if start < 0:
        sys.exit(f"FAIL gate-reset: {top} is not in the netlist")
    ports = []
    for line in text[start:text.find("endmodule", start)].splitlines():
        match = PORT.match(line)
        if match:
            kind, msb, lsb, name = match.groups()
            ports.append((kind, int(msb or 0) - int(lsb or 0) + 1, name))
    names = [name for _, _, name in ports]
    if "i_clk" not in names or "i_rst_n" not in names:
        sys.exit("FAIL gate-reset: the unit has no i_clk and i_rst_n")
    outputs = [(width, name) for kind, width, name in ports if kind == "output"]
    output_names = {name for _, name in outputs}
    widths = {name: width for width, name in outputs}
    checks = {name: name for name in sorted(output_names)
              if not AXI_PAYLOAD.match(name) and f"{name}_valid" not in output_names}
    for name in sorted(output_names & set(QUALIFIER)):
        checks[name] = QUALIFIER[name](widths[name])
    if not checks:
        sys.exit("FAIL gate-reset: no control output found")

    # Inputs are held at 0 (idle) through and after reset, every flop starts unknown
    bench = ["`timescale 1ns/10ps", "module gyb_gate_reset_tb;", "  reg i_clk = 1'b0;",
             "  reg i_rst_n = 1'b0;", "  integer unknown = 0;", "  integer cycle;"]
    for kind, width, name in ports:
        if name not in ("i_clk", "i_rst_n"):
            bench.append(f"  {'reg' if kind == 'input' else 'wire'} [{width - 1}:0] {name}"
                         + (" = '0;" if kind == "input" else ";"))
            if kind == "output":
                bench.append(f"  integer x_{name} = 0;")
                bench.append(f"  integer q_{name} = 0;")
    bench.append(f"  {top} dut (" + ", ".join(f".{name}({name})" for name in names) + ");")
    bench.append("  always #1.302 i_clk = ~i_clk;")
    bench += ["  initial begin", f"    repeat ({RESET_CYCLES}) @(posedge i_clk);",
              "    #0.5 i_rst_n = 1'b1;", f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle++) begin",
              "      @(posedge i_clk);", "      #1.0;"]
    bench += [f"      if ((^{name}) === 1'bx) x_{name}++;" for _, name in outputs]
    bench += [f"      if ((^{expr}) === 1'bx) q_{name}++;" for name, expr in checks.items()]
    bench.append("    end")
    for _, name in outputs:
        kind = "payload"
        if name in checks:
            kind = "control" if checks[name] == name else f"payload (qualifier {checks[name]})"
        bench.append(f"    if (x_{name} > 0) $display(\"unknown {kind} output {name} in %0d of "
                     f"{CHECK_CYCLES} cycles\", x_{name});")
        if name in checks and checks[name] != name:
            bench.append(f"    if (q_{name} > 0) $display(\"unknown qualifier {checks[name]} of "
                         f"{name} in %0d of {CHECK_CYCLES} cycles\", q_{name});")
    bench += [f"    unknown = {' + '.join(f'(q_{name} > 0)' for name in checks)};",
              f"    $display(\"%0d of {len(checks)} control outputs unknown after reset\", unknown);",
              "    if (unknown == 0) $display(\"PASS gate-reset\");",
              "    else $display(\"FAIL gate-reset\");",
              "    $finish;", "  end", "endmodule"]

    work = synth / "gate_reset"
    work.mkdir(parents=True, exist_ok=True)
    (work / "tb.v").write_text("\n".join(bench) + "\n")
    sources = [str(path) for path in models] + [str(netlist), str(work / "tb.v")]
    sources += [str(root / line.strip()) for line in
                (root / "rtl/macros/macros.f").read_text().splitlines() if line.strip()]
    build = subprocess.run(["iverilog", "-g2012", "-o", str(work / "sim"),
                            "-s", "gyb_gate_reset_tb"] + sources, capture_output=True, text=True)
    if build.returncode:
        sys.exit("FAIL gate-reset: iverilog\n" + build.stderr[-3000:])
    run = subprocess.run(["vvp", "-n", str(work / "sim")], capture_output=True, text=True)
    print("control outputs: " + ", ".join(
        name if expr == name else f"{name} by {expr}" for name, expr in checks.items()))
    print(run.stdout[-6000:], end="")
    results = [line for line in run.stdout.splitlines() if line.endswith(" gate-reset")]
    ok = run.returncode == 0 and results == ["PASS gate-reset"]
    if not results:
        print(f"FAIL gate-reset: simulation ended without a result\n{run.stderr[-2000:]}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
