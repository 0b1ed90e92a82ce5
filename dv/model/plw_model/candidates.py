"""Occasion command checks and candidate list.

Follows *Plaster-WUS interface specification*, sections "Occasion commands"
and "Candidates", with the search-space hashing of TS 38.213 section 10.1
(n_CI = 0), which py3gpp 0.6.0 does not implement.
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

NORMAL = "NORMAL"
DUPLICATE = "DUPLICATE"
INFEASIBLE = "INFEASIBLE"


@dataclass
class Candidate:
    """One raw candidate.

    ss_mask and rnti_mask of a NORMAL candidate include what it absorbed
    from its duplicates; a DUPLICATE or INFEASIBLE candidate keeps its own.
    dup_of is the raw index of the candidate that absorbed a DUPLICATE, and
    None otherwise. wake is the full wake-up candidate rule: every set of the
    candidate is a wake-up set, the command is a wake-up occasion and
    WAKE_CTRL.ENABLE is set. first_cce is 0 for an INFEASIBLE candidate.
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


def first_cce(level, m, count, num_cces, y):
    """First CCE of candidate m of count at this level (TS 38.213 section 10.1)."""
    return level * ((y + (m * num_cces) // (level * count)) % (num_cces // level))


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
    raw_total = 0
    for s in masked:
        ss = cfg.search_spaces[s]
        raw_total += sum(ss.num_candidates) * bin(ss.class_mask & 0xF).count("1")
    if raw_total > MAX_RAW_CANDIDATES:
        return _error(ERROR_RAW_LIMIT, c_init)

    wake_mode = bool(cmd.wake_occasion and cfg.wake.enable)
    enabled = cfg.enabled_rnti_mask()
    num_cces = cs.num_cces
    candidates = []
    for s in masked:
        ss = cfg.search_spaces[s]
        y = 0 if ss.common else y_value(cmd.coreset, cmd.slot, cfg.c_rnti)
        ue = (not ss.common) and cs.scrambling_id_valid
        for al_log2, level in enumerate(LEVELS):
            count = ss.num_candidates[al_log2]
            for c in range(len(cfg.size_classes)):
                if not ss.class_mask >> c & 1:
                    continue
                cls = cfg.size_classes[c]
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
                        size_class=c,
                        first_cce=first_cce(level, m, count, num_cces, y) if feasible else 0,
                        rnti_mask=ss.rnti_mask & cls.rnti_mask & enabled,
                        ue_scrambling=ue,
                        wake=bool(ss.wake_up and wake_mode),
                    ))

    # Merge duplicates into the first earlier decode
    owners = {}
    for cand in candidates:
        if cand.kind != NORMAL:
            continue
        key = (cand.first_cce, cand.al_log2, cand.size_class, cand.ue_scrambling)
        owner = owners.get(key)
        if owner is None:
            owners[key] = cand
            continue
        cand.kind = DUPLICATE
        cand.dup_of = owner.raw_idx
        owner.ss_mask |= cand.ss_mask
        owner.rnti_mask |= cand.rnti_mask
        owner.wake = owner.wake and cand.wake

    distinct = sum(1 for cand in candidates if cand.kind == NORMAL)
    if distinct > MAX_DECODES:
        return _error(ERROR_CANDIDATE_LIMIT, c_init)
    return OccasionList(STATUS_OK, ERROR_NONE, len(candidates), distinct, c_init[0], c_init[1], candidates)
