import random

import cmb_hub_scan as hs

BENCH = "jtag"
SEED = 0x1CB2_0A11
# ports linked more often, so that a child hub is reached
FAVOURED = set()
OPERATIONS = 90


def random_codes(hub, draw):
    codes = {}
    for port, device in hs.path_devices(hub):
        if isinstance(device, hs.Hub):
            codes[port] = (draw.choice([hs.IR_HUBNET, hs.IR_IDCODE, 0xF, draw.randrange(16)]),
                           random_codes(device, draw))
        else:
            codes[port] = draw.randrange(1 << device.ir_len)
    return codes


def random_ir(s, draw):
    """An IR scan with a random code in every hub and linked port."""
    code = draw.choice([hs.IR_HUBNET, hs.IR_HUBNET, hs.IR_IDCODE, 0xF, draw.randrange(16)])
    s.select(code, random_codes(s.root, draw))


def random_chain(hub, draw):
    """Random bits for a hub's register and its path, with LINK random and
    the access SIB of every hub closed."""
    if hub.ir_code() == hs.IR_HUBNET:
        links = {p for p in range(hub.nport)
                 if draw.random() < (0.8 if p in FAVOURED and hub.name == "root"
                                     else 0.3)}
        own = hs.hubnet_bits(hub, links, sib_status=draw.randrange(2), sib_access=0)
    else:
        own = [draw.randrange(2) for _ in range({hs.IR_IDCODE: 32}.get(hub.ir_code(), 1))]
    devices = {}
    for port, device in hs.path_devices(hub):
        if isinstance(device, hs.Hub):
            devices[port] = random_chain(device, draw)
        else:
            devices[port] = [draw.randrange(2) for _ in range(device.chain_length())]
    return own, devices


def random_dr(s, draw):
    bits = hs.compose(s.root, *random_chain(s.root, draw))[0]
    s.walk([1, 0, 0])
    split = draw.randrange(len(bits))
    if split and draw.random() < 0.3:
        s.shift(bits[:split])
        s.walk([0] * draw.randint(1, 3) + [1, 0])
        s.shift(bits[split:])
    else:
        s.shift(bits)
    s.walk([1, 0] if draw.random() < 0.8 else [1, 1, 1, 0, 1, 1, 0])


def build(s):
    draw = random.Random(SEED)
    root = s.root
    s.tms_reset()
    for _ in range(OPERATIONS):
        # a falling edge in Run-Test/Idle first, so the path is settled
        s.idle(1)
        choice = draw.random()
        if choice < 0.3:
            random_ir(s, draw)
        elif choice < 0.75:
            random_dr(s, draw)
        elif choice < 0.8:
            s.walk([1] * draw.randint(3, 7))
            s.idle(draw.randint(1, 3))
        elif choice < 0.84:
            s.trst_pulse(draw.randint(500, 9_000))
            s.idle(draw.randint(1, 3))
        elif choice < 0.92:
            port = draw.randrange(root.nport)
            if draw.random() < 0.5:
                s.cycle(0, pulse=(0, port, draw.randint(5_500, 7_000), draw.randint(200, 2_500)))
            else:
                s.pg_pulse(0, port, width_ps=draw.randint(200, 30_000),
                           stopped_ps=draw.choice([0, 100_000]))
            s.idle(draw.randint(1, 4))
        else:
            port = draw.randrange(root.nport)
            s.ready(0, port, 0)
            s.idle(draw.randint(1, 6))
            s.ready(0, port, 1)
            s.idle(draw.randint(0, 3))
        if root.state != hs.RTI:
            raise hs.ModelError(f"operation left the host in {hs.STATE_NAMES[root.state]}")
    s.idle(4)
