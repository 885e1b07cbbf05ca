import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 30_000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # an engine held in reset ends the transfer in its first access cycle
    t.engine_hold(1 << 4)
    hub.engines[4].in_reset = True
    t.read(hm.ENGINE_REG(4, st.ENG_ID), 0, err=1)
    t.access_cycles(1)
    t.write(hm.ENGINE_REG(4, 0x004), 1, err=1)
    t.access_cycles(1)
    t.read(hm.ENGINE_REG(5, st.ENG_ID), st.ENG_ID_VALUE)
    t.read(hm.EVENT, 0)

    # a slow engine reset in the middle of its transfer
    t.eng_waits(6, 30)
    t.engine_reset_on(6, st.ENG_ID, 4)
    t.read(hm.ENGINE_REG(6, st.ENG_ID), 0, 0, err=1)
    t.access_cycles(2, 4)
    t.bg_wait()
    t.read(hm.EVENT, 0)

    # the engines come back, and each answers once loaded
    t.engine_hold(0)
    hub.engines[4].in_reset = False
    t.wait_loaded()
    t.eng_waits(6, 1)
    t.read(hm.ENGINE_REG(6, st.ENG_ID), st.ENG_ID_VALUE)
    t.read(hm.ENGINE_REG(4, hm.ENG_STATUS), hm.ENG_MEM_READY)
    t.check_hub(hub)
