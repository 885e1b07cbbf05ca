import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 20_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(t.rng.randrange(t.neng), t.rng.randrange(hm.MACROS),
                         hm.random_word(t.rng)) for _ in range(cfg.fuse_words // 2)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.fuse_latency(1, 7)

    # the engines leave reset before the hub and wait for the load
    t.engine_hold(st.ones(t.neng))
    t.reset()
    t.engine_hold(0)
    t.idle(3)
    t.read(hm.STATUS, hm.ST_LOADING, 0x7F)
    t.wait_ready(500)
    t.wait_loaded(limit=500)
    t.measure_worst("fuse_answer_worst_small", 12)
    for e in range(t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)
    t.check_hub(hub)

    # and again with the engines released long after the load
    t.engine_hold(st.ones(t.neng))
    t.reset()
    hub.power_on()
    t.wait_ready(500)
    t.idle(50)
    for e in range(t.neng):
        t.eng_clear(e)
    t.engine_hold(0)
    t.wait_loaded(limit=500)
    t.eng_worst(0, 12)
    t.eng_worst(1, 12)
    for e in range(t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)
    t.check_hub(hub)
