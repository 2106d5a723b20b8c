"""Build geometry, address fields and ring distances of one configuration."""

PA_BITS = 44
LINE_BYTES = 64
PAGE_BYTES = 4096
LINES_PER_PAGE = PAGE_BYTES // LINE_BYTES
WAYS = 16
BEAT_BYTES = 32


def log2(value):
    return value.bit_length() - 1


class Geometry:
    def __init__(self, num_banks=16, bank_bytes=2097152, ring_data_w=512, remap_entries=None):
        if num_banks not in (4, 8, 16):
            raise ValueError(f"NUM_BANKS {num_banks}")
        if bank_bytes & (bank_bytes - 1) or not 65536 <= bank_bytes <= 2097152:
            raise ValueError(f"BANK_BYTES {bank_bytes}")
        if remap_entries is None:
            remap_entries = min(1024, bank_bytes // 512)
        self.num_banks = num_banks
        self.bank_bytes = bank_bytes
        self.ring_data_w = ring_data_w
        self.remap_entries = remap_entries
        self.num_clusters = num_banks // 2
        self.num_cores = num_banks
        self.bank_bits = log2(num_banks)
        self.sets = bank_bytes // (WAYS * LINE_BYTES)
        self.page_sets = self.sets // LINES_PER_PAGE
        self.page_set_bits = log2(self.page_sets)
        self.num_stops = self.num_clusters + 2

    # Addresses

    @staticmethod
    def line_of(address):
        return address >> 6

    @staticmethod
    def page_of(address):
        return address >> 12

    def home_bank(self, address):
        return (address >> 12) & (self.num_banks - 1)

    @staticmethod
    def bridge_of(address):
        return (address >> 12) & 1

    def address(self, page, line_in_page=0):
        return (page << 12) | (line_in_page << 6)

    # Ring stops: M0, first half of the clusters, M1, second half

    def cluster_stop(self, cluster):
        if cluster < self.num_clusters // 2:
            return cluster + 1
        return cluster + 2

    def bridge_stop(self, bridge):
        return self.num_clusters // 2 + 1 if bridge else 0

    def bank_stop(self, bank):
        return self.cluster_stop(bank // 2)

    def core_stop(self, core):
        return self.cluster_stop(core // 2)

    def hops(self, stop_a, stop_b):
        distance = abs(stop_a - stop_b)
        return min(distance, self.num_stops - distance)

    def is_local(self, core, bank):
        return bank // 2 == core // 2

    def farthest_bank(self, core):
        stop = self.core_stop(core)
        return max(range(self.num_banks), key=lambda bank: (self.hops(stop, self.bank_stop(bank)), -bank))

    # CONFIG register as the registers table defines it

    def config_register(self):
        value = self.bank_bits
        value |= log2(self.bank_bytes) << 8
        value |= (1 if self.ring_data_w == 512 else 0) << 16
        value |= (self.remap_entries // 8) << 20
        return value

    def parameters(self):
        return {
            "NUM_BANKS": self.num_banks,
            "BANK_BYTES": self.bank_bytes,
            "RING_DATA_W": self.ring_data_w,
            "REMAP_ENTRIES": self.remap_entries,
        }
