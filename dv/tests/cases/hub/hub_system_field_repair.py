import cmb_hub_scan as hs
import cmb_model as cm

BENCH = "system"
MAX_CYCLES = 40_000

# one stuck cell in history macro 0 of the memory BIST of engine 0
STUCK = {"macro": 0, "row": 5, "bit": 9, "value": 1}
PLUSARGS = [f"+stuck_{key}={value}" for key, value in STUCK.items()]

CHILD = 4
MBIST, LBIST = 0, 2
MBIST_IDCODE = hs.MBIST_IDCODE
LBIST_IDCODE = hs.LBIST_IDCODE
IJTAG = 0b0100

# hub registers and events
CTRL, COLLECT_MASK, STATUS, EVENT, FUSE_NEXT, LOAD_ERR_CNT = 0x004, 0x008, 0x010, 0x014, 0x01C, \
    0x020
DIRTY0, UNREP0, STORE0 = 0x040, 0x080, 0x400
COLLECT, PROGRAM, RELOAD = 1, 2, 4
LOAD_DONE, COLLECT_DONE, COLLECT_ERR, CHANGED, PROG_DONE = 1, 1 << 2, 1 << 3, 1 << 4, 1 << 5
ENGINE = 0x1000


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def session(name):
    return hs.system_bench(name)


def crc8(bits):
    crc = 0xFF
    for bit in bits:
        feedback = (crc >> 7 & 1) ^ bit
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def record(engine, macro, word):
    body = engine << 13 | macro << 8
    bits = [(body >> (31 - i)) & 1 for i in range(24)] + [(word >> (31 - i)) & 1
                                                          for i in range(32)]
    return 0xC000_0000 | body | crc8(bits), word


def memory_bist():
    """Register values of engine 0 after its first POST, and after a POST
    that loads the repair from the fuses."""
    cfg = cm.CFG_SMALL
    field = cm.Model(cfg)
    field.post_en = 1
    field.macros[STUCK["macro"]].add_stuck(STUCK["row"], STUCK["bit"], STUCK["value"])
    field.reset()
    field.boot()
    word = field.read(cm.REPAIR0).value
    if not word:
        raise hs.ModelError("POST made no repair")
    collect_err = any(field.read(base + 4 * m).err for m in range(24)
                      for base in (cm.REPAIR0, cm.ORIGIN0))
    fuse = cm.Model(cfg)
    fuse.post_en = 1
    fuse.macros[STUCK["macro"]].add_stuck(STUCK["row"], STUCK["bit"], STUCK["value"])
    fuse.fuse_words = [(word, 0)] + [(0, 0)] * (cfg.num_macros - 1)
    fuse.reset()
    fuse.boot()
    return field, fuse, word, collect_err


def expect(model, addr):
    value = model.read(addr)
    return value.value, value.care


def mbist_read(s, addr):
    """A read of the memory BIST two levels deep, through its access segment."""
    mbist = s.root.ports[CHILD].ports[MBIST]
    s.select(0xF, {CHILD: (0xF, {MBIST: IJTAG})})
    bits = mbist.network_bits([0, 1, 0])
    s.scan_dr(hs.compose(s.root, [0], {CHILD: ([0], {MBIST: bits})})[0])
    bits = mbist.network_bits([0, 1, 0], hs.access_bits(1, 0, addr))
    s.scan_dr(hs.compose(s.root, [0], {CHILD: ([0], {MBIST: bits})})[0])
    s.idle(hs.SETTLE)
    bits = mbist.network_bits([0, 0, 0], hs.access_bits())
    full, spans = hs.compose(s.root, [0], {CHILD: ([0], {MBIST: bits})})
    out = hs.pick(s.scan_dr(full), spans, CHILD, MBIST)
    segment = out[mbist.layout["access"]:mbist.layout["access"] + hs.ACCESS_LEN]
    check(segment[:2], [0, 0], f"memory BIST access at {addr:#x}: BUSY and ACC_ERR")
    return segment[12:]


def build(s):
    root = s.root
    child = root.ports[CHILD]
    mbist = child.ports[MBIST]
    field, fuse, word, collect_err = memory_bist()

    # POST of engine 0 finds the cell and repairs it in the field
    s.engine_reset(1)
    s.wait_mem_ready(400_000)

    # IDCODEs two levels deep
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet({1, CHILD})
    s.idle(1)
    s.select(0xF, {CHILD: (hs.IR_HUBNET, {})})
    s.hubnet({MBIST, 1, LBIST}, child=CHILD)
    s.idle(1)
    s.select(0xF, {1: 1, CHILD: (hs.IR_IDCODE, {MBIST: 1, 1: 1, LBIST: 1})})
    bits, spans = hs.compose(root, [0], {1: [0] * 32, CHILD: ([0] * 32, {
        MBIST: [0] * 32, 1: [0] * 32, LBIST: [0] * 32})})
    out = s.scan_dr(bits)
    check(hs.value_of(hs.pick(out, spans, 1)), 0x4000_1001, "root port 1")
    check(hs.value_of(hs.pick(out, spans, CHILD, "own")), hs.CHILD_IDCODE, "child hub")
    check(hs.value_of(hs.pick(out, spans, CHILD, MBIST)), MBIST_IDCODE, "memory BIST")
    check(hs.value_of(hs.pick(out, spans, CHILD, 1)), 0x4000_6001, "child port 1")
    check(hs.value_of(hs.pick(out, spans, CHILD, LBIST)), LBIST_IDCODE, "logic BIST")

    # memory BIST registers through its access segment
    mbist.registers = {cm.ID: field.read(cm.ID).value,
                       cm.REPAIR0: expect(field, cm.REPAIR0),
                       cm.ORIGIN0: expect(field, cm.ORIGIN0)}
    check(hs.value_of(mbist_read(s, cm.ID)), 0x434D_4201, "memory BIST ID")
    mbist_read(s, cm.REPAIR0)
    origin = mbist_read(s, cm.ORIGIN0)
    check(origin[0], 1, "field origin of ROW0")

    # collect the field repair into the child's store
    s.apb_write(COLLECT_MASK, 0x1, hub=1)
    s.apb_write(EVENT, 0xFFF, hub=1)
    s.apb_write(CTRL, COLLECT, hub=1)
    s.apb_poll(EVENT, COLLECT_DONE, COLLECT_DONE, 400, hub=1)
    events = COLLECT_DONE | CHANGED | (COLLECT_ERR if collect_err else 0)
    s.apb_read(EVENT, COLLECT_DONE | CHANGED | COLLECT_ERR, hub=1, value=events)
    s.apb_read(DIRTY0, hub=1, value=1 << STUCK["macro"])
    s.apb_read(UNREP0, hub=1, value=0)
    s.apb_read(STORE0 + 4 * STUCK["macro"], hub=1, value=word)

    # program its record
    s.apb_write(EVENT, 0xFFF, hub=1)
    s.apb_write(CTRL, PROGRAM, hub=1)
    s.apb_poll(EVENT, PROG_DONE, PROG_DONE, 400, hub=1)
    s.apb_read(EVENT, 0xFFF, hub=1, value=PROG_DONE)
    s.apb_read(FUSE_NEXT, hub=1, value=2)
    s.apb_read(DIRTY0, hub=1, value=0)
    header, repair = record(0, STUCK["macro"], word)
    s.fuse_word(0, header)
    s.fuse_word(1, repair)
    s.fuse_word(2, 0)

    # reload the store from the fuses
    s.apb_write(EVENT, 0xFFF, hub=1)
    s.apb_write(CTRL, RELOAD, hub=1)
    s.apb_poll(EVENT, LOAD_DONE, LOAD_DONE, 400, hub=1)
    s.apb_read(STATUS, 0x1F, hub=1, value=1)
    s.apb_read(LOAD_ERR_CNT, hub=1, value=0)
    s.apb_read(FUSE_NEXT, hub=1, value=2)
    s.apb_read(STORE0 + 4 * STUCK["macro"], hub=1, value=word)

    # the engine's reset: its fuse load is served the word from the store
    s.engine_reset(0)
    s.clk_wait(20)
    s.engine_reset(1)
    s.wait_mem_ready(400_000)
    value, care = expect(fuse, cm.REPAIR0)
    s.apb_read(ENGINE + cm.REPAIR0, care, hub=1, value=value)
    value, care = expect(fuse, cm.ORIGIN0)
    check(value & 0x7, 0, "fuse origin")
    s.apb_read(ENGINE + cm.ORIGIN0, care, hub=1, value=value)
    s.apb_read(ENGINE + cm.STATUS, cm.ST_MEM_READY, hub=1, value=cm.ST_MEM_READY)

    # and again through the TAP
    mbist.registers = {cm.ID: fuse.read(cm.ID).value,
                       cm.REPAIR0: expect(fuse, cm.REPAIR0),
                       cm.ORIGIN0: expect(fuse, cm.ORIGIN0)}
    s.idle(hs.SETTLE)
    check(hs.value_of(mbist_read(s, cm.ORIGIN0)[:3]), 0, "fuse origin through the TAP")
    mbist_read(s, cm.REPAIR0)
    s.idle(4)
