# Flush swept across the cycle in which the queue head leaves

from abort import C_RNTI, single_decode_config
from plw_vectors import Command, Scenario

# Flush cycles after the last push. With the current RTL the second command leaves the queue
# about 30 cycles after the push and the third about 78, at one core and at two, and the
# fourth waits for the first decode to finish.
FLUSH_CYCLES = range(57, 102)


def build():
    sc = Scenario("flush_pop", seed=97)
    cfg = single_decode_config()
    sc.start_committed(cfg, watchdog=200000)

    # Draw one image per buffer region and reuse it in every round
    def command(tag, base):
        return Command(tag=tag, slot=1, coreset=0, search_space_mask=0b10, llr_base=base)

    sample = command(0x20, 0)
    images = [sc.image(cfg, sample, sc.pick(cfg, sample, [(C_RNTI, dict(al=16, cls=0))])),
              sc.image(cfg, command(0x60, 320)), sc.image(cfg, command(0xA0, 640))]

    for key, cycle in enumerate(FLUSH_CYCLES):
        sc.say(f"four pushes, flush {cycle} cycles after the last one")
        sc.poller(False)
        for tag, base, image in zip((0x20, 0x60, 0xA0), (0, 320, 640), images):
            sc.push(command(tag + key, base), image)

        # The fourth command is always flushed, so it needs no image
        sc.push(command(0xE0 + key % 0x20, 640))
        sc.mark()
        sc.flush_at_pop(in_queue=2, cycle=cycle, key=key)
        sc.poller(True)
        sc.sync()
    return sc
