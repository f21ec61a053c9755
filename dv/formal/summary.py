"""Summarize the proofs of make formal; any status other than PASS fails."""

import sys
from pathlib import Path


def proof_status(root, name):
    folder = root / name
    rc_file = root / f"{name}.rc"
    rc = rc_file.read_text().strip() if rc_file.exists() else "none"
    status_file = folder / "status"
    if not status_file.exists():
        return "ERROR", f"no status file (exit code {rc})"
    words = status_file.read_text().split()
    status = words[0] if words else "EMPTY"
    if status == "PASS" and rc != "0":
        return "ERROR", f"status PASS but exit code {rc}"
    return status, f"exit code {rc}"


def main():
    root = Path(sys.argv[1])
    names = sys.argv[2:]
    if not names:
        print("formal: no proofs given")
        return 1
    failed = 0
    for name in names:
        status, note = proof_status(root, name)
        if status != "PASS":
            failed += 1
        print(f"formal: {name:24s} {status:8s} {note}  ({root / name / 'logfile.txt'})")
    print(f"formal: {len(names) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
