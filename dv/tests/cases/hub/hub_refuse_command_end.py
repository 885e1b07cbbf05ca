import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 600_000

OFFSETS = range(-4, 2)
FIELD = 0x8040_0000 | 1 << 19 | 0x21 << 8


def command_end(t, hub, image, name, bits, done, before, slot):
    """Accesses at each offset from the rise of irq_o for the DONE event of a
    command, each on a fresh reset. An access that a running command refuses is
    judged by a STATUS read at the same offset. The DONE event must show exactly
    from the offset after the first STATUS read with BUSY clear, and never while
    STATUS shows the command busy."""
    def prepare():
        t.fuse_image(image)
        t.reset()
        hub.fuse = hm.FuseArray(hub.cfg, image)
        hub.power_on()
        t.wait_ready(3_000)
        before()
        for addr, value in ((hm.EVENT, hm.EVENT_MASK), (hm.IRQ_EN, done), (hm.CTRL, bits)):
            t.write(addr, value)
            hub.write(addr, value)
        t.reference()

    t.note(f"accesses around the end of a {name}")
    prepare()
    t.learn("irq", 1, 5_000)
    t.wait_idle()
    t.check_hub(hub)
    for offset in range(OFFSETS[0] - 1, OFFSETS[-1] + 1):
        prepare()
        t.place(offset)
        t.read_keep(hm.STATUS, slot + offset)
        t.wait_idle()

    # BUSY must stay clear once it is clear, and the DONE event must show from
    # the offset after the first BUSY clear. BUSY clear at the offset itself is
    # also required, so that the event never shows beside a busy STATUS.
    for offset in OFFSETS:
        t.note(f"EVENT at offset {offset}")
        prepare()
        t.place(offset)
        t.cond(slot + offset - 1, st.ST_BUSY, st.ST_BUSY)
        t.cond(slot + offset, st.ST_BUSY, 0, op="or")
        t.cond_is(True)
        t.cond(slot + offset - 1, st.ST_BUSY, 0)
        t.cond(slot + offset, st.ST_BUSY, 0, op="and")
        t.read_cond(hm.EVENT, done, done, 0, done)
        t.wait_idle()
    t.cond_both()

    for offset in OFFSETS:
        t.guarded_at(hub, prepare, offset, slot + offset)
    t.cond_both()


def build(t):
    image, hub = t.guarded_setup([hm.Record(0, 2, 0x8020_0000), hm.Record(1, 4, 0x8040_0000)],
                                 (4, FIELD))

    def nothing():
        pass

    def dirty_word():
        t.write(hm.STORE(0, 7), 0x8070_0000)
        hub.write(hm.STORE(0, 7), 0x8070_0000)

    command_end(t, hub, image, "COLLECT", hm.COLLECT, hm.EV_COLLECT_DONE, nothing, 100)
    command_end(t, hub, image, "PROGRAM", hm.PROGRAM, hm.EV_PROG_DONE, dirty_word, 200)
