#!/usr/bin/env python3
import argparse
import concurrent.futures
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
  define=NAME[=V] preprocessor define
  param=NAME=V    parameter of the top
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
        if self.options.coverage:
            command += ["--coverage-line", "--coverage-user"]
        return command + source_arguments(test) + test.harness

    def verilator_run(self, test, builddir, workdir):
        command = [
            os.path.join(builddir, "obj", "sim"),
            f"+verilator+seed+{test.seed}",
            "+verilator+rand+reset+2",
        ]
        if self.options.coverage:
            coverage = os.path.join(self.options.build, "coverage", f"{test.name}.dat")
            os.makedirs(os.path.dirname(coverage), exist_ok=True)
            command.append(f"+verilator+coverage+file+{coverage}")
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

        builddir = workdir
        if test.kind == "cpp":
            builddir, status = self.shared_build(test, threads, log, deadline)
        else:
            status = self.run_step(self.verilator_build(test, workdir, threads), log, deadline)
        if status == 0:
            status = self.run_step(self.verilator_run(test, builddir, workdir), log, deadline)
        elif status not in ("missing", "timeout"):
            return "FAIL", "build failed"
        return self.judge(test, status, log)

    def shared_build(self, test, threads, log, deadline):
        # harness tests with the same sources share one model build
        key_text = "\0".join([test.top, test.filelist] + test.sources + test.defines + test.params
                             + test.harness + [str(self.options.coverage)])
        key = hashlib.sha1(key_text.encode()).hexdigest()[:12]
        builddir = os.path.join(self.options.build, ".shared", key)
        with self.lock:
            lock = self.shared_locks.setdefault(key, threading.Lock())
        with lock:
            if key not in self.shared_status:
                shutil.rmtree(builddir, ignore_errors=True)
                os.makedirs(builddir)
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
    parser.add_argument("--coverage", action="store_true", help="Verilator builds collect coverage")
    parser.add_argument("--tail", type=int, default=15, help="log lines shown per failing test")
    options = parser.parse_args()

    try:
        tests = parse_list(options.list, options.timeout)
    except (OSError, ListError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    known = read_known_failures(options.known)
    unknown = sorted(known - {test.name for test in tests})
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
    options.sim = os.path.abspath(options.sim)
    os.makedirs(options.build, exist_ok=True)
    unavailable = find_unavailable(tests, options.sim)

    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(options.build), "ccache"))

    runner = Runner(options)
    runner.total = len(tests)
    print(f"running {len(tests)} tests, {jobs} at a time, logs in {options.build}", flush=True)
    results = {}
    verilator_tests = [test for test in tests if test.kind in VERILATOR_KINDS and test.kind not in unavailable]
    if os.environ.get("OBJCACHE") == "ccache" and len(verilator_tests) > 1:
        runner.warm.clear()
        runner.warm_threads = max(1, min(cores, 4))
        threading.Thread(target=runner.warm_up, daemon=True).start()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        slow_first = sorted(tests, key=lambda test: test.kind in VERILATOR_KINDS)
        futures = {pool.submit(runner.run_one, test, threads, known, unavailable): test for test in slow_first}
        try:
            for future in concurrent.futures.as_completed(futures):
                results[futures[future].name] = future.result()
        except KeyboardInterrupt:
            runner.stop_all()
            pool.shutdown(wait=True, cancel_futures=True)
            print("interrupted", file=sys.stderr)
            return 130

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
