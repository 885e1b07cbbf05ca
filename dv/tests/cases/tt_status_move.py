import cmb_model as cm

PASS_CYCLES = 6 * 128


def build(t):
    t.start(post_en=0)
    t.write(cm.ECC_THRESH, 3)
    t.tt_start(0, 127)

    # moves of the sweep from macro to macro, and to triggered macros between them
    t.emit("ttmoves", 20 * PASS_CYCLES, 0)
    t.ecc_ce_together((2, 7, 14), 3, gap=2)
    t.emit("ttmoves", 20 * PASS_CYCLES, 0)
    t.ecc_ue(10)
    t.ecc_ue(4)
    t.emit("ttmoves", 20 * PASS_CYCLES, 0)
    t.tt_stop()
    t.check_regs([cm.STATUS, cm.ECC_CNT0 + 4 * 2])
    t.read_field(cm.EVENT, 7, 1, 0, 0)
