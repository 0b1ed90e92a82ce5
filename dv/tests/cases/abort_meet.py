# Abort swept across the cycle of a wake hit

from plw_vectors import CTRL, CTRL_ABORT, RING_WR_PTR, Command, Scenario, candidates, find
from wake_modes import PS_RNTI, config

# Abort cycles after the push of the hit command. With the current RTL the hit at AL4 m = 1,
# the fourth try, meets an abort placed 1,885 cycles after the push. The first and the last
# cycle are well clear of the window and pin down the outcome on each side.
ABORT_CYCLES = [1760] + list(range(1860, 1921)) + [2020]

# The observation is read this long after the abort. A discarded hit leaves the younger
# command four tries to make, which take far longer.
OBSERVE_DELAY = 800


def command(tag, window, last, base):
    return Command(tag=tag, slot=3, coreset=0, search_space_mask=0b001, llr_base=base,
                   wake_occasion=True, window_tag=window, window_last=last)


def expect_meet(sc, key, tags, observe, outcomes):
    """Expected records of one round, each tied to the ring pointer observed after the abort."""
    (discarded, _, decisions, releases), kept, late = outcomes
    for other in (kept, late):
        if len(other[0]) != len(discarded) or other[2] != decisions or other[3] != releases:
            raise AssertionError(f"round {key}: the branches differ beyond the records")
    if [words[0] >> 8 & 0xFF for words in kept[0]] != [tags[0], tags[0], tags[1]]:
        raise AssertionError(f"round {key}: the hit must come from {tags[0]:#x}")

    segment = sc.segments[-1]
    for position, words in enumerate(kept[0]):
        alternatives = []
        if late[0][position] != words:
            alternatives.append((late[0][position], key, observe["kept"]))
        alternatives.append((discarded[position], key, observe["discarded"]))
        segment.records.append((words, None, 0, alternatives, (key, observe["kept"])))
    segment.decisions.extend(decisions)
    segment.releases.extend((tag, None, 0) for tag in releases)


def build():
    sc = Scenario("abort_meet", seed=93)
    settings = [config(budget=0, default_wake=True), config(budget=0, default_wake=False)]
    sc.start_committed(settings[0], ready_percent=100)

    # Send one payload on AL4 m = 1 of both commands, so that either hit makes the same decision
    sample = command(0x40, 1, False, 0)
    occasion = candidates.generate(settings[0], sample)
    raw_idx = find(occasion, ss=0, al=4, m=1)
    size = settings[0].size_classes[occasion.candidates[raw_idx].size_class].payload_size
    payload = sc.payload(size)
    images = [sc.image(settings[0], command(0x40, 1, False, base), [(raw_idx, payload, PS_RNTI)])
              for base in (0, 64)]

    for key, cycle in enumerate(ABORT_CYCLES):
        sc.say(f"abort of the hit command {cycle} cycles after its push")

        # Change the default decision, which clears the history of the last round
        if key:
            sc.configure(settings[key % 2], previous=settings[(key - 1) % 2])
            sc.wait_commit()
        sc.poller(False)

        tags = (0x40 + 2 * key, 0x41 + 2 * key)
        window = key + 1
        sc.push(command(tags[0], window, False, 0), images[0])
        sc.mark()
        sc.push(command(tags[1], window, True, 64), images[1])

        # Run the model for an abort after 3 and 4 outcomes and for a late abort
        outcomes = sc.branches(tags[0], [(3, None), (4, None), (None, None)])
        written = sc.model.block.ring_records
        observe = {"kept": (written + len(outcomes[1][0])) & 0xFFFF,
                   "discarded": (written + 1) & 0xFFFF}
        allowed = ["discarded"] if cycle == ABORT_CYCLES[0] else \
            ["kept"] if cycle == ABORT_CYCLES[-1] else ["kept", "discarded"]

        # The model follows the hit-kept branch from here
        sc.at(cycle)
        sc.write(CTRL, CTRL_ABORT | tags[0] << 8, err=0, abort_completed=4)
        sc.at(cycle + OBSERVE_DELAY)
        sc.observe(key, RING_WR_PTR, [observe[side] for side in allowed], mask=0xFFFF)
        sc.poller(True)

        sc.model.drain()
        if sc.model.take() != outcomes[1]:
            raise AssertionError(f"round {key}: the model did not follow the hit-kept branch")
        expect_meet(sc, key, tags, observe, outcomes)
        counts = [sum(len(getattr(s, name)) for s in sc.segments)
                  for name in ("records", "decisions", "releases")]
        sc.op("sync {} {} {}".format(*counts))
    return sc
