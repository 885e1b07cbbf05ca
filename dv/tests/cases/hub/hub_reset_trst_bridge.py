import cmb_hub_model as hm

MAX_CYCLES = 400_000
SETTLE = 40
READS = 1 + 2 * hm.MACROS


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.COLLECT_MASK, 1)
    hub.write(hm.COLLECT_MASK, 1)
    t.eng_waits(0, 0)

    # A TRST pulse walks over a bridge COLLECT, 2 ns a step back from 88 ns after
    # the end of its shift, across the handshake that carries it to the repair side
    # and its Update-DR. An access that the repair side has taken completes once,
    # and one cut before that is lost whole. Nothing is refused either way.
    for step, delay in enumerate(range(88_000, -1, -2_000)):
        t.write(hm.EVENT, hm.EVENT_MASK)
        t.eng_log_clear(0)
        t.tap_tms_reset()
        t.hubnet_select()
        t.bridge_open()
        t.trst_after_shift(delay)
        if step == 0:
            t.bridge_first_launch(True, hm.CTRL, hm.COLLECT)
        else:
            t.bridge_launch(True, hm.CTRL, hm.COLLECT)
        t.bg_wait()
        t.tck_idle(SETTLE)
        t.poll(hm.STATUS, hm.ST_BUSY, 0, 5_000)
        t.once_check(0, READS)
    t.once_min(1)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.read(hm.LINK, 0)

    # APB reads in every cycle across the release of trst_ni are served as usual
    t.trst_pulse(20_000, 30_000)
    for _ in range(8):
        t.read(hm.ID, hm.ID_VALUE)
        t.read(hm.COLLECT_MASK, hub.collect_mask)
        t.read(hm.STATUS, hub.status())
    t.read(hm.EVENT, 0)

    # the bridge again after the TAP's reset
    t.tap_tms_reset()
    t.hubnet_select()
    t.bridge_open()
    t.bridge_launch(True, hm.IRQ_EN, hm.EV_COLLECT_DONE)
    hub.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    t.tck_idle(SETTLE)
    t.bridge_launch(False, hm.IRQ_EN)
    t.tck_idle(SETTLE)
    t.bridge_result(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    t.outputs(ready=1, irq=0, hub_err=0)
    t.check_hub(hub)
