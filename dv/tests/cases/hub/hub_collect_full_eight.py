import cmb_hub_model as hm

MAX_CYCLES = 40_000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    # every macro of every engine has a new repair, so every macro is written
    for e in range(t.neng):
        for m in range(hm.MACROS):
            t.field(hub, e, m, 0x8000_0000 | (8 * e + m) << 20 | 1 << 19 | m << 8, 0b011)

    t.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    hub.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    t.mark()
    t.write(hm.CTRL, hm.COLLECT)
    hub.write(hm.CTRL, hm.COLLECT)
    t.wait_output("irq", 1, 4000)
    t.measure_time("collect_eight_engines", 2000)
    assert len(hub.last.written) == cfg.nword
    t.collect_reads(hub.last)
    t.check_hub(hub)
