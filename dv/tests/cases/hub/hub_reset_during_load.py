import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(e, (3 * e) % hm.MACROS, 0x8000_0000 | (e + 1) << 20) for e in range(t.neng)]
    image = hm.image_of(cfg, records + [(0x1234_5678, 0x0000_0001)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.fuse_latency(4)
    t.boot()
    t.engines_loaded(hub)

    # DIRTY, HELD and the registers away from their reset values, which the cut
    # loads must clear
    t.write(hm.STORE(1, 7), 0x8077_0000)
    hub.write(hm.STORE(1, 7), 0x8077_0000)
    t.write(hm.IRQ_EN, hm.EV_LOAD_DONE)
    hub.write(hm.IRQ_EN, hm.EV_LOAD_DONE)
    t.write(hm.COLLECT_PERIOD, 5000)
    hub.write(hm.COLLECT_PERIOD, 5000)

    # rst_ni in the store clear, early and late in the fuse reads, with every engine
    # reset beside it and requesting again; the requests wait for the last load
    t.engine_hold(st.ones(t.neng))
    t.reset(4)
    t.engine_hold(0)
    for delay in (40, 400, 1100):
        t.idle(delay)
        t.outputs(ready=0)
        t.reset(4)
        hub.power_on()
    t.wait_ready(1600)
    t.measure_ready("load_ready_after_cut", 1500)
    t.wait_loaded(limit=3000)
    for e in range(t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)
    t.eng_worst(0, 12)
    t.fuse_check_image()
    t.check_hub(hub)

    # rst_ni during a RELOAD, then a load that runs to its end
    t.write(hm.CTRL, hm.RELOAD)
    t.idle(300)
    t.read(hm.STATUS, hm.ST_BUSY | hm.CMD_RELOAD << 2 | hm.ST_LOADING, 0x3F)
    t.reset(4)
    hub.power_on()
    t.read(hm.STATUS, hm.ST_LOADING, 0x7F)
    t.wait_ready(1600)
    t.outputs(ready=1, irq=0, hub_err=0)
    t.fuse_steps(0)
    t.check_hub(hub)
