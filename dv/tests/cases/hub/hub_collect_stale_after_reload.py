import cmb_hub_model as hm

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(2, 5, 0x8050_0000), hm.Record(2, 9, 0x0009_0180)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.read(hm.STORE(2, 5), 0x8050_0000)

    # engine 2 drops word 5 after a parity error, so it keeps zero with no field entry
    t.parity_error(2, 5)
    hub.corrupt(2, 5, data_flip=1)
    t.eng_clear(2)
    t.engine_reset(1 << 2)
    t.wait_loaded(1 << 2)
    answers = hub.engine_load(2)
    assert answers[5] == (0, True)
    t.eng_got(2, 5, 0, 1)
    t.eng_repair_check(2, 5, 0)
    t.read(hm.HELD(2), 1 << 5)

    # RELOAD mends the word and clears HELD
    t.run_command(hub, hm.RELOAD, hm.EV_LOAD_DONE, 3000)
    t.write(hm.ERR, 1)
    hub.write(hm.ERR, 1)
    t.read(hm.HELD(2), 0)
    t.read(hm.STORE(2, 5), 0x8050_0000)

    # the stale word differs from the store but is never taken
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    result = t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    assert result.written == []
    t.read(hm.EVENT, hm.EV_COLLECT_DONE)
    t.read(hm.DIRTY(2), 0)
    t.fuse_log_clear()
    result = t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 5000)
    assert result.records == []
    t.fuse_steps(0)
    t.check_hub(hub)

    # a field repair of macro 9 is taken beside the stale word
    repair = 0x0009_0180 | 0x8000_0000 | 0x155 << 20
    t.field(hub, 2, 9, repair, 0b001)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    result = t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    assert result.written == [(2, 9, repair)]
    t.read(hm.EVENT, hub.event)
    t.read(hm.DIRTY(2), 1 << 9)
    t.read(hm.STORE(2, 5), 0x8050_0000)

    # PROGRAM appends the record of macro 9 alone
    t.fuse_log_clear()
    result = t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 5000)
    assert [(e, m) for _, e, m, _ in result.records] == [(2, 9)]
    t.fuse_steps(3)
    t.record_steps(0, result.records[0][0] // 2, 2, 9, repair)
    t.fuse_check_image(dict(enumerate(hub.fuse.words)))
    t.check_hub(hub)
    t.outputs(ready=1, hub_err=0)
