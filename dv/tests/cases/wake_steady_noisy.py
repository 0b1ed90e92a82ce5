# Wake-up under a steady pattern over AWGN

from plw_vectors import Command, Scenario, candidates, find
from wake_modes import PS_RNTI, config

from plw_model import stats

WINDOWS = 16
PLACEMENT = dict(ss=0, al=4, m=1)

# Es/N0 in dB: full search misses about 1% at the first and most windows at the second
ESN0_STEADY = -4.6
ESN0_FADE = -8.0
FADED = (5, 11)


def noisy_image(sc, cfg, cmd, esn0):
    """Image with AWGN soft bits on the whole CORESET and the 2_6 DCI on the steady placement."""
    occasion = candidates.generate(cfg, cmd)
    target = occasion.candidates[find(occasion, **PLACEMENT)]
    payload = sc.payload(cfg.size_classes[target.size_class].payload_size)
    rows, buffer = stats.wake_image(sc.rng, cfg, cmd, target, payload, PS_RNTI, esn0)
    index = len(sc.images)
    sc.images[index] = (cmd.llr_base, buffer[rows])
    return index


def build():
    sc = Scenario("wake_steady_noisy", seed=212)
    cfg = config()
    sc.start_committed(cfg, ready_percent=70)

    sc.say(f"{WINDOWS} windows, the 2_6 DCI at AL4 m = 1 of set 0, {ESN0_STEADY} dB, "
           f"windows {FADED} at {ESN0_FADE} dB")
    for window in range(WINDOWS):
        cmd = Command(tag=window, slot=(2 * window) % 20, coreset=0, search_space_mask=0b1,
                      llr_base=64 * (window % 8), wake_occasion=True, window_tag=window,
                      window_last=True)
        esn0 = ESN0_FADE if window in FADED else ESN0_STEADY
        sc.push(cmd, noisy_image(sc, cfg, cmd, esn0))
    sc.sync()
    return sc
