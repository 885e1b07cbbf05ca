import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 150_000

OFFSETS = range(-3, 4)
READY_CARE = st.ST_POST_BUSY | st.ST_LOGIC_READY | st.ST_RUN_BUSY
RUN_SEG = 0


def finish_post(t, start=None):
    """Wait for the end of POST and check it, then the START if one was written:
    None for none, True accepted, False refused."""
    runs, failed, tested = t.post_expect()
    t.wait_ready(2_000)
    for seg, index, outcome, signature in runs:
        t.record(seg, outcome, signature, index)
    t.read(st.POST_RESULT, failed | tested << 8 | 1 << 16, st.ones(17))
    finish_start(t, start)


def finish_start(t, start):
    if start:
        t.sw_finish(RUN_SEG, index=0)
    t.read(st.EVENT, st.EV_CMD_REJECT if start is False else 0, st.EV_CMD_REJECT)
    if not start:
        t.read(st.RUN_STATUS, 0)
    t.check_record(RUN_SEG)


def build(t):
    t.boot()
    t.qsc_delay(2)
    tests = [t.entry(0, patterns=1, seed=0x9057_E001, last=True),
             t.entry(1, patterns=2, gap=2, seed=0x9057_E002, last=True)]

    def prepare_post():
        t.strap(1)
        t.reset()
        t.set_qsc_timeout(16)
        t.write(st.RUN_CFG, RUN_SEG)

    # POST that ends with a test, then with the NOT_RUN of an empty list. Every
    # transfer has a fresh reset, and a START at an offset is judged by a STATUS
    # read at the same offset.
    for kind, lists in (("test", {0: [tests[0]], 1: [tests[1]]}),
                        ("not_run", {0: [tests[0]], 1: [t.entry(1, valid=False)]})):
        t.note(f"POST ending with a {kind}")
        t.rom(lists)
        slot = 100 if kind == "test" else 200
        prepare_post()
        t.learn("ready", limit=5_000)
        finish_post(t)
        for offset in OFFSETS:
            ready = offset >= 0
            prepare_post()
            t.place(offset)
            t.read_keep(st.STATUS, slot + offset,
                        st.ST_LOGIC_READY if ready else st.ST_POST_BUSY, READY_CARE)
            finish_post(t)
            prepare_post()
            t.place(offset)
            t.read(st.EVENT, st.EV_POST_DONE if ready else 0, st.EV_POST_DONE)
            finish_post(t)
        for offset in OFFSETS:
            t.note(f"START at offset {offset} of logic_ready_o")
            prepare_post()
            t.place(offset)
            t.cond(slot + offset, st.ST_LOGIC_READY | st.ST_POST_BUSY, st.ST_LOGIC_READY)
            t.write_cond(st.CTRL, st.START, 0, 1)
            finish_post(t, offset >= 0)
        t.cond_both()

    # Without POST logic_ready_o is high from cycle 2 after the release, and the
    # first transfer has its first access cycle in cycle 1 at the earliest. The
    # time-out is turned off after the START, because the first request after a
    # reset waits for 1,024 cycles of a low acknowledge.
    def prepare_plain():
        t.strap(0)
        t.reset()
        t.learn_cycles(0)

    t.rom({0: [tests[0]], 1: [tests[1]]})
    for offset in (1, 2, 3):
        prepare_plain()
        t.place(offset)
        t.read_keep(st.STATUS, 300 + offset, st.ST_LOGIC_READY if offset >= 2 else 0, READY_CARE)
        t.wait_ready(16)
    for offset in (1, 2, 3):
        t.note(f"START in cycle {offset} after the release")
        prepare_plain()
        t.place(offset)
        t.cond(300 + offset, st.ST_LOGIC_READY, st.ST_LOGIC_READY)
        t.write_cond(st.CTRL, st.START, 0, 1)
        t.set_qsc_timeout(0)
        t.wait_ready(16)
        finish_start(t, offset >= 2)
        t.set_qsc_timeout(64)
    t.cond_both()
