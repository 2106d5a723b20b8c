"""Reference model of Zarasai-L2 at its ports."""

from .coherence import (D, E, I, M, OP_NAMES, RD_SHARED, RD_UNIQUE, S, SNOOP_DOWNGRADE, SNOOP_INVALIDATE,
                        STATE_E, STATE_M, STATE_S, UPGRADE, WRITEBACK, W, ModelError, ReferenceModel, Request)
from .geometry import BEAT_BYTES, LINE_BYTES, LINES_PER_PAGE, PAGE_BYTES, Geometry
from .page_map import PHANTOM_BIT, MapAnswer, PageMap
from .registers import RegisterModel
