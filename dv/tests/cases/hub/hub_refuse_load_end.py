import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 400_000

OFFSETS = range(-3, 3)
STATUS_CARE = st.ST_READY | st.ST_BUSY | st.ST_CMD | st.ST_LOADING
FIELD = 0x8040_0000 | 1 << 19 | 0x21 << 8


def build(t):
    image, hub = t.guarded_setup([hm.Record(0, 2, 0x8020_0000), hm.Record(1, 4, 0x8040_0000)],
                                 (4, FIELD))

    # The load after rst_ni, then a RELOAD. Every access below has a fresh reset
    # and is placed at an offset from the rise of repair_ready_o, and an access
    # that a load refuses is judged by a STATUS read at the same offset.
    for kind in ("load", "RELOAD"):
        def prepare():
            t.fuse_image(image)
            t.reset()
            hub.power_on()
            if kind == "RELOAD":
                t.wait_ready(3_000)
                for addr, value in ((hm.EVENT, hm.EVENT_MASK), (hm.CTRL, hm.RELOAD)):
                    t.write(addr, value)
                    hub.write(addr, value)
                t.reference()

        loading = st.ST_LOADING
        if kind == "RELOAD":
            loading |= st.ST_BUSY | st.CMD_RELOAD << st.ST_CMD_SHIFT
        slot = 50 if kind == "load" else 150
        t.note(f"accesses around the end of the {kind}")
        prepare()
        t.learn("ready", 1, 3_000)
        t.wait_idle()
        t.check_hub(hub)
        for offset in OFFSETS:
            done = offset >= 0
            prepare()
            t.place(offset)
            t.read_keep(hm.STATUS, slot + offset, st.ST_READY if done else loading, STATUS_CARE)
            t.wait_idle()
            if kind == "load":
                prepare()
                t.place(offset)
                t.read(hm.FUSE_NEXT, hub.fuse_next if done else 0)
                t.wait_idle()
            t.guarded_at(hub, prepare, offset, slot + offset)
        t.cond_both()
