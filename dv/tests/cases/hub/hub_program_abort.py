import cmb_hub_model as hm

CONFIG = "default"
MAX_CYCLES = 800_000


def check(t, hub):
    for offset in hub.register_offsets(store=False):
        value, err = hub.read(offset)
        t.read(offset, value, err=err)
    for address, word in enumerate(hub.fuse.words):
        t.fuse_check(address, word)


def access(t, hub, offset, value):
    err = hub.write(offset, value)
    t.write(offset, value, err=err)


def dirty(t, hub, changes):
    for (engine, macro), word in changes.items():
        access(t, hub, hm.STORE(engine, macro), word)


def steps(t, hub, result):
    programs = [op for op in result.ops if op[0] == "pg"]
    t.fuse_steps(len(programs))
    for step, (_, address, data, _) in enumerate(programs):
        t.fuse_step(step, address, data)


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    hub = hm.Hub(cfg)
    t.boot()
    changes = {(0, 4): 0x8040_0000, (2, 11): 0x8111_0000, (3, 0): 0x0000_0090,
               (6, 6): 0x0008_0600, (7, 20): 0x8020_0000}

    # ABORT with nothing running is ignored
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    access(t, hub, hm.CTRL, hm.ABORT)
    check(t, hub)

    # ABORT while the first record is written: that record ends, the rest stay dirty
    dirty(t, hub, changes)
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, hm.PROGRAM)
    t.wait_output("pg_req", 1, 2_000)
    t.write(hm.CTRL, hm.ABORT)
    t.poll(hm.EVENT, hm.EV_PROG_DONE, hm.EV_PROG_DONE, 20_000)
    result = hub.program(abort_after=1)
    assert result.aborted and len(result.records) == 1
    steps(t, hub, result)
    check(t, hub)

    # ABORT in the second attempt of a record: the attempt ends, then the command
    t.fuse_never(3, 1 << 31)
    hub.fuse.unblowable[3] = 1 << 31
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, hm.PROGRAM)
    for _ in range(3):
        t.wait_output("pg_req", 1, 2_000)
        t.wait_output("pg_req", 0, 2_000)
    t.write(hm.CTRL, hm.ABORT)
    t.poll(hm.EVENT, hm.EV_PROG_DONE, hm.EV_PROG_DONE, 20_000)
    result = hub.program(abort_after=1)
    assert result.voided == [2] and [r[0] for r in result.records] == [4]
    steps(t, hub, result)
    check(t, hub)

    # ABORT in the first attempt of a record that then fails: the record is written
    # once more before the command ends
    t.fuse_never(7, 1)
    hub.fuse.unblowable[7] = 1
    dirty(t, hub, {(1, 1): 0x0000_0081})
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, hm.PROGRAM)
    t.wait_output("pg_req", 1, 2_000)
    t.write(hm.CTRL, hm.ABORT)
    t.poll(hm.EVENT, hm.EV_PROG_DONE, hm.EV_PROG_DONE, 20_000)
    result = hub.program(abort_after=1)
    assert result.voided == [6] and [r[0] for r in result.records] == [8]
    steps(t, hub, result)
    check(t, hub)

    # the rest, and a reload that serves them
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, hm.PROGRAM)
    t.poll(hm.EVENT, hm.EV_PROG_DONE, hm.EV_PROG_DONE, 20_000)
    result = hub.program()
    assert len(result.records) == 3 and not any(hub.dirty)
    steps(t, hub, result)
    check(t, hub)
    saved = list(hub.store)
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, hm.RELOAD)
    t.poll(hm.EVENT, hm.EV_LOAD_DONE, hm.EV_LOAD_DONE, 5_000)
    hub.reload()
    assert hub.store == saved
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)
