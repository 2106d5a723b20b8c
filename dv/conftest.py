import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

# Entries whose model takes longest to compile and run start first, so that
# the parallel workers finish together. Weights are rough minutes on one core.
WEIGHTS = [
    (r"test_ring\[16-", 12),
    (r"test_top_small\b", 10),
    (r"test_zl2_bank_full_ring", 9),
    (r"test_ring\[8-", 6),
    (r"test_zl2_bank_half_ring_small", 5),
    (r"test_zl2_tagdir", 4),
    (r"test_zl2_agent\[16-", 4),
    (r"test_ring\[4-", 3),
    (r"test_zl2_agent", 3),
    (r"test_zl2_mem\[", 2),
    (r"test_zl2_remap\[16-", 2),
    (r"test_zl2_(remap|mshr|data|csr)", 1),
]


def weight(item):
    for pattern, minutes in WEIGHTS:
        if re.search(pattern, item.nodeid):
            return minutes
    return 0


def pytest_collection_modifyitems(items):
    items.sort(key=weight, reverse=True)
