import cmb_hub_model as hm

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(t.rng.randrange(t.neng), t.rng.randrange(hm.MACROS),
                         hm.random_word(t.rng) | 1 << 31) for _ in range(20)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    saved = list(hub.store)
    first_free = hub.fuse_next

    # software writes the whole saved image back, with one field repair in it
    changed = (5, 7)
    repair = saved[24 * 5 + 7] ^ 0x0008_0100
    for e in range(t.neng):
        for m in range(hm.MACROS):
            word = repair if (e, m) == changed else saved[24 * e + m]
            t.write(hm.STORE(e, m), word)
            hub.window_write(e, m, word)
    for e in range(t.neng):
        t.read(hm.DIRTY(e), 1 << 7 if e == 5 else 0)
        t.read(hm.HELD(e), hm.ones(hm.MACROS))

    # PROGRAM appends exactly one record
    t.fuse_log_clear()
    result = t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 5000)
    assert result.records == [(first_free, 5, 7, repair)]
    t.fuse_steps(3)
    t.record_steps(0, first_free // 2, 5, 7, repair)
    t.read(hm.FUSE_NEXT, first_free + 2)
    t.fuse_check_image(dict(enumerate(hub.fuse.words)))
    t.check_hub(hub)

    # the next load serves the new word
    t.reset()
    hub.power_on()
    t.wait_ready(3000)
    t.check_hub(hub)
