import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def illegal_entries(t, seg):
    good = dict(patterns=2, div=1, gap=1, seed=0xFACE_0FF5, mask=t.x_chain(seg))
    kinds = [("valid_clear", dict(valid=False)), ("seed_zero", dict(seed=0)),
             ("patterns_zero", dict(patterns=0)), ("gap_zero", dict(gap=0))]
    kinds += [(f"div_{div}", dict(div=div)) for div in (0, 3, 5, 6, 7, 9, 15)]
    for name, change in kinds:
        fields = dict(good, **change)
        yield name, lm.Entry(signature=0, **fields)


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 0
    good = t.entry(seg, patterns=2, seed=0x1111_2222, last=True)
    t.monitor_clear()

    # from the ROM each kind is run and gives NOT_RUN
    for name, entry in illegal_entries(t, seg):
        t.note(name)
        t.rom({seg: [good, entry]})
        t.sw_run(seg, index=1)
        t.outputs(err=1, fence=1)
        t.read(st.EVENT, st.EV_FAIL | st.EV_RUN_DONE, 0xFF)
        t.write(st.ERR, 0x3)
        t.write(st.EVENT, 0xFF)

        # from the entry registers the start is refused
        for word, value in enumerate(entry.words()[:6]):
            t.write(st.ENTRY0 + 4 * word, value)
        t.write(st.RUN_CFG, seg | 1 << 8)
        t.write(st.CTRL, st.START, err=1)
        t.read(st.EVENT, st.EV_CMD_REJECT, 0xFF)
        t.read(st.RUN_STATUS, st.NOT_RUN | st.RS_DONE, 0x1F)
        t.write(st.EVENT, 0xFF)
    t.tests(0)
    t.outputs(err=0, fence=0)

    # an empty list: a slice on it is NOT_RUN, then the list starts again
    empty = lm.Entry(patterns=2, div=1, gap=1, seed=5, valid=False, signature=0)
    t.rom({0: [empty], 1: [t.entry(1, patterns=1, seed=0x7777_0001, last=True)]})
    t.write(st.SEG_EN, 0b01)
    t.write(st.SLICE_PERIOD, 150)
    t.poll(st.EVENT, st.EV_FAIL, st.EV_FAIL, 2_000)
    t.record(seg, st.NOT_RUN, 0, 0)
    t.check_record(seg)
    t.cover_outcome("slice", st.NOT_RUN)
    t.outputs(err=1, fence=1)
    t.write(st.ERR, 0x3)
    t.write(st.EVENT, 0xFF)
    t.poll(st.EVENT, st.EV_FAIL, st.EV_FAIL, 2_000)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(20)
    t.record(seg, st.NOT_RUN, 0, 0)
    t.check_record(seg)
    t.read(st.SEG_STATUS(seg), 0, 0xF00)
    t.read(st.DEFER_CNT, 0)
    t.read(st.EVENT, st.EV_FAIL, st.EV_FAIL | st.EV_SLICE_DONE | st.EV_DEFER)
    t.tests(0)

    # POST over an empty list and a list that ends in an illegal entry
    t.rom({0: [empty], 1: [t.entry(1, patterns=1, seed=0x7777_0002),
                           lm.Entry(patterns=1, div=3, gap=1, seed=9, signature=0)]})
    t.post()
