#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# ============================================================================

import argparse
import hashlib
import math
import pathlib
import re
import subprocess
import sys
import tempfile

HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the RTL only, never to the product.\n"
          "# id\tfile\tline\tkind\toperator\told\tnew\ttest\tstatus\n")

# Unit test by file name
TESTS = (
    (r"mln_(secded_|tag_parity)",                                    "secded"),
    (r"mln_(ram_sp|rf_1r1w|reset_sync)\.",                           "ram"),
    (r"mln_icache_scrub",                                            "icache_scrub_stream"),
    (r"mln_golden_(file|count)\.",                                   "golden_random"),
    (r"mln_scrubber\.",                                              "scrubber_random"),
    (r"mln_icache",                                                  "icache_mixed"),
    (r"mln_(lockstep_cmp|commit_queue|store_buffer|pair_ctrl|pair)\.", "pair_random"),
    (r"mln_(fill_arbiter|token_bucket)\.",                           "arbiter_random"),
    (r"mln_axi_master",                                              "axi_master_traffic"),
    (r"mln_(fault_unit|fcu_records|apb_regs)\.",                     "regs_random_3"),
    (r"mln_dcls_top\.",                                              "top_program_all"),
)

# Line classes
SKIPPED = re.compile(r"^\s*(module|endmodule|import|typedef|localparam|parameter|logic|wire|reg|bit|int"
                     r"|integer|genvar|input|output|inout|for|always\w*|initial|final|function|task|bind"
                     r"|assert|assume|cover|property)\b|\$(error|fatal|warning|info|display|write|finish"
                     r"|stop)\b|\bif \(!rst_n|begin : g_")
CONDITION = re.compile(r"\s*(end\s+)?(else\s+)?if\b|\s*(unique\s+|priority\s+)?case\b")
CONTROL = re.compile(r"state|valid|ready|_en\b|_en_|enable|count|ptr|pointer|head|tail|full|empty|push|pop"
                     r"|grant|req|take|fence|drain|hold|accept|last|busy|pending|flush|kill|squash|stall", re.I)
TARGET = re.compile(r"\s*(?:assign\s+)?(?:\w+\s*:\s*)?([\w.\[\]{}, ']+?)\s*<?=(?!=)")

# ============================================================================
# Fault operators
# ============================================================================

OPERATORS = (
    ("eq_to_ne",         r" == ",                                             " != "),
    ("ne_to_eq",         r" != ",                                             " == "),
    ("and_to_or",        r" && ",                                             " || "),
    ("or_to_and",        r" \|\| ",                                           " && "),
    ("bitand_to_bitor",  r" & ",                                              " | "),
    ("bitor_to_bitand",  r" \| ",                                             " & "),
    ("plus_to_minus",    r" \+ (?=1\b)",                                      " - "),
    ("minus_to_plus",    r" - (?=1\b)",                                       " + "),
    ("lt_to_le",         r" < ",                                              " <= "),
    ("le_to_lt",         r" <= ",                                             " < "),
    ("gt_to_ge",         r" > ",                                              " >= "),
    ("ge_to_gt",         r" >= ",                                             " > "),
    ("one_to_zero",      r"1'b1",                                             "1'b0"),
    ("zero_to_one",      r"1'b0",                                             "1'b1"),
    ("drop_not",         r"(?<![!=<>~])[~!](?=[\w(])",                        ""),
    ("invert_condition", r"^(\s*(?:end )?(?:else )?if \()(.*)(\)(?: begin)?)$", r"\1!(\2)\3"),
    ("swap_arms",        r"\? ([^?:;(){}]+?) : ([^?:;(){}]+?)(?=[;),])",      r"? \2 : \1"),
    ("xor_to_xnor",      r"(?<![\w)\]~^])\^(?=[\w(])",                        "~^"),
)


def nonblocking(prefix):
    # With groups removed, an assignment's <= has no open parenthesis or = before it
    while re.search(r"\([^()]*\)|\[[^\[\]]*\]", prefix):
        prefix = re.sub(r"\([^()]*\)|\[[^\[\]]*\]", "", prefix)
    return not re.search(r"[(=?]", prefix)


def mutate(code, pattern, replacement):
    # Index, string and cast-width text is left alone
    mask = [False] * len(code)
    for match in re.finditer(r"\[[^\]]*\]|\"[^\"]*\"|\([^()]*\)'", code):
        mask[match.start():match.end()] = [True] * (match.end() - match.start())
    for match in re.finditer(pattern, code):
        if mask[match.start()] or (match.group() == " <= " and nonblocking(code[:match.start()])):
            continue
        return code[:match.start()] + match.expand(replacement) + code[match.end():]
    return None


# ============================================================================
# Candidate lines
# ============================================================================

def candidates(path, seed):
    # Only code that synthesis sees: the macro branches are not simulated and
    # the backdoor tasks are not design.
    active, target = [True], ""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code, _, comment = re.sub(r"/\*.*?\*/", "", line).partition("//")
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                active.append(active[-1] and (name == "SYNTHESIS") == (word == "ifdef"))
            elif word == "endif":
                active.pop()
            else:
                active[-1] = active[-2] and not active[-1]
            continue
        if not active[-1] or not code.strip() or SKIPPED.search(code):
            continue

        assigned = TARGET.match(code)
        statement = assigned.group(1) if assigned else target
        target = "" if code.rstrip().endswith(";") else statement
        name = re.match(r"[\w.]*", statement.strip()).group()
        stepped = name and re.search(re.escape(name) + r" [+-] 1", code)
        kind = "control" if CONDITION.match(code) or CONTROL.search(statement + code) or stepped else "data"

        # The seed picks where the operator list starts for this line
        start = hashlib.sha256(f"{seed}:{path.name}:{number}".encode()).digest()[0] % len(OPERATORS)
        body, tail = code.rstrip(), code[len(code.rstrip()):] + ("//" + comment if comment else "")
        for operator, pattern, replacement in OPERATORS[start:] + OPERATORS[:start]:
            mutated = mutate(body, pattern, replacement)
            if mutated and mutated != body:
                yield number, kind, operator, line.strip(), (mutated + tail).strip()
                break


def located(row):
    # A row holds the line that the run applies it to, found as the run
    # finds it, so a line that edits have moved is not drawn a second time
    path = pathlib.Path(row[1])
    lines = [line.strip() for line in path.read_text().splitlines()] if path.exists() else []
    number = int(row[2])
    if number <= len(lines) and lines[number - 1] == row[5]:
        return str(path), number
    matches = [index for index, line in enumerate(lines, 1) if line == row[5]]
    return (str(path), matches[0]) if len(matches) == 1 else None


def unit_test(name):
    test = next((test for pattern, test in TESTS if re.match(pattern, name)), None)
    return test or sys.exit(f"draw: no unit test mapped for {name}")


# ============================================================================
# Draw
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Append drawn RTL faults to the mutant table.")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("mutants/table.tsv"))
    parser.add_argument("--file", action="append", default=[],
                        help="draw only from this RTL file (repeatable), for a unit added later")
    arguments = parser.parse_args()

    table = arguments.table
    lines = table.read_text().splitlines() if table.exists() else []
    rows = [line.split("\t") for line in lines if line.strip() and not line.startswith("#")]
    taken = {spot for spot in map(located, rows) if spot}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    pool = {}
    for path in sorted(pathlib.Path("rtl").glob("*.sv")):
        if path.name.endswith(("_pkg.sv", "_checker.sv")):
            continue
        if arguments.file and str(path) not in arguments.file:
            continue
        unit_test(path.name)
        for number, kind, operator, old, new in candidates(path, arguments.seed):
            if "\t" not in old and (str(path), number) not in taken:
                pool[f"{path}:{number}"] = (path, number, kind, operator, old, new)

    # The random source is a SHA-256 counter stream of the seed, so a draw repeats exactly
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"mutants:{arguments.seed}:{block}".encode()).digest()
                              for block in range(1 << 15)))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(pool) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()

    # Half control, half data, with a per-file cap that rises only when a kind runs short
    quota = {"control": (arguments.count + 1) // 2, "data": arguments.count // 2}
    cap = math.ceil(arguments.count / max(1, len({entry[0] for entry in pool.values()})))
    per_file, drawn = {}, []
    while any(quota.values()) and cap <= len(order):
        for key in order:
            path, kind = pool[key][0], pool[key][2]
            if pool[key] not in drawn and quota[kind] > 0 and per_file.get(path, 0) < cap:
                drawn.append(pool[key])
                quota[kind] -= 1
                per_file[path] = per_file.get(path, 0) + 1
        cap += 1
    if any(quota.values()):
        sys.exit(f"draw: too few candidate lines, still missing {quota}")

    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("a") as out:
        if not lines:
            out.write(HEADER)
        drawn.sort(key=lambda entry: (str(entry[0]), entry[1]))
        for offset, (path, number, kind, operator, old, new) in enumerate(drawn):
            identifier = f"M{next_id + offset:03d}"
            row = (identifier, str(path), str(number), kind, operator, old, new, unit_test(path.name), "")
            out.write("\t".join(row) + "\n")
            print("\t".join(row[:5]))
    print(f"{len(drawn)} rows appended to {table} from {len(pool)} candidate lines")


if __name__ == "__main__":
    main()
