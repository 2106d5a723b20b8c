"""Counter entry triggers on hand-written access sequences."""

from model.heat import CounterEntry


def test_solo_trigger_of_the_architecture_example():
    # T1 = 4 at bank 0: cluster 2 reads once, then cluster 1 five times
    entry = CounterEntry(8)
    assert entry.access(2, False, 4, 255) == "solo"
    fired = [entry.access(1, False, 4, 255) for _ in range(5)]
    assert fired == [None, None, None, None, "solo"]
    assert (entry.maximum, entry.second, entry.max_cluster) == (5, 1, 1)


def test_local_accesses_count_without_triggers():
    entry = CounterEntry(2)
    assert entry.access(1, True, 1, 0) is None
    assert entry.counts == [0, 1] and entry.max_cluster == 1


def test_equal_counters_keep_the_first_maximum():
    entry = CounterEntry(4)
    entry.access(3, False, 8, 255)
    assert entry.access(0, False, 8, 255) is None
    assert entry.max_cluster == 3


def test_sharer_trigger_after_t2_accesses():
    entry = CounterEntry(4)
    entry.access(0, True, 4, 2)
    entry.access(1, True, 4, 2)
    fired = [entry.access(2, False, 4, 2) for _ in range(4)]
    assert fired == [None, None, None, "shared"]
    assert entry.since_join == 3


def test_counters_saturate():
    entry = CounterEntry(2)
    for _ in range(70):
        entry.access(0, True, 1, 0)
    assert entry.counts[0] == 63
    assert entry.since_join == 69
