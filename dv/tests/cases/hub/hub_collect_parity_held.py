import cmb_hub_model as hm

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(4, 9, 0x8123_4000), hm.Record(2, 5, 0x0009_0180)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)

    # a soft error in store word (4, 9), then engine 4 is reset and served with fuse_err
    t.parity_error(4, 9)
    hub.corrupt(4, 9, data_flip=1)
    t.eng_clear(4)
    t.engine_reset(1 << 4)
    t.wait_loaded(1 << 4)
    answers = hub.engine_load(4)
    assert answers[9] == (0, True)
    t.eng_got(4, 9, 0, 1)
    t.eng_got(4, 8, 0)
    t.eng_repair_check(4, 9, 0)
    t.outputs(hub_err=1)
    t.read(hm.HELD(4), 1 << 9)
    t.read(hm.EVENT, hm.EV_LOAD_DONE | hm.EV_PARITY_ERR)

    # one field repair elsewhere, then a collect leaves the held word alone
    t.field(hub, 2, 11, 0x8004_0000, 0b001)
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    t.read(hm.DIRTY(4), 0)
    t.read(hm.DIRTY(2), 1 << 11)

    # PROGRAM writes the field repair alone
    t.fuse_log_clear()
    result = t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 5000)
    assert [(e, m) for _, e, m, _ in result.records] == [(2, 11)]
    t.fuse_steps(3)
    t.record_steps(0, 2, 2, 11, 0x8004_0000)
    t.fuse_check_image(dict(enumerate(hub.fuse.words)))
    t.check_hub(hub)

    # RELOAD mends the word from the fuses
    t.run_command(hub, hm.RELOAD, hm.EV_LOAD_DONE, 3000)
    t.write(hm.ERR, 1)
    hub.write(hm.ERR, 1)
    t.check_hub(hub)
    t.outputs(hub_err=0)
