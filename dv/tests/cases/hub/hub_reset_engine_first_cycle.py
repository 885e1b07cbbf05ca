import cmb_hub_model as hm

MAX_CYCLES = 40_000
ENGINE = 3
MACRO = 9


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(ENGINE, MACRO, 0x8009_0000)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.eng_load(ENGINE, False)

    # A request held high across an engine reset, raised in its first cycle or with
    # its answer in flight, is taken again in the first cycle after the release and
    # answered with the word as it stands then, here changed by a window write
    # during the reset.
    for step, delay in enumerate((0, 1, 2, 3)):
        new = 0x8000_0000 | (step + 1) << 24 | MACRO << 8
        t.eng_ask(ENGINE, MACRO)
        t.engine_reset_bg(1 << ENGINE, delay, 30)
        t.idle(delay + 2)
        t.write(hm.STORE(ENGINE, MACRO), new)
        hub.write(hm.STORE(ENGINE, MACRO), new)
        t.bg_wait()
        t.idle(14)
        t.eng_ask_check(ENGINE, *hub.serve(ENGINE, MACRO), latency=delay + 30 + 12)
        t.read(hm.HELD(ENGINE), hub.flags(hub.held, ENGINE))
        t.read(hm.DIRTY(ENGINE), hub.flags(hub.dirty, ENGINE))

    # the engine's own load after a reset of one cycle
    t.eng_load(ENGINE, True)
    t.engine_reset(1 << ENGINE, 1)
    t.wait_loaded(1 << ENGINE, 2000)
    for m, (data, err) in enumerate(hub.engine_load(ENGINE)):
        t.eng_got(ENGINE, m, data, err)
    t.check_hub(hub)
