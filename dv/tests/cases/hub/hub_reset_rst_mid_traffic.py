import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(e, 2 * e, 0x8000_0000 | e << 24) for e in range(t.neng)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    for e in range(t.neng):
        t.eng_waits(e, 10)
        t.field(hub, e, 5, 0x8050_0000 | e, 0b001)

    # rst_ni falls in the middle of a collect, and an access follows in the
    # first cycle after its release
    t.write(hm.CTRL, hm.COLLECT)
    t.idle(300)
    t.reset(6)
    hub.power_on()
    t.read(hm.ID, hm.ID_VALUE)
    t.access_cycles(2)
    t.read(hm.STATUS, hm.ST_LOADING, 0x7F)
    t.read(hm.STORE(0, 0), 0, err=1)
    hub.raise_event(hm.EV_CMD_REJECT)
    t.wait_ready(3000)
    t.check_hub(hub)

    # a transfer whose access phase runs on across the release is answered with
    # an error in its first access cycle after it and changes nothing
    t.reset_bg(1, 20)
    t.idle(3)
    t.read(hm.ID, 0, err=1)
    t.access_cycles(16, 30)
    hub.power_on()
    t.bg_wait()
    t.wait_ready(3000)

    # a pass-through setup in the first cycle after the release
    t.reset(4)
    t.read(hm.ENGINE_REG(3, hm.ENG_REPAIR(5)), 0x8050_0003)
    t.wait_ready(3000)

    # rst_ni in the access phase of a slow pass-through: the transfer ends after the
    # reset without hanging, with either error bit
    t.eng_waits(6, 40)
    t.reset_bg(6, 4)
    t.read(hm.ENGINE_REG(6, hm.ENG_REPAIR(5)), 0, 0, err=None)
    t.bg_wait()
    hub.power_on()
    t.eng_waits(6, 10)
    t.wait_ready(3000)
    t.read(hm.ENGINE_REG(6, hm.ENG_REPAIR(5)), 0x8050_0006)

    # the hub and every engine reset together; the requests wait for the load
    t.engine_hold(st.ones(t.neng))
    t.reset(4)
    hub.power_on()
    t.engine_hold(0)
    t.wait_ready(3000)
    t.wait_loaded(limit=3000)
    for e in range(t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)
    t.eng_worst(0, 12)
    t.check_hub(hub)
