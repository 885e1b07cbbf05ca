import cmb_hub_model as hm

MAX_CYCLES = 40_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(1, m, 0x8000_0000 | (m + 1) << 20) for m in range(8)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)

    # The words just past engine 0's macros hold HELD from a window write, one of
    # them a parity error, so that a store access by the wrong index would show.
    for m in range(8):
        t.write(hm.STORE(1, m), 0x8000_0000 | (m + 1) << 20)
        hub.write(hm.STORE(1, m), 0x8000_0000 | (m + 1) << 20)
    t.parity_error(1, 3)
    hub.corrupt(1, 3, 1)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # macros 24 to 31 of the first and the last engine, answered with fuse_err in
    # the cycle after the request and with no flag changed
    for e in (0, t.neng - 1):
        for m in range(hm.MACROS, 32):
            data, err = hub.serve(e, m)
            assert (data, err) == (0, True)
            t.eng_ask(e, m)
            t.idle(6)
            t.eng_ask_check(e, data, err, latency=2)
    t.read(hm.EVENT, hub.event)
    t.outputs(ready=1, irq=0, hub_err=0)

    # the port still answers its macros
    t.eng_ask(0, 5)
    t.idle(12)
    t.eng_ask_check(0, *hub.serve(0, 5))
    t.check_hub(hub, skip=(hm.STORE(1, 3),))
