import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000

OFFSETS = range(-3, 3)
PERIOD = 40
SLICE_CARE = st.ST_SLICE_BUSY | st.ST_WINDOW | st.ST_RUN_BUSY


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.idle(80)
    sliced = t.entry(1, patterns=2, seed=0x511C_E001, last=True)
    t.rom({0: [t.entry(0, patterns=1, seed=0x511C_E002, last=True)], 1: [sliced]})
    run = t.entry(0, patterns=1, div=2, seed=0x511C_E003)
    for word, value in enumerate(run.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, 1 << 8)
    t.write(st.SEG_EN, 0b10)

    # Slices of segment 1, whose list of one entry runs the same test each time.
    # Nothing refuses a software run beside a slice: a START is taken at every
    # offset from the fall of the slice's request and waits for a window of its
    # own. The reference is the write of SLICE_PERIOD.
    def slice_start():
        t.write(st.SLICE_PERIOD, PERIOD)
        t.reference()

    def slice_end():
        t.poll(st.STATUS, st.ST_SLICE_BUSY | st.ST_RUN_BUSY, 0, 2_000)
        t.record(1, st.PASS, sliced.signature, 0)
        t.check_record(1)
        t.write(st.EVENT, 0xFF)
        t.idle(20)

    slice_start()
    t.learn("req", value=0, limit=2_000)
    t.write(st.SLICE_PERIOD, 0)
    slice_end()
    for offset in OFFSETS:
        done = offset >= 0
        for action in ("status", "event", "start", "run_cfg"):
            t.note(f"{action} at offset {offset} of the end of a slice")
            slice_start()
            t.place(offset)
            if action == "status":
                t.read(st.STATUS, 0 if done else st.ST_SLICE_BUSY | st.ST_WINDOW, SLICE_CARE)
            elif action == "event":
                t.read(st.EVENT, st.EV_SLICE_DONE if done else 0,
                       st.EV_SLICE_DONE | st.EV_CMD_REJECT)
            elif action == "start":
                t.write(st.CTRL, st.START)
            else:
                t.write(st.RUN_CFG, 1 << 8 | 1 << 4)
            t.write(st.SLICE_PERIOD, 0)
            if action == "start":
                t.read(st.RUN_STATUS, st.RS_BUSY | 1 << 16, 0x1F | 1 << 16)
                t.sw_finish(0, run)
            elif action == "run_cfg":
                t.read(st.RUN_CFG, 1 << 8 | 1 << 4)
                t.write(st.RUN_CFG, 1 << 8)
            slice_end()
    t.read(st.DEFER_CNT, 0)
    t.outputs(err=0, fence=0, ready=1)
