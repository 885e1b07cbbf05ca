import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "default"
MAX_CYCLES = 1_000_000


def check(t, hub):
    for offset in hub.register_offsets(store=False):
        value, err = hub.read(offset)
        t.read(offset, value, err=err)
    t.outputs(ready=True, irq=hub.irq, hub_err=hub.hub_err)


def access(t, hub, offset, value):
    err = hub.write(offset, value)
    t.write(offset, value, err=err)


def program(t, hub, changes):
    """Window writes of changes {(engine, macro): word}, then PROGRAM, checked step by step."""
    for (engine, macro), word in changes.items():
        access(t, hub, hm.STORE(engine, macro), word)
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, hm.PROGRAM)
    t.poll(hm.EVENT, hm.EV_PROG_DONE, hm.EV_PROG_DONE, 40_000)
    hub.command(hm.PROGRAM)
    programs = [op for op in hub.last.ops if op[0] == "pg"]
    t.fuse_steps(len(programs))
    for step, (_, address, data, _) in enumerate(programs):
        t.fuse_step(step, address, data)
    for address, word in enumerate(hub.fuse.words):
        t.fuse_check(address, word)
    check(t, hub)
    return hub.last


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    image = hm.image_of(cfg, [Record(3, 3, 0x8000_0000), Record(4, 9, 0x8123_4000)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.boot()
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)
    t.reset(4)
    t.wait_ready(3_000)
    check(t, hub)

    # a bit of the repair word that never blows: VOID, then the next pair
    t.fuse_never(5, 1 << 31)
    hub.fuse.unblowable[5] = 1 << 31
    result = program(t, hub, {(3, 3): 0x8000_0000 | 5 << 20})
    assert result.voided == [4] and result.records[0][0] == 6

    # the header body fails its program step once
    t.fuse_program_error(8, 1)
    hub.fuse.set_program_error(8, 1)
    result = program(t, hub, {(0, 0): 0x0000_0081})
    assert result.voided == [8] and result.records[0][0] == 10

    # a pre-read error passes over a pair, and a written pair after the list end too
    t.fuse_read_error(12, 1)
    hub.fuse.set_read_error(12, 1)
    t.fuse_word(15, 0x0000_0004)
    hub.fuse.words[15] = 0x0000_0004
    result = program(t, hub, {(7, 23): 0x8FFF_0000})
    assert result.passed_over == [12, 14] and result.records[0][0] == 16

    # an extra bit that blows with the header fails the read-back of the body
    t.fuse_extra(18, 1 << 20)
    hub.fuse.extra[18] = 1 << 20
    result = program(t, hub, {(1, 2): 0x8010_0000})
    assert result.voided == [18] and result.records[0][0] == 20

    # a second failure of one word ends the command and leaves the rest dirty
    for address in (23, 25):
        t.fuse_never(address, 1)
        hub.fuse.unblowable[address] = 1
    result = program(t, hub, {(2, 0): 0x0000_0081, (2, 1): 0x0000_0082, (5, 5): 0x0000_0083})
    assert result.failed == [(2, 0)] and hub.hub_err and hub.dirty[48] and hub.dirty[49]
    access(t, hub, hm.ERR, 1)
    check(t, hub)

    # the words left dirty are written by the next PROGRAM
    result = program(t, hub, {})
    assert [record[1:3] for record in result.records] == [(2, 0), (2, 1), (5, 5)]

    # every record loads, the voided ones count as void
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, hm.RELOAD)
    t.poll(hm.EVENT, hm.EV_LOAD_DONE, hm.EV_LOAD_DONE, 5_000)
    hub.command(hm.RELOAD)
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)

    # a PROGRAM with nothing dirty ends at once
    result = program(t, hub, {})
    assert result.ops == [] and hub.event == hm.EV_PROG_DONE

    # a DIRTY word with a parity error gets no record and stays DIRTY, the next
    # DIRTY word is written
    for (engine, macro), word in {(3, 1): 0x8311_0000, (3, 2): 0x8322_0000}.items():
        access(t, hub, hm.STORE(engine, macro), word)
    t.parity_error(3, 1, 1 << 3)
    hub.corrupt(3, 1, data_flip=1 << 3)
    result = program(t, hub, {})
    assert result.corrupted == [(3, 1)] and [r[1:3] for r in result.records] == [(3, 2)]
    assert hub.dirty[3 * 24 + 1] and hub.hub_err
