import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(e, m, 0x8000_0000 | e << 24 | m << 20) for e in range(t.neng)
               for m in (1, 13)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # every engine reloads, and engine 2 is reset again while its answers are in flight
    for delay in (0, 1, 2, 3, 5, 8, 13, 21, 34):
        t.eng_clear(2)
        t.engine_reset(st.ones(t.neng), 2)
        t.engine_reset_bg(1 << 2, delay, 1 + delay % 3)
        t.bg_wait()
        t.wait_loaded(limit=2000)
        t.eng_worst(2, 12)
        for m, (data, err) in enumerate(hub.engine_load(2)):
            t.eng_got(2, m, data, err)
    t.engines_loaded(hub)

    # an engine reset cuts its pass-through, and nothing else changes
    t.eng_waits(2, 12)
    t.engine_reset_on(2, hm.ENG_REPAIR(13), 3)
    t.read(hm.ENGINE_REG(2, hm.ENG_REPAIR(13)), 0, 0, err=1)
    t.bg_wait()
    t.eng_waits(2, 1)
    t.read(hm.EVENT, 0)

    # a pass-through in the first cycle after an engine reset ends
    t.engine_reset(1 << 2, 5)
    t.read(hm.ENGINE_REG(2, st.ENG_ID), st.ENG_ID_VALUE)
    t.wait_loaded(1 << 2)
    t.read(hm.ENGINE_REG(2, hm.ENG_REPAIR(13)), 0x8000_0000 | 2 << 24 | 13 << 20)
    t.check_hub(hub)
