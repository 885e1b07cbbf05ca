import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "small"
MAX_CYCLES = 300_000


def check(t, hub):
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)


def read_errors(t, hub, errors):
    for address, count in errors:
        t.fuse_read_error(address, count)
        hub.fuse.set_read_error(address, count)


def command(t, hub, bit, done):
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, bit)
    t.poll(hm.EVENT, done, done, 20_000)
    hub.write(hm.CTRL, bit)


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    first = Record(0, 4, 0x8100_0000)
    image = hm.image_of(cfg, [first])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.boot()
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)

    # the pair after the last record reads with an error in this load only
    read_errors(t, hub, [(2, 1)])
    hub.power_on()
    t.reset(4)
    t.wait_ready(2_000)
    check(t, hub)
    assert hub.fuse_next == 4 and hub.load_err_cnt == 1

    # a newer word of the same macro goes after the error pair
    for word in (0x8200_0000, 0x8300_0000):
        t.write(hm.STORE(0, 4), word)
        hub.window_write(0, 4, word)
        command(t, hub, hm.PROGRAM, hm.EV_PROG_DONE)
        check(t, hub)
        command(t, hub, hm.RELOAD, hm.EV_LOAD_DONE)
        check(t, hub)
        assert hub.store[4] == word

    # the first blank pair now reads blank in one load and with an error in the
    # next, and every load serves the newest word
    for errors in ([(2, 1)], [(3, 1)], [(8, 1), (2, 1)], []):
        read_errors(t, hub, errors)
        command(t, hub, hm.RELOAD, hm.EV_LOAD_DONE)
        check(t, hub)
        assert hub.store[4] == 0x8300_0000
    read_errors(t, hub, [(2, 1)])
    hub.power_on()
    t.reset(4)
    t.wait_ready(2_000)
    check(t, hub)
    t.engine_reset(1, 4)
    t.wait_loaded(1, 2_000)
    for macro, (data, err) in enumerate(hub.engine_load(0)):
        t.eng_got(0, macro, data, err)
    for address, word in enumerate(hub.fuse.words):
        t.fuse_check(address, word)
