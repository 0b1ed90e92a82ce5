# Wake-up decodes per occasion under a steady pattern

from plw_vectors import CNT_TRIALS, Command, Scenario
from wake_modes import PS_RNTI, config

WINDOWS = 24
TARGET = 1.3


def build():
    sc = Scenario("wake_steady", seed=111)
    cfg = config()
    sc.start_committed(cfg, ready_percent=70)

    sc.say(f"{WINDOWS} windows, the 2_6 DCI always at AL4 m = 1 of set 0")
    sc.wake_statistics_reset()
    for window in range(WINDOWS):
        cmd = Command(tag=window, slot=(2 * window) % 20, coreset=0, search_space_mask=0b1,
                      llr_base=64 * (window % 8), wake_occasion=True, window_tag=window,
                      window_last=True)
        sends = sc.pick(cfg, cmd, [(PS_RNTI, dict(ss=0, al=4, m=1))])
        sc.push(cmd, sc.image(cfg, cmd, sends))
    sc.sync()
    sc.wake_mean(TARGET)

    # Compare the decode counter with the model, beside the counts of the summaries
    sc.say(f"CNT_TRIALS after {WINDOWS} windows: {sc.model.block.counters[CNT_TRIALS]} decodes")
    sc.read(CNT_TRIALS)
    return sc
