import random

import cmb_model as cm

SEED = 42
DELAYS = range(16)


def build(t):
    hist, sibling = 6, 7
    huff = t.cfg.first("huff") + 1
    lo, hi = 200, 455
    width = t.cfg.hist_width
    rng = random.Random(SEED)

    # multi-bit fails in three rows make every run of the Huffman macro unrepairable
    for row in (11, 22, 33):
        t.stuck(huff, row, 2, 1)
        t.stuck(huff, row, 3, 1)
    t.start(post_en=0)

    # known data in the tester's rows, which the engine reads and never writes
    for m in (hist, sibling):
        for row in range(lo, hi + 1):
            value = rng.getrandbits(width)
            t.poke(m, row, value | (value >> (width - 1) & 1) << width)
    t.tt_range(lo, hi)
    t.port_check([hist, sibling])
    for seed, m in enumerate((hist, sibling)):
        t.traffic_follow(m, seed=seed + 60, read_pct=50, write_pct=50, lo=lo, hi=hi + 32,
                         write_lo=hi + 1, write_hi=hi + 32)
        t.shadow(m, range(lo, hi + 1))
    t.configure([huff], lo=0, hi=63)

    # the run that fences every stream is started at every delay from the R1 of the
    # fourth word, with the ports busy every other cycle and then at random
    for alternate in (True, False):
        t.traffic_pattern(hist, alternate)
        t.traffic_pattern(sibling, alternate)
        for delay in DELAYS:
            t.write(cm.PROTO_ERR, 0xFFFFFF)
            t.read(cm.PROTO_ERR)
            t.write(cm.EVENT, cm.EVENT_BITS)
            t.write(cm.IRQ_EN, cm.EV_RUN_DONE)
            t.fence_window(hist, lo + 3, delay, cm.CTRL, cm.START)
            t.wait_run()
            t.wait_analysis([huff])
            t.fence_window_end()
            t.check_results()
            t.read(cm.PROTO_ERR)
            t.fence_check()

            t.tt_stop()
            t.write(cm.MCE, 1)
            t.fence_clear(cm.ALL_STREAMS)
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
