#!/usr/bin/env python3
# ============================================================================
# build_all.py : compile the testbench builds ahead of a parallel run
# ============================================================================

import argparse
import concurrent.futures
import importlib
import os
import sys
import time
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
sys.path[:0] = [str(DV_DIR / "tests"), str(DV_DIR / "unit"), str(DV_DIR / "iommu"), str(DV_DIR / "system")]
sys.path.append(str(DV_DIR / "iommu" / "unit"))

# Builds of each runner module; the control runner shares the top-level builds
RUNNERS = {
    "top":    ("test_top", ("test_top", "test_control")),
    "unit":   ("test_units", ("test_units",)),
    "iommu":  ("test_iommu", ("test_iommu",)),
    "system": ("test_system", ("test_system",)),
    "iommu_unit": ("test_iommu_units", ("test_iommu_units",)),
}

# Compile jobs given to each build
JOBS_PER_BUILD = 2


def wanted():
    """Every build named by a case of any runner, largest first."""
    builds = []
    for kind, (builder, users) in RUNNERS.items():
        names = set()
        for user in users:
            module = importlib.import_module(user)
            names |= {case[2] if user != "test_control" else case[1] for case in module.CASES}
        builds += [(kind, name) for name in sorted(names)]

    # The full-size build takes longest, so it starts first
    return sorted(builds, key=lambda item: (item[1] != "default", item[0] != "top", item[1]))


def compile_one(item):
    kind, name = item
    start = time.monotonic()
    module = importlib.import_module(RUNNERS[kind][0])
    module.build(name)
    return item, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=JOBS_PER_BUILD)
    parser.add_argument("builds", nargs="*", help="kind:name, for example top:small or unit:order")
    args = parser.parse_args()
    os.environ["AGL_BUILD_JOBS"] = str(JOBS_PER_BUILD)
    items = [tuple(text.split(":", 1)) for text in args.builds] or wanted()
    workers = max(1, args.jobs // JOBS_PER_BUILD)
    failed = []
    with concurrent.futures.ProcessPoolExecutor(workers) as pool:
        futures = {pool.submit(compile_one, item): item for item in items}
        for future in concurrent.futures.as_completed(futures):
            kind, name = futures[future]
            try:
                _, seconds = future.result()
                print(f"built {kind}:{name} in {seconds:.0f} s", flush=True)
            except Exception as error:  # noqa: BLE001
                print(f"BUILD FAILED {kind}:{name}: {error}", flush=True)
                failed.append(f"{kind}:{name}")
    if failed:
        sys.exit(f"{len(failed)} builds failed: {' '.join(failed)}")


if __name__ == "__main__":
    main()
