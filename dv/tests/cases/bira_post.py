import cmb_model as cm
from cmb_model import Repair


def build(t):
    hist_w = t.cfg.hist_width
    hash_, huff = t.cfg.first("hash"), t.cfg.first("huff")

    # row 100 fails in two columns, beyond what the spare column covers
    t.stuck(0, 100, 3, 1)
    t.stuck(0, 100, 40, 0)

    # three scattered cells give nine records that merge into three entries
    for row, col in ((10, 5), (700, 40), (1500, 66)):
        t.stuck(1, row, col, 1)

    # a fail in a fuse-remapped row: its spare row is bad, the entry moves
    t.fuse(2, Repair(1, 200, 0, 0, 0, 0).word())
    t.stuck(2, 200, 11, 1)
    t.spare_defect(2, 0, 9, 1)

    # a fail in the spare column with a fuse column entry
    t.fuse(3, Repair(0, 0, 0, 0, 1, 5).word())
    t.stuck(3, 300, hist_w, 1)

    # nine distinct entries overflow the store
    for i in range(9):
        t.stuck(4, 20 + 200 * i, 2 + 7 * i, 1)

    # three must-repair rows
    for row in (50, 60, 70):
        t.stuck(5, row, 1, 1)
        t.stuck(5, row, 2, 1)

    # a must-repair column and one more cell
    for row in (5, 6, 7):
        t.stuck(6, row, 17, 0)
    t.stuck(6, 900, 30, 1)

    # the spare column without a column entry is not compared in logical space
    t.stuck(8, 10, hist_w, 1)

    # both spare rows taken by the fuses, two new rows
    t.fuse(9, Repair(1, 10, 1, 20, 0, 0).word())
    t.stuck(9, 30, 4, 1)
    t.stuck(9, 40, 8, 1)

    # a multi-bit fail in a must-repair column needs its row
    for row in (100, 200, 300):
        t.stuck(10, row, 6, 1)
    t.stuck(10, 400, 6, 1)
    t.stuck(10, 400, 50, 1)

    # a cell of the column the fuse entry replaced
    t.fuse(11, Repair(0, 0, 0, 0, 1, 12).word())
    t.stuck(11, 77, 12, 0)

    # two cells of one hash column: one new column beats two rows
    t.stuck(hash_, 3, 20, 1)
    t.stuck(hash_, 900, 20, 1)

    # a multi-bit Huffman word, and a fuse row with a new fail in the spare column
    t.stuck(huff, 17, 0, 1)
    t.stuck(huff, 17, 35, 1)
    t.fuse(huff + 1, Repair(0, 0, 1, 400, 1, 36).word())
    t.stuck(huff + 1, 401, 36, 0)
    t.stuck(huff + 1, 401, 2, 0)

    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot()
    t.idle(64)
    t.check_analysis()

    # unrepairable macros 4, 5 and 9 fence streams 2 and 4
    t.fence_check()
    t.read(cm.EVENT)
    t.eng_read(4, 100)
    t.eng_read(8, 100)
    t.read(cm.PROTO_ERR)
