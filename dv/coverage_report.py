#!/usr/bin/env python3
# Coverage summary against the target

import argparse
import re
import subprocess
import sys
from pathlib import Path


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            sys.exit(f"coverage: line {number} of {path} is not a coverage point")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append((line, fields, int(match.group(2))))
    return points


def read_waivers(path, root):
    waivers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"coverage: waiver on line {number} of {path} has no reason")
        file, lines, reason = parts
        if lines == "*":
            first, last = 0, 1 << 30
        else:
            first, _, last = lines.partition("-")
            first, last = int(first), int(last or first)
        waivers.append({"file": str(root / file), "first": first, "last": last,
                        "reason": reason, "text": f"{file} {lines}", "points": 0})
    return waivers


def waived(fields, waivers):
    for waiver in waivers:
        line = int(fields.get("l", 0))
        if fields.get("f") == waiver["file"] and waiver["first"] <= line <= waiver["last"]:
            waiver["points"] += 1
            return True
    return False


def line_branch(data, work, name, waivers, rtl):
    # Drop the hierarchy and module specialization so that every instance of a source point
    # merges into one
    kept = []
    branches = {}
    for line, fields, count in read_points(data):
        if waived(fields, waivers):
            continue
        line = re.sub("\x01h\x02[^\x01']*", "", line)
        kept.append(re.sub("(\x01page\x02[^\x01]*?)__[^\x01/]*\x01", "\\1\x01", line))
        if fields.get("t") == "branch" and fields.get("f") in rtl:
            key = (fields["f"], fields.get("l"), fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, 0) + count
    filtered = work / f"{name}.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n")
    info = work / f"{name}.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(filtered)], check=True)

    files = {}
    current = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            current = line[3:] if line[3:] in rtl else None
            if current:
                files.setdefault(current, [0, 0, 0, 0])
        elif current and line.startswith("DA:"):
            count = line.split(",")[1]
            files[current][1] += 1
            files[current][0] += count not in ("0", "-")
    for (file, *_), count in branches.items():
        files.setdefault(file, [0, 0, 0, 0])
        files[file][3] += 1
        files[file][2] += count > 0
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(files):
    lines = [sum(entry[index] for entry in files.values()) for index in range(4)]
    return lines[0], lines[1], lines[2], lines[3]


def row(name, count, hit_lines, lines, hit_branches, branches, note=""):
    return (f"{name:<20} {count:>5}  {hit_lines:>6}/{lines:<6} {percent(hit_lines, lines):6.1f}%"
            f"  {hit_branches:>6}/{branches:<6} {percent(hit_branches, branches):6.1f}%  {note}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--waivers", type=Path, required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--rtl", type=Path, required=True)
    parser.add_argument("--run", action="append", default=[])
    parser.add_argument("--known", action="append", default=[])
    args = parser.parse_args()

    # Collect the RTL files of the shipped build
    rtl = set()
    for line in args.rtl.read_text().splitlines():
        line = line.strip()
        if re.match(r"^rtl/(core|prim)/.*\.sv$", line):
            rtl.add(str(args.root / line))

    # Merge each run's data and note the sources it read
    runs = []
    compiled = set()
    misses = []
    known = []
    for item in args.run:
        name, folder = item.split("=", 1)
        data = sorted(Path(folder).glob("*.dat"))
        if not data:
            misses.append(f"run {name} left no data in {folder}")
            continue
        for path in data:
            read_points(path)
        merged = args.work / f"{name}_raw.dat"
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
                       check=True)
        for depend in Path(folder).rglob("*__ver.d"):
            compiled.update(depend.read_text().split())

        # Every run needs a passing verdict, and a known issue keeps its data and is listed
        results = sorted(Path(folder).glob("*.result"))
        failed = []
        for result in results:
            if result.read_text().strip() == "PASS":
                continue
            if name == "top" and result.stem in args.known:
                known.append(result.stem)
            else:
                failed.append(f"{result.stem} FAILED")
        if not results:
            failed = ["no verdict"]
        if name == "top":
            failed += [f"{path.stem} no verdict" for path in data
                       if not path.with_suffix(".result").exists()]
        if failed:
            misses.append(f"run {name}: " + ", ".join(failed))
        runs.append((name, merged, bool(failed)))

    waivers = read_waivers(args.waivers, args.root)
    out = []
    out.append(f"Line and branch coverage of rtl/core and rtl/prim, target {args.target:.0f}%")
    out.append("")
    out.append(f"{'run':<20} {'files':>5}  {'lines':>21}  {'branches':>21}")

    # Report each run over the RTL it compiles
    for name, merged, failed in runs:
        files = line_branch(merged, args.work, name, waivers, rtl)
        out.append(row(name, len(files), *figures(files), "test FAILED" if failed else ""))

    if known:
        out.append("Known issues, failed with their data kept: " + ", ".join(known))

    # Report the merged total over every RTL file
    for waiver in waivers:
        waiver["points"] = 0
    total = line_branch(args.work / "merged.dat", args.work, "total", waivers, rtl)
    hit_lines, lines, hit_branches, branches = figures(total)
    whole = {waiver["file"] for waiver in waivers if waiver["first"] == 0}
    missing = []
    quiet = []
    for path in sorted(rtl - set(total) - whole):
        name = str(Path(path).relative_to(args.root))
        if not re.search(r"\b(always(_ff|_comb|_latch)?|initial|function|task)\b", Path(path).read_text()):
            quiet.append(name)
        elif path in compiled:
            missing.append(f"{name} (read but not instantiated)")
        else:
            missing.append(f"{name} (not compiled)")
    verdict = "met"
    if percent(hit_lines, lines) < args.target:
        misses.append(f"total lines {percent(hit_lines, lines):.1f}% below {args.target:.0f}%")
    if percent(hit_branches, branches) < args.target:
        misses.append(f"total branches {percent(hit_branches, branches):.1f}% below {args.target:.0f}%")
    if missing:
        misses.append(f"{len(missing)} RTL files with logic have no data")
    if percent(hit_lines, lines) < args.target or percent(hit_branches, branches) < args.target or missing:
        verdict = "MISS"
    out.append(row("total", len(total), hit_lines, lines, hit_branches, branches, verdict))
    if missing:
        out.append("")
        out.append(f"{len(missing)} RTL files with logic have no data, which counts as a miss:")
        out.extend("  " + name for name in missing)
    if quiet:
        out.append("")
        out.append("RTL files with no procedural code, so no points: " + ", ".join(quiet))

    # List the files under the target, which show where tests are short but do not decide
    out.append("")
    out.append("Files below the target (the target applies to the total):")
    for path in sorted(total):
        entry = total[path]
        if percent(entry[0], entry[1]) < args.target or percent(entry[2], entry[3]) < args.target:
            out.append(row(Path(path).name[:-3], "", *entry))

    # List the waivers
    out.append("")
    out.append(f"Waivers ({len(waivers)}):")
    for waiver in waivers:
        if waiver["points"]:
            note = f"{waiver['points']} points"
        elif waiver["first"] == 0:
            note = "whole file"
        else:
            note = "matches no point"
        out.append(f"  {waiver['text']} ({note}): {waiver['reason']}")

    # Report the test plan cover points
    source = args.root / "rtl/check/ppk_cover.sv"
    labels = re.findall(r"^\s*(cover_\w+)\s*:", source.read_text(), re.M)
    counts = {}
    for _, fields, count in read_points(args.work / "merged.dat"):
        if fields.get("f", "").endswith("ppk_cover.sv") and fields.get("t") != "line" \
                and fields.get("t") != "branch":
            label = fields.get("o", "").split(".")[-1]
            counts[label] = counts.get(label, 0) + count
    out.append("")
    out.append("Cover points:")
    for label in labels:
        if label in counts:
            out.append(f"  {label:<32} {counts[label]:>8}  {'hit' if counts[label] else 'MISS'}")
        else:
            out.append(f"  {label:<32} {'-':>8}  no data")
    hit = sum(1 for label in labels if counts.get(label, 0))
    out.append(f"  {hit} of {len(labels)} hit")
    if not labels:
        misses.append(f"no cover points found in {source}")
    if hit < len(labels):
        unhit = [label for label in labels if not counts.get(label, 0)]
        misses.append(f"{len(unhit)} of {len(labels)} cover points not hit: " + ", ".join(unhit))

    # Give the verdict
    out.append("")
    if misses:
        out.append("coverage: MISS")
        out.extend("  " + miss for miss in misses)
    else:
        out.append("coverage: met")
    text = "\n".join(out) + "\n"
    (args.work / "summary.txt").write_text(text)
    print(text, end="")
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()
