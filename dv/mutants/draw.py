import argparse
import hashlib
import subprocess
import sys
import tempfile
from pathlib import Path

from .operators import applicable, candidate_lines, line_class

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
RANDOM_SOURCE = HERE / "random-source"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test")
TITLE = ("# Deliberate one-line faults in the RTL, drawn for mutation testing. They are test bugs: run.py applies\n"
         "# each one only to its own copy of the repository, and none of them belongs in the design.\n")
UNIT_TESTS = {"ery_leaf_stage": "leaf_stage", "ery_cmd_parse": "cmd_parse", "ery_stats": "stats",
              "ery_err_log": "err_log", "ery_admit": "admit", "ery_scrub": "scrub", "ery_export": "export",
              "ery_export_sum": "export", "ery_export_gap": "export", "ery_export_write": "export",
              "ery_axi_wr_arb": "axi_wr_arb", "ery_ram_sp": "ram", "ery_ram_2p": "ram",
              "ery_cmd_cpl": "cmd_cpl", "ery_cmd_fetch": "cmd_fetch", "ery_overflow": "overflow",
              "ery_read_back": "read_back", "ery_read_back_decode": "read_back", "ery_ovf_mask_fifo": "ovf_mask_fifo", "ery_regs": "regs",
              "ery_cmd_check": "cmd_parse", "ery_cmd_token": "cmd_parse", "ery_stats_select": "stats",
              "ery_stats_rmw": "stats", "ery_overflow_match": "overflow"}
DEFAULT_TEST = "top"


def read_table(path=TABLE):
    rows = []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows, path=TABLE):
    lines = [TITLE.rstrip("\n"), "\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def shuf(items, count, source, scratch):
    """Pick `count` items with shuf and the committed random source, so that a draw repeats exactly."""
    if not items or count <= 0:
        return []
    listing = Path(scratch) / "candidates"
    listing.write_text("\n".join(items) + "\n")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def units(rtl, names, lines=None):
    files = sorted(Path(rtl).glob("ery_*.sv"))
    # a file named by --lines is drawn from even where it holds a package
    if lines:
        return [f for f in files if f"rtl/{f.name}" in {name for name, _ in lines}]
    files = [f for f in files if not any(line.startswith("package ") for line in f.read_text().splitlines())]
    if names:
        files = [f for f in files if f.stem in names]
    return files


def line_list(items):
    wanted = set()
    for item in items:
        name, _, number = item.rpartition(":")
        if not name or not number.isdigit():
            raise SystemExit(f"--lines takes FILE:LINE, such as rtl/ery_leaf_stage.sv:120, not '{item}'")
        wanted.add((name, int(number)))
    return wanted


def main(argv=None):
    parser = argparse.ArgumentParser(description="draw RTL lines for mutants and append them to the table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*", help="module names to draw from (every ery_ module by default)")
    parser.add_argument("--rtl", default=str(REPO / "rtl"))
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--random-source", default=str(RANDOM_SOURCE))
    parser.add_argument("--seed", default="eryngium-mutants", help="selects the operator of each drawn line")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=SUITE",
                        help="suite that should catch faults in UNIT")
    parser.add_argument("--default-test", default=DEFAULT_TEST)
    parser.add_argument("--lines", nargs="*", metavar="FILE:LINE",
                        help="draw only from these lines, up to --count of them and with no share of control "
                             "lines")
    args = parser.parse_args(argv)

    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    tests = dict(UNIT_TESTS, **dict(item.split("=", 1) for item in args.test))
    rtl = Path(args.rtl)
    wanted = line_list(args.lines) if args.lines else None

    # candidate lines by class
    pools = {"control": [], "data": []}
    operators = {}
    for path in units(rtl, args.units, wanted):
        relative = f"rtl/{path.name}"
        for number, text in candidate_lines(path.read_text()):
            if (relative, number) in taken or (wanted and (relative, number) not in wanted):
                continue
            kind = line_class(text)
            choices = applicable(text, kind)
            if choices:
                pools[kind].append(f"{relative}:{number}")
                operators[(relative, number)] = (kind, text, choices)

    # half of the lines from control logic, unless the lines are given
    control = (args.count + 1) // 2
    with tempfile.TemporaryDirectory() as scratch:
        if wanted:
            drawn = shuf(pools["control"] + pools["data"], args.count, args.random_source, scratch)
        else:
            drawn = shuf(pools["control"], control, args.random_source, scratch)
            drawn += shuf(pools["data"], args.count - control, args.random_source, scratch)

    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for item in drawn:
        relative, number = item.rsplit(":", 1)
        number = int(number)
        kind, text, choices = operators[(relative, number)]
        pick = int(hashlib.sha256(f"{args.seed}:{item}".encode()).hexdigest(), 16) % len(choices)
        name, new = choices[pick]
        unit = Path(relative).stem
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": relative, "line": number, "class": kind,
                     "operator": name, "old": text, "new": new, "test": tests.get(unit, args.default_test)})
        next_id += 1

    if wanted:
        found = {tuple(item.rsplit(":", 1)) for item in pools["control"] + pools["data"]}
        for name, number in sorted(wanted - {(name, int(number)) for name, number in found}):
            print(f"{name}:{number} is taken or no candidate for any operator")
    write_table(rows, table)
    print(f"{len(drawn)} lines drawn ({len(pools['control'])} control and {len(pools['data'])} data candidates), "
          f"{len(rows)} rows in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
