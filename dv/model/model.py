"""Transaction-level model of the block: registers, configuration banks and
commit, syndrome ingest, the decoder core, decisions and statistics."""

import copy
from dataclasses import dataclass, field

import numpy as np

import benes
import decoder
import dem as dem_model

ID_VALUE = 0x494D4204
DEM_ID_VALUE = 0x494D4205
OUTCOME_W = 16
LOGICALS = 16
HIST_BINS = 16
COUNTER_MAX = (1 << 32) - 1

REG_ID = 0x000
REG_CTRL = 0x004
REG_CMD = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_COMMIT_ERROR = 0x018
REG_STAT_BASE = 0x020
REG_HIST_BASE = 0x040
REG_STAT_WINDOWS = 0x084
REG_STAT_OVERRUNS = 0x088
REG_STAT_OSD_RUNS = 0x08C
REG_STAT_OSD_SOLVED = 0x090
REG_STAT_OSD_ACCEPTS = 0x094
REG_STAT_ERASED = 0x098
REG_STAT_ERASED_ACCEPTS = 0x09C
REG_STAT_LIMIT_REJECTS = 0x0A0
REG_ERASED_HIST_BASE = 0x0C0
REG_OSD_CONF_HIST_BASE = 0x400
REG_OSD_COST_HIST_BASE = 0x440
REG_GEOMETRY = 0x100
REG_DECODE = 0x104
REG_THRESHOLD = 0x108
REG_DEADLINE = 0x10C
REG_SLIDING = 0x114
REG_COMMIT_MASK = 0x118
REG_OSD = 0x11C
REG_OSD_LIMITS = 0x120
REG_ERASURE = 0x124
REG_DEM = 0x12C
REG_DEM_SOURCE = 0x130
REG_DEM_COMMIT_MASK = 0x134
REG_OUTCOME_MAP = 0x140
REG_ERASURE_SOURCE_BASE = 0x180
REG_SLOT_BASE = 0x200
REG_LLR_BASE = 0x1000
REG_SUPPORT_BASE = 0x2000
REG_PERM_BASE = 0x800
REG_PERM_END = 0xC00
REG_LLR_DEM = 0x1800
REG_SUPPORT_DEM = 0x3000
PERM_ROW_BYTES = 128
PERM_SLOT_BYTES = 64
PERM_MASK_WORD = 1
PERM_SETTING_WORD = 3
PERM_SETTING_WORDS = 11

CMD_COMMIT = 1
CMD_FLUSH = 2
CMD_SNAPSHOT = 4
CMD_CLEAR = 8

IRQ_COMMIT_DONE = 0
IRQ_COMMIT_ERROR = 1
IRQ_FRAME_ERROR = 2
IRQ_TAG_GAP = 3
IRQ_TIMEOUT = 4
IRQ_OVERRUN = 5
IRQ_BITS = 0x3F

CERR_GEOMETRY = 0
CERR_FRAMING = 1
CERR_SLOT_COL = 2
CERR_SLOT_DUP = 3
CERR_SHIFT = 4
CERR_COL_WEIGHT = 5
CERR_ITER_CAP = 6
CERR_DECODE = 7
CERR_SLIDING = 8
CERR_OSD = 9
CERR_ERASURE = 10
CERR_DEM_SLOTS = 11
CERR_DEM_EDGES = 12
CERR_DEM_COMMIT = 13

STATUS_DECODED = 0
STATUS_FRAME_ERROR = 1
STATUS_TIMEOUT = 2

STAT_NAMES = ("decisions", "accepts", "converged", "frame_errors", "timeouts", "tag_gaps")
OSD_STAT_NAMES = ("osd_runs", "osd_solved", "osd_accepts")
OSD_ORDER_MAX = 4
OSD_COST_MAX = (1 << 13) - 1
OSD_K_RESET = 32
OSD_ORDER_RESET = 4
OSD_LIMITS_RESET = 0x1FFF_0000
ERASED_STAT_NAMES = ("erased", "erased_accepts", "limit_rejects")
ERASED_MAX = decoder.ERASED_MAX
ERASURE_SOURCES = 24


@dataclass(frozen=True)
class Build:
    z_max: int
    mb_max: int
    nb_max: int
    slots: int
    k_max: int

    @property
    def geometry_mask(self):
        def bits(value):
            return (1 << value.bit_length()) - 1

        return {"mb": bits(self.mb_max), "nb": bits(self.nb_max), "z": bits(self.z_max)}

    @property
    def osd_k_reset(self):
        return min(OSD_K_RESET, self.k_max)

    @property
    def osd_reset(self):
        return self.osd_k_reset << 8 | OSD_ORDER_RESET << 16

    @property
    def col_mask(self):
        return (1 << (self.nb_max - 1).bit_length()) - 1

    @property
    def shift_mask(self):
        return (1 << (self.z_max - 1).bit_length()) - 1

    @property
    def fw_max(self):
        return self.nb_max

    @property
    def flag_beats_mask(self):
        return (1 << self.fw_max.bit_length()) - 1

    @property
    def flag_word_mask(self):
        return (1 << (self.fw_max - 1).bit_length()) - 1

    @property
    def nx_mask(self):
        return (1 << self.z_max.bit_length()) - 1

    @property
    def lane_mask(self):
        return (1 << self.z_max) - 1

    @property
    def network(self):
        return benes.Network(self.z_max)

    @property
    def llr_words(self):
        return -(-self.z_max // 4)

    @property
    def support_halves(self):
        return -(-self.z_max // 32)


FULL = Build(z_max=64, mb_max=8, nb_max=24, slots=12, k_max=32)
LAYOUT = Build(z_max=16, mb_max=8, nb_max=24, slots=12, k_max=16)
SMALL = Build(z_max=4, mb_max=3, nb_max=6, slots=4, k_max=6)


@dataclass
class Bank:
    build: Build
    mb: int = 0
    nb: int = 0
    z: int = 0
    rounds: int = 0
    bpr: int = 0
    norm: int = 14
    iter_cap: int = 32
    logicals: int = 0
    threshold: int = 0
    check_mask: int = 0
    deadline: int = 432
    sliding: int = 0
    commit_rounds: int = 0
    commit_mask: int = 0
    osd_enable: int = 0
    osd_accept: int = 0
    osd_k: int = None
    osd_order: int = OSD_ORDER_RESET
    osd_threshold: int = 0
    osd_cost_limit: int = OSD_COST_MAX
    flag_beats: int = 0
    erasure_prior: int = 0
    bin_shift: int = 0
    erasure_limit: int = ERASED_MAX
    sources: np.ndarray = None
    outcome_map: list = field(default_factory=lambda: [1 << i for i in range(OUTCOME_W)])
    slots: np.ndarray = None
    llr: np.ndarray = None
    support: np.ndarray = None
    nx: int = 0
    dem_source: tuple = (0, 0)
    dem_commit_mask: int = 0
    perms: list = None
    llr_dem: np.ndarray = None
    support_dem: np.ndarray = None

    def __post_init__(self):
        rows, width = self.build.mb_max, self.build.slots
        if self.osd_k is None:
            self.osd_k = self.build.osd_k_reset
        if self.slots is None:
            self.slots = np.zeros((rows, width, 3), dtype=np.int64)
        if self.sources is None:
            self.sources = np.zeros((self.build.nb_max, 2), dtype=np.int64)
        if self.llr is None:
            self.llr = np.zeros((self.build.nb_max, self.build.z_max), dtype=np.int64)
        if self.support is None:
            self.support = np.zeros((self.build.nb_max, LOGICALS, self.build.z_max), dtype=np.uint8)
        if self.perms is None:
            self.perms = [[[0, 0, 0] for _ in range(dem_model.SLOTS_PER_ROW)] for _ in range(rows)]
        if self.llr_dem is None:
            self.llr_dem = np.zeros(self.build.z_max, dtype=np.int64)
        if self.support_dem is None:
            self.support_dem = np.zeros((LOGICALS, self.build.z_max), dtype=np.uint8)

    def permutation_position(self, r, s):
        """True when slot position s of block-row r is a permutation position with its enable set."""
        k = s - (self.build.slots - dem_model.SLOTS_PER_ROW)
        return k >= 0 and bool(self.perms[r][k][0])

    def circulant_slots(self, r):
        """(valid, block-column, shift) of the slot positions of row r that are not enabled permutation positions."""
        return [tuple(int(v) for v in slot) for s, slot in enumerate(self.slots[r])
                if not self.permutation_position(r, s)]

    def code_rows(self):
        rows = []
        for r in range(self.mb):
            row = []
            for valid, col, shift in self.circulant_slots(r):
                if valid:
                    row.append((col, shift))
            rows.append(row)
        return rows

    def dem(self):
        """The DEM description, None with NX = 0."""
        if not self.nx:
            return None
        perms = [[tuple(slot) for slot in row] for row in self.perms]
        return dem_model.Dem(self.build.z_max, self.nx, perms, self.dem_commit_mask, self.dem_source)

    def dem_priors(self):
        signed = np.where(self.llr_dem >= 128, self.llr_dem - 256, self.llr_dem)
        return signed[: self.nx]

    def dem_supports(self):
        return self.support_dem[: self.logicals, : self.nx]

    def column_count(self):
        """Block-columns walked by initialization and the confidence pass, the DEM word included."""
        return self.nb + (1 if self.nx else 0)

    def job_time(self, depth=decoder.PIPE_DEPTH):
        return 16 + 2 * self.column_count() + (self.iter_cap + 1) * max(self.mb, depth) + 3 * depth

    def osd_time(self):
        return 16 + self.column_count() + self.osd_k + 2 * -(-self.osd_k // 8)

    def window_time(self, depth=decoder.PIPE_DEPTH):
        return self.job_time(depth) + self.mb + depth

    def job_time_osd(self, depth=decoder.PIPE_DEPTH):
        return self.job_time(depth) + (self.osd_time() if self.osd_enable else 0)

    def window_time_osd(self, depth=decoder.PIPE_DEPTH):
        return self.window_time(depth) + (self.osd_time() if self.osd_enable else 0)

    def priors(self):
        signed = np.where(self.llr >= 128, self.llr - 256, self.llr)
        return signed[: self.nb, : self.z]

    def supports(self):
        return self.support[: self.nb, : self.logicals, : self.z].transpose(1, 0, 2)

    def osd_settings(self):
        return (self.osd_k, self.osd_order) if self.osd_enable else None

    def erasure_sources(self):
        """(enable, flag word) of every block-column below NB."""
        return [(int(enable), int(word)) for enable, word in self.sources[: self.nb]]

    def flag_words(self):
        return self.rounds * self.flag_beats

    def commit_columns(self):
        return np.array([(self.commit_mask >> col) & 1 for col in range(self.nb)], dtype=bool)

    def validate(self):
        error = 0
        b = self.build
        if not (1 <= self.mb <= b.mb_max and 1 <= self.nb <= b.nb_max and 2 <= self.z <= b.z_max):
            error |= 1 << CERR_GEOMETRY
        if not (self.rounds >= 1 and self.bpr >= 1 and self.rounds * self.bpr == self.mb):
            error |= 1 << CERR_FRAMING
        weight = np.zeros(32, dtype=int)
        for r in range(min(self.mb, b.mb_max)):
            cols = []
            for valid, col, shift in self.circulant_slots(r):
                if not valid:
                    continue
                if col >= self.nb:
                    error |= 1 << CERR_SLOT_COL
                if shift >= self.z:
                    error |= 1 << CERR_SHIFT
                cols.append(int(col))
                weight[col] += 1
            if len(set(cols)) != len(cols):
                error |= 1 << CERR_SLOT_DUP
        if weight.max() > 6:
            error |= 1 << CERR_COL_WEIGHT
        if not 1 <= self.iter_cap <= 32:
            error |= 1 << CERR_ITER_CAP
        if not (1 <= self.norm <= 16 and self.logicals <= 16):
            error |= 1 << CERR_DECODE
        if self.sliding and not self.sliding_legal():
            error |= 1 << CERR_SLIDING
        if self.osd_enable and not (1 <= self.osd_k <= b.k_max and self.osd_order <= OSD_ORDER_MAX):
            error |= 1 << CERR_OSD
        if self.flag_beats and not self.erasure_legal():
            error |= 1 << CERR_ERASURE
        if self.nx:
            rows = min(self.mb, b.mb_max)
            sliding_rows = min(self.commit_rounds * self.bpr, rows) if self.sliding else None
            description = dem_model.Dem(b.z_max, self.nx, self.perms, self.dem_commit_mask, self.dem_source)
            for rule in description.rule_errors(rows, self.z, sliding_rows):
                error |= 1 << rule
        return error

    def erasure_legal(self):
        words = self.flag_words()
        if words > self.build.fw_max:
            return False
        if self.nx and self.dem_source[0] and self.dem_source[1] >= words:
            return False
        return all(word < words for enable, word in self.erasure_sources() if enable)

    def sliding_legal(self):
        if not (self.rounds >= 2 and 1 <= self.commit_rounds < self.rounds):
            return False
        # a block-column at or above NB fails rule 2 and needs no mask bit
        for r in range(min(self.commit_rounds * self.bpr, self.build.mb_max)):
            for valid, col, _ in self.circulant_slots(r):
                if valid and int(col) < self.nb and not (self.commit_mask >> int(col)) & 1:
                    return False
        return True


@dataclass
class Job:
    """A job, or an attempt of one or more windows in sliding mode. beats holds the
    raw beats of the whole attempt, syndrome the window being received."""

    tag: int
    bank: Bank
    bank_index: int = 0
    beats: list = field(default_factory=list)
    outcome: int = 0
    window: int = 0
    row: int = 0
    syndrome: np.ndarray = None
    converged: bool = True
    iterations: int = 0
    confidence: int = decoder.CONF_FULL
    correction: int = 0
    settled: bool = True
    solved: bool = False
    osd_cost: int = 0
    position: int = 0
    word: int = 0
    flags: np.ndarray = None
    erased: int = 0

    def __post_init__(self):
        if self.syndrome is None:
            self.syndrome = np.zeros((self.bank.mb, self.bank.z), dtype=np.uint8)
        if self.flags is None:
            self.flags = np.zeros((self.bank.build.fw_max, self.bank.build.z_max), dtype=np.uint8)

    def fold(self, converged, iterations, confidence, correction, solved=False, cost=0, erased=0):
        self.erased = min(ERASED_MAX, self.erased + erased)
        self.converged = self.converged and converged
        self.settled = self.settled and (converged or solved)
        self.solved = self.solved or solved
        if solved:
            self.osd_cost = max(self.osd_cost, cost)
        self.iterations = max(self.iterations, iterations)
        self.confidence = min(self.confidence, confidence)
        self.correction ^= correction

    @property
    def osd(self):
        return self.settled and self.solved


def decision_word(tag, accept, converged, status, iterations, confidence, correction, corrected, osd=0, erased=0):
    word = tag & 0xFF
    word |= (accept & 1) << 8
    word |= (converged & 1) << 9
    word |= (status & 3) << 10
    word |= (iterations & 0x3F) << 12
    word |= (confidence & 0x7F) << 18
    word |= (correction & 0xFFFF) << 25
    word |= (corrected & 0xFFFF) << 41
    word |= (osd & 1) << 57
    word |= (erased & 1) << 58
    return word


def parity16(value):
    return bin(value & 0xFFFF).count("1") & 1


def round_index(number):
    """TUSER round index of round number of an attempt or job: 0, 1, .., 7, 1, .., 7, 1, .."""
    return 0 if number == 0 else (number - 1) % 7 + 1


def lanes_of(value, z):
    return np.array([(value >> lane) & 1 for lane in range(z)], dtype=np.uint8)


def detector_bits(job):
    """Window syndrome (mb, z) from the raw beats of a complete job."""
    bank = job.bank
    raw = np.array([[(data >> lane) & 1 for lane in range(bank.z)] for data in job.beats], dtype=np.uint8)
    detectors = raw.copy()
    for k in range(bank.bpr, len(raw)):
        detectors[k] ^= raw[k - bank.bpr]
    return detectors


@dataclass
class Window:
    converged: bool
    iterations: int
    confidence: int
    correction: int
    osd_ran: bool = False
    solved: bool = False
    cost: int = 0
    carry: np.ndarray = None
    erased: int = 0

    def fields(self):
        return self.converged, self.iterations, self.confidence, self.correction, self.solved, self.cost, self.erased


def window_erasures(bank, flags):
    """Erased columns (1, nb, z) of a window from its flag words, None with the feature off."""
    if not bank.flag_beats or flags is None:
        return None
    words = np.asarray(flags)[None, : bank.flag_words(), : bank.z]
    return decoder.erased_columns(words, bank.erasure_sources(), bank.nb, bank.z)


def window_dem_erasures(bank, description, flags):
    """Erased DEM columns (1, nx), None without DEM columns or flag beats."""
    if description is None or not bank.flag_beats or flags is None:
        return None
    return description.erased(np.asarray(flags)[None, : bank.flag_words()], bank.flag_beats)


def decode_window(bank, syndrome, final, depth=decoder.PIPE_DEPTH, flags=None):
    """One window of an attempt; a middle window's confidence pass sees the committed
    block-columns and DEM columns only, and its carry is set when it is not final.
    flags holds the window's flag words (words, Z_MAX lanes)."""
    supports = bank.supports()
    columns = bank.commit_columns()
    description = bank.dem()
    dem_supports = bank.dem_supports() if description else None
    if not final:
        supports = supports * columns[None, :, None].astype(supports.dtype)
        if description:
            dem_supports = dem_supports * description.committed()[None].astype(dem_supports.dtype)
    rows = bank.code_rows()
    erased = window_erasures(bank, flags)
    dem_erased = window_dem_erasures(bank, description, flags)
    result = decoder.decode(rows, bank.nb, bank.z, bank.priors(), syndrome[None], supports, bank.norm, bank.iter_cap,
                            depth=depth, erased=erased, erasure_prior=bank.erasure_prior, dem=description,
                            dem_priors=bank.dem_priors() if description else None, dem_supports=dem_supports,
                            dem_erased=dem_erased)
    window = Window(bool(result.converged[0]), int(result.iterations[0]), int(result.confidence[0]),
                    int(result.correction[0]))
    if erased is not None:
        window.erased = int(decoder.erased_count(erased, None if final else columns)[0])
    if dem_erased is not None:
        counted = dem_erased[0] if final else dem_erased[0] & description.committed()
        window.erased += int(counted.sum())

    flips = dem_flips = None
    if bank.osd_enable:
        batch = decoder.post_process(rows, bank.nb, bank.z, result, syndrome[None], supports, bank.osd_k,
                                     bank.osd_order, dem=description, dem_supports=dem_supports)
        window.osd_ran = bool(batch.ran[0])
        window.solved = bool(batch.solved[0])
        window.cost = int(batch.cost[0])
        window.correction = int(batch.correction[0])
        flips, dem_flips = batch.flips, batch.dem_flips
    if not final:
        first = bank.commit_rounds * bank.bpr
        window.carry = decoder.carry(rows, bank.z, syndrome[None], result.posterior, first, columns, flips,
                                     dem=description, dem_posterior=result.dem_posterior, dem_flips=dem_flips)[0]
    return window


def decision(bank, tag, outcome, converged, iterations, confidence, correction, osd=False, cost=0, erased=0):
    """Decision word of a decoded attempt, and whether it counts in the histogram and in
    the OSD histograms. A count of erased columns above the limit rejects it and keeps it
    out of both."""
    corrected = 0
    for i in range(OUTCOME_W):
        bit = ((outcome >> i) & 1) ^ parity16(bank.outcome_map[i] & correction)
        corrected |= bit << i
    clean = (corrected & bank.check_mask) == 0
    if converged:
        accept = clean and confidence >= bank.threshold
    else:
        accept = (osd and bank.osd_accept and clean and confidence >= bank.osd_threshold
                  and cost <= bank.osd_cost_limit)
    limited = erased > bank.erasure_limit
    accept = accept and not limited
    word = decision_word(tag, int(accept), int(converged), STATUS_DECODED, iterations, confidence, correction,
                         corrected, int(osd), int(erased >= 1))
    return word, converged and clean and not limited, osd and clean and not limited


def masked_clean(bank, word):
    return ((word >> 41) & bank.check_mask) == 0



IDLE, OPEN, DISCARD = "IDLE", "OPEN", "DISCARD"


UNMAPPED = "unmapped"


class Block:
    def __init__(self, build=FULL, depth=decoder.PIPE_DEPTH, dem=True):
        self.build = build
        self.depth = depth
        # dem=False is the earlier design, which has no DEM registers
        self.dem = dem
        self.dem_written = False
        self.banks = [Bank(build), Bank(build)]
        self.active = 0
        self.configured = False
        self.busy = False
        self.old_bank = None
        self.commit_error = 0
        self.enable = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.live = dict.fromkeys(STAT_NAMES, 0)
        self.live_hist = [0] * HIST_BINS
        self.snap = dict.fromkeys(STAT_NAMES, 0)
        self.snap_hist = [0] * HIST_BINS
        # overruns depend on cycle timing and are never predicted, so a vector reads
        # STAT_OVERRUNS with mask 0 and IRQ_STATUS without bit 5 unless it paces its windows
        self.live_windows = 0
        self.snap_windows = 0
        self.live_overruns = 0
        self.snap_overruns = 0
        self.live_osd = dict.fromkeys(OSD_STAT_NAMES, 0)
        self.snap_osd = dict.fromkeys(OSD_STAT_NAMES, 0)
        self.live_osd_conf = [0] * HIST_BINS
        self.snap_osd_conf = [0] * HIST_BINS
        self.live_osd_cost = [0] * HIST_BINS
        self.snap_osd_cost = [0] * HIST_BINS
        self.live_erased = dict.fromkeys(ERASED_STAT_NAMES, 0)
        self.snap_erased = dict.fromkeys(ERASED_STAT_NAMES, 0)
        self.live_erased_hist = [0] * HIST_BINS
        self.snap_erased_hist = [0] * HIST_BINS
        self.state = IDLE
        self.job = None
        self.last_tag = None
        self.decisions = []
        self.settled = True

    # configuration bank access

    @property
    def shadow(self):
        return self.banks[1 - self.active]

    def dem_address(self, addr):
        """Decode of an address that the DEM columns add or change: a field tuple, UNMAPPED,
        or None for an address decoded as in the released design."""
        b = self.build
        if addr == REG_DEM:
            return ("nx",)
        if addr == REG_DEM_SOURCE:
            return ("source",)
        if addr in (REG_DEM_COMMIT_MASK, REG_DEM_COMMIT_MASK + 4):
            return ("commit", (addr - REG_DEM_COMMIT_MASK) // 4)
        if REG_PERM_BASE <= addr < REG_PERM_END:
            r, rest = divmod(addr - REG_PERM_BASE, PERM_ROW_BYTES)
            k, offset = divmod(rest, PERM_SLOT_BYTES)
            return ("perm", r, k, offset // 4) if r < b.mb_max else UNMAPPED
        dem_col = (REG_LLR_DEM - REG_LLR_BASE) // 64
        if REG_LLR_BASE <= addr < REG_SUPPORT_BASE:
            col, offset = divmod(addr - REG_LLR_BASE, 64)
            if (col < b.nb_max or col == dem_col) and offset < 4 * b.llr_words:
                return ("llr", min(col, b.nb_max), offset)
            return UNMAPPED
        if REG_SUPPORT_BASE <= addr < 2 * REG_SUPPORT_BASE:
            col, rest = divmod(addr - REG_SUPPORT_BASE, 128)
            logical, half = divmod(rest // 4, 2)
            if (col < b.nb_max or col == dem_col) and half < b.support_halves:
                return ("support", min(col, b.nb_max), logical, half)
            return UNMAPPED
        return None

    def write_dem_config(self, field, data):
        bank, b = self.shadow, self.build
        kind = field[0]
        if kind == "nx":
            bank.nx = data & b.nx_mask
        elif kind == "source":
            bank.dem_source = (data & 1, (data >> 8) & b.flag_word_mask)
        elif kind == "commit":
            shift = 32 * field[1]
            valid = (b.lane_mask >> shift) & 0xFFFFFFFF
            bank.dem_commit_mask = bank.dem_commit_mask & ~(valid << shift) | (data & valid) << shift
        elif kind == "perm":
            _, r, k, word = field
            slot = bank.perms[r][k]
            if word == 0:
                slot[0] = data & 1
            elif PERM_MASK_WORD <= word < PERM_SETTING_WORD:
                shift = 32 * (word - PERM_MASK_WORD)
                valid = (b.lane_mask >> shift) & 0xFFFFFFFF
                slot[2] = slot[2] & ~(valid << shift) | (data & valid) << shift
            elif word < PERM_SETTING_WORD + PERM_SETTING_WORDS:
                shift = 32 * (word - PERM_SETTING_WORD)
                valid = (((1 << b.network.bits) - 1) >> shift) & 0xFFFFFFFF
                slot[1] = slot[1] & ~(valid << shift) | (data & valid) << shift
        elif kind == "llr":
            _, col, offset = field
            table = bank.llr_dem if col == b.nb_max else bank.llr[col]
            for byte in range(4):
                if offset + byte < b.z_max:
                    table[offset + byte] = (data >> (8 * byte)) & 0xFF
            self.dem_written |= col == b.nb_max
        elif kind == "support":
            _, col, logical, half = field
            table = bank.support_dem[logical] if col == b.nb_max else bank.support[col, logical]
            for bit in range(32):
                lane = 32 * half + bit
                if lane < b.z_max:
                    table[lane] = (data >> bit) & 1
            self.dem_written |= col == b.nb_max

    def read_dem_config(self, field):
        bank, b = self.shadow, self.build
        kind = field[0]
        if kind == "nx":
            return bank.nx
        if kind == "source":
            return bank.dem_source[0] | bank.dem_source[1] << 8
        if kind == "commit":
            return (bank.dem_commit_mask >> (32 * field[1])) & 0xFFFFFFFF
        if kind == "perm":
            _, r, k, word = field
            enable, setting, mask = bank.perms[r][k]
            if word == 0:
                return enable
            if PERM_MASK_WORD <= word < PERM_SETTING_WORD:
                return (mask >> (32 * (word - PERM_MASK_WORD))) & 0xFFFFFFFF
            if word < PERM_SETTING_WORD + PERM_SETTING_WORDS:
                return (setting >> (32 * (word - PERM_SETTING_WORD))) & 0xFFFFFFFF
            return 0
        if kind == "llr":
            _, col, offset = field
            table = bank.llr_dem if col == b.nb_max else bank.llr[col]
            return sum(int(table[offset + i]) << (8 * i) for i in range(4) if offset + i < b.z_max)
        _, col, logical, half = field
        table = bank.support_dem[logical] if col == b.nb_max else bank.support[col, logical]
        return sum(int(table[32 * half + bit]) << bit for bit in range(32) if 32 * half + bit < b.z_max)

    def write_config(self, addr, data):
        bank, b = self.shadow, self.build
        if self.dem:
            field = self.dem_address(addr)
            if field is not None:
                if field != UNMAPPED:
                    self.write_dem_config(field, data)
                return
        if addr == REG_GEOMETRY:
            bank.mb = data & b.geometry_mask["mb"]
            bank.nb = (data >> 4) & b.geometry_mask["nb"]
            bank.z = (data >> 9) & b.geometry_mask["z"]
            bank.rounds = (data >> 16) & b.geometry_mask["mb"]
            bank.bpr = (data >> 20) & b.geometry_mask["mb"]
        elif addr == REG_DECODE:
            bank.norm = data & 0x1F
            bank.iter_cap = (data >> 8) & 0x3F
            bank.logicals = (data >> 16) & 0x1F
        elif addr == REG_THRESHOLD:
            bank.threshold = data & 0x7F
            bank.check_mask = (data >> 16) & 0xFFFF
        elif addr == REG_DEADLINE:
            bank.deadline = data & 0xFFF
        elif addr == REG_SLIDING:
            bank.sliding = data & 1
            bank.commit_rounds = (data >> 4) & b.geometry_mask["mb"]
        elif addr == REG_COMMIT_MASK:
            bank.commit_mask = data & ((1 << b.nb_max) - 1)
        elif addr == REG_OSD:
            bank.osd_enable = data & 1
            bank.osd_accept = (data >> 1) & 1
            bank.osd_k = (data >> 8) & 0x3F
            bank.osd_order = (data >> 16) & 7
        elif addr == REG_OSD_LIMITS:
            bank.osd_threshold = data & 0x7F
            bank.osd_cost_limit = (data >> 16) & OSD_COST_MAX
        elif addr == REG_ERASURE:
            bank.flag_beats = data & b.flag_beats_mask
            bank.bin_shift = (data >> 5) & 7
            bank.erasure_prior = (data >> 8) & 0x7F
            bank.erasure_limit = (data >> 16) & ERASED_MAX
        elif REG_OUTCOME_MAP <= addr < REG_OUTCOME_MAP + 4 * OUTCOME_W:
            bank.outcome_map[(addr - REG_OUTCOME_MAP) // 4] = data & 0xFFFF
        elif REG_ERASURE_SOURCE_BASE <= addr < REG_ERASURE_SOURCE_BASE + 4 * ERASURE_SOURCES:
            col = (addr - REG_ERASURE_SOURCE_BASE) // 4
            if col < b.nb_max:
                bank.sources[col] = (data & 1, (data >> 8) & b.flag_word_mask)
        elif REG_SLOT_BASE <= addr < REG_SLOT_BASE + 64 * b.mb_max:
            row, slot = divmod((addr - REG_SLOT_BASE) // 4, 16)
            if slot < b.slots:
                bank.slots[row, slot] = ((data >> 16) & 1, (data >> 8) & b.col_mask, data & b.shift_mask)
        elif REG_LLR_BASE <= addr < REG_LLR_BASE + 64 * b.nb_max:
            col, lane = divmod(addr - REG_LLR_BASE, 64)
            for byte in range(4):
                if lane + byte < b.z_max:
                    bank.llr[col, lane + byte] = (data >> (8 * byte)) & 0xFF
        elif REG_SUPPORT_BASE <= addr < REG_SUPPORT_BASE + 128 * b.nb_max:
            col, rest = divmod(addr - REG_SUPPORT_BASE, 128)
            logical, half = divmod(rest // 4, 2)
            for bit in range(32):
                lane = 32 * half + bit
                if lane < b.z_max:
                    bank.support[col, logical, lane] = (data >> bit) & 1

    def read_config(self, addr):
        bank, b = self.shadow, self.build
        if self.dem:
            field = self.dem_address(addr)
            if field is not None:
                return None if field == UNMAPPED else self.read_dem_config(field)
        if addr == REG_GEOMETRY:
            return bank.mb | bank.nb << 4 | bank.z << 9 | bank.rounds << 16 | bank.bpr << 20
        if addr == REG_DECODE:
            return bank.norm | bank.iter_cap << 8 | bank.logicals << 16
        if addr == REG_THRESHOLD:
            return bank.threshold | bank.check_mask << 16
        if addr == REG_DEADLINE:
            return bank.deadline
        if addr == REG_SLIDING:
            return bank.sliding | bank.commit_rounds << 4
        if addr == REG_COMMIT_MASK:
            return bank.commit_mask
        if addr == REG_OSD:
            return bank.osd_enable | bank.osd_accept << 1 | bank.osd_k << 8 | bank.osd_order << 16
        if addr == REG_OSD_LIMITS:
            return bank.osd_threshold | bank.osd_cost_limit << 16
        if addr == REG_ERASURE:
            return bank.flag_beats | bank.bin_shift << 5 | bank.erasure_prior << 8 | bank.erasure_limit << 16
        if REG_OUTCOME_MAP <= addr < REG_OUTCOME_MAP + 4 * OUTCOME_W:
            return bank.outcome_map[(addr - REG_OUTCOME_MAP) // 4]
        if REG_ERASURE_SOURCE_BASE <= addr < REG_ERASURE_SOURCE_BASE + 4 * ERASURE_SOURCES:
            col = (addr - REG_ERASURE_SOURCE_BASE) // 4
            if col >= b.nb_max:
                return 0
            enable, word = (int(v) for v in bank.sources[col])
            return enable | word << 8
        if REG_SLOT_BASE <= addr < REG_SLOT_BASE + 64 * b.mb_max:
            row, slot = divmod((addr - REG_SLOT_BASE) // 4, 16)
            if slot >= b.slots:
                return 0
            valid, col, shift = (int(v) for v in bank.slots[row, slot])
            return shift | col << 8 | valid << 16
        if REG_LLR_BASE <= addr < REG_LLR_BASE + 64 * b.nb_max:
            col, lane = divmod(addr - REG_LLR_BASE, 64)
            return sum(int(bank.llr[col, lane + i]) << (8 * i) for i in range(4) if lane + i < b.z_max)
        if REG_SUPPORT_BASE <= addr < REG_SUPPORT_BASE + 128 * b.nb_max:
            col, rest = divmod(addr - REG_SUPPORT_BASE, 128)
            logical, half = divmod(rest // 4, 2)
            lanes = [32 * half + bit for bit in range(32)]
            return sum(int(bank.support[col, logical, lane]) << bit for bit, lane in enumerate(lanes) if lane < b.z_max)
        return None

    def is_config(self, addr):
        return self.read_config(addr) is not None

    # apb

    def apb_write(self, addr, data):
        """Returns PSLVERR."""
        if addr & 3:
            return 1
        if addr == REG_CTRL:
            self.enable = data & 1
            return 0
        if addr == REG_CMD:
            if data & CMD_COMMIT and self.busy:
                return 1
            assert self.settled or not data & CMD_COMMIT, "commit while a copy may still be running"
            if data & CMD_SNAPSHOT:
                self.snap = dict(self.live)
                self.snap_hist = list(self.live_hist)
                self.snap_windows = self.live_windows
                self.snap_overruns = self.live_overruns
                self.snap_osd = dict(self.live_osd)
                self.snap_osd_conf = list(self.live_osd_conf)
                self.snap_osd_cost = list(self.live_osd_cost)
                self.snap_erased = dict(self.live_erased)
                self.snap_erased_hist = list(self.live_erased_hist)
            if data & CMD_CLEAR:
                self.live = dict.fromkeys(STAT_NAMES, 0)
                self.live_hist = [0] * HIST_BINS
                self.live_windows = 0
                self.live_overruns = 0
                self.live_osd = dict.fromkeys(OSD_STAT_NAMES, 0)
                self.live_osd_conf = [0] * HIST_BINS
                self.live_osd_cost = [0] * HIST_BINS
                self.live_erased = dict.fromkeys(ERASED_STAT_NAMES, 0)
                self.live_erased_hist = [0] * HIST_BINS
            if data & CMD_FLUSH:
                self.flush()
            if data & CMD_COMMIT:
                self.commit()
            return 0
        if addr == REG_IRQ_STATUS:
            self.irq_status &= ~data
            return 0
        if addr == REG_IRQ_ENABLE:
            self.irq_enable = data & IRQ_BITS
            return 0
        if self.is_config(addr):
            if self.busy:
                return 1
            assert self.settled, "configuration write while a commit may still be copying"
            self.write_config(addr, data)
            return 0
        return 1

    def apb_read(self, addr):
        """Returns (PRDATA, PSLVERR)."""
        if addr & 3:
            return 0, 1
        if addr == REG_ID:
            return (DEM_ID_VALUE if self.dem else ID_VALUE), 0
        if addr == REG_CTRL:
            return self.enable, 0
        if addr == REG_CMD:
            return 0, 0
        if addr == REG_STATUS:
            value = int(self.configured) | int(self.busy) << 1 | self.active << 2 | int(self.state == OPEN) << 3
            return value, 0
        if addr == REG_IRQ_STATUS:
            return self.irq_status, 0
        if addr == REG_IRQ_ENABLE:
            return self.irq_enable, 0
        if addr == REG_COMMIT_ERROR:
            return self.commit_error, 0
        if REG_STAT_BASE <= addr < REG_STAT_BASE + 4 * len(STAT_NAMES):
            return self.snap[STAT_NAMES[(addr - REG_STAT_BASE) // 4]], 0
        if REG_HIST_BASE <= addr < REG_HIST_BASE + 4 * HIST_BINS:
            return self.snap_hist[(addr - REG_HIST_BASE) // 4], 0
        if addr == REG_STAT_WINDOWS:
            return self.snap_windows, 0
        if addr == REG_STAT_OVERRUNS:
            return self.snap_overruns, 0
        if REG_STAT_OSD_RUNS <= addr < REG_STAT_OSD_RUNS + 4 * len(OSD_STAT_NAMES):
            return self.snap_osd[OSD_STAT_NAMES[(addr - REG_STAT_OSD_RUNS) // 4]], 0
        if REG_STAT_ERASED <= addr < REG_STAT_ERASED + 4 * len(ERASED_STAT_NAMES):
            return self.snap_erased[ERASED_STAT_NAMES[(addr - REG_STAT_ERASED) // 4]], 0
        if REG_ERASED_HIST_BASE <= addr < REG_ERASED_HIST_BASE + 4 * HIST_BINS:
            return self.snap_erased_hist[(addr - REG_ERASED_HIST_BASE) // 4], 0
        if REG_OSD_CONF_HIST_BASE <= addr < REG_OSD_CONF_HIST_BASE + 4 * HIST_BINS:
            return self.snap_osd_conf[(addr - REG_OSD_CONF_HIST_BASE) // 4], 0
        if REG_OSD_COST_HIST_BASE <= addr < REG_OSD_COST_HIST_BASE + 4 * HIST_BINS:
            return self.snap_osd_cost[(addr - REG_OSD_COST_HIST_BASE) // 4], 0
        value = self.read_config(addr)
        if value is None:
            return 0, 1
        return value, 0

    # commit

    def commit(self):
        self.commit_error = 0
        error = self.shadow.validate()
        if error:
            self.commit_error = error
            self.irq_status |= 1 << IRQ_COMMIT_ERROR
            return
        self.old_bank = self.active
        self.active = 1 - self.active
        self.configured = True
        self.busy = True
        self.finish_commit()

    def commit_cycles(self):
        """Cycles of a commit of the shadow bank now: the check, and the copy on idle tables."""
        b = self.build
        check = b.mb_max + 3 if not self.shadow.nx else 2 * b.mb_max + 4
        copy_cycles = 2 * b.nb_max + (4 if self.dem_written else 2)
        return check, copy_cycles

    def finish_commit(self):
        if not self.busy:
            return
        if self.job is not None and self.job.bank_index == self.old_bank:
            return
        old = self.banks[self.old_bank]
        self.banks[self.old_bank] = copy.deepcopy(self.banks[self.active])
        if not self.dem_written:
            # the copy leaves the DEM table words out until one has been written
            self.banks[self.old_bank].llr_dem = old.llr_dem
            self.banks[self.old_bank].support_dem = old.support_dem
        self.busy = False
        self.irq_status |= 1 << IRQ_COMMIT_DONE

    # ingest

    def flush(self):
        if self.state == OPEN:
            self.close(frame_error=True, outcome=0)
            self.state = DISCARD
        else:
            self.state = IDLE

    def start(self, tag):
        if self.last_tag is not None and tag != (self.last_tag + 1) & 0xFF:
            self.live["tag_gaps"] = min(COUNTER_MAX, self.live["tag_gaps"] + 1)
            self.irq_status |= 1 << IRQ_TAG_GAP
        self.last_tag = tag
        self.job = Job(tag=tag, bank=copy.deepcopy(self.banks[self.active]), bank_index=self.active)
        self.state = OPEN

    def beat(self, tdata, tuser, tlast):
        """One accepted syndrome beat; returns the decisions it closes."""
        assert self.configured and self.enable or self.state == OPEN, "the beat would never be accepted"
        before = len(self.decisions)
        tag, round_index, outcome = tuser & 0xFF, (tuser >> 8) & 7, (tuser >> 11) & 0xFFFF
        if self.state == OPEN and round_index == 0 and tag != self.job.tag:
            self.close(frame_error=True, outcome=0)
            self.state = IDLE
        if self.state == OPEN:
            self.take(tdata, tag, round_index, outcome, tlast)
        elif self.state == IDLE:
            if round_index == 0:
                self.start(tag)
                self.take(tdata, tag, round_index, outcome, tlast)
            elif not tlast:
                self.state = DISCARD
        else:
            if round_index == 0 and tag != self.last_tag:
                self.start(tag)
                self.take(tdata, tag, round_index, outcome, tlast)
            elif tlast:
                self.state = IDLE
        return self.decisions[before:]

    def take(self, tdata, tag, index, outcome, tlast):
        job = self.job
        bank = job.bank
        span = bank.bpr + bank.flag_beats
        if index != round_index(job.position // span) or tag != job.tag:
            self.close(frame_error=True, outcome=0)
            self.state = IDLE if tlast else DISCARD
            return

        raw = tdata & ((1 << bank.z) - 1)
        flag = job.position % span >= bank.bpr
        job.position += 1
        if flag:
            # the DEM source reads flag bits at and above Z
            job.flags[job.word] = lanes_of(tdata, bank.build.z_max)
            job.word += 1
            ends = job.word == bank.flag_words()
        else:
            # detectors run on across windows, flag beats are never XORed
            k = len(job.beats)
            detector = raw ^ job.beats[k - bank.bpr] if k >= bank.bpr else raw
            job.beats.append(raw)
            job.syndrome[job.row] = lanes_of(detector, bank.z)
            job.row += 1
            ends = not bank.flag_beats and job.row == bank.mb

        if tlast and not ends:
            self.close(frame_error=True, outcome=outcome)
            self.state = IDLE
        elif ends and not tlast and bank.sliding:
            self.middle()
        elif ends and not tlast:
            self.close(frame_error=True, outcome=0)
            self.state = DISCARD
        elif ends:
            self.close(frame_error=False, outcome=outcome)
            self.state = IDLE

    def middle(self):
        job = self.job
        bank = job.bank
        window = decode_window(bank, job.syndrome, final=False, depth=self.depth, flags=job.flags)
        job.fold(*window.fields())
        self.count_window(window)
        restart = bank.mb - bank.commit_rounds * bank.bpr
        job.syndrome = np.zeros_like(job.syndrome)
        job.syndrome[:restart] = window.carry
        job.row = restart

        # retained rounds keep their flag words
        kept = (bank.rounds - bank.commit_rounds) * bank.flag_beats
        retained = job.flags[bank.commit_rounds * bank.flag_beats : bank.flag_words()].copy()
        job.flags = np.zeros_like(job.flags)
        job.flags[:kept] = retained
        job.word = kept
        job.window += 1

    def count_window(self, window):
        self.live_windows = min(COUNTER_MAX, self.live_windows + 1)
        if window.osd_ran:
            self.bump(self.live_osd, "osd_runs")
        if window.solved:
            self.bump(self.live_osd, "osd_solved")

    @staticmethod
    def bump(counters, key):
        counters[key] = min(COUNTER_MAX, counters[key] + 1)

    def close(self, frame_error, outcome):
        job, self.job = self.job, None
        if frame_error:
            self.irq_status |= 1 << IRQ_FRAME_ERROR
            word = decision_word(job.tag, 0, 0, STATUS_FRAME_ERROR, 0, 0, 0, outcome)
            self.emit(word, False, 0)
        else:
            job.outcome = outcome
            window = decode_window(job.bank, job.syndrome, final=True, depth=self.depth, flags=job.flags)
            job.fold(*window.fields())
            self.count_window(window)
            word, eligible, osd_eligible = decision(job.bank, job.tag, outcome, job.converged, job.iterations,
                                                    job.confidence, job.correction, job.osd, job.osd_cost, job.erased)
            self.emit(word, eligible, job.confidence, osd_eligible, job.osd_cost)
            self.count_erased(job, word)
        if self.busy:
            self.finish_commit()
            if not self.busy:
                self.settled = False

    def emit(self, word, eligible, confidence, osd_eligible=False, cost=0):
        self.decisions.append(word)
        status = (word >> 10) & 3

        def count(name, condition=True):
            if condition:
                self.live[name] = min(COUNTER_MAX, self.live[name] + 1)

        count("decisions")
        count("accepts", (word >> 8) & 1)
        count("converged", (word >> 9) & 1)
        count("frame_errors", status == STATUS_FRAME_ERROR)
        count("timeouts", status == STATUS_TIMEOUT)
        if status == STATUS_DECODED and eligible:
            self.live_hist[confidence >> 3] = min(COUNTER_MAX, self.live_hist[confidence >> 3] + 1)
        if (word >> 8) & 1 and not (word >> 9) & 1:
            self.bump(self.live_osd, "osd_accepts")
        if status == STATUS_DECODED and osd_eligible:
            self.bump(self.live_osd_conf, confidence >> 3)
            self.bump(self.live_osd_cost, min(cost >> 4, HIST_BINS - 1))


    def count_erased(self, job, word):
        if (word >> 58) & 1:
            self.bump(self.live_erased, "erased")
            if (word >> 8) & 1:
                self.bump(self.live_erased, "erased_accepts")
        decoded = ((word >> 10) & 3) == STATUS_DECODED
        if decoded and job.erased > job.bank.erasure_limit:
            self.bump(self.live_erased, "limit_rejects")
        if decoded and masked_clean(job.bank, word):
            self.bump(self.live_erased_hist, min(job.erased >> job.bank.bin_shift, HIST_BINS - 1))


def raw_beats(detectors, bpr):
    """Inverse of the detector XOR: the raw round bits that produce detectors."""
    raw = np.array(detectors, dtype=np.uint8).copy()
    for k in range(bpr, len(raw)):
        raw[k] ^= raw[k - bpr]
    return raw


def pack_lanes(bits):
    return sum(int(b) << i for i, b in enumerate(bits))
