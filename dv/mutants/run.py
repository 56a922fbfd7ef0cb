#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of its RTL file and run its test.

A mutant is killed when its test fails: a non-zero exit, a missing pass
line or the testbench's cycle watchdog. A build error or a wall-clock
time-out is reported as such and is never a kill.

A row whose test is a proof (kind 'proof' in the tests file) is instead
checked for equivalence with the RTL from reset, once for each set of
parameter values listed: it is proved equivalent when every check says so,
a survivor when one finds a difference, and a failure (never a pass) when a
check gives no answer or cannot run.
"""
import argparse
import concurrent.futures
import itertools
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# the regression's checks of a top-level run's folder, each with the file that calls for it
CHECKERS = [("dv/scripts/check_captures.py", "*"), ("dv/scripts/check_mpackets.py", "mpk_*.txt"),
            ("dv/scripts/check_tsn.py", "tsn_expect.txt")]


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "file", "line", "kind", "old", "new", "test"], fields)))
    return rows


def read_tests(path):
    tests = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            words = line.split()
            tests[words[0]] = words[1:]
    return tests


def mutate(row, folder):
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    hits = [i for i, text in enumerate(source) if text.split("//")[0].strip() == row["old"]]
    if not hits:
        return None
    target = int(row["line"]) - 1
    index = min(hits, key=lambda i: abs(i - target))
    text = source[index]
    body = text.split("//")[0]
    indent = body[:len(body) - len(body.lstrip())]
    source[index] = indent + row["new"] + "\n"
    copy = folder / Path(row["file"]).name
    copy.write_text("".join(source))
    return copy


def file_list(listing, original, copy, out):
    lines = []
    for line in (ROOT / listing).read_text().splitlines():
        word = line.strip()
        if word.startswith("-f "):
            nested = file_list(word[3:].strip(), original, copy, out.with_suffix(".nested" + str(len(lines)) + ".f"))
            lines.append(f"-f {nested}")
        elif word == original:
            lines.append(str(copy))
        elif word.startswith("+incdir+"):
            lines.append("+incdir+" + str(ROOT / word[len("+incdir+"):]))
        elif word:
            lines.append(str(ROOT / word))
    out.write_text("\n".join(lines) + "\n")
    return out


def run_proof(args, row, test, folder, copy):
    _, top, lists, params = test
    golden = file_list(lists[0], "", None, folder / "golden.f")
    mutant = file_list(lists[0], row["file"], copy, folder / "mutant.f")
    names = [name for name, _ in params]
    combos = list(itertools.product(*[values for _, values in params])) or [()]
    for number, combo in enumerate(combos):
        words = [f"{name}={value}" for name, value in zip(names, combo)]
        out = folder / f"eq{number}"
        command = args.eq_cmd.format(top=top, out=out, golden=golden, mutant=mutant, budget=args.eq_budget,
                                     params=" ".join(words))
        log = folder / f"eq{number}.log"
        try:
            with log.open("w") as stream:
                result = subprocess.run(command, shell=True, cwd=ROOT, stdout=stream, stderr=subprocess.STDOUT,
                                        timeout=args.eq_budget + 600)
        except subprocess.TimeoutExpired:
            return row, "no answer", str(log)
        if result.returncode == 1:
            return row, "survived", str(log)
        if result.returncode != 0:
            return row, "no answer", str(log)
    return row, "proved", str(folder / "eq0.log")


def run_row(args, row, test):
    folder = (ROOT / args.out / row["id"]).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    copy = mutate(row, folder)
    if copy is None:
        return row, "line gone", ""
    if test[0] == "proof":
        return run_proof(args, row, test, folder, copy)
    kind, seed, top, lists, plusargs, pass_text = test
    top_list = folder / "files.f"
    parts = [file_list(item, row["file"], copy, folder / f"list{n}.f") for n, item in enumerate(lists)]
    top_list.write_text("".join(f"-f {p}\n" for p in parts))
    plusargs = plusargs + [f"+outdir={folder}"]
    command = args.sim_cmd.format(flist=top_list, top=top, seed=seed,
                                  plusargs=" ".join(shlex.quote(p) for p in plusargs))
    log = folder / "sim.log"
    try:
        with log.open("w") as out:
            result = subprocess.run(command, shell=True, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return row, "time-out", str(log)
    text = log.read_text(errors="replace")
    if "syntax error" in text.lower() or "cannot compile" in text.lower():
        return row, "no build", str(log)
    if result.returncode != 0 or pass_text + "\n" not in text:
        return row, "killed", str(log)
    # a top-level run also passes the regression's capture checks
    for script, needs in CHECKERS:
        if top == "tb_top" and any(folder.glob(needs)):
            check = subprocess.run([sys.executable, str(ROOT / script), str(folder)], cwd=ROOT,
                                   capture_output=True, text=True)
            (folder / (Path(script).stem + ".log")).write_text(check.stdout + check.stderr)
            if check.returncode != 0:
                return row, "killed", str(folder / (Path(script).stem + ".log"))
    return row, "survived", str(log)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/table.tsv", type=Path)
    parser.add_argument("--tests", default="dv/mutants/tests.txt", type=Path)
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt", type=Path)
    parser.add_argument("--known", default="dv/mutants/known_survivors.txt", type=Path)
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--eq-cmd", required=True,
                        help="equivalence check of a mutant: {top} {out} {golden} {mutant} {budget} {params}")
    parser.add_argument("--eq-budget", type=int, default=600, help="wall seconds of one equivalence check")
    parser.add_argument("--units", help="comma-separated units whose rows run")
    parser.add_argument("--ids", help="comma-separated row ids that run")
    parser.add_argument("--out", default="build/mutants", type=Path)
    parser.add_argument("--jobs", "-j", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    rows = read_table(ROOT / args.table)
    if args.units:
        wanted = set(args.units.split(","))
        rows = [r for r in rows if r["unit"] in wanted]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    tests = {}
    for name, words in read_tests(ROOT / args.tests).items():
        if words[0] == "proof":
            # name proof top file_list [parameter=value,value ...]
            params = [(w.split("=", 1)[0], w.split("=", 1)[1].split(",")) for w in words[3:]]
            tests[name] = ("proof", words[1], [words[2]], params)
            continue
        seed, top, pass_text = words[0], words[1], words[2].replace("+", " ")
        lists = [w for w in words[3:] if not w.startswith("+")]
        plusargs = [w for w in words[3:] if w.startswith("+")]
        tests[name] = ("sim", seed, top, lists, plusargs + [f"+seed={seed}"], pass_text)
        # the pass line must be the one its testbench prints on a pass
        selected = [p.split("=", 1)[1] for p in plusargs if p.startswith("+test=")]
        expected = f"TEST PASSED {selected[0]}" if selected else f"{top}: PASS"
        if pass_text != expected:
            sys.exit(f"{args.tests}: {name} expects '{pass_text}', its testbench prints '{expected}'")
    waived = {}
    if (ROOT / args.waivers).exists():
        for line in (ROOT / args.waivers).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                waived[ident] = reason
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    known = {}
    if (ROOT / args.known).exists():
        for line in (ROOT / args.known).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                known[ident] = reason
    missing = [r["id"] for r in rows if r["test"] not in tests]
    if missing:
        sys.exit(f"rows without a known test: {', '.join(missing)}")
    ids = {r["id"] for r in rows}
    if len(ids) != len(rows):
        sys.exit("row ids repeat in the table")
    strays = [i for i in list(waived) + list(known) if i not in ids and not (args.units or args.ids)]
    if strays:
        sys.exit(f"waived or known survivors that are not rows of the table: {', '.join(strays)}")
    both = [i for i in waived if i in known]
    if both:
        sys.exit(f"rows both waived and listed as known survivors: {', '.join(both)}")

    # top-level runs start first, so that the short unit bench runs and proofs fill in behind them
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        order = sorted(rows, key=lambda r: tests[r["test"]][0] == "proof" or tests[r["test"]][2] != "tb_top")
        futures = {id(r): pool.submit(run_row, args, r, tests[r["test"]]) for r in order}
        results = [futures[id(r)].result() for r in rows]

    counts = {}
    bad = 0
    for row, outcome, log in results:
        note = ""
        if outcome == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
            outcome = "waived"
        elif outcome == "survived" and row["id"] in known:
            note = f" (known survivor: {known[row['id']]})"
            outcome = "known survivor"
        elif outcome in ("killed", "proved") and (row["id"] in waived or row["id"] in known):
            # a list that no longer holds is a failure, so that the lists stay true
            note = " (listed as waived or a known survivor: take it off the list)"
            bad += 1
        elif outcome not in ("killed", "proved"):
            note = f" (see {log})"
            bad += 1
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']:>3} {row['unit']:<8} {outcome:<14} {row['test']}{note}")
    order = ["killed", "proved", "waived", "known survivor", "survived", "no answer", "no build", "time-out",
             "line gone"]
    print(f"mutants: {len(results)} rows: " + ", ".join(f"{counts.get(k, 0)} {k}" for k in order
                                                       if k in counts or k in order[:4]))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
