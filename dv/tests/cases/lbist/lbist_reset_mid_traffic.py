import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000


def launch_read(t, addr):
    """Shift a read of addr into the access segment and leave it in flight."""
    t.tap_setup()
    t.dr([True, True], {"access": 1 | (addr >> 2) << 2})


def wait_not_busy(t):
    """Poll until BUSY clears, whether the access completed or was aborted."""
    t.dr([True, True], {"access": 0}, {"status": (0, 1 << st.TS_BUSY)}, poll_bit=("access", 0))


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.tap_trst()
    seg = 1
    entry = t.entry(seg, patterns=200, div=8, gap=2, seed=0x3A1F_0001)

    # rst_ni hits an APB read and a TAP read in flight, during a run; the APB
    # read has no effect and ends with PSLVERR
    for delay in range(3):
        t.note(f"reset_{delay}_cycles_into_the_traffic")
        t.set_qsc_timeout(64)
        t.sw_start(seg, entry)
        t.wait_port("se", seg, 1, offset=20, limit=3_000)
        launch_read(t, st.RUN_STATUS)
        t.rst_pulse(delay, 40)
        t.read(st.QSC_TIMEOUT, 0, err=1)
        t.read(st.QSC_TIMEOUT, st.QSC_TIMEOUT_RESET)
        t.read(st.EVENT, 0)
        t.records = [st.Record() for _ in range(t.nseg)]
        t.qsc_timeout = st.QSC_TIMEOUT_RESET
        wait_not_busy(t)
        t.idle(50)
        t.tap_read(st.RUN_STATUS, 0)
        t.read(st.RUN_STATUS, 0)
        t.check_record(seg)
        t.outputs(err=0, fence=0, ready=1, irq=0)

    # the engine works after it
    t.set_qsc_timeout(64)
    t.monitor_clear()
    short = t.entry(seg, patterns=3, div=2, seed=0x3A1F_0002)
    t.sw_run(seg, short)
    t.check_test(0, seg, short)
    t.tap_read(st.RUN_SIG0, short.signature)

    # a TAP access while rst_ni is low is refused without being launched
    t.rst_pulse(0, 3_000)
    t.idle(10)
    launch_read(t, st.ID)
    status = 1 << st.TS_ACC_ERR
    care = 1 << st.TS_BUSY | 1 << st.TS_TARGET_READY | 1 << st.TS_ACC_ERR
    t.dr([True, True], {"access": 0}, {"status": (status, care), "access": (2, 3)})
    t.idle(3_000)
    t.records = [st.Record() for _ in range(t.nseg)]
    t.tap_read(st.ID, st.ID_VALUE)
    t.read(st.RUN_STATUS, 0)

    # A long rst_ni moved across the Update-DR of a TAP write: the write is
    # refused, aborted or done before the reset, and BUSY always clears. Any
    # write that got through is undone by the reset.
    for delay in range(560, 700, 7):
        t.tap_setup()
        t.rst_pulse(delay, 400)
        t.dr([True, True], {"access": 1 | 1 << 1 | (st.SEG_EN >> 2) << 2 | 0b01 << 12})
        wait_not_busy(t)
        t.idle(500)
        t.read(st.SEG_EN, 0b11)
        t.tap_read(st.SEG_EN, 0b11)
