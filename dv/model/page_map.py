"""Forward and inverse page maps between OS pages and cache frames."""

from .geometry import LINES_PER_PAGE

PHANTOM_BIT = 1 << 32


class PageMap:
    """An OS page Q lives in frame CPN {0, Q} unless a mapping says otherwise.

    No migration runs in this version, so the maps stay empty and every lookup
    gives identity. Moves are applied with swap() so that a model of the swap
    engine can reuse the invariant checks.
    """

    def __init__(self, geometry):
        self.geometry = geometry
        self.forward = {}
        self.inverse = {}

    def reset(self):
        self.forward.clear()
        self.inverse.clear()

    def frame_of(self, page):
        return self.forward.get(page, page)

    def occupant_of(self, frame):
        return self.inverse.get(frame, frame)

    def live_bank(self, address):
        return self.frame_of(address >> 12) & (self.geometry.num_banks - 1)

    def cache_set(self, address):
        frame = self.frame_of(address >> 12)
        page_set = (frame >> self.geometry.bank_bits) & (self.geometry.page_sets - 1)
        return page_set * LINES_PER_PAGE + ((address >> 6) & (LINES_PER_PAGE - 1))

    def swap(self, page_a, page_b):
        frame_a = self.frame_of(page_a)
        frame_b = self.frame_of(page_b)
        for page, frame in ((page_a, frame_b), (page_b, frame_a)):
            if page == frame:
                self.forward.pop(page, None)
                self.inverse.pop(frame, None)
            else:
                self.forward[page] = frame
                self.inverse[frame] = page
        self.check()

    def check(self):
        for page, frame in self.forward.items():
            assert not page & PHANTOM_BIT, f"phantom page {page:#x} mapped"
            assert self.inverse.get(frame) == page, f"page {page:#x} maps to {frame:#x} without its inverse"
        for frame, page in self.inverse.items():
            assert self.forward.get(page) == frame, f"frame {frame:#x} holds {page:#x} without its forward entry"
