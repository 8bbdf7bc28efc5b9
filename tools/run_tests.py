#!/usr/bin/env python3
# =============================================================================
# run_tests.py  Build and run the test lists in either simulator
# =============================================================================

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

SIMULATORS = ("verilator", "poppy")

# Verilator options. The runner calls make itself, so that every build and
# test shares one pool of job slots. Functions are split so that no C++
# function holds a whole engine, and files are not grouped, because the
# compiler's time grows faster than the size of a file.
VERILATOR_BUILD = [
    "verilator", "--cc", "--exe", "--timing", "--assert", "-Wall", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "20000", "--output-split-cfuncs", "5000", "--output-groups", "0",
]

# C++ optimization of the generated code per testbench, chosen from build
# plus run time; constructors and initial blocks run once and stay at -O0.
# The engine tests are short, so the engine testbench saves more in its
# build at -O1 than its tests lose.
COMPILE_OPT = {
    "tb_engine": "-O1",
}
COMPILE_OPT_DEFAULT = "-O2"
# Line coverage also records if, else, case and ?: branches; user coverage
# counts the cover properties. Coverage builds compile without optimization,
# which suits the short unit tests. The top-level, selection and node-plane
# coverage tests run seven to ten times longer at -O0 than at -O1, far more
# than the build saves, so those testbenches are built at -O1.
VERILATOR_COVERAGE = ["--coverage-line", "--coverage-user"]
COVERAGE_UNOPTIMIZED = ["-CFLAGS", "-O0"]
COVERAGE_OPT = {
    "tb_top": "-O1",
    "tb_select": "-O1",
    "tb_nodeplane": "-O1",
}
# The CI test step builds each testbench once with the counters and the test
# optimization of COMPILE_OPT, so that its own runs give the coverage data and
# no testbench is built a second time for the coverage report.

# Verilator cannot split a coroutine, and a testbench process that waits on
# clock edges becomes one, with every task it calls inlined. The engine
# testbench's test sequence is a single function of about 180,000 lines, which
# takes the compiler six minutes at -O1 and half a minute at -O0, and the PE
# testbench's of 29,000 lines 52 s at -O2 and 8 s at -O0. A generated file
# that holds such a function is therefore compiled with OPT_SLOW.
LONG_COROUTINE_LINES = 5000

# The generated C++ is compiled through ccache when it is installed. Paths in
# the tree are hashed relative to the object folder, which lies at the same
# depth in a mutant's copy of the tree, so the copy's unchanged files reuse
# the objects of the plain build. The generated headers and precompiled
# header are written just before their users compile, so the cache judges
# them by content and not by time stamp.
OBJECT_CACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"

# Verilator's own main takes one seed for both the initial values and $urandom,
# so the runner links a main of its own that can construct the model from
# another seed (+init_seed+N).
VERILATOR_MAIN = "tools/verilator_main.cpp"


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="verilator", choices=SIMULATORS)
    parser.add_argument("--suite", default="")
    parser.add_argument("--test", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=300.0)
    parser.add_argument("--root", default=".")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--counters", action="store_true",
                        help="build with coverage counters at the test optimization, into build/counters")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every test, such as +STOP_AT_ERROR")
    parser.add_argument("--summary", default="")
    parser.add_argument("--build-root", default="")
    parser.add_argument("--select", default="")
    parser.add_argument("--list", default="")
    parser.add_argument("--object-cache", default="")
    parser.add_argument("--prune", action="store_true",
                        help="delete each build's objects and executable after its last test")
    parser.add_argument("--dry-run", action="store_true",
                        help="print the builds and tests that would run, and run nothing")
    parser.add_argument("--init-seed", type=int, default=None,
                        help="seed of every test's random initial state (default: the test's seed)")
    return parser.parse_args()


# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------

class Test:
    def __init__(self, suite, fields, where):
        if len(fields) < 5:
            sys.exit(f"{where}: expected name, top, file list, C sources and seed")
        self.suite = suite
        self.name, self.top, self.filelist, csources, seed = fields[:5]
        self.plusargs, self.limit = test_limit(fields[5:], where)
        self.csources = [] if csources == "-" else csources.split(",")
        if not seed.isdigit() or int(seed) == 0:
            sys.exit(f"{where}: seed must be a positive integer")
        self.seed = int(seed)
        self.init_seed = self.seed
        bad = [arg for arg in self.plusargs if not arg.startswith("+")]
        if bad:
            sys.exit(f"{where}: extra fields must be plusargs: {' '.join(bad)}")
        self.extra_plusargs = []
        self.build = None
        self.status = "NOT RUN"
        self.seconds = 0.0
        self.cpu_seconds = 0.0
        self.log = ""

    def key(self):
        return (self.top, self.filelist, tuple(self.csources))


def test_limit(extra, where):
    """Plusargs and the wall-clock limit of a "timeout=seconds" field, if any.

    A long test keeps its own limit in its list line, with the reason in a
    comment, and the runner applies the larger of it and --timeout.
    """
    plusargs = [arg for arg in extra if not arg.startswith("timeout=")]
    limits = [arg.split("=", 1)[1] for arg in extra if arg.startswith("timeout=")]
    if len(limits) > 1 or any(not limit.isdigit() or int(limit) == 0 for limit in limits):
        sys.exit(f"{where}: timeout= takes one positive number of seconds")
    return plusargs, float(limits[0]) if limits else 0.0


def read_list(path):
    lines = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if fields:
            lines.append((f"{path}:{number}", fields))
    return lines


def load_tests(root, suite, test_name, select="", list_file=""):
    tests_dir = root / "dv" / "tests"
    if list_file:
        lists = [root / list_file]
        if not lists[0].exists():
            sys.exit(f"no test list {lists[0]}")
    elif suite:
        lists = [tests_dir / f"{suite}.list"]
        if not lists[0].exists():
            sys.exit(f"no test list {lists[0]}")
    else:
        lists = sorted(p for p in tests_dir.glob("*.list") if p.name != "known_fail.list")
    tests = []
    for path in lists:
        for where, fields in read_list(path):
            tests.append(Test(path.stem, fields, where))
    names = [t.name for t in tests]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    if duplicates:
        sys.exit(f"duplicate test names: {' '.join(duplicates)}")
    if test_name:
        tests = [t for t in tests if t.name == test_name]
    if select:
        chosen = [fields[0] for _, fields in read_list(root / select)]
        listed = {fields[0] for path in tests_dir.glob("*.list") if path.name != "known_fail.list"
                  for _, fields in read_list(path)}
        unknown = sorted(set(chosen) - listed)
        if unknown:
            sys.exit(f"{select} names tests in no list: {' '.join(unknown)}")
        tests = [t for t in tests if t.name in chosen]
    if not tests:
        sys.exit("no tests selected")
    known_path = tests_dir / "known_fail.list"
    known = set()
    if known_path.exists():
        known = {fields[0] for _, fields in read_list(known_path)}
    return tests, known


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

def flatten(root, filelist, seen=None):
    """Source files of a file list, following -f lines."""
    seen = seen if seen is not None else set()
    path = root / filelist
    if path in seen:
        return []
    seen.add(path)
    if not path.exists():
        raise FileNotFoundError(f"missing file list {filelist}")
    files = []
    words = path.read_text().split("\n")
    for line in words:
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            files += flatten(root, line[3:].strip(), seen)
        elif not line.startswith(("-", "+")):
            files.append(line)
    return files


def design_modules(root, filelist):
    """Modules defined under rtl/, which start from random values in two-state runs."""
    modules = []
    for name in flatten(root, filelist):
        if name.startswith("rtl/") and (root / name).exists():
            modules += re.findall(r"^\s*module\s+(?:automatic\s+)?(\w+)",
                                  (root / name).read_text(), re.M)
    return modules


def longest_coroutine(path):
    """Lines of the longest coroutine defined in a generated C++ file."""
    longest = 0
    start = None
    try:
        with open(path, errors="replace") as source:
            for number, line in enumerate(source):
                if line.startswith("VlCoroutine ") and line.rstrip().endswith("{"):
                    start = number
                elif start is not None and line.startswith("}"):
                    longest = max(longest, number - start)
                    start = None
    except FileNotFoundError:
        return 0
    return longest


def flatten_quiet(root, filelist):
    try:
        return flatten(root, filelist)
    except FileNotFoundError:
        return []


# -----------------------------------------------------------------------------
# Job slots
# -----------------------------------------------------------------------------

class Slots:
    """Job slots shared by the builds, their make children and the test runs.

    The slots are bytes in a named pipe that make reads as its job server, so
    the compile jobs of every build and the test runs together never exceed
    --jobs. Each build or test holds one slot while it runs, which is also the
    slot that make counts as its own.
    """

    def __init__(self, folder, count):
        folder.mkdir(parents=True, exist_ok=True)
        self.path = folder / f"jobserver.{os.getpid()}"
        if self.path.exists():
            self.path.unlink()
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        self.count = count
        os.write(self.fd, b"+" * count)

    def acquire(self):
        return os.read(self.fd, 1)

    def release(self, token):
        os.write(self.fd, token)

    def environment(self):
        environment = dict(os.environ)
        environment["MAKEFLAGS"] = f" -j{self.count} --jobserver-auth=fifo:{self.path}"
        environment.pop("MAKELEVEL", None)
        environment.pop("MFLAGS", None)
        return environment

    def close(self):
        os.close(self.fd)
        self.path.unlink(missing_ok=True)


def run_counted(command, cwd, log, environment):
    """Exit code and CPU seconds (user and system) of a command and its children."""
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               env=environment)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


# -----------------------------------------------------------------------------
# Counter builds
# -----------------------------------------------------------------------------

def counter_options(build):
    """Verilator options of a counter build, which keeps the test optimization."""
    if not build.counters or build.coverage:
        return []
    return list(VERILATOR_COVERAGE)


def counter_root(build_base, args):
    return build_base / "counters" if args.counters and args.sim == "verilator" else None


def add_plusargs(tests, plusargs):
    bad = [arg for arg in plusargs if not arg.startswith("+")]
    if bad:
        sys.exit(f"--plusarg takes plusargs only: {' '.join(bad)}")
    for test in tests:
        test.extra_plusargs = list(plusargs)


def clear_counter_data(folder):
    """Coverage data of an earlier run would be merged with this one's."""
    for data in folder.glob("*.dat"):
        data.unlink()


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

class Build:
    def __init__(self, root, sim, key, folder, coverage, cache=None, counters=False):
        self.root = root
        self.cache = cache
        self.sim = sim
        self.top, self.filelist, self.csources = key
        self.folder = folder
        self.coverage = coverage
        self.counters = counters
        self.ok = False
        self.seconds = 0.0
        self.cpu_seconds = 0.0
        self.log = folder / "build.log"
        self.pending = 0

    def prune(self):
        """Keeps the logs and coverage data, which is all a finished build leaves to read."""
        for name in ("obj", "c", "cache"):
            shutil.rmtree(self.folder / name, ignore_errors=True)
        (self.folder / "sim").unlink(missing_ok=True)

    def c_includes(self):
        return sorted({str(Path(c).parent) for c in self.csources})

    def opt(self):
        if self.coverage and self.top in COVERAGE_OPT:
            return COVERAGE_OPT[self.top]
        return COMPILE_OPT.get(self.top, COMPILE_OPT_DEFAULT)

    def commands(self, threads):
        waivers = ["rtl/lint_waivers.vlt"] if (self.root / "rtl/lint_waivers.vlt").exists() else []
        if self.sim == "verilator":
            obj = self.folder / "obj"
            command = list(VERILATOR_BUILD)
            if self.coverage:
                command += VERILATOR_COVERAGE
                if self.top not in COVERAGE_OPT:
                    command += COVERAGE_UNOPTIMIZED
            command += counter_options(self)
            for include in self.c_includes():
                command += ["-CFLAGS", f"-I{self.root.resolve() / include}"]
            sources = [str(self.c_object(c)) if c.endswith(".c") else c for c in self.csources]
            command += ["-CFLAGS", f"-DSIM_TOP=V{self.top}", VERILATOR_MAIN]
            command += waivers + ["-f", self.filelist, *sources,
                                  "--top-module", self.top,
                                  "-Mdir", str(obj), "-o", "../sim"]
            make = ["make", "-C", str(obj), "-f", f"V{self.top}.mk",
                    f"OPT_FAST={self.opt()}", "OPT_SLOW=-O0", "OPT_GLOBAL=-O2"]
            if self.cache:
                make.append("OBJCACHE=ccache")
            return [command, make]
        command = ["poppy", "sim", "--lint-only", "--cache", str(self.folder / "cache"),
                   "--build-threads", str(threads), "-f", self.filelist, *self.csources,
                   "--top", self.top]
        for include in self.c_includes():
            command += ["--c-include", include]
        return [command]

    def class_lists(self):
        """Make arguments that move files holding a long coroutine to the slow list."""
        obj = self.folder / "obj"
        lists = {"VM_CLASSES_FAST": [], "VM_CLASSES_SLOW": []}
        current = None
        for line in (obj / f"V{self.top}_classes.mk").read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[1] == "+=":
                current = lists.get(words[0])
            elif not line.startswith("  "):
                current = None
            elif current is not None:
                current += [w for w in words if w != "\\"]
        slow = [name for name in lists["VM_CLASSES_FAST"] if longest_coroutine(obj / f"{name}.cpp")
                >= LONG_COROUTINE_LINES]
        if not slow:
            return []
        fast = [name for name in lists["VM_CLASSES_FAST"] if name not in slow]
        return [f"VM_CLASSES_FAST={' '.join(fast)}",
                f"VM_CLASSES_SLOW={' '.join(lists['VM_CLASSES_SLOW'] + slow)}"]

    def c_object(self, source):
        return self.folder / "c" / (Path(source).stem + ".o")

    def c_commands(self):
        """Verilator compiles .c files as C++, so they are compiled here as C."""
        if self.sim != "verilator":
            return []
        include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], text=True,
                                 capture_output=True).stdout.strip() + "/include/vltstd"
        return [["cc", "-O2", "-fPIC", f"-I{include}",
                 *[f"-I{self.root / d}" for d in self.c_includes()],
                 "-c", source, "-o", str(self.c_object(source))]
                for source in self.csources if source.endswith(".c")]

    def environment(self, slots):
        environment = slots.environment()
        if self.cache:
            environment.update(CCACHE_DIR=str(self.cache), CCACHE_BASEDIR=str(self.root.resolve()),
                               CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS=OBJECT_CACHE_SLOPPINESS)
        return environment

    def run(self, threads, slots):
        self.folder.mkdir(parents=True, exist_ok=True)
        (self.folder / "c").mkdir(exist_ok=True)
        start = time.time()
        token = slots.acquire()
        try:
            flatten(self.root, self.filelist)
            commands = self.c_commands() + self.commands(threads)
            with open(self.log, "w") as log:
                for command in commands:
                    if self.sim == "verilator" and command[0] == "make":
                        command = command + self.class_lists()
                    log.write(" ".join(command) + "\n")
                    log.flush()
                    code, cpu = run_counted(command, self.root, log, self.environment(slots))
                    self.cpu_seconds += cpu
                    if code != 0:
                        break
            self.ok = code == 0
        except (FileNotFoundError, OSError) as error:
            self.log.write_text(f"{error}\n")
            self.ok = False
        finally:
            slots.release(token)
        self.seconds = time.time() - start
        return self


# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------

def set_init_seed(tests, seed):
    """Gives every test one seed for its random initial state; its stimulus keeps its own."""
    if seed is None:
        return
    if seed <= 0:
        sys.exit("--init-seed must be a positive integer")
    for test in tests:
        test.init_seed = seed
    print(f"random initial state from seed {seed} in every test", flush=True)


def test_command(test, build):
    if build.sim == "verilator":
        command = [str((build.folder / "sim").resolve()),
                   "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
        if test.init_seed != test.seed:
            command.append(f"+init_seed+{test.init_seed}")
        if build.coverage or build.counters:
            coverage_file = build.folder / f"{test.name}.dat"
            command.append(f"+verilator+coverage+file+{coverage_file.resolve()}")
        return command + test.plusargs + test.extra_plusargs
    command = ["poppy", "sim", "--cache", str(build.folder / "cache"),
               "-f", build.filelist, *build.csources, "--top", build.top,
               "--seed", str(test.seed)]
    modules = design_modules(build.root, build.filelist)
    if modules:
        command.append(f"--two-state=random:{test.init_seed}")
    for module in modules:
        command += ["--two-state-module", module]
    for include in build.c_includes():
        command += ["--c-include", include]
    return command + test.plusargs + test.extra_plusargs


def run_test(test, timeout, slots):
    build = test.build
    test.log = str(build.folder / f"{test.name}.log")
    if not build.ok:
        test.status = "NOBUILD"
        return test
    command = test_command(test, build)
    token = slots.acquire()
    try:
        run_process(test, command, build, max(timeout, test.limit))
    finally:
        slots.release(token)
    return test


def run_process(test, command, build, timeout):
    start = time.time()
    with open(test.log, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=build.root, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        code, test.cpu_seconds = wait_counted(process, timeout)
    test.seconds = time.time() - start
    text = Path(test.log).read_text(errors="replace")
    if code is None:
        test.status = "TIMEOUT"
    elif code != 0 or "TEST PASSED" not in text or "TEST FAILED" in text:
        test.status = "FAIL"
    else:
        test.status = "PASS"


def wait_counted(process, timeout):
    """Exit code (None after a time-out) and CPU seconds of a process and its children."""
    deadline = time.time() + timeout
    code = None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if time.time() > deadline:
            # The simulator may have children of its own, so end its whole group
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            break
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    return code, usage.ru_utime + usage.ru_stime


def dry_run(tests, known, coverage):
    """Prints one line per test, grouped by build, and the counts."""
    builds = {}
    for test in tests:
        builds.setdefault(test.key(), []).append(test)
    kind = "coverage build" if coverage else "build"
    for (top, filelist, _), members in builds.items():
        print(f"{kind} {top} {filelist}: {len(members)} tests")
        for test in members:
            mark = "  (known failure)" if test.name in known else ""
            if test.limit:
                mark += f"  (limit {test.limit:.0f} s)"
            print(f"  {test.name:36} {test.suite:10} seed {test.seed:<4} "
                  f"{' '.join(test.plusargs)}{mark}")
    print(f"{len(tests)} tests in {len(builds)} builds")
    return 0


def main():
    args = parse_args()
    root = Path(args.root).resolve()
    tests, known = load_tests(root, args.suite, args.test, args.select, args.list)
    set_init_seed(tests, args.init_seed)
    if args.dry_run:
        return dry_run(tests, known, args.coverage)
    add_plusargs(tests, args.plusarg)
    build_base = Path(args.build_root).resolve() if args.build_root else root / "build"
    build_root = counter_root(build_base, args) or build_base / ("coverage" if args.coverage else args.sim)
    cache = None
    if args.sim == "verilator" and shutil.which("ccache"):
        cache = Path(args.object_cache).resolve() if args.object_cache else build_base / "ccache"

    # One build for every distinct top, file list and C sources
    builds = {}
    folders = set()
    for test in tests:
        if test.key() not in builds:
            folder = build_root / test.top
            if folder in folders:
                digest = hashlib.sha1(repr(test.key()).encode()).hexdigest()[:8]
                folder = build_root / f"{test.top}-{digest}"
            folders.add(folder)
            builds[test.key()] = Build(root, args.sim, test.key(), folder, args.coverage, cache,
                                       counter_root(build_base, args) is not None)
            if builds[test.key()].counters:
                clear_counter_data(folder)
        test.build = builds[test.key()]
        test.build.pending += 1

    # The largest builds start first, and each build's tests are queued as soon
    # as it is done, so small testbenches run while the top level compiles.
    # Verilator builds share the job slots through make; the team simulator's
    # builds divide the threads among themselves.
    threads = max(1, args.jobs // len(builds))
    order = sorted(builds.values(), key=lambda b: len(flatten_quiet(root, b.filelist)),
                   reverse=True)
    slots = Slots(build_root, args.jobs)
    try:
        with concurrent.futures.ThreadPoolExecutor(args.jobs + len(builds)) as pool:
            runs = []
            for build in concurrent.futures.as_completed(
                    [pool.submit(lambda b: b.run(threads, slots), b) for b in order]):
                build = build.result()
                state = "built" if build.ok else "BUILD FAILED"
                print(f"{state:12} {build.top:28} {build.seconds:6.1f} s  "
                      f"{build.cpu_seconds:7.1f} s CPU  {os.path.relpath(build.log)}", flush=True)
                runs += [pool.submit(run_test, t, args.timeout, slots)
                         for t in tests if t.build is build]
            for run in concurrent.futures.as_completed(runs):
                test = run.result()
                print(f"{test.status:12} {test.name:28} {test.seconds:6.1f} s  "
                      f"{test.cpu_seconds:7.1f} s CPU", flush=True)
                test.build.pending -= 1
                if args.prune and test.build.pending == 0:
                    test.build.prune()
    finally:
        slots.close()

    # Summary; a known failure that passes is shown as XPASS so its entry can go
    failures = 0
    rows = []
    for test in tests:
        status = test.status
        if test.name in known:
            status = "KNOWN-FAIL" if status != "PASS" else "XPASS"
        elif status != "PASS":
            failures += 1
        rows.append((test.suite, test.name, args.sim, str(test.seed), status,
                     f"{test.seconds:.1f}", f"{test.cpu_seconds:.1f}",
                     os.path.relpath(test.log) if test.log else "-"))
    header = ("suite", "test", "simulator", "seed", "status", "seconds", "cpu_s", "log")
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip() for r in [header] + rows]
    passed_known = sum(1 for row in rows if row[4] == "XPASS")
    lines.append(f"{len(tests)} tests, {failures} failed, {passed_known} known failures passed")
    build_cpu = sum(build.cpu_seconds for build in builds.values())
    test_cpu = sum(test.cpu_seconds for test in tests)
    lines.append(f"CPU time: builds {build_cpu:.0f} s, tests {test_cpu:.0f} s")
    summary = "\n".join(lines) + "\n"
    print(summary, end="")
    summary_path = Path(args.summary) if args.summary else build_base / "test_summary.txt"
    summary_path.parent.mkdir(parents=True, exist_ok=True)
    summary_path.write_text(summary)
    (build_root / "test_summary.txt").write_text(summary)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
