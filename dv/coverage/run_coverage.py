#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
VARIANTS = ("V4", "V6")
COVER_FILES = ("dv/tb/tb_coverage.sv", "dv/coverage/pac_cover_points.sv")
UNIT_COVER_FILE = "dv/coverage/pac_cover_points.sv"
TOP_LEVEL_TOPS = ("tb_top", "tb_top_reduced")


class Failure(Exception):
    pass


def environment(name):
    value = os.environ.get(name)
    if not value:
        raise Failure(f"{name} is not set; run this through 'make coverage'")
    return value


def fill(template, **fields):
    for name, value in fields.items():
        template = template.replace(f"@{name}@", str(value))
    leftover = re.search(r"@[A-Z]+@", template)
    if leftover:
        raise Failure(f"template field {leftover.group(0)} left unfilled in: {template}")
    return template


# TEST LIST
def read_test_list(path):
    tests = {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 6:
            raise Failure(f"{path}:{number}: expected name, top, file list, variant, seed and start")
        name, top, files, variant, seed, start = fields[:6]
        if variant not in VARIANTS:
            raise Failure(f"{path}:{number}: variant must be V4 or V6")
        if name in tests:
            raise Failure(f"{path}:{number}: test {name} listed twice")
        tests[name] = dict(name=name, top=top, files=files, variant=variant, seed=seed, start=start,
                           plusargs=fields[6:])
    return tests


def read_names(path):
    names = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        if len(line.split()) != 1:
            raise Failure(f"{path}:{number}: one test name per line expected")
        names.append(line)
    return names


def read_known_failing(path):
    names = set()
    if not Path(path).exists():
        raise Failure(f"missing known-issue list {path}")
    for raw in Path(path).read_text().splitlines():
        if raw.strip() and not raw.lstrip().startswith("#"):
            names.add(raw.split()[0])
    return names


# EXCLUSIONS
def read_exclusions(path):
    scopes = []
    points = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        scope = re.fullmatch(r"files\s+(\S+)\s+(\S.*)", raw.strip())
        point = re.fullmatch(r'point\s+(\S+)\s+"([^"]+)"\s+((?:line|branch)(?::[a-z_]+)?)\s+(\S.*)', raw.strip())
        if scope:
            scopes.append(dict(pattern=scope.group(1), reason=scope.group(2), where=where, used=0))
        elif point:
            points.append(dict(file=point.group(1), text=point.group(2), kind=point.group(3), reason=point.group(4),
                               where=where, used=0))
        else:
            raise Failure(f"{where}: expected 'files PATTERN REASON' or 'point FILE \"TEXT\" KIND REASON'")
    return scopes, points


def write_config(scopes, path):
    lines = ["`verilator_config"]
    for scope in scopes:
        lines.append(f'coverage_off -file "{scope["pattern"]}"')
    Path(path).write_text("\n".join(lines) + "\n")


# JOBS
class Runner:
    def __init__(self, jobs):
        self.pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)
        self.lock = threading.Lock()
        self.pending = []

    def submit(self, function, *arguments):
        future = self.pool.submit(function, *arguments)
        with self.lock:
            self.pending.append(future)
        return future

    def wait(self):
        while True:
            with self.lock:
                waiting = [future for future in self.pending if not future.done()]
            if not waiting:
                break
            concurrent.futures.wait(waiting)
        for future in self.pending:
            future.result()
        self.pool.shutdown()


def run_command(command, log, limit):
    """Runs a command in its own process group, which a time-out ends whole. Returns the exit code
    or "timeout", the wall time and the processor time of the command and its children."""
    start = time.time()
    with open(log, "w") as output:
        output.write(f"$ {command}\n")
        output.flush()
        process = subprocess.Popen(["bash", "-c", command], stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(limit, expire)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired.is_set() else process.returncode
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


# COVERAGE DATA
def parse_coverage(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = pattern.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        for required in ("f", "l", "t", "page"):
            if required not in fields:
                raise Failure(f"{path}:{number}: point without '{required}'")
        points[match.group(1)] = (fields, int(match.group(2)))
    if not points:
        raise Failure(f"{path}: no coverage points")
    return points


def source_line(file, line, cache={}):
    if file not in cache:
        try:
            cache[file] = Path(file).read_text(errors="replace").splitlines()
        except OSError:
            cache[file] = []
    lines = cache[file]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def in_scope(file, scopes):
    if not file.startswith("rtl/"):
        return None
    for scope in scopes:
        if fnmatch.fnmatch(file, scope["pattern"]):
            return scope
    return "rtl"


def point_excluded(fields, exclusions):
    for exclusion in exclusions:
        if not fnmatch.fnmatch(fields["f"], exclusion["file"]):
            continue
        kind, _, arm = exclusion["kind"].partition(":")
        if fields["t"] != kind or (arm and fields.get("o") != arm):
            continue
        if exclusion["text"] in source_line(fields["f"], int(fields["l"])):
            return exclusion
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_hits(runs):
    """Tests that hit each cover point, from the data of each run."""
    hits = defaultdict(list)
    for name, data in runs:
        for fields, count in parse_coverage(data).values():
            if fields["t"] == "user" and fields["f"] in COVER_FILES and count > 0:
                if name not in hits[fields.get("o", "")]:
                    hits[fields.get("o", "")].append(name)
    return hits


def measure(variant, data_path, runs, scopes, point_exclusions, plan, report):
    points = parse_coverage(data_path)
    tests_of = cover_hits(runs)
    code = {}
    covers = defaultdict(int)
    cover_seen = {}
    for fields, count in points.values():
        if fields["t"] == "user":
            if fields["f"] in COVER_FILES:
                label = fields.get("o", "")
                covers[label] += count
                cover_seen[label] = fields["f"]
            continue
        if fields["t"] not in ("line", "branch"):
            raise Failure(f"{data_path}: point of unexpected type {fields['t']} in {fields['f']}")
        scope = in_scope(fields["f"], scopes)
        if scope is None:
            continue
        if scope != "rtl":
            scope["used"] += 1
            continue
        # One point per source location, whatever copy of the module reached it: Verilator names a
        # parameterized copy NAME__PARAMETERS, and testbenches set the parameters differently.
        unit = fields["page"].split("/", 1)[-1].split("__", 1)[0]
        key = (fields["f"], fields["l"], fields.get("n", ""), fields["t"], fields.get("o", ""), unit)
        entry = code.setdefault(key, dict(fields=fields, unit=unit, count=0, excluded=None))
        entry["count"] += count

    for entry in code.values():
        entry["excluded"] = point_excluded(entry["fields"], point_exclusions)
        if entry["excluded"]:
            entry["excluded"]["used"] += 1

    problems_early = []
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for entry in code.values():
        if entry["excluded"]:
            continue
        fields = entry["fields"]
        unit = entry["unit"]
        tally = units[unit][fields["t"]]
        tally[1] += 1
        if entry["count"] > 0:
            tally[0] += 1
        else:
            missed.append((fields["f"], int(fields["l"]), fields["t"], fields.get("o", ""), unit))

    # A unit that no build reached leaves no points at all, so every design file with procedural code
    # must show up.
    files_seen = {entry["fields"]["f"] for entry in code.values()}
    for line in Path("rtl/pac_v4.f").read_text().splitlines():
        design_file = line.split("//", 1)[0].strip()
        if design_file.endswith(".sv") and in_scope(design_file, scopes) == "rtl" \
                and re.search(r"\balways", Path(design_file).read_text()) and design_file not in files_seen:
            problems_early.append(f"{variant}: no coverage points from {design_file}")

    total = {"line": [0, 0], "branch": [0, 0]}
    report.append(f"{variant}: {len(code)} line and branch points in rtl/, "
                  f"{sum(1 for entry in code.values() if entry['excluded'])} excluded by point")
    report.append(f"  {'unit':<22} {'line points':>13} {'%':>6}  {'branch points':>13} {'%':>6}")
    for unit in sorted(units):
        line_hit, line_total = units[unit]["line"]
        branch_hit, branch_total = units[unit]["branch"]
        total["line"][0] += line_hit
        total["line"][1] += line_total
        total["branch"][0] += branch_hit
        total["branch"][1] += branch_total
        report.append(f"  {unit:<22} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}  "
                      f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    line_percent = percent(*total["line"])
    branch_percent = percent(*total["branch"])
    report.append(f"  {'total':<22} {total['line'][0]:>6}/{total['line'][1]:<6} {line_percent:6.1f}  "
                  f"{total['branch'][0]:>6}/{total['branch'][1]:<6} {branch_percent:6.1f}")

    problems = problems_early
    if total["line"][1] == 0 or total["branch"][1] == 0:
        problems.append(f"{variant}: no line or branch points of rtl/ in the data")
    if line_percent < LINE_TARGET:
        problems.append(f"{variant}: line coverage {line_percent:.1f}% below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        problems.append(f"{variant}: branch coverage {branch_percent:.1f}% below {BRANCH_TARGET:.0f}%")

    report.append(f"  cover points of the test plan:")
    for label, item in plan:
        if label not in cover_seen:
            report.append(f"    MISSING  {label:<28} {item}")
            problems.append(f"{variant}: cover point {label} not in the data")
        elif covers[label] == 0:
            report.append(f"    NOT HIT  {label:<28} {item}")
            problems.append(f"{variant}: cover point {label} not hit")
        else:
            report.append(f"    hit {covers[label]:>8} {label:<24} {item}")
            report.append(f"      tests: {' '.join(tests_of[label])}")
    for label in sorted(set(cover_seen) - {label for label, _ in plan}):
        problems.append(f"{variant}: cover point {label} in {cover_seen[label]} is not in the plan list")

    report.append(f"  points not hit:")
    for file, line, kind, arm, unit in sorted(missed):
        report.append(f"      {file}:{line} {kind} {arm}  {source_line(file, line)[:90]}")
    return dict(line=line_percent, branch=branch_percent, problems=problems)


def read_plan(path):
    plan = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = raw.split(None, 1)
        if len(fields) != 2:
            raise Failure(f"{path}:{number}: expected a cover point and its plan item")
        plan.append((fields[0], fields[1].strip()))
    return plan


# MAIN
def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage in Verilator.")
    parser.add_argument("--tests", default=os.environ.get("COV_TESTS", "dv/coverage/tests.txt"))
    parser.add_argument("--test-list", default=os.environ.get("TEST_LIST", "dv/tests/tests.txt"))
    parser.add_argument("--known-failing", default=os.environ.get("KNOWN_FAILING", "dv/tests/known_failing.txt"))
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="dv/coverage/cover_points.txt")
    parser.add_argument("--out", default=os.environ.get("COV_DIR", "build/coverage"))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("COV_JOBS", os.cpu_count() or 2)))
    parser.add_argument("--run-timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", 600)))
    parser.add_argument("--build-timeout", type=int, default=int(os.environ.get("COV_BUILD_TIMEOUT", 3600)))
    parser.add_argument("--report-only", action="store_true", help="merge and report the runs already in --out")
    parser.add_argument("--rank", action="store_true", help="also rank the tests of each variant")
    arguments = parser.parse_args()

    build_template = environment("VLT_COV_BUILD")
    run_template = environment("VLT_COV_RUN")
    merge_template = environment("VLT_COV_MERGE")
    annotate_template = environment("VLT_COV_ANNOTATE")
    v6_option = environment("VLT_V6")
    random_start = environment("VLT_RANDOM_START")

    tests = read_test_list(arguments.test_list)
    names = read_names(arguments.tests)
    known_failing = read_known_failing(arguments.known_failing)
    for name in names:
        if name not in tests:
            raise Failure(f"{arguments.tests}: {name} is not in {arguments.test_list}")
        if name in known_failing:
            raise Failure(f"{arguments.tests}: {name} is a known failing test")
    scopes, point_exclusions = read_exclusions(arguments.exclusions)
    plan = read_plan(arguments.plan)
    for file in COVER_FILES:
        if not Path(file).exists():
            raise Failure(f"missing cover point file {file}")

    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    config = out / "exclusions.vlt"
    write_config(scopes, config)

    # Builds, one per top, file list and variant
    builds = {}
    for name in names:
        test = tests[name]
        key = hashlib.md5(f"{test['top']} {test['files']} {test['variant']}".encode()).hexdigest()[:10]
        build_dir = out / "build" / f"{test['top']}-{test['variant']}-{key}"
        test["build"] = build_dir
        if build_dir in builds:
            continue
        if not Path(test["files"]).exists():
            raise Failure(f"{name}: missing file list {test['files']}")
        build_dir.mkdir(parents=True, exist_ok=True)
        file_list = build_dir / "files.f"
        extra = [UNIT_COVER_FILE] if test["top"] in TOP_LEVEL_TOPS else []
        file_list.write_text("\n".join([str(config), f"-f {test['files']}"] + extra) + "\n")
        options = v6_option if test["variant"] == "V6" else ""
        command = fill(build_template, DIR=build_dir / "obj", FILES=file_list, TOP=test["top"], OPTIONS=options)
        builds[build_dir] = dict(command=command, top=test["top"], variant=test["variant"])

    results = {}
    started = time.time()

    def run_test(name):
        test = tests[name]
        run_dir = out / "runs" / name
        run_dir.mkdir(parents=True, exist_ok=True)
        data = run_dir / "coverage.dat"
        if data.exists():
            data.unlink()
        options = random_start if test["start"].startswith("random:") else ""
        plusargs = " ".join(test["plusargs"] + [f"+seed={test['seed']}"])
        command = fill(run_template, DIR=test["build"] / "obj", TOP=test["top"], SEED=test["seed"], DATA=data,
                       OPTIONS=options, PLUSARGS=plusargs)
        code, seconds, processor = run_command(command, run_dir / "log", arguments.run_timeout)
        log = (run_dir / "log").read_text(errors="replace")
        problem = ""
        if code == "timeout":
            problem = f"timed out after {arguments.run_timeout} s"
        elif code != 0:
            problem = f"exit code {code}"
        elif "TEST FAILED" in log:
            problem = "printed TEST FAILED"
        elif not re.search(rf"TEST PASSED {test['top']}(\s|$)", log):
            problem = "no TEST PASSED line"
        elif not data.exists():
            problem = "no coverage data written"
        results[name] = dict(problem=problem, seconds=seconds, processor=processor, data=data,
                             variant=test["variant"])
        print(f"{'PASS' if not problem else 'FAIL'}  run    {name:<40} {seconds:7.1f} s {processor:7.1f} s  {problem}",
              flush=True)

    def build(build_dir):
        spec = builds[build_dir]
        code, seconds, processor = run_command(spec["command"], build_dir / "log", arguments.build_timeout)
        spec["problem"] = "" if code == 0 else ("timed out" if code == "timeout" else f"exit code {code}")
        spec["seconds"] = seconds
        spec["processor"] = processor
        print(f"{'PASS' if not spec['problem'] else 'FAIL'}  build  {build_dir.name:<40} {seconds:7.1f} s {processor:7.1f} s  "
              f"{spec['problem']}", flush=True)
        for name in names:
            if tests[name]["build"] == build_dir:
                if spec["problem"]:
                    results[name] = dict(problem="build failed", seconds=0.0, processor=0.0, data=None,
                                         variant=tests[name]["variant"])
                else:
                    runner.submit(run_test, name)

    if arguments.report_only:
        for name in names:
            data = out / "runs" / name / "coverage.dat"
            results[name] = dict(problem="" if data.exists() else "no coverage data", seconds=0.0, processor=0.0, data=data,
                                 variant=tests[name]["variant"])
    else:
        print(f"coverage: {len(names)} tests in {len(builds)} builds, {arguments.jobs} jobs, output in {out}",
              flush=True)
        runner = Runner(arguments.jobs)
        # The top-level builds take longest, so they start first.
        for build_dir in sorted(builds, key=lambda d: builds[d]["top"] not in TOP_LEVEL_TOPS):
            runner.submit(build, build_dir)
        runner.wait()

    problems = [f"{name}: {results[name]['problem']}" for name in names if results[name]["problem"]]

    # Merge, annotate and report per variant
    report = []
    figures = {}
    for variant in VARIANTS:
        runs = [(name, results[name]["data"]) for name in names
                if results[name]["variant"] == variant and not results[name]["problem"]]
        inputs = [str(data) for _, data in runs]
        expected = sum(1 for name in names if tests[name]["variant"] == variant)
        if expected == 0:
            problems.append(f"{variant}: no test of this variant in {arguments.tests}")
            continue
        if len(inputs) != expected:
            problems.append(f"{variant}: {expected - len(inputs)} of {expected} runs gave no coverage data")
        if not inputs:
            continue
        variant_dir = out / variant.lower()
        variant_dir.mkdir(parents=True, exist_ok=True)
        merged = variant_dir / "coverage.dat"
        code, _, _ = run_command(fill(merge_template, OUTPUT=merged, INPUTS=" ".join(inputs)),
                              variant_dir / "merge.log", 600)
        if code != 0 or not merged.exists():
            problems.append(f"{variant}: merge failed, see {variant_dir / 'merge.log'}")
            continue
        code, _, _ = run_command(fill(annotate_template, DIR=variant_dir / "annotated", INPUT=merged),
                              variant_dir / "annotate.log", 600)
        if code != 0:
            problems.append(f"{variant}: annotation failed, see {variant_dir / 'annotate.log'}")
        if arguments.rank:
            rank_template = environment("VLT_COV_RANK")
            run_command(fill(rank_template, INPUTS=" ".join(inputs)), variant_dir / "rank.log", 1200)
        figures[variant] = measure(variant, merged, runs, scopes, point_exclusions, plan, report)
        problems += figures[variant]["problems"]
        report.append("")

    sources = [file for folder in ("dv", "rtl") for file in Path(folder).rglob("*") if file.is_file()]
    for scope in scopes:
        if not any(fnmatch.fnmatch(str(file), scope["pattern"]) for file in sources):
            problems.append(f"{scope['where']}: pattern matches no source file")
    for exclusion in point_exclusions:
        if exclusion["used"] == 0 and figures:
            problems.append(f"{exclusion['where']}: exclusion matches no coverage point")

    report_path = out / "report.txt"
    report_path.write_text("\n".join(report) + "\n")
    for line in report:
        if line.startswith("      "):
            continue
        print(line)
    print(f"coverage: full report in {report_path}, annotated sources in {out}/v4/annotated and {out}/v6/annotated")
    for variant, figure in figures.items():
        print(f"coverage {variant}: line {figure['line']:.1f}%, branch {figure['branch']:.1f}%")
    processor = sum(spec.get("processor", 0.0) for spec in builds.values()) + \
        sum(result.get("processor", 0.0) for result in results.values())
    print(f"coverage: {time.time() - started:.0f} s, processor time {processor:.0f} s in builds and runs")
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    if problems:
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as error:
        print(f"coverage: FAIL {error}", file=sys.stderr)
        sys.exit(1)
