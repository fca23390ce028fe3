#!/usr/bin/env python3
# Gate-level checks of a synthesized netlist

import argparse
import importlib.util
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_FOLDER = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
MACRO_FOLDER = ROOT / "dv" / "macros"
RUNS_FILE = ROOT / "dv" / "gate" / "runs"

# Control outputs, by the last word of the port name. An AXI4, AXI4-Stream or APB channel prefix may stand
# before valid, ready and last (tvalid, awvalid, wlast, pready). One-bit outputs whose first word is err are
# error strobes and count as well.
CONTROL_WORDS = {"valid", "ready", "last", "busy", "idle", "done", "start", "error", "req", "grant", "free",
                 "release", "en", "commit", "irq", "pslverr"}
HANDSHAKE_WORDS = {"valid", "ready", "last"}
CHANNEL_PREFIXES = ("t", "aw", "w", "b", "ar", "r", "p")

CLOCK_NAME = re.compile(r"(^|_)clk$")
RESET_LOW_NAME = re.compile(r"(^|_)(rst_n|rstn|reset_n|resetn)$")
RESET_HIGH_NAME = re.compile(r"(^|_)(rst|reset)$")

# Icarus reports the unsupported ifnone paths of the asynchronous flops in the cell models, which take no
# part in a zero-delay run
IGNORED_COMPILE = re.compile(r"sorry: ifnone with an edge-sensitive path is not supported")

# Verilator options of the unit testbenches, with the cell models' specify blocks and timescales quiet
VERILATOR_OPTIONS = ["--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial", "unique",
                     "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD"]


def say(text):
    print(f"gate: {text}", flush=True)


def is_control(name, width):
    words = name.lower().split("_")
    last = words[-1]
    if last in CONTROL_WORDS:
        return True
    for prefix in CHANNEL_PREFIXES:
        if last.startswith(prefix) and last[len(prefix):] in HANDSHAKE_WORDS:
            return True
    return words[0] == "err" and width == 1


def cell_models():
    models = sorted(CELL_FOLDER.glob("*RVT*.v"))
    empty = CELL_FOLDER / "empty.v"
    if not models or not empty.is_file():
        raise RuntimeError(f"no ASAP7 cell models in {CELL_FOLDER}")
    return models + [empty]


def macro_models():
    models = sorted(MACRO_FOLDER.glob("*.v"))
    if not models:
        raise RuntimeError(f"no macro models in {MACRO_FOLDER}")
    return models


# Port list of one module of a netlist, in declaration order
def read_ports(netlist, top):
    text = netlist.read_text(errors="replace")
    match = re.search(r"^\s*module\s+" + re.escape(top) + r"\s*\((.*?)^\s*endmodule", text, re.M | re.S)
    if not match:
        raise RuntimeError(f"module {top} not found in {netlist}")
    ports = []
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:signed\s+)?"
                             r"(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s*)?([A-Za-z_][\w$]*)\s*;", re.M)
    for direction, high, low, name in declaration.findall(match.group(1)):
        width = abs(int(high) - int(low)) + 1 if high else 1
        ports.append((direction, name, width))
    header = re.match(r"[^;]*?\)\s*;", match.group(1), re.S)
    names = set(re.findall(r"[A-Za-z_][\w$]*", header.group(0))) if header else set()
    if not ports or names != {name for _, name, _ in ports}:
        raise RuntimeError(f"the port declarations of {top} in {netlist} do not match its port list")
    return ports


def defined_modules(path):
    text = Path(path).read_text(errors="replace")
    return set(re.findall(r"^\s*(?:module|macromodule|primitive)\s+([A-Za-z_][\w$]*)", text, re.M))


def run(command, log, cwd, timeout):
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(str(part) for part in command) + "\n")
        handle.flush()
        try:
            return subprocess.run([str(part) for part in command], cwd=cwd, stdout=handle,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\ntime-out after {timeout} s\n")
            return None


def vector(width):
    return f"[{width - 1}:0] " if width > 1 else ""


# Testbench that holds reset from X and then checks every control output in every cycle
def xstart_bench(top, ports, clock, reset, active_low, reset_cycles, after_cycles):
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] != "input"]
    control = [port for port in outputs if is_control(port[1], port[2])]
    lines = ["// X-start reset check", "", "`timescale 1ns / 1ps", "", "module tb_xstart;", ""]

    # Declare the inputs at their idle values
    for _, name, width in inputs:
        if name == reset:
            lines.append(f"  reg {name} = 1'b{0 if active_low else 1};")
        else:
            lines.append(f"  reg {vector(width)}{name} = {width}'d0;")
    for _, name, width in outputs:
        lines.append(f"  wire {vector(width)}{name};")
    lines += ["", "  integer cycle = 0;", "  integer checks = 0;", "  integer failures = 0;", "  integer unknown;",
              "  integer bit_index;"]
    lines += [f"  integer unknown_{index} = 0;" for index in range(len(control))]
    lines += ["", f"  always #5 {clock} = !{clock};", ""]

    # Connect the netlist
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines += [f"  {top} u_netlist (", ",\n".join(connections), "  );", ""]

    # Check the control outputs
    lines += ["  task check_control;", "    begin", "      checks = checks + 1;"]
    for index, (_, name, _) in enumerate(control):
        lines += [f"      if (^{name} === 1'bx) begin",
                  f"        if (unknown_{index} == 0)",
                  f"          $display(\"xstart: control output {name} is %b first in cycle %0d, reset %b\", {name},"
                  f" cycle, {reset});",
                  f"        unknown_{index} = unknown_{index} + 1;",
                  "        failures = failures + 1;",
                  "      end"]
    lines += ["    end", "  endtask", ""]

    # Count the unknown bits of every output
    lines += ["  task report_outputs;", "    begin"]
    for index, (_, name, _) in enumerate(control):
        lines += [f"      if (unknown_{index} != 0)",
                  f"        $display(\"xstart: control output {name} unknown in %0d of %0d checks\", unknown_{index},"
                  " checks);"]
    for _, name, width in outputs:
        kind = "control" if is_control(name, width) else "other"
        lines += ["      unknown = 0;",
                  f"      for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1) begin",
                  f"        if ({name}[bit_index] !== 1'b0 && {name}[bit_index] !== 1'b1) unknown = unknown + 1;"
                  if width > 1 else f"        if ({name} !== 1'b0 && {name} !== 1'b1) unknown = unknown + 1;",
                  "      end",
                  f"      $display(\"xstart: output {kind} {name} width {width} unknown %0d\", unknown);"]
    lines += ["    end", "  endtask", ""]

    # Hold reset, release it and keep checking
    release = "1'b1" if active_low else "1'b0"
    lines += ["  initial begin",
              f"    $display(\"xstart: {top}, reset held for {reset_cycles} cycles, checked for {after_cycles} more\");",
              f"    repeat ({reset_cycles}) begin",
              f"      @(posedge {clock});",
              "      cycle = cycle + 1;",
              "    end",
              f"    @(negedge {clock});",
              "    check_control;",
              f"    {reset} = {release};",
              f"    repeat ({after_cycles}) begin",
              f"      @(posedge {clock});",
              "      cycle = cycle + 1;",
              f"      @(negedge {clock});",
              "      check_control;",
              "    end",
              "    report_outputs;",
              "    if (failures == 0) $display(\"XSTART PASSED\");",
              "    else $display(\"XSTART FAILED: %0d unknown values of control outputs\", failures);",
              "    $finish;",
              "  end", "", "endmodule", ""]
    return "\n".join(lines), control


def xstart(args):
    netlist = Path(args.netlist).resolve()
    folder = ROOT / "build" / "gate" / args.unit / "xstart"
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "xstart.log"
    log.write_text("")
    ports = read_ports(netlist, args.unit)
    inputs = [name for direction, name, _ in ports if direction == "input"]

    # Find the clock and the reset by name
    clocks = [name for name in inputs if CLOCK_NAME.search(name)]
    low = [name for name in inputs if RESET_LOW_NAME.search(name)]
    high = [name for name in inputs if RESET_HIGH_NAME.search(name)]
    if len(clocks) != 1 or len(low) + len(high) != 1:
        raise RuntimeError(f"need one clock and one reset input, found clocks {clocks} and resets {low + high}")
    if any(direction == "inout" for direction, _, _ in ports):
        raise RuntimeError("inout ports are not handled")
    reset = (low + high)[0]
    bench, control = xstart_bench(args.unit, ports, clocks[0], reset, bool(low), args.reset_cycles,
                                  args.after_cycles)
    if not control:
        raise RuntimeError("no control output found by name")
    say(f"{args.unit}: clock {clocks[0]}, reset {reset} active {'low' if low else 'high'}")
    say(f"{args.unit}: control outputs {' '.join(name for _, name, _ in control)}")
    (folder / "tb_xstart.v").write_text(bench)

    # Compile and run in Icarus
    binary = folder / "xstart.vvp"
    began = time.monotonic()
    command = ["iverilog", "-o", binary, "-s", "tb_xstart", folder / "tb_xstart.v", netlist,
               *macro_models(), *cell_models()]
    say(f"{args.unit}: compiling {netlist.name} in Icarus")
    rc = run(command, log, folder, args.timeout)
    if rc != 0 or not binary.is_file():
        say(f"{args.unit}: compile FAILED (status {rc}), log {log}")
        show_problems(log)
        return 1
    say(f"{args.unit}: compiled in {time.monotonic() - began:.0f} s, simulating")
    sim_log = folder / "sim.log"
    sim_log.write_text("")
    rc = run(["vvp", "-n", binary], sim_log, folder, args.timeout)
    lines = sim_log.read_text(errors="replace").splitlines()

    # List the results
    unknown_other = []
    for line in lines:
        match = re.match(r"xstart: output (control|other) (\S+) width (\d+) unknown (\d+)$", line)
        if match and match.group(1) == "other" and int(match.group(4)) > 0:
            unknown_other.append(f"{match.group(2)} ({match.group(4)} of {match.group(3)} bits)")
        elif line.startswith("xstart: control output") or line.startswith("XSTART"):
            print("  " + line, flush=True)
    if unknown_other:
        say(f"{args.unit}: for information, other outputs with unknown bits at the end: {', '.join(unknown_other)}")
    else:
        say(f"{args.unit}: for information, no other output has an unknown bit at the end")
    reported = sum(1 for line in lines if line.startswith("xstart: output "))
    passed = (rc == 0 and "XSTART PASSED" in lines and not any(line.startswith("XSTART FAILED") for line in lines)
              and reported == sum(1 for direction, _, _ in ports if direction != "input"))
    say(f"{args.unit}: X-start reset check {'passed' if passed else 'FAILED'} (vvp status {rc}), log {sim_log}")
    return 0 if passed else 1


def show_problems(log):
    lines = [line for line in Path(log).read_text(errors="replace").splitlines() if not IGNORED_COMPILE.search(line)]
    for line in lines[-20:]:
        print("    " + line, flush=True)


# Files of a test.f, with nested lists expanded, as (word, is_file) in order
def expand_list(path, depth=0):
    if depth > 8:
        raise RuntimeError(f"file lists nested too deep at {path}")
    words = path.read_text().split()
    result = []
    index = 0
    while index < len(words):
        word = words[index]
        if word.startswith("//"):
            break
        if word == "-f" and index + 1 < len(words):
            result += expand_list(ROOT / words[index + 1], depth + 1)
            index += 2
            continue
        result.append((word, not word.startswith(("+", "-"))))
        index += 1
    return result


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# The unit testbench and run listed for a unit
def listed_run(unit):
    for raw in RUNS_FILE.read_text().splitlines():
        fields = raw.split()
        if fields and not fields[0].startswith("#") and fields[0] == unit:
            if len(fields) != 3:
                raise RuntimeError(f"unreadable line in {RUNS_FILE.name}: {raw!r}")
            return fields[1], fields[2]
    return None


def unit_test(args):
    netlist = Path(args.netlist).resolve()
    listed = listed_run(args.unit)
    if listed is None:
        say(f"{args.unit}: FAILED, no testbench run is listed for this unit in dv/gate/{RUNS_FILE.name}")
        return 1
    test, run_name = listed
    test_folder = ROOT / "dv" / "tests" / test
    plusargs = None
    for raw in (test_folder / "runs").read_text().splitlines():
        fields = raw.replace("xfail:", "", 1).split() if raw.strip().startswith("xfail:") else raw.split()
        if fields and fields[0] == run_name:
            plusargs = fields[1:]
    if plusargs is None:
        raise RuntimeError(f"no run {run_name} in dv/tests/{test}/runs")

    # Replace the RTL of the modules that the netlist defines, and add the cell and macro models
    replaced = defined_modules(netlist)
    entries = []
    listed_files = set()
    dropped = []
    for word, is_file in expand_list(test_folder / "test.f"):
        if is_file:
            path = (ROOT / word).resolve()
            if defined_modules(path) & replaced:
                dropped.append(word)
                continue
            listed_files.add(path)
            entries.append(str(path))
        elif word.startswith("+incdir+"):
            entries.append("+incdir+" + str((ROOT / word[len("+incdir+"):]).resolve()))
        else:
            entries.append(word)
    entries += [str(path) for path in macro_models() if path.resolve() not in listed_files]
    entries += [str(path) for path in cell_models()] + [str(netlist)]
    if not dropped:
        raise RuntimeError(f"dv/tests/{test}/test.f lists no file that defines a module of the netlist")
    folder = ROOT / "build" / "gate" / args.unit / "test"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "netlist.f").write_text("\n".join(entries) + "\n")
    say(f"{args.unit}: testbench {test}, run {run_name}, on the netlist in place of {' '.join(dropped)}")

    # Build the testbench in Verilator
    log = folder / "build.log"
    log.write_text("")
    began = time.monotonic()
    obj = folder / "obj"
    command = ["verilator", *VERILATOR_OPTIONS, "-j", str(args.jobs), "--top-module", f"tb_{test}",
               f"+incdir+{ROOT / 'rtl' / 'include'}", f"+incdir+{test_folder}", f"+incdir+{ROOT / 'dv' / 'bfm'}",
               "-f", folder / "netlist.f", "-Mdir", obj]
    say(f"{args.unit}: building tb_{test} in Verilator")
    rc = run(command, log, ROOT, args.timeout)
    binary = obj / f"Vtb_{test}"
    if rc != 0 or not binary.is_file():
        say(f"{args.unit}: build FAILED (status {rc}), log {log}")
        show_problems(log)
        return 1
    say(f"{args.unit}: built in {time.monotonic() - began:.0f} s, running {run_name}")

    # Run it as make test would, and judge it by the same rule
    runner = load_runner()
    run_folder = folder / run_name
    run_folder.mkdir(exist_ok=True)
    sim_log = run_folder / "sim.log"
    sim_log.write_text("")
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(ROOT / "dv" / "model"), env.get("PYTHONPATH")]))
    seed = runner.verilator_seed(runner.Run(None, run_name, plusargs, False))
    began = time.monotonic()
    rc = 0
    generator = test_folder / "gen.py"
    if generator.exists():
        rc = run([sys.executable, generator, run_folder, *plusargs], sim_log, ROOT, args.timeout)
    if rc == 0:
        rc = run([binary, *plusargs, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"], sim_log, run_folder,
                 args.timeout)
    passed, reason = runner.judge(sim_log, rc if rc is not None else 1, rc is None)
    for line in sim_log.read_text(errors="replace").splitlines():
        if line.startswith(("TEST ", "ERROR", "%Error", "%Warning")):
            print("  " + line, flush=True)
    say(f"{args.unit}: {test}/{run_name} on the netlist {'passed' if passed else 'FAILED, ' + reason} "
        f"in {time.monotonic() - began:.0f} s, log {sim_log}")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser(description="Gate-level checks of a synthesized netlist.")
    parser.add_argument("check", choices=["xstart", "test"])
    parser.add_argument("unit", help="top module of the netlist")
    parser.add_argument("netlist", help="synthesized or routed Verilog netlist")
    parser.add_argument("--reset-cycles", type=int, default=16, help="cycles of reset from X (default 16)")
    parser.add_argument("--after-cycles", type=int, default=32, help="cycles checked after reset (default 32)")
    parser.add_argument("--timeout", type=int, default=3600, help="limit of each step in seconds")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="compile jobs of the Verilator build")
    args = parser.parse_args()
    try:
        return xstart(args) if args.check == "xstart" else unit_test(args)
    except (OSError, RuntimeError) as problem:
        say(f"{args.unit}: {args.check} could not run: {problem}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
