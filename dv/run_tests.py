#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run listed simulations and checks in one pool
# ============================================================================
"""Runs the rows of test lists and writes one result line per run.

A row is `name top filelists seeds [dut=MODULE] [timeout=S] [post=SCRIPT]
[+plusarg ...]`, where filelists and seeds are comma-separated. A row with
post=SCRIPT gets `+disc_dump=FILE`, a file of its own beside its log, and
passes only when `SCRIPT CASE FILE` also exits 0 after the simulation. A row whose top is `-` is a
shell check: the rest of the line is the command, and exit 0 passes. A last
word `timeout=S` of a shell check sets its limit (600 s unless given).

The simulator command comes from the environment, so this script names no
tool: SBG_SIM is a template with {files}, {top}, {seed}, {init} and {args},
and SBG_INIT one with {seed} and {dut} for a random start state.

With one list the script runs that list. With `--stage` options it runs
several lists, and whole commands given by `--task`, in one pool, so that no
stage waits for another. The longest runs start first, by the time each took
when last recorded in the `--times` file, or else by its time limit.
"""

import argparse
import os
import pathlib
import shlex
import signal
import subprocess
import sys
import threading
import time

PASS_MARK = "TEST PASSED"


# ----------------------------------------------------------------------------
# Lists
# ----------------------------------------------------------------------------

def parse_list(path, only):
    rows = []
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        name = words[0]
        if only and not any(name.startswith(prefix) for prefix in only):
            continue
        if words[1] == "-":
            timeout = 600
            if words[-1].startswith("timeout="):
                timeout = int(words.pop()[8:])
            rows.append({"name": name, "shell": " ".join(words[2:]), "seed": None,
                         "timeout": timeout})
            continue
        row = {"name": name, "top": words[1], "files": words[2].split(","),
               "dut": None, "timeout": 600, "args": [], "post": None}
        for word in words[4:]:
            if word.startswith("dut="):
                row["dut"] = word[4:]
            elif word.startswith("timeout="):
                row["timeout"] = int(word[8:])
            elif word.startswith("post="):
                row["post"] = word[5:]
            else:
                row["args"].append(word)
        for seed in words[3].split(","):
            rows.append(dict(row, seed=int(seed)))
    return rows


def command_for(row, sim=None, init=None):
    if "shell" in row:
        return row["shell"]
    sim = os.environ["SBG_SIM"] if sim is None else sim
    init_template = os.environ.get("SBG_INIT", "") if init is None else init
    files = " ".join(f"-f {shlex.quote(f)}" for f in row["files"])
    start = ""
    if row["dut"] and init_template:
        start = init_template.format(seed=row["seed"], dut=row["dut"])
    return sim.format(files=files, top=row["top"], seed=row["seed"],
                      init=start, args=" ".join(row["args"]))


def label_of(row):
    return row["name"] if row["seed"] is None else f"{row['name']}.s{row['seed']}"


def read_known():
    known = set()
    known_path = pathlib.Path("dv/lists/known_issues.txt")
    if known_path.exists():
        for raw in known_path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if words:
                known.add(words[0])
    return known


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

def execute(command, timeout, log, pass_mark):
    """Runs a shell command into its log and returns the reason it failed."""
    # The command leads a process group of its own, so that a time-out ends the
    # simulator or solver below the shell as well as the shell.
    proc = subprocess.Popen(command, shell=True, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace",
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
        if code != 0:
            reason = f"exit {code}"
        elif pass_mark and pass_mark not in output:
            reason = "no pass line"
        else:
            reason = ""
    except subprocess.TimeoutExpired:
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        output, _ = proc.communicate()
        reason = f"timeout after {timeout} s"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(output or "")
    return reason


def run(row, logdir, sim=None, init=None):
    label = label_of(row)
    log = logdir / f"{label}.log"
    start = time.monotonic()
    try:
        command = command_for(row, sim, init)
    except KeyError as missing:
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text(f"environment variable {missing} is not set\n")
        return label, f"no {missing} in the environment", 0.0
    if row.get("post"):
        dump = logdir / f"{label}.disc"
        dump.unlink(missing_ok=True)
        command += f" +disc_dump={shlex.quote(str(dump))}"
    reason = execute(command, row["timeout"], log, "" if "shell" in row else PASS_MARK)
    if not reason and row.get("post"):
        reason = post_check(row, dump, log)
    return label, reason, time.monotonic() - start


def post_check(row, dump, log):
    """Runs the row's check on the file its simulation left, after its log."""
    case = next((a[6:] for a in row["args"] if a.startswith("+case=")), None)
    if case is None:
        return "post check without +case"
    check = log.with_suffix(".post.log")
    command = " ".join(shlex.quote(word) for word in (sys.executable, row["post"], case, str(dump)))
    reason = execute(command, row["timeout"], check, "")
    with log.open("a") as out:
        out.write(check.read_text() if check.exists() else "")
    return f"post check: {reason}, log {check}" if reason else ""


# ----------------------------------------------------------------------------
# Stages and tasks
# ----------------------------------------------------------------------------

class Stage:
    """The rows of one list, written to one result file."""

    def __init__(self, spec, out):
        fields = dict(word.split("=", 1) for word in shlex.split(spec))
        self.list = fields["list"]
        self.out = pathlib.Path(fields.get("out", out))
        self.stem = pathlib.Path(self.list).stem
        self.only = [p for p in fields.get("only", "").split(",") if p]
        self.skip = [p for p in fields.get("skip", "").split(",") if p]
        self.sim_variable = fields.get("sim")
        self.init = "" if self.sim_variable else None
        self.build = fields.get("build")
        self.build_slots = int(fields.get("build_slots", "1"))
        self.name = fields.get("name", self.stem)
        self.rows = [row for row in parse_list(self.list, self.only)
                     if not any(row["name"].startswith(p) for p in self.skip)]
        self.lines = []
        self.failed = 0
        self.unexpected = 0


class Task:
    def __init__(self, key, weight, slots, action, after=None):
        self.key = key
        self.weight = weight
        self.slots = slots
        self.action = action
        self.after = after
        self.reason = None


def read_times(path):
    times = {}
    if path and pathlib.Path(path).exists():
        for raw in pathlib.Path(path).read_text().splitlines():
            words = raw.split()
            if len(words) == 2:
                try:
                    times[words[0]] = float(words[1])
                except ValueError:
                    pass
    return times


def write_times(path, times):
    if not path:
        return
    merged = read_times(path)
    merged.update(times)
    target = pathlib.Path(path)
    target.parent.mkdir(parents=True, exist_ok=True)
    partial = target.with_name(f"{target.name}.{os.getpid()}")
    partial.write_text(
        "".join(f"{key} {seconds:.0f}\n" for key, seconds in sorted(merged.items())))
    partial.replace(target)


def pool(tasks, jobs):
    """Starts the heaviest ready task that fits the free slots, until none is left."""
    lock = threading.Condition()
    waiting = sorted(tasks, key=lambda task: -task.weight)
    free = [jobs]
    running = [0]

    def worker(task):
        try:
            task.action(task)
        except Exception as error:  # noqa: BLE001
            print(f"FAIL {task.key} (runner error: {error})", flush=True)
            if task.reason is None:
                task.reason = f"runner error: {error}"
        with lock:
            free[0] += task.slots
            running[0] -= 1
            lock.notify_all()

    with lock:
        while waiting or running[0]:
            started = False
            for task in waiting:
                if task.after is not None and task.after.reason is None:
                    continue
                if min(task.slots, jobs) > free[0]:
                    continue
                waiting.remove(task)
                free[0] -= min(task.slots, jobs)
                task.slots = min(task.slots, jobs)
                running[0] += 1
                threading.Thread(target=worker, args=(task,), daemon=True).start()
                started = True
                break
            if not started:
                lock.wait()


def run_stages(options):
    stages = [Stage(spec, options.out) for spec in options.stage]
    times = read_times(options.times)
    known = read_known()
    record_lock = threading.Lock()
    tasks = []

    # builds that rows of a stage wait for, one per top
    builds = {}
    for stage in stages:
        if not stage.build:
            continue
        for row in stage.rows:
            top = row.get("top")
            if top and top not in builds:
                log = pathlib.Path(options.out) / "builds" / f"{top}.log"

                def build_action(task, top=top, log=log):
                    start = time.monotonic()
                    reason = execute(task.command, options.build_timeout, log, "")
                    task.reason = f"build failed, log {log}" if reason else ""
                    with record_lock:
                        times[task.key] = time.monotonic() - start
                    print(f"{'FAIL' if reason else 'PASS'} build {top} "
                          f"({reason or 'done'}, log {log})", flush=True)

                key = f"build:{top}"
                builds[top] = Task(key, 0.0, stage.build_slots, build_action)
                builds[top].command = stage.build.replace("{top}", top)
                builds[top].dependents = 0
                tasks.append(builds[top])
            if top:
                builds[top].dependents += 1

    # The build that most rows wait for starts first, with one slot for every
    # eight of its rows. Another build is weighed as its own time (600 s if
    # none is recorded) added to that of its longest row.
    largest = max(builds.values(), key=lambda build: build.dependents, default=None)
    for top, build in builds.items():
        build.slots = max(1, min(build.slots, (build.dependents + 7) // 8))
        build.command = build.command.replace("{slots}", str(build.slots))
        build.weight = float("inf") if build is largest else 0.0

    # list rows
    for stage in stages:
        logdir = stage.out / stage.stem
        logdir.mkdir(parents=True, exist_ok=True)
        for row in stage.rows:
            key = f"{stage.name}:{label_of(row)}"
            after = builds.get(row.get("top")) if stage.build else None

            def row_action(task, stage=stage, row=row, logdir=logdir, key=key):
                label = label_of(row)
                sim = os.environ.get(stage.sim_variable) if stage.sim_variable else None
                if task.after is not None and task.after.reason:
                    reason, seconds = task.after.reason, 0.0
                elif stage.sim_variable and sim is None:
                    reason, seconds = f"no {stage.sim_variable} in the environment", 0.0
                else:
                    try:
                        label, reason, seconds = run(row, logdir, sim, stage.init)
                    except Exception as error:  # noqa: BLE001
                        reason, seconds = f"runner error: {error}", 0.0
                with record_lock:
                    if reason:
                        stage.failed += 1
                        if label.split(".s")[0] not in known:
                            stage.unexpected += 1
                        line = f"FAIL {label} ({reason}, log {logdir / (label + '.log')})"
                    else:
                        times[key] = seconds
                        line = f"PASS {label} ({seconds:.0f} s)"
                    stage.lines.append(line)
                    print(line, flush=True)

            tasks.append(Task(key, times.get(key, row["timeout"]), 1, row_action, after))

    for task in tasks:
        if task.after is not None and task.after is not largest:
            own = times.get(task.after.key, 600.0)
            task.after.weight = max(task.after.weight, own + task.weight)

    # whole commands, each writing its own results
    whole = []
    for spec in options.task:
        fields = dict(word.split("=", 1) for word in shlex.split(spec))
        name = fields["name"]
        key = f"task:{name}"
        log = pathlib.Path(options.out) / "tasks" / f"{name}.log"

        def task_action(task, fields=fields, name=name, log=log, key=key):
            start = time.monotonic()
            reason = execute(fields["command"], int(fields.get("timeout", "3600")), log, "")
            task.reason = reason
            with record_lock:
                times[key] = time.monotonic() - start
            print(f"{'FAIL' if reason else 'PASS'} {name} ({reason or 'done'}, log {log})",
                  flush=True)

        task = Task(key, times.get(key, float(fields.get("weight", "600"))),
                    int(fields.get("slots", "1")), task_action)
        tasks.append(task)
        whole.append(task)

    for stage in stages:
        if not stage.rows:
            stage.lines.append(f"FAIL {stage.stem}: no test selected")
            stage.failed += 1
            stage.unexpected += 1

    pool(tasks, options.jobs)
    write_times(options.times, times)

    # result files as a run of each list alone writes them
    status = 0
    for stage in stages:
        stage.out.mkdir(parents=True, exist_ok=True)
        pathlib.Path(stage.out, f"{stage.stem}.txt").write_text(
            "\n".join(sorted(stage.lines)) + "\n")
        prefix = f"{stage.name}: " if len(stages) > 1 else ""
        print(f"{prefix}{len(stage.rows) - stage.failed} passed, {stage.failed} failed")
        status |= stage.unexpected > 0
    status |= any(task.reason for task in whole)
    sys.exit(1 if status else 0)


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("testlist", nargs="?")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default="build/results")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--skip", nargs="*", default=[])
    parser.add_argument("--stage", action="append", default=[],
                        help="'list=L [out=D] [only=P,..] [skip=P,..] [sim=VAR] "
                             "[build=CMD] [build_slots=N] [name=N]'")
    parser.add_argument("--task", action="append", default=[],
                        help="'name=N command=CMD [slots=N] [weight=S] [timeout=S]'")
    parser.add_argument("--times", help="file of each run's last time, read and rewritten")
    parser.add_argument("--build-timeout", type=int, default=3600)
    options = parser.parse_args()

    if options.testlist:
        spec = f"list={shlex.quote(options.testlist)}"
        if options.only:
            spec += " only=" + shlex.quote(",".join(options.only))
        if options.skip:
            spec += " skip=" + shlex.quote(",".join(options.skip))
        options.stage.insert(0, spec)
    if not options.stage and not options.task:
        parser.error("no list, stage or task given")
    run_stages(options)


if __name__ == "__main__":
    main()
