"""Page maps with empty frames, checked on hand-written sequences."""

import pytest

from model import PHANTOM_BIT, Geometry, MapAnswer, ModelError, PageMap

PAGE = 0x5A3C0010
OTHER = 0x5A3C0022
THIRD = 0x5A3C0031
PHANTOM = PHANTOM_BIT | 0x1236


def strict():
    return PageMap(Geometry(4, 65536), fail=lambda message: (_ for _ in ()).throw(ModelError(message)))


def test_swap_into_empty_phantom_frame_empties_the_source():
    pages = strict()
    pages.pin_done(PAGE, 2, MapAnswer(PHANTOM, True, True))
    assert pages.frame_of(PAGE) == PHANTOM
    assert pages.occupant_of(PAGE) is None and pages.is_stale(PAGE, PAGE)
    assert not pages.is_stale(PAGE, PHANTOM)
    assert pages.empty_frames() == [PAGE]
    assert pages.inverse == {PHANTOM: PAGE, PAGE: None}


def test_empty_frame_filled_and_emptied_again():
    pages = strict()
    pages.swap_frames(PAGE, PHANTOM)
    # A page swapped into the empty frame leaves its own frame empty
    pages.swap_frames(OTHER, PAGE)
    assert pages.frame_of(OTHER) == PAGE and pages.occupant_of(OTHER) is None
    assert pages.empty_frames() == [OTHER]

    # Homing brings PAGE back, and the occupant of its frame takes the phantom one
    pages.swap_frames(PHANTOM, PAGE)
    assert pages.frame_of(PAGE) == PAGE and pages.frame_of(OTHER) == PHANTOM
    assert pages.empty_frames() == [OTHER]

    # OTHER home again: the phantom frame holds nothing and keeps no entry
    pages.swap(OTHER, OTHER)
    pages.swap_frames(PHANTOM, OTHER)
    assert not pages.forward and not pages.inverse


def test_two_empty_frames_swap_to_nothing():
    pages = strict()
    pages.swap_frames(PAGE, PHANTOM)
    pages.swap_frames(PHANTOM | 0x4000, PAGE)
    assert pages.frame_of(PAGE) == PHANTOM and pages.empty_frames() == [PAGE]


def test_sync_learns_an_unannounced_move_into_a_phantom_frame():
    pages = strict()
    pages.exact = False
    assert pages.sync({PAGE: MapAnswer(PHANTOM, True, False)}) == []
    assert pages.occupant_of(PAGE) is None and pages.occupant_of(PHANTOM) == PAGE


def test_sync_asks_for_the_page_of_a_filled_frame():
    pages = strict()
    pages.exact = False
    answers = {PAGE: MapAnswer(OTHER, True, False)}
    assert pages.sync(answers) == [OTHER]
    assert not pages.forward
    answers[OTHER] = MapAnswer(PHANTOM, True, False)
    assert pages.sync(answers) == []
    assert pages.frame_of(PAGE) == OTHER and pages.frame_of(OTHER) == PHANTOM
    assert pages.occupant_of(PAGE) is None


def test_sync_drops_a_page_whose_frame_another_answer_takes():
    pages = strict()
    pages.swap_frames(PAGE, PHANTOM)
    pages.exact = False
    answers = {THIRD: MapAnswer(PHANTOM, True, False)}
    assert pages.sync(answers) == [PAGE]
    answers[PAGE] = MapAnswer(PAGE, False, False)
    assert pages.sync(answers) == []
    assert pages.forward == {THIRD: PHANTOM} and pages.empty_frames() == [THIRD]


@pytest.mark.parametrize("case", [
    lambda p: p.sync({PAGE: MapAnswer(PHANTOM, True, False), OTHER: MapAnswer(PHANTOM, True, False)}),
    lambda p: p.sync({PAGE: MapAnswer(PAGE, True, False)}),
    lambda p: p.inverse.__setitem__(PHANTOM, None) or p.check(),
    lambda p: p.inverse.__setitem__(OTHER, None) or p.check(),
    lambda p: p.forward.__setitem__(OTHER, PHANTOM | 8) or p.check(),
    lambda p: p.inverse.pop(PAGE) or p.check(),
])
def test_rejections(case):
    pages = strict()
    pages.swap_frames(PAGE, PHANTOM)
    with pytest.raises(ModelError):
        case(pages)


def test_pin_outcomes_follow_the_maps():
    pages = strict()
    # A quiet pin between two banks must end with DONE
    assert pages.pin_outcomes(PAGE, 2) == {0}
    assert pages.pin_outcomes(PAGE, 2, busy=True) == {0, 1}

    # Pinned elsewhere: cause 3 alone; pinned where it lives: DONE, or a busy bank
    pages.pin_done(PAGE, 2, MapAnswer(0x5A3C0002 | 0x100, True, True))
    assert pages.pin_outcomes(PAGE, 1) == {3}
    assert pages.pin_outcomes(PAGE, 1, busy=True) == {1, 3}
    assert pages.pin_outcomes(PAGE, 2) == {0}
    assert pages.pin_outcomes(PAGE, 2, busy=True) == {0, 1}
    pages.reset()

    # Eight live entries in the destination's inverse table make a full set possible, seven do not
    accessed = [OTHER]
    for number in range(7):
        pages.swap_frames(0x5A3D0001 + 4 * number, 0x5A3E0003 + 4 * number)
        accessed += [0x5A3D0001 + 4 * number, 0x5A3E0003 + 4 * number]
    assert pages.table_load(3) == (7, 7)
    assert pages.pin_outcomes(OTHER, 3, accessed=accessed) == {0}
    pages.swap_frames(0x5A3D0001 + 28, 0x5A3E0003 + 28)
    accessed += [0x5A3D0001 + 28, 0x5A3E0003 + 28]
    assert pages.pin_outcomes(OTHER, 3, accessed=accessed) == {0, 4}

    # Bank 1 takes none of the pin's keys, unless the frame may hold a page of its own
    assert pages.table_load(1) == (8, 8)
    assert pages.pin_outcomes(OTHER, 0, accessed=accessed) == {0}
    assert pages.pin_outcomes(OTHER, 0) == {0, 4}
    pages.reset()
    assert pages.pin_outcomes(OTHER, 3) == {0}
    pages.exact = False
    assert pages.pin_outcomes(OTHER, 3) == {0, 4}


def test_pin_outcome_without_a_frame():
    pages = strict()
    fillers = [0x5A400000 + 4 * number for number in range(16)]
    for filler in fillers[:15]:
        pages.pin_done(filler, 0, MapAnswer(filler, False, True))
    # Fifteen pinned entries leave one frame to choose
    assert pages.pin_outcomes(OTHER, 0, accessed=fillers[:15] + [OTHER]) == {0}

    # Sixteen pinned entries fill the only page set of the bank
    pages.pin_done(fillers[15], 0, MapAnswer(fillers[15], False, True))
    assert pages.pin_causes(OTHER, 0) == {2}
    assert pages.pin_outcomes(OTHER, 0, busy=True) == {1, 2}


def test_pin_outcome_of_a_partly_pinned_page_set():
    pages = PageMap(Geometry(4, 131072), fail=lambda message: (_ for _ in ()).throw(ModelError(message)))
    fillers = [0x5A400000 + 8 * number for number in range(16)]
    for filler in fillers:
        pages.pin_done(filler, 0, MapAnswer(filler, False, True))
    # Page set 0 is pinned full and page set 1 still has entries
    assert pages.pin_outcomes(OTHER, 0, accessed=fillers) == {0}
    others = [0x5A400004 + 8 * number for number in range(16)]
    # With page set 1 full of traffic the choice may fall on page set 0
    assert pages.pin_outcomes(OTHER, 0, accessed=fillers + others) == {0, 2, 4}


def test_pin_outcome_of_a_bad_forward_entry():
    pages = strict()
    pages.pin_done(PAGE, 2, MapAnswer(0x5A3C0002 | 0x100, True, True))
    pages.remap_errors.add(PAGE)
    assert pages.pin_outcomes(PAGE, 1) == {6}
    assert pages.pin_outcomes(OTHER, 1) == {0}
    pages.reset()
    assert pages.pin_outcomes(PAGE, 1) == {0}


def test_pin_cancels():
    pages = strict()
    assert pages.pin_cancels(PAGE, 0) == {}
    assert pages.pin_cancels(PAGE, 2) == {0: 1}
    pages.pin_done(PAGE, 2, MapAnswer(0x5A3C0002 | 0x100, True, True))
    assert pages.pin_cancels(PAGE, 4) == {2: 1}
    assert pages.pin_cancels(PAGE, 3) is None
    pages.remap_errors.add(PAGE)
    assert pages.pin_cancels(PAGE, 6) == {}
