"""Counter entry of one frame and the triggers it fires."""

COUNTER_MAX = 63
SINCE_JOIN_MAX = 255


class CounterEntry:
    """One counter table entry, updated by every demand access served at the frame's bank.

    An entry starts from zeros. The maximum cluster changes only when another
    cluster's counter passes the maximum, so of two equal counters the first
    to get there stays the maximum. The triggers are checked only for a
    cluster that is not local to the bank.
    """

    def __init__(self, num_clusters):
        self.counts = [0] * num_clusters
        self.max_cluster = 0
        self.sharers = set()
        self.since_join = 0

    @property
    def maximum(self):
        return self.counts[self.max_cluster]

    @property
    def second(self):
        return max((count for cluster, count in enumerate(self.counts) if cluster != self.max_cluster), default=0)

    def access(self, cluster, local, t1, t2):
        """Count one access and give the trigger it fires: "solo", "shared" or None."""
        self.counts[cluster] = min(COUNTER_MAX, self.counts[cluster] + 1)
        if cluster != self.max_cluster and self.counts[cluster] > self.maximum:
            self.max_cluster = cluster
        if cluster in self.sharers:
            self.since_join = min(SINCE_JOIN_MAX, self.since_join + 1)
        else:
            self.sharers.add(cluster)
            self.since_join = 0
        if local:
            return None

        gap = self.maximum - self.second
        if len(self.sharers) > 1 and gap < t1 and self.since_join > t2:
            return "shared"
        if (len(self.sharers) == 1 or gap >= t1) and cluster == self.max_cluster:
            return "solo"
        return None
