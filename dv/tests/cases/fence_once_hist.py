import cmb_model as cm
from cmb_stim import QSC_TIMEOUT_RESET

LONG = True

SEED = 31
OFFSETS = range(-6, 9)


def build(t):
    busy = (16, 21)
    t.start(post_en=0)
    t.idle(QSC_TIMEOUT_RESET + 100)

    # the run sees row 10 alone, and the retest after its repair finds three rows
    # that one spare row and the column cannot cover
    for m in range(t.cfg.num_hist):
        for row, bit in ((10, 1), (200, 11), (300, 22), (400, 33)):
            t.stuck(m, row, bit, 1)
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 300, read_pct=45, write_pct=45)

    # the first macro measures the raises, and each later one clears MCE, the
    # FENCE event and the fence at its own offsets from them
    plans = [None] + [(offset, offset + 6, offset + 3) for offset in OFFSETS]
    for m, plan in zip(range(t.cfg.num_hist), plans):
        stream = 1 << t.cfg.stream(m)
        t.note(f"macro {m}, clears at {plan}")
        t.configure([m], lo=0, hi=50)
        t.write(cm.EVENT, cm.EVENT_BITS)
        t.write(cm.IRQ_EN, cm.EV_FENCE)
        t.raise_count_clear()
        t.write(cm.CTRL, cm.START, err=0)
        t.unrepairable_clears(0, plan, stream)
        t.fence_check()
        t.check_regs([cm.EVENT, cm.ANA0 + 4 * m, cm.ORIGIN0 + 4 * m, cm.REPAIR0 + 4 * m])
        t.check_irq()

        # every fence lifted for the next macro
        t.write(cm.MCE, 1)
        t.write(cm.EVENT, cm.EV_FENCE)
        t.fence_clear(stream)
        t.fence_check()
        t.check_irq()

    for m in busy:
        t.traffic(m, on=False)
    t.idle(100)
    t.traffic_check()
