import copy

# ADDRESS MAP (byte addresses)
ADDR_ID = 0x0000
ADDR_STATUS = 0x0004
ADDR_COMMIT = 0x0008
ADDR_STAT_CLEAR = 0x000C
ADDR_EVENT_COUNT = 0x0010
ADDR_ORBIT_COUNT = 0x0014
ADDR_TM_PERIOD = 0x0100
ADDR_LATENCY = 0x0104
ADDR_OUT_COUNT = 0x0108
ADDR_LANE_MASK = 0x010C
ADDR_ORBIT_LENGTH = 0x0110
ADDR_L1A_LATENCY = 0x0114
ADDR_THROTTLE_DEPTH = 0x0118
ADDR_GEOMETRY = 0x011C
ADDR_SEED_THRESHOLD = 0x0120
ADDR_OUT_THRESHOLD = 0x0124
ADDR_TREE_COUNT = 0x0128
ADDR_TIME_MODE = 0x012C
ADDR_SPLIT_MODE = 0x0130
ADDR_LAYER = 0x0400
ADDR_TYPE_WEIGHT = 0x0500
ADDR_ROW = 0x0600
ADDR_SPLIT_ATTEN = 0x0700
ADDR_LANE_STAT = 0x0800
ADDR_CHIP_STAT = 0x0A00
ADDR_TREE = 0x2000

ID_VALUE = 0xABDC0001

LAYERS = 47
ROWS = 64
PHI_BINS = 192
TREES = 32
TREE_NODES = 15
TREE_LEAVES = 16
LANES = 16
SPLIT_ATTEN_ENTRIES = 19

P_MIN = 6
P_MAX = 24
LATENCY_MAX = 126
ORBIT_LENGTH_MIN = 1024
ORBIT_LENGTH_MAX = 4095


def default_region(layer):
    if layer <= 12:
        return 0
    if layer <= 25:
        return 1
    return 2


def sign_extend(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


class RegisterError(Exception):
    pass


class Config:
    """One bank of configuration registers and tables."""

    # L_MIN, the design constant below which a LATENCY write is refused
    latency_min = 120

    def __init__(self):
        self.p = 6
        self.latency = 126
        self.out_count = 16
        self.lane_mask = 0xFFFF
        self.orbit_length = 3564
        self.l1a_latency = 500
        self.throttle_depth = 2
        self.rows = 64
        self.phi_bins = 192
        self.seed_threshold = 64
        self.out_threshold = 0
        self.tree_count = 0
        self.time_mode = 0
        self.split_mode = 0
        self.split_atten = [8 * d for d in range(SPLIT_ATTEN_ENTRIES)]
        self.gain = [256] * LAYERS
        self.region = [default_region(layer) for layer in range(LAYERS)]
        self.r2 = [8] * LAYERS
        self.type_weight = [64] * 4
        self.prescale = [128] * ROWS
        self.half_width = [1] * ROWS
        # Tree tables have no stated reset value; we take zero
        self.tree_threshold = [[0] * TREE_NODES for _ in range(TREES)]
        self.tree_feature = [[0] * TREE_NODES for _ in range(TREES)]
        self.tree_leaf = [[0] * TREE_LEAVES for _ in range(TREES)]

    def copy(self):
        return copy.deepcopy(self)

    def __eq__(self, other):
        return isinstance(other, Config) and self.__dict__ == other.__dict__

    # REGISTER DECODE
    def _locate(self, addr):
        addr &= 0xFFFC
        if ADDR_TM_PERIOD <= addr <= ADDR_SPLIT_MODE:
            return ("scalar", addr)
        if ADDR_LAYER <= addr < ADDR_LAYER + 4 * LAYERS:
            return ("layer", (addr - ADDR_LAYER) >> 2)
        if ADDR_TYPE_WEIGHT <= addr < ADDR_TYPE_WEIGHT + 16:
            return ("type", (addr - ADDR_TYPE_WEIGHT) >> 2)
        if ADDR_ROW <= addr < ADDR_ROW + 4 * ROWS:
            return ("row", (addr - ADDR_ROW) >> 2)
        if ADDR_SPLIT_ATTEN <= addr < ADDR_SPLIT_ATTEN + 4 * SPLIT_ATTEN_ENTRIES:
            return ("atten", (addr - ADDR_SPLIT_ATTEN) >> 2)
        if ADDR_TREE <= addr < ADDR_TREE + 0x80 * TREES:
            tree = (addr - ADDR_TREE) >> 7
            index = ((addr - ADDR_TREE) & 0x7F) >> 2
            if index < TREE_NODES:
                return ("node", (tree, index))
            if 16 <= index < 16 + TREE_LEAVES:
                return ("leaf", (tree, index - 16))
        return None

    def is_banked(self, addr):
        return self._locate(addr) is not None

    def read(self, addr):
        where = self._locate(addr)
        if where is None:
            raise RegisterError("not a banked register: 0x%04x" % addr)
        kind, index = where
        if kind == "scalar":
            return {
                ADDR_TM_PERIOD: self.p,
                ADDR_LATENCY: self.latency,
                ADDR_OUT_COUNT: self.out_count,
                ADDR_LANE_MASK: self.lane_mask,
                ADDR_ORBIT_LENGTH: self.orbit_length,
                ADDR_L1A_LATENCY: self.l1a_latency,
                ADDR_THROTTLE_DEPTH: self.throttle_depth,
                ADDR_GEOMETRY: self.rows | (self.phi_bins << 8),
                ADDR_SEED_THRESHOLD: self.seed_threshold,
                ADDR_OUT_THRESHOLD: self.out_threshold,
                ADDR_TREE_COUNT: self.tree_count,
                ADDR_TIME_MODE: self.time_mode,
                ADDR_SPLIT_MODE: self.split_mode,
            }[index]
        if kind == "layer":
            return self.gain[index] | (self.region[index] << 12) | (self.r2[index] << 16)
        if kind == "type":
            return self.type_weight[index]
        if kind == "row":
            return self.prescale[index] | (self.half_width[index] << 8)
        if kind == "atten":
            return self.split_atten[index]
        if kind == "node":
            tree, node = index
            return self.tree_threshold[tree][node] | (self.tree_feature[tree][node] << 16)
        tree, leaf = index
        return self.tree_leaf[tree][leaf] & 0xFFF

    def write(self, addr, data):
        """Apply a register write; False when the chip answers PSLVERR."""
        where = self._locate(addr)
        if where is None:
            return False
        kind, index = where
        data &= 0xFFFFFFFF

        if kind == "scalar":
            return self._write_scalar(index, data)

        if kind == "layer":
            gain = data & 0xFFF
            region = (data >> 12) & 0x3
            r2 = (data >> 16) & 0x1F
            if r2 > 18:
                return False
            self.gain[index] = gain
            self.region[index] = region
            self.r2[index] = r2
            return True

        if kind == "type":
            self.type_weight[index] = data & 0xFF
            return True

        if kind == "row":
            half_width = (data >> 8) & 0x7
            if half_width > 6:
                return False
            self.prescale[index] = data & 0xFF
            self.half_width[index] = half_width
            return True

        if kind == "atten":
            self.split_atten[index] = data & 0xFF
            return True

        if kind == "node":
            tree, node = index
            feature = (data >> 16) & 0xF
            if feature > 11:
                return False
            self.tree_threshold[tree][node] = data & 0xFFFF
            self.tree_feature[tree][node] = feature
            return True

        tree, leaf = index
        self.tree_leaf[tree][leaf] = sign_extend(data, 12)
        return True

    def _write_scalar(self, addr, data):
        if addr == ADDR_TM_PERIOD:
            value = data & 0x1F
            if not P_MIN <= value <= P_MAX:
                return False
            self.p = value
        elif addr == ADDR_LATENCY:
            value = data & 0x7F
            if not self.latency_min <= value <= LATENCY_MAX:
                return False
            self.latency = value
        elif addr == ADDR_OUT_COUNT:
            value = data & 0xFF
            if value > 128:
                return False
            self.out_count = value
        elif addr == ADDR_LANE_MASK:
            self.lane_mask = data & 0xFFFF
        elif addr == ADDR_ORBIT_LENGTH:
            value = data & 0xFFF
            if not ORBIT_LENGTH_MIN <= value <= ORBIT_LENGTH_MAX:
                return False
            self.orbit_length = value
        elif addr == ADDR_L1A_LATENCY:
            value = data & 0x3FF
            if not 1 <= value <= 1000:
                return False
            self.l1a_latency = value
        elif addr == ADDR_THROTTLE_DEPTH:
            self.throttle_depth = data & 0xF
        elif addr == ADDR_GEOMETRY:
            rows = data & 0x7F
            phi_bins = (data >> 8) & 0xFF
            if not (1 <= rows <= ROWS and 1 <= phi_bins <= PHI_BINS):
                return False
            self.rows = rows
            self.phi_bins = phi_bins
        elif addr == ADDR_SEED_THRESHOLD:
            self.seed_threshold = data & 0x3FFFFF
        elif addr == ADDR_OUT_THRESHOLD:
            self.out_threshold = data & 0x1FFFFFFF
        elif addr == ADDR_TREE_COUNT:
            value = data & 0x3F
            if value > TREES:
                return False
            self.tree_count = value
        elif addr == ADDR_TIME_MODE:
            self.time_mode = data & 1
        elif addr == ADDR_SPLIT_MODE:
            self.split_mode = data & 1
        else:
            return False
        return True

    # REGISTER IMAGE
    def addresses(self):
        """Every banked register address in map order."""
        result = list(range(ADDR_TM_PERIOD, ADDR_SPLIT_MODE + 4, 4))
        result += [ADDR_LAYER + 4 * layer for layer in range(LAYERS)]
        result += [ADDR_TYPE_WEIGHT + 4 * kind for kind in range(4)]
        result += [ADDR_ROW + 4 * row for row in range(ROWS)]
        result += [ADDR_SPLIT_ATTEN + 4 * d for d in range(SPLIT_ATTEN_ENTRIES)]
        for tree in range(TREES):
            base = ADDR_TREE + 0x80 * tree
            result += [base + 4 * node for node in range(TREE_NODES)]
            result += [base + 0x40 + 4 * leaf for leaf in range(TREE_LEAVES)]
        return result

    def image(self):
        return {addr: self.read(addr) for addr in self.addresses()}

    def writes_from(self, base=None):
        """Register writes that turn bank base (reset values by default) into this one."""
        base = base if base is not None else Config()
        old = base.image()
        return [(addr, value) for addr, value in self.image().items() if old[addr] != value]

    def update(self, values):
        """Set attributes from a dict of names, a table given whole as a list or as {index: value}
        for the entries written."""
        for name, value in values.items():
            if not hasattr(self, name):
                raise KeyError(name)
            current = getattr(self, name)
            if isinstance(current, list) and isinstance(value, dict):
                for index, item in value.items():
                    current[int(index)] = item
            else:
                setattr(self, name, copy.deepcopy(value))

    @classmethod
    def from_dict(cls, values):
        """Build from a dict of attribute names (tables as lists or {index: value})."""
        cfg = cls()
        cfg.update(values)
        cfg.check()
        return cfg

    def check(self):
        tables = {"gain": LAYERS, "region": LAYERS, "r2": LAYERS, "type_weight": 4,
                  "prescale": ROWS, "half_width": ROWS, "split_atten": SPLIT_ATTEN_ENTRIES}
        for name, length in tables.items():
            if len(getattr(self, name)) != length:
                raise RegisterError("%s holds %d entries, not %d"
                                    % (name, len(getattr(self, name)), length))
        probe = Config()
        for addr, value in self.image().items():
            if not probe.write(addr, value) or probe.read(addr) != value:
                raise RegisterError("value out of range at 0x%04x: 0x%x" % (addr, value))
