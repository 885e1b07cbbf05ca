import cmb_model as cm
from cmb_stim import QSC_TIMEOUT_RESET

SEED = 32
OFFSETS = range(-6, 9)


def build(t):
    huff = list(range(t.cfg.first("huff"), t.cfg.num_macros))
    busy = (3, 12)

    # a multi-bit row and both spare rows bad in two columns: the spare test finds
    # the defects and the re-analysis leaves the macro unrepairable
    for m in huff:
        t.stuck(m, 30, 0, 1)
        t.stuck(m, 30, 3, 1)
        t.spare_defect(m, 0, 1, 1)
        t.spare_defect(m, 0, 5, 1)
        t.spare_defect(m, 1, 2, 0)
        t.spare_defect(m, 1, 6, 0)

    # the first run measures the raises, each later one clears MCE, the FENCE
    # event and the fences at its own offsets; rst_ni after every four macros
    # clears the spare defect records
    plans = [None] + [(offset, offset + 6, offset + 3) for offset in OFFSETS]
    t.straps(post_en=0)
    for n, plan in enumerate(plans):
        m = huff[n % len(huff)]
        if n % len(huff) == 0:
            t.reset()
            t.boot()
            t.release()
            t.idle(QSC_TIMEOUT_RESET + 100)
        t.note(f"macro {m}, clears at {plan}")
        t.configure([m], lo=0, hi=63)
        t.write(cm.EVENT, cm.EVENT_BITS)
        t.write(cm.IRQ_EN, cm.EV_FENCE)
        t.raise_count_clear()
        t.write(cm.CTRL, cm.START, err=0)
        t.unrepairable_clears(0, plan, cm.ALL_STREAMS)
        t.fence_check()
        t.check_regs([cm.EVENT, cm.ANA0 + 4 * m, cm.ORIGIN0 + 4 * m])
        t.check_irq()

        # the fences lifted, and the engine served on the streams
        t.write(cm.MCE, 1)
        t.write(cm.EVENT, cm.EV_FENCE)
        t.fence_clear(cm.ALL_STREAMS)
        t.fence_check()
        t.check_irq()
        for seed, h in enumerate(busy):
            t.traffic(h, seed=seed + 10 * n, read_pct=40, write_pct=40)
        t.idle(200)
        for h in busy:
            t.traffic(h, on=False)
        t.idle(8)
        t.traffic_check()
