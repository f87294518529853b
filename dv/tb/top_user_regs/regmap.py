"""Register map of the interface specification, typed from its tables"""

GLOBAL = 0x0000
FE = 0x0200
DEC = 0x0400
MF = 0x0600
STR = 0x0800
FSC = 0x0A00
SEQ = 0x0C00
SPAD = 0x0E00
DMAP = 0x1000
CNT = 0x1200
CTL = 0x100
STAT = 0x180

ID = 0x000
VERSION = 0x004
BUILD = 0x008
COMMIT = 0x00C
COMMIT_STATUS = 0x010
IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
STATUS = 0x01C

FRONT = 1
FRAME = 2
SEQ_GROUP = 4

OKAY = 0
SLVERR = 2
DECERR = 3

# Fields of each block: name -> (offset, lsb, width, reset, access)
FIELDS = {
    GLOBAL: {
        "ID": (0x000, 0, 32, 0x504B4430, "RO"),
        "VERSION": (0x004, 0, 32, 0x00010000, "RO"),
        "COMMIT": (0x00C, 0, 3, 0, "RW1S"),
        "COMMIT_STATUS": (0x010, 0, 32, 0, "RO"),
        "IRQ_STATUS": (0x014, 0, 18, 0, "W1C"),
        "IRQ_ENABLE": (0x018, 0, 18, 0, "RW"),
        "STATUS": (0x01C, 0, 7, 0x4, "RO"),
    },
    FE: {
        "CLIP_EN": (0x000, 0, 1, 1, "RW"), "IMP_EN": (0x000, 1, 1, 1, "RW"),
        "DROP_EN": (0x000, 2, 1, 1, "RW"), "BLANK_EN": (0x000, 3, 1, 1, "RW"),
        "GUARD_PRE": (0x000, 8, 7, 32, "RW"), "GUARD_POST": (0x000, 16, 8, 8, "RW"),
        "CLIP_LEVEL": (0x004, 0, 12, 2047, "RW"), "IMP_MULT": (0x004, 16, 8, 0xA0, "RW"),
        "IDLE_TIMEOUT": (0x004, 24, 8, 16, "RW"),
        "DROP_LEVEL": (0x008, 0, 24, 512, "RW"), "DROP_SHIFT": (0x008, 24, 4, 4, "RW"),
        "AGC_TARGET": (0x00C, 0, 15, 1024, "RW"), "AGC_SHIFT": (0x00C, 16, 5, 7, "RW"),
        "PWR_SHIFT": (0x00C, 24, 5, 10, "RW"),
        "DC_SHIFT": (0x010, 0, 5, 12, "RW"), "IQ_SHIFT": (0x010, 8, 5, 11, "RW"),
        "RELEARN": (0x010, 16, 16, 6144, "RW"),
        "DC_FREEZE": (0x100, 0, 1, 0, "RW"), "IQ_FREEZE": (0x100, 1, 1, 0, "RW"),
        "AGC_FREEZE": (0x100, 2, 1, 0, "RW"), "DC_LOAD": (0x100, 8, 1, 0, "RW"),
        "IQ_LOAD": (0x100, 9, 1, 0, "RW"), "AGC_LOAD": (0x100, 10, 1, 0, "RW"),
        "DC_I_VAL": (0x104, 0, 32, 0, "RW"), "DC_Q_VAL": (0x108, 0, 32, 0, "RW"),
        "IQ_GAIN_VAL": (0x10C, 0, 32, 0, "RW"), "IQ_PHASE_VAL": (0x110, 0, 32, 0, "RW"),
        "AGC_GAIN_VAL": (0x114, 0, 32, 0, "RW"), "AGC_PWR_VAL": (0x118, 0, 32, 0, "RW"),
        "DC_I": (0x180, 0, 32, 0, "RO"), "DC_Q": (0x184, 0, 32, 0, "RO"),
        "IQ_GAIN": (0x188, 0, 32, 0x40000000, "RO"), "IQ_PHASE": (0x18C, 0, 32, 0, "RO"),
        "AGC_GAIN": (0x190, 0, 32, 0x01000000, "RO"), "AGC_PWR": (0x194, 0, 32, 0x04000000, "RO"),
        "DROP_PWR": (0x198, 0, 32, 0, "RO"),
        "DROP_ACT": (0x19C, 0, 1, 0, "RO"), "TAG_ACT": (0x19C, 1, 1, 0, "RO"),
        "RELEARN_ACT": (0x19C, 2, 1, 0, "RO"),
    },
    DEC: {
        "DEC_STAGES": (0x000, 0, 3, 0, "RW"),
    },
    # The filter table gives word numbers of each section, taken here as consecutive words
    MF: {
        "TAG_DELAY": (0x000, 0, 8, 64, "RW"), "TAG_SPAN": (0x000, 8, 7, 64, "RW"),
        "COEF_ADDR": (0x100, 0, 8, 0, "W"), "COEF_I": (0x104, 0, 16, 0, "W"),
        "COEF_Q": (0x104, 16, 16, 0, "W"), "CLEAR": (0x108, 0, 1, 0, "W"),
        "PAGE": (0x180, 0, 1, 0, "RO"), "BUSY": (0x180, 1, 1, 0, "RO"),
        "PEND": (0x180, 2, 1, 0, "RO"), "OVF": (0x180, 3, 1, 0, "RO"),
        "ADDR": (0x180, 8, 8, 0, "RO"), "PEAK": (0x184, 0, 9, 0, "RO"),
        "BLOCKS": (0x188, 0, 32, 0, "RO"),
    },
    STR: {
        "STEP": (0x000, 0, 32, 0x40000000, "RW"),
        "RECIP": (0x004, 0, 16, 0x2000, "RW"), "KP_SHIFT": (0x004, 16, 5, 10, "RW"),
        "KI_SHIFT": (0x004, 21, 5, 20, "RW"), "OPEN_LOOP": (0x004, 26, 1, 0, "RW"),
        "MU_FORCE": (0x004, 27, 1, 0, "RW"), "MON_SHIFT": (0x004, 28, 4, 8, "RW"),
        "MU_VALUE": (0x008, 0, 15, 0, "RW"), "LOCK_SPAN": (0x008, 16, 4, 8, "RW"),
        "SLIP_THR": (0x008, 20, 8, 80, "RW"), "LOCK_AVG": (0x008, 28, 3, 4, "RW"),
        "LOCK_ON": (0x00C, 0, 8, 23, "RW"), "LOCK_OFF": (0x00C, 8, 8, 8, "RW"),
        "PHASE_INIT": (0x00C, 16, 16, 0, "RW"),
        "ACQ_KP": (0x010, 0, 4, 0xF, "RW"), "ACQ_KI": (0x010, 4, 4, 1, "RW"),
        "TRACK_KP": (0x010, 8, 4, 0, "RW"), "TRACK_KI": (0x010, 12, 4, 2, "RW"),
        "ERASE_THR": (0x010, 16, 8, 48, "RW"),
        "RESTART": (0x100, 0, 1, 0, "RW"), "STEP_SKIP": (0x100, 1, 1, 0, "RW"),
        "STEP_INSERT": (0x100, 2, 1, 0, "RW"),
        "FREQ": (0x180, 0, 32, 0, "RO"), "STEP_NOW": (0x184, 0, 32, 0x40000000, "RO"),
        "SPREAD_ON": (0x188, 0, 32, 0, "RO"), "SPREAD_MID": (0x18C, 0, 32, 0, "RO"),
        "LOCK": (0x190, 0, 1, 0, "RO"), "SPANS": (0x190, 8, 8, 0, "RO"),
        "MONITOR": (0x190, 16, 16, 0, "RO"), "ERROR": (0x194, 0, 32, 0, "RO"),
    },
    FSC: {
        "UW_PAT0": (0x000, 0, 32, 0xF3C2A64B, "RW"), "UW_PAT1": (0x004, 0, 32, 0x1EE69D58, "RW"),
        "UW_PAT2": (0x008, 0, 32, 0, "RW"), "UW_PAT3": (0x00C, 0, 32, 0, "RW"),
        "UW_LEN": (0x010, 0, 8, 64, "RW"), "HDR_REP": (0x010, 8, 4, 3, "RW"),
        "CONFIRM_N": (0x010, 12, 4, 2, "RW"), "MISS_N": (0x010, 16, 4, 3, "RW"),
        "FREQ_EN": (0x010, 24, 1, 1, "RW"), "FINE_EN": (0x010, 25, 1, 1, "RW"),
        "FINE_UW": (0x010, 26, 2, 0, "RW"), "FINE_PILOT": (0x010, 28, 2, 1, "RW"),
        "REF_HOLD": (0x010, 30, 1, 0, "RW"),
        "FRAME_LEN": (0x014, 0, 16, 2048, "RW"), "PILOT_LEN": (0x014, 16, 8, 16, "RW"),
        "REF_GUARD": (0x014, 24, 8, 8, "RW"), "PILOT_SPACING": (0x018, 0, 16, 512, "RW"),
        "ACCEPT_FRAC": (0x01C, 0, 16, 0x4000, "RW"), "CORR_SHIFT": (0x01C, 16, 4, 7, "RW"),
        "REF_LEAD": (0x01C, 20, 12, 0, "RW"),
        "CAR_KP": (0x020, 0, 16, 0x6000, "RW"), "CAR_KI": (0x020, 16, 16, 0x1000, "RW"),
        "SLIP_THRESH": (0x024, 0, 16, 0x2000, "RW"), "SNR_AVG": (0x024, 16, 4, 6, "RW"),
        "FLL_SHIFT": (0x024, 20, 4, 1, "RW"), "NVAR_SHIFT": (0x024, 24, 4, 8, "RW"),
        "SEG_THRESH": (0x028, 0, 16, 0x0C00, "RW"),
        "RELOCK": (0x100, 0, 1, 0, "RW"), "CAR_HOLD": (0x100, 1, 1, 0, "RW"),
        "STATE": (0x180, 0, 2, 0, "RO"), "FINE": (0x180, 2, 1, 0, "RO"),
        "SEG_OFF": (0x180, 3, 1, 0, "RO"),
        "MODE": (0x180, 4, 4, 0, "RO"), "FRAME_NUM": (0x180, 16, 16, 0, "RO"),
        "FREQ": (0x184, 0, 32, 0, "RO"), "PHASE_ERR": (0x188, 0, 16, 0, "RO"),
        "SIG_POW": (0x18C, 0, 16, 0, "RO"), "NOISE_POW": (0x18C, 16, 16, 0, "RO"),
    },
    SEQ: {
        "QSHIFT": (0x000, 0, 4, 8, "RW"), "SLIP_ERASE": (0x000, 4, 4, 2, "RW"),
        "BATCH": (0x000, 8, 5, 0, "RW"), "ERASE_REACH": (0x000, 16, 8, 255, "RW"),
        "DIST_LAG": (0x000, 24, 8, 48, "RW"),
        "K1": (0x004, 0, 7, 48, "RW"), "LEAD": (0x004, 8, 6, 8, "RW"),
        "STEP": (0x004, 16, 6, 16, "RW"),
        "PWR_LO": (0x008, 0, 16, 0x0100, "RW"), "PWR_HI": (0x008, 16, 16, 0x4000, "RW"),
        "HYST_ENTER": (0x00C, 0, 8, 4, "RW"), "HYST_EXIT": (0x00C, 8, 8, 4, "RW"),
        "FILL_MARK": (0x00C, 16, 16, 768, "RW"),
        "DIST_LO0": (0x010, 0, 16, 0, "RW"), "DIST_HI0": (0x010, 16, 16, 0xFFFF, "RW"),
        "DIST_LO1": (0x014, 0, 16, 0, "RW"), "DIST_HI1": (0x014, 16, 16, 0xFFFF, "RW"),
        "PRIMARY": (0x100, 0, 1, 0, "RW"), "FB_EN": (0x100, 1, 1, 1, "RW"),
        "IDLE": (0x180, 0, 1, 1, "RO"), "FALLBACK": (0x180, 1, 1, 0, "RO"),
        "LOAD_HOLD": (0x180, 2, 2, 0, "RO"), "PRIMARY_NOW": (0x180, 4, 1, 0, "RO"),
        "FILL": (0x180, 16, 16, 0, "RO"), "WINDOWS": (0x184, 0, 32, 0, "RO"),
    },
    SPAD: {
        "CAP_BASE": (0x000, 6, 26, 0, "RW"), "CAP_SIZE": (0x004, 6, 26, 0, "RW"),
        "CAP_MODE": (0x008, 0, 2, 0, "RW"), "SRC_BASE": (0x00C, 6, 26, 0, "RW"),
        "SRC_COUNT": (0x010, 0, 16, 0, "RW"),
        "LOAD_ADDR": (0x100, 6, 26, 0, "RW"), "LOAD_BANK": (0x104, 0, 1, 0, "RW"),
        "LOAD_START": (0x104, 8, 1, 0, "RW"), "CAP_RD": (0x108, 6, 26, 0, "RW"),
        "SRC_START": (0x10C, 0, 1, 0, "RW"),
        "BANK_VALID": (0x180, 0, 2, 0, "RO"), "LOAD_BUSY": (0x180, 4, 1, 0, "RO"),
        "LOAD_TARGET": (0x180, 5, 1, 0, "RO"), "LOAD_RESULT": (0x180, 8, 4, 0, "RO"),
        "CAP_STOPPED": (0x180, 12, 1, 0, "RO"), "CAP_BUSY": (0x180, 13, 1, 0, "RO"),
        "SRC_BUSY": (0x180, 14, 1, 0, "RO"), "SRC_RESULT": (0x180, 16, 2, 0, "RO"),
        "CAP_PTR": (0x184, 0, 32, 0, "RO"), "CAP_SEQ": (0x188, 0, 32, 0, "RO"),
    },
    DMAP: {
        "MODE_MOD": (0x000, 0, 32, 0xFFAA5500, "RW"),
        "QPSK_RAD": (0x004, 0, 8, 128, "RW"), "QPSK_PHASE": (0x004, 8, 8, 24, "RW"),
        "8PSK_RAD": (0x004, 16, 8, 128, "RW"), "8PSK_PHASE": (0x004, 24, 8, 0, "RW"),
        "16APSK_RAD1": (0x008, 0, 8, 56, "RW"), "16APSK_PHASE1": (0x008, 8, 8, 24, "RW"),
        "16APSK_RAD2": (0x008, 16, 8, 144, "RW"), "16APSK_PHASE2": (0x008, 24, 8, 8, "RW"),
        "32APSK_RAD1": (0x00C, 0, 8, 31, "RW"), "32APSK_PHASE1": (0x00C, 8, 8, 24, "RW"),
        "32APSK_RAD2": (0x00C, 16, 8, 88, "RW"), "32APSK_PHASE2": (0x00C, 24, 8, 8, "RW"),
        "32APSK_RAD3": (0x010, 0, 8, 163, "RW"), "32APSK_PHASE3": (0x010, 8, 8, 0, "RW"),
        "PILOT_AMP": (0x010, 16, 7, 64, "RW"), "NVAR_LOG2": (0x010, 24, 3, 5, "RW"),
        "LLR_SCALE": (0x014, 0, 8, 32, "RW"), "LABEL_QPSK": (0x014, 8, 8, 0xB4, "RW"),
        "LABEL_8PSK": (0x018, 0, 24, 0x97E4C8, "RW"),
        "LABEL_16APSK_0": (0x01C, 0, 32, 0x76543210, "RW"),
        "LABEL_16APSK_1": (0x020, 0, 32, 0xFEDCBA98, "RW"),
        "LABEL_32APSK_0": (0x024, 0, 30, 0x0A418820, "RW"),
        "LABEL_32APSK_1": (0x028, 0, 30, 0x16A4A0E6, "RW"),
        "LABEL_32APSK_2": (0x02C, 0, 30, 0x2307B9AC, "RW"),
        "LABEL_32APSK_3": (0x030, 0, 30, 0x2F6AD272, "RW"),
        "LABEL_32APSK_4": (0x034, 0, 30, 0x3BCDEB38, "RW"),
        "LABEL_32APSK_5": (0x038, 0, 10, 0x3FE, "RW"),
        "NVAR_CLEAR": (0x100, 0, 1, 0, "RW"), "NVAR_HOLD": (0x100, 1, 1, 0, "RW"),
        "NVAR0": (0x180, 0, 16, 256, "RO"), "NVAR1": (0x180, 16, 16, 256, "RO"),
        "NVAR_VALID": (0x184, 0, 2, 0, "RO"), "BUILD_BUSY": (0x184, 2, 1, 1, "RO"),
    },
}

COUNTERS = ("FRAME_LOCK", "FRAME_LOST", "TIMING_SKIP", "TIMING_INSERT", "CYCLE_SLIP",
            "ERASED_SYM", "FB_WINDOW", "FB_ENTRY", "OVERFLOW_SEG", "CAP_DROP", "UW_UNCONFIRMED",
            "CLIP", "IMPULSE", "DROPOUT", "FRAME_OUT", "MIXED_FB", "FB_REDIRECT", "LOAD_DONE",
            "LOAD_ERR", "LOAD_REFUSED", "NO_BANK", "CAP_WRITTEN", "CAP_ERR", "SRC_ERR",
            "SWAP_REFUSED", "FRAME_DROP", "AGC_RELEARN", "INPUT_IDLE", "SEG_ERASE")

IRQ = dict(CMT_ERR=0, FRAME_LOCK=1, FRAME_LOST=2, TIMING_LOST=3, CYCLE_SLIP=4, OVERFLOW=5,
           LOAD_DONE=6, LOAD_ERR=7, LOAD_REFUSED=8, CAP_DROP=9, BUSY_CLEAR=10, FALLBACK=11,
           CAP_ERR=12, SRC_DONE=13, SRC_ERR=14, SWAP_REFUSED=15, AGC_RELEARN=16,
           INPUT_IDLE=17)

STATUS_BITS = dict(TIMING_LOCK=0, FRAME_LOCK=1, SEQ_IDLE=2, BANK_VALID=3, LOAD_BUSY=5,
                   FRAME_PAGE=6)


def counter(name):
    return CNT + 4 * COUNTERS.index(name)


def field(block, name):
    """Address, mask and shift of a field."""
    offset, lsb, width, _, _ = FIELDS[block][name]
    return block + offset, ((1 << width) - 1) << lsb, lsb


def words(block):
    """Reset value and defined-bit mask of every word of a block, by offset."""
    out = {}
    for offset, lsb, width, reset, _ in FIELDS[block].values():
        value, mask = out.get(offset, (0, 0))
        out[offset] = (value | (reset << lsb), mask | (((1 << width) - 1) << lsb))
    return out


def build_word(lanes):
    rows, cols = 32, 4 * lanes
    return lanes | (rows << 8) | (cols << 16)
