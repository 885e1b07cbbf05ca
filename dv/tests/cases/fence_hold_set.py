import random

import cmb_model as cm

SEED = 41
DELAYS = range(24)


def build(t):
    hist, sibling = 6, 7
    stream = 1 << t.cfg.stream(hist)
    lo, hi = 200, 263
    width = t.cfg.hist_width
    rng = random.Random(SEED)
    t.start(post_en=0)

    # known data in the tester's rows, which the engine reads and never writes
    for m in (hist, sibling):
        for row in range(lo, hi + 1):
            value = rng.getrandbits(width)
            t.poke(m, row, value | (value >> (width - 1) & 1) << width)
    t.tt_range(lo, hi)
    t.port_check([hist, sibling])
    for seed, m in enumerate((hist, sibling)):
        t.traffic_follow(m, seed=seed + 50, read_pct=50, write_pct=50, lo=lo, hi=hi + 32,
                         write_lo=hi + 1, write_hi=hi + 32)
        t.shadow(m, range(lo, hi + 1))

    # FENCE_SET written at every delay from the R1 of the fourth word, with the
    # ports busy every other cycle and then at random
    for alternate in (True, False):
        t.traffic_pattern(hist, alternate)
        t.traffic_pattern(sibling, alternate)
        for delay in DELAYS:
            t.write(cm.PROTO_ERR, 0xFFFFFF)
            t.read(cm.PROTO_ERR)
            t.fence_window(hist, lo + 3, delay, cm.FENCE_SET, stream)
            t.idle(150)
            t.fence_window_end()
            t.read_never(cm.TT_STATUS, 0x1F1, 1 | hist << 4, 8)
            t.read_never(cm.TT_STATUS, 0x1F1, 1 | sibling << 4, 8)
            t.read(cm.PROTO_ERR)
            t.fence_check()

            # the sweep stops before the fence is lifted, so the next word starts afresh
            t.tt_stop()
            t.fence_clear(stream)
            t.fence_check()
    t.fence_window_cover(0, 4)

    # the words the tester left hold their data
    for m in (hist, sibling):
        t.traffic(m, on=False)
        t.traffic_pattern(m, False)
    t.idle(16)
    t.traffic_check()
    for m in (hist, sibling):
        t.engine_scan(m, lo, hi + 32)
        for row in range(lo, hi + 1):
            t.eng_read(m, row)
    t.check_regs([cm.EVENT, cm.MCE])
