# Saves this process's cover point bins for the coverage report

import json

import cocotb
from cocotb_coverage.coverage import CoverPoint, coverage_db

# Defines the cover points even when the module under test never sampled them
from tb import scoreboard  # noqa: F401

EXPORT_FILE = "cover_points.json"


@cocotb.test()
async def export_cover_points(dut):
    bins = {}
    for name in coverage_db:
        point = coverage_db[name]
        if isinstance(point, CoverPoint):
            bins[name] = {str(label): hits for label, hits in point.detailed_coverage.items()}
    assert any(name.startswith("adm.") for name in bins), "no cover point of the test plan is defined"

    with open(EXPORT_FILE, "w") as handle:
        json.dump(bins, handle, indent=1, sort_keys=True)
    with open(EXPORT_FILE) as handle:
        assert json.load(handle) == bins, f"{EXPORT_FILE} does not read back"
