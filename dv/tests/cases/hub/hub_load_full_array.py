import cmb_hub_stim as st

MAX_CYCLES = 20_000


def build(t):
    cfg = t.cfg
    t.fuse_clear()
    t.fuse_latency(4)
    for pair in range(cfg.fuse_words // 2):
        engine = t.rng.randrange(t.neng)
        macro = t.rng.randrange(st.MACROS)
        t.fuse_record(pair, engine, macro, t.rng.getrandbits(32))
    load = st.expect_load(cfg, t.fuse)

    # every engine leaves reset with the hub and requests at once
    t.engine_hold(st.ones(t.neng))
    t.reset()
    t.engine_hold(0)
    t.wait_ready(2000)
    t.measure_ready("load_ready", 1500)
    t.wait_loaded(limit=2000)
    t.measure_worst("fuse_answer_worst", 12)

    for e in range(t.neng):
        for m in range(st.MACROS):
            t.eng_got(e, m, load.store.get((e, m), 0))
    t.read(st.ID, st.ID_VALUE)
    t.read(st.STATUS, st.ST_READY, 0x7F)
    t.read(st.FUSE_NEXT, load.next_free)
    t.read(st.LOAD_ERR_CNT, load.bad)
    t.events(st.EV_LOAD_DONE)
    for e in range(t.neng):
        t.read(st.DIRTY(e), 0)
        t.read(st.HELD(e), 0)
    for (e, m), word in sorted(load.store.items())[:16]:
        t.read(st.STORE(e, m), word)
    t.outputs(ready=1, irq=0, hub_err=0)
