#!/usr/bin/env python3

import argparse
import json
import math
import re
import sys
from pathlib import Path

SECTIONS = ["corners", "failing", "checks", "routing", "cells", "end"]
PLATFORM = "asap7"
FLOW_VARIANT = "base"


def read_signoff(path, problems):
    figures = {"corners": {}, "paths": [], "open_nets": []}
    if not path.is_file():
        problems.append(f"missing {path}")
        return figures
    section = None
    seen = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        where = f"{path.name}:{number}"
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            section = words[1]
            seen.append(section)
            continue
        try:
            if section == "corners" and words[0] == "corner" and len(words) == 4:
                value = None if words[3] == "none" else float(words[3])
                if value is not None and not math.isfinite(value):
                    problems.append(f"{where}: slack {words[3]} is not a number")
                if words[2] in figures["corners"].get(words[1], {}):
                    problems.append(f"{where}: second {words[2]} slack for corner {words[1]}")
                figures["corners"].setdefault(words[1], {})[words[2]] = value
            elif section == "failing" and words[0] == "path" and len(words) == 6:
                figures["paths"].append({"corner": words[1], "check": words[2], "slack": float(words[3]),
                                         "start": words[4], "end": words[5]})
            elif section == "checks" and words[0] == "constraint_gaps" and len(words) == 2:
                figures["constraint_gaps"] = int(words[1])
            elif section == "checks" and words[0] == "gap" and len(words) == 2:
                figures.setdefault("gaps", []).append(words[1])
            elif section == "routing" and words[0] in ("nets", "unrouted", "routed_check") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif section == "routing" and words[0] == "open" and len(words) == 2:
                figures["open_nets"].append(words[1])
            elif section == "cells" and words[0] in ("cells", "macros") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif section == "cells" and words[0] in ("cell_area", "macro_area") and len(words) == 2:
                figures[words[0]] = float(words[1])
            elif section == "cells" and words[0] == "die" and len(words) == 3:
                figures["die"] = [float(words[1]), float(words[2])]
            else:
                problems.append(f"{where}: unparsed line: {line}")
        except ValueError:
            problems.append(f"{where}: unparsed number: {line}")
    if seen != SECTIONS:
        problems.append(f"{path.name}: sections {seen}, expected {SECTIONS}")
    for key in ("constraint_gaps", "nets", "unrouted", "routed_check", "cells", "cell_area", "macros", "macro_area"):
        if key not in figures:
            problems.append(f"{path.name}: no {key} line")
    return figures


def count_drc(report, metrics, problems):
    if not report.is_file():
        problems.append(f"missing {report}")
        return None
    violations = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    if not metrics.is_file():
        problems.append(f"missing {metrics}")
        return violations
    data = json.loads(metrics.read_text())
    for key in ("detailedroute__route__drc_errors", "detailedroute__route__drc_errors_not_counted"):
        if key not in data:
            problems.append(f"{metrics.name}: no {key}")
        elif data[key] != 0:
            problems.append(f"{metrics.name}: {key} = {data[key]}")
    return violations


def port_bits(netlist, problems):
    bits = {"input": set(), "output": set()}
    if not netlist.is_file():
        problems.append(f"missing {netlist}")
        return bits
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$\\\[\].]+)\s*;")
    in_header = True
    for line in netlist.read_text().splitlines():
        if in_header:
            in_header = ");" not in line
            continue
        match = declaration.match(line)
        if not match:
            if line.strip() and not line.lstrip().startswith("//"):
                break
            continue
        direction, high, low, name = match.groups()
        if direction == "inout":
            problems.append(f"{netlist.name}: inout port {name} has no delay rule here")
            continue
        if high is None:
            bits[direction].add(name)
        else:
            step = 1 if int(high) >= int(low) else -1
            for index in range(int(low), int(high) + step, step):
                bits[direction].add(f"{name}[{index}]")
    if not bits["input"] and not bits["output"]:
        problems.append(f"{netlist.name}: no port declarations read")
    return bits


# The only commands the unit constraints give. Any other one, an exception, a
# derate, a clock group or a latency, could take a path out of the checks or
# ease it.
SDC_COMMANDS = ("current_design", "create_clock", "set_clock_uncertainty", "set_propagated_clock",
                "set_input_delay", "set_output_delay")


def check_constraints(sdc, bits, args, problems):
    if not sdc.is_file():
        problems.append(f"missing {sdc}")
        return
    clocks = set()
    periods = []
    uncertainties = []
    propagated = False
    delays = {"input": {}, "output": {}}
    expected = {("input", "max"): args.input_max, ("input", "min"): args.input_min,
                ("output", "max"): args.output_max, ("output", "min"): args.output_min}
    wrong = []
    libraries = False
    for line in sdc.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "#" and len(words) > 1 and words[1] == "libraries:":
            check_corner_libraries(line, problems)
            libraries = True
            continue
        if words[0].startswith("#"):
            continue
        if words[0] not in SDC_COMMANDS:
            problems.append(f"{sdc.name}: command outside the unit constraints: {line.strip()}")
            continue
        ports = re.findall(r"get_ports \{([^}]*)\}", line) or re.findall(r"get_ports (\S+?)\]", line)
        names = [name for group in ports for name in group.split()]
        if words[0] == "create_clock":
            match = re.search(r"-period\s+([\d.]+)", line)
            if match:
                periods.append(float(match.group(1)))
            clocks.update(names)
        elif words[0] == "set_clock_uncertainty":
            match = re.match(r"set_clock_uncertainty\s+([\d.]+)", line)
            uncertainties.append(float(match.group(1)) if match else None)
        elif words[0] == "set_propagated_clock":
            propagated = True
        elif words[0] in ("set_input_delay", "set_output_delay"):
            direction = "input" if words[0] == "set_input_delay" else "output"
            kinds = [kind for kind in ("min", "max") if f"-{kind}" in words] or ["min", "max"]
            value = float(words[1]) if len(words) > 1 and re.fullmatch(r"-?[\d.]+", words[1]) else None
            for kind in kinds:
                if value is None or abs(value - expected[(direction, kind)]) > 0.01:
                    wrong.append(f"{direction} -{kind} {words[1] if len(words) > 1 else '?'}")
            for name in names:
                delays[direction].setdefault(name, set()).update(kinds)
    if not libraries:
        problems.append(f"{sdc.name}: no libraries line, so the corners' libraries are unknown")
    if not periods:
        problems.append(f"{sdc.name}: no clock")
    for value in periods:
        if abs(value - args.period) > 0.01:
            problems.append(f"{sdc.name}: clock period {value}, the target is {args.period}")
    if len(uncertainties) != 1 or uncertainties[0] is None or abs(uncertainties[0] - args.uncertainty) > 0.01:
        problems.append(f"{sdc.name}: clock uncertainty {uncertainties}, the target is {args.uncertainty}")
    if not propagated:
        problems.append(f"{sdc.name}: the clock is not propagated")
    if wrong:
        problems.append(f"{sdc.name}: {len(wrong)} port delays other than the budget, such as {wrong[0]}")
    for direction in ("input", "output"):
        missing = []
        for name in sorted(bits[direction] - clocks):
            given = delays[direction].get(name, set())
            if not {"min", "max"} <= given:
                missing.append(name)
        if missing:
            problems.append(f"{len(missing)} {direction} port bits without separate -min and -max delays, "
                            f"such as {missing[0]}")


# The slow corner must time the standard cells with their SS libraries and the
# fast corner with their FF libraries.
def check_corner_libraries(line, problems):
    corners = {}
    for entry in line.split("libraries:", 1)[1].split(","):
        match = re.fullmatch(r"\s*(\S+)\s+-corner\s+(\S+)\s*", entry)
        if not match:
            problems.append(f"unparsed library entry: {entry.strip()}")
            continue
        corners.setdefault(match.group(2), []).append(match.group(1))
    for corner, process in (("WC", "_SS_"), ("BC", "_FF_")):
        cells = [name for name in corners.get(corner, []) if name.startswith("asap7sc7p5t_")]
        if not cells or any(process not in name for name in cells):
            problems.append(f"corner {corner} is not timed with the {process.strip('_')} cell libraries alone")


def check_extraction(results, logs, problems):
    spef = results / "6_final.spef"
    if not spef.is_file() or spef.stat().st_size == 0:
        problems.append(f"missing {spef}: the final timing did not read extracted wires")
    report_log = logs / "6_report.log"
    if not report_log.is_file():
        problems.append(f"missing {report_log}")
    elif "route-based estimates" in report_log.read_text(errors="replace"):
        problems.append(f"{report_log.name}: the final timing fell back to estimated wires")


def check_block(args):
    problems = []
    flow = Path(args.flow_dir)
    reports = flow / "reports" / PLATFORM / args.design / FLOW_VARIANT
    logs = flow / "logs" / PLATFORM / args.design / FLOW_VARIANT
    results = flow / "results" / PLATFORM / args.design / FLOW_VARIANT

    out = Path(args.out)
    if out.exists():
        out.unlink()
    figures = read_signoff(reports / "pac_signoff.rpt", problems)
    for path in figures["paths"]:
        problems.append(f"failing {path['check']} path at {path['corner']}: {path['slack']} ps")
    for corner, checks in figures["corners"].items():
        if corner not in args.corners:
            problems.append(f"corner {corner} is not one of {args.corners}")
    for corner in args.corners:
        for check in ("setup", "hold"):
            value = figures["corners"].get(corner, {}).get(check)
            if value is None:
                problems.append(f"no {check} slack at corner {corner}")
            elif value < 0:
                problems.append(f"{check} slack {value} ps at corner {corner}")
    if figures.get("constraint_gaps", 0) != 0:
        problems.append(f"{figures['constraint_gaps']} kinds of constraint gap, such as {figures.get('gaps', ['?'])[0]}")
    if figures.get("unrouted", 1) != 0:
        problems.append(f"{figures.get('unrouted')} unrouted nets")
    if figures.get("routed_check") != 1:
        problems.append("the routed-design check failed")
    if figures.get("nets", 0) <= 0:
        problems.append("no signal nets counted")
    if figures.get("cells", 0) <= 0:
        problems.append("no cells counted")
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json", problems)
    if drc:
        problems.append(f"{drc} router DRC violations")
    check_constraints(results / "6_final.sdc", port_bits(results / "6_final.v", problems), args, problems)
    check_extraction(results, logs, problems)

    figures.update({"block": args.block, "drc": drc, "problems": problems, "pass": not problems})
    out.write_text(json.dumps(figures, indent=1) + "\n")
    for path in figures["paths"]:
        print(f"{args.block}: failing {path['check']} at {path['corner']}: {path['slack']} ps "
              f"from {path['start']} to {path['end']}")
    for problem in problems:
        print(f"{args.block}: {problem}")
    print(f"{args.block}: {'PASS' if not problems else 'FAIL'}")
    return 0 if not problems else 1


def slack(figures, corner, check):
    value = figures.get("corners", {}).get(corner, {}).get(check)
    return "-" if value is None else f"{value:.1f}"


def summary(blocks):
    header = ("block", "cells", "area um2", "WC setup", "WC hold", "BC setup", "BC hold", "unrouted", "DRC",
              "layout", "equivalence")
    rows = [header]
    failed = False
    for block in blocks:
        folder = Path(block)
        name = "/".join(folder.parts[-2:])
        signoff = folder / "signoff.json"
        equivalence = folder / "equivalence" / "result.txt"
        done = folder / "flow" / "done"
        try:
            figures = json.loads(signoff.read_text()) if signoff.is_file() else {}
        except ValueError:
            figures = {"pass": False}
        lines = equivalence.read_text().splitlines() if equivalence.is_file() else []
        verdict = lines[0] if lines else "not run"
        # Results count only if they are newer than the layout they are about.
        if not done.is_file():
            figures, verdict = {}, "not run"
        else:
            if signoff.is_file() and signoff.stat().st_mtime < done.stat().st_mtime:
                figures = {}
            if equivalence.is_file() and equivalence.stat().st_mtime < done.stat().st_mtime:
                verdict = "stale"
        if figures and figures.get("block") != name:
            figures = {}
        area = figures.get("cell_area", 0.0) + figures.get("macro_area", 0.0)
        layout = "not run" if not figures else ("pass" if figures.get("pass") else "FAIL")
        failed |= layout != "pass" or not verdict.startswith("equivalent")
        rows.append((name, str(figures.get("cells", "-")), f"{area:.0f}" if figures else "-",
                     slack(figures, "WC", "setup"), slack(figures, "WC", "hold"),
                     slack(figures, "BC", "setup"), slack(figures, "BC", "hold"),
                     str(figures.get("unrouted", "-")), str(figures.get("drc", "-")), layout, verdict))
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow-dir")
    parser.add_argument("--design")
    parser.add_argument("--block")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--period", type=float, default=2222.0)
    parser.add_argument("--uncertainty", type=float, default=50.0)
    parser.add_argument("--input-max", type=float, default=666.6)
    parser.add_argument("--input-min", type=float, default=25.0)
    parser.add_argument("--output-max", type=float, default=666.6)
    parser.add_argument("--output-min", type=float, default=25.0)
    parser.add_argument("--out")
    parser.add_argument("--summary", nargs="+")
    args = parser.parse_args()
    if args.summary:
        return summary(args.summary)
    if not (args.flow_dir and args.design and args.block and args.out):
        parser.error("--flow-dir, --design, --block and --out are needed")
    return check_block(args)


if __name__ == "__main__":
    sys.exit(main())
