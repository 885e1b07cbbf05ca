import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 1_000_000


def tap_start(t):
    """Launch a START over the TAP and poll it, whatever its ACC_ERR."""
    t.tap_setup()
    go = 1 | 1 << 1 | (st.CTRL >> 2) << 2 | st.START << 12
    t.dr([True, True], {"access": go})
    t.dr([True, True], {"access": 0},
         {"status": (1 << st.TS_TARGET_READY, 1 << st.TS_TARGET_READY | 1 << st.TS_BUSY),
          "access": (st.CTRL >> 2 << 2, 1 | 0x3FF << 2)},
         poll_bit=("access", 0))


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.tap_trst()
    seg = 1
    entry = t.entry(seg, patterns=120, div=8, gap=2, seed=0x3EE7_3EE7)
    for word, value in enumerate(entry.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, seg | 1 << 8)
    t.monitor_clear()
    tests = 0

    # one after the other: the later start is refused on its own port
    t.write(st.CTRL, st.START)
    t.tap_write(st.CTRL, st.START, err=1)
    t.sw_finish(seg, entry)
    t.tap_write(st.CTRL, st.START)
    t.write(st.CTRL, st.START, err=1)
    t.sw_finish(seg, entry)
    tests += 2
    t.read(st.EVENT, st.EV_RUN_DONE | st.EV_CMD_REJECT, 0xFF)
    t.write(st.EVENT, 0xFF)

    # The APB start is moved across the Update-DR of the TAP start one cycle at
    # a time. Whichever reaches the register file first is accepted, so every
    # pair gives exactly one run and one refusal.
    for delay in range(600, 690, 3):
        t.write_bg(delay, st.CTRL, st.START)
        tap_start(t)
        t.bg_wait()
        t.bg_err(2)
        t.sw_finish(seg, entry)
        tests += 1
        t.read(st.EVENT, st.EV_RUN_DONE | st.EV_CMD_REJECT, 0xFF)
        t.write(st.EVENT, 0xFF)
        t.tests(tests)
    t.tests(tests)
    t.outputs(err=0, fence=0)
