"""CCE-to-REG mapping and LLR buffer addressing.

Follows *Plaster-WUS interface specification*, sections "LLR buffer" and
"REG bundles and transmit order", with TS 38.211 sections 7.3.2.2 and
7.3.2.5. py3gpp 0.6.0 has no PDCCH mapping, so this is implemented here.
"""

from dataclasses import astuple
from functools import lru_cache

import numpy as np

from .config import CoresetCfg

LLRS_PER_PRB = 18
LLRS_PER_BEAT = 16
REGS_PER_CCE = 6
BUFFER_BEATS = 1024


def bundle_map(cs):
    """f(x) for every bundle x of the CORESET, as a list."""
    num_regs = REGS_PER_CCE * cs.num_groups * cs.duration
    bundles = num_regs // cs.bundle_size
    if not cs.interleaved:
        return list(range(bundles))
    rows = cs.interleaver_size
    columns = num_regs // (cs.bundle_size * rows)
    mapping = [0] * bundles
    for x in range(bundles):
        c, r = divmod(x, rows)
        mapping[x] = (r * columns + c + cs.shift_index) % bundles
    return mapping


def candidate_regs(cs, first_cce, al_log2):
    """REG indices of the candidate's CCEs."""
    per_cce = REGS_PER_CCE // cs.bundle_size
    mapping = bundle_map(cs)
    regs = []
    for cce in range(first_cce, first_cce + (1 << al_log2)):
        for i in range(per_cce):
            bundle = mapping[cce * per_cce + i]
            regs.extend(range(bundle * cs.bundle_size, (bundle + 1) * cs.bundle_size))
    return regs


def candidate_prbs(cs, first_cce, al_log2):
    """(symbol, PRB) pairs of the candidate in transmit order."""
    pairs = {(reg % cs.duration, reg // cs.duration) for reg in candidate_regs(cs, first_cce, al_log2)}
    return sorted(pairs)


def llr_addresses(cfg, cmd, first_cce, al_log2):
    """(beat_address, lane) of the candidate's E soft bits in transmit order."""
    cs = cfg.coresets[cmd.coreset]
    addresses = []
    for symbol, prb in candidate_prbs(cs, first_cce, al_log2):
        row = cmd.llr_base + symbol * cs.row_stride
        for t in range(LLRS_PER_PRB):
            j = prb * LLRS_PER_PRB + t
            addresses.append((row + j // LLRS_PER_BEAT, j % LLRS_PER_BEAT))
    return addresses


def _as_beats(buffer_bytes):
    data = np.frombuffer(bytes(buffer_bytes), dtype=np.int8) if isinstance(buffer_bytes, (bytes, bytearray)) \
        else np.asarray(buffer_bytes).astype(np.int8)
    return data.reshape(-1, LLRS_PER_BEAT)


@lru_cache(maxsize=4096)
def _address_arrays(coreset, llr_base, first_cce, al_log2):
    cs = CoresetCfg(*coreset)
    pairs = []
    for symbol, prb in candidate_prbs(cs, first_cce, al_log2):
        row = llr_base + symbol * cs.row_stride
        for t in range(LLRS_PER_PRB):
            j = prb * LLRS_PER_PRB + t
            pairs.append((row + j // LLRS_PER_BEAT, j % LLRS_PER_BEAT))
    beats, lanes = zip(*pairs)
    return np.array(beats), np.array(lanes)


def read_candidate(buffer_bytes, cfg, cmd, first_cce, al_log2):
    """E LLRs of a candidate from a buffer image (-128 read as -127).

    buffer_bytes: bytes of 1024 x 16 (beat-major, lane j is byte j) or an
    int8 array that reshapes to (beats, 16).
    """
    beats = _as_beats(buffer_bytes)
    coreset = astuple(cfg.coresets[cmd.coreset])
    addresses, lanes = _address_arrays(coreset, cmd.llr_base, first_cce, al_log2)
    values = beats[addresses, lanes].astype(np.int64)
    return np.maximum(values, -127)


def write_candidate(buffer, cfg, cmd, first_cce, al_log2, llrs):
    """Write E LLRs into an int8 buffer array of shape (beats, 16) in place."""
    addresses = llr_addresses(cfg, cmd, first_cce, al_log2)
    assert len(addresses) == len(llrs)
    for (address, lane), value in zip(addresses, llrs):
        buffer[address, lane] = value
    return buffer


def new_buffer(fill=0):
    return np.full((BUFFER_BEATS, LLRS_PER_BEAT), fill, dtype=np.int8)
