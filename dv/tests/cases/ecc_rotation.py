import cmb_model as cm

# a macro counts as under test from this word of its pass on
MIN_WORD = 16
PASS_CYCLES = 6 * 2048


def build(t):
    first, together, below = 10, (2, 7, 14), 5
    t.start(post_en=0)
    t.write(cm.ECC_THRESH, 3)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.tt_start(0, 2047)

    # an uncorrectable event on macro 10 takes the tester there from the sweep
    t.ecc_ue(first)
    t.emit("ttorder", MIN_WORD, 2000, 1, first)

    # three macros reach the threshold in the same cycle while macro 10 is under
    # test, and a fourth stays below it
    hits = t.ecc_ce_together(together, 3, gap=2)
    t.ecc_ce(below, 2)
    t.check_regs([cm.ECC_CNT0 + 4 * m for m in together + (below,)] + [cm.EVENT])

    # served in rotation from the macro after 10, then the sweep goes on
    order = t.model.trigger_order(first, hits)
    after = (order[-1] + 1) % t.cfg.num_hist
    t.note("trigger order " + " ".join(str(m) for m in order))
    t.emit("ttorder", MIN_WORD, (len(order) + 2) * PASS_CYCLES, len(order) + 2, first, *order,
           after)
    t.tt_stop()
    for m in (first,) + together:
        t.read_field(cm.TT_COUNT0 + 4 * m, 0, 16, 1, 0xFFFF)
    t.read_field(cm.TT_COUNT0 + 4 * below, 0, 16, 0, 0)
    t.read_field(cm.EVENT, 7, 1, 0, 0)
    t.check_regs([cm.ECC_CNT0 + 4 * below, cm.STATUS])
