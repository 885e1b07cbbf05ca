import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000


def refused(t, addr, data, strb=0xF):
    t.write(addr, data, err=1, strb=strb)
    t.read(st.EVENT, st.EV_CMD_REJECT, st.EV_CMD_REJECT)
    t.write(st.EVENT, st.EV_CMD_REJECT)


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.tap_trst()
    t.tap_setup()
    seg = 1
    first = t.entry(seg, patterns=400, div=8, gap=3, seed=0x5151_5151)
    second = t.entry(0, patterns=1, seed=0x2626_2626)
    t.monitor_clear()

    # a run is active from START to DONE: START, RUN_CFG and the entry
    # registers are refused over APB and over the TAP, and change nothing
    t.sw_start(seg, first)
    t.wait_port("se", seg, 1, limit=2_000)
    refused(t, st.CTRL, st.START)
    refused(t, st.CTRL, st.START | st.ABORT)
    refused(t, st.RUN_CFG, 0)
    for word, value in enumerate(second.words()[:6]):
        refused(t, st.ENTRY0 + 4 * word, value)
    t.tap_write(st.CTRL, st.START, err=1)
    t.tap_write(st.RUN_CFG, 0, err=1)
    t.tap_write(st.ENTRY0, 0, err=1)
    t.read(st.RUN_CFG, seg | 1 << 8)
    for word, value in enumerate(first.words()[:6]):
        t.read(st.ENTRY0 + 4 * word, value)
    t.read(st.RUN_STATUS, st.RS_BUSY | seg << 8 | 1 << 16)
    t.sw_finish(seg, first)
    t.check_test(0, seg, first)
    t.read(st.EVENT, st.EV_RUN_DONE | st.EV_CMD_REJECT, 0xFF)
    t.write(st.EVENT, 0xFF)

    # other refused starts and writes
    t.write(st.RUN_CFG, 2)
    refused(t, st.CTRL, st.START)
    t.write(st.RUN_CFG, seg | 2 << 4)
    refused(t, st.CTRL, st.START)
    t.write(st.RUN_CFG, seg | 1 << 8)
    t.write(st.ENTRY0, first.words()[0] & ~(1 << 31))
    refused(t, st.CTRL, st.START)
    t.write(st.ENTRY0, first.words()[0])
    refused(t, st.CTRL, st.START, strb=0x1)
    refused(t, st.ID, 0)
    refused(t, st.STATUS, 0)
    refused(t, st.RUN_STATUS, 0)
    refused(t, st.DUMP_INFO, 0)
    refused(t, st.SEG_STATUS(0), 0)
    for addr in (0x03C, 0x058, 0x070, 0x07C, st.SEG_STATUS(t.nseg), 0x08C, 0xFFC):
        t.read(addr, 0, err=1)
        t.read(st.EVENT, st.EV_CMD_REJECT, st.EV_CMD_REJECT)
        t.write(st.EVENT, st.EV_CMD_REJECT)
    t.tests(1)

    # ABORT with no run is ignored without an error
    t.write(st.CTRL, st.ABORT)
    t.read(st.EVENT, 0, 0xFF)
    t.read(st.RUN_STATUS, st.PASS | st.RS_DONE | seg << 8 | 1 << 16)

    # START with ABORT and no run starts the run and drops the abort
    t.write(st.CTRL, st.START | st.ABORT)
    t.sw_finish(seg, first)
    t.check_test(1, seg, first)
    t.tests(2)
