# One decode for three and for four scheduled cells

from plw_vectors import CNT_HITS, CNT_TRIALS, Command, Config, CoresetCfg, RntiCfg, Scenario, \
    SearchSpaceCfg
from plw_model.config import CellCfg, SsCellCfg
from cross_carrier import decodes, describe

C_RNTI = 0x3A57
CS_RNTI = 0x1234
SET_CELLS = 2
SIZE = 52
N_CI = (0, 1, 3, 7)
CIF_POSITION = 5


def config():
    cfg = Config(numerology=1, list_size=2, cell_id=401, c_rnti=C_RNTI)
    for c in range(1, 4):
        cfg.cells[c] = CellCfg(configured=True, n_ci=N_CI[c])

    # Sixteen CCEs, so that the AL16 candidate of every cell starts at CCE 0
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    ss = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=1 << 0,
                        rnti_mask=0b11, num_candidates=[0, 0, 0, 0, 1])
    for c in range(1, 4):
        ss.cells[c] = SsCellCfg(configured=True, class_mask=1 << 4 * c,
                                num_candidates=[0, 0, 0, 0, 1])
    cfg.search_spaces[SET_CELLS] = ss

    # One size with a carrier indicator in the class of each cell
    for c in range(4):
        cls = cfg.size_classes[4 * c]
        cls.payload_size, cls.rnti_mask = SIZE, 0b11
        cls.cif_valid, cls.cif_position = True, CIF_POSITION
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=CS_RNTI)
    return cfg


def cif_payload(sc, n_ci):
    """A random payload whose carrier indicator holds n_ci."""
    payload = sc.payload(SIZE)
    for bit in range(3):
        payload[CIF_POSITION + bit] = n_ci >> (2 - bit) & 1
    return payload


def build():
    sc = Scenario("cell_merge_all", seed=515)
    cfg = config()
    sc.start_committed(cfg, ready_percent=100)

    # Carrier indicators of a cell in the mask, of the scheduling cell left out of it and of
    # no cell, each checked against the merge that the command is meant to make
    plan = ((0x51, 0b1011, 0, N_CI[3], C_RNTI), (0x52, 0b1111, 0, N_CI[2], CS_RNTI),
            (0x53, 0b1110, 1, N_CI[0], C_RNTI), (0x54, 0b1110, 1, 5, CS_RNTI))
    for n, (tag, mask, owner, n_ci, rnti) in enumerate(plan):
        sc.say(f"cells {mask:#06b} on one AL16 decode, carrier indicator {n_ci}")
        cmd = Command(tag=tag, slot=2 * n + 1, coreset=0, search_space_mask=1 << SET_CELLS,
                      cell_mask=mask, llr_base=200 * n)
        occasion = describe(sc, cfg, cmd)
        merged = decodes(occasion)
        if (len(merged) != 1 or merged[0].cell != owner or merged[0].cell_mask != mask
                or merged[0].size_class != 4 * owner):
            raise AssertionError(f"occasion {tag:#x} decodes {merged}")
        sc.push(cmd, sc.image(cfg, cmd, [(merged[0].raw_idx, cif_payload(sc, n_ci), rnti)]))
    sc.sync()

    # Check that the model flags exactly the carrier indicators of no cell in the mask
    for tag, mask, _, n_ci, _ in plan:
        hits = [r.words for r in sc.model.block.records if r.tag == tag and r.kind == "DCI"]
        flagged = not any(N_CI[c] == n_ci for c in range(4) if mask >> c & 1)
        if (len(hits) != 1 or hits[0][7] >> 16 & 0xF != mask or hits[0][7] >> 21 & 7 != n_ci
                or bool(hits[0][7] >> 24 & 1) != flagged):
            raise AssertionError(f"records of occasion {tag:#x}: {hits}")
    sc.read(CNT_TRIALS)
    sc.read(CNT_HITS)
    return sc
