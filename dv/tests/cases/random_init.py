import cmb_model as cm
from cmb_model import Repair

RANDOM_INIT = True
SEED = 7


def build(t):
    t.fuse(4, Repair(1, 33, 0, 0, 1, 17).word())
    t.stuck(4, 33, 2, 1)
    t.start(post_en=0)
    t.check_regs([cm.ID, cm.CTRL, cm.STATUS, cm.EVENT, cm.RUN_FAILS, cm.CAP_INFO,
                  cm.MACRO_FAIL, cm.PROTO_ERR, cm.FUSE_ERR, cm.REPAIR0 + 16, cm.ADDR_LO,
                  cm.ADDR_HI])
    t.tap_trst()
    t.tap_idcode()
    t.run([4, 16, 20], lo=30, hi=40)
    t.tap_diag()
