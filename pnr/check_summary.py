import re
import sys

CORNERS = ("slow", "fast")
NETS = ("VDD", "VSS")
CLOCK_MHZ = 96


def main(path):
    try:
        with open(path) as stream:
            text = stream.read()
    except OSError as error:
        print(f"{path}: {error}", file=sys.stderr)
        return 1
    print(text, end="")

    misses = []
    # Every kind of line appears once, so a second line of a kind cannot hide behind the first.
    kinds = re.findall(
        r"^(stage|routed nets|wires join|router drc|supply pins|power grid \S+|clock clk_i|"
        r"constraint check|corner \S+|ports \S+ \S+) ",
        text,
        re.M,
    )
    for kind in sorted(set(kinds)):
        if kinds.count(kind) > 1:
            misses.append(f"{kinds.count(kind)} lines of '{kind}'")

    stage = re.search(r"^stage (\S+), parasitics (.*)$", text, re.M)
    if not stage:
        misses.append("no stage")
    elif stage.group(2) != "extracted":
        misses.append(f"stage {stage.group(1)} timed with parasitics {stage.group(2)}")

    routed = re.search(r"^routed nets (\d+) of (\d+)$", text, re.M)
    if not routed:
        misses.append("no routed net count")
    elif routed.group(1) != routed.group(2) or routed.group(2) == "0":
        misses.append(f"{routed.group(1)} of {routed.group(2)} nets routed")

    wires = re.search(r"^wires join every pin (\S+)$", text, re.M)
    if not wires:
        misses.append("no wiring check")
    elif wires.group(1) != "yes":
        misses.append("wires do not join every pin")

    supplies = re.search(r"^supply pins off their net (\d+)$", text, re.M)
    if not supplies:
        misses.append("no supply pin check")
    elif supplies.group(1) != "0":
        misses.append(f"{supplies.group(1)} supply pins off their net")

    drc = re.search(r"^router drc violations (\d+)$", text, re.M)
    if not drc:
        misses.append("no router DRC count")
    elif int(drc.group(1)) > 0:
        misses.append(f"{drc.group(1)} router DRC violations")

    for net in NETS:
        grid = re.search(rf"^power grid {net} (.*)$", text, re.M)
        if not grid:
            misses.append(f"no power grid check of {net}")
        elif grid.group(1) != "connected":
            misses.append(f"power grid {net} {grid.group(1)}")

    period = 1000.0 / CLOCK_MHZ
    clock = re.search(r"^clock clk_i period (\d+\.\d+) ns$", text, re.M)
    if not clock:
        misses.append("no clock period")
    elif abs(float(clock.group(1)) - period) > 0.001:
        misses.append(f"clock period {clock.group(1)} ns, not {period:.3f} ns")

    check = re.search(r"^constraint check warnings (\d+)$", text, re.M)
    if not check:
        misses.append("no constraint check")
    elif check.group(1) != "0":
        misses.append(f"{check.group(1)} constraint check warnings")

    for corner in CORNERS:
        slack = re.search(
            rf"^corner {corner} setup slack (\S+) ns, hold slack (\S+) ns$", text, re.M
        )
        if not slack:
            misses.append(f"no slack at the {corner} corner")
            continue
        for kind, value in zip(("setup", "hold"), slack.groups()):
            # A slack rounded to -0.000 is still negative, and one beyond the period means that
            # no path was timed.
            if not re.fullmatch(r"-?\d+\.\d+", value):
                misses.append(f"{kind} slack at the {corner} corner is {value}")
            elif value.startswith("-"):
                misses.append(f"{kind} slack at the {corner} corner is {value} ns")
            elif float(value) > period:
                misses.append(f"{kind} slack at the {corner} corner is {value} ns, no path timed")

    for corner in CORNERS:
        for end in ("earliest", "latest"):
            for sink in ("sink", "register"):
                line = rf"^clock tree {corner} {end} {sink} -?\d+\.\d+ ns at \S+$"
                if not re.search(line, text, re.M):
                    misses.append(f"no {end} clock {sink} at the {corner} corner")
        references = re.findall(rf"^clock tree {corner} reference pin (.*)$", text, re.M)
        if not references:
            misses.append(f"no reference pin latency at the {corner} corner")
        for reference in references:
            if not re.fullmatch(r"\S+ -?\d+\.\d+ ns, .*", reference):
                misses.append(f"reference pin {reference} at the {corner} corner")

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            port = re.search(
                rf"^ports {corner} {kind} .*; worst against the register ends (\S+) ns$", text, re.M
            )
            if not port:
                misses.append(f"no port {kind} check at the {corner} corner")
            elif not re.fullmatch(r"\d+\.\d+", port.group(1)):
                misses.append(f"port {kind} slack at the {corner} corner is {port.group(1)} ns")

    if misses:
        print("pnr: fails, " + ", ".join(misses), file=sys.stderr)
        return 1
    print(
        "pnr: every net routed, no router DRC violation, power grid connected, "
        f"{CLOCK_MHZ} MHz clock, every port and endpoint constrained, "
        "no negative slack at either corner, also at the ports against the register ends"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
