#!/usr/bin/env python3
"""Run the cocotb tests of dv/testlist.py on Verilator.

Usage: dv/run_tests.py [--jobs N] [--build DIR] [--known-issues FILE] [--bench] [GLOB ...]

Every distinct build (toplevel, sources, file list, defines, parameters, build arguments) is
compiled once under DIR/<toplevel>-<hash>/ with cocotb_tools.runner (and skipped while nothing it
reads has changed), and each test runs in its own folder below its build with its fixed seed.
Builds and runs share N parallel processes. Test modules import from their own folder, dv/ and
dv/model/. A test passes when its results file (read with cocotb_tools.check_results.get_results)
holds at least one cocotb test, no failure and no skipped test, the simulator exited normally
and the run ended within the test's wall-clock limit; an entry with expect_log must also print a
line that matches it (a test that proves a checker fires). A test named in doc/known_issues.rst
by a line `test: <name>` still runs and is reported KNOWN-FAIL when it fails and FIXED when it
passes; neither fails the run. One line is printed per test, the last line is
`N passed, N failed`, and the exit code is non-zero when a test failed, did not run, crashed,
timed out or left no results file. An entry marked `bench` (a measurement that runs for hours,
such as the tracking capacity at the nominal clocks) runs only with --bench (`make bench`);
without it the runner names every bench entry its patterns match and leaves out.
"""

from __future__ import annotations

import argparse
import concurrent.futures
import fnmatch
import hashlib
import importlib.util
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import zlib
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parent.parent
TESTLIST = ROOT / "dv" / "testlist.py"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"

# Verilator options of every test build; the waivers file and the timescale come with them.
BUILD_ARGS = ["-Wall", "--assert", "--x-assign", "unique", "--x-initial", "unique", "--timing"]
WAIVERS = ROOT / "lint" / "acg.vlt"
TIMESCALE = ("1ns", "1ps")
DEFAULT_INCLUDES = ["rtl/include"]
# The handset acg_top build writes about 35 MB of C++ (per-channel scheduler state of 128
# channels); on a loaded machine its compile takes well over 15 minutes.
BUILD_TIMEOUT_S = 2400
DEFAULT_TEST_TIMEOUT_S = 300

REQUIRED_KEYS = {"name", "toplevel", "test"}
OPTIONAL_KEYS = {
    "sources", "filelist", "includes", "defines", "parameters", "build_args", "plusargs", "seed",
    "timeout", "expect_log", "bench",
}


def load_testlist() -> list[dict]:
    spec = importlib.util.spec_from_file_location("testlist", TESTLIST)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    tests = list(module.TESTS)
    names = set()
    for entry in tests:
        keys = set(entry)
        if not REQUIRED_KEYS <= keys:
            raise SystemExit(f"testlist: {entry.get('name')}: missing {REQUIRED_KEYS - keys}")
        if keys - REQUIRED_KEYS - OPTIONAL_KEYS:
            raise SystemExit(f"testlist: {entry['name']}: unknown {keys - REQUIRED_KEYS - OPTIONAL_KEYS}")
        if not entry.get("sources") and not entry.get("filelist"):
            raise SystemExit(f"testlist: {entry['name']}: needs sources or filelist")
        if entry["name"] in names:
            raise SystemExit(f"testlist: {entry['name']}: name used twice")
        names.add(entry["name"])
    return tests


def known_failures(path: Path) -> set[str]:
    if not path.is_file():
        return set()
    pattern = re.compile(r"\btest:\s*([\w.@\[\]-]+)")
    return {m.group(1) for line in path.read_text().splitlines() for m in pattern.finditer(line)}


def build_spec(entry: dict) -> dict:
    """The part of an entry that decides the simulator build."""
    return {
        "toplevel": entry["toplevel"],
        "sources": [str(ROOT / s) for s in entry.get("sources", [])],
        "filelist": str(ROOT / entry["filelist"]) if entry.get("filelist") else None,
        "includes": [str(ROOT / i) for i in entry.get("includes", DEFAULT_INCLUDES)],
        "defines": dict(entry.get("defines", {})),
        "parameters": {k: str(v) for k, v in entry.get("parameters", {}).items()},
        "build_args": list(entry.get("build_args", [])),
    }


def newest_input(spec: dict) -> float:
    """Latest modification time of anything a build reads (conservatively: all HDL of the
    project, the waivers and the listed sources)."""
    paths = [WAIVERS, *map(Path, spec["sources"])]
    if spec["filelist"]:
        paths.append(Path(spec["filelist"]))
    for folder in (ROOT / "rtl", ROOT / "dv" / "tb"):
        paths += [p for p in folder.rglob("*") if p.is_file()]
    return max(p.stat().st_mtime for p in paths if p.exists())


def up_to_date(spec: dict, build_dir: Path) -> bool:
    stamp = build_dir / "build_spec.json"
    binary = build_dir / spec["toplevel"]
    if not (stamp.is_file() and binary.is_file()):
        return False
    if json.loads(stamp.read_text()) != spec:
        return False
    return stamp.stat().st_mtime > newest_input(spec)


def default_seed(name: str) -> int:
    # A fixed seed per test name; Verilator treats seed 0 as "pick one", so never 0.
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


# ---- Workers: run in a child process so that a crash or hang is contained --------------------

def worker(spec_file: Path) -> int:
    from cocotb_tools import runner as cocotb_runner

    spec = json.loads(spec_file.read_text())
    if spec["kind"] == "build":
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = spec["jobs"]
        if shutil.which("ccache"):
            # Every build compiles the same Verilator and cocotb runtime: ccache compiles it once.
            os.environ["OBJCACHE"] = "ccache"
            os.environ.setdefault("CCACHE_DIR", str(Path(spec["build_dir"]).parent / "ccache"))
        if spec["filelist"]:
            # Whole-design builds: -O1 on the per-cycle code and -O0 on the run-once
            # initialization code instead of Verilator's -Os (one 2 MB file of the handset top
            # compiled here in 18 s at -O1 and 7 s at -O0 against 51 s at -Os). Variables in
            # MAKEFLAGS override the makefile's.
            os.environ["MAKEFLAGS"] = "OPT_FAST=-O1 OPT_SLOW=-O0"
        sim = cocotb_runner.get_runner("verilator")
        # Verilation itself on one thread (the C++ compile keeps every job): Verilator 5.052
        # once stopped with an internal fault verilating the handset top on eight threads, on a
        # loaded machine, and passed on the same sources when run again.
        build_args = (BUILD_ARGS + ["-j", str(spec["jobs"]), "--verilate-jobs", "1"]
                      + spec["build_args"])
        if spec["filelist"]:
            build_args += ["-f", spec["filelist"]]
        sim.build(
            sources=[str(WAIVERS)] + spec["sources"],
            includes=spec["includes"],
            defines=spec["defines"],
            parameters=spec["parameters"],
            build_args=build_args,
            hdl_toplevel=spec["toplevel"],
            build_dir=spec["build_dir"],
            cwd=str(ROOT),
            timescale=TIMESCALE,
        )
        return 0
    sim = cocotb_runner.get_runner("verilator")
    module = Path(spec["test"])
    # The runner hands this process's sys.path to the simulator as PYTHONPATH: the test's own
    # folder, dv/ (agents, scoreboards, simulation helpers) and dv/model/ (the reference model).
    sys.path[:0] = [str(module.parent), str(ROOT / "dv"), str(ROOT / "dv" / "model")]
    seed = spec["seed"]
    sim.test(
        test_module=module.stem,
        hdl_toplevel=spec["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=spec["build_dir"],
        test_dir=spec["test_dir"],
        results_xml=spec["results"],
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + spec["plusargs"],
        timescale=TIMESCALE,
    )
    return 0


def run_worker(spec: dict, spec_file: Path, log_file: Path, timeout_s: float) -> tuple[int, bool]:
    """Run one worker process; returns (exit code, timed out)."""
    spec_file.parent.mkdir(parents=True, exist_ok=True)
    spec_file.write_text(json.dumps(spec, indent=2))
    with open(log_file, "w") as log:
        proc = subprocess.Popen(
            [sys.executable, str(Path(__file__).resolve()), "--worker", str(spec_file)],
            stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, cwd=ROOT,
            start_new_session=True,
        )
        try:
            return proc.wait(timeout=timeout_s), False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return -1, True


# ---- Main process ------------------------------------------------------------------------------

def judge(entry: dict, rc: int, timed_out: bool, results: Path, log: Path) -> tuple[bool, str]:
    from cocotb_tools.check_results import get_results

    if timed_out:
        return False, f"timed out after {entry.get('timeout', DEFAULT_TEST_TIMEOUT_S)} s"
    try:
        num_tests, num_failed = get_results(results)
    except Exception as exc:  # a missing or unreadable results file is a failure
        return False, f"no results file ({type(exc).__name__}), simulator exit code {rc}"
    if num_tests == 0:
        return False, "no cocotb test ran"
    if num_failed:
        return False, f"{num_failed} of {num_tests} cocotb tests failed"
    skipped = len(ElementTree.parse(results).getroot().findall(".//testcase/skipped"))
    if skipped:
        return False, f"{skipped} of {num_tests} cocotb tests skipped (nothing may be skipped)"
    if "expect_log" in entry:
        # The checker under test stops the simulation, so a non-zero exit code is expected.
        text = log.read_text(errors="replace")
        if not re.search(entry["expect_log"], text):
            return False, f"expected checker message not found: {entry['expect_log']!r}"
        return True, "checker fired as expected"
    if rc != 0:
        return False, f"simulator exit code {rc}"
    return True, ""


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("globs", nargs="*", default=["*"], help="test name patterns")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "test")
    parser.add_argument("--known-issues", type=Path, default=KNOWN_ISSUES,
                        help="list of known failures (default doc/known_issues.rst)")
    parser.add_argument("--bench", action="store_true",
                        help="run the bench entries the patterns match, and only those")
    parser.add_argument("--worker", type=Path, help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.worker:
        return worker(args.worker)

    tests = [t for t in load_testlist()
             if any(fnmatch.fnmatchcase(t["name"], g) for g in args.globs)]
    benches = [t["name"] for t in tests if t.get("bench")]
    if args.bench:
        tests = [t for t in tests if t.get("bench")]
    elif benches:
        tests = [t for t in tests if not t.get("bench")]
        print(f"left out (bench entries, run by make bench): {' '.join(benches)}", flush=True)
    if not tests:
        print(f"no test matches {' '.join(args.globs)}")
        print("0 passed, 0 failed")
        return 1
    args.build.mkdir(parents=True, exist_ok=True)
    known = known_failures(args.known_issues)
    build_root = args.build.resolve()

    builds: dict[str, dict] = {}
    for entry in tests:
        spec = build_spec(entry)
        key = hashlib.sha1(json.dumps(spec, sort_keys=True).encode()).hexdigest()[:10]
        builds.setdefault(key, {"spec": spec, "tests": []})["tests"].append(entry)
    jobs = max(1, args.jobs)
    jobs_per_build = max(1, jobs // min(jobs, len(builds)))
    print(f"{len(tests)} tests, {len(builds)} builds, {jobs} parallel jobs", flush=True)

    passed = failed = known_failed = 0
    failures: list[str] = []
    start = time.monotonic()

    def do_build(key: str, build_jobs: int = jobs_per_build) -> tuple[str, bool, str]:
        b = builds[key]
        build_dir = build_root / f"{b['spec']['toplevel']}-{key}"
        spec = dict(b["spec"], kind="build", build_dir=str(build_dir), jobs=build_jobs)
        log = build_root / f"{b['spec']['toplevel']}-{key}.build.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        if up_to_date(b["spec"], build_dir):
            return key, True, str(log)
        stamp = build_dir / "build_spec.json"
        stamp.unlink(missing_ok=True)
        started = time.time()
        rc, timed_out = run_worker(spec, build_root / f"{key}.build.json", log, BUILD_TIMEOUT_S)
        ok = rc == 0 and not timed_out
        if ok:
            # Stamped with the start time: a source edited during the build triggers a rebuild.
            stamp.write_text(json.dumps(b["spec"], indent=2))
            os.utime(stamp, (started, started))
        return key, ok, str(log.relative_to(ROOT) if log.is_relative_to(ROOT) else log)

    def do_test(key: str, entry: dict) -> tuple[dict, bool, str, float]:
        t0 = time.monotonic()
        b = builds[key]
        build_dir = build_root / f"{b['spec']['toplevel']}-{key}"
        test_dir = build_dir / "runs" / entry["name"]
        test_dir.mkdir(parents=True, exist_ok=True)
        results = test_dir / "results.xml"
        results.unlink(missing_ok=True)
        log = test_dir / "sim.log"
        spec = {
            "kind": "test", "toplevel": entry["toplevel"], "build_dir": str(build_dir),
            "test_dir": str(test_dir), "results": str(results),
            "test": str(ROOT / entry["test"]), "seed": entry.get("seed", default_seed(entry["name"])),
            "plusargs": list(entry.get("plusargs", [])),
        }
        timeout_s = entry.get("timeout", DEFAULT_TEST_TIMEOUT_S)
        rc, timed_out = run_worker(spec, test_dir / "spec.json", log, timeout_s)
        ok, detail = judge(entry, rc, timed_out, results, log)
        return entry, ok, f"{detail}  [{log.relative_to(ROOT) if log.is_relative_to(ROOT) else log}]"\
            if not ok else detail, time.monotonic() - t0

    def report(entry: dict, ok: bool, detail: str, secs: float) -> None:
        nonlocal passed, failed, known_failed
        name = entry["name"]
        if name in known:
            status = "FIXED" if ok else "KNOWN-FAIL"
        else:
            status = "PASS" if ok else "FAIL"
        if ok:
            passed += 1
        elif name in known:
            known_failed += 1
        else:
            failed += 1
            failures.append(f"{name}: {detail}")
        print(f"{status:<10} {name:<44} {secs:7.1f} s  {detail}".rstrip(), flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        keys = list(builds)
        pending = set()
        if shutil.which("ccache") and len(keys) > 1:
            # One build first fills the compiler cache with the runtime the others share.
            first = pool.submit(do_build, keys.pop(0), jobs)
            concurrent.futures.wait([first])
            pending.add(first)
        # Builds of the whole design (a configuration file list) are by far the largest: they
        # start first and compile with every job, the unit builds fill the remaining slots.
        keys.sort(key=lambda k: not builds[k]["spec"]["filelist"])
        pending |= {pool.submit(do_build, key, jobs if builds[key]["spec"]["filelist"]
                                else jobs_per_build) for key in keys}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for fut in done:
                result = fut.result()
                if len(result) == 3:  # a build finished
                    key, ok, log = result
                    if ok:
                        pending |= {pool.submit(do_test, key, e) for e in builds[key]["tests"]}
                    else:
                        for entry in builds[key]["tests"]:
                            report(entry, False, f"build failed  [{log}]", 0.0)
                else:
                    report(*result)

    print(f"wall time {time.monotonic() - start:.0f} s")
    for line in failures:
        print(f"failed: {line}")
    if known_failed:
        print(f"{known_failed} known failures (listed in doc/known_issues.rst)")
    closing = f"{passed} passed, {failed} failed"
    (build_root / "summary.txt").write_text(closing + "\n")
    print(closing)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
