# Saves this process's risk gate cover point bins for the coverage report

import json

import cocotb
from cocotb_coverage.coverage import CoverPoint, coverage_db

# Importing the cover points also hooks them into every environment, so the
# test modules of this process sample them
from risk import cover

EXPORT_FILE = "cover_points.json"


@cocotb.test()
async def export_cover_points(dut):
    bins = {}
    for name in coverage_db:
        point = coverage_db[name]
        if isinstance(point, CoverPoint) and name.startswith("risk."):
            bins[name] = {str(label): hits for label, hits in point.detailed_coverage.items()}
    missing = sorted(set(cover.POINTS) - set(bins))
    assert not missing, f"cover points of the test plan not defined: {', '.join(missing)}"

    with open(EXPORT_FILE, "w") as handle:
        json.dump(bins, handle, indent=1, sort_keys=True)
    with open(EXPORT_FILE) as handle:
        assert json.load(handle) == bins, f"{EXPORT_FILE} does not read back"
