#!/usr/bin/env python3
# ============================================================================
# test_pnr_check.py : layout report check on made-up runs
# ============================================================================

import json
import subprocess
import sys
import tempfile
import unittest
from pathlib import Path

CHECK = Path(__file__).resolve().parent / "pnr_check.py"
UNIT = "mln_scrubber"
RULE = "# " + "=" * 76

GROUPS_PASS = {
    "Setup WC": [("asynchronous", "1025.74"), ("clk", "16.21")],
    "Hold WC": [("asynchronous", "61.98"), ("clk", "23.59")],
    "Setup BC": [("asynchronous", "1175.95"), ("clk", "56.53")],
    "Hold BC": [("asynchronous", "21.92"), ("clk", "13.58")],
}

HOLD_WC_ENDPOINT = "row_req_q[0]$_DFF_PN0_/D (DFFASRHQNx1_ASAP7_75t_R)  111.11  108.70   -2.41 (VIOLATED)"


# ============================================================================
# Made-up run folder
# ============================================================================


def section(title, lines):
    return ["", RULE, f"# {title}", RULE] + lines + [""]


def group_lines(groups):
    return ["Group                                  Slack", "-" * 44] + [
        f"{name:30} {slack:>13}" for name, slack in groups
    ]


def endpoint_lines(check, endpoints):
    if not endpoints:
        return ["No paths found."]
    kind = "max_delay/setup" if check == "Setup" else "min_delay/hold"
    return [
        f"{kind} group clk",
        "",
        "                                     Required  Actual",
        "Endpoint                               Delay   Delay   Slack",
        "-" * 60,
    ] + endpoints


def summary(groups=None, endpoints=None, extra=None, drop=None):
    groups = groups or GROUPS_PASS
    endpoints = endpoints or {}
    extra = extra or {}
    lines = [f"design {UNIT}"]
    for title in ("Setup WC", "Hold WC", "Setup BC", "Hold BC"):
        if title == drop:
            continue
        lines += section(title, group_lines(groups[title]) + extra.get(title, []))
        lines += section(
            f"{title} failing endpoints",
            endpoint_lines(title.split()[0], endpoints.get(title, [])),
        )
    lines += section("Routing", ["unrouted nets 0"])
    lines += section("End", [])
    return "\n".join(lines) + "\n"


def make_run(root, text):
    run = root / UNIT
    base = f"asap7/{UNIT}/base"
    reports = run / "reports" / base
    logs = run / "logs" / base
    reports.mkdir(parents=True)
    logs.mkdir(parents=True)
    (run / "commit.txt").write_text("634bd87ebee4a4d5b1f0c6d2a9e8f7a6b5c4d3e2\n")
    (run / "seconds.txt").write_text("46\n")
    (reports / "pnr_summary.rpt").write_text(text)
    (reports / "5_route_drc.rpt").write_text("")
    (logs / "5_2_route.json").write_text(json.dumps({"detailedroute__route__drc_errors": 0}))
    (logs / "6_report.json").write_text(
        json.dumps(
            {
                "finish__design__instance__count__stdcell": 663,
                "finish__design__instance__count__macros": 0,
                "finish__design__instance__area": 61.9,
                "finish__design__instance__utilization": 0.42,
            }
        )
    )


def run_check(text):
    with tempfile.TemporaryDirectory() as folder:
        make_run(Path(folder), text)
        result = subprocess.run(
            [sys.executable, str(CHECK), folder, UNIT], capture_output=True, text=True
        )
    return result.returncode, result.stdout


# ============================================================================
# Cases
# ============================================================================


class PnrCheckTest(unittest.TestCase):
    def test_clean_run_passes(self):
        code, output = run_check(summary())
        self.assertEqual(code, 0, output)
        self.assertIn("PASS layout", output)
        row = output.splitlines()[1].split()
        self.assertEqual(row[0], UNIT)
        self.assertEqual(row[5:9], ["16.2", "0.0", "23.6", "56.5"])
        self.assertEqual(row[9], "13.6")

    def test_hold_at_slow_corner_fails(self):
        groups = dict(GROUPS_PASS, **{"Hold WC": [("asynchronous", "61.98"), ("clk", "-2.41")]})
        code, output = run_check(summary(groups, {"Hold WC": [HOLD_WC_ENDPOINT]}))
        self.assertEqual(code, 1, output)
        self.assertIn(f"FAIL {UNIT}: hold slack -2.4 ps at WC, 1 failing endpoints, "
                      "worst row_req_q[0]$_DFF_PN0_/D", output)

    def test_setup_at_fast_corner_fails(self):
        endpoint = "scrub_icache_req_o[9] (output)  -1192.15  -1190.15   -2.00 (VIOLATED)"
        groups = dict(GROUPS_PASS, **{"Setup BC": [("asynchronous", "1175.95"), ("clk", "-2.00")]})
        code, output = run_check(summary(groups, {"Setup BC": [endpoint]}))
        self.assertEqual(code, 1, output)
        self.assertIn("setup slack -2.0 ps at BC", output)

    def test_negative_slack_without_endpoint_fails(self):
        groups = dict(GROUPS_PASS, **{"Setup BC": [("asynchronous", "1175.95"), ("clk", "-2.00")]})
        code, output = run_check(summary(groups))
        self.assertEqual(code, 1, output)
        self.assertIn("no failing endpoint is listed", output)

    def test_missing_section_fails(self):
        code, output = run_check(summary(drop="Hold WC"))
        self.assertEqual(code, 1, output)
        self.assertIn("section Hold WC missing", output)

    def test_unparsed_line_fails(self):
        code, output = run_check(summary(extra={"Setup BC": ["Error: unknown corner BC"]}))
        self.assertEqual(code, 1, output)
        self.assertIn("unparsed line in Setup BC", output)


if __name__ == "__main__":
    unittest.main()
