#!/usr/bin/env python3
"""Unit checks of how dv/run_tests.py judges a listed test and of the result
lines that dv/cpr/run_cpr.py prints for it."""
import contextlib
import io
import os
import sys
import unittest

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "cpr"))

import run_tests  # noqa: E402
import run_cpr  # noqa: E402

PLAN = ["simulation", "model", "stream", "acquisition", "marks", "registers"]


def run_log(failed=(), details=None, plan=PLAN, end=True, extra=()):
    """The output of a run that reports every planned check."""
    details = details or {}
    lines = ["[case] building", "CHECK-PLAN " + " ".join(plan)]
    for name in plan:
        if name in failed:
            lines.append(f"CHECK {name} FAIL {details.get(name, 'seen wrong')}")
        else:
            lines.append(f"CHECK {name} PASS")
    lines += list(extra)
    if end:
        lines.append("CHECK-END")
    return "\n".join(lines) + "\n"


def entry(checks="acquisition"):
    return run_tests.parse_known_failures([f"cpr_case {checks} acquires late"])["cpr_case"]


class Classify(unittest.TestCase):
    def judge(self, text, code=1, timed_out=False, listed=None):
        return run_tests.classify(code, timed_out, text, listed or entry())

    def assertFails(self, result, words):
        status, reasons = result
        self.assertEqual(status, "FAIL")
        self.assertTrue(any(words in reason for reason in reasons), reasons)

    # KNOWN FAILURE
    def test_only_the_excused_check_failed(self):
        status, notes = self.judge(run_log(failed=["acquisition"]))
        self.assertEqual(status, "KNOWN-FAIL")
        self.assertIn("passed: simulation model stream marks registers", notes)

    def test_every_excused_check_failed(self):
        status, _ = self.judge(run_log(failed=["acquisition", "marks"]),
                               listed=entry("acquisition,marks"))
        self.assertEqual(status, "KNOWN-FAIL")

    # OTHER FAILED CHECKS
    def test_model_mismatch_fails(self):
        self.assertFails(self.judge(run_log(failed=["acquisition", "model"])),
                         "check model failed")

    def test_simulation_failure_fails(self):
        self.assertFails(self.judge(run_log(failed=["acquisition", "simulation"])),
                         "check simulation failed")

    def test_any_other_target_fails(self):
        for name in ("stream", "marks", "registers"):
            self.assertFails(self.judge(run_log(failed=["acquisition", name])),
                             f"check {name} failed")

    def test_other_check_alone_fails(self):
        self.assertFails(self.judge(run_log(failed=["model"])), "check model failed")

    # INCOMPLETE RUNS
    def test_time_out_fails(self):
        self.assertFails(self.judge(run_log(failed=["acquisition"]), code=-9, timed_out=True),
                         "time-out")

    def test_crash_without_end_fails(self):
        text = run_log(failed=["acquisition"], end=False) + "Traceback (most recent call last):\n"
        self.assertFails(self.judge(text), "did not complete")

    def test_killed_run_fails(self):
        for code in (-9, -11, 2, 124):
            self.assertFails(self.judge(run_log(failed=["acquisition"]), code=code),
                             f"exit code {code}")

    def test_no_result_lines_fails(self):
        self.assertFails(self.judge("[case] FAIL\n"), "no CHECK-PLAN line")

    def test_missing_check_fails(self):
        text = run_log(failed=["acquisition"]).replace("CHECK model PASS\n", "")
        self.assertFails(self.judge(text), "checks not reported: model")

    def test_unparsable_line_fails(self):
        for line in ("CHECK model MAYBE", "CHECK Model PASS", "CHECK-DONE", "CHECK model"):
            text = run_log(failed=["acquisition"], extra=[line])
            self.assertFails(self.judge(text), "unparsable result line")

    def test_unplanned_check_fails(self):
        text = run_log(failed=["acquisition"], extra=["CHECK frames PASS"])
        self.assertFails(self.judge(text), "check frames reported but not planned")

    def test_repeated_check_fails(self):
        text = run_log(failed=["acquisition"], extra=["CHECK model FAIL 3 mismatches"])
        self.assertFails(self.judge(text), "check model reported twice")

    def test_line_after_end_fails(self):
        text = run_log(failed=["acquisition"]) + "CHECK model FAIL late\n"
        self.assertFails(self.judge(text), "after CHECK-END")

    def test_result_before_plan_fails(self):
        text = "CHECK model PASS\n" + run_log(failed=["acquisition"])
        self.assertFails(self.judge(text), "before CHECK-PLAN")

    def test_exit_0_with_failed_check_fails(self):
        self.assertFails(self.judge(run_log(failed=["acquisition"]), code=0),
                         "exit code 0 although checks failed")

    # EXCUSED CHECK PASSES
    def test_excused_check_passing_fails(self):
        self.assertFails(self.judge(run_log(), code=0), "excused check acquisition passed")

    def test_one_of_two_excused_checks_passing_fails(self):
        self.assertFails(self.judge(run_log(failed=["acquisition"]),
                                    listed=entry("acquisition,marks")),
                         "excused check marks passed")

    def test_excused_check_not_planned_fails(self):
        self.assertFails(self.judge(run_log(failed=["acquisition"]),
                                    listed=entry("acquisition,frequency")),
                         "excused checks not planned by the run: frequency")

    # ENTRIES
    def test_entry_without_checks_fails(self):
        # A reason in the old format reads its first word as the excused check.
        listed = run_tests.parse_known_failures(
            ["cpr_case at +5 MHz the first candidate comes late"])["cpr_case"]
        self.assertFails(self.judge(run_log(failed=["acquisition"]), listed=listed),
                         "excused checks not planned by the run: at")

    def test_entry_without_reason_fails(self):
        listed = run_tests.parse_known_failures(["cpr_case acquisition"])["cpr_case"]
        self.assertFails(self.judge(run_log(failed=["acquisition"]), listed=listed),
                         "does not give the excused checks and a reason")

    def test_bad_check_list_fails(self):
        for checks in ("acquisition,", "Acquisition", "acquisition;model"):
            listed = run_tests.parse_known_failures([f"cpr_case {checks} late"])["cpr_case"]
            self.assertFails(self.judge(run_log(failed=["acquisition"]), listed=listed),
                             "does not give the excused checks")

    def test_entry_listed_twice_fails(self):
        listed = run_tests.parse_known_failures(["cpr_case acquisition late",
                                                 "cpr_case model wrong"])["cpr_case"]
        self.assertFails(self.judge(run_log(failed=["acquisition"]), listed=listed),
                         "listed twice")

    def test_project_list_parses(self):
        with open(run_tests.KNOWN_FAILURES) as handle:
            entries = run_tests.parse_known_failures(handle.readlines())
        for name, listed in entries.items():
            self.assertIsNone(listed.error, name)
            self.assertTrue(listed.checks and listed.reason.strip(), name)


class CprResults(unittest.TestCase):
    def test_result_lines_read_back(self):
        output = io.StringIO()
        with contextlib.redirect_stdout(output):
            checks = run_cpr.Checks(PLAN)
            checks.report("simulation", True)
            checks.report("model", True)
            checks.report("acquisition", False, "acquired at frame 3,\nmore than 2 headers")
            code = checks.finish("not run, the simulation failed")
        self.assertEqual(code, 1)
        plan, results, problems = run_tests.read_checks(output.getvalue())
        self.assertEqual((plan, problems), (PLAN, []))
        self.assertEqual(results["acquisition"],
                         ("FAIL", "acquired at frame 3, more than 2 headers"))
        self.assertEqual(results["registers"], ("FAIL", "not run, the simulation failed"))

    def test_every_check_passed_exits_0(self):
        with contextlib.redirect_stdout(io.StringIO()):
            checks = run_cpr.Checks(["simulation", "model"])
            checks.report("simulation", True)
            checks.report("model", True)
            self.assertEqual(checks.finish("not run"), 0)

    def test_simulation_result(self):
        good = "TB_RESULT errors=0 cycles=100 beats=90\n"
        system = good + "SYSTEM_RESULT errors=0\n"
        cases = [
            (0, good, False, True),
            (0, "TB_RESULT errors=2 cycles=100 beats=90\n", False, False),
            (0, "TB_RESULT errors=10 cycles=100 beats=90\n", False, False),
            (0, "", False, False),
            (0, good + good, False, False),
            (1, good, False, False),
            (124, good, False, False),
            (-6, "", False, False),
            (0, system, True, True),
            (0, good, True, False),
            (0, good + "SYSTEM_RESULT errors=1\n", True, False),
        ]
        for code, text, with_system, expected in cases:
            passed, _ = run_cpr.simulation_result(code, text, with_system)
            self.assertEqual(passed, expected, (code, text, with_system))

    def test_simulation_detail(self):
        _, detail = run_cpr.simulation_result(1, "TB_RESULT errors=1 cycles=9 beats=8\n", False)
        self.assertEqual(detail, "exit 1, TB_RESULT errors=1")
        _, detail = run_cpr.simulation_result(124, "", False)
        self.assertEqual(detail, "time-out, 0 TB_RESULT lines")


if __name__ == "__main__":
    unittest.main(verbosity=2)
