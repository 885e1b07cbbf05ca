import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "small"
MAX_CYCLES = 400_000

# the new word has the CRC of zero, so only the marker keeps its cut record out
BLIND = 0x8380_0000


def check(t, hub):
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)
    for address, word in enumerate(hub.fuse.words):
        t.fuse_check(address, word)


def cut_program(t, cfg, image, cut, unblown=None, delay=0):
    """PROGRAM of one record cut by rst_ni after cut program steps, delay cycles
    after the last one's acknowledge."""
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)
    if unblown:
        t.fuse_never(*unblown)
        hub.fuse.unblowable = {unblown[0]: unblown[1]}
    t.reset(4)
    t.wait_ready(2_000)

    t.write(hm.STORE(1, 7), BLIND)
    hub.window_write(1, 7, BLIND)
    t.reset_on_program(cut, delay, 5_000)
    t.write(hm.CTRL, hm.PROGRAM)
    t.bg_wait()
    t.wait_ready(2_000)

    hub.fuse.freeze_after = hub.fuse.programs + cut
    hub.program()
    hub.fuse.freeze_after = None
    hub.power_on()
    t.note(f"cut after {cut} program steps and {delay} cycles")
    check(t, hub)
    return hub


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    t.boot()
    image = hm.image_of(cfg, [Record(1, 7, 0x4000_0000), Record(0, 2, 0x8800_0000)])

    # repair word, body, marker
    for cut in (1, 2, 3):
        hub = cut_program(t, cfg, image, cut)
        expected = BLIND if cut == 3 else 0x4000_0000
        assert hub.store[hm.MACROS + 7] == expected

    # the next program request is in flight and withdrawn
    for cut in (1, 2):
        hub = cut_program(t, cfg, image, cut, delay=2)
        assert hub.store[hm.MACROS + 7] == 0x4000_0000

    # a record that fails its read-back, is voided and written again
    for cut in range(1, 7):
        hub = cut_program(t, cfg, image, cut, unblown=(5, 1 << 31))
        assert hub.store[hm.MACROS + 7] == (BLIND if cut == 6 else 0x4000_0000)
