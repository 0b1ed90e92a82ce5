# Order of the command checks when a command fails several of them

from plw_vectors import (CMD_PUSH, CNT_OCCASIONS, CNT_TRIALS, Command, Config, CoresetCfg,
                         RntiCfg, Scenario, SearchSpaceCfg, candidates, summary_words)

C_RNTI = 0x0C0C
SI_RNTI = 0xFFFF

# Command error codes, in the order the checks are made
CORESET_DISABLED = 1
SET_NOT_ON_CORESET = 2
FOOTPRINT = 3
SLOT_RANGE = 4
EMPTY_MASK = 5
RAW_LIMIT = 6
CANDIDATE_LIMIT = 7

SET_WIDE = 0b00001    # 80 candidates and decodes on CORESET 0
SET_SMALL = 0b00010   # 16 candidates on CORESET 0
SET_ONE = 0b00100     # the 97th candidate on CORESET 0
SET_OTHER = 0b01000   # on CORESET 1
SET_OFF = 0b10000     # disabled
BAD_BASE = 200        # 200 + 3 x 304 beats is past the buffer
BAD_SLOT = 20


def config():
    cfg = Config(numerology=1, list_size=1, cell_id=5, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=45, duration=3, bundle_size=6)
    cfg.coresets[1] = CoresetCfg(enable=True, num_groups=4, duration=1, bundle_size=6)
    sets = cfg.search_spaces
    sets[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b11,
                             rnti_mask=0b10, num_candidates=[8, 8, 8, 8, 8])
    sets[1] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b01,
                             rnti_mask=0b01, num_candidates=[8, 8, 0, 0, 0])
    sets[2] = SearchSpaceCfg(enable=True, coreset=0, common=False, class_mask=0b10,
                             rnti_mask=0b01, num_candidates=[0, 0, 0, 0, 1])
    sets[3] = SearchSpaceCfg(enable=True, coreset=1, common=True, class_mask=0b01,
                             rnti_mask=0b10, num_candidates=[0, 1, 1, 0, 0])
    sets[4] = SearchSpaceCfg(enable=False, coreset=0, common=True, class_mask=0b01,
                             rnti_mask=0b10, num_candidates=[1, 0, 0, 0, 0])
    cfg.size_classes[0].payload_size = 40
    cfg.size_classes[0].rnti_mask = 0b11
    cfg.size_classes[1].payload_size = 60
    cfg.size_classes[1].rnti_mask = 0b11
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    cfg.rntis[1] = RntiCfg(enable=True, value=SI_RNTI)
    return cfg


# (name, slot, CORESET, mask, LLR base, first failing check by the specification)
COMMANDS = (
    ("CORESET 3 with a slot out of range", BAD_SLOT, 3, SET_WIDE, 0, CORESET_DISABLED),
    ("disabled CORESET with an empty mask", 1, 2, 0, BAD_BASE, CORESET_DISABLED),
    ("slot out of range with an empty mask", BAD_SLOT, 0, 0, 0, SLOT_RANGE),
    ("slot out of range with a set of CORESET 1", BAD_SLOT, 0, SET_OTHER, 0, SLOT_RANGE),
    ("slot out of range past the buffer", BAD_SLOT, 0, SET_SMALL, BAD_BASE, SLOT_RANGE),
    ("slot out of range over the raw limit", BAD_SLOT, 0, SET_WIDE | SET_ONE | SET_SMALL, 0,
     SLOT_RANGE),
    ("empty mask past the buffer", 1, 0, 0, BAD_BASE, EMPTY_MASK),
    ("set of CORESET 1 past the buffer", 1, 0, SET_SMALL | SET_OTHER, BAD_BASE,
     SET_NOT_ON_CORESET),
    ("disabled set past the buffer", 1, 0, SET_OFF | SET_SMALL, BAD_BASE, SET_NOT_ON_CORESET),
    ("disabled set over the raw limit", 1, 0, SET_OFF | SET_WIDE | SET_SMALL | SET_ONE, 0,
     SET_NOT_ON_CORESET),
    ("past the buffer over the raw limit", 1, 0, SET_WIDE | SET_SMALL | SET_ONE, BAD_BASE,
     FOOTPRINT),
    ("past the buffer over the decode limit", 1, 0, SET_WIDE, BAD_BASE, FOOTPRINT),
    ("over both limits", 1, 0, SET_WIDE | SET_SMALL | SET_ONE, 0, RAW_LIMIT),
    ("over the decode limit", 1, 0, SET_WIDE, 0, CANDIDATE_LIMIT),
    ("CORESET 1 with a set of CORESET 0", 1, 1, SET_OTHER | SET_ONE, 0, SET_NOT_ON_CORESET),
    ("last slot of the frame, buffer end", 19, 0, SET_SMALL, 1024 - 912, 0),
)


def build():
    sc = Scenario("command_checks", seed=181)
    cfg = config()
    sc.start_committed(cfg)

    sc.say("commands that fail several checks report the first")
    for tag, (name, slot, coreset, mask, base, code) in enumerate(COMMANDS):
        cmd = Command(tag=0x20 + tag, slot=slot, coreset=coreset, search_space_mask=mask,
                      llr_base=base)
        occasion = candidates.generate(cfg, cmd)
        if occasion.error != code:
            raise AssertionError(f"{name}: model code {occasion.error}, specification {code}")
        sc.say(f"tag {cmd.tag:#04x}: {name}, code {code}")
        image = None
        if code == 0:
            image = sc.image(cfg, cmd, sc.pick(cfg, cmd, [(C_RNTI, dict(ss=1, al=2))]))

        # Leave room, because a command that fails its checks still takes tens of cycles to
        # leave the queue
        sc.room()
        sc.push(cmd, image)

    sc.say("push writes without PUSH in their strobed byte push nothing")
    sc.write(CMD_PUSH, 1, strb=0xE, err=0)
    sc.write(CMD_PUSH, 0xFFFFFFFE, err=0)
    sc.write(CMD_PUSH, 0x100, strb=0x3, err=0)
    sc.sync()

    # Cross-check the error summaries against the record layout
    records = [words for words, *_ in sc.segments[-1].records]
    for (name, slot, coreset, mask, base, code), tag in zip(COMMANDS, range(0x20, 0x40)):
        if code:
            expected = summary_words(tag, status=1, error=code, epoch=1, slot=slot)
            if expected not in records:
                raise AssertionError(f"{name}: no summary {expected} from the model")
    sc.read(CNT_OCCASIONS)
    sc.read(CNT_TRIALS)
    return sc
