"""Destination choice from the architecture description: ring distance, proximity and load."""

CANDIDATES = 4


class PlaceModel:
    def __init__(self, num_banks, bank_id):
        self.num_banks = num_banks
        self.clusters = num_banks // 2
        self.stops = self.clusters + 2
        self.bank_id = bank_id
        self.table = {v: self.nearest(v) for v in range(1 << self.clusters)}

    def stop(self, cluster):
        """M0, the first half of the clusters, M1, then the rest."""
        half = self.clusters // 2
        return cluster + 1 if cluster < half else cluster + 2

    def distance(self, a, b):
        d = abs(a - b)
        return min(d, self.stops - d)

    def nearest(self, sharers):
        def total(bank):
            return sum(self.distance(self.stop(bank // 2), self.stop(c))
                       for c in range(self.clusters) if (sharers >> c) & 1)
        return sorted(range(self.num_banks), key=lambda b: (total(b), b))[:CANDIDATES]

    def decide(self, shared, cluster, sharers, loads):
        """('cancel', None) or ('move', destination bank)."""
        if shared:
            candidates = self.table[sharers]
            if self.bank_id in candidates:
                return "cancel", None
        else:
            candidates = [2 * cluster, 2 * cluster + 1]
        best = candidates[0]
        for bank in candidates[1:]:
            if loads[bank] < loads[best]:
                best = bank
        return "move", best
