#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the sampler, through the engine's report."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))

import coverage_report  # noqa: E402

coverage_report.EXCLUDED_UNITS = {
    "cfg": "the engine's build package, compiled only for the testbench classes it shares",
}

# Code of the sampler that no simulation can reach, in the form the engine's
# report takes: (file, first text, last text, reason)
coverage_report.EXCLUDED_CODE = []

coverage_report.PLAN_COVERGROUPS = ["smp_poly_cg", "smp_abort_cg", "smp_stall_cg"]

if __name__ == "__main__":
    sys.exit(coverage_report.main())
