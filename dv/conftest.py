import os
import re
import sys
from pathlib import Path


DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))

# Entries whose model takes longest to compile and run start first, so that
# the parallel workers finish together. make test hands the workers one entry
# at a time (--maxschedchunk 1), so this order holds. Weights are minutes of
# CPU time for build and run, from build/sim/timing.tsv and the cocotb
# results of a make test on two cores. The top-level entries after
# test_top_small share its model, so their weight is the simulation alone.
WEIGHTS = [
    (r"test_top_(bank_throughput|latency_full|sweep(_migration)?\[b16_)|test_hazard_starvation_sixteen", 40),
    (r"test_top_small\b", 52),
    (r"test_ring\[16-", 13),
    (r"test_mig_tables\b", 9),
    (r"test_ring\[8-", 6),
    (r"test_mig_latency\b", 4),
    (r"test_ring\[4-", 4),
    (r"test_top_sweep(_migration)?\[b8_", 15),
    (r"test_top_sweep(_migration)?\[b4_256k_remap128", 8),
    (r"test_hazard_exchange_open_misses", 10),
    (r"test_zl2_bank_", 2),
    (r"test_zl2_(tagdir|agent)", 1),
    (r"test_zl2_(mem|remap|mshr|data|csr)", 0.5),
    (r"test_mig_(random|corners)\b", 1),
]

def weight(item):
    # Skipped entries and the model's own checks take no simulator time
    if any(mark.args and mark.args[0] is True for mark in item.iter_markers("skipif")):
        return -2
    if item.nodeid.startswith("dv/model/"):
        return -1
    for pattern, minutes in WEIGHTS:
        if re.search(pattern, item.nodeid):
            return minutes
    return 0


def pytest_configure(config):
    # One timing table and one set of coverage files per run, written by
    # zl2_sim in every worker
    if not hasattr(config, "workerinput"):
        import shutil

        import zl2_sim

        (zl2_sim.build_root() / "timing.tsv").unlink(missing_ok=True)
        shutil.rmtree(zl2_sim.coverage_root(), ignore_errors=True)


def pytest_collection_modifyitems(items):
    items.sort(key=weight, reverse=True)

    # pytest-xdist starts each worker with two entries, the first two for the
    # first worker and so on, and a worker runs them in turn. Each worker
    # therefore starts with one of the longest entries and one of the
    # shortest, rather than with two long ones.
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    if 1 < workers and 2 * workers <= len(items):
        longest, shortest = items[:workers], items[-workers:][::-1]
        items[:] = [item for pair in zip(longest, shortest) for item in pair] + items[workers:-workers]


