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

    Every frame has at most one occupant. A frame without an inverse entry
    holds its own page, or nothing if it is phantom, and an inverse entry of
    None marks a non-phantom frame whose page left in a swap with an empty
    frame.

    The model learns moves from the registers: a pin that ends with DONE puts
    its page in the frame that MAP_QUERY names, and whatever the model had in
    that frame (a page, or nothing) takes the page's old frame. Homing swaps
    and trigger migrations are not announced, so sync() takes a set of
    answers read while no swap runs and rebuilds the maps from them.
    """

    def __init__(self, geometry, fail=None):
        self.geometry = geometry
        self.fail = fail or self._raise
        self.forward = {}
        self.inverse = {}
        self.pins = {}
        self.remap_errors = set()
        self.exact = True
        self.notes = []

    @staticmethod
    def _raise(message):
        raise AssertionError(message)

    def reset(self):
        self.forward.clear()
        self.inverse.clear()
        self.pins.clear()
        self.remap_errors.clear()

    # Lookups

    def frame_of(self, page):
        return self.forward.get(page, page)

    def occupant_of(self, frame):
        """The page in the frame, or None for an empty frame."""
        if frame in self.inverse:
            return self.inverse[frame]
        if frame & PHANTOM_BIT:
            return None
        return frame

    def is_empty(self, frame):
        return self.occupant_of(frame) is None

    def empty_frames(self):
        return sorted(frame for frame, page in self.inverse.items() if page is None)

    def bank_of_frame(self, frame):
        return frame & (self.geometry.num_banks - 1)

    def live_bank(self, address):
        return self.bank_of_frame(self.frame_of(address >> 12))

    def cache_set(self, address):
        frame = self.frame_of(address >> 12)
        page_set = (frame >> self.geometry.bank_bits) & (self.geometry.page_sets - 1)
        return page_set * LINES_PER_PAGE + ((address >> 6) & (LINES_PER_PAGE - 1))

    def is_stale(self, page, frame):
        """A request for the page that names the frame must be forwarded."""
        return self.occupant_of(frame) != page

    def moved_pages(self):
        return sorted(self.forward)

    def is_pinned(self, page):
        return page in self.pins

    # Moves

    def _place(self, frame, page):
        if page is None:
            if frame & PHANTOM_BIT:
                self.inverse.pop(frame, None)
            else:
                self.inverse[frame] = None
        elif page == frame:
            self.inverse.pop(frame, None)
            self.forward.pop(page, None)
        else:
            self.inverse[frame] = page
            self.forward[page] = frame

    def swap_frames(self, frame_a, frame_b):
        """Exchange the occupants of two frames, either of which may be empty."""
        if frame_a == frame_b:
            return
        page_a = self.occupant_of(frame_a)
        page_b = self.occupant_of(frame_b)
        self._place(frame_a, page_b)
        self._place(frame_b, page_a)
        self.check()

    def swap(self, page_a, page_b):
        """Exchange the frames of two pages."""
        self.swap_frames(self.frame_of(page_a), self.frame_of(page_b))

    def check(self):
        for page, frame in self.forward.items():
            if page & PHANTOM_BIT:
                self.fail(f"model: phantom frame number {page:#x} used as a page")
            if frame == page:
                self.fail(f"model: page {page:#x} has an identity forward entry")
            if self.inverse.get(frame) != page:
                self.fail(f"model: page {page:#x} maps to {frame:#x} without its inverse")
        for frame, page in self.inverse.items():
            if page is None:
                if frame & PHANTOM_BIT:
                    self.fail(f"model: phantom frame {frame:#x} keeps an empty entry")
                if frame not in self.forward:
                    self.fail(f"model: frame {frame:#x} is marked empty while its own page is at home")
            elif self.forward.get(page) != frame:
                self.fail(f"model: frame {frame:#x} holds {page:#x} without its forward entry")
        for page in self.forward:
            if page not in self.inverse:
                self.fail(f"model: page {page:#x} left its frame, which has no inverse entry")

    # Answers of MAP_QUERY

    def check_answer(self, page, answer):
        """Checks that hold for any answer read between swaps."""
        where = f"MAP_QUERY of page {page:#x}"
        if answer.parity:
            self.fail(f"{where}: parity error flagged with no error injected")
        if answer.frame != page and not answer.moved:
            self.fail(f"{where}: frame {answer.frame:#x} without the moved flag")
        if answer.frame == page and answer.moved:
            self.fail(f"{where}: moved flag set on the page's own frame")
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
            if displaced is not None and displaced in self.pins:
                self.fail(f"pin of page {page:#x} took frame {answer.frame:#x} of pinned page {displaced:#x}")
            if displaced == page:
                self.fail(f"pin of page {page:#x}: model has the page in {old:#x} and in {answer.frame:#x}")
            self.swap_frames(old, answer.frame)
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
        pinned or unpinned (verification plan, Page migration), so the model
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

        Returns the pages that must be asked about before the maps close: a
        page that the model had in a frame that an answer gives to another
        page, and the own page of every non-phantom frame that an answer
        fills. The maps change only once nothing is returned, so the caller
        asks again with every answer so far until then.
        """
        frames = {}
        for page, answer in answers.items():
            other = frames.get(answer.frame)
            if other is not None:
                self.fail(f"pages {other:#x} and {page:#x} both answer frame {answer.frame:#x}")
            frames[answer.frame] = page
            self.check_answer(page, answer)

        location = dict(self.forward)
        for page, answer in answers.items():
            location.pop(page, None)
            if answer.frame != page:
                location[page] = answer.frame
        missing = set()
        for page, frame in list(location.items()):
            if page not in answers and frame in frames:
                missing.add(page)
                del location[page]
        for frame, page in frames.items():
            if frame != page and not frame & PHANTOM_BIT and frame not in answers:
                missing.add(frame)
                location.pop(frame, None)

        if missing:
            return sorted(missing)

        # Inverse entries follow from where every page is
        self.forward = location
        self.inverse = {frame: page for page, frame in location.items()}
        for page in location:
            if page not in self.inverse:
                self.inverse[page] = None
        self.check()
        return []

    # Outcome of a pin

    def table_load(self, bank):
        """Live entries of the bank's forward and inverse tables.

        A page pinned in its own frame keeps a forward entry for the pin bit,
        and an empty non-phantom frame keeps its empty inverse entry.
        """
        forward = {page for page in self.forward if self.geometry.home_bank(page << 12) == bank}
        forward |= {page for page in self.pins if self.geometry.home_bank(page << 12) == bank}
        inverse = [frame for frame in self.inverse if self.bank_of_frame(frame) == bank]
        return len(forward), len(inverse)

    def page_set_of(self, frame):
        return (frame >> self.geometry.bank_bits) & (self.geometry.page_sets - 1)

    def pin_outcomes(self, page, bank, busy=False, accessed=None):
        """What a pin of page to bank may end with: 0 for DONE, or a PIN_STATUS cause.

        busy says that another swap may hold a bank of the pair or move the
        page on its way (triggers on, or a homing swap after a refusal), which
        adds cause 1 to every case. A page pinned elsewhere fails with cause
        3, or with cause 1 when busy, because the interface does not say
        whether the pin bit or the permit is checked first. A pin into the
        bank that holds the page only sets the pin bit.

        Otherwise the destination chooses a frame. accessed names every page
        that has been accessed or pinned since the clk reset (None if that is
        not known). While the destination holds fewer of them than its
        counter table has entries, some entry is invalid, and the choice is
        the phantom frame of an invalid entry, which holds no pinned page.
        Once every entry may be valid, the choice can fall on a page set whose
        16 entries are all pinned (cause 2), and with every page set so
        pinned it always does.

        A pin adds keys to the forward table at the page's home and to the
        inverse tables of both banks, and to the forward table at the home of
        the frame's occupant when the frame is not phantom. A new key is
        refused in a full set of 8, and two keys can go to one forward table,
        so a table below 7 live entries (8 for one key) cannot refuse. The set
        index is not part of the interface, so above that load DONE and cause
        4 are both possible. Without exact maps cause 4 is always possible.

        remap_errors names the pages whose forward entry a test has made fail
        parity before the pin is written. Their pins fail with cause 6.
        Causes 5 and 6 are never expected otherwise, because no other error
        is placed.
        """
        if page in self.remap_errors:
            return {6}
        frame = self.frame_of(page)
        holder = self.bank_of_frame(frame)
        outcomes = {1} if busy else set()
        if page in self.pins and holder != bank:
            return outcomes | {3}
        if holder == bank:
            return outcomes | {0}

        # Frame choice at the destination
        pinned_sets = {}
        for held in self.pins.values():
            if self.bank_of_frame(held) == bank:
                pinned_sets[self.page_set_of(held)] = pinned_sets.get(self.page_set_of(held), 0) + 1
        full_sets = sum(1 for count in pinned_sets.values() if count >= 16)
        if full_sets == self.geometry.page_sets:
            return outcomes | {2}
        if accessed is None:
            table_full = True
        else:
            resident = sum(1 for other in accessed if self.bank_of_frame(self.frame_of(other)) == bank)
            table_full = resident >= self.geometry.page_sets * 16
        outcomes.add(0)
        if full_sets and table_full:
            outcomes.add(2)

        # Table space where the changes add keys
        loads = [self.table_load(number) for number in range(self.geometry.num_banks)]
        two_keys = 7 if table_full else 8
        crowded = loads[self.geometry.home_bank(page << 12)][0] >= two_keys
        crowded |= loads[holder][1] >= 8 or loads[bank][1] >= 8
        if table_full:
            crowded |= any(forward >= 7 for forward, _ in loads)
        if crowded or not self.exact:
            outcomes.add(4)
        return outcomes

    def pin_cancels(self, page, outcome):
        """The BANK_CANCELS rise, bank by bank, of a pin of the page that ended with outcome.

        A pin that fails after asking for its swap counts once at the bank
        that holds the page, and DONE counts nowhere. A forward entry that
        fails parity stops the pin at the page's home before it asks. The
        interface does not say where a pin of a page pinned elsewhere is
        refused, so cause 3 gives None.
        """
        if outcome == 0:
            return {}
        if outcome == 3:
            return None
        if outcome == 6 and page in self.remap_errors:
            return {}
        return {self.bank_of_frame(self.frame_of(page)): 1}

    def pin_causes(self, page, bank, busy=False, accessed=None):
        """The failure causes of pin_outcomes, DONE left out."""
        return self.pin_outcomes(page, bank, busy, accessed) - {0}
