import cmb_model as cm
from cmb_stim import FENCE_LATENCY


def build(t):
    single, multi = 2, 11
    stream = 1 << t.cfg.stream(multi)
    busy = (0, 7, 14, 17, 22)

    t.stuck(single, 5, 17, 1)
    t.start(post_en=0)
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 90, read_pct=45, write_pct=45)
    t.port_check([0, 7, 14])

    # a stuck cell found by a pass is repairable
    t.tt_start(0, 15, target=single, tracked=[single])
    t.tt_wait_passes(single, 1, 2000)
    t.tt_stop()
    t.wait_analysis([single])
    t.check_analysis([single, multi])
    t.check_regs([cm.EVENT, cm.FENCE, cm.MCE])

    # multi-bit fails in three rows make macro 11 unrepairable and fence its stream
    for row in (4, 9, 13):
        t.stuck(multi, row, 30, 1)
        t.stuck(multi, row, 31, 0)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.IRQ_EN, cm.EV_FENCE)
    t.tt_start(target=multi, tracked=[multi])
    t.tt_wait_passes(multi, 1, 2000)
    t.wait_analysis([multi])
    t.check_analysis([multi])
    t.fence_check()
    t.check_regs([cm.EVENT])
    t.check_irq()
    t.read_never(cm.TT_STATUS, 0x1F1, 1 | multi << 4, 200)
    t.read_never(cm.TT_STATUS, 0x1F1, 1 | (multi - 1) << 4, 200)
    t.tt_stop()
    t.tt_counts([multi])
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_read(multi, 4)
    t.eng_read(multi - 1, 4)
    t.read(cm.PROTO_ERR)

    # a pass cut short leaves the result alone, though it has seen new fails
    t.stuck(single, 20, 40, 0)
    t.stuck(single, 20, 41, 0)
    t.tt_start(0, 2047, target=single, tracked=[single])
    t.idle(1000)
    t.read_field(cm.TT_STATUS, 4, 5, single, single)
    t.read_field(cm.TT_STATUS, 16, 11, 21, 400)
    t.tt_stop()
    t.idle(FENCE_LATENCY)
    t.tt_counts([single])
    t.check_analysis([single])

    # so does a clean pass
    t.tt_start(100, 131, target=single, tracked=[single])
    t.tt_wait_passes(single, 2, 2000)
    t.tt_stop()
    t.idle(FENCE_LATENCY)
    t.check_analysis([single, multi])
    t.check_regs([cm.FENCE, cm.MCE])

    # the tester left every word of macro 11 restored
    t.fence_clear(stream)
    t.fence_check()
    for row in range(16):
        t.eng_read(multi, row)
    for m in busy:
        t.traffic(m, on=False)
    t.idle(100)
    t.traffic_check()
