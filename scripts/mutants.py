#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into the table, then run each row against its test."""

import argparse
import collections
import csv
import heapq
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
RUNNING = set()
CPU_SECONDS = threading.local()
TABLE = ROOT / "dv/mutants/table.tsv"
UNITS = ROOT / "dv/mutants/units.tsv"
PROOFS = ROOT / "dv/mutants/proofs.tsv"
MAX_WAIVERS = 2
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
HEADER = (
    "# Deliberate test bugs. scripts/mutants.py applies each row to a copy of the RTL\n"
    "# and runs its test there, and a draw only adds rows. No row is a switch in the product.\n"
)

CONTROL_WORDS = re.compile(
    r"(\bif\b|\bcase\b|state|valid|ready|count|ptr|owed|full|empty|stall|credit|busy|idle|done|"
    r"start|stop|flush|last|req|grant|pop|push|retry|stale|pending|hold|eligible|fin\b|_en\b|\bwe\b)",
    re.IGNORECASE,
)
SKIP = re.compile(
    r"^\s*(//|$|end\b|begin\b|endcase|endmodule|module\b|import\b|input\b|output\b|inout\b|"
    r"logic\b|localparam\b|parameter\b|typedef\b|\)|\(|`|default:\s*;|always|initial|generate|"
    r"endgenerate|genvar|function|endfunction|task|endtask|return\b|assert|cover|assume)"
)

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("lt-to-le", re.compile(r"(?<=\s)<(?=\s)"), "<="),
    ("gt-to-ge", re.compile(r"(?<=\s)>(?=\s)"), ">="),
    ("inc-to-dec", re.compile(r"\+ 1(?=\b|'|;|\))"), "- 1"),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("drop-not", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("bitand-to-bitor", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("bitor-to-bitand", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
    ("negate-if", re.compile(r"\bif \((.*)\)(?=\s*(begin)?\s*$)"), r"if (!(\1))"),
]


def read_units():
    """Path prefixes that own RTL files, each with the test that its rows run."""
    units = []
    with UNITS.open() as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if not row or row[0].startswith("#"):
                continue
            units.append({"prefix": row[0], "test": row[1]})
    return units


def read_table(path=None):
    path = path or TABLE
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows, path=None):
    path = path or TABLE
    with path.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_of(path, units):
    """Longest matching prefix wins."""
    best = None
    for unit in units:
        if path.startswith(unit["prefix"]) and (best is None or len(unit["prefix"]) > len(best["prefix"])):
            best = unit
    return best


def candidates(units):
    """Yield (file, line number, text, class) for every mutable statement line."""
    files = sorted({p for unit in units for p in ROOT.glob(unit["prefix"] + "*.sv")})
    for path in files:
        rel = path.relative_to(ROOT).as_posix()
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if SKIP.match(code) or not code.strip():
                continue
            if not any(op[1].search(code) for op in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            yield rel, number, text, kind


def shuf(lines, count, seed):
    """Draw count lines with shuf, seeded by a fixed byte stream."""
    source = ROOT / "build/mutants/seed.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed.encode() * 4096)[:65536])
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def pick(rows, units, pool, count, seed, next_id, kind):
    """Append count rows drawn from pool, each with its fault from the fixed operator list."""
    for choice in shuf(pool, count, seed):
        rel, number = choice.rsplit(":", 1)
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        applicable = [op for op in OPERATORS if op[1].search(code)]
        operator = applicable[(int(number) + len(rel)) % len(applicable)]
        mutated = operator[1].sub(operator[2], code, count=1) + text[len(code):]
        rows.append(
            {
                "id": f"M{next_id:02d}",
                "file": rel,
                "line": number,
                "class": kind,
                "operator": operator[0],
                "old": text.strip(),
                "new": mutated.strip(),
                "test": unit_of(rel, units)["test"],
                "waiver": "",
            }
        )
        next_id += 1
    return next_id


def draw(args):
    units = read_units()
    rows = read_table(args.table)
    before = len(rows)
    taken = {(row["file"], row["line"]) for row in rows}
    for row in rows:
        index = locate(row, (ROOT / row["file"]).read_text().splitlines()) if (ROOT / row["file"]).exists() else None
        if index is not None:
            taken.add((row["file"], str(index + 1)))
    free = [(rel, number, kind) for rel, number, _, kind in candidates(units) if (rel, str(number)) not in taken]
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    # Draw per unit, half of each unit's rows in control logic
    if args.units:
        for prefix in args.units.split(","):
            for kind, count in (("control", (args.per_unit + 1) // 2), ("data", args.per_unit // 2)):
                pool = [f"{rel}:{number}" for rel, number, k in free if k == kind and rel.startswith(prefix)]
                if len(pool) < count:
                    sys.exit(f"{prefix} has {len(pool)} free {kind} lines, {count} wanted")
                next_id = pick(rows, units, pool, count, f"{args.seed}-{prefix}-{kind}", next_id, kind)
    else:
        for kind in ("control", "data"):
            pool = [f"{rel}:{number}" for rel, number, k in free if k == kind and rel.startswith(args.under)]
            next_id = pick(rows, units, pool, args.per_class, f"{args.seed}-{kind}", next_id, kind)
    write_table(rows, args.table)
    print(f"added {len(rows) - before} rows, table holds {len(rows)} mutants")


def locate(row, lines):
    """Index of the row's line, followed when edits above it moved it; None if it is gone."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutate(row, target):
    """Write the row's file with its line replaced to target; False if the line is gone."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
    if index != int(row["line"]) - 1:
        print(f"{row['id']} line {row['line']} of {row['file']} is now line {index + 1}", flush=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(lines))
    return True


def run_make(args, cwd, timeout):
    """Run make in a process group of its own, so that a time-out stops the simulators below it too.
    Bash times the make and its children, and the CPU seconds go to CPU_SECONDS of this thread."""
    process = subprocess.Popen(
        ["bash", "-c", 'TIMEFORMAT="cpu %U %S"; time make --no-print-directory "$@"', "make", *args],
        cwd=cwd,
        stdout=subprocess.PIPE,
        stderr=subprocess.PIPE,
        text=True,
        start_new_session=True,
    )
    RUNNING.add(process)
    try:
        stdout, stderr = process.communicate(timeout=None if timeout == float("inf") else timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise
    finally:
        RUNNING.discard(process)
    last = stderr.strip().splitlines()[-1:] if stderr else []
    if last and last[0].startswith("cpu "):
        CPU_SECONDS.value = getattr(CPU_SECONDS, "value", 0.0) + sum(float(part) for part in last[0].split()[1:])
    return subprocess.CompletedProcess(process.args, process.returncode, stdout, stderr)


def stop_running(signum, frame):
    """Stop every make still running when this script is stopped, then exit."""
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def run_one(row, timeout):
    if timeout <= 0:
        return row["id"], "out-of-time"
    work = ROOT / "build/mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    files = subprocess.run(
        ["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = work / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)
    if not mutate(row, work / row["file"]):
        return row["id"], "line-gone"
    build = subprocess.run(
        ["slang", "-q", "-f", "rtl/ibs.f", "--top", "ibs_top"],
        cwd=work,
        capture_output=True,
        text=True,
    )
    if build.returncode != 0:
        return row["id"], "no-build"
    try:
        run_make([row["test"], "BUILD=build", "JOBS=2"], work, timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "wall-timeout"
    result = work / "build/results" / f"{row['test']}.result"
    words = result.read_text().split() if result.exists() else []
    verdict = words[0] if words else "MISSING"
    if verdict == "PASS":
        return row["id"], "survived"
    if verdict == "FAIL":
        return row["id"], "killed"
    return row["id"], "no-result"


def read_proofs():
    """Rows proved equivalent, each with the make target that runs its proof."""
    proofs = {}
    if PROOFS.exists():
        with PROOFS.open() as handle:
            for row in csv.reader(handle, delimiter="\t"):
                if row and not row[0].startswith("#"):
                    proofs[row[0]] = row[1]
    return proofs


def prove(target, jobs, timeout):
    """Run the equivalence proof of a row."""
    if timeout <= 0:
        return "out-of-time"
    try:
        result = run_make([target, "BUILD=build", f"JOBS={jobs}"], ROOT, timeout)
    except subprocess.TimeoutExpired:
        print(f"{target} stopped after {timeout:.0f} s", flush=True)
        return "wall-timeout"
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else result.stderr.strip(), flush=True)
    return "proved" if result.returncode == 0 else "not-proved"


def fresh_result(results, test, since, wait):
    """The test's verdict file once a test run started after since has written it."""
    if not results:
        return None
    result = results / f"{test}.result"
    deadline = time.time() + wait
    while True:
        if result.exists() and (not wait or result.stat().st_mtime >= since):
            return result
        if time.time() >= deadline:
            return None
        time.sleep(10)


class Baseline:
    """Verdict of each test on the unmutated RTL, from a test run or run here once."""

    def __init__(self, results, slots, wait, clock):
        self.results = results
        self.slots = slots
        self.wait = wait
        self.clock = clock
        self.since = time.time()
        self.verdicts = {}
        self.locks = collections.defaultdict(threading.Lock)

    def verdict(self, test):
        with self.locks[test]:
            if test not in self.verdicts:
                wait = self.wait if self.clock.left() >= self.wait else max(self.clock.left(), 1)
                result = fresh_result(self.results, test, self.since, wait)
                if result is None and self.clock.left() > 0:
                    print(f"{test} has no verdict, running it without a mutant", flush=True)
                    with self.slots:
                        try:
                            run_make([test, "BUILD=build/mutants/baseline", "JOBS=2"], ROOT, self.clock.left())
                        except subprocess.TimeoutExpired:
                            print(f"{test} stopped at the deadline without a verdict", flush=True)
                    result = ROOT / "build/mutants/baseline/results" / f"{test}.result"
                if result is None:
                    self.verdicts[test] = "out-of-time"
                else:
                    words = result.read_text().split() if result.exists() else []
                    self.verdicts[test] = words[0] if words else "MISSING"
                print(f"{test} {self.verdicts[test]} without a mutant", flush=True)
            return self.verdicts[test]


def test_seconds(results, test):
    """Wall-clock seconds of the test's last run, 0 when it has no time file."""
    path = results / f"{test}.time" if results else None
    if path is None or not path.exists():
        return 0.0
    try:
        return float(path.read_text().split()[0])
    except (IndexError, ValueError):
        return 0.0


class Clock:
    """Seconds left before the deadline of the whole target, unbounded without one."""

    def __init__(self, deadline):
        self.end = time.time() + deadline if deadline else None

    def left(self, limit=None):
        if self.end is None:
            return limit if limit is not None else float("inf")
        left = self.end - time.time()
        return min(left, limit) if limit is not None else left


def known_rows():
    """Rows listed as mutant-<id> in the known issues, which report without failing the run."""
    path = ROOT / "dv/known_issues.txt"
    names = [line.split(" ", 1)[0] for line in path.read_text().splitlines()] if path.exists() else []
    return {name[len("mutant-"):] for name in names if name.startswith("mutant-")}


def run(args):
    rows = read_table()
    wanted = set(args.rows.split(",")) if args.rows else None
    if wanted and wanted - {row["id"] for row in rows}:
        print(f"no such rows: {', '.join(sorted(wanted - {row['id'] for row in rows}))}")
        return 1
    selected = [
        row for row in rows if row["file"].startswith(args.only) and (wanted is None or row["id"] in wanted)
    ]
    slots = threading.Semaphore(args.jobs)
    clock = Clock(args.deadline)
    base = Baseline(args.results, slots, args.wait, clock)
    proofs = read_proofs()
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
    print(f"{len(selected)} of {len(rows)} mutants selected, {args.jobs} at a time", flush=True)

    # Start rows with a proof at once, then the rows of the slowest tests as their verdicts come
    ready = [(False, 0.0, number) for number, row in enumerate(selected) if row["id"] in proofs]
    waiting = {row["test"] for row in selected if row["id"] not in proofs}
    outcome = {}
    row_seconds = {}
    lock = threading.Condition()

    def wait_for(test):
        try:
            verdict = base.verdict(test)
        except (OSError, subprocess.SubprocessError) as error:
            verdict = "MISSING"
            print(f"{test} has no verdict: {error}", flush=True)
        seconds = test_seconds(args.results, test)
        with lock:
            for number, row in enumerate(selected):
                if row["test"] != test or row["id"] in proofs:
                    continue
                if verdict == "out-of-time":
                    outcome[row["id"]] = verdict
                elif verdict != "PASS" and not args.all:
                    outcome[row["id"]] = "held"
                else:
                    heapq.heappush(ready, (True, -seconds, number))
            waiting.discard(test)
            lock.notify_all()

    def worker():
        while True:
            with lock:
                while not ready and waiting:
                    lock.wait()
                if not ready:
                    return
                row = selected[heapq.heappop(ready)[2]]
            ident = row["id"]
            CPU_SECONDS.value = 0.0
            try:
                verdict = None

                # Prove a row with a proof before any simulation, because an equivalent
                # row cannot fail its test. A row whose proof fails still runs its test.
                if ident in proofs:
                    with slots:
                        print(f"{ident} proof started", flush=True)
                        verdict = prove(proofs[ident], args.jobs, clock.left(args.timeout))
                    print(f"{ident} {verdict} by equivalence proof", flush=True)
                    if verdict != "proved":
                        test_verdict = base.verdict(row["test"])
                        if test_verdict == "out-of-time":
                            verdict = test_verdict
                        elif test_verdict != "PASS" and not args.all:
                            verdict = "held"
                if verdict not in ("proved", "held", "out-of-time"):
                    with slots:
                        print(f"{ident} started on {row['test']}", flush=True)
                        verdict = run_one(row, clock.left(args.timeout))[1]
                    print(f"{ident} {verdict}", flush=True)
            except Exception as error:
                verdict = "crashed"
                print(f"{ident} crashed: {error}", flush=True)
            print(f"{ident} took {CPU_SECONDS.value:.0f} s of CPU", flush=True)
            with lock:
                outcome[ident] = verdict
                row_seconds[ident] = CPU_SECONDS.value

    threads = [threading.Thread(target=wait_for, args=(test,)) for test in sorted(waiting)]
    threads += [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    jobs = [row for row in selected if outcome[row["id"]] != "held"]
    held = [row for row in selected if outcome[row["id"]] == "held"]
    for row in held:
        print(f"{row['id']} not run: {row['test']} does not pass without the mutant")
    known = known_rows()
    failed = 0
    for row in jobs:
        verdict = outcome[row["id"]]
        if verdict == "survived" and row["waiver"]:
            print(f"{row['id']} waived: {row['waiver']}")
        elif verdict not in ("killed", "proved", "no-build", "line-gone") and row["id"] in known:
            print(f"known issue: mutant-{row['id']} ({verdict})")
        elif verdict in ("no-build", "line-gone"):
            print(f"{row['id']} {verdict}: the row must leave the table")
            failed += 1
        elif verdict not in ("killed", "proved"):
            print(f"{row['id']} {verdict}")
            failed += 1
    killed = sum(1 for verdict in outcome.values() if verdict == "killed")
    proved = sum(1 for verdict in outcome.values() if verdict == "proved")
    print(f"mutant rows took {sum(row_seconds.values()):.0f} s of CPU", flush=True)
    print(
        f"mutants: {killed} killed, {proved} proved equivalent, {failed} not killed, "
        f"{len(held)} held back by a failing test, {len(rows) - len(selected)} not selected"
    )
    return 1 if failed else 0


def check(args):
    """Report every row whose line is gone, moved or no longer gives its new text."""
    rows = read_table()
    units = read_units()
    proofs = read_proofs()
    print(f"checking {len(rows)} rows against the current files", flush=True)
    operators = {name: (pattern, replacement) for name, pattern, replacement in OPERATORS}
    problems = 0
    moved = 0
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            print(f"{row['id']} line-gone: {row['file']} does not exist")
            problems += 1
            continue
        index = locate(row, path.read_text().splitlines())
        if index is None:
            print(f"{row['id']} line-gone: {row['file']} has no single line '{row['old']}'")
            problems += 1
            continue
        if index != int(row["line"]) - 1:
            print(f"{row['id']} moved: line {row['line']} of {row['file']} is now line {index + 1}")
            moved += 1

        # The named operator must turn the old text into the new one
        code = row["old"].split("//")[0]
        pattern, replacement = operators.get(row["operator"], (None, None))
        if pattern is None or pattern.sub(replacement, code, count=1) + row["old"][len(code):] != row["new"]:
            print(f"{row['id']} bad row: operator {row['operator']} does not give its new text")
            problems += 1
        if unit_of(row["file"], units) is None:
            print(f"{row['id']} bad row: no unit in the units file owns {row['file']}")
            problems += 1

    # Every test a row names must be a make target
    for test in sorted({row["test"] for row in rows}):
        known = subprocess.run(
            ["make", "--no-print-directory", "-n", test, "BUILD=build/mutants/check"],
            cwd=ROOT,
            capture_output=True,
            text=True,
        )
        if known.returncode != 0:
            print(f"{test} is named by a row but is not a make target")
            problems += 1

    # Proofs name rows of the table, and waivers are rows without a proof
    ids = {row["id"] for row in rows}
    for ident in sorted(set(proofs) - ids):
        print(f"{ident} in the proofs file is not in the table")
        problems += 1
    waived = [row["id"] for row in rows if row["waiver"] and row["id"] not in proofs]
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} rows waived ({', '.join(waived)}), at most {MAX_WAIVERS} allowed")
        problems += 1
    print(
        f"mutants-check: {len(rows)} rows, {moved} moved, {problems} problems, "
        f"{len(proofs)} proved by a make target, {len(waived)} waived"
    )
    return 1 if problems else 0


def main():
    signal.signal(signal.SIGTERM, stop_running)
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--per-class", type=int, default=15)
    draw_parser.add_argument("--seed", default="ironbridge")
    draw_parser.add_argument("--under", default="", help="draw only from files below this path")
    draw_parser.add_argument("--units", default="", help="comma-separated path prefixes, each drawn on its own")
    draw_parser.add_argument("--per-unit", type=int, default=2, help="rows per unit with --units")
    draw_parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="table to add the rows to")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--all", action="store_true", help="also run rows whose test fails without a mutant")
    run_parser.add_argument("--results", type=pathlib.Path, help="test verdicts of the unmutated RTL")
    run_parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds for one row")
    run_parser.add_argument(
        "--wait", type=int, default=0, help="seconds to wait for verdicts from a test run started beside this one"
    )
    run_parser.add_argument(
        "--deadline", type=int, default=0, help="wall-clock seconds for the whole run, rows not done by then fail"
    )
    run_parser.add_argument("--only", default="", help="run only the rows of files below this path")
    run_parser.add_argument("--rows", default="", help="run only these comma-separated row ids")
    sub.add_parser("check", help="check that every row still applies to the current files")
    apply_parser = sub.add_parser("apply")
    apply_parser.add_argument("id")
    apply_parser.add_argument("target")
    args = parser.parse_args()
    if args.command == "apply":
        rows = {row["id"]: row for row in read_table()}
        if not mutate(rows[args.id], pathlib.Path(args.target)):
            print(f"{args.id} line-gone")
            return 1
        return 0
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
