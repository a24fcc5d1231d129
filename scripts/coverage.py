#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover point coverage in Verilator
# ============================================================================

import argparse
import collections
import concurrent.futures
import hashlib
import pathlib
import re
import shutil
import subprocess
import sys
import time

# Loops are left rolled because Verilator 5.052 stops with an internal error
# (V3Number, data type STRING) on a string-keyed associative array read in an
# unrolled loop, which the top-level testbench contains.
VERILATOR_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                     "--x-initial", "unique", "--unroll-count", "1",
                     "-Wno-fatal", "-Wno-lint", "-Wno-style"]
TEST_TIMEOUT = 900
BAD_WORDS = re.compile(r"\b(ERROR|FAIL|FATAL)\b|^%(Error|Fatal)", re.MULTILINE)
PLAN_LABEL = re.compile(r"(?:^|_)c(\d+)(?:_|$)", re.IGNORECASE)

SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh", ".c", ".cc", ".cpp", ".vlt")

# Top parameters of each build, as dv/run_tests.sh sets them
BUILDS = {
    "base":     {"ROLLBACK_EN": 0, "SCRUBBER_EN": 0},
    "rollback": {"ROLLBACK_EN": 1, "SCRUBBER_EN": 0},
    "scrubber": {"ROLLBACK_EN": 0, "SCRUBBER_EN": 1},
    "full":     {"ROLLBACK_EN": 1, "SCRUBBER_EN": 1},
}


def entries(path):
    lines = pathlib.Path(path).read_text().splitlines() if pathlib.Path(path).exists() else []
    return [line.split("#", 1)[0].split() for line in lines if line.split("#", 1)[0].strip()]


def sources():
    folders = [pathlib.Path(folder) for folder in ("rtl", "dv", "sw")]
    files = [path for folder in folders for path in folder.rglob("*") if path.is_file()]
    return {str(path): hashlib.sha1(path.read_bytes()).hexdigest() for path in files}


def listed_files(file_list):
    """Source files of a file list, with the lists it names through -f"""
    words = " ".join(line.split("//", 1)[0] for line in pathlib.Path(file_list).read_text().splitlines()).split()
    files = set()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            files |= listed_files(words[index + 1])
        elif word.endswith(SOURCE_SUFFIXES) and not word.startswith(("-", "+")):
            files.add(word)
    return files


def source_size(file_list):
    return sum(pathlib.Path(file).stat().st_size for file in listed_files(file_list)
               if pathlib.Path(file).is_file())


def log_ok(text):
    return re.search(r"\bPASS\b", text) and not BAD_WORDS.search(text)


# ============================================================================
# Build and run
# ============================================================================

def build(model, jobs, optimize):
    file_list, top, variant, directory = model
    parameters = [f"-G{name}={value}" for name, value in BUILDS.get(variant, {}).items()]
    c_includes = []
    for word in " ".join(line for line in pathlib.Path(file_list).read_text().splitlines()).split():
        if word.startswith("-I"):
            c_includes += ["-CFLAGS", "-I" + str(pathlib.Path(word[2:]).resolve())]
    command = (["verilator"] + VERILATOR_OPTIONS + c_includes +
               parameters +
               ["--top-module", top, "-f", file_list, "-Mdir", str(directory), "-j", str(jobs)] +
               [item for level in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")
                for item in ("-MAKEFLAGS", f"{level}={optimize}")])
    start = time.time()
    with open(directory.with_suffix(".log"), "w") as log:
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    return code == 0, time.time() - start


def run(binary, arguments, data, log_path):
    start = time.time()
    command = [str(binary)] + arguments + [f"+verilator+coverage+file+{data}"]
    data.unlink(missing_ok=True)
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=TEST_TIMEOUT)
        text, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or b""
        text = output.decode(errors="replace") if isinstance(output, bytes) else output
        text, code = text + "\ntimed out\n", -1
    log_path.write_text(text)
    return code == 0 and bool(log_ok(text)), time.time() - start


# ============================================================================
# Coverage points
# ============================================================================

def read_points(path):
    points = []
    for line in pathlib.Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if match:
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
            points.append((fields, int(match.group(2))))
    return points


def span(fields):
    lines = {int(fields["l"])}
    for part in fields.get("S", "").split(","):
        if part:
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def parse_exclusions(path, problems):
    rules = []
    for number, words in enumerate(entries(path), 1):
        match = re.match(r"(.+):(\d+)(?:-(\d+))?$", words[0])
        if not match or len(words) < 3:
            problems.append(f"exclusion {number} needs file:line[-line], points and a reason")
            continue
        first = int(match.group(2))
        rules.append({"file": match.group(1), "lines": range(first, int(match.group(3) or first) + 1),
                      "points": words[1], "text": " ".join(words[:2]), "used": False})
    return rules


def excluded(rules, file, line, kind, arm):
    for rule in rules:
        if rule["file"] == file and line in rule["lines"] and (
                rule["points"] == "all" or rule["points"] == kind or rule["points"] == arm):
            rule["used"] = True
            return True
    return False


def in_scope(file):
    return re.fullmatch(r"rtl/[^/]+\.sv", file) and not file.endswith("_checker.sv")


def summarize(points, rules):
    line_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    branch_hits = collections.defaultdict(lambda: collections.defaultdict(int))
    covers = collections.defaultdict(int)
    for fields, count in points:
        file, kind, arm = fields.get("f", ""), fields.get("t"), fields.get("o", "")
        if kind in ("user", "covergroup"):
            label = arm if kind == "user" else fields.get("h", "")
            covers[(file, int(fields.get("l", 0)), kind, label)] += count
            continue
        if not in_scope(file) or kind not in ("line", "branch"):
            continue
        line = int(fields["l"])
        if excluded(rules, file, line, "all", arm):
            continue
        # Case items count as branch arms, though Verilator files them as line points
        if kind == "branch" or arm == "case":
            if not excluded(rules, file, line, "branch", arm):
                branch_hits[file][(line, int(fields["n"]), arm)] += count
        for covered in span(fields):
            if not excluded(rules, file, covered, "line", "line"):
                line_hits[file][covered] += count
    return line_hits, branch_hits, covers


# ============================================================================
# Report
# ============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def plan_points(path):
    text = pathlib.Path(path).read_text() if pathlib.Path(path).exists() else ""
    heading = re.search(r"^\d+\s+Cover Points$", text, re.MULTILINE)
    section = text[heading.end():] if heading else ""
    return [(match.group(1), match.group(2).strip())
            for match in re.finditer(r"^(C\d+)\s+(.*)$", section, re.MULTILINE)]


def report(line_hits, branch_hits, covers, plan, rules, out):
    for rule in rules:
        if rule["used"]:
            source = pathlib.Path(rule["file"]).read_text().splitlines()[rule["lines"][0] - 1].strip()
            print(f"excluded {rule['text']:40} {source[:50]}")
    rows, uncovered = [], []
    totals = [0, 0, 0, 0]
    for file in sorted(set(line_hits) | set(branch_hits)):
        lines, branches = line_hits[file], branch_hits[file]
        counts = [sum(1 for hit in lines.values() if hit), len(lines),
                  sum(1 for hit in branches.values() if hit), len(branches)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((file, counts))
        missed = collections.defaultdict(list)
        for line, hit in lines.items():
            if not hit:
                missed[line].append("line")
        for (line, _, arm), hit in branches.items():
            if not hit:
                missed[line].append(arm)
        uncovered += [f"{file}:{line} {' '.join(sorted(set(kinds)))}"
                      for line, kinds in sorted(missed.items())]
    (out / "uncovered.txt").write_text("".join(entry + "\n" for entry in uncovered))

    print(f"\n{'File':34} {'Lines':>17} {'Branches':>17}")
    for file, counts in rows + [("Total", totals)]:
        print(f"{file:34} {counts[0]:5}/{counts[1]:<5} {percent(counts[0], counts[1]):5.1f}%"
              f" {counts[2]:5}/{counts[3]:<5} {percent(counts[2], counts[3]):5.1f}%")
    print(f"{len(uncovered)} source lines with uncovered points, listed in {out / 'uncovered.txt'}")
    silent = [str(path) for path in sorted(pathlib.Path("rtl").glob("*.sv")) if in_scope(str(path))
              and str(path) not in line_hits and not re.search(r"^package ", path.read_text(), re.MULTILINE)]
    if silent:
        print(f"No line or branch point (continuous assignments only): {', '.join(silent)}")

    print("\nCover points")
    reached = 0
    for number, text in plan:
        own = [hits for (_, _, _, label), hits in covers.items()
               if (match := PLAN_LABEL.search(label.split(".")[0])) and f"C{match.group(1)}" == number]
        if not own:
            state = "not counted"
        elif all(own):
            state, reached = f"reached, {len(own)} points", reached + 1
        else:
            state = f"not reached, {sum(1 for hits in own if hits)} of {len(own)} points hit"
        print(f"  {number:4} {state:28} {text[:60]}")
    for (file, line, kind, label), hits in sorted(covers.items()):
        if not PLAN_LABEL.search(label.split(".")[0]):
            print(f"  {file}:{line} {kind} {label}: {hits} hits, no plan point")
    # An empty point list is a failed run, not full coverage
    if not totals[1]:
        return 0.0, 0.0, reached
    return percent(totals[0], totals[1]), percent(totals[2], totals[3]), reached


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Coverage of the RTL in Verilator")
    parser.add_argument("--tests", action="append", required=True, help="test list, repeatable")
    parser.add_argument("--known", default="dv/known_fail.list")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--rtl", default="rtl/mln_dcls_top.f")
    parser.add_argument("--top", default="mln_dcls_top")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--optimize", default="-O0")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--top-dir", help="programs of the top-level tests, passed as +TOP_DIR")
    options = parser.parse_args()
    out = pathlib.Path(options.build)
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            sys.exit(f"missing tool: {tool}")
    start = time.time()
    snapshot = sources()

    # Tests and their models, one model per file list, top and build
    tests, models, invalid = [], {}, []
    for path in options.tests:
        for words in entries(path):
            name, file_list, top, seed, extra = words[0], words[1], words[2], words[3], words[4:]
            variants = [word.split("=", 1)[1] for word in extra if word.startswith("build=")]
            variant = variants[-1] if variants else ""
            if variant and variant not in BUILDS:
                problems.append(f"{name}: unknown build {variant}")
                invalid.append(name)
                continue
            # Verilator gives a random initial state to the whole model, not to one module
            arguments = [f"+verilator+seed+{seed}"]
            arguments += [f"+TOP_DIR={options.top_dir}"] if options.top_dir else []
            arguments += ["+verilator+rand+reset+2" if word.startswith("random-init=") else word
                          for word in extra if not word.startswith("build=")]
            key = (file_list, top, variant)
            if key not in models:
                suffix = f"{top}_{variant}" if variant else top
                if any(model[3].name == f"obj_{suffix}" for model in models.values()):
                    suffix += f"_{len(models)}"
                models[key] = (file_list, top, variant, out / f"obj_{suffix}")
            tests.append((name, key, arguments))

    # The design's own models give every point of the RTL, so a unit that no test builds counts
    # as missed. The full build holds every optional part, and each build a test runs may hold
    # code of its own. A build whose test model already holds the whole design needs none.
    design_files = listed_files(options.rtl)
    design_keys = []
    for variant in sorted({"full"} | {key[2] for key in models if key[2]}):
        if any(key[2] == variant and design_files <= listed_files(key[0]) for key in models):
            continue
        key = ("design", options.top, variant)
        models[key] = (options.rtl, options.top, variant, out / f"obj_design_{variant}")
        design_keys.append(key)
    known = {words[0] for words in entries(options.known)}

    def one(test):
        name, key, arguments = test
        if not built[key][0]:
            return name, False, 0.0
        binary = models[key][3] / f"V{key[1]}"
        return (name, *run(binary, arguments, out / f"{name}.dat", out / f"{name}.log"))

    # Largest models first, and the tests of each model as soon as it is built, so that the
    # top-level build and its long tests set the run time rather than the order of the list
    order = sorted(models, key=lambda key: source_size(models[key][0]), reverse=True)
    build_jobs = max(2, options.jobs // len(models))
    built, running = {}, {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as builders, \
            concurrent.futures.ThreadPoolExecutor(options.jobs) as runners:
        pending = {builders.submit(build, models[key], build_jobs, options.optimize): key for key in order}
        for future in concurrent.futures.as_completed(pending):
            key = pending[future]
            built[key] = future.result()
            running.update({test[0]: runners.submit(one, test) for test in tests if test[1] == key})
        print(f"models built in {time.time() - start:.0f} s")
        results = [running[name].result() for name, _, _ in tests]
    print(f"tests done {time.time() - start:.0f} s after the start")
    for key in order:
        good, seconds = built[key]
        label = f"{key[1]} ({key[2]} build)" if key[2] else key[1]
        print(f"build {label} {'ok' if good else 'FAILED'} ({seconds:.0f} s, log {models[key][3]}.log)")
        if not good:
            problems.append(f"build of {label} from {key[0]} failed")
    failed = 0
    for name, good, seconds in results:
        if good:
            print(f"PASS {name} ({seconds:.1f} s)")
        elif name in known:
            print(f"known issue: {name} (log {out / name}.log)")
        else:
            failed += 1
            print(f"FAIL {name} (log {out / name}.log)")
    failed += len(invalid)
    if failed:
        problems.append(f"{failed} tests failed in Verilator")

    # Design points with their counts cleared, merged with every test
    inputs = [str(out / f"{name}.dat") for name, _, _ in tests if (out / f"{name}.dat").exists()]
    for key in design_keys:
        design = out / f"design_{key[2]}.dat"
        points = out / f"design_points_{key[2]}.dat"
        design.unlink(missing_ok=True)
        points.unlink(missing_ok=True)
        if built[key][0]:
            subprocess.run([str(models[key][3] / f"V{options.top}"),
                            f"+verilator+coverage+file+{design}"], stdout=subprocess.DEVNULL, timeout=60)
        if design.exists():
            zeroed = re.sub(r"(?m)^(C '.*') \d+$", r"\1 0", design.read_text(errors="replace"))
            points.write_text(zeroed)
            inputs.append(str(points))
        else:
            problems.append(f"no point list of the design in the {key[2]} build")
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs)
    if merge.returncode or not merged.exists():
        sys.exit("FAIL: verilator_coverage could not merge the coverage files")

    # Models built from different versions of a file give points that never meet
    after = sources()
    changed = sorted(path for path in snapshot.keys() | after.keys() if snapshot.get(path) != after.get(path))
    if changed:
        problems.append(f"sources changed during the run ({', '.join(changed[:4])}), so the result is void")

    # Report
    rules = parse_exclusions(options.exclusions, problems)
    line_hits, branch_hits, covers = summarize(read_points(merged), rules)
    plan = plan_points(options.plan)
    lines, branches, reached = report(line_hits, branch_hits, covers, plan, rules, out)
    problems += [f"exclusion '{rule['text']}' matches no point" for rule in rules if not rule["used"]]
    if lines < options.target or branches < options.target:
        problems.append(f"lines {lines:.1f}% or branches {branches:.1f}% below {options.target:g}%")
    if reached < len(plan):
        problems.append(f"{len(plan) - reached} of {len(plan)} cover points of the test plan not reached")

    print("")
    for problem in problems:
        print(f"problem: {problem}")
    verdict = "FAIL" if problems else "PASS"
    print(f"coverage {verdict}: lines {lines:.1f}%, branches {branches:.1f}%, target {options.target:g}%,"
          f" cover points {reached} of {len(plan)}, tests {len(results) + len(invalid) - failed} of {len(results) + len(invalid)} passed"
          f" ({time.time() - start:.0f} s)")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
