"""Page access counters of one bank and the frame choice, from the architecture description."""

WAYS = 16
COUNT_MAX = 63
SINCE_MAX = 255
CPN_W = 33
LFSR_SEED = 0xACE1


def log2(value):
    return max(0, (value - 1).bit_length())


class Geometry:
    def __init__(self, num_banks, bank_bytes, bank_id):
        self.num_banks = num_banks
        self.clusters = num_banks // 2
        self.bank_id = bank_id
        self.bank_w = max(1, log2(num_banks))
        self.cluster_w = max(1, log2(self.clusters))
        sets = bank_bytes // (WAYS * 64)
        self.page_set_w = log2(sets) - 6
        self.page_sets = 1 << self.page_set_w
        self.tag_w = CPN_W - self.bank_w - self.page_set_w
        self.entry_w = (1 + self.tag_w + 6 * self.clusters + 12 + self.cluster_w
                        + self.clusters + 8 + 2)

    def split(self, cpn):
        """(page set, tag) of a frame of this bank."""
        page_set = (cpn >> self.bank_w) & (self.page_sets - 1)
        return page_set, cpn >> (self.bank_w + self.page_set_w)

    def frame(self, page_set, tag):
        return (tag << (self.bank_w + self.page_set_w)) | (page_set << self.bank_w) | self.bank_id

    def phantom(self, page_set, way):
        return self.frame(page_set, (1 << (self.tag_w - 1)) | way)


class Entry:
    def __init__(self, clusters, tag):
        self.tag = tag
        self.counts = [0] * clusters
        self.max_cluster = 0
        self.sharers = 0
        self.since = 0
        self.pin = 0

    def access(self, cluster):
        self.counts[cluster] = min(COUNT_MAX, self.counts[cluster] + 1)
        # The maximum cluster changes only when another counter passes it
        if self.counts[cluster] > self.counts[self.max_cluster]:
            self.max_cluster = cluster
        if not (self.sharers >> cluster) & 1:
            self.sharers |= 1 << cluster
            self.since = 0
        else:
            self.since = min(SINCE_MAX, self.since + 1)

    @property
    def max(self):
        return self.counts[self.max_cluster]

    @property
    def second(self):
        others = [c for i, c in enumerate(self.counts) if i != self.max_cluster]
        return max(others) if others else 0

    def pack(self, geo):
        """Entry bits in the documented field order, valid at bit 0 and parity on top."""
        fields = []
        fields.append((self.tag, geo.tag_w))
        for count in self.counts:
            fields.append((count, 6))
        fields += [(self.max, 6), (self.second, 6), (self.max_cluster, geo.cluster_w),
                   (self.sharers, geo.clusters), (self.since, 8)]
        body, width = 0, 0
        for value, bits in fields:
            body |= value << width
            width += bits
        parity = bin(body).count("1") & 1
        return 1 | (body << 1) | (self.pin << (width + 1)) | (parity << (width + 2))

    @classmethod
    def unpack(cls, geo, value, tag):
        entry = cls(geo.clusters, tag)
        pos = 1 + geo.tag_w
        for c in range(geo.clusters):
            entry.counts[c] = (value >> pos) & 63
            pos += 6
        pos += 12
        entry.max_cluster = (value >> pos) & ((1 << geo.cluster_w) - 1)
        pos += geo.cluster_w
        entry.sharers = (value >> pos) & ((1 << geo.clusters) - 1)
        pos += geo.clusters
        entry.since = (value >> pos) & 255
        pos += 8
        entry.pin = (value >> pos) & 1
        return entry


class Plru:
    """16-way tree: node n has children 2n+1 and 2n+2, a bit of 1 points the victim right."""

    @staticmethod
    def victim(state, allowed):
        if not allowed:
            return None
        node, lo, size = 0, 0, WAYS
        while size > 1:
            half = size // 2
            left_ok = any((allowed >> w) & 1 for w in range(lo, lo + half))
            right_ok = any((allowed >> w) & 1 for w in range(lo + half, lo + size))
            right = (state >> node) & 1
            if right and not right_ok:
                right = 0
            if not right and not left_ok:
                right = 1
            node = 2 * node + 1 + right
            lo += half if right else 0
            size = half
        return lo

    @staticmethod
    def touch(state, way):
        node, lo, size = 0, 0, WAYS
        while size > 1:
            half = size // 2
            upper = way >= lo + half
            state = (state & ~(1 << node)) | ((0 if upper else 1) << node)
            node = 2 * node + 1 + int(upper)
            lo += half if upper else 0
            size = half
        return state


class HeatModel:
    def __init__(self, geo):
        self.geo = geo
        self.reset()

    def reset(self):
        self.sets = [[None] * WAYS for _ in range(self.geo.page_sets)]
        self.bad = set()
        self.lru = [0] * self.geo.page_sets
        self.lfsr = LFSR_SEED
        self.mru = 0
        self.ctrl = 0x6
        self.t1 = 8
        self.t2 = 32

    @property
    def load(self):
        return sum(e is not None for row in self.sets for e in row)

    def find(self, cpn):
        page_set, tag = self.geo.split(cpn)
        for way, entry in enumerate(self.sets[page_set]):
            if entry is not None and entry.tag == tag:
                return page_set, tag, way
        return page_set, tag, None

    def allocate(self, page_set, tag):
        """Lowest invalid way, else the pseudo-LRU way among unpinned entries, else None.

        A phantom frame only ever takes the way its tag names, unless that way is pinned.
        """
        row = self.sets[page_set]
        if tag >> 4 == 1 << (self.geo.tag_w - 5):
            way = tag & (WAYS - 1)
            return None if row[way] is not None and row[way].pin else way
        for way in range(WAYS):
            if row[way] is None:
                return way
        allowed = sum(1 << w for w in range(WAYS) if not row[w].pin)
        return Plru.victim(self.lru[page_set], allowed)

    def corrupt(self, page_set, way):
        """The entry's stored bits fail their parity check."""
        self.bad.add((page_set, way))

    def place(self, page_set, way, entry):
        self.sets[page_set][way] = entry
        self.bad.discard((page_set, way))

    def touch(self, page_set, way):
        self.lru[page_set] = Plru.touch(self.lru[page_set], way)

    def access(self, cpn, core):
        """Apply one access; returns the trigger (shared, frame, cluster, sharers) or None."""
        cluster = core // 2
        page_set, tag, way = self.find(cpn)
        self.mru = page_set
        if way is None:
            way = self.allocate(page_set, tag)
            if way is None:
                return None
            self.place(page_set, way, Entry(self.geo.clusters, tag))
        elif (page_set, way) in self.bad:
            # A parity error restarts the entry from zeros, pin bit kept
            pin = self.sets[page_set][way].pin
            self.place(page_set, way, Entry(self.geo.clusters, tag))
            self.sets[page_set][way].pin = pin
        entry = self.sets[page_set][way]
        entry.access(cluster)
        self.touch(page_set, way)
        if entry.pin or cluster == self.geo.bank_id // 2:
            return None
        many = bin(entry.sharers).count("1") > 1
        gap = entry.max - entry.second
        sharer = bool(self.ctrl & 4) and many and gap < self.t1 and entry.since > self.t2
        solo = bool(self.ctrl & 2) and (not many or gap >= self.t1) and cluster == entry.max_cluster
        if not (sharer or solo):
            return None
        return (int(sharer), cpn, cluster, entry.sharers)

    def read(self, cpn):
        page_set, tag, way = self.find(cpn)
        if way is None:
            return 0
        value = 0 if (page_set, way) in self.bad else self.sets[page_set][way].pack(self.geo)
        self.sets[page_set][way] = None
        self.bad.discard((page_set, way))
        return value

    def write(self, cpn, value):
        page_set, tag, way = self.find(cpn)
        if not value & 1:
            if way is not None:
                self.sets[page_set][way] = None
                self.bad.discard((page_set, way))
            return
        if way is None:
            way = self.allocate(page_set, tag)
            if way is None:
                return
        self.place(page_set, way, Entry.unpack(self.geo, value, tag))
        self.touch(page_set, way)

    def pin(self, cpn, value):
        page_set, tag, way = self.find(cpn)
        if way is not None:
            self.sets[page_set][way].pin = value
            return
        if value:
            way = self.allocate(page_set, tag)
            if way is None:
                return
            entry = Entry(self.geo.clusters, tag)
            entry.pin = 1
            self.place(page_set, way, entry)
            self.touch(page_set, way)

    def choose(self):
        """(ok, frame) of a frame choice."""
        pick = self.lfsr & (self.geo.page_sets - 1)
        if self.geo.page_sets > 1 and pick == self.mru:
            pick = (pick + 1) % self.geo.page_sets
        feedback = ((self.lfsr >> 15) ^ (self.lfsr >> 13) ^ (self.lfsr >> 12) ^ (self.lfsr >> 10)) & 1
        self.lfsr = ((self.lfsr << 1) | feedback) & 0xFFFF
        for page_set, row in enumerate(self.sets):
            for way in range(WAYS):
                if row[way] is None:
                    return 1, self.geo.phantom(page_set, way)
        row = self.sets[pick]
        allowed = sum(1 << w for w in range(WAYS) if not row[w].pin)
        way = Plru.victim(self.lru[pick], allowed)
        if way is None or (pick, way) in self.bad:
            return 0, None
        return 1, self.geo.frame(pick, row[way].tag)
