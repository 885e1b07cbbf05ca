import cmb_model as cm
from cmb_model import Repair


def build(t):
    hash_, huff = t.cfg.first("hash"), t.cfg.first("huff")
    t.fuse(2, Repair(1, 50, 0, 0, 0, 0).word())
    t.stuck(0, 10, 3, 1)
    t.stuck(0, 20, 3, 0)
    t.stuck(1, 30, 5, 1)
    t.stuck(1, 30, 6, 1)
    t.stuck(hash_, 12, 60, 1)
    t.stuck(huff, 40, 35, 0)
    t.stuck(huff + 3, 41, 0, 1)
    t.start(post_en=0)
    run = [0, 1, 2, 7, hash_, huff]

    # results cleared at the start and written within 64 cycles of RUN_DONE
    t.configure(run, lo=0, hi=63)
    t.launch()
    t.check_analysis([0, huff])
    t.wait_run()
    t.wait_analysis(run)
    t.check_results()
    t.check_analysis()

    # eight macros: the last lane takes the highest macro
    wide = [0, 1, 2, 7, hash_, huff, huff + 1, huff + 3]
    t.run(wide, lo=0, hi=63)
    t.wait_analysis(wide)
    t.check_analysis(wide)

    # stop-on-fail and physical runs leave the results
    t.run(run, lo=0, hi=63, stop=True, skip=2)
    t.idle(80)
    t.check_analysis(run)
    t.run(run, lo=0, hi=63, phys=True)
    t.idle(80)
    t.check_analysis(run)

    # the compare mask hides the column of macro 0
    t.run([0], lo=0, hi=63, cmp_mask=1 << 3)
    t.wait_analysis([0])
    t.check_analysis([0, 1])

    # an aborted run leaves its macros not analyzed
    t.configure([7, 8], lo=0, hi=2047)
    t.launch()
    t.idle(300)
    t.write(cm.CTRL, cm.ABORT)
    t.wait_idle(200)
    t.check_results()
    t.idle(80)
    t.check_analysis([7, 8, 0])

    # a START right after RUN_DONE waits for the analyzer and runs
    t.configure(run, lo=0, hi=63)
    t.launch()
    t.wait_run()
    t.write(cm.CTRL, cm.START, err=0)
    t.wait_run_polled(extra=64)
    t.wait_analysis(run)
    t.check_results()
    t.check_analysis(run)

    # a spare row fail seen by an analyzed run is kept until rst_ni
    t.spare_defect(2, 0, 9, 1)
    t.run([2], lo=40, hi=60)
    t.wait_analysis([2])
    t.check_analysis([2])
    t.spare_release(2, 0, 9)
    t.stuck(2, 55, 3, 1)
    t.run([2], lo=40, hi=60)
    t.wait_analysis([2])
    t.check_analysis([2])
    t.start(post_en=0)
    t.check_analysis([2])
    t.run([2], lo=40, hi=60)
    t.wait_analysis([2])
    t.check_analysis([2])
