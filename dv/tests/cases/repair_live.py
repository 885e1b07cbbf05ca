import cmb_model as cm


def build(t):
    hist, sibling = 4, 5
    stream = 1 << t.cfg.stream(hist)
    t.start(post_en=0)

    # stream 2 holds live history, with the engine writing the sibling
    t.live(stream)
    t.idle(16)
    t.traffic(sibling, seed=5, read_pct=40, write_pct=40, lo=1000, hi=1100)
    t.stuck(hist, 20, 7, 1)

    # the tester finds the bit, the repair stays pending while the stream is live
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.tt_start(0, 63, tracked=[hist])
    t.tt_wait_passes(hist, 1, 4000)
    t.idle(200)
    t.check_analysis([hist])
    t.check_regs([cm.ORIGIN0 + 4 * hist, cm.REPAIR0 + 4 * hist])

    # ECC events reach the threshold twice and their tests are held
    hits = t.ecc_ce(hist, 40, gap=5)
    t.note(f"{hits} ECC triggers held")
    t.check_regs([cm.ECC_CNT0 + 4 * hist])

    # more passes find the row again; the pending lines absorb it
    t.tt_wait_passes(hist, 4, 16000)
    t.idle(200)
    t.check_analysis([hist])
    t.check_regs([cm.ORIGIN0 + 4 * hist, cm.REPAIR0 + 4 * hist])
    t.fence_check()

    # the job ends: one repair at the next grant, no fence and no machine-check error
    t.tt_stop()
    t.live(0)
    t.repair_window([hist])
    t.check_analysis([hist])
    t.check_regs([cm.ORIGIN0 + 4 * hist, cm.REPAIR0 + 4 * hist])
    t.fence_check()
    t.traffic(sibling, on=False)
    t.idle(8)
    t.traffic_check()
