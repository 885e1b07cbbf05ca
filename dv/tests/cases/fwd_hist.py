import cmb_model as cm
from cmb_model import Repair, parse_prog


def words(seed, count, width):
    value = seed
    found = []
    for _ in range(count):
        value = (value * 0x9E3779B97F4A7C15 + 0x632BE59BD9B4E019) & cm.ones(128)
        found.append(value >> 40 & cm.ones(width))
    return found


def build(t):
    hist = 3
    depth = t.cfg.depth(hist)
    width = t.cfg.width(hist)
    row0, row1, plain = 200, 201, 202
    data = words(7, 40, width)
    t.fuse(hist, Repair(1, row0, 1, row1, 0, 0).word())
    t.start(post_en=0, release=False)

    # (w, r) elements on the remapped rows in logical space and on the spare rows
    # in physical space
    t.run([hist], prog="up(w0,r0) up(w1,r1) down(w0,r0,w1,r1) up(r1)", lo=row0 - 1, hi=plain)
    t.run([hist], prog=parse_prog("up(w1,r1,w0,r0) down(w1,r1)", bg=cm.BG_CHECKER),
          lo=row0, hi=row1)
    t.run([hist], prog="up(w0,r0,w1,r1) down(w0,r0) up(r0)", phys=True, lo=depth, hi=depth + 1)
    t.run([hist], prog=parse_prog("down(w1,r1) up(w0,r0,r0)", bg=cm.BG_COL), phys=True,
          lo=depth - 1, hi=depth + 1)

    # the same with a stuck cell in each spare row, compared on every bit
    t.spare_defect(hist, 0, 9, 1)
    t.spare_defect(hist, 1, width, 0)
    t.run([hist], prog="up(w0,r0) down(w1,r1)", stop=True, skip=100, lo=row0, hi=row1)
    t.run([hist], prog="up(w0,r0,w1,r1)", phys=True, lo=depth, hi=depth + 1)
    t.spare_release(hist, 0, 9)
    t.spare_release(hist, 1, width)
    t.release()

    # a write to a remapped row and a read of it in the next cycle
    t.eng_sequence(hist, [("w", row0, data[0]), ("r", row0), ("w", row1, data[1]), ("r", row1)])

    # back-to-back writes and reads over several cycles
    t.eng_sequence(hist, [("w", row0, data[2]), ("w", row0, data[3]), ("r", row0), ("r", row0),
                          ("w", row0, data[4]), ("w", row1, data[5]), ("r", row0), ("r", row1),
                          ("w", row1, data[6]), ("r", row0), ("r", row1), ("w", plain, data[7]),
                          ("r", row1), ("r", plain), ("w", row0, data[8]), None, ("r", row0)])
    t.eng_sequence(hist, [step for i in range(12)
                          for step in (("w", (row0, row1)[i % 2], data[9 + i]),
                                       ("r", (row0, row1)[i % 2]))])

    # a read and a write of one row in one cycle return the old data
    t.eng_sequence(hist, [("w", row0, data[21]), ("rw", row0, data[22]), ("r", row0),
                          ("rw", row0, data[23]), ("rw", row0, data[24]), ("r", row0),
                          ("rw", row1, data[25]), ("r", row1), ("rw", plain, data[26]),
                          ("r", plain)])

    # a stuck cell of spare row 0 is seen through the path of the write before
    t.spare_defect(hist, 0, 9, 1)
    t.spare_defect(hist, 1, width, 0)
    t.eng_sequence(hist, [("w", row0, 0), ("r", row0), None, ("r", row0), ("w", row1, 0),
                          ("r", row1), ("w", row0, cm.ones(width)), ("r", row0),
                          ("rw", row0, 0), ("r", row0)])
    t.eng_read(hist, row0)

    # the released cells work again
    t.spare_release(hist, 0, 9)
    t.spare_release(hist, 1, width)
    t.eng_sequence(hist, [("w", row0, data[30]), ("r", row0), ("w", row1, data[31]),
                          ("r", row1)])
    t.check_regs([cm.PROTO_ERR, cm.EVENT])
