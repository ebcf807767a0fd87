# ============================================================================
# ut_case.py : feed packets, table words and test scripts
# ============================================================================
import struct

from scapy.all import IP, TCP, UDP, Ether, Raw, wrpcap

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
BUILDS = {
    "quote": dict(feeds=1, feed_ports=2, order_ports=2, strats=8, sessions=8),
    "spread": dict(feeds=2, feed_ports=4, order_ports=4, strats=16, sessions=16),
}
WAYS = 8
ROWS = 512
RISK_SLOTS = 1024
CLOCK_NS = 3.103

# units and tables of the command register
UNIT_DEC, UNIT_BOOK, UNIT_TRG, UNIT_RISK, UNIT_TXB = 0, 2, 4, 8, 16
TBL_FRAME, TBL_TYPE = 0, 1
TBL_SLOT, TBL_ARM, TBL_PAIR = 0, 1, 2

# term operands and comparisons
OPD_BID_PX, OPD_BID_SZ, OPD_ASK_PX, OPD_ASK_SZ = 16, 17, 18, 19
OPD_TRD_PX, OPD_TRD_SZ, OPD_SPREAD, OPD_ZERO = 20, 21, 22, 31
OPD_LEG_BID, OPD_LEG_ASK, OPD_EDGE_BUY, OPD_EDGE_SELL = 24, 25, 26, 27
CMP_TRUE, CMP_EQ, CMP_NE, CMP_LT, CMP_LE, CMP_GT, CMP_GE, CMP_FALSE = range(8)
TERM_NONE = (OPD_ZERO, CMP_TRUE, 0)

# roles
R_NONE, R_INSTR, R_BID_PX, R_BID_SZ, R_ASK_PX, R_ASK_SZ, R_TRD_PX, R_TRD_SZ = range(8)

# feed addressing used by every test
FEED_GROUPS = [0xEF010101, 0xEF010102]
FEED_UDP = [30001, 30002]

# ----------------------------------------------------------------------------
# Feed layouts
# ----------------------------------------------------------------------------
# field: (name, offset, width, big-endian, signed, role)
LAYOUT_A = dict(
    big=False, header=16, seq=(4, 4), count=(8, 2), length=(0, 1), type_off=1,
    types=[
        (0x51, "quote", 16, [("instr", 2, 2, 0, R_INSTR), ("bid_px", 4, 4, 1, R_BID_PX),
                             ("bid_sz", 8, 2, 0, R_BID_SZ), ("ask_px", 10, 4, 1, R_ASK_PX),
                             ("ask_sz", 14, 2, 0, R_ASK_SZ)]),
        (0x54, "trade", 16, [("instr", 2, 2, 0, R_INSTR), ("price", 4, 4, 1, R_TRD_PX),
                             ("size", 8, 4, 0, R_TRD_SZ), ("trade_id", 12, 4, 0, R_NONE)]),
        (0x44, "depth", 40, [("instr", 4, 4, 0, R_INSTR), ("bid_px", 8, 8, 1, R_BID_PX),
                             ("ask_px", 16, 8, 1, R_ASK_PX), ("bid_sz", 24, 4, 0, R_BID_SZ),
                             ("ask_sz", 28, 4, 0, R_ASK_SZ), ("time", 32, 8, 0, R_NONE)]),
        (0x48, "beat", 4, []),
    ])

LAYOUT_B = dict(
    big=True, header=10, seq=(0, 4), count=(4, 2), length=(0, 2), type_off=2,
    types=[
        (0x10, "quote", 16, [("instr", 3, 3, 0, R_INSTR), ("bid_px", 6, 4, 1, R_BID_PX),
                             ("ask_px", 10, 4, 1, R_ASK_PX), ("bid_sz", 14, 1, 0, R_BID_SZ),
                             ("ask_sz", 15, 1, 0, R_ASK_SZ)]),
        (0x20, "trade", 16, [("instr", 3, 3, 0, R_INSTR), ("price", 6, 4, 1, R_TRD_PX),
                             ("size", 10, 4, 0, R_TRD_SZ), ("flags", 14, 2, 0, R_NONE)]),
        (0x30, "summary", 36, [("instr", 3, 3, 0, R_INSTR), ("bid_px", 6, 8, 1, R_BID_PX),
                               ("bid_sz", 14, 4, 0, R_BID_SZ), ("ask_px", 18, 8, 1, R_ASK_PX),
                               ("ask_sz", 26, 4, 0, R_ASK_SZ), ("last_px", 30, 4, 1, R_TRD_PX),
                               ("last_sz", 34, 2, 0, R_TRD_SZ)]),
        (0x01, "beat", 4, []),
    ])

LAYOUTS = {"A": LAYOUT_A, "B": LAYOUT_B}


def type_index(layout, name):
    return [t[1] for t in layout["types"]].index(name)


def field_index(layout, type_name, field_name):
    fields = layout["types"][type_index(layout, type_name)][3]
    return [f[0] for f in fields].index(field_name)


def put_int(buffer, offset, width, value, big):
    data = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "big" if big else "little")
    buffer[offset:offset + width] = data


def message(layout, type_name, **values):
    """One message of the layout; unnamed fields are zero."""
    code, _, length, fields = layout["types"][type_index(layout, type_name)]
    length = values.pop("length", length)
    body = bytearray(max(length, 4))
    put_int(body, layout["length"][0], layout["length"][1], length, layout["big"])
    body[layout["type_off"]] = code
    for name, offset, width, _signed, _role in fields:
        if name in values and offset + width <= len(body):
            put_int(body, offset, width, values.pop(name), layout["big"])
    if values:
        raise ValueError("unknown fields %s" % sorted(values))
    return bytes(body)


def packet_payload(layout, seq, messages, count=None):
    header = bytearray(layout["header"])
    put_int(header, layout["seq"][0], layout["seq"][1], seq, layout["big"])
    put_int(header, layout["count"][0], layout["count"][1],
            len(messages) if count is None else count, layout["big"])
    return bytes(header) + b"".join(messages)


def feed_frame(payload, feed=0, vlan=None):
    ether = Ether(dst="01:00:5e:01:01:%02x" % (1 + feed), src="02:00:00:00:00:01")
    ip = IP(src="10.0.0.1", dst="239.1.1.%d" % (1 + feed), ttl=64, id=0, flags="DF")
    frame = ether / ip / UDP(sport=30000, dport=FEED_UDP[feed]) / Raw(payload)
    if vlan is not None:
        from scapy.all import Dot1Q
        frame = ether / Dot1Q(vlan=vlan) / ip / UDP(sport=30000, dport=FEED_UDP[feed]) / Raw(payload)
    return frame


def write_pcap(path, frames, spacing_ns=None):
    """Frames at the given spacing, or back to back when spacing is None."""
    time = 0.0
    for frame in frames:
        frame.time = time / 1e9
        if spacing_ns:
            time += spacing_ns
    wrpcap(path, frames)


# ----------------------------------------------------------------------------
# Table words
# ----------------------------------------------------------------------------
class Bits:
    def __init__(self):
        self.value = 0

    def set(self, lsb, width, value):
        mask = (1 << width) - 1
        self.value = (self.value & ~(mask << lsb)) | ((value & mask) << lsb)
        return self

    def words(self):
        return [(self.value >> (32 * i)) & 0xFFFFFFFF for i in range(10)]


def frame_word(layout):
    b = Bits()
    big = int(layout["big"])
    b.set(0, 8, layout["header"])
    b.set(8, 8, layout["seq"][0]).set(16, 3, layout["seq"][1] - 1).set(19, 1, big)
    b.set(20, 8, layout["count"][0]).set(28, 3, layout["count"][1] - 1).set(31, 1, big)
    b.set(32, 8, layout["length"][0]).set(40, 3, layout["length"][1] - 1).set(43, 1, big)
    b.set(44, 8, layout["type_off"])
    return b


def type_word(code, fields, big, enable=True):
    b = Bits().set(0, 8, code).set(8, 1, int(enable))
    for k, (_name, offset, width, signed, role) in enumerate(fields):
        base = 16 + 16 * k
        b.set(base, 7, offset).set(base + 7, 3, width - 1).set(base + 10, 1, int(big))
        b.set(base + 11, 1, signed).set(base + 12, 3, role).set(base + 15, 1, 1)
    return b


def slot_word(owner, type_entry, instr, terms, tmpl, psrc, poff, qty, side=0, rslot=0, leg=0, armed=1):
    b = Bits().set(0, 1, armed).set(1, 4, owner).set(5, 5, type_entry).set(10, 14, instr)
    b.set(24, 14, leg).set(38, 1, side)
    terms = list(terms) + [TERM_NONE] * (4 - len(terms))
    for t, (opd, cmp, threshold) in enumerate(terms):
        base = 40 + 40 * t
        b.set(base, 5, opd).set(base + 5, 3, cmp).set(base + 8, 32, threshold)
    b.set(200, 7, tmpl).set(207, 5, psrc).set(212, 32, poff).set(244, 32, qty).set(276, 10, rslot)
    return b


def book_word(bid_px, bid_sz, ask_px, ask_sz, trd_px, trd_sz, seq, force=True):
    b = Bits()
    for i, v in enumerate([bid_px, bid_sz, ask_px, ask_sz, trd_px, trd_sz, seq]):
        b.set(32 * i, 32, v)
    return b.set(224, 1, int(force))


def risk_word(op, qty=0, side=0, position=0):
    return Bits().set(0, 32, qty).set(32, 2, op).set(34, 1, side).set(64, 32, position)


def session_word(snd_nxt, ack, window, clord, ipid=0, select=0x1F):
    return (Bits().set(0, 32, snd_nxt).set(32, 32, ack).set(64, 16, window).set(96, 32, clord)
            .set(128, 5, select).set(144, 16, ipid))


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def order_template(strat, length=78, port=0):
    """Frame with the partial IPv4 and TCP sums and the descriptor bytes."""
    payload_len = length - 54
    price_off, qty_off, clord_off = 56, 60, 64
    payload = bytearray(payload_len)
    payload[0] = ord("O")
    payload[1] = strat
    ether = Ether(dst="02:00:00:00:10:%02x" % port, src="02:00:00:00:20:%02x" % strat)
    ip = IP(src="10.1.0.%d" % (1 + strat), dst="10.2.0.1", ttl=64, id=strat, flags="DF")
    tcp = TCP(sport=40000 + strat, dport=9000, flags="PA", seq=0, ack=0, window=0, chksum=0)
    frame = bytearray(bytes(ether / ip / tcp / Raw(bytes(payload))))
    assert len(frame) == length

    # IPv4 header sum with the ident and checksum taken as zero, not inverted
    frame[18:20] = bytes(2)
    frame[24:26] = bytes(2)
    frame[24:26] = struct.pack(">H", ones_sum(bytes(frame[14:34])))

    # partial sum with the patched fields taken as zero
    for offset, width in [(38, 4), (42, 4), (48, 2), (50, 2), (price_off, 4), (qty_off, 4), (clord_off, 4)]:
        frame[offset:offset + width] = bytes(width)
    pseudo = frame[26:34] + bytes([0, 6]) + struct.pack(">H", length - 34)
    partial = ones_sum(bytes(pseudo) + bytes(frame[34:length]))
    frame[50:52] = struct.pack(">H", partial)
    template = frame + bytes(124 - length) + bytes([length, price_off, qty_off, clord_off])
    return bytes(template)


# ----------------------------------------------------------------------------
# Test script
# ----------------------------------------------------------------------------
class Script:
    def __init__(self, variant="quote"):
        self.lines = []
        self.build = BUILDS[variant]
        self.variant = variant

    def emit(self, text):
        self.lines.append(text)

    def comment(self, text):
        self.lines.append("# " + text)

    def write(self, addr, data, user=None, resp=None):
        extra = "" if user is None else " u=0x%x" % user
        extra += "" if resp is None else " resp=" + resp
        self.emit("w 0x%05x 0x%08x%s" % (addr, data & 0xFFFFFFFF, extra))

    def read(self, addr, user=None, resp=None, val=None):
        extra = "" if user is None else " u=0x%x" % user
        extra += "" if resp is None else " resp=" + resp
        extra += "" if val is None else " val=0x%x" % val
        self.emit("r 0x%05x%s" % (addr, extra))

    def table(self, window, unit, table, index, bits=None, err=None, read=False):
        win = "g" if window is None else str(window)
        words = "" if bits is None else " " + " ".join("0x%x" % w for w in bits.words())
        extra = "" if err is None else " err=%d" % err
        self.emit("%s %s %d %d %d%s%s" % ("tr" if read else "tw", win, unit, table, index, words, extra))

    def save(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines) + "\n")

    # register addresses
    @staticmethod
    def port_reg(port, offset):
        return 0x0400 + 32 * port + offset

    @staticmethod
    def feed_reg(feed, offset):
        return 0x0800 + 64 * feed + offset

    @staticmethod
    def strat_reg(strat, offset):
        return 0x1000 + 64 * strat + offset

    @staticmethod
    def strat_window(strat, offset):
        return ((1 + strat) << 16) | offset


# ----------------------------------------------------------------------------
# Standard set-up
# ----------------------------------------------------------------------------
def row_of(build, strat, instr):
    per = ROWS // build["strats"]
    return strat * per + instr % per


def owner_of(build, way, instr):
    """Strategy that owns way k of an instrument in the standard arming."""
    return way + WAYS * (instr % (build["strats"] // WAYS))


def session_of(build, strat):
    return strat


def order_port_of(build, session):
    return session // (build["sessions"] // build["order_ports"])


def registers(s, limits=None):
    """Receive ports, feeds and strategy limits; registers are cleared by reset."""
    build = s.build
    for f in range(build["feeds"]):
        for line in range(2):
            port = 2 * f + line
            s.write(Script.port_reg(port, 0x04), FEED_GROUPS[f])
            s.write(Script.port_reg(port, 0x08), FEED_UDP[f] | 1 << 16)
    for st in range(build["strats"]):
        lim = dict(max_qty=1000000, notional=(1 << 62), band=0x7FFFFFFF, exposure=0xFFFFFFFF,
                   position=0x7FFFFFFF, rate=0x10000, depth=0xFFFF, kill=0)
        if limits and st in limits:
            lim.update(limits[st])
        s.write(Script.strat_reg(st, 0x10), lim["max_qty"])
        s.write(Script.strat_reg(st, 0x14), lim["notional"] & 0xFFFFFFFF)
        s.write(Script.strat_reg(st, 0x18), lim["notional"] >> 32)
        s.write(Script.strat_reg(st, 0x1C), lim["band"])
        s.write(Script.strat_reg(st, 0x20), lim["exposure"])
        s.write(Script.strat_reg(st, 0x24), lim["position"])
        s.write(Script.strat_reg(st, 0x28), lim["rate"])
        s.write(Script.strat_reg(st, 0x2C), lim["depth"])
        s.write(Script.strat_reg(st, 0x30), lim["kill"])


def sessions(s):
    build = s.build
    for sess in range(build["sessions"]):
        unit = UNIT_TXB + build["feed_ports"] + order_port_of(build, sess)
        s.table(None, unit, 1, sess, session_word(0x10000000 * (sess + 1), 0x2000 + sess, 0x4000 + sess, 1000 * sess,
                                                 ipid=0xFFF0 + 3 * sess))


def default_slot(build, layout, strat, instr):
    """Rare firing on a size field, half of the slots also reading book values."""
    quote = strat % 2 == 0
    tname = "quote" if quote else "trade"
    size_field = field_index(layout, tname, "bid_sz" if quote else "size")
    price_field = field_index(layout, tname, "bid_px" if quote else "price")
    limit = 255 if layout is LAYOUT_B and quote else 65535
    terms = [(size_field, CMP_GT, limit - limit // 64)]
    if instr % 2:
        terms.append((OPD_SPREAD, CMP_GE, -1000000))
    return slot_word(strat, type_index(layout, tname), instr, terms, tmpl=strat, psrc=price_field,
                     poff=strat, qty=1 + strat, side=(instr + strat) & 1)


def standard(s, layout_name="A", instruments=32, slot_for=None, limits=None, book=None, feed_slots=None):
    """Everything the feed path reads, for instruments 0 .. instruments-1.

    layout_name may list one layout per feed, and feed_slots(feed, strat,
    instr) replaces slot_for where the feeds differ.
    """
    build = s.build
    names = layout_name if isinstance(layout_name, (list, tuple)) else [layout_name] * build["feeds"]
    layouts = [LAYOUTS[n] if isinstance(n, str) else n for n in names]
    if feed_slots is None:
        chosen = slot_for
        feed_slots = lambda f, st, instr: (chosen(st, instr) if chosen
                                           else default_slot(build, layouts[f], st, instr))
    s.comment("receive ports and strategy limits")
    registers(s, limits)

    s.comment("decoder")
    for f in range(build["feeds"]):
        layout = layouts[f]
        s.table(None, UNIT_DEC + f, TBL_FRAME, 0, frame_word(layout))
        for t in range(32):
            if t < len(layout["types"]):
                code, _, _, fields = layout["types"][t]
                s.table(None, UNIT_DEC + f, TBL_TYPE, t, type_word(code, fields, layout["big"]))
            else:
                s.table(None, UNIT_DEC + f, TBL_TYPE, t, Bits())

    s.comment("book and arm lists")
    for f in range(build["feeds"]):
        for instr in range(instruments):
            entry = book(instr) if book else book_word(9990, 10, 10010, 10, 10000, 1, 0)
            s.table(None, UNIT_BOOK + f, 0, instr, entry)
            for way in range(WAYS):
                owner = owner_of(build, way, instr)
                valid = feed_slots(f, owner, instr) is not None
                s.table(None, UNIT_TRG + f, TBL_ARM, instr,
                        Bits().set(0, 1, int(valid)).set(1, 3, way).set(4, 9, row_of(build, owner, instr)))
            s.table(None, UNIT_TRG + f, TBL_PAIR, instr, Bits())

    s.comment("slots in both banks")
    for bank_pass in range(2):
        for f in range(build["feeds"]):
            for instr in range(instruments):
                for way in range(WAYS):
                    owner = owner_of(build, way, instr)
                    word = feed_slots(f, owner, instr)
                    if word is not None:
                        s.table(None, UNIT_TRG + f, TBL_SLOT, way << 9 | row_of(build, owner, instr), word)
        for st in range(build["strats"]):
            s.emit("switch %d" % st)

    s.comment("risk slots, templates and sessions")
    per = RISK_SLOTS // build["strats"]
    for st in range(build["strats"]):
        for slot in range(4):
            s.table(None, UNIT_RISK, 0, st * per + slot, risk_word(3))
    for st in range(build["strats"]):
        port = order_port_of(build, session_of(build, st))
        template = order_template(st)
        for chunk in range(4):
            b = Bits()
            b.value = int.from_bytes(template[32 * chunk:32 * chunk + 32], "little")
            s.table(None, UNIT_TXB + build["feed_ports"] + port, 0, st * 4 + chunk, b)
    sessions(s)
