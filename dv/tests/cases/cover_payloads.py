# Every payload size from 12 to 140 bits decoded once

from plw_vectors import Command, Config, CoresetCfg, RntiCfg, Scenario, SearchSpaceCfg

C_RNTI = 0x51C3
SIZES = list(range(12, 141))


def config(sizes):
    cfg = Config(numerology=0, list_size=1, cell_id=17, c_rnti=C_RNTI)
    cfg.coresets[0] = CoresetCfg(enable=True, num_groups=16, duration=1, bundle_size=6)
    cfg.search_spaces[0] = SearchSpaceCfg(enable=True, coreset=0, common=True, class_mask=0b1111,
                                          rnti_mask=0b1, num_candidates=[0, 4, 0, 0, 0])
    for size_class, size in enumerate(sizes):
        cfg.size_classes[size_class].payload_size = size
        cfg.size_classes[size_class].rnti_mask = 0b1
    cfg.rntis[0] = RntiCfg(enable=True, value=C_RNTI)
    return cfg


def build():
    sc = Scenario("cover_payloads", seed=141)
    sc.watchdog(400000)
    sc.start(ring_size=6)
    previous = None
    for group, first in enumerate(range(0, len(SIZES), 4)):
        sizes = (SIZES[first:first + 4] + SIZES[:4])[:4]
        cfg = config(sizes)
        sc.say(f"payload sizes {sizes}")
        sc.configure(cfg, previous=previous)
        sc.wait_commit()
        previous = cfg

        # Class c goes on the AL2 candidate m = c, so the four DCIs sit on separate CCEs
        cmd = Command(tag=group, slot=group % 10, coreset=0, search_space_mask=0b1,
                      llr_base=200 * (group % 4))
        wanted = [(C_RNTI, dict(ss=0, al=2, m=c, cls=c)) for c in range(4)]
        sc.push(cmd, sc.image(cfg, cmd, sc.pick(cfg, cmd, wanted)))
    sc.sync()
    return sc
