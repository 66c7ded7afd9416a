#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import hashlib
import json
import zlib
from dataclasses import dataclass, field

KINDS = ("sv", "sv-vl", "cpp", "cpp-sim", "script")
SIMULATOR_KINDS = ("sv", "cpp-sim")
VERILATOR_KINDS = ("sv-vl", "cpp")
SOURCE_SUFFIXES = (".sv", ".v", ".svh", ".vh")
HARNESS_SUFFIXES = (".cpp", ".cc", ".c")
PASS_LINE = re.compile(r"^\s*PASS\b")
FAIL_LINE = re.compile(r"^\s*(FAIL\b|%?(error|fatal)\s*:|%(error|fatal)-)", re.IGNORECASE)
XFAIL_ENTRY = re.compile(r"``xfail:\s*([^`\s]+)\s*``")
COVERAGE_ITEMS = ("coverage-", "cp_")
NAME_FORM = re.compile(r"^[A-Za-z0-9_.-]+$")

LIST_FORMAT = """\
Each line of the list is NAME KIND TOP FILELIST [ARGS...], and a first line
that starts with NAME is the column heading. Blank lines and lines that start
with # are skipped.

Kinds:
  sv       SystemVerilog testbench in the simulator, assertions on
  sv-vl    the same testbench under Verilator --binary --assert --timing
  cpp      Verilator C++ harness, ARGS name its sources
  cpp-sim  the same harness through the simulator's Verilator front end
  script   a shell command, the rest of the line, run from the repository root

TOP is the top module (- for script). FILELIST is a file list of RTL, relative
to the repository root, or - for none. ARGS hold sources (.sv, .v, .cpp, .cc,
.c), more file lists (.f), plusargs (+name=value) and these settings:
  seed=N          seed of the run (default derived from NAME)
  timeout=S       wall-clock limit in seconds (default --timeout)
  define=NAME[=V] preprocessor define, also of a cpp test's harness
  param=NAME=V    parameter of the top
  coverage=off    build without coverage even when the run collects it
  copt=N          C++ optimization level 0 to 3 of a Verilator build
For a script only leading seed= and timeout= tokens are settings. The script
sees TEST_NAME, TEST_SEED and TEST_DIR in its environment.

A simulation passes when it exits 0, prints a line that starts with PASS and
prints no line that starts with FAIL, Error: or Fatal:. A script passes when it
exits 0. A test named as ``xfail: NAME`` in the known-issues list is reported
as XFAIL when it fails and XPASS when it passes. A test that cannot run (a
missing tool or file) always fails the run.
"""


class ListError(Exception):
    pass


@dataclass
class Test:
    name: str
    kind: str
    top: str
    filelist: str
    line: int
    seed: int = 0
    timeout: float = 0.0
    sources: list = field(default_factory=list)
    harness: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    defines: list = field(default_factory=list)
    params: list = field(default_factory=list)
    command: str = ""
    coverage: bool = True
    copt: str = ""


@dataclass
class Result:
    test: Test
    status: str
    seconds: float = 0.0
    note: str = ""


def default_seed(name):
    return zlib.crc32(name.encode()) % 2147483646 + 1


def parse_setting(test, token, where):
    key, _, value = token.partition("=")
    try:
        if key == "seed":
            test.seed = int(value, 0)
            if test.seed <= 0:
                raise ValueError
        elif key == "timeout":
            test.timeout = float(value)
            if test.timeout <= 0:
                raise ValueError
        elif key == "define" and value:
            test.defines.append(value)
        elif key == "param" and "=" in value:
            test.params.append(value)
        elif key == "coverage" and value == "off":
            test.coverage = False
        elif key == "copt" and value in ("0", "1", "2", "3"):
            test.copt = value
        else:
            raise ListError(f"{where}: unknown setting {token}")
    except ValueError:
        raise ListError(f"{where}: bad value in {token}") from None


def parse_list(path, default_timeout):
    tests = []
    names = set()
    heading_seen = False
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            try:
                tokens = shlex.split(text)
            except ValueError as error:
                raise ListError(f"{where}: {error}") from None
            if not heading_seen:
                heading_seen = True
                if tokens[0] == "NAME":
                    continue
            if len(tokens) < 4:
                raise ListError(f"{where}: expected NAME KIND TOP FILELIST")
            name, kind, top, filelist = tokens[:4]
            args = tokens[4:]
            if not NAME_FORM.match(name):
                raise ListError(f"{where}: bad test name {name}")
            if name in names:
                raise ListError(f"{where}: test {name} is listed twice")
            if kind not in KINDS:
                raise ListError(f"{where}: unknown kind {kind}")
            names.add(name)
            test = Test(name, kind, top, filelist, number)
            test.seed = default_seed(name)
            test.timeout = default_timeout
            if kind == "script":
                if top != "-" or filelist != "-":
                    raise ListError(f"{where}: a script takes - for TOP and FILELIST")
                command = text.split(None, 4)[4] if len(tokens) > 4 else ""
                setting = re.match(r"(seed|timeout)=(\S+)\s*", command)
                while setting:
                    parse_setting(test, setting.group(0).strip(), where)
                    command = command[setting.end():]
                    setting = re.match(r"(seed|timeout)=(\S+)\s*", command)
                if not command:
                    raise ListError(f"{where}: script {name} has no command")
                test.command = command
            else:
                for token in args:
                    if token.startswith("+"):
                        test.plusargs.append(token)
                    elif re.match(r"^[a-z]+=", token):
                        parse_setting(test, token, where)
                    elif token.endswith(HARNESS_SUFFIXES):
                        if kind not in ("cpp", "cpp-sim"):
                            raise ListError(f"{where}: C++ source in a {kind} test")
                        test.harness.append(token)
                    elif token.endswith(SOURCE_SUFFIXES + (".f",)):
                        test.sources.append(token)
                    else:
                        raise ListError(f"{where}: cannot use {token}")
                if kind in ("cpp", "cpp-sim") and not test.harness:
                    raise ListError(f"{where}: C++ test {name} names no harness")
            tests.append(test)
    return tests


def read_known_failures(path):
    if not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return set(XFAIL_ENTRY.findall(handle.read()))


def source_arguments(test):
    arguments = []
    if test.filelist != "-":
        arguments += ["-f", test.filelist]
    for source in test.sources:
        arguments += ["-f", source] if source.endswith(".f") else [source]
    arguments += [f"-D{define}" for define in test.defines]
    arguments += [f"-G{param}" for param in test.params]
    return arguments


def list_inputs(path, seen):
    # files named by a file list, nested lists and include folders followed
    found = []
    if path in seen:
        return found
    seen.add(path)
    found.append(path)
    with open(path, encoding="utf-8") as handle:
        tokens = handle.read().split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-f" and index + 1 < len(tokens):
            found += list_inputs(tokens[index + 1], seen)
            index += 1
        elif token.startswith("+incdir+"):
            for folder in token[len("+incdir+"):].split("+"):
                if os.path.isdir(folder):
                    found += sorted(os.path.join(folder, name) for name in os.listdir(folder)
                                    if name.endswith((".svh", ".vh")))
        elif token.endswith(SOURCE_SUFFIXES):
            found.append(token)
        index += 1
    return found


def input_files(test, extra_lists=()):
    seen = set()
    found = []
    lists = ([] if test.filelist == "-" else [test.filelist]) + list(extra_lists)
    for source in lists + test.sources:
        if source.endswith(".f"):
            found += list_inputs(source, seen)
        else:
            found.append(source)
    for source in test.sources + test.harness:
        folder = os.path.dirname(source)
        if source.endswith(HARNESS_SUFFIXES + SOURCE_SUFFIXES) and os.path.isdir(folder):
            found += sorted(os.path.join(folder, name) for name in os.listdir(folder)
                            if name.endswith((".h", ".hpp", ".svh", ".vh")))
    found += test.harness
    return sorted(set(found))


def read_inputs(test, extra_lists=()):
    contents = []
    for path in input_files(test, extra_lists):
        with open(path, "rb") as handle:
            contents.append((path, handle.read()))
    return contents


def coverage_digest(test, extra_lists=(), contents=None):
    """Digest of what a coverage file depends on: the build's files, its settings and the run's."""
    digest = hashlib.sha1()
    settings = [test.kind, test.top, str(test.seed)] + test.defines + test.params + test.plusargs
    digest.update("\0".join(settings).encode())
    for path, data in contents if contents is not None else read_inputs(test, extra_lists):
        digest.update(b"\0" + path.encode() + b"\0")
        digest.update(data)
    return digest.hexdigest()


def missing_files(test):
    wanted = [] if test.filelist == "-" else [test.filelist]
    wanted += test.sources + test.harness
    return [path for path in wanted if not os.path.isfile(path)]


class Runner:
    def __init__(self, options):
        self.options = options
        self.lock = threading.Lock()
        self.done = 0
        self.total = 0
        self.stopping = False
        self.processes = set()
        self.warm = threading.Event()
        self.warm.set()
        self.warm_threads = 1
        self.shared_locks = {}
        self.shared_status = {}
        self.shared_sources = {}

    def run_step(self, command, log, deadline, env=None):
        remaining = deadline - time.monotonic()
        if remaining <= 0:
            return "timeout"
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                command,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                env=env,
                start_new_session=True,
            )
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return "missing"
        with self.lock:
            self.processes.add(process)
        try:
            process.wait(timeout=remaining)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write("\nstopped at the time limit\n")
            return "timeout"
        finally:
            with self.lock:
                self.processes.discard(process)
        log.write(f"exit {process.returncode}\n")
        if process.returncode == 127:
            return "missing"
        return process.returncode

    def warm_up(self):
        workdir = os.path.join(self.options.build, ".warm_up")
        shutil.rmtree(workdir, ignore_errors=True)
        os.makedirs(workdir)
        source = os.path.join(workdir, "warm_up.sv")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write("module warm_up;\n  initial begin\n    #1;\n    $finish;\n  end\nendmodule\n")
        test = Test("warm_up", "sv-vl", "warm_up", "-", 0, sources=[source])
        try:
            with open(os.path.join(workdir, "build.log"), "w", encoding="utf-8") as log:
                self.run_step(self.verilator_build(test, workdir, self.warm_threads), log, time.monotonic() + 600)
        finally:
            self.warm.set()

    def verilator_build(self, test, workdir, threads):
        command = [
            "verilator",
            "--binary" if test.kind == "sv-vl" else "--cc",
            "--assert",
            "--timing",
            "--timescale",
            "1ns/1ps",
            "-Wno-fatal",
            "--x-initial",
            "unique",
            "--x-assign",
            "unique",
            "-j",
            str(threads),
            "--top-module",
            test.top,
            "--Mdir",
            os.path.join(workdir, "obj"),
            "-o",
            "sim",
        ]
        if test.kind == "cpp":
            # the model is large, so its C++ is built for compile time rather than speed
            command += ["--exe", "--build", "-CFLAGS", "-std=c++17",
                        "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
            # the harness builds for the same sizes as the RTL
            for define in test.defines:
                command += ["-CFLAGS", f"-D{define}"]
        if test.copt and test.kind == "sv-vl":
            level = "-O" + test.copt
            command += ["-MAKEFLAGS", f"OPT_FAST={level} OPT_SLOW={level} OPT_GLOBAL={level}"]
        if self.collects(test):
            command += ["--coverage-line", "--coverage-user"]
        extra = []
        for path in self.cover_lists(test):
            extra += ["-f", path]
        return command + source_arguments(test) + extra + test.harness

    def collects(self, test):
        return self.options.coverage and test.coverage

    def cover_lists(self, test):
        # cover points bound into a top only exist in coverage builds
        if not self.collects(test):
            return []
        return [path for top, path in self.options.cover_bind if top == test.top]

    def coverage_paths(self, test):
        folder = self.options.coverage_dir
        return os.path.join(folder, f"{test.name}.dat"), os.path.join(folder, f"{test.name}.json")

    def verilator_run(self, test, builddir, workdir):
        command = [
            os.path.join(builddir, "obj", "sim"),
            f"+verilator+seed+{test.seed}",
            "+verilator+rand+reset+2",
        ]
        if self.collects(test):
            command.append(f"+verilator+coverage+file+{self.coverage_paths(test)[0]}")
        if test.kind == "cpp":
            command.append(f"+out={workdir}")
        return command + test.plusargs

    def simulator_run(self, test, workdir, threads):
        mode = "sv" if test.kind == "sv" else "cpp"
        command = [self.options.sim, mode, workdir, test.top, str(test.seed), str(threads)]
        return command + source_arguments(test) + test.harness + test.plusargs

    def execute(self, test, threads, log):
        workdir = os.path.join(self.options.build, test.name)
        shutil.rmtree(workdir, ignore_errors=True)
        os.makedirs(workdir)
        deadline = time.monotonic() + test.timeout * self.options.timeout_scale
        log.write(f"test {test.name} kind {test.kind} seed {test.seed}\n")

        if test.kind == "script":
            env = dict(os.environ, TEST_NAME=test.name, TEST_SEED=str(test.seed), TEST_DIR=workdir)
            command = ["bash", "-c", test.command]
            return self.judge(test, self.run_step(command, log, deadline, env), log)

        missing = missing_files(test)
        if missing:
            log.write("missing: " + " ".join(missing) + "\n")
            return "ERROR", "missing " + " ".join(missing)

        if test.kind in SIMULATOR_KINDS:
            status = self.run_step(self.simulator_run(test, workdir, threads), log, deadline)
            return self.judge(test, status, log)

        builddir, status = self.shared_build(test, threads, log)
        if status != 0:
            return self.judge(test, status, log) if status in ("missing", "timeout") else ("FAIL", "build failed")
        deadline = time.monotonic() + test.timeout * self.options.timeout_scale

        data, manifest = self.coverage_paths(test)
        for path in (data, manifest):
            if os.path.exists(path):
                os.remove(path)
        status = self.run_step(self.verilator_run(test, builddir, workdir), log, deadline)
        verdict = self.judge(test, status, log)
        if self.collects(test) and os.path.exists(data):
            record = {"test": test.name, "result": verdict[0],
                      "digest": coverage_digest(test, contents=self.shared_sources[self.build_key(test)])}
            with open(manifest, "w", encoding="utf-8") as handle:
                json.dump(record, handle)
        return verdict

    def build_key(self, test):
        # tests that differ only in seed and plusargs share one build
        key_text = "\0".join([test.kind, test.top, test.filelist] + test.sources + test.defines
                             + test.params + test.harness + self.cover_lists(test)
                             + [str(self.collects(test)), test.copt])
        return hashlib.sha1(key_text.encode()).hexdigest()[:12]

    def shared_build(self, test, threads, log):
        # a build has a limit of its own, so the test that happens to build it keeps its full run time
        deadline = time.monotonic() + self.options.build_timeout * self.options.timeout_scale
        key = self.build_key(test)
        builddir = os.path.join(self.options.build, ".shared", key)
        with self.lock:
            lock = self.shared_locks.setdefault(key, threading.Lock())
        with lock:
            if key not in self.shared_status:
                shutil.rmtree(builddir, ignore_errors=True)
                os.makedirs(builddir)
                # the digest is taken before the build reads the files, so a later edit shows as stale
                self.shared_sources[key] = read_inputs(test, self.cover_lists(test))
                self.shared_status[key] = self.run_step(
                    self.verilator_build(test, builddir, threads), log, deadline)
            else:
                log.write(f"model built once in {builddir}, status {self.shared_status[key]}\n")
        return builddir, self.shared_status[key]

    def judge(self, test, status, log):
        if status == "missing":
            return "ERROR", "tool not found"
        if status == "timeout":
            return "FAIL", f"timeout after {test.timeout * self.options.timeout_scale:g} s"
        if status != 0:
            return "FAIL", f"exit {status}"
        if test.kind == "script":
            return "PASS", ""
        log.flush()
        with open(log.name, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
        for line in lines:
            if FAIL_LINE.match(line):
                return "FAIL", line.strip()[:60]
        if not any(PASS_LINE.match(line) for line in lines):
            return "FAIL", "no PASS line"
        return "PASS", ""

    def run_one(self, test, threads, known, unavailable):
        start = time.monotonic()
        log_path = os.path.join(self.options.build, f"{test.name}.log")
        with open(log_path, "w", encoding="utf-8") as log:
            if self.stopping:
                status, note = "ERROR", "interrupted"
            elif test.kind in unavailable:
                status, note = "ERROR", unavailable[test.kind]
                log.write(note + "\n")
            else:
                if test.kind in VERILATOR_KINDS:
                    self.warm.wait()
                start = time.monotonic()
                try:
                    status, note = self.execute(test, threads, log)
                except OSError as error:
                    status, note = "ERROR", str(error)
                    log.write(note + "\n")
        if test.name in known and status == "FAIL":
            status = "XFAIL"
        elif test.name in known and status == "PASS":
            status = "XPASS"
        result = Result(test, status, time.monotonic() - start, note)
        with self.lock:
            self.done += 1
            width = len(str(self.total))
            print(
                f"[{self.done:{width}}/{self.total}] {status:<5} {test.name} ({result.seconds:.1f} s)",
                flush=True,
            )
        return result

    def run_all(self, tests, jobs, threads, known, unavailable, estimates):
        """Longest work first. Tests that share a build start once it is done, and its first
        test, which builds it, weighs as much as the whole group."""
        groups = {}
        for test in tests:
            key = self.build_key(test) if test.kind in VERILATOR_KINDS else test.name
            groups.setdefault(key, []).append(test)
        weight = {key: sum(estimate(test, estimates) for test in members) for key, members in groups.items()}
        started = set()
        building = set()
        pending = list(tests)
        results = {}
        wake = threading.Condition()

        def pick():
            best = None
            for test in pending:
                key = self.build_key(test) if test.kind in VERILATOR_KINDS else test.name
                if key in building:
                    continue
                score = estimate(test, estimates) if key in started else weight[key]
                if best is None or score > best[0]:
                    best = (score, test, key)
            return best

        def worker():
            while True:
                with wake:
                    while True:
                        if not pending or self.stopping:
                            return
                        best = pick()
                        if best:
                            break
                        wake.wait()
                    _, test, key = best
                    pending.remove(test)
                    builder = key not in started and test.kind in VERILATOR_KINDS
                    started.add(key)
                    if builder:
                        building.add(key)
                try:
                    result = self.run_one(test, threads, known, unavailable)
                finally:
                    with wake:
                        building.discard(key)
                        wake.notify_all()
                results[test.name] = result

        workers = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
        for thread in workers:
            thread.start()
        for thread in workers:
            while thread.is_alive():
                thread.join(0.5)
        return results

    def stop_all(self):
        self.stopping = True
        with self.lock:
            for process in list(self.processes):
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass


def find_unavailable(tests, sim):
    kinds = {test.kind for test in tests}
    unavailable = {}
    if kinds & set(VERILATOR_KINDS) and not shutil.which("verilator"):
        for kind in VERILATOR_KINDS:
            unavailable[kind] = "verilator not found"
    if kinds & set(SIMULATOR_KINDS):
        try:
            check = subprocess.run([sim, "check"], capture_output=True, text=True, timeout=60)
            problem = None if check.returncode == 0 else (check.stderr.strip() or f"{sim} check failed")
        except (OSError, subprocess.TimeoutExpired) as error:
            problem = f"{sim}: {error}"
        if problem:
            for kind in SIMULATOR_KINDS:
                unavailable[kind] = problem
    if "script" in kinds and not shutil.which("bash"):
        unavailable["script"] = "bash not found"
    return unavailable


# seconds assumed for a test never timed on this machine, a build included
KIND_SECONDS = {"cpp": 400.0, "cpp-sim": 200.0, "sv-vl": 60.0, "sv": 10.0, "script": 10.0}


def estimate(test, estimates):
    return estimates.get(test.name, KIND_SECONDS[test.kind])


def read_times(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return {name: float(seconds) for name, seconds in json.load(handle).items()}
    except (OSError, ValueError, AttributeError):
        return {}


def write_times(path, estimates, results):
    times = dict(estimates)
    for name, result in results.items():
        if result.status in ("PASS", "XPASS", "FAIL", "XFAIL"):
            times[name] = round(result.seconds, 1)
    try:
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(times, handle, indent=0, sort_keys=True)
    except OSError as error:
        print(f"warning: cannot write {path}: {error}", file=sys.stderr)


def print_summary(results):
    name_width = max([4] + [len(result.test.name) for result in results])
    print()
    print(f"{'test':<{name_width}}  {'kind':<7}  {'result':<6}  {'seconds':>7}  {'seed':>10}  note")
    print(f"{'-' * name_width}  {'-' * 7}  {'-' * 6}  {'-' * 7}  {'-' * 10}  ----")
    for result in results:
        test = result.test
        print(
            f"{test.name:<{name_width}}  {test.kind:<7}  {result.status:<6}  "
            f"{result.seconds:7.1f}  {test.seed:>10}  {result.note}"
        )
    print()


def print_failure_logs(results, build, lines):
    for result in results:
        if result.status not in ("FAIL", "ERROR"):
            continue
        log_path = os.path.join(build, f"{result.test.name}.log")
        print(f"--- {result.test.name}: last lines of {log_path}")
        try:
            with open(log_path, encoding="utf-8", errors="replace") as handle:
                tail = handle.read().splitlines()[-lines:]
        except OSError:
            tail = ["(no log)"]
        for line in tail:
            print("    " + line)


def main():
    cores = len(os.sched_getaffinity(0))
    parser = argparse.ArgumentParser(
        description="Run the tests of a test list.",
        epilog=LIST_FORMAT,
        formatter_class=argparse.RawDescriptionHelpFormatter,
    )
    parser.add_argument("patterns", nargs="*", help="test names or shell patterns (default all)")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--sim", default="tools/sim.sh", help="the simulator's wrapper script")
    parser.add_argument("-j", "--jobs", type=int, default=cores)
    parser.add_argument("--timeout", type=float, default=300.0, help="default limit per test in seconds")
    parser.add_argument("--timeout-scale", type=float, default=1.0)
    parser.add_argument("--build-timeout", type=float, default=1800.0, help="limit per Verilator build in seconds")
    parser.add_argument("--coverage", action="store_true", help="Verilator builds collect coverage")
    parser.add_argument("--coverage-dir", default=None, help="coverage files (default BUILD/../coverage)")
    parser.add_argument("--cover-bind", action="append", default=[], metavar="TOP=LIST",
                        help="file list of cover points compiled into coverage builds of TOP")
    parser.add_argument("--times", default=None, help="test times of the last run (default BUILD/times.json)")
    parser.add_argument("--tail", type=int, default=15, help="log lines shown per failing test")
    options = parser.parse_args()

    try:
        tests = parse_list(options.list, options.timeout)
    except (OSError, ListError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    known = read_known_failures(options.known)
    # coverage figures and cover points are judged by the coverage report
    unknown = sorted(name for name in known - {test.name for test in tests}
                     if not name.startswith(COVERAGE_ITEMS))
    if unknown:
        print(f"error: {options.known} names unknown tests: {' '.join(unknown)}", file=sys.stderr)
        return 2

    if options.patterns:
        selected = []
        for pattern in options.patterns:
            matches = [test for test in tests if fnmatch.fnmatchcase(test.name, pattern)]
            if not matches:
                print(f"error: no test matches {pattern}", file=sys.stderr)
                return 2
            selected += [test for test in matches if test not in selected]
        tests = [test for test in tests if test in selected]
    if not tests:
        print(f"error: no tests in {options.list}", file=sys.stderr)
        return 2

    jobs = max(1, min(options.jobs, len(tests)))
    threads = max(1, cores // jobs)
    options.build = os.path.abspath(options.build)
    binds = []
    for item in options.cover_bind:
        top, _, path = item.partition("=")
        if not top or not os.path.isfile(path):
            print(f"error: --cover-bind {item}: expected TOP=LIST with an existing list", file=sys.stderr)
            return 2
        binds.append((top, path))
    options.cover_bind = binds
    if options.coverage_dir is None:
        options.coverage_dir = os.path.join(os.path.dirname(options.build), "coverage")
    options.coverage_dir = os.path.abspath(options.coverage_dir)
    if options.coverage:
        os.makedirs(options.coverage_dir, exist_ok=True)
    if options.times is None:
        options.times = os.path.join(options.build, "times.json")
    options.sim = os.path.abspath(options.sim)
    os.makedirs(options.build, exist_ok=True)
    unavailable = find_unavailable(tests, options.sim)

    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(options.build), "ccache"))

    runner = Runner(options)
    runner.total = len(tests)
    print(f"running {len(tests)} tests, {jobs} at a time, logs in {options.build}", flush=True)
    verilator_tests = [test for test in tests if test.kind in VERILATOR_KINDS and test.kind not in unavailable]
    if os.environ.get("OBJCACHE") == "ccache" and len(verilator_tests) > 1:
        runner.warm.clear()
        runner.warm_threads = max(1, min(cores, 4))
        threading.Thread(target=runner.warm_up, daemon=True).start()
    estimates = read_times(options.times)
    try:
        results = runner.run_all(tests, jobs, threads, known, unavailable, estimates)
    except KeyboardInterrupt:
        runner.stop_all()
        print("interrupted", file=sys.stderr)
        return 130
    write_times(options.times, estimates, results)

    ordered = [results[test.name] for test in tests]
    print_failure_logs(ordered, options.build, options.tail)
    print_summary(ordered)
    count = {status: sum(result.status == status for result in ordered) for status in
             ("PASS", "XPASS", "FAIL", "XFAIL", "ERROR")}
    if count["XFAIL"] or count["XPASS"] or count["ERROR"]:
        print(f"{count['XFAIL']} xfail, {count['XPASS']} xpass, {count['ERROR']} could not run")
    passed = count["PASS"] + count["XPASS"]
    failed = count["FAIL"] + count["ERROR"]
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
