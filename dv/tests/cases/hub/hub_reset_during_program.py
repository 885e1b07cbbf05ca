import cmb_hub_model as hm

MAX_CYCLES = 80_000
OLD = 0x8010_0000
NEW = 0x8020_0800


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(1, 7, OLD)])
    record = hm.Record(1, 7, NEW)

    # cut after the repair word, after the body and after the marker
    for steps, ops in ((1, 3), (2, 4), (3, 7)):
        cut = list(image)
        cut[2], cut[3] = hm.cut_pair(record, ops)
        hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
        t.fuse_image(image)
        t.note(f"rst_ni after program step {steps}")
        t.boot(engines=False)
        t.write(hm.STORE(1, 7), NEW)
        t.reset_on_program(steps, 0, 5000)
        t.write(hm.CTRL, hm.PROGRAM)
        t.bg_wait()

        # the first cycle after the release, then the load classifies the cut pair
        t.read(hm.STATUS, hm.ST_LOADING, 0x7F)
        t.read(hm.FUSE_NEXT, 0)
        t.wait_ready(3000)
        t.fuse_check_image(dict(enumerate(cut)))
        hub = hm.Hub(cfg, hm.FuseArray(cfg, cut))
        assert hub.store[24 + 7] == (NEW if steps == 3 else OLD)
        t.check_hub(hub)

    # a PROGRAM after a cut passes over the cut pair
    t.write(hm.STORE(1, 7), 0x8030_0000)
    hub.window_write(1, 7, 0x8030_0000)
    t.fuse_log_clear()
    result = t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 5000)
    assert result.records == [(4, 1, 7, 0x8030_0000)]
    t.record_steps(0, 2, 1, 7, 0x8030_0000)
    t.check_hub(hub)
