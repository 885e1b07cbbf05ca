import cmb_model as cm


def build(t):
    t.start(post_en=0)
    t.tap_setup(True, True, False)
    t.straps(post_en=1, budget=8)
    t.start_at_release()
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL])
    t.tap_status()
    t.tap_access(cm.ID)
    t.run([0, 16, 20], lo=0, hi=7)
