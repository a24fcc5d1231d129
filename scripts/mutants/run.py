#!/usr/bin/env python3
# ============================================================================
# run.py : runs each enabled mutant against its unit test
# ============================================================================

import argparse
import collections
import concurrent.futures
import json
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys

# Top build parameters ROLLBACK_EN and SCRUBBER_EN of each build name
BUILDS = {"base": (0, 0), "rollback": (1, 0), "scrubber": (0, 1), "full": (1, 1)}

FIELDS = ("id", "file", "line", "kind", "operator", "old", "new", "test", "status")
COPIED = ("rtl", "dv", "scripts", "formal")
SIM_VARIABLES = ("SIM_RUN", "SIM_RANDOM_INIT", "SIM_RANDOM_INIT_MODULE")

# A time-out is no kill, an equivalence proof that does not pass counts as a
# survivor, and a row whose line is gone leaves the table like one that does
# not build
SUMMARY = {"killed": "killed", "survived": "survived", "timed out": "survived",
           "equivalent": "equivalent", "not proved": "survived",
           "not built": "not built", "line gone": "not built"}

# Miter of the unchanged and the mutated module, with a reset in the first
# cycle and every output compared in every cycle
MITER = """read_slang --top {module} {gold}
rename {module} gold
design -stash gold
read_slang --top {module} {gate}
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
write_rtlil miter.il
write_json miter.json
"""

PROOF = """[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
read_verilog -formal -sv equivalence.sv
prep -top mutant_equivalence
setundef -init -zero

[files]
miter.il
equivalence.sv
"""


def entries(path):
    lines = path.read_text().splitlines() if path.exists() else []
    return [line.split("#", 1)[0].split() for line in lines if line.split("#", 1)[0].strip()]


# ============================================================================
# One copy, one test
# ============================================================================

def prepare(directory, row, links):
    shutil.rmtree(directory, ignore_errors=True)
    for name in COPIED:
        if pathlib.Path(name).is_dir():
            shutil.copytree(name, directory / name, symlinks=True)
    for link in links:
        (directory / link).parent.mkdir(parents=True, exist_ok=True)
        (directory / link).symlink_to(pathlib.Path(link).resolve())
    if row is None:
        return True

    # A line that edits above it have moved is found again by its text, when
    # exactly one line of the file holds it
    source = directory / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    source.write_text("".join(lines))
    return True


def builds(directory):
    # The copy's RTL is elaborated by slang first, so that a fault the
    # simulator refuses to compile is not counted as a kill.
    sources = sorted(str(path.relative_to(directory)) for path in (directory / "rtl").glob("*.sv"))
    with open(directory / "build_check.log", "w") as log:
        return subprocess.run(["slang", "--quiet", *sources], cwd=directory, stdout=log,
                              stderr=subprocess.STDOUT).returncode == 0


def simulate(directory, test, timeout):
    name, file_list, top, seed, *options = test
    command = shlex.split(os.environ["SIM_RUN"]) + ["-f", file_list, "--top", top, "--seed", seed]
    for option in options:
        if option.startswith("random-init="):
            command += shlex.split(os.environ["SIM_RANDOM_INIT"] + seed)
            command += shlex.split(os.environ["SIM_RANDOM_INIT_MODULE"]) + [option.split("=", 1)[1]]
        elif option.startswith("build="):
            rollback, scrubber = BUILDS[option.split("=", 1)[1]]
            command += [os.environ["SIM_PARAM"] + f"ROLLBACK_EN={rollback}",
                        os.environ["SIM_PARAM"] + f"SCRUBBER_EN={scrubber}"]
        else:
            command.append(option)

    log_path = directory / f"{name}.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=directory, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timed out"
    text = log_path.read_text(errors="replace")
    clean = re.search(r"\bPASS\b", text) and not re.search(r"\b(ERROR|FAIL|FATAL)\b", text)
    return "passed" if code == 0 and clean else "failed"


# ============================================================================
# Equivalence proof
# ============================================================================

def prove(directory, row, gold, timeout):
    # The flops without a reset start at zero in both copies, and the
    # module's default parameters are used.
    proof = directory / "equivalence"
    proof.mkdir()
    module = re.search(r"^\s*module\s+(\w+)", (directory / row["file"]).read_text(), re.M).group(1)
    sources = [path.name for path in sorted((directory / "rtl").glob("*.sv"))
               if not path.name.endswith("_checker.sv")]
    script = MITER.format(module=module, gold=" ".join(str(gold / "rtl" / name) for name in sources),
                          gate=" ".join(str((directory / "rtl" / name).resolve()) for name in sources))
    (proof / "miter.ys").write_text(script)
    with open(proof / "miter.log", "w") as log:
        if subprocess.run(["yosys", "-q", "miter.ys"], cwd=proof, stdout=log,
                          stderr=subprocess.STDOUT).returncode != 0:
            return "not proved"

    # Wrapper: reset asserted in the first cycle, no output difference ever
    ports = json.loads((proof / "miter.json").read_text())["modules"]["miter"]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
    reset = [name for name, _ in inputs if re.fullmatch(r"in_rst_n\w*", name)]
    declarations = ",\n".join(f"    input logic [{width - 1}:0] {name}" for name, width in inputs)
    connections = ", ".join(f".{name}({name})" for name, _ in inputs)
    assumption = "".join(f"    if ($initstate) assume (!{name});\n" for name in reset)
    (proof / "equivalence.sv").write_text(
        f"module mutant_equivalence (\n{declarations}\n);\n"
        f"  logic trigger;\n"
        f"  miter u_miter ({connections}, .trigger(trigger));\n"
        f"  always @* begin\n{assumption}    assert (!trigger);\n  end\n"
        f"endmodule\n")
    (proof / "equivalence.sby").write_text(PROOF)
    with open(proof / "sby.log", "w") as log:
        process = subprocess.Popen(["sby", "-f", "equivalence.sby"], cwd=proof, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "not proved"
    text = (proof / "sby.log").read_text(errors="replace")
    return "equivalent" if process.returncode == 0 and "DONE (PASS" in text else "not proved"


def run_mutant(row, test, arguments):
    directory = arguments.build / row["id"]
    if not prepare(directory, row, arguments.link):
        return "line gone"
    if not builds(directory):
        return "not built"
    if row["id"] in arguments.equivalent:
        return prove(directory, row, (arguments.build / "baseline").resolve(), arguments.timeout)
    result = simulate(directory, test, arguments.timeout)
    return {"passed": "survived", "failed": "killed"}.get(result, result)


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run the enabled rows of the mutant table.")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("mutants/table.tsv"))
    parser.add_argument("--enabled", type=pathlib.Path, default=pathlib.Path("mutants/enabled.list"))
    parser.add_argument("--waived", type=pathlib.Path, default=pathlib.Path("mutants/waived.list"))
    parser.add_argument("--equivalent", type=pathlib.Path, default=pathlib.Path("mutants/equivalent.list"))
    parser.add_argument("--tests", type=pathlib.Path, action="append", default=[])
    parser.add_argument("--link", action="append", default=[])
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build/mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=900)
    arguments = parser.parse_args()
    if not all(name in os.environ for name in SIM_VARIABLES):
        sys.exit(f"run: {', '.join(SIM_VARIABLES)} must be set")
    if not arguments.table.exists():
        sys.exit(f"run: {arguments.table} is missing")

    # Lists and the enabled rows
    tests = {words[0]: words for path in arguments.tests or [pathlib.Path("dv/tests.list")]
             for words in entries(path)}
    enabled = {words[0] for words in entries(arguments.enabled)}
    waived = {words[0]: words[1:] for words in entries(arguments.waived)}
    if len(waived) > 2 or not all(waived.values()):
        sys.exit(f"run: {arguments.waived} allows at most two rows, each with a reason")
    equivalent = {words[0]: words[1:] for words in entries(arguments.equivalent)}
    if not all(equivalent.values()) or set(equivalent) & set(waived):
        sys.exit(f"run: each row of {arguments.equivalent} needs a reason and no waiver")
    arguments.equivalent = set(equivalent)
    lines = arguments.table.read_text().splitlines()
    chosen = {index: dict(zip(FIELDS, line.split("\t") + [""])) for index, line in enumerate(lines)
              if line.strip() and not line.startswith("#") and line.split("\t")[7] in enabled}
    if not chosen:
        sys.exit(f"run: no row of {arguments.table} has a test named in {arguments.enabled}")
    needed = sorted({row["test"] for row in chosen.values()})
    if set(needed) - set(tests):
        sys.exit(f"run: not in the test lists: {' '.join(sorted(set(needed) - set(tests)))}")

    # Every enabled test must pass on an unchanged copy first
    baseline = arguments.build / "baseline"
    prepare(baseline, None, arguments.link)
    if not builds(baseline):
        sys.exit(f"run: the unchanged RTL does not elaborate, see {baseline}/build_check.log")
    with concurrent.futures.ThreadPoolExecutor(max(1, arguments.jobs)) as pool:
        results = pool.map(lambda name: simulate(baseline, tests[name], arguments.timeout), needed)
        broken = [name for name, result in zip(needed, results) if result != "passed"]
        if broken:
            sys.exit(f"run: tests fail without a mutant: {' '.join(broken)} (logs in {baseline})")
        futures = {index: pool.submit(run_mutant, row, tests[row["test"]], arguments)
                   for index, row in chosen.items()}
        for index, future in futures.items():
            chosen[index]["status"] = future.result()

    # Statuses back into the table, other rows untouched
    for index, row in chosen.items():
        lines[index] = "\t".join(row[field] for field in FIELDS)
    arguments.table.write_text("\n".join(lines) + "\n")

    counts = collections.Counter(SUMMARY[row["status"]] for row in chosen.values())
    failing = []
    for row in chosen.values():
        survived = SUMMARY[row["status"]] == "survived"
        waiver = " (waived)" if survived and row["id"] in waived else ""
        if survived and not waiver:
            failing.append(row["id"])
        print(f"{row['id']}  {row['status']:<10}  {row['file']}:{row['line']}  {row['operator']}{waiver}")
    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['equivalent']} equivalent, "
          f"{counts['not built']} not built")
    if failing:
        print(f"survivors not waived: {' '.join(failing)}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
