"""Register map at the APB port."""

ID = 0x000
VERSION = 0x004
CONFIG = 0x008
STATUS = 0x00C
CTRL = 0x010
THRESH = 0x014
RATE_CAP = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
ERR_INFO = 0x028
ERR_ADDR_LO = 0x02C
ERR_ADDR_HI = 0x030
PIN_PAGE = 0x040
PIN_CMD = 0x044
PIN_STATUS = 0x048
MAP_QUERY = 0x04C
MAP_RESULT = 0x050
MAP_FRAME = 0x054
MAINT_ADDR_LO = 0x060
MAINT_ADDR_HI = 0x064
MAINT_CMD = 0x068
MAINT_STATUS = 0x06C

BANK_BASE = 0x100
BANK_STRIDE = 0x40
BANK_LOCAL_HITS = 0x00
BANK_REMOTE_HITS = 0x04
BANK_MISSES = 0x08
BANK_MIGRATIONS = 0x0C
BANK_CANCELS = 0x10
BANK_ECC_CORRECTED = 0x14
BANK_ECC_UNCORRECTABLE = 0x18
BANK_PARITY = 0x1C
BANK_STATUS = 0x20
BANK_COUNTERS = (BANK_LOCAL_HITS, BANK_REMOTE_HITS, BANK_MISSES, BANK_MIGRATIONS, BANK_CANCELS,
                 BANK_ECC_CORRECTED, BANK_ECC_UNCORRECTABLE, BANK_PARITY)

ID_VALUE = 0x5A4C3200
VERSION_VALUE = 0x00010000

IRQ_ECC = 0
IRQ_TAG_PARITY = 1
IRQ_REMAP_PARITY = 2
IRQ_AXI_READ = 3
IRQ_AXI_WRITE = 4
IRQ_POISON_FLUSH = 5
IRQ_PIN_FAILED = 6
IRQ_MAINT_DONE = 7
IRQ_BITS = 0xFF

PIN_CMD_UNPIN = 1 << 8
PIN_BUSY = 1 << 0
PIN_DONE = 1 << 1
PIN_FAILED = 1 << 2
PIN_CAUSE_SHIFT = 4
PIN_CAUSE_BUSY_BANK = 1
PIN_CAUSE_NO_FRAME = 2
PIN_CAUSE_PINNED = 3
PIN_CAUSE_TABLE_FULL = 4
PIN_CAUSE_QUARANTINE = 5
PIN_CAUSE_ERROR = 6
PIN_CAUSE_NAMES = {PIN_CAUSE_BUSY_BANK: "bank in another swap", PIN_CAUSE_NO_FRAME: "no frame",
                   PIN_CAUSE_PINNED: "pinned elsewhere", PIN_CAUSE_TABLE_FULL: "no table space",
                   PIN_CAUSE_QUARANTINE: "quarantined set", PIN_CAUSE_ERROR: "error"}

MAP_DONE = 1 << 0
MAP_MOVED = 1 << 1
MAP_PINNED = 1 << 2
MAP_PARITY = 1 << 3
MAP_PHANTOM_SHIFT = 16
MAINT_CLEAN = 1
MAINT_INVALIDATE = 2
MAINT_FLUSH = 3
MAINT_CMD_SETWAY = 1 << 2
MAINT_CMD_WAY_SHIFT = 4
MAINT_CMD_BANK_SHIFT = 8
MAINT_CMD_SET_SHIFT = 16
MAINT_BUSY = 1 << 0
MAINT_DONE = 1 << 1
MAINT_ERROR = 1 << 2
MAINT_FOUND = 1 << 3
MAINT_WRITTEN = 1 << 4
MAINT_POISONED = 1 << 5
MAINT_FLAGS_SHIFT = 3
MAINT_CAUSE_SHIFT = 8
MAINT_CAUSE_DATA = 1
MAINT_CAUSE_TAG_PARITY = 2
MAINT_CAUSE_REMAP_PARITY = 3
MAINT_CAUSE_AXI_WRITE = 4

STATUS_MIGRATING = 1 << 1
ERR_SOURCE_BRIDGE = 16
ERR_INFO_VALID = 1 << 31
ERR_INFO_MULTIPLE = 1 << 30
ERR_INFO_COUNT_SHIFT = 8
ERR_INFO_COUNT_MASK = 0xFF << ERR_INFO_COUNT_SHIFT


def bridge_source(address):
    """ERR_INFO source of a bridge error: 16 plus the bridge of the line (PA[12])."""
    return ERR_SOURCE_BRIDGE + ((address >> 12) & 1)

# offset: (reset value, field mask) of the read-write registers
READ_WRITE = {
    CTRL: (0x0000000E, 0x0000000F),
    THRESH: (0x00002008, 0x0000FF3F),
    RATE_CAP: (0x00000100, 0x0000FFFF),
    IRQ_ENABLE: (0x00000000, IRQ_BITS),
    PIN_PAGE: (0x00000000, 0xFFFFFFFF),
    MAINT_ADDR_LO: (0x00000000, 0xFFFFFFC0),
    MAINT_ADDR_HI: (0x00000000, 0x00000FFF),
}

WRITE_ONLY = (PIN_CMD, MAP_QUERY, MAINT_CMD)
READ_ONLY = (ID, VERSION, CONFIG, STATUS, IRQ_STATUS, ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI, PIN_STATUS,
             MAP_RESULT, MAP_FRAME, MAINT_STATUS)


def bank_register(bank, offset):
    return BANK_BASE + BANK_STRIDE * bank + offset


class RegisterModel:
    def __init__(self, geometry):
        self.geometry = geometry
        self.reset_clk()

    def reset_clk(self):
        self.values = {offset: reset for offset, (reset, _) in READ_WRITE.items()}

    def mapped(self, offset):
        if offset & 3:
            return False
        if offset in READ_ONLY or offset in WRITE_ONLY:
            return True
        if offset in READ_WRITE:
            return True
        if BANK_BASE <= offset < BANK_BASE + BANK_STRIDE * self.geometry.num_banks:
            return (offset - BANK_BASE) % BANK_STRIDE <= BANK_STATUS
        return False

    @staticmethod
    def clk_domain(offset):
        return offset not in (ID, VERSION)

    def write(self, offset, value):
        if offset in READ_WRITE:
            mask = READ_WRITE[offset][1]
            self.values[offset] = value & mask

    def expected(self, offset):
        """Value a read must return within the field mask, or None when only traffic decides it."""
        if offset == ID:
            return ID_VALUE, 0xFFFFFFFF
        if offset == VERSION:
            return VERSION_VALUE, 0xFFFFFFFF
        if offset == CONFIG:
            return self.geometry.config_register(), 0x0FF11F1F
        if offset in READ_WRITE:
            return self.values[offset], READ_WRITE[offset][1]
        return None

    def unmapped_samples(self):
        samples = [0x01C, 0x034, 0x03C, 0x05C, 0x070, 0x080, 0x0FC, BANK_BASE + 0x24, BANK_BASE + 0x3C,
                   bank_register(self.geometry.num_banks, 0), 0xFFFC]
        return [offset for offset in samples if not self.mapped(offset)]


class MaintCommand:
    """One MAINT_CMD write, decoded for a build."""

    def __init__(self, geometry, value, line):
        self.op = value & 3
        self.setway = bool(value & MAINT_CMD_SETWAY)
        self.way = (value >> MAINT_CMD_WAY_SHIFT) & 0xF
        self.set = (value >> MAINT_CMD_SET_SHIFT) & (geometry.sets - 1)
        self.line = line
        if self.setway:
            self.bank = (value >> MAINT_CMD_BANK_SHIFT) & (geometry.num_banks - 1)
        else:
            self.bank = geometry.home_bank(line << 6)


class MaintModel:
    """MAINT_ADDR, MAINT_CMD and MAINT_STATUS in the clk domain, and IRQ_STATUS bit 7."""

    def __init__(self, geometry):
        self.geometry = geometry
        self.reset_clk()

    def reset_clk(self):
        self.line = 0
        self.busy = False
        self.status = 0
        self.running = None

    def write(self, offset, value):
        """Register write; returns (PSLVERR, the command sent to a bank or None)."""
        if offset == MAINT_ADDR_LO:
            self.line = (self.line & ~((1 << 26) - 1)) | (value >> 6)
        elif offset == MAINT_ADDR_HI:
            self.line = (self.line & ((1 << 26) - 1)) | ((value & 0xFFF) << 26)
        elif offset == MAINT_CMD:
            if self.busy or not value & 3:
                return True, None
            self.running = MaintCommand(self.geometry, value, self.line)
            self.busy = True
            self.status = MAINT_BUSY
            return False, self.running
        return False, None

    def read(self, offset):
        if offset == MAINT_ADDR_LO:
            return (self.line << 6) & 0xFFFFFFFF
        if offset == MAINT_ADDR_HI:
            return self.line >> 26
        if offset == MAINT_STATUS:
            return self.status
        if offset == MAINT_CMD:
            return 0
        raise KeyError(offset)

    def finish(self, flags, cause):
        """A bank answer; returns the IRQ_STATUS bits it sets (none while no command runs)."""
        if not self.busy:
            return 0
        self.busy = False
        self.running = None
        self.status = ((MAINT_ERROR if cause else MAINT_DONE) | ((flags & 7) << MAINT_FLAGS_SHIFT)
                       | (cause << MAINT_CAUSE_SHIFT))
        return 1 << IRQ_MAINT_DONE
