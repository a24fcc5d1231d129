#!/usr/bin/env python3
# ============================================================================
# netlist_controls.py : clock and clear pins driven without logic
# ============================================================================

import argparse
import re
import sys

# ============================================================================
# Parsing
# ============================================================================

MODULE_RE = re.compile(r"^\s*module\s+(\w+)")
OUTPUT_RE = re.compile(r"^\s*output\s+(?:reg\s+|wire\s+)?(?:\[[^\]]*\]\s*)?([\w\s,]+);")
INSTANCE_RE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\($")
PIN_RE = re.compile(r"^\s*\.(\w+)\((.*?)\),?$")
ASSIGN_RE = re.compile(r"^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;$")
INPUT_RE = re.compile(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;")

# Buffers and inverters, passed on the way back from a pin
PASS_CELL_RE = re.compile(r"^(BUF|HB\d|INV)\w*_ASAP7_75t_R$")

FLOP_RE = re.compile(r"^DFF\w*_ASAP7_75t_R$")
TIE_RE = re.compile(r"^TIE(HI|LO)\w*_ASAP7_75t_R$")
CLOCK_PINS = ("CLK",)
CLEAR_PINS = ("RESETN", "SETN")


def read_outputs(model_files):
    """Output pin names of every cell model."""
    outputs = {}
    for path in model_files:
        module = None
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = MODULE_RE.match(line)
                if match:
                    module = match.group(1)
                    outputs.setdefault(module, set())
                    continue
                match = OUTPUT_RE.match(line)
                if match and module:
                    for name in match.group(1).split(","):
                        if name.strip():
                            outputs[module].add(name.strip())
    return outputs


def read_netlist(path):
    """Instances with their pins, assigns and input ports of a flat netlist."""
    instances = []
    assigns = {}
    inputs = set()
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if current is not None:
                if line.strip() == ");":
                    instances.append(current)
                    current = None
                    continue
                match = PIN_RE.match(line)
                if not match:
                    sys.exit(f"{path}:{number}: unparsed pin line: {line.strip()}")
                current["pins"][match.group(1)] = match.group(2).strip()
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) != "module":
                current = {"cell": match.group(1), "name": match.group(2), "pins": {}}
                continue
            match = ASSIGN_RE.match(line)
            if match:
                assigns[match.group(1)] = match.group(2)
                continue
            match = INPUT_RE.match(line)
            if match:
                inputs.add(match.group(1))
    if current is not None:
        sys.exit(f"{path}: instance {current['name']} not closed")
    return instances, assigns, inputs


# ============================================================================
# Tracing
# ============================================================================

def build_drivers(instances, outputs):
    """Map of each net to the instance and pin that drive it."""
    drivers = {}
    for instance in instances:
        cell_outputs = outputs.get(instance["cell"])
        for pin, net in instance["pins"].items():
            is_output = pin in cell_outputs if cell_outputs is not None else pin.endswith("_out")
            if not is_output or net.startswith("{"):
                continue
            drivers[net] = (instance, pin)
    return drivers


def trace(net, drivers, assigns, inputs):
    """Root of a net behind buffers, inverters and assigns, as (kind, name)."""
    seen = set()
    while True:
        if net in seen:
            return ("loop", net)
        seen.add(net)
        if net in assigns:
            net = assigns[net]
            continue
        if re.fullmatch(r"1'b[01]", net):
            return ("constant", net)
        if net in inputs:
            return ("port", net)
        if net not in drivers:
            return ("undriven", net)
        instance, _ = drivers[net]
        cell = instance["cell"]
        if PASS_CELL_RE.match(cell):
            net = instance["pins"]["A"]
            continue
        if FLOP_RE.match(cell):
            return ("flop", instance["name"])
        if TIE_RE.match(cell):
            return ("constant", cell)
        return ("logic", f"{cell} {instance['name']}")


# ============================================================================
# Check
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--clock", required=True)
    parser.add_argument("--reset", required=True)
    parser.add_argument("--cells", nargs="+", required=True)
    args = parser.parse_args()

    outputs = read_outputs(args.cells)
    if not outputs:
        sys.exit("no cell models read")
    instances, assigns, inputs = read_netlist(args.netlist)
    drivers = build_drivers(instances, outputs)
    flops = [instance for instance in instances if FLOP_RE.match(instance["cell"])]
    if not flops:
        sys.exit(f"{args.netlist}: no flops found")

    errors = []
    clear_roots = {}
    clock_count = 0
    for flop in flops:
        for pin in CLOCK_PINS:
            if pin not in flop["pins"]:
                errors.append(f"{flop['name']}: no {pin} pin")
                continue
            root = trace(flop["pins"][pin], drivers, assigns, inputs)
            if root != ("port", args.clock):
                errors.append(f"{flop['name']}.{pin} comes from {root[0]} {root[1]}")
            clock_count += 1
        for pin in CLEAR_PINS:
            if pin not in flop["pins"]:
                continue
            root = trace(flop["pins"][pin], drivers, assigns, inputs)
            allowed = root == ("port", args.reset) or root[0] in ("flop", "constant")
            if not allowed:
                errors.append(f"{flop['name']}.{pin} comes from {root[0]} {root[1]}")
                continue
            key = "constant" if root[0] == "constant" else f"{root[0]} {root[1]}"
            clear_roots[key] = clear_roots.get(key, 0) + 1

    # A flop that drives clears must itself be cleared by the reset port alone
    for key in clear_roots:
        if not key.startswith("flop "):
            continue
        name = key[len("flop "):]
        source = next(instance for instance in flops if instance["name"] == name)
        for pin in CLEAR_PINS:
            if pin in source["pins"]:
                root = trace(source["pins"][pin], drivers, assigns, inputs)
                if root != ("port", args.reset) and root[0] != "constant":
                    errors.append(f"clear source {name}.{pin} comes from {root[0]} {root[1]}")

    print(f"{len(flops)} flops, {clock_count} clock pins from {args.clock}")
    for key, count in sorted(clear_roots.items(), key=lambda item: -item[1]):
        print(f"{count:8d} clear pins from {key}")
    for error in errors[:20]:
        print(f"error: {error}")
    if errors:
        print(f"FAIL {len(errors)} clock or clear pins reached through logic")
        return 1
    print("PASS every clock and clear pin is driven through buffers and inverters only")
    return 0


if __name__ == "__main__":
    sys.exit(main())
