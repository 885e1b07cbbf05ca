import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "small"
MAX_CYCLES = 200_000


def load(t, hub, image, read_errors=()):
    """Power-on load of image with read errors on (word, count), checked against the model."""
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)
    for address, count in read_errors:
        t.fuse_read_error(address, count)
    hub.fuse = hm.FuseArray(hub.cfg, image)
    hub.fuse.read_errors = [[address, count] for address, count in read_errors]
    hub.power_on()
    t.reset(4)
    t.wait_ready(2_000)
    check(t, hub)


def check(t, hub):
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)


def serve_all(t, hub):
    t.engine_reset(0b11, 4)
    t.wait_loaded(0b11, 2_000)
    for engine in range(2):
        for macro, (data, err) in enumerate(hub.engine_load(engine)):
            t.eng_got(engine, macro, data, err)


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    hub = hm.Hub(cfg)
    t.boot()

    # every class and a replacement
    earlier = Record(1, 5, 0x8010_0000)
    pairs = [earlier, (earlier.header() | hm.VOID, 0x1234_5678), (0, 0),
             Record(0, 23, 0x8380_0000), Record(1, 5, 0x8020_0000, marker=2),
             Record(1, 5, 0x8030_0000), (0, 0), (0, 0x0000_0001)]
    load(t, hub, hm.image_of(cfg, pairs))
    serve_all(t, hub)

    # bad pairs of every kind, over two loads of the eight pairs
    marker = [Record(0, 1, 0x11, marker=marker) for marker in (0, 1, 2)]
    reserved = [Record(0, 1, 0x11, reserved=1 << bit) for bit in (0, 6, 12)]
    crc = Record(0, 2, 0x22)
    crc.crc ^= 0x80
    load(t, hub, hm.image_of(cfg, marker + reserved + [crc, Record(0, 2, 0x23)]))
    ranges = [Record(2, 0, 0x31), Record(7, 0, 0x32), Record(0, 24, 0x33), Record(1, 31, 0x34)]
    load(t, hub, hm.image_of(cfg, ranges + [Record(1, 0, 0x35), Record(1, 0, 0)]))

    # read errors on a header, a repair word, a blank pair, a void pair's word and a
    # void header
    image = hm.image_of(cfg, [Record(0, 3, 0x41), Record(0, 4, 0x42), (0, 0),
                              (hm.VOID, 0x44), Record(0, 5, 0x45), (hm.VOID, 0)])
    load(t, hub, image, [(0, 1), (3, 1), (4, 1), (7, 1), (10, 2)])
    serve_all(t, hub)

    # the same image again, with one error left on word 10
    hub.power_on()
    t.reset(4)
    t.wait_ready(2_000)
    check(t, hub)
