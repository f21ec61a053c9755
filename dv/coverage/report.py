import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

import yaml

REPO = Path(__file__).resolve().parents[2]
KINDS = ("line", "branch")
EXCLUSION_COLUMNS = ("file", "match", "point", "reason")


class Failure(list):
    def add(self, text):
        self.append(text)
        print(f"coverage: FAIL {text}")


def read_points(path):
    """{(file, line, column, type, comment): count} of a Verilator coverage file, every instance summed.
    The type is the point's own field, or else the v_<type>/ prefix of its page."""
    points = {}
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            if text.startswith("#") or not text.strip():
                continue
            raise ValueError(f"{path}:{number}: unparsed line")
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed point")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        kind = fields.get("t") or fields.get("page", "").removeprefix("v_").split("/")[0]
        if "f" not in fields or "l" not in fields or not kind:
            raise ValueError(f"{path}:{number}: point without file, line or type")
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def relative(name):
    path = Path(name)
    path = path if path.is_absolute() else REPO / path
    try:
        return str(path.resolve().relative_to(REPO))
    except ValueError:
        return name


def synthesis_off_lines(lines):
    """Line numbers inside `ifndef SYNTHESIS ... `endif (or its `else)."""
    inside = set()
    depth = 0
    start = None
    for number, text in enumerate(lines, 1):
        word = text.strip()
        if start is None and re.match(r"`ifndef\s+SYNTHESIS\b", word):
            start, depth = number, 1
            continue
        if start is not None:
            if re.match(r"`if(n)?def\b", word):
                depth += 1
            elif word.startswith("`endif"):
                depth -= 1
            elif word.startswith("`else") and depth == 1:
                depth = 0
            if depth == 0:
                inside.update(range(start, number + 1))
                start = None
    return inside


def function_lines(lines, name):
    """Line numbers of every function called name, from its header to its endfunction."""
    inside = set()
    start = None
    for number, text in enumerate(lines, 1):
        if start is None and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            start = number
        if start is not None and re.match(r"\s*endfunction\b", text):
            inside.update(range(start, number + 1))
            start = None
    return inside


def read_exclusions(path, failures):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "file":
            continue
        if len(fields) != len(EXCLUSION_COLUMNS) or not fields[3].strip():
            failures.add(f"{path}:{number}: an exclusion needs a file, a match, a point and a reason")
            continue
        row = dict(zip(EXCLUSION_COLUMNS, fields), number=number, used=0)
        if not (row["match"] in ("ifndef SYNTHESIS", "no points") or row["match"].startswith(("text:", "function:"))):
            failures.add(f"{path}:{number}: match must be 'ifndef SYNTHESIS', 'no points', 'text:<source line>' "
                         "or 'function:<name>'")
            continue
        rows.append(row)
    return rows


def excluded_by(row, file, line, kind, comment, sources):
    if row["match"] == "no points" or not fnmatch.fnmatch(file, row["file"]):
        return False
    point_kind, _, point_comment = row["point"].partition(":")
    if point_kind not in ("*", kind) or (point_comment and point_comment != comment):
        return False
    lines = row.setdefault("lines", {})
    if file not in lines:
        text = sources[file]
        if row["match"] == "ifndef SYNTHESIS":
            lines[file] = synthesis_off_lines(text)
        elif row["match"].startswith("function:"):
            lines[file] = function_lines(text, row["match"][len("function:"):].strip())
        else:
            wanted = row["match"][len("text:"):].strip()
            lines[file] = {number for number, source in enumerate(text, 1) if source.strip() == wanted}
    return line in lines[file]


def check_runs(runs, suites, failures):
    data = []
    for suite in suites:
        folder = runs / suite
        rc_file = folder / "rc"
        rc = rc_file.read_text().strip() if rc_file.exists() else "none"
        results = folder / "results.xml"
        cases = list(ElementTree.parse(results).iter("testcase")) if results.exists() else []
        bad = [case.get("name") for case in cases
               if case.find("failure") is not None or case.find("error") is not None]
        if rc != "0":
            failures.add(f"suite {suite}: simulator exit code {rc} ({folder / 'sim.log'})")
        if not cases:
            failures.add(f"suite {suite}: no test ran ({folder / 'sim.log'})")
        if bad:
            failures.add(f"suite {suite}: failed {', '.join(bad)} ({folder / 'sim.log'})")
        dat = folder / "coverage.dat"
        if not dat.exists() or dat.stat().st_size == 0:
            failures.add(f"suite {suite}: no coverage data ({dat})")
        else:
            data.append(dat)
    return data


def line_table(points):
    """{(file, line): covered} of the line points; a source line is covered when every point on it is hit."""
    lines = {}
    for (file, line, _, kind, _), count in points.items():
        if kind == "line":
            lines[(file, line)] = lines.get((file, line), True) and count > 0
    return lines


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    - "


def report_code(points, rtl, exclusions, args, failures):
    sources = {file: (REPO / file).read_text(errors="replace").splitlines() for file in rtl}
    kept = {}
    excluded = {}
    measured = set()
    for key, count in points.items():
        file = relative(key[0])
        if file not in sources or key[3] not in KINDS:
            continue
        measured.add(file)
        key = (file,) + key[1:]
        rows = [row for row in exclusions if excluded_by(row, file, key[1], key[3], key[4], sources)]
        if not rows:
            kept[key] = kept.get(key, 0) + count
            continue
        for row in rows:
            row["used"] += 1
            if count and row["match"] != "ifndef SYNTHESIS":
                failures.add(f"{file}:{key[1]} {key[3]} {key[4]} is excluded (row {row['number']}) but was hit "
                             f"{count} times, so a test reaches it")
        excluded[key] = rows[0]["reason"]
    for row in exclusions:
        if row["match"] == "no points":
            for file in rtl:
                if fnmatch.fnmatch(file, row["file"]):
                    row["used"] += 1
                    if file in measured:
                        failures.add(f"{args.exclusions}:{row['number']}: {file} is listed without points but has some")
    for row in exclusions:
        if not row["used"]:
            failures.add(f"{args.exclusions}:{row['number']}: exclusion matches no point of {row['file']}")

    lines = line_table(kept)
    branches = {key: count > 0 for key, count in kept.items() if key[3] == "branch"}
    print(f"coverage: {'unit':34s} {'lines':>18s} {'branches':>18s} {'excluded':>9s}")
    totals = [0, 0, 0, 0]
    for file in rtl:
        line_hits = [covered for (name, _), covered in lines.items() if name == file]
        branch_hits = [covered for key, covered in branches.items() if key[0] == file]
        excluded_here = sum(1 for key in excluded if key[0] == file)
        if file not in measured:
            if not any(row["match"] == "no points" and fnmatch.fnmatch(file, row["file"]) for row in exclusions):
                failures.add(f"{file}: no line or branch point in the coverage data")
            else:
                print(f"coverage: {file:34s} no statements, listed in {args.exclusions}")
            continue
        figures = (sum(line_hits), len(line_hits), sum(branch_hits), len(branch_hits))
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"coverage: {file:34s} {figures[0]:5d}/{figures[1]:<5d} {percent(*figures[:2])} "
              f"{figures[2]:5d}/{figures[3]:<5d} {percent(*figures[2:])} {excluded_here:9d}")
    print(f"coverage: {'total':34s} {totals[0]:5d}/{totals[1]:<5d} {percent(*totals[:2])} "
          f"{totals[2]:5d}/{totals[3]:<5d} {percent(*totals[2:])} {len(excluded):9d}")

    holes = sorted([f"{file}:{line} line" for (file, line), covered in lines.items() if not covered]
                   + [f"{key[0]}:{key[1]} branch {key[4]}" for key, covered in branches.items() if not covered],
                   key=lambda text: (text.split(":")[0], int(text.split(":")[1].split()[0])))
    hole_file = Path(args.runs) / "holes.txt"
    hole_file.write_text("".join(text + "\n" for text in holes))
    print(f"coverage: {len(holes)} unhit lines and branches listed in {hole_file}, annotated sources in "
          f"{Path(args.runs) / 'annotated'}")
    for text in holes[:args.show]:
        print(f"coverage:   {text}")
    if len(holes) > args.show:
        print(f"coverage:   ... {len(holes) - args.show} more")

    for name, (hit, total), minimum in (("lines", totals[:2], args.line_min), ("branches", totals[2:], args.branch_min)):
        if not total:
            failures.add(f"no {name} counted")
        elif 100.0 * hit / total < minimum:
            failures.add(f"{name} at {100.0 * hit / total:.1f} %, below {minimum} %")


def bin_name(value):
    return str(value)


def report_cover_points(runs, top_suites, failures):
    hits = {}
    excluded = {}
    for suite in top_suites:
        path = runs / suite / "cover_points.yml"
        if not path.exists():
            failures.add(f"suite {suite}: no cover point file ({path})")
            continue
        data = yaml.safe_load(path.read_text()) or {}
        for point, reasons in (data.pop("excluded", None) or {}).items():
            for value, reason in reasons.items():
                excluded.setdefault(point, {})[bin_name(value)] = reason
        for point, attributes in data.items():
            for value, count in (attributes.get("bins:_hits") or {}).items():
                key = (point, bin_name(value))
                hits[key] = hits.get(key, 0) + count
    if not hits and top_suites:
        failures.add("no cover point bins in the top-level runs")
    unhit = []
    for (point, value), count in sorted(hits.items()):
        reason = excluded.get(point, {}).get(value)
        if count == 0 and not (reason or "").strip():
            unhit.append(f"{point} {value}")
    for point, values in sorted(excluded.items()):
        for value, reason in values.items():
            if not (reason or "").strip():
                failures.add(f"cover point bin {point} {value} is excluded without a reason")
    covered = sum(1 for count in hits.values() if count)
    print(f"coverage: cover points, {covered} of {len(hits)} bins hit over {len(top_suites)} top-level suites, "
          f"{sum(len(values) for values in excluded.values())} excluded with a reason")
    for text in unhit:
        print(f"coverage:   unhit bin {text}")
    if unhit:
        failures.add(f"{len(unhit)} cover point bins neither hit nor excluded")


def main(argv=None):
    parser = argparse.ArgumentParser(description="merge the coverage of the suite runs and check it")
    parser.add_argument("--runs", required=True, help="folder with one folder per suite run")
    parser.add_argument("--suites", required=True)
    parser.add_argument("--top-suites", default="")
    parser.add_argument("--rtl", required=True, help="the RTL files, as listed")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--show", type=int, default=60, help="unhit points printed")
    args = parser.parse_args(argv)

    runs = Path(args.runs)
    failures = Failure()
    suites = args.suites.split()
    rtl = args.rtl.split()
    if not suites or not rtl:
        failures.add("no suites or no RTL files given")
    exclusions = read_exclusions(Path(args.exclusions), failures)
    data = check_runs(runs, suites, failures)

    merged = runs / "merged.dat"
    points = None
    if data:
        merge = subprocess.run([args.merge_tool, "--write", str(merged)] + [str(path) for path in data],
                               capture_output=True, text=True, check=False)
        annotate = subprocess.run([args.merge_tool, "--annotate", str(runs / "annotated"), str(merged)],
                                  capture_output=True, text=True, check=False, cwd=REPO)
        if merge.returncode or not merged.exists():
            failures.add(f"merging the coverage data failed: {merge.stderr.strip()}")
        elif annotate.returncode:
            failures.add(f"annotating the sources failed: {annotate.stderr.strip()}")
        else:
            try:
                points = read_points(merged)
            except ValueError as error:
                failures.add(str(error))
    if points is not None:
        report_code(points, rtl, exclusions, args, failures)
    report_cover_points(runs, args.top_suites.split(), failures)

    if failures:
        print(f"coverage: FAIL, {len(failures)} problems")
        return 1
    print("coverage: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
