import random

import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 100_000


def build(t):
    rng = random.Random(91)
    xmask = t.x_chain(0)

    # POST of both segments, segment 0 with its X chain masked
    lists = {seg: [t.entry(seg, patterns=3, div=2, gap=2, loc=True, seed=0x0BAD_F00D + seg,
                           last=True)] for seg in range(t.nseg)}
    t.rom(lists)
    t.x_watch(0, xmask)
    t.post()
    t.read(st.SEG_SIG0(0), t.records[0].signature)

    # software runs on segment 0 at every divider, with extra chains masked in some
    t.set_qsc_timeout(64)
    for div in (1, 2, 4, 8):
        for loc in (False, True):
            mask = xmask | (1 << rng.randrange(t.nc - 1) if loc and div > 2 else 0)
            t.x_watch(0, mask)
            entry = t.entry(0, patterns=rng.randint(2, 6), div=div, gap=rng.randint(1, 7),
                            loc=loc, seed=rng.randrange(1, 1 << 32), mask=mask)
            t.sw_run(0, entry)
    t.read(st.SEG_SIG1(0), 0)
    t.outputs(err=0, fence=0, ready=1)
