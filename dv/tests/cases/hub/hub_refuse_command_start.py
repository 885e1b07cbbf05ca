import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 900_000

START = range(3, 7)
END = range(-3, 2)
STATUS_CARE = st.ST_READY | st.ST_BUSY | st.ST_CMD | st.ST_LOADING
RECORDS = [hm.Record(0, 2, 0x8020_0000), hm.Record(1, 4, 0x8040_0000)]
DIRTY_WORD = 0x8070_0000
FIELD = 0x8040_0000 | 1 << 19 | 0x21 << 8


def sweep(t, hub, prepare, offsets, slot, status=None, lead=True):
    """STATUS, then each guarded access, at every offset on a fresh pass, and
    STATUS also at the offset before the first with lead. With status, STATUS
    must show that value at each offset."""
    for offset in range(offsets[0] - int(lead), offsets[-1] + 1):
        prepare()
        t.place(offset)
        if status is None or offset < offsets[0]:
            t.read_keep(hm.STATUS, slot + offset, st.ST_READY, 0)
        else:
            t.read_keep(hm.STATUS, slot + offset, status, STATUS_CARE)
        t.wait_idle()
    for offset in offsets:
        t.guarded_at(hub, prepare, offset, slot + offset)


def done_events(t, prepare, offsets, slot, done):
    """PROG_DONE shows at an offset exactly when STATUS at the offset before shows
    BUSY clear, and LOAD_DONE exactly when STATUS at the offset shows READY."""
    for offset in offsets[1:]:
        prepare()
        t.place(offset)
        if done == hm.EV_LOAD_DONE:
            t.cond(slot + offset, st.ST_READY, st.ST_READY)
        else:
            t.cond(slot + offset - 1, st.ST_BUSY, 0)
        t.read_cond(hm.EVENT, done, done, 0, done)
        t.wait_idle()


def dirty_word(t, kind):
    """Leave store word (0, 7) DIRTY, with a parity error when kind is "corrupted"."""
    if kind is not None:
        t.write(hm.STORE(0, 7), DIRTY_WORD)
    if kind == "corrupted":
        t.parity_error(0, 7)


def dirty_model(hub, kind):
    if kind is not None:
        hub.write(hm.STORE(0, 7), DIRTY_WORD)
    if kind == "corrupted":
        hub.corrupt(0, 7, data_flip=1)


def command_passes(t, hub, image, bits, done, kind, irq=False):
    """prepare() for passes that reset, make the word DIRTY and write the command,
    with the placements counted from that write."""
    def prepare():
        t.fuse_image(image)
        t.reset()
        t.wait_ready(3_000)
        dirty_word(t, kind)
        writes = [(hm.EVENT, hm.EVENT_MASK), (hm.CTRL, bits)]
        if irq:
            writes.insert(1, (hm.IRQ_EN, done))
        for addr, value in writes:
            t.write(addr, value)
        t.reference()
        if not irq:
            t.learn_cycles(0)

    hub.power_on()
    dirty_model(hub, kind)
    for addr, value in ((hm.EVENT, hm.EVENT_MASK), (hm.IRQ_EN, done if irq else 0),
                        (hm.CTRL, bits)):
        hub.write(addr, value)
    return prepare


def build(t):
    cfg = t.cfg
    image, hub = t.guarded_setup(RECORDS, (4, FIELD))

    # the load after rst_ni, from the first access cycle after the release
    def after_reset():
        t.fuse_image(image)
        t.reset()
        t.learn_cycles(0)

    t.note("accesses after the release of rst_ni")
    hub.power_on()
    sweep(t, hub, after_reset, range(1, 6), 100, st.ST_LOADING, lead=False)
    t.cond_both()

    # a full array: eight valid records leave no free pair
    full = hm.image_of(cfg, [hm.Record(e % 2, 8 + e, 0x8000_0000 | e << 20)
                             for e in range(cfg.fuse_words // 2)])

    # A PROGRAM with nothing dirty may end before the first offset that APB can
    # reach after its write, so its sweep need not see it busy and has no sweep
    # around its end of its own.
    cases = (
        ("RELOAD", image, hm.RELOAD, hm.EV_LOAD_DONE, None,
         st.ST_BUSY | st.CMD_RELOAD << st.ST_CMD_SHIFT | st.ST_LOADING, True),
        ("PROGRAM with nothing dirty", image, hm.PROGRAM, hm.EV_PROG_DONE, None, None,
         False),
        ("PROGRAM into a full array", full, hm.PROGRAM, hm.EV_PROG_DONE, "word", None,
         True),
        ("PROGRAM of a word with a parity error", image, hm.PROGRAM, hm.EV_PROG_DONE,
         "corrupted", None, True),
    )
    def model_of(words):
        model = hm.Hub(cfg, hm.FuseArray(cfg, words))
        model.engines = hub.engines
        return model

    for index, (name, words, bits, done, kind, status, end) in enumerate(cases):
        slot = 200 + 100 * index
        model = model_of(words)
        t.note(f"accesses after the write of {name}")
        prepare = command_passes(t, model, words, bits, done, kind)
        sweep(t, model, prepare, START, slot, status, lead=False)
        done_events(t, prepare, START, slot, done)
        if not end:
            continue

        t.note(f"accesses around the end of {name}")
        model = model_of(words)
        prepare = command_passes(t, model, words, bits, done, kind, irq=True)
        prepare()
        t.learn("irq", 1, 5_000)
        t.wait_idle()
        t.check_hub(model)
        sweep(t, model, prepare, END, slot + 50)
        done_events(t, prepare, END, slot + 50, done)
        t.cond_both()
