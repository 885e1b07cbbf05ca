import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 100_000


def build(t):
    t.boot()
    t.tap_trst()

    # APB in the first cycle after rst_ni rises
    t.reset()
    t.read(st.ID, st.ID_VALUE)
    t.reset()
    t.write(st.QSC_TIMEOUT, 77)
    t.read(st.QSC_TIMEOUT, 77)
    t.reset()
    t.read(st.QSC_TIMEOUT, st.QSC_TIMEOUT_RESET)
    t.reset()
    t.write(st.ID, 0, err=1)
    t.read(st.EVENT, st.EV_CMD_REJECT)

    # with the strap set, POST is running when the first access arrives
    lists = {0: [t.entry(0, patterns=2, seed=0xF125_7001, last=True)],
             1: [t.entry(1, patterns=2, seed=0xF125_7002, last=True)]}
    t.rom(lists)
    t.strap(1)
    t.reset()
    t.read(st.STATUS, st.ST_POST_BUSY, st.ST_POST_BUSY | st.ST_LOGIC_READY)
    t.write(st.CTRL, st.START, err=1)
    t.post()
    t.strap(0)

    # a TAP access right after TRST rises, and after rst_ni
    for _ in range(3):
        t.tap_trst()
        t.tap_read(st.ID, st.ID_VALUE)
        t.tap_write(st.SEG_EN, 0b10)
        t.read(st.SEG_EN, 0b10)
    t.tap_setup()
    t.reset()
    t.tap_read(st.ID, st.ID_VALUE)
    t.tap_read(st.SEG_EN, 0b11)
