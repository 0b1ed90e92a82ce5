# Abort of a window tag reuser behind a held or a late discarded 2_6 try

from abort_window_late import FAR, Sweep, build_sweeps

# The first abort lands while a full one-slot ring holds the outcome of the first try, or in
# the decode of that try after the outcome of the second of two normal decodes of the
# command, or 10 cycles after the first of them while the second, a hit, decodes. The second
# abort follows offset cycles later, behind the ring with its reader running again. With the
# current RTL the last offset that finds no WINDOW is 13 behind the ring, 10 after both normal
# decodes and 10 after one of them (11 with two cores), and the summary is made 19, 4 and 4
# cycles later. An outcome held behind the ring waits in the merge, which has taken it from
# its core, so no core has work at the first abort.
#
# Behind one normal outcome the try waits in the front with one core and decodes in the other
# core with two. There the hit starts about 45 cycles after the first normal decode, so its
# outcome can return within a hundred cycles of the first one (88 cycles in one round), and
# the abort must come sooner to meet it.
SWEEPS = [
    Sweep("ring", "first try holding its outcome behind a full ring", 1, 1500, False,
          list(range(3, 81)) + FAR, False, ring=True),
    Sweep("normal", "first try in the decoder behind a normal hit", 1, 300, True,
          list(range(3, 41)) + FAR, True, normal=2),
    Sweep("normal_front", "first try in the front behind a normal hit", 1, 10, True,
          list(range(3, 41)) + FAR, False, normal=1, hit_m=1),
]


def build():
    return build_sweeps("abort_window_behind", 223, SWEEPS)
