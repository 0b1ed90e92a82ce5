"""Occasion command checks and candidate list.

Follows *Plaster-WUS interface specification*, sections "Occasion commands"
and "Candidates", with the search-space hashing of TS 38.213 section 10.1
(n_CI term and M_max over the configured scheduled cells), which py3gpp
0.6.0 does not implement.
"""

from dataclasses import dataclass, field

from . import polar

HASH_MODULUS = 65537
HASH_FACTORS = (39827, 39829, 39839)
LEVELS = (1, 2, 4, 8, 16)
E_PER_CCE = 108
LLR_BUFFER_BEATS = 1024
MAX_RAW_CANDIDATES = 96
MAX_DECODES = 64

STATUS_OK = "OK"
STATUS_CMD_ERROR = "CMD_ERROR"

ERROR_NONE = 0
ERROR_CORESET_DISABLED = 1
ERROR_SET_NOT_ON_CORESET = 2
ERROR_FOOTPRINT = 3
ERROR_SLOT_RANGE = 4
ERROR_EMPTY_MASK = 5
ERROR_RAW_LIMIT = 6
ERROR_CANDIDATE_LIMIT = 7
ERROR_CELL_MASK = 8

NORMAL = "NORMAL"
DUPLICATE = "DUPLICATE"
INFEASIBLE = "INFEASIBLE"


@dataclass
class Candidate:
    """One raw candidate.

    cell is the entry (scheduled cell) the candidate belongs to, and n_ci
    its n_CI. ss_mask, cell_mask and rnti_mask of a NORMAL candidate include
    what it absorbed from its duplicates; a DUPLICATE or INFEASIBLE candidate
    keeps its own. dup_of is the raw index of the candidate that absorbed a
    DUPLICATE, and None otherwise. own_wake tells whether the candidate's own
    set is a wake-up set in a wake-up occasion with WAKE_CTRL.ENABLE set,
    which is what duplicate merging compares. wake is the full wake-up
    candidate rule after merging: every set of the candidate is a wake-up
    set. first_cce is 0 for an INFEASIBLE candidate.
    """

    raw_idx: int
    kind: str
    dup_of: int | None
    ss_idx: int
    ss_mask: int
    al_log2: int
    m: int
    size_class: int
    first_cce: int
    rnti_mask: int
    ue_scrambling: bool
    wake: bool
    cell: int = 0
    cell_mask: int = 1
    n_ci: int = 0
    payload_size: int = 0
    own_wake: bool = False

    @property
    def level(self):
        return 1 << self.al_log2


@dataclass
class OccasionList:
    """Result of generate(); candidates is empty unless status is 'OK'."""

    status: str
    error: int
    raw_count: int
    distinct_count: int
    c_init_common: int
    c_init_ue: int
    candidates: list = field(default_factory=list)

    def decodes(self):
        return [cand for cand in self.candidates if cand.kind == NORMAL]


def y_value(coreset, slot, c_rnti):
    """Y_p,n = A_p^(n + 1) x C-RNTI mod 65537 for a UE-specific set."""
    factor = HASH_FACTORS[coreset % 3]
    return pow(factor, slot + 1, HASH_MODULUS) * c_rnti % HASH_MODULUS


def first_cce(level, m, m_max, num_cces, y, n_ci=0):
    """First CCE of candidate m at this level (TS 38.213 section 10.1), with M_max the largest
    count of the set at this level over its configured entries."""
    return level * ((y + (m * num_cces) // (level * m_max) + n_ci) % (num_cces // level))


def m_max(ss, al_log2):
    """M_max of a set at one level: the largest count over entry 0 and the configured entries."""
    return max(ss.entry(c)[1][al_log2] for c in ss.configured_entries())


def entries(cfg, cmd, s):
    """Entries of set s that take part and that the command's cell mask names, in order."""
    return [c for c in cfg.search_spaces[s].configured_entries() if cmd.cell_mask >> c & 1]


def raw_count(cfg, cmd):
    """Raw candidates of a command that passes checks 1 to 5 and 8."""
    total = 0
    for s in range(len(cfg.search_spaces)):
        if cmd.search_space_mask >> s & 1:
            ss = cfg.search_spaces[s]
            for c in entries(cfg, cmd, s):
                _, counts, classes = ss.entry(c)
                total += sum(counts) * bin(classes & 0xFFFF).count("1")
    return total


def mergeable(earlier, later):
    """Whether two candidates with one key merge: the same class, or neither set a wake-up set."""
    return earlier.size_class == later.size_class or not (earlier.own_wake or later.own_wake)


def scrambling_ids(cfg, coreset):
    """(c_init_common, c_init_ue) of a CORESET."""
    cs = cfg.coresets[coreset]
    n_id = cs.scrambling_id if cs.scrambling_id_valid else cfg.cell_id
    common = n_id % (1 << 31)
    ue = (cfg.c_rnti * (1 << 16) + n_id) % (1 << 31) if cs.scrambling_id_valid else common
    return common, ue


def _error(code, c_init):
    return OccasionList(STATUS_CMD_ERROR, code, 0, 0, c_init[0], c_init[1], [])


def check_command(cfg, cmd):
    """Command error code of the first failing check, or 0 (raw and decode limits excluded)."""
    if cmd.coreset >= len(cfg.coresets) or not cfg.coresets[cmd.coreset].enable:
        return ERROR_CORESET_DISABLED
    if cmd.slot >= 10 * (1 << cfg.numerology):
        return ERROR_SLOT_RANGE
    if cmd.search_space_mask == 0:
        return ERROR_EMPTY_MASK
    if cmd.cell_mask & 0xF == 0 or cmd.cell_mask & ~cfg.configured_cell_mask() & 0xF:
        return ERROR_CELL_MASK
    for s, ss in enumerate(cfg.search_spaces):
        if cmd.search_space_mask >> s & 1 and (not ss.enable or ss.coreset != cmd.coreset):
            return ERROR_SET_NOT_ON_CORESET
    cs = cfg.coresets[cmd.coreset]
    if cmd.llr_base + cs.duration * cs.row_stride > LLR_BUFFER_BEATS:
        return ERROR_FOOTPRINT
    return ERROR_NONE


def generate(cfg, cmd):
    """Checks and candidate list of one command under configuration cfg."""
    coreset = cmd.coreset if cmd.coreset < len(cfg.coresets) else 0
    c_init = scrambling_ids(cfg, coreset)
    error = check_command(cfg, cmd)
    if error:
        return _error(error, c_init)

    cs = cfg.coresets[cmd.coreset]
    masked = [s for s in range(len(cfg.search_spaces)) if cmd.search_space_mask >> s & 1]
    if raw_count(cfg, cmd) > MAX_RAW_CANDIDATES:
        return _error(ERROR_RAW_LIMIT, c_init)

    wake_mode = bool(cmd.wake_occasion and cfg.wake.enable)
    enabled = cfg.enabled_rnti_mask()
    num_cces = cs.num_cces
    candidates = []
    for s in masked:
        ss = cfg.search_spaces[s]
        y = 0 if ss.common else y_value(cmd.coreset, cmd.slot, cfg.c_rnti)
        ue = (not ss.common) and cs.scrambling_id_valid
        wake = bool(ss.wake_up and wake_mode)
        for cell in entries(cfg, cmd, s):
            _, counts, classes = ss.entry(cell)
            n_ci = cfg.n_ci(cell)
            for al_log2, level in enumerate(LEVELS):
                count = counts[al_log2]
                largest = m_max(ss, al_log2)
                for k in range(len(cfg.size_classes)):
                    if not classes >> k & 1:
                        continue
                    cls = cfg.size_classes[k]
                    for m in range(count):
                        feasible = level <= num_cces and cls.payload_size + polar.CRC_LENGTH <= E_PER_CCE * level
                        candidates.append(Candidate(
                            raw_idx=len(candidates),
                            kind=NORMAL if feasible else INFEASIBLE,
                            dup_of=None,
                            ss_idx=s,
                            ss_mask=1 << s,
                            al_log2=al_log2,
                            m=m,
                            size_class=k,
                            first_cce=first_cce(level, m, largest, num_cces, y, n_ci) if feasible else 0,
                            rnti_mask=ss.rnti_mask & cls.rnti_mask & enabled,
                            ue_scrambling=ue,
                            wake=wake,
                            cell=cell,
                            cell_mask=1 << cell,
                            n_ci=n_ci,
                            payload_size=cls.payload_size,
                            own_wake=wake,
                        ))

    # Merge duplicates into the first earlier decode that matches
    owners = {}
    for cand in candidates:
        if cand.kind != NORMAL:
            continue
        key = (cand.first_cce, cand.al_log2, cand.payload_size, cand.ue_scrambling)
        group = owners.setdefault(key, [])
        owner = next((earlier for earlier in group if mergeable(earlier, cand)), None)
        if owner is None:
            group.append(cand)
            continue
        cand.kind = DUPLICATE
        cand.dup_of = owner.raw_idx
        owner.ss_mask |= cand.ss_mask
        owner.cell_mask |= cand.cell_mask
        owner.rnti_mask |= cand.rnti_mask
        owner.wake = owner.wake and cand.wake

    distinct = sum(1 for cand in candidates if cand.kind == NORMAL)
    if distinct > MAX_DECODES:
        return _error(ERROR_CANDIDATE_LIMIT, c_init)
    return OccasionList(STATUS_OK, ERROR_NONE, len(candidates), distinct, c_init[0], c_init[1], candidates)
