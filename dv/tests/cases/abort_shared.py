# Abort of a tag whose older command failed the command checks

from abort import config, occasion
from plw_vectors import RING_SIZE, Command, Scenario


def error_command(sc, tag):
    sc.push(Command(tag=tag, slot=1, coreset=0, search_space_mask=0, llr_base=0))


def stall_ring(sc, error_tags=()):
    """Shrink the ring to one slot, stop its reader and queue command errors behind it"""
    sc.write(RING_SIZE, 0, err=0)
    sc.ring(False)
    for tag in error_tags:
        error_command(sc, tag)


def restore_ring(sc, cfg, tag, base):
    """Read the ring again, then decode one occasion with the ring back at 64 slots"""
    sc.ring(True)
    sc.sync()
    sc.say("the ring back at 64 slots")
    sc.write(RING_SIZE, 6, err=0)
    occasion(sc, cfg, tag, base)
    sc.sync()


def build():
    sc = Scenario("abort_shared", seed=89)
    cfg = config()
    sc.start_committed(cfg)

    # Stall the pipeline behind a one-slot ring that nobody reads
    sc.say("abort of a tag whose older command failed the command checks")
    stall_ring(sc, (0x10, 0x11, 0x12))
    error_command(sc, 0x55)
    occasion(sc, cfg, 0x55, 320)
    sc.wait(3000)
    sc.abort(0x55, completed=0)
    restore_ring(sc, cfg, 0x56, 640)
    return sc
