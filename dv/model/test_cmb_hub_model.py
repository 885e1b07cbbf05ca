import copy
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_hub_model as hm  # noqa: E402
from cmb_hub_model import FuseArray, Hub, Record  # noqa: E402

DEFAULT = hm.CONFIGS["default"]
SMALL = hm.CONFIGS["small"]


# crc by long division over GF(2): (init * x^56 + message * x^8) mod (x^8 + x^2 + x + 1)
def crc_by_division(message, width, init=0xFF):
    dividend = init << width ^ message << 8
    divisor = 0x107
    while dividend.bit_length() > 8:
        dividend ^= divisor << dividend.bit_length() - 9
    return dividend


def hub_with(cfg, image, **fuse_options):
    fuse = FuseArray(cfg, image)
    for name, value in fuse_options.items():
        setattr(fuse, name, value)
    return Hub(cfg, fuse)


def test_configs_match_spec():
    assert (DEFAULT.neng, DEFAULT.nchild, DEFAULT.fuse_words) == (8, 3, 256)
    assert (SMALL.neng, SMALL.nchild, SMALL.fuse_words) == (2, 1, 16)
    assert DEFAULT.nport == 19 and DEFAULT.nword == 192 and DEFAULT.fuse_addr_w == 8
    assert SMALL.nport == 5 and SMALL.nword == 48 and SMALL.fuse_addr_w == 4
    assert DEFAULT.idcode == SMALL.idcode == 0x1CB2_0001


def test_crc_steps_by_hand():
    # one bit into 8'hFF: feedback 1 shifts in the polynomial, feedback 0 does not
    assert hm.crc8_bits(0, 1) == 0xF9
    assert hm.crc8_bits(1, 1) == 0xFE
    assert hm.crc8_bits(0b00, 2) == 0xF5
    assert hm.crc8_bits(0, 8, crc=0x80) == hm.CRC8_TABLE[0x80] == 0x89


def test_crc_catalog_check_value():
    # CRC-8/SMBUS is the same polynomial from a zero start
    assert hm.crc8_bytes(b"123456789", crc=0) == 0xF4
    assert hm.crc8_bits(int.from_bytes(b"123456789", "big"), 72, crc=0) == 0xF4


def test_crc_bitwise_table_and_division_agree():
    rng = random.Random(7)
    for _ in range(2000):
        engine = rng.randrange(8)
        macro = rng.randrange(32)
        word = rng.getrandbits(32)
        table = hm.record_crc(engine, macro, word)
        assert table == hm.record_crc_bitwise(engine, macro, word)
        message = (engine << 13 | macro << 8) >> 8 << 32 | word
        assert table == crc_by_division(message, 56)


def test_crc_ignores_marker_and_void():
    header = 0x0000_89B4
    for marker in (0, hm.VOID, hm.MARKER, hm.MARKER | hm.VOID):
        assert hm.crc_message(header | marker, 5) == hm.crc_message(header, 5)


def test_crc_blind_word_by_hand():
    # x^31 + x^25 + x^24 + x^23 is x^23 times the polynomial
    assert 0x8380_0000 == 0x107 << 23
    for engine in range(8):
        for macro in range(24):
            assert hm.record_crc(engine, macro, 0x8380_0000) == hm.record_crc(engine, macro, 0)
            assert hm.record_crc(engine, macro, 0x107) == hm.record_crc(engine, macro, 0)
            assert hm.record_crc(engine, macro, 0x8000_0000) != hm.record_crc(engine, macro, 0)


def test_record_encode_by_hand():
    record = Record(4, 9, 0x1234_5678)
    crc = crc_by_division((4 << 13 | 9 << 8) >> 8 << 32 | 0x1234_5678, 56)
    assert record.header() == 0xC000_0000 | 0x8000 | 0x0900 | crc
    assert record.body() == 0x0000_8900 | crc
    assert record.words() == [record.header(), 0x1234_5678]
    again = Record.decode(*record.words())
    assert again == record and again.crc_ok()
    assert Record(4, 9, 0x1234_5678, marker=0).header() == record.body()
    assert Record(0, 0, 0, void=True).header() & hm.VOID


def test_classify_rules():
    cfg = SMALL
    good = Record(1, 23, 0xABCD_0000)
    header, word = good.words()
    assert hm.classify(cfg, 0, False, 0, False) == hm.BLANK
    assert hm.classify(cfg, header, False, word, False) == hm.VALID
    assert hm.classify(cfg, Record(0, 3, 0).header(), False, 0, False) == hm.VALID
    assert hm.classify(cfg, header | hm.VOID, False, word, False) == hm.VOIDED
    assert hm.classify(cfg, hm.VOID, False, 0, True) == hm.VOIDED
    assert hm.classify(cfg, hm.VOID, True, 0, False) == hm.BAD
    assert hm.classify(cfg, 0, True, 0, False) == hm.BAD
    assert hm.classify(cfg, 0, False, 0, True) == hm.BAD
    assert hm.classify(cfg, header, True, word, False) == hm.BAD
    assert hm.classify(cfg, header, False, word, True) == hm.BAD
    assert hm.classify(cfg, 0, False, word, False) == hm.BAD
    assert hm.classify(cfg, header ^ 1, False, word, False) == hm.BAD
    assert hm.classify(cfg, header, False, word ^ 1 << 31, False) == hm.BAD
    for marker in (0, 1, 2):
        assert hm.classify(cfg, Record(1, 3, 7, marker=marker).header(), False, 7,
                           False) == hm.BAD
    reserved = Record(1, 3, 7, reserved=1)
    assert reserved.crc_ok() and hm.classify(cfg, *_flat(reserved)) == hm.BAD
    assert hm.classify(cfg, *_flat(Record(2, 3, 7))) == hm.BAD
    assert hm.classify(DEFAULT, *_flat(Record(2, 3, 7))) == hm.VALID
    assert hm.classify(cfg, *_flat(Record(1, 24, 7))) == hm.BAD
    assert hm.classify(cfg, *_flat(Record(1, 31, 7))) == hm.BAD


def _flat(record):
    header, word = record.words()
    return header, False, word, False


def test_load_later_record_wins():
    records = [Record(0, 5, 0x1111_0000), Record(1, 2, 0x2222_0000), Record(0, 5, 0x3333_0000)]
    hub = hub_with(SMALL, hm.image_of(SMALL, records))
    assert hub.store[5] == 0x3333_0000 and hub.store[24 + 2] == 0x2222_0000
    assert sum(1 for word in hub.store if word) == 2
    assert hub.fuse_next == 6 and hub.load_err_cnt == 0
    assert hub.event == hm.EV_LOAD_DONE and hub.ready
    assert not any(hub.dirty) and not any(hub.held)


def test_load_counts_bad_and_skips_void():
    cfg = SMALL
    image = hm.image_of(cfg, [Record(0, 1, 0x10), Record(0, 1, 0x20, void=True),
                              Record(1, 1, 0x30, marker=2), (0, 0x5), Record(0, 2, 0x40)])
    hub = hub_with(cfg, image)
    assert hub.store[1] == 0x10 and hub.store[2] == 0x40 and hub.store[25] == 0
    assert hub.load_err_cnt == 2 and hub.fuse_next == 10
    assert hub.event == hm.EV_LOAD_DONE | hm.EV_LOAD_ERR


def test_fuse_next_after_last_non_blank():
    cfg = SMALL
    assert Hub(cfg).fuse_next == 0
    image = [0] * 16
    image[9] = 1
    hub = hub_with(cfg, image)
    assert hub.fuse_next == 10 and hub.load_err_cnt == 1
    image = [0] * 16
    image[14] = hm.VOID
    assert hub_with(cfg, image).fuse_next == 16
    image = hm.image_of(cfg, [Record(0, 0, 1)])
    hub = hub_with(cfg, image, read_errors=[[12, 1]])
    assert hub.fuse_next == 14 and hub.load_err_cnt == 1 and hub.store[0] == 1


def test_load_err_cnt_saturates():
    # no configuration has 256 pairs, so a wider array stands in
    wide = hm.Config(8, 3, 1024)
    hub = hub_with(wide, [0, 1] * 512)
    assert hub.load_err_cnt == 255 and hub.fuse_next == 1024
    assert hub_with(DEFAULT, [0, 1] * 128).load_err_cnt == 128


def test_load_clears_store_and_flags():
    hub = hub_with(SMALL, hm.image_of(SMALL, [Record(0, 0, 0xF0)]))
    hub.window_write(0, 0, 0x55)
    hub.window_write(0, 1, 0x66)
    hub.corrupt(1, 1, data_flip=1)
    assert hub.dirty[0] and hub.held[1]
    hub.reload()
    assert hub.store[0] == 0xF0 and hub.store[1] == 0 and not hub.parity_error(25)
    assert not any(hub.dirty) and not any(hub.held)


def test_read_error_lists():
    fuse = FuseArray(SMALL, list(range(16)))
    fuse.read_errors = [[3, 2]]
    fuse.read_error_at = {0}
    assert fuse.read(5) == (5, True)
    assert fuse.read(3) == (3, True)
    assert fuse.read(3) == (3, True)
    assert fuse.read(3) == (3, False)
    assert fuse.read(4) == (4, False)


def test_fuse_array_programs_by_or():
    fuse = FuseArray(SMALL)
    fuse.unblowable = {2: 0x0000_0100}
    fuse.extra = {3: 0x8000_0000}
    assert not fuse.program(2, 0x0000_0301)
    assert fuse.words[2] == 0x0000_0201
    fuse.program(2, 0x10)
    assert fuse.words[2] == 0x0000_0211
    fuse.program(3, 1)
    assert fuse.words[3] == 0x8000_0001
    fuse.program(6, 0)
    fuse.extra[6] = 0x4
    fuse.program(6, 0)
    assert fuse.words[6] == 0x4
    fuse.program_errors = [[4, 1]]
    assert fuse.program(4, 6) and fuse.words[4] == 6
    fuse.blow_on_error = False
    fuse.program_error_at = {fuse.programs}
    assert fuse.program(5, 6) and fuse.words[5] == 0


def test_fuse_array_freeze():
    fuse = FuseArray(SMALL)
    fuse.freeze_after = 2
    for address in range(4):
        fuse.program(address, 0x11)
    assert fuse.words[:4] == [0x11, 0x11, 0, 0] and fuse.programs == 4


def test_frozen_program_then_power_loss():
    # a power loss after the body keeps the earlier record; the hub goes on against
    # a frozen array and fails twice, and the next load finds the body as one bad pair
    cfg = SMALL
    hub = dirty_hub(cfg, hm.image_of(cfg, [Record(1, 7, 0x4000_0000)]), {(1, 7): 0x8380_0000})
    hub.fuse.freeze_after = 2
    result = hub.program()
    assert result.failed == [(1, 7)] and hub.hub_err
    hub.power_on()
    assert hub.store[MACRO_17] == 0x4000_0000 and hub.load_err_cnt == 1 and hub.fuse_next == 4
    assert hub.fuse.words[2:4] == [Record(1, 7, 0x8380_0000).body(), 0x8380_0000]


def test_engine_load_takes_the_store():
    cfg = SMALL
    hub = hub_with(cfg, hm.image_of(cfg, [Record(1, 2, 0x99)]))
    hub.window_write(1, 3, 0x55)
    hub.corrupt(1, 4, data_flip=1)
    hub.engine_load(1)
    assert hub.engines[1].repair[2:5] == [0x99, 0x55, 0]
    assert hub.read(hm.HELD(1)) == (1 << 4, False)


def dirty_hub(cfg, image, changes, **fuse_options):
    hub = hub_with(cfg, image, **fuse_options)
    for (engine, macro), word in changes.items():
        hub.window_write(engine, macro, word)
    return hub


def test_program_steps_by_hand():
    cfg = SMALL
    hub = dirty_hub(cfg, hm.image_of(cfg, [Record(0, 0, 0x1)]), {(1, 4): 0x8000_1234})
    result = hub.program()
    body = Record(1, 4, 0x8000_1234).body()
    header = body | 0xC000_0000
    expected = [("rd", 2, 0, False), ("rd", 3, 0, False), ("pg", 3, 0x8000_1234, False),
                ("pg", 2, body, False), ("rd", 3, 0x8000_1234, False), ("rd", 2, body, False),
                ("pg", 2, 0xC000_0000, False), ("rd", 2, header, False)]
    assert result.ops == expected
    assert [op[:3] if op[0] == "pg" else op[:2] for op in expected] == \
        hub.program_steps(1, 4, 0x8000_1234, 2)
    assert result.records == [(2, 1, 4, 0x8000_1234)]
    assert hub.fuse.words[2:4] == [header, 0x8000_1234]
    assert hub.fuse_next == 4 and not any(hub.dirty)
    assert hub.event & hm.EV_PROG_DONE and not hub.event & hm.EV_PROG_FAIL
    assert hub.held[28]


def test_program_store_order_and_reload():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(1, 0): 7, (0, 23): 8, (0, 2): 9})
    result = hub.program()
    assert [record[1:] for record in result.records] == [(0, 2, 9), (0, 23, 8), (1, 0, 7)]
    assert hub.fuse.words[:6] == [word for record in (Record(0, 2, 9), Record(0, 23, 8),
                                                      Record(1, 0, 7)) for word in record.words()]
    before = list(hub.store)
    hub.reload()
    assert hub.store == before and hub.fuse_next == 6


def test_program_passes_over_used_pairs():
    cfg = SMALL
    image = [0] * 16
    image[3] = 0x40
    hub = dirty_hub(cfg, image, {(0, 1): 5})
    hub.fuse.read_errors = [[4, 1]]
    hub.fuse_next = 2
    result = hub.program()
    assert result.passed_over == [2, 4]
    assert result.records == [(6, 0, 1, 5)]
    assert hub.fuse_next == 8
    assert hub.fuse.words[4:6] == [0, 0]


def test_program_unblown_bit_voids_and_retries():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(0, 3): 0x0000_00FF}, unblowable={1: 0x1})
    result = hub.program()
    assert result.voided == [0] and result.records == [(2, 0, 3, 0xFF)]
    failed = [op for op in result.ops if op[1] in (0, 1)]
    body = Record(0, 3, 0xFF).body()
    assert failed == [("rd", 0, 0, False), ("rd", 1, 0, False), ("pg", 1, 0xFF, False),
                      ("pg", 0, body, False), ("rd", 1, 0xFE, False), ("pg", 0, hm.VOID, False)]
    assert hub.fuse.words[0] == body | hm.VOID
    assert hub.fuse_next == 4 and not hub.dirty[3]
    assert hub.event & hm.EV_PROG_DONE and not hub.event & hm.EV_PROG_FAIL
    hub.reload()
    assert hub.store[3] == 0xFF and hub.load_err_cnt == 0


def test_program_second_failure():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(0, 3): 0xF0, (1, 1): 0xF1},
                    unblowable={1: 0x10, 3: 0x10})
    result = hub.program()
    assert result.voided == [0, 2] and result.failed == [(0, 3)] and not result.records
    assert hub.dirty[3] and hub.dirty[25] and hub.fuse_next == 4
    assert hub.hub_err and hub.event & hm.EV_PROG_FAIL and hub.event & hm.EV_PROG_DONE
    assert hub.fuse.words[4:] == [0] * 12
    hub.reload()
    assert hub.fuse_next == 4 and hub.load_err_cnt == 0 and hub.store[3] == 0


def test_program_marker_extra_bit_fails_read_back():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(0, 0): 0x10}, extra={0: 0x0001_0000})
    result = hub.program()
    # the extra bit blows with the body already, so step 5 fails
    assert result.voided == [0] and result.records == [(2, 0, 0, 0x10)]
    assert [op for op in result.ops if op[1] == 0][-1] == ("pg", 0, hm.VOID, False)


def test_program_error_fails_at_once():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(0, 0): 0x10}, program_errors=[[1, 1]])
    result = hub.program()
    assert result.ops[:4] == [("rd", 0, 0, False), ("rd", 1, 0, False), ("pg", 1, 0x10, True),
                              ("pg", 0, hm.VOID, False)]
    assert result.records == [(2, 0, 0, 0x10)] and hub.fuse.words[0] == hm.VOID
    hub = dirty_hub(cfg, [0] * 16, {(0, 0): 0x10}, program_error_at={2})
    result = hub.program()
    assert result.ops[6] == ("pg", 0, hm.MARKER, True)
    assert result.ops[7] == ("pg", 0, hm.VOID, False) and result.voided == [0]


def test_program_read_back_error_fails():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(0, 0): 0x10})
    hub.fuse.read_error_at = {hub.fuse.reads + 3}
    result = hub.program()
    assert result.ops[5] == ("rd", 0, Record(0, 0, 0x10).body(), True)
    assert result.ops[6] == ("pg", 0, hm.VOID, False)
    assert result.records == [(2, 0, 0, 0x10)]


def test_fuse_full():
    cfg = SMALL
    image = hm.image_of(cfg, [Record(0, m, m + 1) for m in range(7)])
    hub = dirty_hub(cfg, image, {(0, 10): 1, (0, 11): 2})
    result = hub.program()
    assert result.records == [(14, 0, 10, 1)] and result.full
    assert hub.event & hm.EV_FUSE_FULL and hub.event & hm.EV_PROG_DONE
    assert not hub.hub_err and hub.dirty[11] and hub.fuse_next == 16
    assert hub.program().ops == [] and hub.fuse_next == 16


def test_fuse_full_on_retry():
    cfg = SMALL
    image = hm.image_of(cfg, [Record(0, m, m + 1) for m in range(7)])
    hub = dirty_hub(cfg, image, {(0, 10): 1}, unblowable={15: 1})
    result = hub.program()
    assert result.voided == [14] and result.full and not result.failed
    assert hub.dirty[10] and hub.event & hm.EV_FUSE_FULL and not hub.hub_err


def test_program_passes_a_parity_error_by():
    hub = dirty_hub(SMALL, [0] * 16, {(0, 1): 5, (0, 2): 6})
    hub.corrupt(0, 1, data_flip=1)
    hub.event = 0
    result = hub.program()
    assert result.corrupted == [(0, 1)] and result.records == [(0, 0, 2, 6)]
    assert hub.dirty[1] and not hub.dirty[2] and hub.hub_err
    assert hub.event == hm.EV_PARITY_ERR | hm.EV_PROG_DONE


def test_program_with_nothing_dirty():
    hub = Hub(SMALL)
    hub.event = 0
    assert hub.program().ops == [] and hub.event == hm.EV_PROG_DONE


def test_program_abort_after_record():
    cfg = SMALL
    hub = dirty_hub(cfg, [0] * 16, {(0, 1): 1, (0, 2): 2, (1, 3): 3}, unblowable={1: 1})
    result = hub.program(abort_after=1)
    assert result.aborted and result.voided == [0] and result.records == [(2, 0, 1, 1)]
    assert hub.dirty[2] and hub.dirty[27] and hub.fuse_next == 4
    assert hub.event & hm.EV_PROG_DONE


def cut_loads(records, word, neng=2):
    """Store word (1, 7) and the pair class after cutting a record of word after each op."""
    cfg = SMALL
    hub = dirty_hub(cfg, hm.image_of(cfg, records), {(1, 7): word})
    whole = copy.deepcopy(hub).program()
    outcomes = []
    for cut in range(len(whole.ops) + 1):
        trial = copy.deepcopy(hub)
        trial.program(cut_after=cut)
        loaded = Hub(cfg, FuseArray(cfg, trial.fuse.words))
        address = 2 * len(records)
        pair = hm.classify(cfg, trial.fuse.words[address], False,
                           trial.fuse.words[address + 1], False)
        outcomes.append((loaded.store[MACRO_17], pair, loaded.load_err_cnt, loaded.fuse_next))
    return outcomes


MACRO_17 = 24 + 7


def test_cut_record_never_replaces_earlier():
    earlier = Record(1, 7, 0x4000_0000)
    outcomes = cut_loads([earlier], 0x8380_0000)
    assert len(outcomes) == 9
    # rd rd | pg word | pg body | rd rd | pg marker | rd
    assert outcomes[0] == outcomes[1] == outcomes[2] == (0x4000_0000, hm.BLANK, 0, 2)
    assert outcomes[3] == (0x4000_0000, hm.BAD, 1, 4)
    for cut in (4, 5, 6):
        assert outcomes[cut] == (0x4000_0000, hm.BAD, 1, 4)
    assert outcomes[7] == outcomes[8] == (0x8380_0000, hm.VALID, 0, 4)


def test_cut_body_of_blind_word_has_zero_crc_match():
    # the cut image of step 4 would pass the crc if the marker were not checked
    record = Record(1, 7, 0x8380_0000)
    assert record.crc == Record(1, 7, 0).crc
    assert hm.classify(SMALL, record.body(), False, 0x8380_0000, False) == hm.BAD
    assert hm.classify(SMALL, record.body(), False, 0, False) == hm.BAD


def test_cut_voided_record_loads_void():
    cfg = SMALL
    hub = dirty_hub(cfg, hm.image_of(cfg, [Record(1, 7, 0x4000_0000)]), {(1, 7): 0x8380_0000},
                    unblowable={3: 0x8000_0000})
    whole = copy.deepcopy(hub).program()
    void_op = whole.ops.index(("pg", 2, hm.VOID, False))
    marker_op = whole.ops.index(("pg", 4, hm.MARKER, False))
    for cut in range(len(whole.ops) + 1):
        trial = copy.deepcopy(hub)
        trial.program(cut_after=cut)
        loaded = Hub(cfg, FuseArray(cfg, trial.fuse.words))
        expected = 0x8380_0000 if cut > marker_op else 0x4000_0000
        assert loaded.store[MACRO_17] == expected, cut
        if cut > void_op:
            assert hm.classify(
                cfg, trial.fuse.words[2], False, trial.fuse.words[3], False) == hm.VOIDED


def test_cut_pair_matches_program():
    cfg = SMALL
    record = Record(1, 7, 0x8380_0000)
    for cut in range(9):
        hub = dirty_hub(cfg, [0] * 16, {(1, 7): record.word})
        hub.program(cut_after=cut)
        assert tuple(hub.fuse.words[:2]) == hm.cut_pair(record, cut), cut


def test_random_pairs_classify_as_drawn():
    rng = random.Random(11)
    for cfg in (SMALL, DEFAULT):
        for kind, expected in (("valid", hm.VALID), ("void", hm.VOIDED), ("bad", hm.BAD)):
            for _ in range(300):
                header, word = hm.random_pair(cfg, rng, kind)
                assert hm.classify(cfg, header, False, word, False) == expected, kind
        for _ in range(300):
            header, word = hm.random_pair(cfg, rng, "cut")
            assert hm.classify(cfg, header, False, word, False) in (hm.BAD, hm.BLANK)
    for word in hm.BLIND_WORDS:
        assert hm.record_crc(3, 3, word) == hm.record_crc(3, 3, 0)


def test_read_error_after_last_record():
    # the pair after the last record reads with an error in one load, not the next
    cfg = SMALL
    image = hm.image_of(cfg, [Record(0, 4, 0x100)])
    hub = hub_with(cfg, image, read_errors=[[2, 1]])
    assert hub.fuse_next == 4 and hub.load_err_cnt == 1
    hub.window_write(0, 4, 0x200)
    hub.program()
    assert hub.fuse.words[4:6] == Record(0, 4, 0x200).words()
    assert hub.reload().classes[:3] == [hm.VALID, hm.BLANK, hm.VALID]
    assert hub.store[4] == 0x200 and hub.fuse_next == 6
    hub.window_write(0, 4, 0x300)
    hub.program()
    assert hub.fuse.words[6:8] == Record(0, 4, 0x300).words()
    for errors in ([], [[2, 1]], [[3, 1]], [[4, 1]]):
        hub.fuse.read_errors = errors
        hub.reload()
        assert hub.store[4] == 0x300
    hub.fuse.read_errors = []
    hub.reload()
    assert hub.fuse_next == 8


def test_serve_answers_and_held():
    cfg = SMALL
    hub = hub_with(cfg, hm.image_of(cfg, [Record(1, 9, 0xCAFE_0000)]))
    assert hub.serve(1, 9) == (0xCAFE_0000, False)
    assert hub.serve(0, 9) == (0, False)
    assert hub.serve(1, 24) == (0, True) and hub.serve(0, 31) == (0, True)
    assert hub.event == hm.EV_LOAD_DONE and not any(hub.held)
    hub.window_write(1, 9, 0xCAFE_0000)
    assert hub.held[33] and not hub.dirty[33]
    assert hub.serve(1, 9) == (0xCAFE_0000, False) and not hub.held[33]


def test_parity_error_answer():
    cfg = DEFAULT
    hub = hub_with(cfg, hm.image_of(cfg, [Record(4, 9, 0x0123_4567)]))
    hub.corrupt(4, 9, data_flip=1 << 20)
    assert hub.serve(4, 9) == (0, True)
    assert hub.held[4 * 24 + 9] and hub.hub_err and hub.event & hm.EV_PARITY_ERR
    assert hub.read(hm.STATUS)[0] & hm.ST_HUB_ERR
    hub.corrupt(4, 9, data_flip=1 << 20)
    hub.corrupt(4, 9, parity_flip=2)
    assert hub.serve(4, 9) == (0, True)
    # two flips in one half escape the parity
    hub.corrupt(4, 9, parity_flip=2, data_flip=3)
    assert hub.serve(4, 9) == (0x0123_4564, False) and not hub.held[4 * 24 + 9]


def test_soft_error_then_collect_and_program():
    cfg = DEFAULT
    hub = hub_with(cfg, hm.image_of(cfg, [Record(4, 9, 0x0123_4567)]))
    hub.corrupt(4, 9, data_flip=1)
    assert hub.serve(4, 9) == (0, True)
    # the engine dropped the word, so its repair state is zero
    hub.engines[4].repair[9] = 0
    hub.engines[4].repair[10] = 0x0000_0085
    hub.engines[4].origin[10] = 0b100
    hub.collect()
    assert not hub.dirty[4 * 24 + 9] and hub.dirty[4 * 24 + 10]
    result = hub.program()
    assert [record[1:3] for record in result.records] == [(4, 10)]
    hub.reload()
    assert hub.store[4 * 24 + 9] == 0x0123_4567 and not hub.parity_error(4 * 24 + 9)


def test_restored_image_survives_periodic_collect():
    cfg = SMALL
    hub = Hub(cfg)
    image = {(e, m): 0x1000 * e + m + 1 for e in range(2) for m in range(24)}
    for (engine, macro), word in image.items():
        assert hub.write(hm.STORE(engine, macro), word) is False
    result = hub.collect(periodic=True)
    assert result.written == [] and hub.event & hm.EV_COLLECT_DONE
    assert all(hub.store[24 * e + m] == word for (e, m), word in image.items())
    for m in range(24):
        hub.serve(0, m)
    hub.engines[0].origin[3] = 0b001
    hub.engines[1].origin[3] = 0b001
    hub.collect()
    assert hub.store[3] == 0 and hub.store[27] == image[1, 3]
    assert hub.store[:3] == [image[0, m] for m in range(3)]


def test_restore_of_unchanged_image():
    cfg = DEFAULT
    records = [Record(e, m, 0x8000_0000 | e << 8 | m) for e in range(8) for m in range(0, 24, 3)]
    hub = hub_with(cfg, hm.image_of(cfg, records))
    saved = list(hub.store)
    for index, word in enumerate(saved):
        hub.write(hm.STORE(*divmod(index, 24)), word)
    assert not any(hub.dirty) and all(hub.held)
    for e in range(8):
        hub.engines[e].repair = saved[24 * e:24 * e + 24]
    for m in range(24):
        hub.serve(5, m)
    hub.engines[5].repair[7] = 0x8000_0042
    hub.engines[5].origin[7] = 0b010
    hub.collect()
    assert [i for i, dirty in enumerate(hub.dirty) if dirty] == [5 * 24 + 7]
    result = hub.program()
    assert result.records == [(128, 5, 7, 0x8000_0042)] and not result.full


def test_stale_engine_copy_is_not_collected():
    # a load clears HELD, and the engine's dropped word has no field entry in ORIGIN
    cfg = SMALL
    hub = hub_with(cfg, hm.image_of(cfg, [Record(1, 3, 0x8123_0000)]))
    hub.engine_load(1)
    hub.corrupt(1, 3, data_flip=1)
    hub.engine_load(1)
    assert hub.engines[1].repair[3] == 0 and hub.held[27]
    hub.reload()
    assert not hub.held[27] and hub.store[27] == 0x8123_0000
    assert hub.collect().written == [] and not any(hub.dirty)
    hub.engines[1].origin[3] = 0b100
    assert hub.collect().written == [(1, 3, 0)] and hub.dirty[27]


def test_window_dirty_rule():
    hub = Hub(SMALL)
    hub.window_write(0, 0, 0)
    assert not hub.dirty[0] and hub.held[0]
    hub.window_write(0, 0, 5)
    assert hub.dirty[0]
    hub.corrupt(0, 1, parity_flip=1)
    hub.window_write(0, 1, 0)
    assert hub.dirty[1] and not hub.parity_error(1)
    hub.corrupt(0, 2, data_flip=4)
    assert hub.read(hm.STORE(0, 2)) == (4, True) and hub.event & hm.EV_PARITY_ERR


def test_collect_rules():
    cfg = SMALL
    hub = Hub(cfg)
    zero, one = hub.engines
    zero.repair[0], zero.repair[1], zero.repair[2], zero.repair[4] = 1, 2, 3, 5
    zero.origin[0] = 0b001
    zero.origin[1] = hm.ORIGIN_PENDING | 0b001
    zero.origin[2] = hm.ORIGIN_UNREPAIRABLE | 0b100
    zero.origin[3] = hm.ORIGIN_UNREPAIRABLE | hm.ORIGIN_PENDING
    one.mem_ready = False
    one.repair[0] = 9
    hub.event = 0
    result = hub.collect()
    assert result.written == [(0, 0, 1), (0, 2, 3)] and result.skipped == [1]
    assert len(result.reads) == 1 + 48 + 1
    assert result.reads[:3] == [(0, 0x00C), (0, 0x180), (0, 0x480)]
    assert hub.unrep == [0b1100, 0] and hub.read(hm.UNREP(0)) == (0b1100, False)
    assert hub.event == hm.EV_CHANGED | hm.EV_COLLECT_DONE
    assert hub.read(hm.DIRTY(0)) == (0b101, False)
    hub.event = 0
    assert hub.collect().written == [] and hub.event == hm.EV_COLLECT_DONE
    zero.origin[2] = 0b100
    hub.collect()
    assert hub.unrep[0] == 0b1000


def test_collect_cut_by_error_or_reset():
    cfg = SMALL
    hub = Hub(cfg)
    zero, one = hub.engines
    zero.repair = [m + 1 for m in range(24)]
    zero.origin = [hm.ORIGIN_UNREPAIRABLE | 0b001] * 24
    one.repair = [m + 100 for m in range(24)]
    one.origin = [0b001] * 24
    zero.pslverr_reads = {1 + 2 * 5 + 1}
    one.reset_before_read = 1 + 2 * 3
    result = hub.collect()
    assert result.errors == [0, 1]
    assert [w[:2] for w in result.written] == [(0, m) for m in range(5)] + [(1, m) for m in range(3)]
    assert hub.unrep[0] == 0b11111
    assert hub.event & hm.EV_COLLECT_ERR and hub.event & hm.EV_COLLECT_DONE
    one.reset_before_read = None
    one.in_reset = True
    hub.event = 0
    result = hub.collect(mask=2)
    assert result.errors == [1] and result.reads == [(1, 0x00C)]
    assert hub.event == hm.EV_COLLECT_ERR | hm.EV_COLLECT_DONE
    one.in_reset = False
    one.pslverr_reads = {0}
    assert hub.collect(mask=2).errors == [1]


def test_collect_abort_after_macro():
    hub = Hub(SMALL)
    zero, one = hub.engines
    zero.repair = [m + 1 for m in range(24)]
    one.repair = [m + 1 for m in range(24)]
    zero.origin = [0b001] * 24
    one.origin = [0b001] * 24
    result = hub.collect(abort_after=26)
    assert result.aborted and len(result.written) == 26
    assert result.written[-1] == (1, 1, 2) and hub.event & hm.EV_COLLECT_DONE
    assert hub.collect(abort_after=0).reads == []


def test_register_reset_values():
    hub = Hub(DEFAULT)
    expected = {hm.ID: 0x4855_4201, hm.CTRL: 0, hm.COLLECT_MASK: 0xFF, hm.COLLECT_PERIOD: 0,
                hm.STATUS: hm.ST_READY, hm.EVENT: hm.EV_LOAD_DONE, hm.IRQ_EN: 0,
                hm.FUSE_NEXT: 0, hm.LOAD_ERR_CNT: 0, hm.ERR: 0, hm.LINK: 0}
    for offset, value in expected.items():
        assert hub.read(offset) == (value, False), hex(offset)
    for e in range(8):
        for base in (hm.DIRTY, hm.HELD, hm.UNREP):
            assert hub.read(base(e)) == (0, False)
        assert hub.read(hm.STORE(e, 23)) == (0, False)
    assert Hub(SMALL).read(hm.COLLECT_MASK) == (0b11, False)


def test_register_writes():
    hub = Hub(SMALL)
    assert hub.write(hm.COLLECT_MASK, 0xFFFF_FFFF) is False
    assert hub.read(hm.COLLECT_MASK) == (0b11, False)
    hub.write(hm.COLLECT_PERIOD, 0xFFFF_FFFF)
    assert hub.read(hm.COLLECT_PERIOD) == (0xFF_FFFF, False)
    hub.write(hm.IRQ_EN, 0xFFFF_FFFF)
    assert hub.read(hm.IRQ_EN) == (0xFFF, False) and hub.irq
    hub.write(hm.EVENT, hm.EV_LOAD_DONE)
    assert hub.read(hm.EVENT) == (0, False) and not hub.irq
    hub.corrupt(0, 0, data_flip=1)
    hub.serve(0, 0)
    assert hub.read(hm.ERR) == (1, False) and hub.read(hm.STATUS)[0] == hm.ST_READY | hm.ST_HUB_ERR
    hub.write(hm.ERR, 0)
    assert hub.hub_err
    hub.write(hm.ERR, 1)
    assert not hub.hub_err and hub.event & hm.EV_PARITY_ERR


def test_refused_accesses():
    cfg = SMALL
    refused = [(True, hm.ID, 0), (True, hm.STATUS, 0), (True, hm.FUSE_NEXT, 0),
               (True, hm.LOAD_ERR_CNT, 0), (True, hm.LINK, 0), (True, hm.DIRTY(0), 0),
               (True, hm.HELD(1), 0), (True, hm.UNREP(1), 0), (False, 0x02C, 0),
               (False, 0x03C, 0), (False, hm.DIRTY(2), 0), (False, 0x0A0, 0),
               (False, 0x3FC, 0), (False, hm.STORE(0, 24), 0), (True, hm.STORE(1, 31), 0),
               (False, hm.STORE(2, 0), 0), (False, 0x3000, 0), (True, 0xF000, 0),
               (True, hm.CTRL, 0), (True, hm.CTRL, 3), (True, hm.CTRL, 0x10),
               (True, hm.CTRL, hm.ABORT | hm.RELOAD)]
    for write, offset, data in refused:
        hub = Hub(cfg)
        hub.event = 0
        before = copy.deepcopy(hub.__dict__)
        assert hub.access(write, offset, data) == (0, True), hex(offset)
        assert hub.event == hm.EV_CMD_REJECT
        hub.event = 0
        assert hub.__dict__.keys() == before.keys()
    hub = Hub(cfg)
    for offset in (hm.COLLECT_MASK, hm.STORE(0, 0), hm.CTRL):
        hub.event = 0
        assert hub.write(offset, 1, strobe=0x7) is True and hub.event == hm.EV_CMD_REJECT
    assert hub.read(hm.COLLECT_MASK) == (3, False) and hub.store[0] == 0


def test_commands_while_busy():
    hub = Hub(SMALL)
    hub.running = hm.COLLECT
    hub.event = 0
    for command in (hm.COLLECT, hm.PROGRAM, hm.RELOAD):
        assert hub.write(hm.CTRL, command) is True
    assert hub.write(hm.STORE(0, 0), 1) is True and hub.store[0] == 0
    assert hub.read(hm.STORE(0, 0)) == (0, False)
    assert hub.write(hm.CTRL, hm.ABORT) is False
    assert hub.event == hm.EV_CMD_REJECT
    assert hub.read(hm.STATUS)[0] == hm.ST_READY | hm.ST_BUSY | hm.CMD_COLLECT << 2
    hub.periodic = True
    assert hub.read(hm.STATUS)[0] & hm.ST_PERIODIC
    hub.running = None
    hub.loading = True
    hub.ready = False
    assert hub.read(hm.STORE(0, 0)) == (0, True)
    assert hub.write(hm.CTRL, hm.PROGRAM) is True
    assert hub.read(hm.STATUS)[0] == hm.ST_LOADING
    hub.running = hm.RELOAD
    assert hub.read(hm.STATUS)[0] == hm.ST_BUSY | hm.CMD_RELOAD << 2 | hm.ST_LOADING


def test_commands_run():
    cfg = SMALL
    hub = Hub(cfg)
    hub.engines[1].repair[4] = 0x44
    hub.engines[1].origin[4] = 0b001
    hub.event = 0
    assert hub.write(hm.CTRL, hm.COLLECT) is False
    assert hub.store[28] == 0x44 and hub.event == hm.EV_COLLECT_DONE | hm.EV_CHANGED
    hub.write(hm.CTRL, hm.PROGRAM)
    assert hub.fuse.words[:2] == Record(1, 4, 0x44).words() and hub.read(hm.FUSE_NEXT)[0] == 2
    hub.write(hm.COLLECT_MASK, 0)
    hub.event = 0
    hub.write(hm.CTRL, hm.COLLECT)
    assert hub.event == hm.EV_COLLECT_DONE and hub.last.reads == []
    hub.write(hm.CTRL, hm.RELOAD)
    assert hub.store[28] == 0x44 and hub.event & hm.EV_LOAD_DONE
    assert hub.write(hm.CTRL, hm.ABORT) is False and hub.event & hm.EV_CMD_REJECT == 0


def test_pass_through():
    hub = Hub(SMALL)
    hub.engines[1].repair[2] = 0x77
    hub.event = 0
    assert hub.read(hm.ENGINE_REG(1, hm.ENG_REPAIR(2))) == (0x77, False)
    assert hub.write(hm.ENGINE_REG(0, 0x100), 5, strobe=0x3) is False
    hub.engines[0].in_reset = True
    assert hub.read(hm.ENGINE_REG(0, 0x00C)) == (0, True)
    assert hub.event == 0


def test_link_lost_on_power_loss():
    hub = Hub(SMALL)
    hub.links = 0b10110
    hub.event = 0
    hub.link_lost(2)
    assert hub.read(hm.LINK) == (0b10010, False) and hub.event == hm.EV_LINK_LOST
    hub.link_refused(0)
    assert hub.event == hm.EV_LINK_LOST | hm.EV_LINK_REFUSED


def test_scan_model_is_exported():
    import cmb_hub_scan
    assert hm.ScanHub is cmb_hub_scan.Hub and hm.Session is cmb_hub_scan.Session
    assert hm.PortTap is cmb_hub_scan.PortTap and hm.Hub is not cmb_hub_scan.Hub
    assert hm.IR_HUBNET == 0b0111 and hm.EV_LINK_LOST == cmb_hub_scan.EV_LINK_LOST


def test_power_pulse_with_tck_stopped():
    taps = [hm.PortTap(length, 0x2000_0001 | port << 12, 3)
            for port, length in enumerate((3, 5, 4, 6, 2))]
    scan = hm.ScanHub(neng=2, nchild=1, ports=taps)
    session = hm.Session(scan)
    session.trst(1)
    session.tms_reset()
    session.select(hm.IR_HUBNET)
    session.hubnet(0b01010)
    session.idle(2)
    assert scan.link_register() == 0b01010 and scan.ir_path_length() == 4 + 5 + 6

    # power of port 3 drops and returns with no TCK edge between
    session.pg_pulse(0, 3, width_ps=1000, stopped_ps=50_000)
    assert scan.link_register() == 0b01010
    session.idle(1)
    assert scan.link_register() == 0b00010 and not scan.in_path(3)
    assert scan.link_events & hm.EV_LINK_LOST and scan.ir_path_length() == 4 + 5
    session.idle(2)
    assert scan.port_trst(3) == 1 and taps[3].state == hm.RTI

    # the rest of the path scans with its own length
    assert len(session.select(hm.IR_HUBNET)) == 4 + 5
    hub = Hub(SMALL)
    hub.links = scan.link_register()
    hub.event = 0
    hub.raise_event(scan.link_events)
    assert hub.read(hm.LINK) == (0b00010, False) and hub.event == hm.EV_LINK_LOST


def test_error_counts_replace():
    fuse = FuseArray(SMALL)
    fuse.set_read_error(3, 2)
    fuse.set_read_error(3, 1)
    fuse.set_program_error(4, 5)
    fuse.set_program_error(4, 1)
    assert fuse.read_errors == [[3, 1]] and fuse.program_errors == [[4, 1]]


def test_random_images():
    rng = random.Random(5)
    for cfg in (SMALL, DEFAULT):
        for _ in range(50):
            image = hm.random_image(cfg, rng)
            assert len(image) == cfg.fuse_words
            errors = hm.random_read_errors(cfg, rng, image, 3)
            last = max((a for a, w in enumerate(image) if w), default=-1) // 2
            if last + 1 < cfg.fuse_words // 2:
                assert any(a // 2 == last + 1 for a, _ in errors)
            Hub(cfg, FuseArray(cfg, image))


TESTBENCH_COMMANDS = {"note", "rst", "erstset", "erst", "erston", "bgwait", "idle", "ready",
                      "eload", "outs", "erep", "eorig", "eready", "eerr", "egot", "fclr", "fw",
                      "fchk", "fnever", "fextra", "frderr", "fpgerr", "fsteps", "fstep",
                      "flogclr", "par", "wr", "wrs", "rd", "poll", "flat", "ews"}


def test_traffic_builds():
    import cmb_hub_stim as st
    for cfg_name in ("small", "default"):
        for faults in (False, True):
            for seed in range(3):
                t = st.Test("traffic", cfg_name)
                traffic = hm.Traffic(t, random.Random(seed), faults=faults)
                traffic.run(30)
                assert len(t.lines) > 300 and traffic.hub.ready
                commands = {line.split()[0] for line in t.lines}
                assert commands <= TESTBENCH_COMMANDS, commands - TESTBENCH_COMMANDS


def test_cli():
    assert hm.main(["--cfg", "small", "--record", "1", "4", "0x8380_0000"]) == 0


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print(f"PASS {name}")
        except Exception as error:
            failed += 1
            print(f"FAIL {name}: {type(error).__name__} {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
