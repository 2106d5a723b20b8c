"""Forward and inverse page maps between OS pages and cache frames."""

from dataclasses import dataclass

from .geometry import LINES_PER_PAGE

PHANTOM_BIT = 1 << 32


@dataclass(frozen=True)
class MapAnswer:
    """One MAP_QUERY answer: MAP_FRAME with the phantom bit, and the MAP_RESULT flags."""

    frame: int
    moved: bool
    pinned: bool
    parity: bool = False


class PageMap:
    """An OS page Q lives in frame CPN {0, Q} unless a mapping says otherwise.

    The model learns moves from the registers: a pin that ends with DONE puts
    its page in the frame that MAP_QUERY names, and the page that the model
    had in that frame takes the page's old frame. Homing swaps and trigger
    migrations are not announced, so sync() takes a set of answers read while
    no swap runs and rebuilds the maps from them.
    """

    def __init__(self, geometry, fail=None):
        self.geometry = geometry
        self.fail = fail or self._raise
        self.forward = {}
        self.inverse = {}
        self.pins = {}
        self.exact = True
        self.notes = []

    @staticmethod
    def _raise(message):
        raise AssertionError(message)

    def reset(self):
        self.forward.clear()
        self.inverse.clear()
        self.pins.clear()

    # Lookups

    def frame_of(self, page):
        return self.forward.get(page, page)

    def occupant_of(self, frame):
        return self.inverse.get(frame, frame)

    def bank_of_frame(self, frame):
        return frame & (self.geometry.num_banks - 1)

    def live_bank(self, address):
        return self.bank_of_frame(self.frame_of(address >> 12))

    def cache_set(self, address):
        frame = self.frame_of(address >> 12)
        page_set = (frame >> self.geometry.bank_bits) & (self.geometry.page_sets - 1)
        return page_set * LINES_PER_PAGE + ((address >> 6) & (LINES_PER_PAGE - 1))

    def moved_pages(self):
        return sorted(page for page in self.forward if not page & PHANTOM_BIT)

    def is_pinned(self, page):
        return page in self.pins

    # Moves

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
            if self.inverse.get(frame) != page:
                self.fail(f"model: page {page:#x} maps to {frame:#x} without its inverse")
        for frame, page in self.inverse.items():
            if self.forward.get(page) != frame:
                self.fail(f"model: frame {frame:#x} holds {page:#x} without its forward entry")

    # Answers of MAP_QUERY

    def check_answer(self, page, answer):
        """Checks that hold for any answer read between swaps."""
        where = f"MAP_QUERY of page {page:#x}"
        if answer.parity:
            self.fail(f"{where}: parity error flagged with no error injected")
        if answer.frame != page and not answer.moved:
            self.fail(f"{where}: frame {answer.frame:#x} without the moved flag")
        if page in self.pins:
            frame = self.pins[page]
            if not answer.pinned:
                self.fail(f"{where}: pinned page answers unpinned (frame {answer.frame:#x})")
            if answer.frame != frame:
                self.fail(f"{where}: pinned page left frame {frame:#x} for {answer.frame:#x}")
        elif answer.pinned:
            self.fail(f"{where}: answers pinned, but it was never pinned or was unpinned")
        if self.exact and page not in self.forward and answer.frame != page:
            self.fail(f"{where}: the page never moved but answers frame {answer.frame:#x}, not identity")

    def pin_done(self, page, bank, answer):
        """A pin of page to bank ended with DONE, and answer was read after it."""
        self.check_pinned_answer(page, bank, answer)
        old = self.frame_of(page)
        if not self.exact:
            self.pins[page] = answer.frame
            self.sync({page: answer})
            return old
        if answer.frame != old:
            displaced = self.occupant_of(answer.frame)
            if displaced in self.pins:
                self.fail(f"pin of page {page:#x} took frame {answer.frame:#x} of pinned page {displaced:#x}")
            if displaced == page:
                self.fail(f"pin of page {page:#x}: model has the page in {old:#x} and in {answer.frame:#x}")
            self.swap(page, displaced)
        self.pins[page] = answer.frame
        return old

    def check_pinned_answer(self, page, bank, answer):
        where = f"page {page:#x} pinned to bank {bank}"
        if not answer.pinned:
            self.fail(f"{where}: MAP_RESULT.pinned is 0 after DONE")
        if self.bank_of_frame(answer.frame) != bank:
            self.fail(f"{where}: lives in frame {answer.frame:#x} of bank {self.bank_of_frame(answer.frame)}")
        for other, frame in self.pins.items():
            if other != page and frame == answer.frame:
                self.fail(f"{where}: frame {answer.frame:#x} also holds pinned page {other:#x}")
        if answer.parity:
            self.fail(f"{where}: parity error flagged with no error injected")

    def unpinned(self, page, answer):
        frame = self.frame_of(page)
        if answer.pinned:
            self.fail(f"page {page:#x} still pinned after an unpin ended with DONE")
        if answer.frame != frame:
            self.fail(f"unpin of page {page:#x} moved it from {frame:#x} to {answer.frame:#x}")
        self.pins.pop(page, None)

    def pin_failed(self, page, answer):
        """A failed pin leaves the page where it was.

        A page that was already pinned elsewhere may come out of the failure
        pinned or unpinned (see the questions in the test plan), so the model
        takes the pin bit from the answer in that case only.
        """
        frame = self.frame_of(page)
        if answer.frame != frame and (self.exact or page in self.pins):
            self.fail(f"failed pin of page {page:#x} moved it from {frame:#x} to {answer.frame:#x}")
        if page in self.pins:
            if not answer.pinned:
                self.pins.pop(page)
                self.notes.append(f"page {page:#x} lost its pin after a failed pin command")
        elif answer.pinned:
            self.fail(f"failed pin of page {page:#x} left it pinned")

    def sync(self, answers):
        """Rebuild the maps from answers read while no swap ran.

        Returns the pages that the answers show must have moved but were not
        asked about: the own pages of frames that another page now holds.
        """
        frames = {}
        for page, answer in answers.items():
            other = frames.get(answer.frame)
            if other is not None:
                self.fail(f"pages {other:#x} and {page:#x} both answer frame {answer.frame:#x}")
            frames[answer.frame] = page
            self.check_answer(page, answer)
        for page in answers:
            frame = self.forward.pop(page, None)
            if frame is not None:
                self.inverse.pop(frame, None)
        for frame, page in frames.items():
            holder = self.inverse.pop(frame, None)
            if holder is not None:
                self.forward.pop(holder, None)
        for frame, page in frames.items():
            if frame != page:
                self.forward[page] = frame
                self.inverse[frame] = page
        self.check()
        missing = []
        for frame, page in frames.items():
            if frame != page and not frame & PHANTOM_BIT and frame not in answers:
                missing.append(frame)
        return sorted(missing)
