import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_model as cm  # noqa: E402
from cmb_model import Cfg, Macro, Model, Repair  # noqa: E402

# one macro of each class, 4 rows of 4 bits
TINY = Cfg(1, 1, 1, 4, 4, 4, 4, 4, 4, 2)


def tiny_run(setup, prog=None, phys=False, stop=False, skip=0, cmp_mask=0):
    model = Model(TINY)
    model.post_en = 0
    model.reset()
    model.boot()
    model.write(cm.CTRL, cm.RELEASE)
    setup(model.macros[0])
    run_cfg = (cm.BUILTIN if prog is None else 0) | (cm.PHYS if phys else 0) \
        | (cm.STOP_ON_FAIL if stop else 0)
    for i, elem in enumerate(prog or []):
        assert model.write(cm.PROG0 + 4 * i, elem.word()) == 0
    for addr, value in ((cm.RUN_CFG, run_cfg), (cm.MASK, 1), (cm.SKIP, skip),
                        (cm.CMP_MASK0, cmp_mask)):
        assert model.write(addr, value) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    return model, model.finish_run()


def fail_list(result):
    return [(f.elem, f.opi, f.row, f.col, f.multi) for f in result.fails]


def test_march_cm_words():
    assert [e.word() for e in cm.MARCH_CM] == [0x8, 0x112, 0x92, 0x113, 0x93, 0x2000]
    assert cm.prog_ops(cm.MARCH_CM) == 10
    elem = cm.Elem.from_word(0x113)
    assert elem.down and elem.ops == ((False, 0), (True, 1))


def test_backgrounds():
    assert cm.test_word(cm.BG_SOLID, 1, 0, 4) == 0b1111
    assert cm.test_word(cm.BG_CHECKER, 0, 0, 4) == 0b1010
    assert cm.test_word(cm.BG_CHECKER, 0, 1, 4) == 0b0101
    assert cm.test_word(cm.BG_ROW, 0, 3, 4) == 0b1111
    assert cm.test_word(cm.BG_COL, 1, 2, 5) == 0b10101


def test_column_shift():
    macro = Macro(0, 4, 8)
    assert macro.shift(0x80) == 0x180
    macro.repair = Repair(col_valid=1, col=3)
    assert macro.shift(0xAA) == 0x15A
    assert macro.unshift(0x15A) == 0xAA
    macro.repair = Repair(col_valid=1, col=8)
    assert macro.shift(0x80) == 0x180
    assert macro.unshift(0x0FF) == 0xFF


def test_stuck_at():
    model, result = tiny_run(lambda m: m.add_stuck(2, 1, 1))
    assert fail_list(result) == [(1, 0, 2, 1, False), (3, 0, 2, 1, False),
                                 (5, 0, 2, 1, False)]
    assert result.fails[0].seq == 8
    assert model.read(cm.RUN_FAILS).value == 3
    assert model.read(cm.CAP_INFO).value == 1 << 31 | 2 << 12 | 1 << 5
    assert model.read(cm.CAP_READ0).value == 0b0010

    # the window's repair ends with a clean retest, whose counts replace the run's
    assert model.read(cm.FAIL_CNT0).value == 0
    assert model.read(cm.MACRO_FAIL).value == 0
    assert model.read(cm.REPAIR0).value == 1 << 31 | 2 << 20
    assert model.read(cm.ORIGIN0).value == cm.OR_ROW0
    assert model.event & cm.EV_REPAIR


def test_stuck_spare_column_only_physical():
    _, result = tiny_run(lambda m: m.add_stuck(0, 4, 1))
    assert not result.fails
    _, result = tiny_run(lambda m: m.add_stuck(0, 4, 1), phys=True)
    assert [(f.row, f.col) for f in result.fails] == [(0, 4)] * 3


def test_transition():
    _, result = tiny_run(lambda m: m.add_transition(1, 0, 1))
    assert fail_list(result) == [(2, 0, 1, 0, False), (4, 0, 1, 0, False)]
    _, result = tiny_run(lambda m: m.add_transition(3, 2, 0))
    assert fail_list(result) == [(3, 0, 3, 2, False), (5, 0, 3, 2, False)]


def test_coupling_within_word():
    # the write of 1111 raises bit 0, which then inverts bit 1 of the same word
    _, result = tiny_run(lambda m: m.add_coupling(0, 0, 0, 1, 0, 0))
    assert fail_list(result) == [(2, 0, 0, 1, False), (4, 0, 0, 1, False)]


def test_coupling_across_words():
    # row 3 falling in element 2 sets bit 2 of row 0, which element 3 reads first
    _, result = tiny_run(lambda m: m.add_coupling(3, 0, 0, 2, 1, 2))
    assert fail_list(result) == [(3, 0, 0, 2, False)]


def test_address_decoder():
    _, result = tiny_run(lambda m: m.add_addr_alias(1, 2))
    assert fail_list(result) == [(1, 0, 2, 0, True), (2, 0, 2, 0, True),
                                 (3, 0, 1, 0, True), (4, 0, 1, 0, True)]


def test_compare_mask_and_column_report():
    _, result = tiny_run(lambda m: m.add_stuck(2, 1, 1), cmp_mask=0b0010)
    assert not result.fails

    def repaired(macro):
        macro.repair = Repair(col_valid=1, col=0)
        macro.add_stuck(2, 2, 1)
    _, result = tiny_run(repaired)
    assert [(f.row, f.col) for f in result.fails] == [(2, 2)] * 3
    assert result.fails[0].read == 0b0010


def test_stop_on_fail():
    model, result = tiny_run(lambda m: m.add_stuck(2, 1, 1), stop=True, skip=1)
    assert result.stopped and result.capture.elem == 3
    assert model.read(cm.RUN_FAILS).value == 2
    assert model.status() & cm.ST_RUN_STOPPED
    count = model.read(cm.FAIL_CNT0)
    assert (count.value, count.high) == (2, 3)
    assert 2 in model.macros[0].unknown
    model, result = tiny_run(lambda m: m.add_stuck(2, 1, 1), stop=True, skip=3)
    assert not result.stopped and result.capture is None
    assert model.read(cm.RUN_FAILS).value == 3
    assert not model.status() & cm.ST_CAP_VALID


def test_fail_order_and_mixed_depth():
    model = Model(cm.CFG_DEFAULT)
    model.post_en = 0
    model.reset()
    model.boot()
    model.macros[20].add_stuck(511, 0, 1)
    model.macros[0].add_stuck(511, 3, 1)
    model.macros[16].add_stuck(700, 3, 1)
    result = model.march([0, 16, 20], cm.MARCH_CM, False, 0, 2047, 0, False, 0, False)
    assert [f.macro for f in result.fails[:3]] == [0, 20, 16]
    assert result.fails[0].seq == result.fails[1].seq
    assert result.ops == 20480


def test_physical_spare_rows():
    model = Model(TINY)
    macro = model.macros[1]
    macro.force_spare(1, 3, 1)
    result = model.march([1], cm.MARCH_CM, True, 0, 4095, 0, False, 0, False)
    assert [(f.row, f.col) for f in result.fails] == [(5, 3)] * 3


def test_fuse_checks():
    accepted, dropped = cm.fuse_check(Repair(1, 600, 1, 3, 1, 37).word(), 0, 512, 36)
    assert dropped and accepted == Repair(0, 0, 1, 3, 0, 0)
    accepted, dropped = cm.fuse_check(Repair(1, 7, 1, 7, 1, 36).word(), 0, 512, 36)
    assert dropped and accepted == Repair(1, 7, 0, 0, 1, 36)
    accepted, dropped = cm.fuse_check(Repair(1, 7, 0, 0, 0, 0).word(), 1, 512, 36)
    assert dropped and accepted == Repair()
    accepted, dropped = cm.fuse_check(Repair(0, 0, 1, 511, 1, 0).word(), 0, 512, 36)
    assert not dropped and accepted.word() == Repair(0, 0, 1, 511, 1, 0).word()


def test_register_rules():
    model = Model(cm.CFG_DEFAULT)
    model.post_en = 1
    model.post_budget = 12
    model.reset()
    assert model.regs[cm.BUDGET] == 8
    assert model.write(cm.PROG0, 1) == 1
    assert model.write(cm.MASK, 1) == 0
    assert model.write(cm.CTRL, cm.START) == 1
    model.boot()
    assert model.write(cm.MASK, 0x1FF) == 1
    assert model.write(cm.BUDGET, 0) == 1
    assert model.write(cm.BUDGET, 9) == 1
    assert model.write(cm.SKIP, 1, strb=0x7) == 1
    assert model.read(0x064).err == 1
    assert model.write(cm.ADDR_LO, 2048) == 0
    assert model.write(cm.CTRL, cm.START | cm.LOCK) == 1
    assert model.read(cm.CTRL).value == 0
    assert model.event & cm.EV_CMD_REJECT


def test_post_waves():
    model = Model(cm.CFG_DEFAULT)
    waves = model.post_waves(3)
    assert len(waves) == 8 and waves[5] == [15, 16, 17]
    assert model.post_cycles(8) == 51200


def test_full_post_speed():
    model = Model(cm.CFG_DEFAULT)
    model.reset()
    start = time.time()
    model.boot()
    assert time.time() - start < 10
    assert model.mem_ready and not model.post_fail
    assert model.event == cm.EV_POST_DONE


def released_model():
    model = Model(cm.CFG_DEFAULT)
    model.post_en = 0
    model.reset()
    model.boot()
    model.write(cm.CTRL, cm.RELEASE)
    return model


def three_must_rows(macro):
    for row in (1, 2, 3):
        macro.add_stuck(row, 0, 1)
        macro.add_stuck(row, 1, 1)


def software_run(model, mask):
    for addr, value in ((cm.RUN_CFG, cm.BUILTIN), (cm.MASK, mask), (cm.ADDR_HI, 7)):
        assert model.write(addr, value) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    model.finish_run()
    model.settled()


def test_history_fence():
    model = released_model()
    three_must_rows(model.macros[5])
    software_run(model, 1 << 5)
    assert model.ana[5] & 3 == cm.VERDICT_UNREPAIRABLE
    assert model.fence == 1 << 2 and model.mce and model.event & cm.EV_FENCE
    assert model.retry_pulses == [0, 0, 1, 0, 0, 0, 0, 0]
    assert model.engine_read(4, 0) == 0 and model.proto_err == 1 << 4
    assert model.engine_read(6, 0) == 0 and model.proto_err == 1 << 4
    software_run(model, 1 << 5)
    assert model.retry_pulses[2] == 1
    assert model.write(cm.MCE, 1) == 0 and not model.mce and model.fence == 1 << 2
    assert model.write(cm.FENCE, 0) == 1
    assert model.write(cm.FENCE_CLR, 1 << 2) == 0 and model.fence == 0
    model.event = 0
    assert model.write(cm.FENCE_SET, 0x81) == 0 and model.fence == 0x81
    assert model.retry_pulses == [0, 0, 1, 0, 0, 0, 0, 0] and not model.event


def test_table_fence():
    model = released_model()
    three_must_rows(model.macros[17])
    model.write(cm.FENCE_SET, 1 << 3)
    software_run(model, 1 << 17)
    assert model.fence == 0xFF and model.table_fence
    assert model.retry_pulses == [1, 1, 1, 0, 1, 1, 1, 1]
    assert model.fenced_macros() == set(range(24))
    model.write(cm.FENCE_CLR, 1 << 6)
    assert model.fence == 0xBF and not model.table_fence
    assert model.fenced_macros() == set(range(24)) - {12, 13} - set(range(16, 24))
    model.reset()
    assert model.fence == 0 and not model.mce and not model.table_fence


def repair_model(post=True):
    model = Model(cm.CFG_DEFAULT)
    model.post_en = int(post)
    model.reset()
    return model


def test_post_repair_of_a_stuck_row():
    model = repair_model()
    model.macros[3].add_stuck(100, 5, 1)
    model.boot()
    assert model.mem_ready and model.post_fail
    assert model.macros[3].repair.word() == 1 << 31 | 100 << 20
    assert model.origin[3] == cm.OR_ROW0
    assert model.ana[3] & 3 == cm.VERDICT_CLEAN
    assert model.fail_cnt[3] == 0 and not model.macro_fail >> 3 & 1
    assert model.event & cm.EV_REPAIR
    # spare rows (20 ops a row pair) and the retest (10 ops a row)
    assert model.repair_cycles == 20 + 10 * 2048 + 2 * cm.REPAIR_STEP


def test_bad_spare_row_moves_the_entry():
    model = repair_model()
    model.macros[0].add_stuck(300, 4, 1)
    model.macros[0].add_stuck(300, 9, 1)
    model.macros[0].force_spare(0, 7, 1)
    model.boot()
    assert model.macros[0].repair.word() == 1 << 19 | 300 << 8
    assert model.origin[0] == cm.OR_ROW1
    assert model.defects[0].row_bad[0] and model.defects[0].row_col[0] == 7
    assert model.repair_log[0][1][0] == "reanalysis 2"


def test_unrepairable_with_both_spare_rows_bad():
    model = repair_model()
    macro = model.macros[17]
    macro.add_stuck(10, 3, 1)
    macro.add_stuck(10, 4, 1)
    # both spare rows are bad in two columns, found by the spare test
    macro.force_spare(0, 1, 1)
    macro.force_spare(1, 2, 1)
    macro.force_spare(0, 5, 1)
    macro.force_spare(1, 6, 1)
    model.boot()
    assert model.origin[17] & cm.OR_UNREPAIRABLE
    assert model.pending_repair[17] is None
    assert model.fence == cm.ALL_STREAMS and model.table_fence and model.mce
    assert model.retry_pulses == [0] * 8


def test_spare_column_defect_takes_a_spare_row():
    model = repair_model()
    macro = model.macros[20]
    for row in (2, 77, 400):
        macro.add_stuck(row, 9, 1)
    # the spare column cell of row 50 is stuck, found by the column test
    macro.add_stuck(50, macro.width, 1)
    model.boot()
    state = macro.repair
    assert (state.col_valid, state.col) == (1, 9)
    assert (state.row0_valid, state.row0, state.row1_valid) == (1, 50, 0)
    assert model.defects[20].col_bad == [1, 0] and model.defects[20].col_row[0] == 50
    assert not model.fence


def test_trigger_order_from_last_served():
    model = released_model()
    assert model.trigger_order(10, (2, 7, 14)) == [14, 2, 7]
    assert model.trigger_order(15, (3, 0)) == [0, 3]
    assert model.trigger_order(4, (4, 9)) == [9, 4]


def test_pending_lines_seed_the_lane():
    model = released_model()
    model.pending_repair[6] = (1 << 31 | 40 << 20)
    lane = model._seeded_lane(6, [], False)
    assert lane.must_rows == {40} and not lane.failed
    lane = model._seeded_lane(6, [], True)
    assert not lane.must_rows


def test_live_stream_dropped_from_a_run():
    model = released_model()
    model.live = 1 << 1
    for addr, value in ((cm.RUN_CFG, cm.BUILTIN), (cm.MASK, 0b1111), (cm.ADDR_HI, 7)):
        assert model.write(addr, value) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    assert model.pending["macros"] == [0, 1]
    assert model.read(cm.DROPPED).value == 0b1100
    model.finish_run()
    model.live = 0b11
    assert model.write(cm.CTRL, cm.START) == 0
    assert model.read(cm.DROPPED).value == 0b1111
    model.finish_run()
    assert model.event & cm.EV_RUN_DONE and not model.run_aborted


def test_request_time_out():
    model = released_model()
    model.qsc_withhold = True
    for addr, value in ((cm.RUN_CFG, cm.BUILTIN), (cm.MASK, 1 << 20)):
        assert model.write(addr, value) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    model.finish_run()
    assert model.run_aborted and model.event & cm.EV_QSC_TIMEOUT
    assert model.run_fails == 0 and model.capture is None


def test_ecc_threshold():
    model = released_model()
    assert sum(model.ecc_event(4) for _ in range(15)) == 0
    assert model.ecc_event(4) and model.ecc_cnt[4] == 0 and model.event & cm.EV_ECC
    assert model.write(cm.ECC_THRESH, 0) == 0
    for _ in range(300):
        assert not model.ecc_event(5)
    assert model.ecc_cnt[5] == 255


def test_repair_write_only_while_waiting():
    model = repair_model(post=False)
    model.boot()
    assert model.write(cm.REPAIR0 + 4 * 2, 1 << 31 | 2047 << 20) == 0
    assert model.origin[2] == cm.OR_ROW0
    assert model.write(cm.REPAIR0 + 4 * 2, 1 << 31 | 2048 << 20 & 0x7FF00000) == 0
    assert model.write(cm.REPAIR0 + 4 * 16, 1 << 31 | 1024 << 20) == 1
    model.write(cm.CTRL, cm.RELEASE)
    assert model.write(cm.REPAIR0, 1 << 7 | 3) == 1


def test_seeded_lane_unrepairable_keeps_the_repair():
    model = released_model()
    model.pending_repair[6] = 1 << 31 | 40 << 20 | 1 << 19 | 41 << 8
    model.origin[6] |= cm.OR_PENDING
    model.macros[6].add_stuck(42, 0, 1)
    model.macros[6].add_stuck(42, 1, 1)
    for addr, value in ((cm.RUN_CFG, cm.BUILTIN), (cm.MASK, 1 << 6), (cm.ADDR_HI, 63)):
        assert model.write(addr, value) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    model.carry_out_all = lambda macros=None: 0
    model.finish_run()
    assert model.ana[6] & 3 == cm.VERDICT_UNREPAIRABLE
    assert model.fence == 0 and not model.mce and model.retry_pulses == [0] * 8
    assert model.pending_repair[6] is not None and model.origin[6] & cm.OR_PENDING
    assert model.reanalyze_first[6]
    model.carry_out(6)
    assert model.repair_log[-1][1][0] == "reanalysis 2"
    assert model.macros[6].repair.word() == 1 << 31 | 42 << 20
    assert model.fence == 0 and not model.origin[6] & cm.OR_UNREPAIRABLE


def test_unrepairable_sets_origin():
    model = released_model()
    three_must_rows(model.macros[5])
    software_run(model, 1 << 5)
    assert model.origin[5] & cm.OR_UNREPAIRABLE and not model.origin_maybe[5]


def test_retest_unrepairable_raises_once():
    # row 4 alone is in the run, the retest after its repair finds three more rows
    model = released_model()
    for row, bit in ((4, 1), (200, 11), (300, 22), (400, 33)):
        model.macros[9].add_stuck(row, bit, 1)
    software_run(model, 1 << 9)
    assert model.fence_raises == 1 and model.retry_pulses[4] == 1
    assert model.fence == 1 << 4 and model.mce
    assert model.origin[9] & cm.OR_UNREPAIRABLE and not model.origin[9] & cm.OR_PENDING


def test_clears_around_a_raise():
    model = released_model()
    three_must_rows(model.macros[5])
    software_run(model, 1 << 5)
    model.clears_around_raise(0, 1, 2, 1 << 2)
    assert model.mce and not model.event & cm.EV_FENCE and not model.fence
    software_run(model, 1 << 5)
    model.clears_around_raise(1, 0, -1, 1 << 2)
    assert not model.mce and model.fence == 1 << 2
    assert model.event & cm.EV_FENCE and model.retry_pulses[2] == 2


def test_threshold_lowered_under_the_count():
    model = released_model()
    for _ in range(5):
        model.ecc_event(20)
    assert model.write(cm.ECC_THRESH, 3) == 0
    assert model.ecc_event(20) and model.ecc_cnt[20] == 0


def test_restore_drops_pending_and_release_waits():
    model = repair_model(post=False)
    model.boot()
    model.pending_repair[2] = 1 << 31 | 7 << 20
    assert model.write(cm.REPAIR0 + 4 * 2, 1 << 31 | 9 << 20) == 0
    assert model.pending_repair[2] is None
    model.macros[4].add_stuck(12, 3, 1)
    for addr, value in ((cm.RUN_CFG, cm.BUILTIN), (cm.MASK, 1 << 4)):
        assert model.write(addr, value) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    assert model.write(cm.REPAIR0 + 4 * 4, 0) == 1
    model.write(cm.CTRL, cm.RELEASE)
    assert not model.mem_ready and model.wait_release
    model.finish_run()
    assert model.mem_ready and not model.wait_release
    assert model.macros[4].repair.word() == 1 << 31 | 12 << 20


def test_ctrl_write_sets_lock():
    model = released_model()
    assert model.write(cm.CTRL, cm.LOCK) == 0
    assert model.write(cm.MASK, 1) == 0
    assert model.write(cm.CTRL, cm.START) == 0
    assert model.read(cm.CTRL).value == 0


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print(f"PASS {name}")
        except AssertionError as error:
            failed += 1
            print(f"FAIL {name}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
