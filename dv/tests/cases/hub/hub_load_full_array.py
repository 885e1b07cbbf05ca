import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 20_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(t.rng.randrange(t.neng), t.rng.randrange(hm.MACROS),
                         hm.random_word(t.rng)) for _ in range(cfg.fuse_words // 2)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.fuse_latency(4)

    # every engine leaves reset with the hub and requests at once
    t.engine_hold(st.ones(t.neng))
    t.reset()
    t.engine_hold(0)
    t.wait_ready(2000)
    t.measure_ready("load_ready", 1500)
    t.wait_loaded(limit=2000)
    t.measure_worst("fuse_answer_worst", 12)

    for e in range(t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)
    t.check_hub(hub)
    t.events(hm.EV_LOAD_DONE)
    t.outputs(ready=1, irq=0, hub_err=0)
