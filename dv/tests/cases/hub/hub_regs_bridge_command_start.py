import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 900_000
SETTLE = 40
SWEEP = range(0, 36)
MACRO = 6
FIELD = 0x8060_0000 | 1 << 19 | 0x26 << 8
OTHER_FIELD = 0x8041_0000
WINDOW = (1, 9)
WINDOW_WORD = 0x8190_0000
RECORDS = [hm.Record(0, 2, 0x8020_0000), hm.Record(1, 4, 0x8040_0000)]
EVENTS = hm.EV_LOAD_DONE | hm.EV_COLLECT_DONE | hm.EV_CHANGED | hm.EV_PROG_DONE | hm.EV_CMD_REJECT


def fresh(t, image):
    """rst_ni and the load, with the events cleared. The TAP side keeps its state."""
    t.fuse_image(image)
    t.reset()
    t.wait_ready(3_000)
    t.write(hm.COLLECT_MASK, 1)
    t.write(hm.EVENT, hm.EVENT_MASK)


def one_of(t, slot, mask, values):
    t.cond(slot, mask, values[0])
    for value in values[1:]:
        t.cond(slot, mask, value, op="or")
    t.cond_is(True)


def walk(t, image, label, slot, allowed, apb_command, *bridge):
    """A sweep of an APB command walked over a bridge access, on a fresh reset
    each step. Each step's EVENT is kept in its slot and must be one of allowed,
    and the slot is handed back for the step's own checks."""
    for step, delay in enumerate(SWEEP):
        t.note(f"{label}, step {step}")
        fresh(t, image)
        t.apb_after_shift(delay, True, hm.CTRL, apb_command)
        t.bridge_launch(*bridge)
        t.bg_wait()
        t.tck_idle(SETTLE)
        t.wait_idle()
        t.bridge_result(bridge[1], None, None)
        t.read_keep(hm.EVENT, slot + step)
        one_of(t, slot + step, EVENTS, allowed)
        yield slot + step
    t.cond_both()


def build(t):
    cfg = t.cfg
    image, hub = t.guarded_setup(RECORDS, (4, OTHER_FIELD))
    t.field(hub, 0, MACRO, FIELD, 0b001)
    t.tap_tms_reset()
    t.hubnet_select()
    t.bridge_open()
    t.bridge_first_launch(False, hm.ID)
    t.tck_idle(SETTLE)
    t.bridge_result(hm.ID, hm.ID_VALUE)
    blank = hm.Hub(cfg, hm.FuseArray(cfg, image))
    loaded = blank.store[MACRO]
    window_word = blank.store[hm.MACROS * WINDOW[0] + WINDOW[1]]
    bit = 1 << WINDOW[1]

    # A PROGRAM with nothing dirty from APB walks over a bridge COLLECT. The COLLECT
    # is refused while the PROGRAM runs, the PROGRAM while the COLLECT runs, and
    # both run when the PROGRAM has ended. The field repair is written exactly when
    # the COLLECT ran.
    for slot in walk(t, image, "PROGRAM and a bridge COLLECT", 1000,
                     (hm.EV_PROG_DONE | hm.EV_CMD_REJECT,
                      hm.EV_COLLECT_DONE | hm.EV_CHANGED | hm.EV_CMD_REJECT,
                      hm.EV_PROG_DONE | hm.EV_COLLECT_DONE | hm.EV_CHANGED),
                     hm.PROGRAM, True, hm.CTRL, hm.COLLECT):
        t.cond(slot, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE)
        t.read_cond(hm.STORE(0, MACRO), FIELD, st.ones(32), loaded, st.ones(32))
        t.read_cond(hm.DIRTY(0), 1 << MACRO, st.ones(24), 0, st.ones(24))
        t.read(hm.FUSE_NEXT, 4)

    # The same PROGRAM against a bridge window write. The write is refused while
    # the PROGRAM runs and taken before or after it, and a PROGRAM that comes
    # after the write fuses the word, so FUSE_NEXT tells the two apart.
    for slot in walk(t, image, "PROGRAM and a bridge window write", 2000,
                     (hm.EV_PROG_DONE | hm.EV_CMD_REJECT, hm.EV_PROG_DONE),
                     hm.PROGRAM, True, hm.STORE(*WINDOW), WINDOW_WORD):
        t.read_keep(hm.FUSE_NEXT, slot + 100)
        one_of(t, slot + 100, 0x1FF, (4, 6))
        t.cond(slot, hm.EV_CMD_REJECT, 0)
        t.read_cond(hm.STORE(*WINDOW), WINDOW_WORD, st.ones(32), window_word, st.ones(32))
        t.read_cond(hm.HELD(WINDOW[0]), bit, bit, 0, bit)
        t.cond(slot + 100, 0x1FF, 6)
        t.cond(slot, hm.EV_CMD_REJECT, hm.EV_CMD_REJECT, op="or")
        t.read_cond(hm.DIRTY(WINDOW[0]), 0, st.ones(24), bit, st.ones(24))

    # A RELOAD from APB walks over a bridge window read, which is refused when the
    # RELOAD came first and answered otherwise. The RELOAD always runs.
    for slot in walk(t, image, "RELOAD and a bridge window read", 3000,
                     (hm.EV_LOAD_DONE | hm.EV_CMD_REJECT, hm.EV_LOAD_DONE),
                     hm.RELOAD, False, hm.STORE(*WINDOW)):
        t.cond(slot, hm.EV_CMD_REJECT, 0)
        t.read_cond(hm.STORE(*WINDOW), window_word, st.ones(32), window_word, st.ones(32))

    # a COLLECT from APB walks over a bridge RELOAD, and one of them is refused
    for slot in walk(t, image, "COLLECT and a bridge RELOAD", 4000,
                     (hm.EV_LOAD_DONE | hm.EV_CMD_REJECT,
                      hm.EV_COLLECT_DONE | hm.EV_CHANGED | hm.EV_CMD_REJECT),
                     hm.COLLECT, True, hm.CTRL, hm.RELOAD):
        t.cond(slot, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE)
        t.read_cond(hm.STORE(0, MACRO), FIELD, st.ones(32), loaded, st.ones(32))

    fresh(t, image)
    hub.power_on()
    hub.write(hm.COLLECT_MASK, 1)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.check_hub(hub)
