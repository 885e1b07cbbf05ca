import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 40_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(0, 3, 0x8010_0000), hm.Record(5, 23, 0x8020_0000),
                              hm.Record(7, 9, 0x0008_0100)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # field repairs, a pending one, an unrepairable macro, an unchanged word
    t.field(hub, 0, 3, 0x8010_0000 | 1 << 19 | 0x44 << 8, 0b010)
    t.field(hub, 0, 17, 0x8000_0000 | 0x3FF << 20, 0b001)
    t.field(hub, 2, 0, 0x0000_0085, 0b100 | hm.ORIGIN_PENDING)
    t.field(hub, 5, 23, 0x8020_0000 | 0x80 | 0x11, 0b100 | hm.ORIGIN_UNREPAIRABLE)
    t.field(hub, 5, 4, None, hm.ORIGIN_UNREPAIRABLE)
    t.field(hub, 7, 9, 0x0008_0100, 0)

    # an engine that is not ready keeps its repair out of the store
    t.eng_ready(6, False)
    hub.engines[6].mem_ready = False
    t.field(hub, 6, 12, 0x8000_0100, 0b001)

    for e in range(t.neng):
        t.eng_log_clear(e)
    result = t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    assert (0, 3, 0x8010_0000 | 1 << 19 | 0x44 << 8) in result.written
    assert result.skipped == [6]
    t.collect_reads(result)
    t.check_hub(hub)
    t.outputs(ready=1, irq=1, hub_err=0)

    # a second collect finds nothing new, and the pending repair is taken once it settles
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    t.read(hm.EVENT, hm.EV_COLLECT_DONE)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.field(hub, 2, 0, None, 0b100)
    t.eng_ready(6, "auto")
    hub.engines[6].mem_ready = True
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    t.check_hub(hub)
