import argparse
import hashlib
import os
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager
from pathlib import Path

from .draw import HERE, REPO, TABLE, read_table, write_table

RESULTS = HERE / "results.tsv"
WAIVERS = HERE / "waivers.tsv"
WAIVERS_MAX = 2
RESULT_COLUMNS = ("id", "test", "outcome", "detail")
RESULTS_TITLE = ("# Outcome of the last run of each mutant in mutants.tsv. A mutant is killed when a test that passes\n"
                 "# on the unchanged RTL fails, or the testbench's cycle watchdog fires. A build error or a\n"
                 "# wall-clock time-out is never a kill.")
STOPPED = "Regression stopped after"
IGNORED = shutil.ignore_patterns(".git", "build", "__pycache__", "sim_build", "results.xml")


class JobSlots:
    """Slots for the runs. Under a parallel make they are its job server's, so the mutants share the cores
    with the targets that run beside them; otherwise there are `count` of them."""

    def __init__(self, count):
        self.fifo = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(word.partition(":")[2], os.O_RDWR)
        # make gives each of its jobs one slot without a token, and this process is one job
        self.own = threading.Semaphore(1 if self.fifo is not None else count)

    @contextmanager
    def slot(self):
        if self.own.acquire(blocking=self.fifo is None):
            try:
                yield
            finally:
                self.own.release()
            return
        token = os.read(self.fifo, 1)
        try:
            yield
        finally:
            os.write(self.fifo, token)


def locate(lines, row):
    """Index of the row's line: at its recorded number, else the nearest line with exactly its old text."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index] == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return index + 1


def read_results(folder):
    """{test name: failure text or None}, or None when the suite left no results."""
    results = folder / "results.xml"
    if not results.exists():
        return None
    cases = {}
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        problems = case.findall("failure") + case.findall("error")
        text = " ".join((problem.get("message") or "") + (problem.text or "") for problem in problems)
        cases[case.get("name")] = text if problems else None
    return cases


def split_test(test):
    """A row's test is a suite, or a suite and the tests of it that run, as in top:FenceStallTest+MapTest."""
    suite, _, names = test.partition(":")
    return suite, [name for name in names.split("+") if name]


def read_how(folder):
    """How make ran the suite in that folder (its rule and simulator), or None."""
    how = folder / "how"
    return how.read_text().strip() if how.exists() else None


def suite_run(test, work, args, max_failures=0):
    """Run one suite, or the named tests of it, in the copy at `work`; returns (cases or None, exit code,
    log text, how it ran). With max_failures, the run stops once that many tests have failed."""
    name, tests = split_test(test)
    command = ["make", "--no-print-directory", f"suite-{name}", f"SEED={args.seed}", "BUILD=build"]
    if args.sim:
        command.append(f"SIM={args.sim}")
    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    env.pop("COCOTB_MAX_FAILURES", None)
    if max_failures:
        env["COCOTB_MAX_FAILURES"] = str(max_failures)
    if tests:
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(tests) + ")$"
    with open(work / "log.txt", "w") as log:
        subprocess.run(command, cwd=work / "tree", stdout=log, stderr=subprocess.STDOUT, env=env,
                       timeout=args.timeout, check=False)
    folders = sorted((work / "tree" / "build" / "test").glob(f"*/{name}"))
    if not folders:
        return None, None, "", None
    folder = folders[0]
    rc_file = folder / "rc"
    rc = rc_file.read_text().strip() if rc_file.exists() else None
    sim_log = folder / "sim.log"
    log = sim_log.read_text(errors="replace") if sim_log.exists() else ""
    return read_results(folder), rc, log, read_how(folder)


def prepare(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(REPO, work / "tree", ignore=IGNORED)


def reused_run(name, args):
    """(cases, rc, folder, how) of the whole suite's run by make test in the same make call, or None. A row
    that names some tests of a suite runs them in another order and start state, so it never reuses one.
    The folder must hold a run of the suite's own rule, as a row runs it; each row's run is checked
    against it once more."""
    suite, tests = split_test(name)
    if tests or not args.reuse or suite not in (args.reuse_suites or "").split(","):
        return None
    folder = Path(args.reuse) / suite
    rc_file = folder / "rc"
    cases = read_results(folder)
    how = read_how(folder)
    if not cases or not rc_file.exists() or how != f"suite-{suite} on {folder.parent.name}":
        return None
    return cases, rc_file.read_text().strip(), folder, how


def baseline(name, args):
    suite, tests = split_test(name)
    label = suite + ("-" + hashlib.sha1(name.encode()).hexdigest()[:8] if tests else "")
    work = Path(args.build) / f"baseline-{label}"
    reused = reused_run(name, args)
    if reused:
        cases, rc, folder, how = reused
        source = f"from {folder}"
    else:
        with args.slots.slot():
            prepare(work)
            cases, rc, _, how = suite_run(name, work, args)
        source = "run"
    if not cases:
        raise SystemExit(f"baseline of suite {name} left no results; see {work / 'log.txt'}")
    passing = {test for test, failure in cases.items() if failure is None}
    failing = sorted(set(cases) - passing)
    print(f"baseline  {name} ({source}, {how}): {len(passing)} tests pass, failing: {', '.join(failing) or 'none'}",
          flush=True)
    return {"passing": passing, "failing": failing, "rc": rc, "how": how}


def mutant(row, base, args):
    """Outcome and detail of one row."""
    base = base.result()
    if not base["passing"]:
        return "not run", "no test of the suite passes without the fault"
    work = Path(args.build) / row["id"]
    with args.slots.slot():
        prepare(work)
        line = apply(row, work / "tree")
        if line is None:
            return "line gone", f"{row['file']} has no line '{row['old'].strip()}'"
        moved = f"applied at line {line}; " if line != int(row["line"]) else ""
        # a kill needs one failing test that passes without the fault, so the run stops at the first failure
        # past the baseline's own
        try:
            cases, rc, sim_log, how = suite_run(row["test"], work, args, max_failures=len(base["failing"]) + 1)
        except subprocess.TimeoutExpired:
            return "timeout", f"{moved}no verdict within {args.timeout:.0f} s"
    if cases is None:
        # cocotb logs through its regression manager once the design has elaborated
        if "cocotb.regression" not in sim_log:
            return "does not build", f"{moved}see {work / 'log.txt'}"
        return "no result", f"{moved}the simulator stopped without results; see {work / 'log.txt'}"
    if how != base["how"]:
        return "no result", f"{moved}the row ran as '{how}' and its baseline as '{base['how']}'"
    # the regression manager reports the tests left out after the stop as failed, and they count for nothing
    stopped = {test for test, failure in cases.items() if STOPPED in (failure or "")}
    failed = sorted(test for test in base["passing"] - stopped if cases.get(test, "missing") is not None)
    if any("watchdog" in (cases.get(test) or "").lower() for test in failed):
        return "killed (watchdog)", moved + ", ".join(failed)
    if failed:
        return "killed", moved + ", ".join(failed)
    if rc not in (None, "0") and base["rc"] == "0":
        return "killed (simulator exit code)", f"{moved}exit code {rc}"
    return "survived", moved + f"{len(base['passing'])} passing tests still pass"


def read_waivers(path=WAIVERS):
    """{id: reason} of survivors that are accepted, each with its reason. Rows proved equivalent do not
    count against the limit on waivers."""
    waivers = {}
    waived = 0
    if path.exists():
        for text in path.read_text().splitlines():
            fields = text.split("\t")
            if text.startswith("#") or fields[0] == "id" or not text.strip():
                continue
            if len(fields) != 3 or fields[1] not in ("proved", "waived"):
                raise SystemExit(f"{path}: row '{text}' needs an id, 'proved' or 'waived', and a reason")
            waivers[fields[0]] = fields[2]
            waived += fields[1] == "waived"
    if waived > WAIVERS_MAX:
        raise SystemExit(f"{path}: {waived} waivers, at most {WAIVERS_MAX} are allowed")
    return waivers


def revision():
    """The commit of the RTL that was run, and any file of rtl/ that differs from it."""
    try:
        head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=REPO, capture_output=True, text=True,
                              check=True).stdout.strip()
        changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=REPO, capture_output=True,
                                 text=True, check=True).stdout.split("\n")
    except (OSError, subprocess.CalledProcessError):
        return "rtl outside git"
    changed = [line[3:] for line in changed if line.strip()]
    return f"rtl at {head}" + (f", changed in {', '.join(changed)}" if changed else "")


def write_results(rows, outcomes, bases, args):
    path = Path(args.results)
    kept = {}
    if path.exists():
        for text in path.read_text().splitlines():
            fields = text.split("\t")
            if text.startswith("#") or fields[0] == "id" or len(fields) != len(RESULT_COLUMNS):
                continue
            kept[fields[0]] = dict(zip(RESULT_COLUMNS, fields))
    for row in rows:
        outcome, detail = outcomes[row["id"]]
        kept[row["id"]] = {"id": row["id"], "test": row["test"], "outcome": outcome, "detail": detail}
    lines = [RESULTS_TITLE, f"# {revision()}, simulator {args.sim or '(make default)'}, seed {args.seed}"]
    for name, base in sorted(bases.items()):
        failing = ", ".join(base["failing"]) or "none"
        lines.append(f"# baseline {name}: {len(base['passing'])} tests pass, failing without any fault: {failing}")
    lines.append("\t".join(RESULT_COLUMNS))
    order = sorted(kept, key=lambda key: int(key[1:]))
    lines += ["\t".join(kept[key][column] for column in RESULT_COLUMNS) for key in order]
    path.write_text("\n".join(lines) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="apply each mutant to a copy of the repository and run its suite")
    parser.add_argument("ids", nargs="*", help="mutant ids (every selected row by default)")
    parser.add_argument("--suites", help="comma-separated suites; only rows that name one of them")
    parser.add_argument("--unit", action="append", default=[], help="only rows of this unit")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--results", default=str(RESULTS))
    parser.add_argument("--build", default=os.environ.get("ERY_MUTANT_BUILD", str(REPO / "build" / "mutants")))
    parser.add_argument("--sim", default=os.environ.get("SIM"), help="simulator for make (its default if unset)")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=float, default=1800.0, help="wall-clock seconds per run, never a kill")
    parser.add_argument("--reuse", help="test results of make test's suite-<name> runs in the same make call, at "
                                        "the same seed and simulator, taken as the baseline of a row that names "
                                        "a whole suite")
    parser.add_argument("--reuse-suites", help="comma-separated suites that make test ran there in that call")
    parser.add_argument("--prune", action="store_true",
                        help="drop rows that do not build or whose line is gone from the table")
    args = parser.parse_args(argv)

    suites = set(args.suites.split(",")) if args.suites else None
    table = Path(args.table)
    all_rows = read_table(table)
    rows = [row for row in all_rows
            if (not args.ids or row["id"] in args.ids) and (not args.unit or row["unit"] in args.unit)
            and (suites is None or split_test(row["test"])[0] in suites)]
    if not rows:
        print("no mutant selected")
        return 1

    waivers = read_waivers()
    start = time.time()
    args.slots = JobSlots(args.jobs)
    tests = sorted({row["test"] for row in rows})
    # every baseline is queued ahead of the rows that wait for it, so a waiting row never holds back a baseline
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {name: pool.submit(baseline, name, args) for name in tests}
        runs = {row["id"]: pool.submit(mutant, row, futures[row["test"]], args) for row in rows}
        bases = {name: future.result() for name, future in futures.items()}
        outcomes = {key: future.result() for key, future in runs.items()}
    for key, (outcome, detail) in outcomes.items():
        if outcome == "survived" and key in waivers:
            outcomes[key] = ("survived (waived)", waivers[key])

    counts = {}
    for row in rows:
        outcome, detail = outcomes[row["id"]]
        group = "waived" if outcome == "survived (waived)" else outcome.split(" (")[0]
        counts[group] = counts.get(group, 0) + 1
        print(f"{row['id']}  {row['file']}:{row['line']}  {row['operator']}  {row['test']}: {outcome}  {detail}")
    write_results(rows, outcomes, bases, args)

    gone = {row["id"] for row in rows if outcomes[row["id"]][0] in ("does not build", "line gone")}
    if args.prune and gone:
        write_table([row for row in all_rows if row["id"] not in gone], table)
        print(f"removed from {table}: {', '.join(sorted(gone))}")

    summary = ", ".join(f"{count} {group}" for group, count in sorted(counts.items()))
    print(f"mutants: {summary} ({time.time() - start:.0f} s)")
    decided = all(outcomes[row["id"]][0].startswith(("killed", "survived (waived)")) or row["id"] in gone
                  for row in rows)
    return 0 if decided else 1


if __name__ == "__main__":
    sys.exit(main())
