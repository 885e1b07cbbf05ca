import cmb_hub_model as hm
import cmb_hub_stim as st

BENCH = "post"
MAX_CYCLES = 120_000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.fuse_latency(4)
    t.engine_hold(st.ones(t.neng))
    t.reset()
    t.wait_ready(2000)

    # the memory BIST of engine 0 and seven engine models leave reset together
    t.engine_hold(0)
    t.mark()
    t.wait_loaded(1, 70_000)
    t.measure_time("post_with_seven_engines", 56_000)
    t.wait_loaded(st.ones(t.neng) & ~1, 100)
    t.measure_worst("fuse_answer_worst_post", 12)
    for e in range(1, t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)

    # POST passed, and the memory BIST answers through the engine bus
    t.read(hm.ENGINE_REG(0, st.ENG_ID), st.ENG_ID_VALUE)
    t.read(hm.ENGINE_REG(0, st.ENG_STATUS), st.MEM_READY, st.MEM_READY | 1 << 6 | 1 << 1)
    t.read(hm.ENGINE_REG(0, hm.ENG_REPAIR(0)), 0)

    # a collect over it finds the store's words
    hub.engine_load(0)
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    t.check_hub(hub)
