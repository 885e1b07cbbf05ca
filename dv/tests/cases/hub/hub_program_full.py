import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "small"
MAX_CYCLES = 300_000


def check(t, hub, store=False):
    for offset in hub.register_offsets(store):
        value, err = hub.read(offset)
        t.read(offset, value, err=err)
    t.outputs(ready=True, irq=hub.irq, hub_err=hub.hub_err)


def access(t, hub, offset, value):
    err = hub.write(offset, value)
    t.write(offset, value, err=err)


def command(t, hub, bit, done):
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, bit)
    t.poll(hm.EVENT, done, done, 20_000)
    hub.command(bit)
    if bit == hm.PROGRAM:
        programs = [op for op in hub.last.ops if op[0] == "pg"]
        t.fuse_steps(len(programs))
        for step, (_, address, data, _) in enumerate(programs):
            t.fuse_step(step, address, data)
    for address, word in enumerate(hub.fuse.words):
        t.fuse_check(address, word)
    check(t, hub, store=True)


def load(t, hub, image):
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)
    hub.fuse = hm.FuseArray(hub.cfg, image)
    hub.power_on()
    t.reset(4)
    t.wait_ready(2_000)
    check(t, hub, store=True)


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    hub = hm.Hub(cfg)
    t.boot()
    image = hm.image_of(cfg, [Record(0, macro, 0x8000_0000 | macro << 20) for macro in range(7)])

    # one pair left for three dirty words
    load(t, hub, image)
    for engine, macro, word in ((0, 1, 0x8800_0000), (1, 0, 0x0000_0085), (1, 23, 0x0008_0100)):
        access(t, hub, hm.STORE(engine, macro), word)
    command(t, hub, hm.PROGRAM, hm.EV_PROG_DONE)
    assert hub.last.full and hub.fuse_next == 16 and hub.event & hm.EV_FUSE_FULL
    command(t, hub, hm.PROGRAM, hm.EV_PROG_DONE)
    assert hub.last.ops == [] and hub.last.full
    command(t, hub, hm.RELOAD, hm.EV_LOAD_DONE)

    # the last pair fails its first attempt, so the retry finds the array full
    load(t, hub, image)
    t.fuse_never(15, 1 << 7)
    hub.fuse.unblowable[15] = 1 << 7
    access(t, hub, hm.STORE(1, 0), 0x0000_0085)
    command(t, hub, hm.PROGRAM, hm.EV_PROG_DONE)
    assert hub.last.voided == [14] and hub.last.full and not hub.hub_err

    # a PROGRAM and a COLLECT with nothing to do
    load(t, hub, [0] * cfg.fuse_words)
    command(t, hub, hm.PROGRAM, hm.EV_PROG_DONE)
    access(t, hub, hm.COLLECT_MASK, 0)
    command(t, hub, hm.COLLECT, hm.EV_COLLECT_DONE)
    assert hub.event == hm.EV_COLLECT_DONE
