import copy

# FIELD TABLE: name -> (address, lsb, width)
ADDR = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C,
    "IRQ_ENABLE": 0x010, "FRAME_STATUS": 0x014, "SFIFO_PEAK": 0x018,
    "RING_BASE_LO": 0x040, "RING_BASE_HI": 0x044,
}
ERR_CNT_ADDR = [0x020 + 4 * k for k in range(6)] + [0x038]
HIST_ADDR = 0x400
ZONE_AVG_ADDR = 0x800
ID_VALUE = 0x494E5530

ERR_NAMES = ["GEOM_L", "GEOM_S", "OVERFLOW", "MISSING", "RING_ERR", "REF_ERR"]
ERR_BIT = {name: k for k, name in enumerate(ERR_NAMES)}
IRQ_FRAME_DONE = 1 << 0
IRQ_STAT_READY = 1 << 1
IRQ_STAT_OVERRUN = 1 << 8

CTRL_ENABLE = 1
CTRL_APPLY = 2
CTRL_LOCK = 4


def _shadow_fields(max_width, in_bits):
    f = {}

    def add(name, addr, lsb, width, reset):
        f[name] = (addr, lsb, width, reset)

    add("WIDTH", 0x080, 0, 13, max_width)
    add("HEIGHT", 0x080, 16, 12, 2160)
    add("STAGGER", 0x084, 0, 7, 0)
    add("TNR_EN", 0x084, 8, 1, 0)
    add("SNR_EN", 0x084, 9, 1, 0)
    add("GREEN_ODD", 0x084, 10, 1, 0)
    add("BLACK_L", 0x088, 0, 14, 0)
    add("BLACK_S", 0x088, 16, 14, 0)
    add("CLIP_L", 0x08C, 0, 14, (1 << in_bits) - 1)
    add("RATIO", 0x090, 0, 13, 256)
    add("RATIO_SQ", 0x094, 0, 18, 256)
    add("KNEE", 0x098, 0, 16, 0xC000)
    add("KNEE_LOG2", 0x098, 16, 4, 12)
    add("A_L", 0x09C, 0, 16, 256)
    add("A_S", 0x09C, 16, 16, 256)
    add("B_L", 0x0A0, 0, 16, 16)
    add("B_S", 0x0A0, 16, 16, 16)
    add("COMP_G", 0x0A4, 0, 16, 4096)
    add("COMP_O", 0x0A8, 0, 24, 256)
    add("COMP_C0", 0x0AC, 0, 15, 16)
    add("COMP_GINV", 0x0B0, 0, 24, 4096)
    add("NR_CKNEE", 0x0B4, 0, 12, 4095)
    add("NR_CSLOPE", 0x0B4, 16, 8, 0)
    add("DX", 0x0B8, 0, 8, 0)
    add("DY", 0x0B8, 8, 8, 0)
    add("TNR_SCALE_LO", 0x0BC, 0, 12, 256)
    add("TNR_SCALE_HI", 0x0BC, 16, 12, 256)
    add("REF_BASE_A_LO", 0x0C0, 8, 24, 0)
    add("REF_BASE_A_HI", 0x0C4, 0, 8, 0)
    add("REF_BASE_B_LO", 0x0C8, 8, 24, 0)
    add("REF_BASE_B_HI", 0x0CC, 0, 8, 0)
    add("SNR_SCALE_LO", 0x0D0, 0, 12, 256)
    add("SNR_SCALE_HI", 0x0D0, 16, 12, 256)
    for k, reset in enumerate([255, 128, 64, 128]):
        add("SNR_SW%d" % k, 0x0D4, 8 * k, 8, reset)
    add("HIST_OFFSET", 0x0D8, 0, 9, 0)
    add("ZONE_W", 0x0DC, 0, 12, 240)
    add("ZONE_H", 0x0DC, 16, 12, 240)
    for i in range(16):
        add("GHOST_LUT%d" % i, 0x100 + 4 * i, 0, 9, 0)
        add("BLEND_LUT%d" % i, 0x140 + 4 * i, 0, 9, 256)
        add("SNR_RW%d" % i, 0x180 + 4 * i, 0, 8, 255)
    for k in range(33):
        add("PWL_L%d" % k, 0x200 + 4 * k, 0, 16, min(2048 * k, 65535))
        add("PWL_S%d" % k, 0x300 + 4 * k, 0, 16, min(2048 * k, 65535))
    return f


# Array-valued settings, as written in case files
ARRAYS = {"GHOST_LUT": 16, "BLEND_LUT": 16, "SNR_RW": 16, "PWL_L": 33, "PWL_S": 33, "SNR_SW": 4}


class Fields:
    def __init__(self, max_width, in_bits):
        self.max_width = max_width
        self.table = _shadow_fields(max_width, in_bits)
        self.by_addr = {}
        for name, (addr, lsb, width, _) in self.table.items():
            self.by_addr.setdefault(addr, []).append((name, lsb, width))

    def reset(self):
        return {name: spec[3] for name, spec in self.table.items()}

    def expand(self, settings):
        """Case-file settings (arrays, signed offsets, 40-bit bases) to field values."""
        out = {}
        for key, value in settings.items():
            if key in ARRAYS:
                if len(value) != ARRAYS[key]:
                    raise ValueError("%s needs %d entries" % (key, ARRAYS[key]))
                for i, v in enumerate(value):
                    out["%s%d" % (key, i)] = int(v)
            elif key in ("DX", "DY"):
                out[key] = int(value) & 0xFF
            elif key in ("REF_BASE_A", "REF_BASE_B"):
                out[key + "_LO"] = (int(value) >> 8) & 0xFFFFFF
                out[key + "_HI"] = (int(value) >> 32) & 0xFF
            elif key in self.table:
                out[key] = int(value)
            else:
                raise KeyError("unknown register field " + key)
        for key, value in out.items():
            width = self.table[key][2]
            if value < 0 or value >= (1 << width):
                raise ValueError("%s = %d does not fit %d bits" % (key, value, width))
        return out

    def word(self, values, addr):
        w = 0
        for name, lsb, width in self.by_addr[addr]:
            w |= (values[name] & ((1 << width) - 1)) << lsb
        return w

    def stored(self, name, value):
        """The value that a field holds after a write of value. A WIDTH above MAX_WIDTH is
        stored as MAX_WIDTH, and every other value as written."""
        if name == "WIDTH" and value > self.max_width:
            return self.max_width
        return value

    def write(self, values, addr, data):
        for name, lsb, width in self.by_addr[addr]:
            values[name] = self.stored(name, (data >> lsb) & ((1 << width) - 1))

    def addrs_of(self, names):
        return sorted({self.table[n][0] for n in names})


def signed8(v):
    return v - 256 if v >= 128 else v


def derived(cfg):
    """Per-frame settings in the form the pixel stages use."""
    c = dict(cfg)
    c["DXs"] = signed8(cfg["DX"])
    c["DYs"] = signed8(cfg["DY"])
    c["comp"] = (cfg["COMP_G"], cfg["COMP_O"], cfg["COMP_C0"], cfg["COMP_GINV"])
    c["ref_base"] = [(cfg["REF_BASE_A_HI"] << 32) | (cfg["REF_BASE_A_LO"] << 8),
                     (cfg["REF_BASE_B_HI"] << 32) | (cfg["REF_BASE_B_LO"] << 8)]
    for key, n in ARRAYS.items():
        c[key] = [cfg["%s%d" % (key, i)] for i in range(n)]
    return c


def copy_cfg(cfg):
    return copy.deepcopy(cfg)
