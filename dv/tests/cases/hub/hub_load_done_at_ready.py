import cmb_hub_model as hm

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(0, 2, 0x8020_0000)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_latency(4)
    t.fuse_image(image)
    t.boot()

    # LOAD_DONE is raised with the rise of repair_ready_o and the setting of
    # FUSE_NEXT, after the load at the release of rst_ni and after a RELOAD
    for kind in ("load", "RELOAD"):
        def prepare():
            t.reset()
            if kind == "RELOAD":
                t.wait_ready(3_000)
                t.write(hm.EVENT, hm.EVENT_MASK)
                t.write(hm.CTRL, hm.RELOAD)
                t.reference()

        t.note(f"LOAD_DONE at the end of the {kind}")
        prepare()
        t.learn("ready", 1, 3_000)
        for offset in (-1, 0, 1):
            prepare()
            t.place(offset)
            t.read(hm.EVENT, hm.EV_LOAD_DONE if offset >= 0 else 0, hm.EV_LOAD_DONE)
            t.wait_ready(3_000)
    hub.power_on()
    t.check_hub(hub)
