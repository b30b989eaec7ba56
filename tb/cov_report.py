#!/usr/bin/env python3
"""Reads the merged Verilator coverage of `make coverage` and checks it against the targets of the
test plan: line and branch figures of the RTL from verilator_coverage's summary, and a non-zero
count for every cover point the plan names, counted in the plan's cover instance only. Exits
non-zero on a miss or on anything unreadable. An optional fifth argument names the block the
figures belong to (lin_solve), printed in each line; without it the lines name no block."""
import re
import sys

TARGET_PERCENT = 90.0


def summary_figures(path):
    figures = {}
    for line in open(path, encoding="utf-8"):
        match = re.match(r"\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\)", line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)),
                                       int(match.group(4)))
    return figures


def cover_counts(path, instance):
    """Sums the count of every user cover point of the named instance, by point name."""
    counts = {}
    for line in open(path, encoding="utf-8", errors="replace"):
        if not line.startswith("C '"):
            continue
        key, _, count = line.rstrip("\n").rpartition("' ")
        fields = {}
        for item in key[3:].split("\x01"):
            tag, separator, value = item.partition("\x02")
            if separator:
                fields[tag] = value
        hierarchy = fields.get("h", "").split(".")
        if fields.get("page", "").startswith("v_user/") and instance in hierarchy[:-1]:
            name = fields.get("o", "")
            counts[name] = counts.get(name, 0) + int(count)
    return counts


def plan_points(path):
    """Cover point names: the ``c_...`` names in the second column of the plan's table rows."""
    points = []
    for line in open(path, encoding="utf-8"):
        points.extend(re.findall(r"``(c_[a-z0-9_]+)``", line))
    return points


def main():
    if len(sys.argv) not in (5, 6):
        print("usage: cov_report.py SUMMARY MERGED PLAN INSTANCE [BLOCK]")
        sys.exit(2)
    summary, merged, plan, instance = sys.argv[1:5]
    block = f"{sys.argv[5]} " if len(sys.argv) == 6 else ""
    failed = False
    figures = summary_figures(summary)
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][2] == 0:
            print(f"coverage: {block}no {kind} figure in {summary}")
            failed = True
            continue
        percent, hit, total = figures[kind]
        verdict = "ok" if percent >= TARGET_PERCENT else "BELOW TARGET"
        print(f"coverage: {block}RTL {kind} coverage {percent:.1f}% ({hit}/{total} points), target "
              f"{TARGET_PERCENT:.0f}%: {verdict}")
        failed |= percent < TARGET_PERCENT
    counts = cover_counts(merged, instance)
    points = plan_points(plan)
    if not points:
        print(f"coverage: {block}no cover points found in {plan}")
        failed = True
    missed = [name for name in points if counts.get(name, 0) == 0]
    for name in missed:
        print(f"coverage: {block}cover point {name} of the plan not hit"
              + ("" if name in counts else " (not in the database)"))
    print(f"coverage: {block}{len(points) - len(missed)} of {len(points)} cover points of the plan hit "
          f"(instance {instance})")
    failed |= bool(missed)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
