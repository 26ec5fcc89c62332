#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Runs the test list in parallel and judges each log
# =============================================================================
"""Each line of a test list reads

    name  filelist  top  seed  [timeout=S] [stim="ARGS"] [nightly] [plusargs and -D/-G options...]

A test passes only when its simulator exits 0 and its log holds exactly one
"TEST PASSED <name>" line and no "TEST FAILED", error or assertion line.
Anything that cannot run counts as a failure.

The known-failures list pins each listed test to its expected failure: a
regular expression that the reason of its "TEST FAILED <name> <reason>" line
must match in full, and the patterns of the checker error lines that this
failure raises. A listed test is a known failure, which does not fail the
run, only when the simulator exits 1 and the log holds that one TEST FAILED
line and no other error, assertion, model mismatch, watchdog, fatal or crash
line, except the error that the testbench raises with the same reason and
error lines that match the entry's error patterns. Any other end of a listed
test fails the run. A listed test that passes is reported and does not fail
it. The list's own header gives its format.

A test marked nightly is left to the nightly run (--nightly), which runs only
such tests. --names takes a file that names the tests to run, one a line, and
fails when a name is in none of the lists. --seeds K runs every selected test
on K seeds, its own and then steps of --seed-step above it (10,000 by
default, so that tests with different seeds never share one), each in a
folder and a results row named NAME_sSEED. The seed changes the stimulus and
the start state, and nothing else.

With --prebuild, every distinct build of the selected tests (file list, top,
defines and parameters) is made first by the simulator command with
--build-only, so a test's time-out covers its run alone. A simulator command
that answers --build-key with one word names the model that it would build,
and option sets with the same model are built once. The simulator command
may hold {seed}, which becomes the test's seed. Tests start longest first,
by the processor seconds recorded in dv/tests/test_times.tsv (a test not
recorded there counts a tenth of its time-out), so the long runs do not end
the list alone on a few cores, and --timeout-scale stretches every time-out
for a slower simulator. Each run writes results.tsv (name, result,
wall-clock and processor seconds) into its output folder, --save-times
writes its processor seconds (or with --from-results those of an earlier
results.tsv) into the table of recorded times, and
--compare takes two of these files and fails when a test ended differently in
the two runs.

When NSD_SLOTS names a folder, every process started here first takes one of
NSD_SLOT_COUNT slots there (the cores by default) and holds it while it runs,
so several runners started at once by make share the cores instead of each
filling them. --hold-slot runs one command under a slot in the same way.
"""

import argparse
import concurrent.futures
import fcntl
import os
import re
import shlex
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TIMES = ROOT / "dv" / "tests" / "test_times.tsv"
BUILD_TIMEOUT = 3600
SLOT_POLL = 0.2
BAD_LINE = re.compile(r"(TEST FAILED|%Error|Error:|\$error|Assertion failed|assertion .* failed|FATAL)",
                      re.IGNORECASE)

# Further lines that no known failure may show: model mismatches reported
# without an error line of their own, the reference script's crash and the
# simulator's
KNOWN_BAD_LINE = re.compile(r"(mismatch|differs from the model|Traceback|Segmentation fault|core dumped|"
                            r"internal error|out of memory|Killed|Aborted)", re.IGNORECASE)
KNOWN_EXIT = 1


def read_list(path):
    tests = []
    for lineno, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) < 4:
            sys.exit(f"{path}:{lineno}: too few fields")
        test = {"name": words[0], "filelist": words[1], "top": words[2], "seed": int(words[3]),
                "timeout": 600, "stim": None, "nightly": False, "args": []}
        for word in words[4:]:
            if word.startswith("timeout="):
                test["timeout"] = int(word.split("=", 1)[1])
            elif word.startswith("stim="):
                test["stim"] = word.split("=", 1)[1]
            elif word == "nightly":
                test["nightly"] = True
            else:
                test["args"].append(word)
        tests.append(test)
    names = [t["name"] for t in tests]
    if len(names) != len(set(names)):
        sys.exit(f"{path}: a test name appears twice")
    return tests


def read_names(path):
    """Names of a names file, one a line, with comments after #."""
    if not path or not Path(path).exists():
        return set()
    names = set()
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


def read_known(path):
    """The known-failures list, as a map from test name to its pin: the
    pattern of the reason of its TEST FAILED line, matched in full, and the
    patterns of the checker error lines that the failure raises, each searched
    for in the line."""
    if not path:
        return {}
    if not Path(path).exists():
        sys.exit(f"no known-failures list {path}")
    known = {}
    errors = {}
    for lineno, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) != 2:
            sys.exit(f"{path}:{lineno}: {words[0]} has no pinned failure")
        name, text = words
        is_error = text.startswith("error:")
        if is_error:
            text = text[len("error:"):].strip()
        try:
            pattern = re.compile(text)
        except re.error as err:
            sys.exit(f"{path}:{lineno}: bad pattern for {name}: {err}")
        if is_error:
            errors.setdefault(name, []).append(pattern)
        elif name in known:
            sys.exit(f"{path}:{lineno}: {name} has two pinned failures")
        else:
            known[name] = {"reason": pattern, "errors": []}
    for name, patterns in errors.items():
        if name not in known:
            sys.exit(f"{path}: {name} has error lines but no pinned failure")
        known[name]["errors"] = patterns
    return known


def judge(name, rc, log):
    passed = [l for l in log.splitlines() if l.strip() == f"TEST PASSED {name}"]
    bad = [l for l in log.splitlines() if BAD_LINE.search(l)]
    if rc != 0:
        return False, f"exit code {rc}"
    if bad:
        return False, bad[0].strip()[:160]
    if len(passed) != 1:
        return False, "no single TEST PASSED line"
    return True, "passed"


def judge_known(name, base, rc, log, pin):
    """Whether a listed test that did not pass ended on its pinned failure and
    nothing else, with the reason when it did not."""
    lines = log.splitlines()
    failed = [l.strip() for l in lines if l.strip().startswith("TEST FAILED")]
    if len(failed) != 1:
        return False, f"{len(failed)} TEST FAILED lines, pinned failure expected"
    prefix = f"TEST FAILED {name} "
    reason = failed[0][len(prefix):].strip() if failed[0].startswith(prefix) else ""
    if not pin["reason"].fullmatch(reason):
        return False, f"not the pinned failure: {failed[0][:160]}"
    if rc != KNOWN_EXIT:
        return False, f"exit code {rc}"
    # The testbench raises an error with the reason of every failed check
    echo = f"{base}: "
    for line in lines:
        text = line.strip()
        if text == failed[0] or not (BAD_LINE.search(text) or KNOWN_BAD_LINE.search(text)):
            continue
        at = text.find(echo)
        if at >= 0 and pin["reason"].fullmatch(text[at + len(echo):].strip()):
            continue
        if any(pattern.search(text) for pattern in pin["errors"]):
            continue
        return False, f"beside the pinned failure: {text[:160]}"
    return True, reason[:160]


def prebuild(tests, args):
    builds = {}
    for test in tests:
        options = tuple(a for a in test["args"] if a.startswith(("+define+", "-D", "-G")))
        builds.setdefault((test["filelist"], test["top"], options), test)

    def command(key, *extra):
        filelist, top, options = key
        return (shlex.split(args.sim.replace("{seed}", "1")) + ["-F", str(ROOT / filelist), "--top", top]
                + list(extra) + list(options))

    # A simulator command that names its own builds (--build-key) may share one
    # model among several define sets, so each model is built once
    def model(key):
        proc = subprocess.run(command(key, "--build-key"), cwd=ROOT, capture_output=True, text=True)
        words = proc.stdout.split()
        return words[0] if proc.returncode == 0 and len(words) == 1 else key

    models = {}
    for key in builds:
        models.setdefault(model(key), []).append(key)

    def build(model_key):
        begin = time.time()
        try:
            rc, log, cpu = run_timed(command(models[model_key][0], "--build-only"), ROOT, BUILD_TIMEOUT)
        except subprocess.TimeoutExpired:
            rc, log, cpu = 1, f"build time-out after {BUILD_TIMEOUT} s", 0.0
        return model_key, rc, log, time.time() - begin, cpu

    failed = []
    start = time.time()
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for model_key, rc, log, secs, cpu in pool.map(build, models):
            total_cpu += cpu
            for filelist, top, options in models[model_key]:
                name = " ".join((top,) + options)
                print(f"{'BUILT' if rc == 0 else 'NO BUILD':12s} {name:36s} {secs:7.1f} s {cpu:7.1f} s cpu", flush=True)
                if rc != 0:
                    failed.append(name)
            if rc != 0:
                print(log[-2000:])
    print(f"{len(models)} builds for {len(builds)} option sets in {time.time() - start:.0f} s, "
          f"{total_cpu / 60:.1f} processor minutes", flush=True)
    return failed


# -----------------------------------------------------------------------------
# Processor slots shared by concurrent runners
# -----------------------------------------------------------------------------
def slot_count():
    count = os.environ.get("NSD_SLOT_COUNT", "")
    return int(count) if count else len(os.sched_getaffinity(0))


class Slot:
    """One of the slots in the folder that NSD_SLOTS names, held from entry to
    exit. A slot is a lock on a file, so the kernel frees it when its holder
    dies. Without NSD_SLOTS nothing is held."""

    def __init__(self):
        self.handle = None

    def __enter__(self):
        folder = os.environ.get("NSD_SLOTS", "")
        if not folder:
            return self
        Path(folder).mkdir(parents=True, exist_ok=True)
        while True:
            for index in range(slot_count()):
                handle = open(Path(folder) / f"slot{index}", "a")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except BlockingIOError:
                    handle.close()
                    continue
                self.handle = handle
                return self
            time.sleep(SLOT_POLL)

    def __exit__(self, *exc):
        if self.handle is not None:
            self.handle.close()
            self.handle = None
        return False


def hold_slot(cmd):
    """Runs cmd under a slot and exits with its status."""
    with Slot():
        sys.exit(subprocess.run(cmd).returncode)


def run_timed(cmd, cwd, timeout):
    """Runs cmd under a slot and returns its exit code, its output and the
    processor seconds of it and its children. On a time-out the whole process
    group is stopped and subprocess.TimeoutExpired is raised."""
    with Slot(), tempfile.TemporaryFile() as output:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                os.killpg(proc.pid, signal.SIGKILL)
                os.wait4(proc.pid, 0)
                raise subprocess.TimeoutExpired(cmd, timeout)
            time.sleep(0.2)
        proc.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        return proc.returncode, output.read().decode(errors="replace"), usage.ru_utime + usage.ru_stime


def test_base(test):
    """The name that the testbench calls the test by, without its build."""
    for word in test["args"]:
        if word.startswith("+test="):
            return word.split("=", 1)[1]
    return test["name"]


def run_one(test, args, known, root=ROOT):
    """Runs one test and returns its name, its result (pass, known or fail),
    the reason and its wall-clock and processor seconds."""
    label = test.get("label", test["name"])
    work = Path(args.out).resolve() / label
    work.mkdir(parents=True, exist_ok=True)
    log_path = work / "sim.log"
    start = time.time()
    cpu = 0.0
    try:
        if test["stim"] is not None:
            stim_cmd = [args.python, str(root / "dv/stim/gen_stim.py"), "--seed", str(test["seed"]),
                        "--out", str(work)] + shlex.split(test["stim"])
            rc, log, cpu = run_timed(stim_cmd, root, 600)
            if rc != 0:
                log_path.write_text(log)
                return label, "fail", "stimulus generation failed", time.time() - start, cpu
        plusargs = [f"+seed={test['seed']}", f"+outdir={work}"] + test["args"]
        cmd = (shlex.split(args.sim.replace("{seed}", str(test["seed"])))
               + ["-F", str(root / test["filelist"]), "--top", test["top"], "--seed", str(test["seed"])] + plusargs)
        rc, log, sim_cpu = run_timed(cmd, work, test["timeout"] * args.timeout_scale)
        cpu += sim_cpu
        log_path.write_text(" ".join(shlex.quote(c) for c in cmd) + "\n" + log)
        ok, why = judge(test["name"], rc, log)
        result = "pass" if ok else "fail"
        if not ok and test["name"] in known:
            pinned, why = judge_known(test["name"], test_base(test), rc, log, known[test["name"]])
            result = "known" if pinned else "fail"
    except subprocess.TimeoutExpired:
        result, why = "fail", f"wall-clock time-out after {test['timeout'] * args.timeout_scale:.0f} s"
    except OSError as err:
        result, why = "fail", f"cannot run: {err}"
    return label, result, why, time.time() - start, cpu


# -----------------------------------------------------------------------------
# Recorded run times
# -----------------------------------------------------------------------------
def read_times(path):
    times = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                times[fields[0]] = float(fields[1])
    return times


def save_times(path, results):
    """Merges the processor seconds of this run into the table at path."""
    times = read_times(path)
    times.update({name: cpu for name, _, _, cpu in results})
    Path(path).write_text(
        "# Processor seconds of each test on its last recorded run, for the longest-first\n"
        "# order of dv/run_tests.py. Generated by dv/run_tests.py --save-times; do not edit.\n"
        + "".join(f"{name}\t{secs:.1f}\n" for name, secs in sorted(times.items())))


def expected_seconds(test, times):
    return times.get(test["name"], test["timeout"] / 10)


def compare(first, second, names=None):
    runs = []
    for path in (first, second):
        if not Path(path).exists():
            sys.exit(f"no results in {path}")
        results = {}
        for lineno, line in enumerate(Path(path).read_text().splitlines(), 1):
            fields = line.split("\t")
            if len(fields) < 2 or fields[1] not in ("pass", "fail"):
                sys.exit(f"{path}:{lineno}: unreadable result line")
            results[fields[0]] = fields[1]
        if not results:
            sys.exit(f"no results in {path}")
        runs.append(results)
    differ = 0
    # With a names file only those tests are compared, and each must be in both
    chosen = names if names is not None else set(runs[0]) | set(runs[1])
    for name in sorted(chosen):
        one, two = runs[0].get(name, "not run"), runs[1].get(name, "not run")
        if one != two or one == "not run":
            print(f"DIFFERS      {name:36s} {one} in {first}, {two} in {second}")
            differ += 1
    if names is not None:
        print(f"{len(chosen)} named tests, {differ} ended differently")
    else:
        print(f"{len(runs[0])} and {len(runs[1])} tests, {differ} ended differently")
    sys.exit(1 if differ else 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", help="test list, may be given more than once")
    parser.add_argument("--known")
    parser.add_argument("--sim")
    parser.add_argument("--out")
    parser.add_argument("--compare", nargs=2, metavar="RESULTS", help="two results.tsv files to compare")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout-scale", type=float, default=1.0, help="factor on every time-out")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--names", help="file naming the tests to run, one a line")
    parser.add_argument("--python", default=os.environ.get("PYTHON", "python3"))
    parser.add_argument("--prebuild", action="store_true", help="build every model before the runs")
    parser.add_argument("--nightly", action="store_true", help="run only the tests marked nightly")
    parser.add_argument("--seeds", type=int, default=0, help="run each test on this many seeds from its own")
    parser.add_argument("--seed-step", type=int, default=10000, help="distance between the seeds of --seeds")
    parser.add_argument("--times", default=str(TIMES), help="table of recorded processor seconds")
    parser.add_argument("--save-times", metavar="TABLE", help="write this run's processor seconds into TABLE")
    parser.add_argument("--from-results", metavar="RESULTS",
                        help="with --save-times, take the seconds of an earlier run's results.tsv instead of running")
    parser.add_argument("--hold-slot", nargs=argparse.REMAINDER, metavar="COMMAND",
                        help="run COMMAND under a slot and exit with its status")
    args = parser.parse_args()
    if args.hold_slot:
        hold_slot(args.hold_slot)
    if args.save_times and args.from_results:
        rows = [line.split("\t") for line in Path(args.from_results).read_text().splitlines()]
        save_times(args.save_times, [(r[0], r[1] == "pass", float(r[2]), float(r[3])) for r in rows])
        sys.exit(0)
    if args.compare:
        if args.names and not Path(args.names).is_file():
            sys.exit(f"no file {args.names}")
        compare(*args.compare, names=read_names(args.names) if args.names else None)
    if not (args.list and args.sim and args.out):
        parser.error("--list, --sim and --out are needed to run tests")

    tests = [t for path in args.list for t in read_list(path)]
    if len({t["name"] for t in tests}) != len(tests):
        sys.exit("a test name appears in two lists")
    if args.names:
        if not Path(args.names).is_file():
            sys.exit(f"no file {args.names}")
        wanted = read_names(args.names)
        unknown = wanted - {t["name"] for t in tests if t["nightly"] == args.nightly}
        if unknown:
            sys.exit(f"{args.names}: not in the lists: {' '.join(sorted(unknown))}")
        tests = [t for t in tests if t["name"] in wanted]
    tests = [t for t in tests if re.search(args.only, t["name"]) and t["nightly"] == args.nightly]
    known = read_known(args.known)
    if not tests:
        sys.exit("no tests selected")
    if args.seeds > 0 and args.seed_step < 1:
        sys.exit("--seed-step must be 1 or more")
    if args.seeds > 0:
        tests = [dict(t, seed=t["seed"] + k * args.seed_step, label=f"{t['name']}_s{t['seed'] + k * args.seed_step}")
                 for t in tests for k in range(args.seeds)]

    if args.prebuild and prebuild(tests, args):
        sys.exit("a build failed")

    # Longest first
    times = read_times(args.times)
    order = sorted(tests, key=lambda t: -expected_seconds(t, times))

    results = []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args, known) for t in order]
        for future in concurrent.futures.as_completed(futures):
            name, result, why, secs, cpu = future.result()
            tag = {"pass": "PASS", "known": "KNOWN-FAIL", "fail": "FAIL"}[result]
            if result == "pass" and name in known:
                tag = "PASS (listed as known failure)"
            elif result == "fail" and name in known:
                tag = "FAIL (listed)"
            print(f"{tag:12s} {name:36s} {secs:7.1f} s {cpu:7.1f} s cpu  {why}", flush=True)
            results.append((name, result, secs, cpu))

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "results.tsv").write_text("".join(f"{name}\t{'pass' if result == 'pass' else 'fail'}\t{secs:.1f}\t{cpu:.1f}\n"
                                             for name, result, secs, cpu in sorted(results)))

    if args.save_times:
        save_times(args.save_times, results)

    failed = [n for n, result, _, _ in results if result == "fail"]
    print(f"{len(results)} tests, {sum(r[1] == 'pass' for r in results)} passed, "
          f"{sum(r[1] == 'known' for r in results)} known failures, {len(failed)} failed, "
          f"{time.time() - start:.0f} s on {args.jobs} jobs, {sum(r[3] for r in results) / 60:.1f} processor minutes")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
