import cmb_hub_model as hm

MAX_CYCLES = 80_000
ENGINE = 5
MACRO = 17
SWEEP = range(16)


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(ENGINE, MACRO, 0x8123_0000)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    index = hub.index(ENGINE, MACRO)

    # A fuse request of the word is raised a step later beside each store window
    # write of it. The answer holds the word from before the write or the one after
    # it, and HELD ends set with the old word and clear with the new one, also when
    # the write lands between the answer's store read and its HELD update.
    for delay in SWEEP:
        old = hub.store[index]
        new = 0x0008_0000 | (delay + 1) << 8 | 0x80 | delay
        t.eng_ask(ENGINE, MACRO, delay)
        t.write(hm.STORE(ENGINE, MACRO), new)
        hub.write(hm.STORE(ENGINE, MACRO), new)
        t.idle(16)
        t.eng_ask_meet(ENGINE, MACRO, old, new, 0b0110)
        t.read(hm.STORE(ENGINE, MACRO), new)
        t.read(hm.DIRTY(ENGINE), hub.flags(hub.dirty, ENGINE))
        t.eng_ask(ENGINE, MACRO)
        t.idle(12)
        t.eng_ask_check(ENGINE, *hub.serve(ENGINE, MACRO))
        t.read(hm.HELD(ENGINE), hub.flags(hub.held, ENGINE))
    t.eng_ask_sweep_end(0b0110)
    t.check_hub(hub)
