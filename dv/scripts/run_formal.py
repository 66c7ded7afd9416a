#!/usr/bin/env python3
"""Run every formal proof under formal/ with sby and pass only when each one ends PASS."""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

# sby exit codes other than 0 name the worst outcome of the tasks
SBY_RESULTS = {0: "PASS", 1: "ERROR", 2: "FAIL", 4: "UNKNOWN", 8: "TIMEOUT", 16: "ERROR", 32: "ERROR"}


def status_of(workdir):
    # the status file holds the result word and the return code, e.g. "PASS 0"
    path = os.path.join(workdir, "status")
    try:
        with open(path, encoding="utf-8") as handle:
            words = handle.read().split()
    except OSError:
        return None
    return words[0] if words else None


def run_task(sby_file, task, build, limit):
    folder = os.path.dirname(os.path.abspath(sby_file))
    name = os.path.splitext(os.path.basename(sby_file))[0]
    label = f"{name}:{task}" if task else name
    workdir = os.path.join(build, f"{name}_{task}" if task else name)
    shutil.rmtree(workdir, ignore_errors=True)
    command = ["sby", "-f", "-d", workdir, os.path.basename(sby_file)] + ([task] if task else [])
    start = time.monotonic()
    log_path = workdir + ".log"
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=limit).returncode
            verdict = SBY_RESULTS.get(code, "ERROR")
        except subprocess.TimeoutExpired:
            verdict = "TIMEOUT"
        except OSError as error:
            log.write(f"cannot start sby: {error}\n")
            verdict = "ERROR"
    # a return code of 0 counts only with a status file that agrees
    if verdict == "PASS" and status_of(workdir) != "PASS":
        verdict = "ERROR"
    return label, verdict, time.monotonic() - start, log_path


COUNT = re.compile(r"select\s+-assert-(?:min|count)\s+([1-9]\d*)\s+.*\bFLAVOR=assert\b")


def read_sections(sby_file):
    sections = {}
    section = None
    with open(sby_file, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#")[0].strip()
            if text.startswith("[") and text.endswith("]"):
                section = text[1:-1].strip()
                sections.setdefault(section, [])
            elif section and text:
                sections[section].append(text)
    return sections


def assertion_count(sby_file, task):
    """The number of assertions that the task's script requires after elaboration, or None without one."""
    sections = read_sections(sby_file)
    names = {line.split(":")[0].split()[0] for line in sections.get("tasks", [])}
    for line in sections.get("script", []):
        prefix, colon, rest = line.partition(":")
        if colon and prefix.strip() in names:
            if prefix.strip() != task:
                continue
            line = rest.strip()
        match = COUNT.match(line)
        if match:
            return int(match.group(1))
    return None


def read_tasks(sby_file):
    tasks = []
    section = None
    with open(sby_file, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#")[0].strip()
            if text.startswith("[") and text.endswith("]"):
                section = text[1:-1].strip()
                continue
            if section == "tasks" and text:
                # a task line is NAME [GROUPS...] or NAME: GROUPS
                tasks.append(text.split(":")[0].split()[0])
    return tasks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--limit", type=float, default=1800.0, help="seconds per task")
    parser.add_argument("--expect", nargs="*", default=[], help="proofs that must be present")
    parser.add_argument("--only", nargs="*", default=[], metavar="PROOF[:TASK]",
                        help="run these proofs or tasks alone, without the check of --expect")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="sby tasks run at once")
    options = parser.parse_args()

    if not shutil.which("sby") or not shutil.which("yosys"):
        print("error: sby or yosys not found on PATH")
        return 1
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)

    proofs = {}
    for folder in sorted(glob.glob("formal/*/")):
        name = os.path.basename(os.path.normpath(folder))
        sby_file = os.path.join(folder, f"{name}.sby")
        proofs[name] = sby_file if os.path.isfile(sby_file) else None

    # a proof named alone runs all its tasks, PROOF:TASK runs one of them
    wanted = {}
    for item in options.only:
        name, _, task = item.partition(":")
        wanted.setdefault(name, set())
        if task:
            wanted[name].add(task)
    names = sorted(wanted) if wanted else sorted(set(options.expect) | set(proofs))

    rows = []
    jobs = []
    for name in names:
        sby_file = proofs.get(name)
        if sby_file is None:
            rows.append((name, "MISSING", 0.0, f"formal/{name}/{name}.sby"))
            continue
        tasks = read_tasks(sby_file) or [None]
        if wanted.get(name):
            tasks = [task for task in tasks if task in wanted[name]]
            for task in sorted(wanted[name] - set(tasks)):
                rows.append((f"{name}:{task}", "MISSING", 0.0, f"task {task} of {sby_file}"))
        for task in tasks:
            # a proof whose assertions the front end dropped would pass with nothing to prove
            if assertion_count(sby_file, task) is None:
                label = f"{name}:{task}" if task else name
                rows.append((label, "NO COUNT", 0.0, sby_file))
            else:
                jobs.append((sby_file, task))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        rows += list(pool.map(lambda job: run_task(job[0], job[1], build, options.limit), jobs))

    if not rows:
        print("error: no proof under formal/")
        return 1

    # one line per proof, its tasks after it
    by_proof = {}
    for label, verdict, seconds, where in rows:
        by_proof.setdefault(label.split(":")[0], []).append((label, verdict, seconds, where))
    width = max(len(name) for name in by_proof)
    failed = []
    for name, tasks in sorted(by_proof.items()):
        passed = all(task[1] == "PASS" for task in tasks)
        if not passed:
            failed.append(name)
        details = ", ".join(f"missing {task[3]}" if task[1] == "MISSING"
                            else f"{task[0].partition(':')[2] or 'task'} has no assertion count" if task[1] == "NO COUNT"
                            else f"{task[0].partition(':')[2] or 'task'} {task[1]} {task[2]:.0f} s" for task in tasks)
        print(f"{'PASS' if passed else 'FAIL'}  {name:<{width}}  {details}")
    if failed:
        print(f"formal failed: {' '.join(failed)}, logs in {build}")
        return 1
    print(f"formal passed: {len(by_proof)} proofs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
