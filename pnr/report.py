#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIDES = ("inputs", "outputs")


def fail(message):
    print("sign-off: " + message)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail("missing report %s" % path)
    return path.read_text()


def signoff_figures(text, clocks):
    figures = {}
    slacks = {}
    port_holds = {}
    latencies = {}
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) == 5:
            try:
                slacks[tuple(words[1:4])] = float(words[4])
            except ValueError:
                fail("no slack for %s on line %d" % (" ".join(words[1:4]), number))
        elif words[0] == "port_hold" and len(words) == 5:
            try:
                port_holds[tuple(words[1:4])] = float(words[4])
            except ValueError:
                fail("no port hold slack for %s on line %d" % (" ".join(words[1:4]), number))
        elif words[0] == "latency" and len(words) == 5:
            try:
                latencies[tuple(words[1:3])] = (float(words[3]), float(words[4]))
            except ValueError:
                fail("no clock latency for %s on line %d" % (" ".join(words[1:3]), number))
        elif words[0] in ("cells", "hold_buffers", "area_um2", "core_um2", "utilization_pct", "unrouted_nets") and len(words) == 2:
            try:
                figures[words[0]] = float(words[1])
            except ValueError:
                fail("unparsed line %d: %s" % (number, line))
        else:
            fail("unparsed line %d: %s" % (number, line))
    for name in ("cells", "hold_buffers", "area_um2", "core_um2", "utilization_pct", "unrouted_nets"):
        if name not in figures:
            fail("no %s in the sign-off report" % name)
    for corner in CORNERS:
        for clock in clocks:
            for check in CHECKS:
                if (corner, clock, check) not in slacks:
                    fail("no %s slack for %s at %s" % (check, clock, corner))
            for side in SIDES:
                if (corner, clock, side) not in port_holds:
                    fail("no port hold slack for the %s of %s at %s" % (side, clock, corner))
            if (corner, clock) not in latencies:
                fail("no clock latency for %s at %s" % (clock, corner))
    return figures, slacks, port_holds, latencies


# The router's DRC report lists one entry per violation, and its log ends with
# the count of the last iteration. Both must be there and agree.
def router_violations(drc_text, log_text):
    listed = sum(1 for line in drc_text.splitlines() if line.startswith("violation type"))
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        fail("no violation count in the detailed-route log")
    if int(counts[-1]) != listed:
        fail("the router log counts %s violations, its report lists %d" % (counts[-1], listed))
    return listed


def main():
    if len(sys.argv) < 4:
        fail("usage: report.py REPORTS_DIR LOGS_DIR CLOCK...")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    clocks = sys.argv[3:]

    figures, slacks, port_holds, latencies = signoff_figures(read(reports / "6_signoff.rpt"), clocks)
    violations = router_violations(read(reports / "5_route_drc.rpt"), read(logs / "5_2_route.log"))

    print("cells            %d" % figures["cells"])
    print("hold buffers     %d" % figures["hold_buffers"])
    print("area             %.1f um2 (core %.1f um2)" % (figures["area_um2"], figures["core_um2"]))
    print("utilization      %.1f%%" % figures["utilization_pct"])
    print("corner  clock    setup ps   hold ps")
    for corner in CORNERS:
        for clock in clocks:
            print("%-7s %-8s %8.1f  %8.1f" % (corner, clock, slacks[(corner, clock, "setup")],
                                             slacks[(corner, clock, "hold")]))
    print("clock latency at the registers, ps")
    print("corner  clock    earliest  latest")
    for corner in CORNERS:
        for clock in clocks:
            print("%-7s %-8s %8.1f  %6.1f" % ((corner, clock) + latencies[(corner, clock)]))
    print("port hold at each corner's own budget, ps")
    print("corner  clock    inputs   outputs")
    for corner in CORNERS:
        for clock in clocks:
            print("%-7s %-8s %7.1f  %8.1f" % (corner, clock, port_holds[(corner, clock, "inputs")],
                                            port_holds[(corner, clock, "outputs")]))
    print("DRC violations   %d" % violations)
    print("unrouted nets    %d" % figures["unrouted_nets"])

    misses = ["%s %s at %s %.1f ps" % (check, clock, corner, slack)
              for (corner, clock, check), slack in sorted(slacks.items()) if slack < 0]
    misses += ["port hold of the %s of %s at %s %.1f ps" % (side, clock, corner, slack)
               for (corner, clock, side), slack in sorted(port_holds.items()) if slack < 0]
    if violations:
        misses.append("%d DRC violations" % violations)
    if figures["unrouted_nets"]:
        misses.append("%d unrouted nets" % figures["unrouted_nets"])
    if misses:
        fail("missed: " + ", ".join(misses))
    print("sign-off: pass")


if __name__ == "__main__":
    main()
