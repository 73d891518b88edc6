#!/usr/bin/env python3
"""Test runner for dv/tests/*/test.cfg."""

import argparse
import configparser
import hashlib
import heapq
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SIM_CONFIG = ROOT / "tools" / "sim.cfg"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
TESTS = ROOT / "dv" / "tests"
CHECK_ONLY = "check"
DEFAULT_TIMEOUT = 600
COVERAGE_DATA = "coverage.dat"
PASS_LINE = re.compile(r"^TEST PASSED\b", re.MULTILINE)
FAIL_LINE = re.compile(r"TEST FAILED")
CHECK_FAILED_LINE = re.compile(r"^(?:\S+: )?check failed: (\S+) \((\d+)\)$")
CHECKS_FAILED_LINE = re.compile(r"^(?:\S+: )?(\d+) checks failed$")

print_lock = threading.Lock()


def report(text):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, name, cfg_path):
        self.name = name
        self.keys = {}
        for number, line in enumerate(cfg_path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            if "=" not in line:
                raise ValueError(f"{cfg_path}:{number}: expected key=value")
            key, value = line.split("=", 1)
            self.keys[key.strip()] = value.strip()
        self.top = self.keys.get("top")
        self.files = self.keys.get("files")
        self.gen = self.keys.get("gen")
        self.check = self.keys.get("check")
        self.dut = self.keys.get("dut")
        self.seeds = [int(seed) for seed in self.keys.get("seeds", "1").split()]
        self.cycles = int(self.keys.get("cycles", "1000000"))
        self.timeout = int(self.keys.get("timeout", str(DEFAULT_TIMEOUT)))
        self.plusargs = self.keys.get("plusargs", "")
        self.sims = self.keys.get("sims", "").split() or None
        self.release = self.keys.get("release", "").split()
        self.release_seeds = [int(seed) for seed in self.keys.get("release_seeds", "").split()]
        # A test whose every run is too long for CI names its reason here
        self.release_only = self.keys.get("release_only", "")
        if self.top and not self.files:
            raise ValueError(f"{cfg_path}: top= needs files=")
        if not self.top and not self.check:
            raise ValueError(f"{cfg_path}: neither top= nor check=")
        if not self.seeds:
            raise ValueError(f"{cfg_path}: no seeds")
        if self.release_seeds and not self.top:
            raise ValueError(f"{cfg_path}: release_seeds= needs top=")
        unknown = [seed for seed in self.release_seeds if seed not in self.seeds]
        if unknown:
            raise ValueError(f"{cfg_path}: release_seeds= names seeds not in seeds=: {' '.join(map(str, unknown))}")
        if self.release_only and not self.top:
            raise ValueError(f"{cfg_path}: release_only= needs top=")
        if self.top and not self.release_only and not [seed for seed in self.seeds if seed not in self.release_seeds]:
            raise ValueError(f"{cfg_path}: release_seeds= leaves the test no seed in CI")

    def in_release(self, sim, seed):
        """Whether the release keys move this run out of CI into the release target."""
        return bool(self.top) and (bool(self.release_only) or sim in self.release or seed in self.release_seeds)


def resolve_sims(names, simulators):
    """Simulators that a test's sims= key names, by section or by a role in tools/sim.cfg."""
    resolved = []
    unknown = []
    for name in names:
        matches = [sim for sim, entry in simulators.items() if name == sim or name in entry["roles"]]
        if matches:
            resolved += [sim for sim in matches if sim not in resolved]
        else:
            unknown.append(name)
    return resolved, unknown


def load_simulators(coverage=False):
    if not SIM_CONFIG.is_file():
        raise FileNotFoundError(f"simulator config {SIM_CONFIG.relative_to(ROOT)} is missing")
    parser = configparser.ConfigParser(interpolation=None)
    parser.read(SIM_CONFIG)
    simulators = {}
    for name in parser.sections():
        section = parser[name]
        build = section.get("build", "")
        run = section["run"]
        if coverage and build:
            build += " " + section.get("coverage_build", "")
        if coverage:
            run += " " + section.get("coverage_run", "")
        status = section.get("status", "").split(None, 1)
        if len(status) == 1:
            raise ValueError(f"{SIM_CONFIG.relative_to(ROOT)}: status of {name} needs a file and a pattern")
        simulators[name] = {
            "build": " ".join(build.split()),
            "run": " ".join(run.split()),
            "random_state": " ".join(section.get("random_state", "").split()),
            "fail": [re.compile(p, re.MULTILINE) for p in section.get("fail", "").split("\n") if p.strip()],
            "status": status[0] if status else "",
            "built": re.compile(status[1], re.MULTILINE) if status else None,
            "roles": set(section.get("roles", "").split()),
        }
    if not simulators:
        raise ValueError(f"{SIM_CONFIG.relative_to(ROOT)} names no simulator")
    return simulators


def load_known_failures(path):
    """Read the list into {(test, seed): {check: reason}}, and return it with the faults of its lines."""
    known = {}
    errors = []
    if not path.is_file():
        return known, errors
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        where = f"{path.relative_to(ROOT) if path.is_relative_to(ROOT) else path}:{number}"
        if len(fields) < 4 or not fields[1].isdigit():
            errors.append(f"{where}: expected a test, a seed, a check name and a reason")
            continue
        name, seed, check, reason = fields[0], int(fields[1]), fields[2], fields[3]
        if check in known.get((name, seed), {}):
            errors.append(f"{where}: {name} seed {seed} {check} is listed twice")
            continue
        known.setdefault((name, seed), {})[check] = reason
    return known, errors


def failed_checks(text):
    """Return {check: failures} from a check script's closing lines, or None if they do not add up."""
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    total = CHECKS_FAILED_LINE.match(lines[-1]) if lines else None
    if not total:
        return None
    checks = {}
    for line in lines:
        match = CHECK_FAILED_LINE.match(line)
        if match:
            checks[match.group(1)] = checks.get(match.group(1), 0) + int(match.group(2))
    if not checks or sum(checks.values()) != int(total.group(1)):
        return None
    return checks


def source_bytes(list_path, seen=None):
    """Add up the sizes of the sources that a file list names, nested lists included."""
    seen = set() if seen is None else seen
    total = 0
    path = ROOT / list_path
    if path in seen or not path.is_file():
        return 0
    seen.add(path)
    words = []
    for line in path.read_text(errors="replace").splitlines():
        words += line.split("//", 1)[0].split("#", 1)[0].split()
    for index, word in enumerate(words):
        if index > 0 and words[index - 1] in ("-f", "-F"):
            total += source_bytes(word, seen)
        elif not word.startswith(("-", "+")) and (ROOT / word).is_file() and ROOT / word not in seen:
            seen.add(ROOT / word)
            total += (ROOT / word).stat().st_size
    return total


class Scheduler:
    """Start tasks in priority order, each once its threads fit in the free job slots."""

    def __init__(self, slots):
        self.slots = max(slots, 1)
        self.free = self.slots
        self.queue = []
        self.count = 0
        self.running = 0
        self.errors = 0
        self.condition = threading.Condition()

    def submit(self, priority, threads, function, *args):
        with self.condition:
            heapq.heappush(self.queue, (priority, self.count, min(max(threads, 1), self.slots), function, args))
            self.count += 1
            self.condition.notify_all()

    def _work(self, threads, function, args):
        try:
            function(*args)
        except Exception as error:  # a runner crash must count as a failure
            report(f"FAIL  runner error: {error!r}")
            with self.condition:
                self.errors += 1
        finally:
            with self.condition:
                self.free += threads
                self.running -= 1
                self.condition.notify_all()

    def run(self):
        """Run every task, also those that tasks submit, and return the number of crashes."""
        with self.condition:
            while self.queue or self.running:
                # The first task waits for its threads, so that a wide build is not starved
                if self.queue and self.queue[0][2] <= self.free:
                    _, _, threads, function, args = heapq.heappop(self.queue)
                    self.free -= threads
                    self.running += 1
                    threading.Thread(target=self._work, args=(threads, function, args), daemon=True).start()
                else:
                    self.condition.wait()
        return self.errors


def run_command(command, log_path, timeout, env=None):
    """Run a shell command from the repository root, return (exit code, log text, processor seconds)."""
    start = time.monotonic()
    # Run in a session of its own, so that a time-out stops the simulator and
    # not only the shell that started it
    process = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    timed_out = threading.Event()

    def stop():
        timed_out.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    try:
        output = process.stdout.read()
        # Reap the shell here, since its usage holds that of every child it waited for
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
        process.stdout.close()
    code = os.waitstatus_to_exitcode(status)
    process.returncode = code
    cpu = usage.ru_utime + usage.ru_stime
    text = output.decode(errors="replace")
    if timed_out.is_set():
        text += f"\nrunner: timed out after {timeout} s\n"
        code = -1
    elapsed = time.monotonic() - start
    log_path.parent.mkdir(parents=True, exist_ok=True)
    log_path.write_text(f"$ {command}\n{text}\nrunner: exit {code} after {elapsed:.1f} s, "
                        f"{cpu:.1f} s of processor time\n")
    return code, text, cpu


def python_env():
    env = dict(os.environ)
    paths = [str(ROOT / "dv"), str(ROOT / "dv" / "model")]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    # One thread for the numerical libraries, since the runner already runs one job per core
    for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
        env[name] = "1"
    return env


class Runner:
    def __init__(self, args, simulators, known):
        self.args = args
        self.simulators = simulators
        self.known = known
        self.build_root = (ROOT / args.build_dir).resolve()
        self.results = []
        self.results_lock = threading.Lock()
        self.builds = {}
        self.generated = {}
        self.seconds = 0.0
        self.cpu = 0.0
        self.run_seeds = {}
        self.failed_tests = set()
        self.skipped = []
        self.widest_build = 0

    def record(self, test, sim, seed, passed, detail, log_path, seconds=0.0, cpu=0.0, checks=None):
        """Report a run. checks holds the failed checks that its check script named, if that alone failed it."""
        label = f"{test.name} [{sim} seed {seed}]"
        where = os.path.relpath(log_path, ROOT) if log_path else "-"
        listed = self.known.get((test.name, seed), {})
        known = False
        if checks:
            names = ", ".join(f"{check} ({count})" for check, count in checks.items())
            detail = f"{detail}, failed checks {names}"
        if passed:
            state = "PASS"
            if listed:
                state = "PASS (listed as known failure)"
        elif checks and listed and set(checks) <= set(listed):
            state = "KNOWN FAIL"
            known = True
            detail += "; listed: " + " ".join(f"{check}: {listed[check]}" for check in checks)
        else:
            state = "FAIL"
            unlisted = [check for check in checks or {} if check not in listed]
            if listed and unlisted:
                detail += f"; not listed for seed {seed}: {', '.join(unlisted)}"
            elif listed:
                detail += f"; seed {seed} is listed, but only checks named by the check script can be known failures"
        line = f"{state:<5} {label} {seconds:.0f} s, {cpu:.0f} s cpu"
        if not passed:
            line += f": {detail} (log {where})"
        report(line)
        with self.results_lock:
            self.results.append((test.name, sim, seed, passed, known, set(checks or ()), passed or bool(checks)))
            self.seconds += seconds
            self.cpu += cpu
            if not passed and not known:
                self.failed_tests.add(test.name)

    def skip_after_failure(self, test, sim, seed):
        """With --fail-fast, skip the runs of a test that has already failed."""
        if not self.args.fail_fast:
            return False
        with self.results_lock:
            if test.name not in self.failed_tests:
                return False
            self.skipped.append((test.name, sim, seed))
        report(f"SKIP  {test.name} [{sim} seed {seed}]: an earlier run of the test failed")
        return True

    def format_map(self, test, sim, seed, outdir, build_dir):
        values = {
            "root": str(ROOT),
            "top": test.top or "",
            "files": test.files or "",
            "seed": str(seed),
            "outdir": str(outdir),
            "builddir": str(build_dir),
            "cycles": str(test.cycles),
            "build_jobs": str(self.build_threads(test) if self.simulators[sim]["build"] else self.args.build_jobs),
            "dut": test.dut or "",
        }
        values["random_state"] = ""
        if test.dut and self.simulators[sim]["random_state"]:
            values["random_state"] = self.simulators[sim]["random_state"].format(**values)
        values["plusargs"] = f"+outdir={outdir} +seed={seed} +max_cycles={test.cycles} {test.plusargs}".strip()
        return values

    def generate(self, test, seed, outdir, log_dir):
        """Run the seed's generator, return (passed, detail, processor seconds)."""
        if not test.gen:
            return True, "", 0.0
        if not test.top:
            code, cpu = self.run_generator(test, seed, outdir, log_dir)
            return code == 0, f"generator exited {code}", cpu

        # The simulators of a seed share one generator run, copied into each run's folder
        with self.results_lock:
            entry = self.generated.setdefault((test.name, seed), [threading.Lock(), None])
        gen_dir = self.build_root / test.name / "gen" / f"seed{seed}"
        cpu = 0.0
        with entry[0]:
            if entry[1] is None:
                shutil.rmtree(gen_dir, ignore_errors=True)
                gen_dir.mkdir(parents=True)
                # The run that generates is charged with the generator's time
                entry[1], cpu = self.run_generator(test, seed, gen_dir, gen_dir)
        code = entry[1]
        for path in gen_dir.iterdir():
            if path.is_dir():
                shutil.copytree(path, outdir / path.name, dirs_exist_ok=True)
            else:
                shutil.copyfile(path, outdir / path.name)
        return code == 0, f"generator exited {code}", cpu

    @staticmethod
    def run_generator(test, seed, outdir, log_dir):
        command = f"{shlex.quote(sys.executable)} {shlex.quote(test.gen)} {shlex.quote(str(outdir))} {seed}"
        code, _, cpu = run_command(command, log_dir / "gen.log", test.timeout, python_env())
        return code, cpu

    def check(self, test, seed, outdir, log_dir):
        """Run the seed's check script, return (passed, detail, processor seconds, failed checks or None)."""
        if not test.check:
            return True, "", 0.0, None
        command = f"{shlex.quote(sys.executable)} {shlex.quote(test.check)} {shlex.quote(str(outdir))} {seed}"
        code, text, cpu = run_command(command, log_dir / "check.log", test.timeout, python_env())
        # Only a check script that exits 1 after its closing lines names its failed checks
        checks = failed_checks(text) if code == 1 else None
        return code == 0, f"check exited {code}", cpu, checks

    def build_threads(self, test):
        """The widest build gets half the jobs, every other build --build-jobs threads."""
        threads = self.args.build_jobs
        if test.top and source_bytes(test.files) >= self.widest_build:
            threads = max(threads, self.args.jobs // 2)
        return max(1, min(threads, self.args.jobs))

    def run_check_seed(self, test, seed):
        if self.skip_after_failure(test, CHECK_ONLY, seed):
            return
        start = time.monotonic()
        outdir = self.build_root / test.name / CHECK_ONLY / f"seed{seed}"
        outdir.mkdir(parents=True, exist_ok=True)
        ok, detail, cpu = self.generate(test, seed, outdir, outdir)
        checks = None
        if ok:
            ok, detail, check_cpu, checks = self.check(test, seed, outdir, outdir)
            cpu += check_cpu
        self.record(test, CHECK_ONLY, seed, ok, detail, outdir / "check.log", time.monotonic() - start, cpu,
                    checks)

    def build_dir(self, test, sim):
        """Tests with the same top and file list share one build per simulator."""
        digest = hashlib.sha1(f"{test.top}\n{test.files}".encode()).hexdigest()[:10]
        return self.build_root / "_builds" / f"{sim}-{test.top}-{digest}"

    def build(self, test, sim):
        """Build a simulator's executable once for all tests and seeds that share it."""
        config = self.simulators[sim]
        build_dir = self.build_dir(test, sim)
        with self.results_lock:
            entry = self.builds.setdefault(build_dir, [threading.Lock(), None])
        with entry[0]:
            if entry[1] is None:
                build_dir.mkdir(parents=True, exist_ok=True)
                values = self.format_map(test, sim, 0, build_dir, build_dir)
                report(f"build {test.top} [{sim}] on {values['build_jobs']} threads")
                start = time.monotonic()
                code, _, cpu = run_command(config["build"].format(**values), build_dir / "build.log",
                                           self.args.build_timeout)
                seconds = time.monotonic() - start
                report(f"built {test.top} [{sim}] in {seconds:.0f} s, {cpu:.0f} s cpu")
                with self.results_lock:
                    self.seconds += seconds
                    self.cpu += cpu
                entry[1] = code
        code = entry[1]
        if code != 0:
            for seed in self.run_seeds[test.name][sim]:
                self.record(test, sim, seed, False, f"build exited {code}", build_dir / "build.log")
            return False
        return True

    def run_seed(self, test, sim, seed):
        if self.skip_after_failure(test, sim, seed):
            return
        start = time.monotonic()
        config = self.simulators[sim]
        build_dir = self.build_dir(test, sim) if config["build"] else self.build_root / test.name / sim
        outdir = self.build_root / test.name / sim / f"seed{seed}"
        outdir.mkdir(parents=True, exist_ok=True)
        (outdir / COVERAGE_DATA).unlink(missing_ok=True)
        ok, detail, cpu = self.generate(test, seed, outdir, outdir)
        log_path = outdir / "sim.log"
        if ok:
            values = self.format_map(test, sim, seed, outdir, build_dir)
            report(f"run   {test.name} [{sim} seed {seed}]")
            status_path = Path(config["status"].format(**values)) if config["status"] else None
            if status_path:
                status_path.unlink(missing_ok=True)
            code, text, sim_cpu = run_command(config["run"].format(**values), log_path, test.timeout)
            cpu += sim_cpu
            status = None
            if status_path and status_path.is_file():
                status = status_path.read_text(errors="replace")
            ok, detail = self.judge(config, code, text, status)
        checks = None
        if ok:
            ok, detail, check_cpu, checks = self.check(test, seed, outdir, outdir)
            cpu += check_cpu
            if not ok:
                log_path = outdir / "check.log"
        self.record(test, sim, seed, ok, detail, log_path, time.monotonic() - start, cpu, checks)

    @staticmethod
    def judge(config, code, text, status=None):
        # A simulator without a build step tells in its status file whether it compiled the design
        if config["built"] and code != -1 and not (status and config["built"].search(status)):
            words = " ".join(status.split()) if status else "missing"
            return False, f"build refused, simulator exited {code} with status {words}"
        evidence = ""
        if FAIL_LINE.search(text):
            evidence = "log holds TEST FAILED"
        for pattern in config["fail"]:
            if not evidence and pattern.search(text):
                evidence = f"log matches /{pattern.pattern}/"
        if code != 0:
            return False, f"simulator exited {code}" + (f", {evidence}" if evidence else "")
        if evidence:
            return False, evidence
        if not PASS_LINE.search(text):
            return False, "no TEST PASSED line"
        return True, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", action="append", help="run only this test (repeatable)")
    parser.add_argument("--sim", action="append", help="run only this simulator (repeatable)")
    parser.add_argument("-j", "--jobs", type=int, default=4, help="tests run in parallel")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="threads per simulator build, and at least half the jobs for the largest build")
    parser.add_argument("--build-timeout", type=int, default=1200, help="seconds per simulator build")
    parser.add_argument("--build-dir", default="build/tests", help="output folder, relative to the repository root")
    parser.add_argument("--tests-dir", default="dv/tests", help="folder of test folders, relative to the repository root")
    parser.add_argument("--known-failures", default=str(KNOWN_FAILURES.relative_to(ROOT)), help="known failure list")
    parser.add_argument("--coverage", action="store_true",
                        help="add the coverage options of tools/sim.cfg to builds and runs")
    parser.add_argument("--fail-fast", action="store_true",
                        help="skip the remaining runs of a test once one of its runs has failed")
    parser.add_argument("--release", action="store_true",
                        help="run only the runs that the tests' release= and release_seeds= keys keep out of "
                             "CI, which are otherwise left out unless --test names the test")
    parser.add_argument("--list", action="store_true", help="list tests and simulators, run nothing")
    args = parser.parse_args()

    # Load tests and simulator commands
    try:
        simulators = load_simulators(args.coverage)
    except (OSError, ValueError, KeyError, configparser.Error) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1
    known, list_errors = load_known_failures(ROOT / args.known_failures)
    for error in list_errors:
        print(f"FAIL  {error}")
    tests = []
    errors = len(list_errors)
    tests_dir = ROOT / args.tests_dir
    for cfg_path in sorted(tests_dir.glob("*/test.cfg")):
        name = cfg_path.parent.name
        if args.test and name not in args.test:
            continue
        try:
            tests.append(Test(name, cfg_path))
        except ValueError as error:
            print(f"FAIL  {name}: {error}")
            errors += 1
    # Check the list against the tests of the repository, whichever folder this run reads
    for name, seed in sorted(known):
        loaded = [test for test in tests if test.name == name]
        if not (TESTS / name / "test.cfg").is_file():
            print(f"FAIL  {args.known_failures}: {name} has no {TESTS.relative_to(ROOT)}/{name}/test.cfg")
            errors += 1
        elif loaded and seed not in loaded[0].seeds:
            print(f"FAIL  {args.known_failures}: {name} has no seed {seed}")
            errors += 1
    if args.test:
        for name in set(args.test) - {test.name for test in tests}:
            if not (tests_dir / name / "test.cfg").is_file():
                print(f"FAIL  {name}: no {args.tests_dir}/{name}/test.cfg")
                errors += 1
    for test in list(tests):
        unknown = []
        if test.sims:
            test.sims, unknown = resolve_sims(test.sims, simulators)
        test.release, unknown_release = resolve_sims(test.release, simulators)
        if unknown or unknown_release:
            key = "sims" if unknown else "release"
            print(f"FAIL  {test.name}: {key}= names unknown simulator {' '.join(unknown or unknown_release)}")
            errors += 1
            tests.remove(test)
        elif test.top and not [sim for sim in (test.sims or simulators) if sim not in test.release]:
            print(f"FAIL  {test.name}: release= leaves the test no simulator in CI")
            errors += 1
            tests.remove(test)
    sims = list(simulators)
    if args.sim:
        unknown = [sim for sim in args.sim if sim not in simulators]
        if unknown:
            print(f"error: unknown simulator {' '.join(unknown)}; known: {' '.join(simulators)}")
            print(f"0 passed, {max(errors, 1)} failed")
            return 1
        sims = [sim for sim in sims if sim in args.sim]

    if args.list:
        for test in tests:
            kind = "check only" if not test.top else f"top {test.top}"
            only = f", {' '.join(test.sims)} only" if test.top and test.sims else ""
            release = f", release target on {' '.join(test.release)}" if test.top and test.release else ""
            if test.release_seeds:
                release += f", release target for seeds {' '.join(map(str, test.release_seeds))}"
            if test.release_only:
                release = f", release target only ({test.release_only})"
            print(f"{test.name}: {kind}, seeds {' '.join(map(str, test.seeds))}{only}{release}")
        print(f"simulators: {' '.join(sims)}")
        return 1 if errors else 0

    # Run every test on every simulator and seed, or on those its sims= key names. The
    # simulators that its release= key names and the seeds that its release_seeds= key
    # names run it in the release target instead.
    runner = Runner(args, simulators, known)
    test_sims = {test.name: [sim for sim in sims if not test.sims or sim in test.sims] for test in tests}
    release_runs = 0
    for test in list(tests):
        if not test.top:
            runner.run_seeds[test.name] = {CHECK_ONLY: list(test.seeds)}
            if args.release:
                tests.remove(test)
            continue
        seeds = {sim: list(test.seeds) for sim in test_sims[test.name]}
        if args.release:
            seeds = {sim: [seed for seed in test.seeds if test.in_release(sim, seed)] for sim in seeds}
        elif not args.test:
            # A test named by --test runs every run, as the mutation runner needs
            moved = {sim: [seed for seed in test.seeds if test.in_release(sim, seed)] for sim in seeds}
            for sim, moved_seeds in moved.items():
                if not moved_seeds:
                    continue
                which = "every seed" if moved_seeds == test.seeds else \
                    f"seed{'s' if len(moved_seeds) > 1 else ''} {' '.join(map(str, moved_seeds))}"
                print(f"note  {test.name} runs {which} on {sim} in the release target only (release keys in "
                      f"its test.cfg)", flush=True)
                release_runs += len(moved_seeds)
                seeds[sim] = [seed for seed in seeds[sim] if seed not in moved_seeds]
        runner.run_seeds[test.name] = {sim: chosen for sim, chosen in seeds.items() if chosen}
        test_sims[test.name] = list(runner.run_seeds[test.name])
        if args.release and not test_sims[test.name]:
            tests.remove(test)
    coverage = ", coverage on" if args.coverage else ""
    scope = " of the release target" if args.release else ""
    print(f"running {len(tests)} tests{scope} on {', '.join(sims)} with {args.jobs} jobs{coverage}", flush=True)
    for test in tests:
        if test.top and test.sims and test_sims[test.name]:
            print(f"note  {test.name} runs on {', '.join(test_sims[test.name])} only (sims= in its test.cfg)",
                  flush=True)
        elif test.top and test.sims:
            print(f"note  {test.name} skipped, its sims= names none of the selected simulators", flush=True)
    start = time.monotonic()
    # Builds go first, the largest first with the most threads, and each releases
    # the seeds of every test that shares it. A build holds one job slot per
    # thread, so that builds and runs together keep to the job count. Runs follow
    # the longest first, judged by their tests' time limits and cycle counts.
    groups = {}
    for test in tests:
        for sim in test_sims[test.name] if test.top else []:
            if simulators[sim]["build"]:
                groups.setdefault((runner.build_dir(test, sim), sim), []).append(test)
    runner.widest_build = max((source_bytes(members[0].files) for members in groups.values()), default=0)
    scheduler = Scheduler(args.jobs)

    def run_priority(test, seed):
        return (1, -test.timeout, -test.cycles, test.name, seed)

    def build_group(members, sim):
        for test in members:
            if runner.build(test, sim):
                for seed in runner.run_seeds[test.name][sim]:
                    scheduler.submit(run_priority(test, seed), 1, runner.run_seed, test, sim, seed)

    for (_, sim), members in groups.items():
        size = source_bytes(members[0].files)
        runs = sum(len(runner.run_seeds[test.name][sim]) for test in members)
        scheduler.submit((0, -size, -runs), runner.build_threads(members[0]), build_group, members, sim)
    for test in tests:
        if not test.top:
            for seed in test.seeds:
                scheduler.submit(run_priority(test, seed), 1, runner.run_check_seed, test, seed)
            continue
        for sim in test_sims[test.name]:
            if not simulators[sim]["build"]:
                for seed in runner.run_seeds[test.name][sim]:
                    scheduler.submit(run_priority(test, seed), 1, runner.run_seed, test, sim, seed)
    errors += scheduler.run()

    # Summarize
    passed = sum(1 for result in runner.results if result[3])
    failed_runs = [result for result in runner.results if not result[3]]
    known_runs = [result for result in failed_runs if result[4]]
    failed = len(failed_runs) - len(known_runs) + errors
    # Runs that passed or whose check script named its failed checks
    seen = {}
    for name, _, seed, _, _, checks, judged in runner.results:
        if judged:
            seen.setdefault((name, seed), [0, set()])
            seen[(name, seed)][0] += 1
            seen[(name, seed)][1] |= checks
    elapsed = time.monotonic() - start
    print(f"finished in {elapsed:.0f} s, {runner.seconds:.0f} s of builds and runs, "
          f"{runner.cpu:.0f} s of processor time")
    if release_runs:
        print(f"{release_runs} runs left to the release target (make release-test)")
    for name, seed, check in sorted({(result[0], result[2], check) for result in known_runs for check in result[5]}):
        print(f"known failure: {name} seed {seed} {check}: {known[(name, seed)][check]}")
    # A listed check that no such run of its seed failed is reported, without failing the run
    for (name, seed), (runs, checks) in sorted(seen.items()):
        for check in known.get((name, seed), {}):
            if check not in checks:
                print(f"listed as known failure but not seen failing in {runs} run{'s' if runs > 1 else ''}: "
                      f"{name} seed {seed} {check}")
    if known_runs:
        print(f"{len(known_runs)} known failures")
    if runner.skipped:
        print(f"{len(runner.skipped)} runs skipped after a failure of their test (--fail-fast)")
    if not runner.results and not errors:
        print("error: no test ran")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
