import cmb_hub_model as hm

MAX_CYCLES = 60_000
PERIOD = 400
# cycles of repair_ready_o high around the RELOAD, the write and irq_o's wait included
MARGIN = 40


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(1, 4, 0x8040_0000)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.field(hub, 1, 4, 0x8040_0000 | 1 << 19 | 0x21 << 8, 0b010)

    # the period is written, then RELOAD, which outlasts the period
    for address, value in ((hm.IRQ_EN, 0), (hm.EVENT, hm.EVENT_MASK),
                           (hm.IRQ_EN, hm.EV_LOAD_DONE), (hm.COLLECT_PERIOD, PERIOD),
                           (hm.CTRL, hm.RELOAD)):
        t.write(address, value)
        hub.write(address, value)
    t.wait_output("irq", 1, 5000)

    # no collect may start until the counter has seen PERIOD cycles of repair_ready_o
    t.idle(PERIOD - MARGIN)
    t.read(hm.STATUS, hub.status())
    t.read(hm.EVENT, hub.event)

    # then the periodic collect takes the field repair
    t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, PERIOD + 3000)
    t.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.COLLECT_PERIOD, 0)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 3000)
    result = hub.collect(periodic=True)
    assert result.written == [(1, 4, 0x8040_0000 | 1 << 19 | 0x21 << 8)]
    t.write(hm.IRQ_EN, 0)
    hub.write(hm.IRQ_EN, 0)
    t.check_hub(hub)
