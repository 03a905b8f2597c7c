"""Checks of one make pnr piece, from the reports the OpenROAD flow wrote.

Fails on a missing report or section and on any line of the sign-off report it cannot read. With
--synth-only it checks the cell count after synthesis and nothing else."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
EXCEPTIONS = ("set_false_path", "set_max_delay", "set_min_delay", "set_multicycle_path", "set_disable_timing")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def synth_cells(reports):
    """Cell count of the whole design from the flow's synthesis statistics."""
    text = read(reports / "synth_stat.txt")
    hierarchy = text.split("=== design hierarchy ===")
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", hierarchy[-1], re.M)
    if not counts:
        raise CheckError("no cell count in synth_stat.txt")
    return int(counts[0])


def signoff(reports):
    """Slack per corner and check, net counts and the check_setup lines of 6_signoff.rpt."""
    slack = {}
    nets = None
    instances = None
    problems = []
    lines = read(reports / "6_signoff.rpt").splitlines()
    if not lines or lines[-1] != "end":
        raise CheckError("6_signoff.rpt is cut short")
    for line in lines[:-1]:
        fields = line.split()
        if len(fields) == 4 and fields[0] == "slack" and fields[3] == "none":
            slack[(fields[1], fields[2])] = None
        elif len(fields) == 6 and fields[0] == "slack" and re.fullmatch(r"-?\d+\.\d", fields[3]):
            slack[(fields[1], fields[2])] = (float(fields[3]), fields[4], fields[5])
        elif len(fields) == 4 and fields[0] == "nets" and fields[2] == "unrouted":
            nets = (int(fields[1]), int(fields[3]))
        elif len(fields) == 2 and fields[0] == "instances":
            instances = int(fields[1])
        else:
            # check_setup prints nothing for a clean design, so any other line is a finding
            problems.append(line)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise CheckError(f"no {check} slack for corner {corner} in 6_signoff.rpt")
    if nets is None or instances is None:
        raise CheckError("no net or instance count in 6_signoff.rpt")
    return slack, nets, instances, problems


def drc_count(reports, logs):
    """Violations left by the detailed router, from its report and its log, which must agree."""
    report = read(reports / "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", report, re.M))
    counts = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
    if not counts:
        raise CheckError("no violation count in 5_2_route.log")
    if int(counts[-1]) != listed:
        raise CheckError(f"router log ends with {counts[-1]} violations, 5_route_drc.rpt lists {listed}")
    return listed


def port_bits(netlist, top):
    """Input and output port bits of the top module of a Verilog netlist."""
    text = read(netlist)
    match = re.search(rf"^module {re.escape(top)}\s*\((.*?)^endmodule", text, re.M | re.S)
    if not match:
        raise CheckError(f"no module {top} in {netlist}")
    ports = {"input": set(), "output": set()}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", match.group(1), re.M):
        for name in (name.strip().lstrip("\\") for name in names.split(",")):
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
            else:
                ports[direction].add(name)
    if not ports["input"] or not ports["output"]:
        raise CheckError(f"no ports read from module {top} in {netlist}")
    return ports


def sdc_commands(text):
    """Commands of an SDC file with continuation lines joined."""
    return [command.strip() for command in re.sub(r"\\\n", " ", text).splitlines()
            if command.strip() and not command.strip().startswith("#")]


def port_delays(sdc_path, ports, clock_ports):
    """Port bits that miss a minimum or a maximum input or output delay in the flow's final SDC."""
    kinds = {("input", "min"): set(), ("input", "max"): set(), ("output", "min"): set(), ("output", "max"): set()}
    for command in sdc_commands(read(sdc_path)):
        words = command.split()
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        direction = "input" if words[0] == "set_input_delay" else "output"
        names = re.findall(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]", command)
        if not names or "-clock" not in words:
            raise CheckError(f"unread port list in {sdc_path.name}: {command[:120]}")
        limits = [limit for limit in ("min", "max") if f"-{limit}" in words] or ["min", "max"]
        bits = {name for group in names for name in " ".join(group).split()}
        for limit in limits:
            kinds[(direction, limit)].update(bits)
    missing = []
    for (direction, limit), found in kinds.items():
        wanted = ports[direction] - clock_ports
        absent = sorted(wanted - found)
        if absent:
            missing.append(f"{len(absent)} {direction}s without a {limit} delay, e.g. {', '.join(absent[:5])}")
    return missing


def unexplained_exceptions(sdc_path):
    """Timing exceptions without a -comment giving their reason."""
    found = []
    for command in sdc_commands(read(sdc_path)):
        if command.split()[0] in EXCEPTIONS and not re.search(r"-comment\s+(\"[^\"]+\"|\{[^}]+\}|\S+)", command):
            found.append(command[:120])
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path)
    parser.add_argument("top")
    parser.add_argument("--max-cells", type=int, required=True)
    parser.add_argument("--synth-only", action="store_true")
    parser.add_argument("--sdc", type=Path, help="source SDC whose exceptions must carry a reason")
    args = parser.parse_args()
    base = ("asap7", args.top, "base")
    reports = args.work.joinpath("reports", *base)
    logs = args.work.joinpath("logs", *base)
    results = args.work.joinpath("results", *base)
    failures = []
    try:
        cells = synth_cells(reports)
        if cells > args.max_cells:
            failures.append(f"{cells} cells after synthesis, more than {args.max_cells}")
        if args.synth_only:
            print(f"{args.top}: {cells} cells after synthesis")
            for failure in failures:
                print(f"  FAIL {failure}")
            return 1 if failures else 0

        slack, (nets, unrouted), instances, problems = signoff(reports)
        drc = drc_count(reports, logs)
        ports = port_bits(results / "6_final.v", args.top)
        clock_ports = {name for name in ports["input"] if re.fullmatch(r"\w*clk_i", name)}
        failures += port_delays(results / "6_final.sdc", ports, clock_ports)
        failures += [f"exception without a reason in 6_final.sdc: {line}"
                     for line in unexplained_exceptions(results / "6_final.sdc")]
        if args.sdc:
            failures += [f"exception without a reason in {args.sdc.name}: {line}"
                         for line in unexplained_exceptions(args.sdc)]
    except CheckError as error:
        print(f"{args.top}: {error}")
        return 1

    if unrouted:
        failures.append(f"{unrouted} of {nets} nets not routed")
    if drc:
        failures.append(f"{drc} routing DRC violations")
    failures += [f"check_setup: {line}" for line in problems]
    figures = []
    for corner in CORNERS:
        for check in CHECKS:
            value = slack[(corner, check)]
            if value is None:
                failures.append(f"no constrained {check} path at {corner}")
                figures.append(f"{corner} {check} none")
                continue
            figures.append(f"{corner} {check} {value[0]:+.1f} ps")
            if value[0] < 0:
                failures.append(f"{check} slack {value[0]:.1f} ps at {corner}: {value[1]} -> {value[2]}")
    print(f"{args.top}: {cells} cells after synthesis, {instances} instances placed, {nets} nets, "
          f"{unrouted} unrouted, {drc} DRC, " + ", ".join(figures))
    for failure in failures:
        print(f"  FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
