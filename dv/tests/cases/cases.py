#!/usr/bin/env python3
# ============================================================================
# cases.py : pcaps and scripts of the top-level tests
# ============================================================================
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from scapy.all import UDP, Ether, wrpcap

from ut_case import R_ASK_SZ, R_BID_SZ
from ut_case import (ROWS, WAYS, CMP_EQ, CMP_GE, CMP_GT, CMP_LT, CMP_LE, LAYOUT_A, LAYOUT_B, OPD_ASK_PX, OPD_BID_PX,
                     OPD_BID_SZ, OPD_EDGE_BUY, OPD_EDGE_SELL, OPD_LEG_ASK, OPD_LEG_BID, OPD_SPREAD, OPD_TRD_PX,
                     OPD_TRD_SZ, OPD_ZERO, R_INSTR, R_TRD_PX, R_TRD_SZ, RISK_SLOTS, TBL_ARM, TBL_PAIR, TBL_SLOT,
                     UNIT_BOOK, UNIT_DEC, UNIT_RISK, UNIT_TRG, UNIT_TXB, Bits, Script, book_word, feed_frame,
                     field_index, order_template, owner_of, packet_payload, risk_word, row_of, slot_word,
                     standard, type_index, write_pcap, message)

CASES = {}
VARIANTS = {}
PACKET_SPACING_NS = 2000


def case(function):
    CASES[function.__name__] = function
    return function


def spread_case(function):
    VARIANTS[function.__name__] = ("spread",)
    return case(function)


def quote_case(function):
    VARIANTS[function.__name__] = ("quote",)
    return case(function)


def field(layout, tname, fname):
    return field_index(layout, tname, fname)


def field_slot(layout, tname, fname, cmp, value, strats=(0,), psrc=None, poff=0, qty=1):
    """Slots of the listed strategies on one compare of a field of one type.

    psrc and poff may be functions of the strategy. The price comes from the
    compared type's bid_px, or from its price for a trade, unless psrc says
    otherwise.
    """
    def slot_for(st, instr, offset=None):
        if st not in strats:
            return None
        source = psrc(st) if callable(psrc) else psrc
        if source is None:
            source = field(layout, tname, "price" if tname == "trade" else "bid_px")
        price_offset = offset if offset is not None else poff(st) if callable(poff) else poff
        return slot_word(st, type_index(layout, tname), instr, [(field(layout, tname, fname), cmp, value)], tmpl=st,
                         psrc=source, poff=price_offset, qty=qty)
    return slot_for


def load_template(s, port, index, template):
    """A 128-byte template in its four chunks."""
    for chunk in range(4):
        b = Bits()
        b.value = int.from_bytes(template[32 * chunk:32 * chunk + 32], "little")
        s.table(None, UNIT_TXB + port, 0, index * 4 + chunk, b)


def packet_frames(layout, packets, feed=0, seq=0):
    """One feed frame for each list of messages, numbered on from seq."""
    frames = []
    for messages in packets:
        frames.append(feed_frame(packet_payload(layout, seq, messages), feed=feed))
        seq += len(messages)
    return frames


def frame_pcap(out, name, frames, spacing=None):
    write_pcap(os.path.join(out, name + ".pcap"), frames, spacing)
    return name + ".pcap"


def pcap_of(out, name, payloads, spacing=PACKET_SPACING_NS, feed=0):
    return frame_pcap(out, name, [feed_frame(p, feed=feed) for p in payloads], spacing)


def firing_setup(s, strats, instruments=2, limits=None, slot=None):
    """Standard set-up in which only the listed strategies fire, by default on quotes of bid size 99."""
    slot = slot or firing_slot
    standard(s, LAYOUT_A, instruments=instruments, limits=limits,
             slot_for=lambda st, instr: slot(st, instr) if st in strats else None)


# ----------------------------------------------------------------------------
# Standard set-up for runs without a script
# ----------------------------------------------------------------------------
@case
def std(s, out):
    full_arming(s)


# ----------------------------------------------------------------------------
# Main path
# ----------------------------------------------------------------------------
def main_slots(layout):
    depth = "depth" if layout is LAYOUT_A else "summary"
    trade = "trade"
    quote = "quote"

    def slot_for(st, instr):
        t = lambda name: type_index(layout, name)
        f = lambda tname, fname: field(layout, tname, fname)
        choices = {
            0: (quote, [(f(quote, "bid_px"), CMP_GT, 10000)], f(quote, "bid_px"), 1),
            1: (trade, [(f(trade, "size"), CMP_GE, 500)], f(trade, "price"), -2),
            2: (depth, [(f(depth, "ask_px"), CMP_LT, 10000)], f(depth, "ask_px"), 0),
            3: (quote, [(OPD_SPREAD, CMP_LE, 10)], OPD_ASK_PX, 0),
            4: (quote, [(f(quote, "bid_sz"), CMP_EQ, 77)], OPD_BID_PX, 0),
            5: (trade, [(OPD_TRD_SZ, CMP_GT, 1000), (f(trade, "price"), CMP_GT, 9990)], OPD_TRD_PX, 5),
            6: (depth, [(f(depth, "bid_sz"), CMP_GT, 100), (OPD_BID_SZ, CMP_GT, 100)], f(depth, "bid_px"), 0),
            7: (quote, [(f(quote, "ask_sz"), CMP_LT, 50)], f(quote, "ask_px"), -3),
        }
        tname, terms, psrc, poff = choices[st % 8]
        return slot_word(st, t(tname), instr, terms, tmpl=st, psrc=psrc, poff=poff, qty=10 + st,
                         side=st & 1)
    return slot_for


def random_message(rng, layout, instr):
    kind = rng.choice(["quote", "trade", "depth"])
    bid = rng.randint(9950, 10050)
    ask = bid + rng.randint(1, 30)
    small = 255 if layout is LAYOUT_B else 65535
    if kind == "quote":
        return message(layout, "quote", instr=instr, bid_px=bid, ask_px=ask,
                       bid_sz=rng.choice([77, rng.randint(0, small)]), ask_sz=rng.randint(0, min(small, 200)))
    if kind == "trade":
        return message(layout, "trade", instr=instr, price=bid, size=rng.randint(0, 3000))
    if layout is LAYOUT_A:
        return message(layout, "depth", instr=instr, bid_px=bid, ask_px=ask, bid_sz=rng.randint(0, 300),
                       ask_sz=rng.randint(0, 300), time=rng.getrandbits(64))
    return message(layout, "summary", instr=instr, bid_px=bid, ask_px=ask, bid_sz=rng.randint(0, 300),
                   ask_sz=rng.randint(0, 300), last_px=bid + 1, last_sz=rng.randint(0, 1000))


def feed_traffic(out, name, layout, feed, seed, packets, instruments=8, unknown_type=False):
    rng = random.Random(seed)
    depth = "depth" if layout is LAYOUT_A else "summary"
    batches = []
    for n in range(packets):
        messages = [random_message(rng, layout, rng.randint(0, instruments - 1)) for _ in range(rng.randint(1, 6))]

        # an instrument out of range, a heartbeat and a type never programmed
        if n % 8 == 3:
            messages.insert(1, message(layout, depth, instr=70000, bid_px=1, ask_px=2))
            messages.append(message(layout, "beat"))
            if unknown_type:
                unknown = bytearray(message(layout, "beat", length=8))
                unknown[layout["type_off"]] = 0x77
                messages.insert(0, bytes(unknown))
        batches.append(messages)
    return frame_pcap(out, name, packet_frames(layout, batches, feed=feed), PACKET_SPACING_NS)


def main_path(s, out, name, layout_name, seed):
    layout = {"A": LAYOUT_A, "B": LAYOUT_B}[layout_name]
    standard(s, layout, instruments=8, slot_for=main_slots(layout))
    s.emit("feed %s" % feed_traffic(out, name, layout, 0, seed, 40, unknown_type=True))
    s.emit("drain")


@case
def main_a(s, out):
    main_path(s, out, "main_a", "A", 1)


@case
def main_b(s, out):
    main_path(s, out, "main_b", "B", 2)


# ----------------------------------------------------------------------------
# Line rate and reaction
# ----------------------------------------------------------------------------
@case
def burst16(s, out):
    standard(s, "A")
    s.emit("gen burst16 instruments=32 most=20 skew=24")
    s.emit("drain")


@case
def r11_long_type(s, out):
    # trigger on the first fields of the 36-byte summary
    layout = LAYOUT_B
    standard(s, layout, instruments=4, slot_for=field_slot(layout, "summary", "bid_px", CMP_GT, 0))
    packets = [[message(layout, "summary", instr=seq % 4, bid_px=9000 + seq, ask_px=9100, bid_sz=1, ask_sz=1,
                        last_px=9050, last_sz=5)] for seq in range(12)]
    s.emit("feed %s" % frame_pcap(out, "r11_long_type", packet_frames(layout, packets), PACKET_SPACING_NS))
    s.emit("drain")


@case
def gap_in_field(s, out):
    # The bid price of the first quote spans frame bytes 62 to 65, and a gap goes before byte 64.
    layout = LAYOUT_A
    standard(s, layout, instruments=4, slot_for=field_slot(layout, "quote", "bid_px", CMP_GT, 0))
    packets = [[message(layout, "quote", instr=seq % 4, bid_px=9000 + 7 * seq, ask_px=9100, bid_sz=1, ask_sz=1)]
               for seq in range(16)]
    pcap = frame_pcap(out, "gap_in_field", packet_frames(layout, packets), PACKET_SPACING_NS)
    gaps = ",".join("%d:64" % i for i in range(16))
    s.emit("feed %s lines=a gap=%s" % (pcap, gaps))
    s.emit("drain")


# ----------------------------------------------------------------------------
# Book forwarding
# ----------------------------------------------------------------------------
@case
def spacing4(s, out):
    # Quotes and trades alternate on one instrument every 4 cycles, and each
    # trigger prices from a book value that only the previous message wrote.
    layout = LAYOUT_A
    trader, quoter = owner_of(s.build, 0, 3), owner_of(s.build, 4, 3)

    def slot_for(st, instr):
        if st == trader:
            return slot_word(st, type_index(layout, "trade"), instr,
                             [(field(layout, "trade", "size"), CMP_EQ, 4242)], tmpl=st, psrc=OPD_BID_PX, poff=0,
                             qty=1)
        if st == quoter:
            return slot_word(st, type_index(layout, "quote"), instr,
                             [(field(layout, "quote", "bid_sz"), CMP_EQ, 4242)], tmpl=st, psrc=OPD_TRD_PX, poff=0,
                             qty=1)
        return None
    standard(s, layout, instruments=4, slot_for=slot_for)
    rng = random.Random(4)
    packets = []
    for seq in range(0, 160, 40):
        messages = []
        for m in range(40):
            fire = rng.random() < 0.15
            if m % 2 == 0:
                messages.append(message(layout, "quote", instr=3, bid_px=10000 + seq + m, ask_px=10100 + m,
                                        bid_sz=4242 if fire else rng.randint(0, 4000), ask_sz=5))
            else:
                messages.append(message(layout, "trade", instr=3, price=20000 + seq + m,
                                        size=4242 if fire else rng.randint(0, 4000), trade_id=m))
        packets.append(messages)
    s.emit("feed %s" % frame_pcap(out, "spacing4", packet_frames(layout, packets), 4 * PACKET_SPACING_NS))
    s.emit("drain")


TAIL_LAYOUT = dict(LAYOUT_A)
TAIL_LAYOUT["types"] = LAYOUT_A["types"] + [
    (0x58, "tail", 12, [("price", 2, 4, 1, R_TRD_PX), ("size", 6, 4, 0, R_TRD_SZ), ("instr", 10, 2, 0, R_INSTR)]),
]


@case
def r14_one_cycle(s, out):
    # a 12-byte type with its instrument last, then a quote: the two
    # instrument fields of one instrument complete one cycle apart
    layout = TAIL_LAYOUT

    def slot_for(st, instr):
        if st == 0:
            return slot_word(0, type_index(layout, "tail"), instr, [(field(layout, "tail", "size"), CMP_EQ, 4242)],
                             tmpl=0, psrc=OPD_BID_PX, poff=0, qty=1)
        if st == 4:
            return slot_word(4, type_index(layout, "quote"), instr, [(field(layout, "quote", "bid_sz"), CMP_EQ, 4242)],
                             tmpl=4, psrc=OPD_TRD_PX, poff=0, qty=1)
        return None
    standard(s, layout, instruments=4, slot_for=slot_for)
    rng = random.Random(14)
    packets = []
    for seq in range(0, 120, 30):
        messages = []
        for m in range(30):
            fire = rng.random() < 0.2
            if m % 2 == 0:
                messages.append(message(layout, "tail", price=30000 + seq + m,
                                        size=4242 if fire else rng.randint(0, 4000), instr=2))
            else:
                messages.append(message(layout, "quote", instr=2, bid_px=10000 + seq + m, ask_px=10100,
                                        bid_sz=4242 if fire else rng.randint(0, 4000), ask_sz=5))
        packets.append(messages)
    s.emit("feed %s" % frame_pcap(out, "r14_one_cycle", packet_frames(layout, packets), 4 * PACKET_SPACING_NS))
    s.emit("drain")


@case
def r5_host_book(s, out):
    # host refresh of an instrument that a long packet of quotes is updating
    s.emit("allow no_orders")
    layout = LAYOUT_A
    standard(s, layout, instruments=4, slot_for=lambda st, instr: None)
    messages = [message(layout, "quote", instr=3, bid_px=10000 + m, ask_px=10100 + m, bid_sz=m, ask_sz=m)
                for m in range(60)]
    s.emit("feed %s" % pcap_of(out, "r5_host_book", [packet_payload(layout, 0, messages)], spacing=None))
    s.emit("wait 20")
    s.table(None, UNIT_BOOK, 0, 3, book_word(1, 2, 3, 4, 7777, 8888, 5, force=True))
    s.emit("drain")
    s.table(None, UNIT_BOOK, 0, 3, read=True)


# ----------------------------------------------------------------------------
# Decoder corner cases
# ----------------------------------------------------------------------------
@case
def r1_lane2(s, out):
    # back-to-back quotes from lane 2, priced from the ask size in the last beat
    layout = LAYOUT_A
    slot_for = field_slot(layout, "quote", "bid_px", CMP_GT, 10040, strats=(0, 4),
                          psrc=lambda st: field(layout, "quote", "ask_sz" if st == 0 else "ask_px"))
    standard(s, layout, instruments=4, slot_for=slot_for)
    rng = random.Random(1)
    packets = [[message(layout, "quote", instr=rng.randint(0, 3), bid_px=rng.randint(9950, 10050),
                        ask_px=rng.randint(10051, 10200), bid_sz=rng.randint(0, 999),
                        ask_sz=rng.randint(1000, 60000)) for _ in range(24)] for _ in range(8)]
    s.emit("feed %s" % frame_pcap(out, "r1_lane2", packet_frames(layout, packets), 4 * PACKET_SPACING_NS))
    s.emit("drain")


@case
def r2_ask_late(s, out):
    # Depth messages put the ask two beats after the bid, and the trigger reads the spread after the message.
    layout = LAYOUT_A

    def slot_for(st, instr):
        if st != 0:
            return None
        return slot_word(0, type_index(layout, "depth"), instr, [(OPD_SPREAD, CMP_EQ, 7)], tmpl=0, psrc=OPD_ASK_PX,
                         poff=0, qty=1)
    standard(s, layout, instruments=2, slot_for=slot_for)
    rng = random.Random(2)
    packets = []
    for _ in range(10):
        messages = []
        for _ in range(6):
            bid = rng.randint(9900, 10000)
            spread = rng.choice([7, 3, 11, 20])
            messages.append(message(layout, "depth", instr=1, bid_px=bid, ask_px=bid + spread, bid_sz=1, ask_sz=1))
        packets.append(messages)
    s.emit("feed %s" % frame_pcap(out, "r2_ask_late", packet_frames(layout, packets), 2 * PACKET_SPACING_NS))
    s.emit("drain")


# ----------------------------------------------------------------------------
# Bank switch
# ----------------------------------------------------------------------------
@case
def bank_switch(s, out):
    # strategy 1 switches banks inside packet 1 while strategy 0 fires in it
    layout = LAYOUT_A
    slot_for = field_slot(layout, "quote", "bid_sz", CMP_EQ, 7, strats=(0, 1), poff=1)
    standard(s, layout, instruments=2, slot_for=slot_for)
    s.comment("new copy of strategy 1 in its shadow bank")
    s.table(1, UNIT_TRG, TBL_SLOT, 1 << 9 | row_of(s.build, 1, 0), slot_for(1, 0, offset=100))
    rng = random.Random(3)
    packets = [[message(layout, "quote", instr=0, bid_px=10000 + seq + m, ask_px=10100,
                        bid_sz=7 if m % 16 == 3 else rng.randint(8, 9999), ask_sz=1) for m in range(50)]
               for seq in range(0, 200, 50)]
    s.emit("feed %s" % frame_pcap(out, "bank_switch", packet_frames(layout, packets)))
    s.emit("wait 110")
    s.emit("switch 1")
    s.emit("drain")
    s.read(Script.strat_window(1, 0x0000))


@case
def bank_switch_ebuf(s, out):
    # Line A misses packet 0 and holds packets 1 to 3 in its elastic buffer
    # until line B delivers packet 0. Strategy 4 switches banks in the middle
    # of packet 0 while strategy 0 fires in it. The buffer then sends packets
    # 1 to 3 back to back, and both fire on the last message of each packet
    # and the first of the next, where the new bank must start exactly.
    layout = LAYOUT_A
    slot_for = field_slot(layout, "quote", "bid_sz", CMP_EQ, 7, strats=(0, 4), poff=1)
    standard(s, layout, instruments=2, slot_for=slot_for)
    s.table(4, UNIT_TRG, TBL_SLOT, 4 << 9 | row_of(s.build, 4, 0), slot_for(4, 0, offset=100))
    rng = random.Random(6)
    packets = [[message(layout, "quote", instr=0, bid_px=10000 + seq + m, ask_px=10100,
                        bid_sz=7 if m % 12 == 5 or m in (0, 49) else rng.randint(8, 9999), ask_sz=1)
                for m in range(50)] for seq in range(0, 200, 50)]
    frames = packet_frames(layout, packets)
    s.emit("feed %s lines=a" % frame_pcap(out, "bank_switch_ebuf_a", frames[1:]))
    s.emit("feed %s lines=b skew=700" % frame_pcap(out, "bank_switch_ebuf_b", frames[:1]))
    s.emit("wait 810")
    s.emit("switch 4")
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x18), val=200)


# ----------------------------------------------------------------------------
# Firewall
# ----------------------------------------------------------------------------
@case
def r3_firewall(s, out):
    s.emit("allow no_orders")
    build = s.build
    last = build["strats"] - 1
    standard(s, LAYOUT_A, instruments=2)
    s.comment("global window without the admin bit")
    for user in (0x00, 0x03, 0x0F):
        s.read(0x0000, user=user, resp="slverr")
        s.write(Script.strat_reg(0, 0x10), 5, user=user, resp="slverr")
        s.write(0x0100, 0x1234, user=user, resp="slverr")
    s.read(Script.strat_reg(0, 0x10))
    s.comment("strategy windows with another ID, also with the admin bit")
    for window in (0, 1, last):
        other = (window + 1) % build["strats"]
        for user in (other, 0x10 | other):
            s.read(Script.strat_window(window, 0x0200), user=user, resp="slverr")
            s.write(Script.strat_window(window, 0x0100), 0xDEAD, user=user, resp="slverr")
            s.write(Script.strat_window(window, 0x0004), 1, user=user, resp="slverr")
        s.read(Script.strat_window(window, 0x0100), user=0x10 | window)
        s.read(Script.strat_window(window, 0x0000), user=window)
    s.comment("beyond the last strategy")
    s.read((build["strats"] + 1) << 16, user=0x10, resp="slverr")
    s.write((build["strats"] + 1) << 16 | 0x100, 1, user=0x10, resp="slverr")
    s.read(0x000C)
    s.comment("tables a strategy may not use")
    s.table(1, UNIT_TRG, TBL_PAIR, 0, Bits().set(0, 14, 1).set(14, 1, 1), err=1)
    s.table(1, UNIT_DEC, 1, 0, Bits(), err=1)
    s.table(1, UNIT_BOOK, 0, 0, book_word(1, 1, 1, 1, 1, 1, 1), err=1)
    s.table(1, UNIT_TXB + build["feed_ports"], 0, 0, Bits(), err=1)
    s.table(1, UNIT_RISK, 0, 0, risk_word(3, 5), err=1)
    s.comment("rows and arm ways of another strategy")
    s.table(1, UNIT_TRG, TBL_SLOT, row_of(build, 2, 0), slot_word(1, 0, 0, [], 1, OPD_ZERO, 0, 1), err=1)
    way2 = 2
    s.table(1, UNIT_TRG, TBL_ARM, 0, Bits().set(0, 1, 1).set(1, 3, way2).set(4, 9, row_of(build, 1, 0)), err=1)
    s.table(1, UNIT_TRG, TBL_ARM, 0, Bits().set(0, 1, 1).set(1, 3, 1).set(4, 9, row_of(build, 2, 0)), err=1)
    s.table(1, UNIT_TRG, TBL_ARM, 0, read=True)
    s.table(None, UNIT_TRG, TBL_ARM, 0, read=True)
    s.table(None, UNIT_TRG, TBL_SLOT, 2 << 9 | row_of(build, 2, 0), read=True)
    s.read(0x000C)


# ----------------------------------------------------------------------------
# Register map and register port
# ----------------------------------------------------------------------------
@case
def reg_map(s, out):
    # every register from reset, in the global window and the last strategy's
    s.emit("allow no_orders")
    s.emit("regmap %d" % (s.build["strats"] - 1))


@case
def axil_read_pipeline(s, out):
    s.emit("allow no_orders")
    s.emit("axil-pipe read %d" % (s.build["strats"] - 1))


@case
def axil_rready_hold(s, out):
    s.emit("allow no_orders")
    s.emit("axil-pipe rready 2")


@case
def axil_mixed_rw(s, out):
    s.emit("allow no_orders")
    s.emit("axil-pipe mixed 1")


@case
def axil_counters_traffic(s, out):
    layout = LAYOUT_A
    standard(s, layout, instruments=8, slot_for=main_slots(layout))
    s.emit("feed %s" % feed_traffic(out, "axil_counters_traffic", layout, 0, 31, 40))
    s.emit("axil-pipe counters 0 rounds=100")
    s.emit("drain")


# ----------------------------------------------------------------------------
# Risk
# ----------------------------------------------------------------------------
@case
def risk_rejects(s, out):
    layout = LAYOUT_A
    per = RISK_SLOTS // s.build["strats"]
    limits = {
        0: dict(kill=1),
        1: dict(max_qty=1000),
        2: dict(notional=20000),
        3: dict(band=5),
        4: dict(exposure=6),
        5: dict(position=2),
        6: dict(rate=0x10000 // 2000, depth=2),
    }
    qty = {0: 3, 1: 0, 2: 3, 3: 3, 4: 3, 5: 3, 6: 1, 7: 1}
    bid_sz_field = field(layout, "quote", "bid_sz")

    def slot_for(st, instr):
        if st not in qty:
            return None
        amount = qty[st]
        if st == 1 and instr % 2:
            amount = 2000
        terms = [(bid_sz_field, CMP_EQ, 555)] if st != 7 else [(bid_sz_field, CMP_GE, 0)]
        return slot_word(st, type_index(layout, "quote"), instr, terms, tmpl=st,
                         psrc=field(layout, "quote", "bid_px"), poff=500 if st == 3 else 0, qty=amount, side=0)
    standard(s, layout, instruments=8, slot_for=slot_for, limits=limits)
    s.emit("allow queue_full")
    s.emit("wait 5000")
    rng = random.Random(5)
    packets = [[message(layout, "quote", instr=rng.randint(0, 7), bid_px=rng.randint(9995, 10005),
                        ask_px=10010, bid_sz=555 if m % 4 == 1 else rng.randint(0, 500), ask_sz=1)
                for m in range(20)] for _ in range(6)]
    s.emit("feed %s" % frame_pcap(out, "risk_rejects", packet_frames(layout, packets), 8 * PACKET_SPACING_NS))
    s.emit("drain")
    s.comment("exposure of strategy 4 and strategy 7 after their orders")
    s.table(None, UNIT_RISK, 0, 4 * per, risk_word(0), read=True)
    s.table(None, UNIT_RISK, 0, 7 * per, risk_word(0), read=True)
    s.comment("a fill frees strategy 4 again")
    s.table(4, UNIT_RISK, 0, 0, risk_word(1, 6, 0))
    s.table(4, UNIT_RISK, 0, 0, risk_word(0), read=True)
    s.table(5, UNIT_RISK, 0, 0, risk_word(2, 1))
    s.table(5, UNIT_RISK, 0, 0, risk_word(0), read=True)


# ----------------------------------------------------------------------------
# Receive checks
# ----------------------------------------------------------------------------
@case
def rx_checks(s, out):
    # Frames that parse must drop, or that fail a frame check, carry a price
    # of 7777. A good copy of the same packet follows with 8888 and up, so
    # taking a dropped frame shows in the orders. A bad verdict of a decoded
    # packet makes the feed stale, and the host clears it before the repair.
    from scapy.all import IP as IPv4, IPOption
    layout = LAYOUT_A
    firing_setup(s, (0,))
    for port in range(2):
        s.write(Script.port_reg(port, 0x00), 300)

    def payload(seq, price, extra=0):
        msgs = [message(layout, "quote", instr=1, bid_px=price, ask_px=price + 10, bid_sz=99, ask_sz=1)]
        msgs += [message(layout, "beat")] * extra
        return packet_payload(layout, seq, msgs)

    options = feed_frame(payload(4, 7777))
    options[IPv4].options = [IPOption(b"\x01\x01\x01\x00")]
    fragment = feed_frame(payload(5, 7777))
    fragment[IPv4].flags = "MF"
    bad_header = bytearray(bytes(feed_frame(payload(6, 7777))))
    bad_header[24] ^= 0x01
    other_port = feed_frame(payload(7, 7777))
    other_port[UDP].dport = 40000
    bad_udp = feed_frame(payload(8, 7777))
    bad_udp[UDP].chksum = 0x1234
    error_frame = feed_frame(payload(2, 7777))

    # frames, feed options, clear afterwards
    groups = [
        ([feed_frame(payload(0, 8000))], "", False),
        ([feed_frame(payload(1, 7777))], " lines=a badfcs=0", True),
        ([feed_frame(payload(1, 8001))], "", False),
        ([error_frame], " lines=a err=0:%d" % (len(bytes(error_frame)) + 1), True),
        ([feed_frame(payload(2, 8002)), feed_frame(payload(3, 8003), vlan=5), options, feed_frame(payload(4, 8888)),
          fragment, feed_frame(payload(5, 8889)), Ether(bytes(bad_header)), feed_frame(payload(6, 8890)),
          other_port, feed_frame(payload(7, 8891))], "", False),
        ([bad_udp], " lines=a", True),
        ([feed_frame(payload(8, 8892))], "", False),
        ([feed_frame(payload(9, 7777, extra=70))], " lines=a", True),
        ([feed_frame(payload(9, 8893)), Ether(bytes(feed_frame(payload(10, 7777)))[:40]),
          feed_frame(payload(10, 8894))], "", False),
    ]
    for n, (frames, options_text, clear) in enumerate(groups):
        s.emit("feed %s%s" % (frame_pcap(out, "rx_checks_%d" % n, frames, PACKET_SPACING_NS), options_text))
        s.emit("drain")
        if clear:
            s.emit("clear 0")
    s.read(Script.feed_reg(0, 0x00), val=0x400)
    s.read(Script.strat_window(0, 0x200), val=12)
    s.read(Script.strat_window(0, 0x214), val=1)


# ----------------------------------------------------------------------------
# A/B arbitration
# ----------------------------------------------------------------------------
@case
def ab_fill(s, out):
    # Line A misses packet 3 and sends it after the others. Line B, running
    # late, fills the hole and A's late copy is a duplicate.
    layout = LAYOUT_A
    firing_setup(s, (0,))
    packets = [[message(layout, "quote", instr=1, bid_px=9000 + seq + m, ask_px=9900, bid_sz=99 if m == 1 else 5,
                        ask_sz=1) for m in range(4)] for seq in range(0, 40, 4)]
    frames = packet_frames(layout, packets)
    line_a = frames[:3] + frames[4:] + [frames[3]]
    s.emit("feed %s lines=a" % frame_pcap(out, "ab_fill_a", line_a, PACKET_SPACING_NS))
    s.emit("feed %s lines=b skew=150" % frame_pcap(out, "ab_fill_b", frames, PACKET_SPACING_NS))
    s.emit("drain")


# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
def some_traffic(out, name, seed, packets=6, seq=0):
    layout = LAYOUT_A
    rng = random.Random(seed)
    batches = []
    for _ in range(packets):
        messages = []
        for _ in range(8):
            instr = rng.randint(0, 7)
            if rng.random() < 0.5:
                messages.append(message(layout, "quote", instr=instr, bid_px=rng.randint(9990, 10010), ask_px=10020,
                                        bid_sz=rng.choice([65535, 100]), ask_sz=5))
            else:
                messages.append(message(layout, "trade", instr=instr, price=rng.randint(9990, 10010),
                                        size=rng.choice([65535, 100]), trade_id=1))
        batches.append(messages)
    frame_pcap(out, name, packet_frames(layout, batches, seq=seq), PACKET_SPACING_NS)
    return seq + 8 * packets


@case
def reset_alone(s, out):
    standard(s, "A", instruments=8)
    s.emit("allow queue_full")
    some_traffic(out, "reset_alone", 7)
    s.emit("feed reset_alone.pcap")
    s.emit("drain")
    s.emit("check")
    s.emit("reset")
    s.read(Script.feed_reg(0, 0x08), val=0)
    s.comment("reset clears the registers, among them the decoder tables and sessions")
    standard(s, "A", instruments=8)
    s.emit("feed reset_alone.pcap")
    s.emit("drain")


@case
def reset_mid(s, out):
    standard(s, "A", instruments=8)
    s.emit("allow queue_full")
    some_traffic(out, "reset_mid", 8, packets=12)
    s.emit("feed reset_mid.pcap")
    s.emit("wait 400")
    s.emit("reset-now")
    s.read(Script.feed_reg(0, 0x08), val=0)
    s.comment("book and risk slots may hold the effect of messages cut by the reset")
    standard(s, "A", instruments=8)
    for session in (0, 1):
        s.table(None, UNIT_TXB + s.build["feed_ports"], 1, session, read=True)
    s.emit("feed reset_mid.pcap")
    s.emit("drain")


@case
def port_reset(s, out):
    # a frame starts on the line in the cycle after its soft reset ends
    standard(s, "A", instruments=8)
    s.emit("allow queue_full")
    seq = some_traffic(out, "port_reset_1", 9)
    some_traffic(out, "port_reset_2", 10, seq=seq)
    s.comment("soft reset of a feed line and of an order port with no traffic")
    for port, traffic in ((0, "port_reset_1"), (s.build["feed_ports"], "port_reset_2")):
        s.write(0x0008, 1 << port)
        s.emit("wait 40")
        s.emit("feed %s.pcap lines=a after=write" % traffic)
        s.write(0x0008, 0)
        s.read(0x0000)
        s.emit("drain")


@case
def port_reset_order(s, out):
    # soft reset of order port 0 while strategy 0's 124-byte order is on the wire
    layout = LAYOUT_A
    port = s.build["feed_ports"]
    firing_setup(s, (0,), slot=lambda st, instr: firing_slot(st, instr, qty=2))
    load_template(s, port, 0, order_template(0, length=124))
    packets = [[message(layout, "quote", instr=1, bid_px=10000 + seq, ask_px=10010, bid_sz=99, ask_sz=1)]
               for seq in range(3)]
    pcap = frame_pcap(out, "port_reset_order", packet_frames(layout, packets), 20 * PACKET_SPACING_NS)
    s.emit("on-start %d 8 w 0x00008 0x%x" % (port, 1 << port))
    s.emit("feed %s" % pcap)
    s.emit("wait 200")
    s.write(0x0008, 0)
    s.read(0x0000)
    s.emit("drain")
    s.table(None, UNIT_RISK, 0, 0, risk_word(0), read=True)


# ----------------------------------------------------------------------------
# Resets with an access in the first cycle after each
# ----------------------------------------------------------------------------
FIRST_WRITE = "write=0x00100:0x13579bdf"


def after_first_access(s, start_port, during_port):
    s.emit("wait 100")
    s.read(0x0100, val=0x13579BDF)
    s.read(Script.port_reg(start_port, 0x0C), val=1)
    s.read(Script.port_reg(during_port, 0x0C), val=0)
    s.read(Script.feed_reg(0, 0x08), val=0)


@case
def reset_first(s, out):
    # The frame on line B starts while rst_n is low and ends after it rises,
    # so it must not be received. Line A carries a Start in the first cycle.
    standard(s, "A", instruments=8)
    some_traffic(out, "reset_first", 11)
    s.emit("feed reset_first.pcap lines=a")
    s.emit("drain")
    s.emit("check")
    s.emit("reset cycles=12 %s during=1 start=0" % FIRST_WRITE)
    after_first_access(s, 0, 1)
    standard(s, "A", instruments=8)
    s.emit("feed reset_first.pcap lines=a")
    s.emit("drain")


@case
def reset_mid_a(s, out):
    # rst_n in the middle of line A traffic, with the same first-cycle accesses
    standard(s, "A", instruments=8)
    s.emit("allow queue_full")
    some_traffic(out, "reset_mid_a", 12, packets=12)
    s.emit("feed reset_mid_a.pcap lines=a")
    s.emit("wait 1700")
    s.emit("reset-now cycles=12 %s during=0 start=1" % FIRST_WRITE)
    after_first_access(s, 1, 0)
    standard(s, "A", instruments=8)
    s.emit("feed reset_mid_a.pcap lines=a")
    s.emit("drain")


@case
def soft_feed_mid(s, out):
    # Line A is reset while both lines carry traffic, with line B 200 cycles
    # behind, so B delivers what A ignores. A second reset of line A ends with
    # a frame that starts in the cycle after the clearing write.
    standard(s, "A", instruments=8)
    s.emit("allow queue_full")
    seq = some_traffic(out, "soft_feed_mid_1", 21, packets=10)
    some_traffic(out, "soft_feed_mid_2", 22, packets=3, seq=seq)
    s.emit("feed soft_feed_mid_1.pcap lines=ab skew=200")
    s.emit("wait 900")
    s.emit("quiet 40")
    s.write(0x0008, 0x1)
    s.emit("wait 1500")
    s.emit("quiet 40")
    s.write(0x0008, 0x0)
    s.read(0x0008, val=0)
    s.emit("drain")
    s.emit("check")
    s.write(0x0008, 0x1)
    s.emit("wait 40")
    s.emit("feed soft_feed_mid_2.pcap lines=a after=write")
    s.write(0x0008, 0x0)
    s.emit("drain")


def one_quote_packets(out, name, layout, count, instr, price, seq=0, size=99, feed=0, spacing=PACKET_SPACING_NS):
    packets = [[message(layout, "quote", instr=instr, bid_px=price + n, ask_px=price + 50, bid_sz=size, ask_sz=1)]
               for n in range(count)]
    frame_pcap(out, name, packet_frames(layout, packets, feed=feed, seq=seq), spacing)
    return seq + count


@case
def soft_order_mid(s, out):
    # Strategy 0 sends on order port 0 and strategy 4 on order port 1. Port 0
    # is reset between two orders while quotes keep firing both strategies.
    # Strategy 0's orders wait in its queue. The bit clears in the cycle after
    # the write is accepted, the grant and the transmit ready are registered,
    # so the first order starts four cycles after.
    layout = LAYOUT_A
    port = s.build["feed_ports"]
    standard(s, layout, instruments=2, slot_for=field_slot(layout, "quote", "bid_sz", CMP_EQ, 99, strats=(0, 4),
                                                           poff=lambda st: st))
    one_quote_packets(out, "soft_order_mid", layout, 10, 0, 10000)
    s.emit("feed soft_order_mid.pcap lines=a")
    s.emit("wait 900")
    s.emit("quiet 300")
    s.emit("wait 100")
    s.write(0x0008, 1 << port)
    s.emit("wait 1400")
    s.emit("quiet 300")
    s.emit("wait 100")
    s.emit("start-within %d 4" % port)
    s.write(0x0008, 0)
    s.emit("drain")


# ----------------------------------------------------------------------------
# Review cases
# ----------------------------------------------------------------------------
@case
def s2_book_snapshot(s, out):
    # A host write without FORCE is refused when the stored update sequence
    # is newer than the write's, as a signed 32-bit difference.
    s.emit("allow no_orders")
    layout = LAYOUT_A
    standard(s, layout, instruments=4, slot_for=lambda st, instr: None)
    messages = [message(layout, "quote", instr=2, bid_px=10000 + m, ask_px=10100 + m, bid_sz=m, ask_sz=m)
                for m in range(6)]
    s.emit("feed %s lines=a" % pcap_of(out, "s2_book_snapshot", [packet_payload(layout, 0, messages)], spacing=None))
    s.emit("drain")
    s.comment("instrument 2 holds update sequence 5")
    s.table(None, UNIT_BOOK, 0, 2, book_word(1, 2, 3, 4, 5, 6, 3, force=False), err=1)
    s.table(None, UNIT_BOOK, 0, 2, read=True)
    s.table(None, UNIT_BOOK, 0, 2, book_word(11, 12, 13, 14, 15, 16, 5, force=False), err=0)
    s.table(None, UNIT_BOOK, 0, 2, read=True)
    s.table(None, UNIT_BOOK, 0, 2, book_word(21, 22, 23, 24, 25, 26, 4, force=False), err=1)
    s.table(None, UNIT_BOOK, 0, 2, book_word(31, 32, 33, 34, 35, 36, 1, force=True), err=0)
    s.table(None, UNIT_BOOK, 0, 2, read=True)
    s.comment("sequence wrap on instrument 3")
    s.table(None, UNIT_BOOK, 0, 3, book_word(1, 1, 1, 1, 1, 1, 3, force=True), err=0)
    s.table(None, UNIT_BOOK, 0, 3, book_word(2, 2, 2, 2, 2, 2, 0xFFFFFFFE, force=False), err=1)
    s.table(None, UNIT_BOOK, 0, 3, read=True)
    s.table(None, UNIT_BOOK, 0, 3, book_word(3, 3, 3, 3, 3, 3, 0x80000002, force=False), err=0)
    s.table(None, UNIT_BOOK, 0, 3, read=True)


@case
def s5_band_mid(s, out):
    # The band is checked against the mid before the deciding message. Each
    # deciding quote moves the mid far from the order price, so the mid after
    # it would reverse every decision. The last packet has a negative odd sum.
    layout = LAYOUT_A
    offsets = {0: 10002, 1: 10003, 2: 3}
    slot_for = field_slot(layout, "quote", "bid_sz", CMP_EQ, 99, strats=offsets, psrc=OPD_ZERO,
                          poff=lambda st: offsets[st])
    standard(s, layout, instruments=2, slot_for=slot_for, limits={st: dict(band=5) for st in offsets})
    quote = lambda bid, ask, size: message(layout, "quote", instr=0, bid_px=bid, ask_px=ask, bid_sz=size, ask_sz=1)
    packets = [
        [quote(20000, 20010, 99)],
        [quote(10000, 10004, 99)],
        [quote(9998, 10002, 5), quote(30000, 30010, 99)],
        [quote(30000, 30010, 5), quote(10000, 10004, 99)],
        [quote(9995, 10000, 5), quote(50000, 50010, 99)],
        [quote(-5, 0, 5), quote(40000, 40010, 99)],
        [quote(1, 4, 5), quote(-7000, -6990, 99)],
    ]
    s.emit("feed %s lines=a" % frame_pcap(out, "s5_band_mid", packet_frames(layout, packets), PACKET_SPACING_NS))
    s.emit("drain")
    s.comment("orders and rejects worked out from the mids before each deciding quote")
    for st, orders, rejects in ((0, 3, 4), (1, 2, 5), (2, 1, 6)):
        s.read(Script.strat_window(st, 0x0200), val=orders)
        s.read(Script.strat_window(st, 0x0204), val=rejects)


# ----------------------------------------------------------------------------
# Spread build
# ----------------------------------------------------------------------------
@spread_case
def sp_main(s, out):
    # feed 0 in Layout A and feed 1 in Layout B at once, 16 strategies on
    # 4 order ports, line B of each feed 200 cycles behind line A
    slots = [main_slots(LAYOUT_A), main_slots(LAYOUT_B)]
    standard(s, ["A", "B"], instruments=8, feed_slots=lambda f, st, instr: slots[f](st, instr))
    feed_traffic(out, "sp_main_0", LAYOUT_A, 0, 31, 40)
    feed_traffic(out, "sp_main_1", LAYOUT_B, 1, 32, 40)
    s.emit("feed sp_main_0.pcap lines=ab skew=200")
    s.emit("feed sp_main_1.pcap lines=cd skew=200")
    s.emit("drain")


@spread_case
def sp_same_instr(s, out):
    # Instrument 3 is updated on both feeds, Layout A on feed 0 and Layout B
    # on feed 1. With aligned receive gaps the instrument fields of the two
    # feeds complete one cycle apart. Trades price from the bid of the quote
    # before them, quotes from the trade before them, on their own feed.
    layouts = [LAYOUT_A, LAYOUT_B]
    marks = [4242, 242]

    def feed_slots(f, st, instr):
        layout = layouts[f]
        if st == 8:
            return slot_word(8, type_index(layout, "trade"), instr,
                             [(field(layout, "trade", "size"), CMP_EQ, marks[f])], tmpl=8, psrc=OPD_BID_PX, poff=0,
                             qty=1 + f)
        if st == 12:
            return slot_word(12, type_index(layout, "quote"), instr,
                             [(field(layout, "quote", "bid_sz"), CMP_EQ, marks[f])], tmpl=12, psrc=OPD_TRD_PX,
                             poff=0, qty=1 + f)
        return None
    standard(s, ["A", "B"], instruments=4, feed_slots=feed_slots)
    rng = random.Random(41)
    for f, layout in enumerate(layouts):
        packets = []
        for seq in range(0, 120, 30):
            messages = []
            for m in range(30):
                mark = marks[f] if (m // 2) % 8 == 3 + 3 * (m % 2) else rng.randint(0, 200)
                if m % 2 == 0:
                    messages.append(message(layout, "quote", instr=3, bid_px=10000 * (f + 1) + seq + m,
                                            ask_px=10000 * (f + 1) + 100 + m, bid_sz=mark, ask_sz=5))
                else:
                    messages.append(message(layout, "trade", instr=3, price=30000 * (f + 1) + seq + m, size=mark))
            packets.append(messages)
        frame_pcap(out, "sp_same_instr_%d" % f, packet_frames(layout, packets, feed=f), 4 * PACKET_SPACING_NS)
    s.emit("feed sp_same_instr_0.pcap lines=a")
    s.emit("feed sp_same_instr_1.pcap lines=c")
    s.emit("drain")


@spread_case
def sp_leg(s, out):
    # Instrument 0 of feed 0 pairs with instrument 4 of feed 1 and back.
    # Strategies 1 and 5 name another leg, so their leg terms are false and
    # counted in LEG_MISS on every quote of their instrument.
    layouts = [LAYOUT_A, LAYOUT_B]
    legs = {
        0: {0: ([(OPD_LEG_BID, CMP_GT, 10050)], 4), 1: ([(OPD_LEG_ASK, CMP_LT, 10000)], 5),
            2: ([(OPD_EDGE_BUY, CMP_GT, 0)], 4), 3: ([(OPD_EDGE_SELL, CMP_GT, 0)], 4)},
        1: {4: ([(OPD_LEG_ASK, CMP_GT, 10100)], 0), 5: ([(OPD_LEG_BID, CMP_GE, 0)], 1)},
    }
    instr_of = [0, 4]

    def feed_slots(f, st, instr):
        if instr != instr_of[f] or st not in legs[f]:
            return None
        layout = layouts[f]
        terms, leg = legs[f][st]
        return slot_word(st, type_index(layout, "quote"), instr, terms, tmpl=st,
                         psrc=field(layout, "quote", "bid_px"), poff=0, qty=1, leg=leg)
    standard(s, ["A", "B"], instruments=8, feed_slots=feed_slots)
    s.comment("pairs, admin only")
    s.table(None, UNIT_TRG + 0, TBL_PAIR, 0, Bits().set(0, 14, 4).set(14, 1, 1))
    s.table(None, UNIT_TRG + 1, TBL_PAIR, 4, Bits().set(0, 14, 0).set(14, 1, 1))
    s.table(None, UNIT_TRG + 0, TBL_ARM, 0, read=True)
    rng = random.Random(51)
    for f, layout in enumerate(layouts):
        packets = []
        for n in range(16):
            bid = rng.randint(9950, 10100)
            packets.append([message(layout, "quote", instr=instr_of[f], bid_px=bid, ask_px=bid + rng.randint(1, 60),
                                    bid_sz=1, ask_sz=1)])
        frame_pcap(out, "sp_leg_%d" % f, packet_frames(layout, packets, feed=f), PACKET_SPACING_NS)
    s.comment("feed 0 quotes fall half-way between feed 1 quotes")
    s.emit("feed sp_leg_1.pcap lines=c")
    s.emit("wait 320")
    s.emit("feed sp_leg_0.pcap lines=a")
    s.emit("drain")
    s.comment("one leg miss for every quote on the instruments of strategies 1 and 5")
    for st, misses in ((0, 0), (1, 16), (5, 16)):
        s.read(Script.strat_window(st, 0x020C), val=misses)


@spread_case
def sp_both_fire(s, out):
    # Strategy 0 fires on both feeds in one cycle; feed 0's order goes first.
    layout = LAYOUT_A

    def slot_for(st, instr):
        if st != 0:
            return None
        return slot_word(0, type_index(layout, "quote"), instr, [(field(layout, "quote", "bid_sz"), CMP_EQ, 99)],
                         tmpl=0, psrc=field(layout, "quote", "bid_px"), poff=0, qty=1)
    standard(s, ["A", "A"], instruments=2, slot_for=slot_for)
    one_quote_packets(out, "sp_both_fire_0", layout, 8, 0, 10000, feed=0)
    one_quote_packets(out, "sp_both_fire_1", layout, 8, 0, 20000, feed=1)
    s.emit("feed sp_both_fire_0.pcap lines=a")
    s.emit("feed sp_both_fire_1.pcap lines=c")
    s.emit("drain")


@spread_case
def sp_bank_quiet(s, out):
    # Strategy 0 switches banks while one feed is busy and the other idle.
    # The switch completes, and its shadow writes are accepted afterwards.
    layout = LAYOUT_A
    row = row_of(s.build, 0, 0)

    def slot_at(offset):
        return slot_word(0, type_index(layout, "quote"), 0, [(field(layout, "quote", "bid_sz"), CMP_EQ, 7)],
                         tmpl=0, psrc=field(layout, "quote", "bid_px"), poff=offset, qty=1)

    standard(s, ["A", "A"], instruments=2, slot_for=lambda st, instr: slot_at(1) if st == 0 else None)
    for f in range(2):
        packets = [[message(layout, "quote", instr=0, bid_px=10000 + 1000 * f + seq + m, ask_px=12100,
                            bid_sz=7 if m % 10 == 9 else 8, ask_sz=1) for m in range(50)] for seq in range(0, 150, 50)]
        frame_pcap(out, "sp_bank_quiet_%d" % f, packet_frames(layout, packets, feed=f), 3 * PACKET_SPACING_NS)
    s.comment("shadow copies on both feeds, then a switch with feed 1 idle")
    for f in range(2):
        s.table(0, UNIT_TRG + f, TBL_SLOT, row, slot_at(100), err=0)
    s.emit("feed sp_bank_quiet_0.pcap lines=a")
    s.emit("wait 100")
    s.emit("switch 0")
    s.read(Script.strat_window(0, 0x0000))
    for f in range(2):
        s.table(0, UNIT_TRG + f, TBL_SLOT, row, slot_at(200), err=0)
    s.emit("drain")
    s.comment("the same with feed 0 idle")
    s.emit("feed sp_bank_quiet_1.pcap lines=c")
    s.emit("wait 100")
    s.emit("switch 0")
    s.read(Script.strat_window(0, 0x0000))
    for f in range(2):
        s.table(0, UNIT_TRG + f, TBL_SLOT, row, slot_at(300), err=0)
    s.emit("drain")


# ----------------------------------------------------------------------------
# Frame verdicts
# ----------------------------------------------------------------------------
def quote_at(instr, bid, size):
    return message(LAYOUT_A, "quote", instr=instr, bid_px=bid, ask_px=bid + 50, bid_sz=size, ask_sz=1)


def firing_slot(st, instr, size=99, tmpl=None, qty=1):
    return slot_word(st, type_index(LAYOUT_A, "quote"), instr, [(field(LAYOUT_A, "quote", "bid_sz"), CMP_EQ, size)],
                     tmpl=st if tmpl is None else tmpl, psrc=field(LAYOUT_A, "quote", "bid_px"), poff=0, qty=qty)


def long_template(s, st):
    """A 124-byte order, so that the frame spans a feed frame's verdict."""
    port = s.build["feed_ports"] + st // (s.build["sessions"] // s.build["order_ports"])
    load_template(s, port, st, order_template(st, length=124))


def counters(s, st, **want):
    offsets = dict(orders=0x200, rejects=0x204, aborted=0x210, late_fail=0x214, reason7=0x25C, reason8=0x260,
                   reason9=0x264, reason10=0x268)
    for name, value in want.items():
        s.read(Script.strat_window(st, offsets[name]), val=value)


def verdict_setup(s, limits=None):
    firing_setup(s, (0,), limits=limits)
    long_template(s, 0)


@case
def r6_fcs_on_wire(s, out):
    # The deciding quote is followed by seven more, so the feed frame's FCS
    # ends about 30 cycles after the deciding byte, while the 124-byte order
    # is on the wire. The order ends with an Error character and the session
    # numbers roll back for the repaired copy's order.
    verdict_setup(s)
    tail = [quote_at(0, 9000 + m, 5) for m in range(7)]
    s.emit("feed %s lines=a" % pcap_of(out, "r6_fcs_on_wire_0", [packet_payload(LAYOUT_A, 0, [quote_at(0, 10000, 99)])]))
    s.emit("drain")
    bad = pcap_of(out, "r6_fcs_on_wire_1", [packet_payload(LAYOUT_A, 1, [quote_at(0, 10001, 99)] + tail)])
    s.emit("feed %s lines=a bada=0" % bad)
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0x101)
    s.read(Script.feed_reg(0, 0x30), val=1)
    s.read(Script.feed_reg(0, 0x34), val=8)
    s.table(None, UNIT_TXB + s.build["feed_ports"], 1, 0, read=True)
    s.emit("clear 0")
    s.emit("feed %s lines=a" % pcap_of(out, "r6_fcs_on_wire_2",
                                       [packet_payload(LAYOUT_A, 1, [quote_at(0, 10002, 99)] + tail)]))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0x100)
    counters(s, 0, orders=2, aborted=1, late_fail=0, reason10=0)


def late_fail_case(s, out, name, kill):
    # The deciding quote is followed by 60 more, so the 124-byte order has
    # ended long before the feed frame's bad FCS.
    verdict_setup(s, limits={0: dict(kill=kill)})
    tail = [quote_at(0, 9000 + m, 5) for m in range(60)]
    s.emit("feed %s lines=a" % pcap_of(out, name + "_0", [packet_payload(LAYOUT_A, 0, [quote_at(0, 10000, 99)])]))
    s.emit("drain")
    s.emit("feed %s lines=a bada=0" % pcap_of(out, name + "_1",
                                              [packet_payload(LAYOUT_A, 1, [quote_at(0, 10001, 99)] + tail)]))
    s.emit("drain")
    s.emit("wait 1000")
    s.read(Script.strat_reg(0, 0x30), val=kill | (kill >> 1))
    s.read(Script.strat_window(0, 0x0000), val=(kill >> 1) << 2)
    s.emit("clear 0")
    s.comment("the repaired copy fires again, and a killed strategy rejects it")
    s.emit("feed %s lines=a" % pcap_of(out, name + "_2",
                                       [packet_payload(LAYOUT_A, 1, [quote_at(0, 10002, 99)] + tail)]))
    s.emit("drain")
    s.write(Script.strat_reg(0, 0x30), kill & 2)
    s.emit("feed %s lines=a" % pcap_of(out, name + "_3", [packet_payload(LAYOUT_A, 62, [quote_at(0, 10003, 99)])]))
    s.emit("drain")
    if kill:
        counters(s, 0, orders=3, late_fail=1, aborted=0, rejects=1, reason7=1)
    else:
        counters(s, 0, orders=4, late_fail=1, aborted=0, rejects=0)


@case
def r6_fcs_late(s, out):
    late_fail_case(s, out, "r6_fcs_late", 0)


@case
def r6_fcs_late_kill(s, out):
    late_fail_case(s, out, "r6_fcs_late_kill", 2)


@case
def r6_bad_queued(s, out):
    # Four quotes in a row fire strategy 0. The first order is on the wire
    # when the frame's bad FCS arrives and is aborted, and the three behind
    # it in the queue are dropped with reason 10.
    verdict_setup(s)
    burst = [quote_at(0, 10000 + m, 99) for m in range(4)] + [quote_at(0, 9000, 5)]
    s.emit("feed %s lines=a bada=0" % pcap_of(out, "r6_bad_queued_0", [packet_payload(LAYOUT_A, 0, burst)]))
    s.emit("drain")
    s.emit("clear 0")
    s.emit("feed %s lines=a" % pcap_of(out, "r6_bad_queued_1", [packet_payload(LAYOUT_A, 0, burst)]))
    s.emit("drain")
    counters(s, 0, orders=4, aborted=1, rejects=3, reason10=3)


@case
def s6_tag_reuse(s, out):
    # The order waits in its queue while order port 0 is in soft reset, and
    # line A carries 270 duplicate frames. The frames around the 256th,
    # which reuse the order's frame tag, fail their FCS. The order keeps its
    # good verdict and is sent whole once the port returns.
    verdict_setup(s)
    order_port = s.build["feed_ports"]
    s.write(0x0008, 1 << order_port)
    s.emit("feed %s lines=a" % pcap_of(out, "s6_tag_reuse_0", [packet_payload(LAYOUT_A, 0, [quote_at(0, 10000, 99)])]))
    s.emit("wait 200")
    dups = [packet_payload(LAYOUT_A, 0, [message(LAYOUT_A, "beat")]) for _ in range(270)]
    s.emit("feed %s lines=a bada=%s" % (pcap_of(out, "s6_tag_reuse_1", dups, spacing=None),
                                        ",".join(str(i) for i in range(245, 266))))
    s.emit("quiet 100")
    s.emit("wait 100")
    s.write(0x0008, 0)
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0)
    s.read(Script.feed_reg(0, 0x1C), val=270)
    counters(s, 0, orders=1, aborted=0, late_fail=0, reason10=0)


def leg_bid_slot(f, st, instr):
    """Strategy 0 on instrument 0 of feed 0, firing on bid size 99 while the leg bid is above 10050."""
    if f != 0 or st != 0 or instr != 0:
        return None
    return slot_word(0, type_index(LAYOUT_A, "quote"), 0,
                     [(OPD_LEG_BID, CMP_GT, 10050), (field(LAYOUT_A, "quote", "bid_sz"), CMP_EQ, 99)],
                     tmpl=0, psrc=field(LAYOUT_A, "quote", "bid_px"), poff=0, qty=1, leg=4)


@spread_case
def s1_leg_bad(s, out):
    # Strategy 0 on feed 0 reads the leg bid of instrument 4 on feed 1. The
    # feed 1 frame that set it is still arriving when the feed 0 quote
    # decides, and it fails its FCS five cycles later, so the order is
    # dropped with reason 10 before its Start (or cut, if granted already).
    standard(s, [LAYOUT_A, LAYOUT_A], instruments=8, feed_slots=leg_bid_slot)
    s.table(None, UNIT_TRG + 0, TBL_PAIR, 0, Bits().set(0, 14, 4).set(14, 1, 1))
    leg_messages = [quote_at(4, 10100, 5)] + [message(LAYOUT_A, "beat")] * 12
    leg = pcap_of(out, "s1_leg_bad_1", [packet_payload(LAYOUT_A, 0, leg_messages)], spacing=None, feed=1)
    own = pcap_of(out, "s1_leg_bad_0", [packet_payload(LAYOUT_A, 0, [quote_at(0, 10000, 99)])], spacing=None)
    s.emit("feed %s lines=c bada=0" % leg)
    s.emit("feed %s lines=a delay=10" % own)
    s.emit("drain")
    s.read(Script.feed_reg(1, 0x00), val=0x101)
    s.read(Script.strat_window(0, 0x200), val=0)
    s.comment("with feed 1 stale the leg term is false")
    own = pcap_of(out, "s1_leg_bad_2", [packet_payload(LAYOUT_A, 1, [quote_at(0, 10001, 99)])], spacing=None)
    s.emit("feed %s lines=a" % own)
    s.emit("drain")
    s.emit("clear 1")
    leg = pcap_of(out, "s1_leg_bad_3", [packet_payload(LAYOUT_A, 0, [quote_at(4, 10100, 5)])], spacing=None, feed=1)
    own = pcap_of(out, "s1_leg_bad_4", [packet_payload(LAYOUT_A, 2, [quote_at(0, 10002, 99)])], spacing=None)
    s.emit("feed %s lines=c" % leg)
    s.emit("drain")
    s.emit("feed %s lines=a" % own)
    s.emit("drain")
    s.read(Script.strat_window(0, 0x200), val=1)


@spread_case
def s1_leg_idle(s, out):
    # The feed 1 packet that writes the leg bid of instrument 4 carries 48
    # bytes after its one message, so the leg feed has delivered its last
    # message while the frame is still on the wire. A bad copy is rolled
    # back, so every round sends the packet at sequence 0 again. Strategy 0's feed 0 quote decides at a range of
    # offsets from that payload end, before and after the frame's bad FCS.
    # The leg entry is put back to 9990 before each round, so an order can
    # fire only on the bad frame's value and must never go out whole. A last
    # round with a good leg frame sends its order.
    standard(s, [LAYOUT_A, LAYOUT_A], instruments=8, feed_slots=leg_bid_slot)
    s.table(None, UNIT_TRG + 0, TBL_PAIR, 0, Bits().set(0, 14, 4).set(14, 1, 1))
    delays = [4, 6, 8, 10, 12, 14, 16, 18]
    for n, delay in enumerate(delays + [10]):
        good = n == len(delays)
        s.table(None, UNIT_BOOK + 1, 0, 4, book_word(9990, 10, 10010, 10, 10000, 1, 0))
        leg_payload = packet_payload(LAYOUT_A, 0, [quote_at(4, 10100 + n, 5), bytes(48)], count=1)
        leg = pcap_of(out, "s1_leg_idle_%d_leg" % n, [leg_payload], spacing=None, feed=1)
        own_payload = packet_payload(LAYOUT_A, n, [quote_at(0, 10000 + n, 99)])
        own = pcap_of(out, "s1_leg_idle_%d" % n, [own_payload], spacing=None)
        s.emit("quiet 50")
        s.emit("feed %s lines=c%s" % (leg, "" if good else " bada=0"))
        s.emit("feed %s lines=a delay=%d" % (own, delay))
        s.emit("drain")
        s.emit("clear 1")
    s.read(Script.strat_window(0, 0x200), val=1)


# ----------------------------------------------------------------------------
# Gaps, stale state and dead lines
# ----------------------------------------------------------------------------
def arb_setup(s, hole_timeout=0):
    firing_setup(s, (0,))
    if hole_timeout:
        s.write(Script.feed_reg(0, 0x0C), hole_timeout)


def four_quotes(first, count, price=9000):
    """Packets of four quotes from sequence `first`; the second of each fires."""
    frames = []
    for n in range(count):
        seq = first + 4 * n
        msgs = [quote_at(0, price + seq + m, 99 if m == 1 else 5) for m in range(4)]
        frames.append(packet_payload(LAYOUT_A, seq, msgs))
    return frames


def gap_regs(s, status, count, first=None, last=None):
    s.read(Script.feed_reg(0, 0x00), val=status)
    s.read(Script.feed_reg(0, 0x20), val=count)
    if first is not None:
        s.read(Script.feed_reg(0, 0x30), val=first)
        s.read(Script.feed_reg(0, 0x34), val=last)


@case
def ab_lost_both(s, out):
    # Packet 3 (messages 12 to 15) is lost on both lines. Line B's packet 4
    # passes the hole, the feed goes stale with generation 1 and nothing
    # fires until the host clears that generation. A clear naming
    # generation 0 is ignored.
    arb_setup(s)
    frames = four_quotes(0, 12)
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ab_lost_both_0", frames[:3] + frames[4:8]))
    s.emit("drain")
    gap_regs(s, 0x101, 1, 12, 15)
    s.emit("clear 0 old=1")
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ab_lost_both_1", frames[8:10]))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0x101)
    s.emit("clear 0")
    s.read(Script.feed_reg(0, 0x00), val=0x100)
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ab_lost_both_2", frames[10:]))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x18), val=44)
    counters(s, 0, orders=5)


@case
def ab_stale_gen(s, out):
    # Two gaps before the host reads STATUS. A clear naming the first
    # generation leaves the feed stale, one naming the second clears it.
    arb_setup(s)
    frames = four_quotes(0, 10)
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ab_stale_gen_0", frames[:2] + frames[3:5] + frames[6:8]))
    s.emit("drain")
    gap_regs(s, 0x201, 2, 20, 23)
    s.emit("clear 0 old=1")
    s.read(Script.feed_reg(0, 0x00), val=0x201)
    s.emit("clear 0")
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ab_stale_gen_1", frames[8:]))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0x200)
    counters(s, 0, orders=4)


@case
def ab_hole_timeout(s, out):
    # Line A alone, packet 3 missing. The hole turns into a gap when
    # HOLE_TIMEOUT (5,000 cycles) has run from packet 4's verdict.
    arb_setup(s, hole_timeout=5000)
    frames = four_quotes(0, 7)
    s.emit("feed %s lines=a" % pcap_of(out, "ab_hole_timeout", frames[:3] + frames[4:]))
    s.emit("wait 6500")
    s.read(Script.feed_reg(0, 0x00), val=0)
    s.emit("wait 3000")
    gap_regs(s, 0x101, 1, 12, 15)
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x18), val=24)
    counters(s, 0, orders=3)


@case
def ab_hole_wait(s, out):
    # With HOLE_TIMEOUT at 0 the hole waits for line B, however long.
    arb_setup(s)
    frames = four_quotes(0, 7)
    s.emit("feed %s lines=a" % pcap_of(out, "ab_hole_wait_a", frames[:3] + frames[4:]))
    s.emit("wait 30000")
    s.read(Script.feed_reg(0, 0x00), val=0)
    s.read(Script.feed_reg(0, 0x18), val=12)
    s.emit("feed %s lines=b" % pcap_of(out, "ab_hole_wait_b", frames[3:4]))
    s.emit("drain")
    gap_regs(s, 0, 0)
    s.read(Script.feed_reg(0, 0x18), val=28)
    counters(s, 0, orders=7)


@case
def ab_buffer_full(s, out):
    # Line A alone, packet 0 missing, then packets of 86 quotes (1,392 bytes).
    # Five fit line A's 8 KiB buffer and the sixth does not: it is dropped
    # and the hole becomes a gap. The packet after it opens a hole that the
    # timer closes. The feed stays stale from the first gap, so no order
    # goes out.
    arb_setup(s, hole_timeout=3000)
    s.emit("allow no_orders")
    frames, seq = [], 0
    for n in range(8):
        msgs = [quote_at(0, 9000 + seq + m, 99 if m == 1 else 5) for m in range(86)]
        frames.append(packet_payload(LAYOUT_A, seq, msgs))
        seq += 86
    s.emit("feed %s lines=a" % pcap_of(out, "ab_buffer_full", frames[1:], spacing=None))
    s.emit("wait 8000")
    s.emit("drain")
    gap_regs(s, 0x201, 2, 6 * 86, 7 * 86 - 1)
    s.read(Script.feed_reg(0, 0x18), val=6 * 86)


def dead_line_case(s, out, name, dead):
    # Line `dead` is silent while the other line carries 46 packets of 91
    # messages, so it falls 4,096 messages behind and is dead. A packet lost
    # on the live line is then a gap at once. The host returns the dead line
    # to service, and it alone carries on from committed H.
    live = "b" if dead == "a" else "a"
    dead_bit = 1 << (16 if dead == "a" else 17)
    frames = [packet_payload(LAYOUT_A, 91 * n, [quote_at(0, 9000 + m, 5) for m in range(91)]) for n in range(50)]
    s.emit("feed %s lines=%s" % (pcap_of(out, name + "_0", frames[:46], spacing=None), live))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=dead_bit)
    if dead == "a":
        # a dead line A leaves the feed fresh
        s.read(Script.feed_reg(0, 0x20), val=0)
    s.emit("feed %s lines=%s" % (pcap_of(out, name + "_1", frames[47:48]), live))
    s.emit("drain")
    gap_regs(s, dead_bit | 0x101, 1, 46 * 91, 47 * 91 - 1)
    s.emit("clear 0 dead=%s" % dead)
    s.read(Script.feed_reg(0, 0x00), val=0x100)
    s.emit("feed %s lines=%s" % (pcap_of(out, name + "_2", four_quotes(48 * 91, 3)), dead))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0x100)
    s.read(Script.feed_reg(0, 0x18), val=47 * 91 + 12)
    counters(s, 0, orders=3)


@case
def ab_dead_line(s, out):
    arb_setup(s)
    dead_line_case(s, out, "ab_dead_line", "b")


@case
def ab_dead_line_a(s, out):
    # The gap's cause is 2, and the strategy ring holds its records.
    arb_setup(s)
    strat_ring(s, 0, 6)
    dead_line_case(s, out, "ab_dead_line_a", "a")
    s.emit("rings")
    s.emit("records 0 kind=8 count=1 seq=%d line=0 cause=6" % (46 * 91))
    s.emit("records 0 kind=4 count=1 seq=%d cause=2" % (46 * 91))


@case
def held_cross_feed(s, out):
    # Line A of feed 0 loses packet 2, so packets 3 to 5 wait in its elastic
    # buffer until line B, about three packets behind, delivers packet 2.
    # Meanwhile strategy 0 fires on feed 1, and those orders go out first
    # although their deciding bytes reach the pins after those of the held
    # packets. The spread build fires on both feeds, the quote build on
    # feed 0 alone.
    firing_setup(s, (0,))
    frames = four_quotes(0, 6)
    s.emit("feed %s lines=a" % pcap_of(out, "held_cross_feed_a", frames[:2] + frames[3:]))
    s.emit("feed %s lines=b skew=2000" % pcap_of(out, "held_cross_feed_b", frames))
    orders = 6
    if s.build["feeds"] > 1:
        name = pcap_of(out, "held_cross_feed_c", four_quotes(0, 6), spacing=300, feed=1)
        s.emit("wait 2000")
        s.emit("feed %s lines=c" % name)
        orders += 6
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x00), val=0)
    s.read(Script.feed_reg(0, 0x18), val=24)
    counters(s, 0, orders=orders)


@case
def ab_bad_decoded(s, out):
    # Packet 3 fails its FCS on line A after it was decoded: H returns to
    # 12, messages 12 to 15 are reported as a bad range, and line B's copy
    # repairs the feed, which stays stale until cleared.
    arb_setup(s)
    frames = four_quotes(0, 10)
    s.emit("feed %s lines=ab skew=150 bada=3" % pcap_of(out, "ab_bad_decoded_0", frames[:6]))
    s.emit("drain")
    gap_regs(s, 0x101, 1, 12, 15)
    s.emit("clear 0")
    s.emit("feed %s lines=ab skew=150" % pcap_of(out, "ab_bad_decoded_1", frames[6:]))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x18), val=44)
    counters(s, 0, orders=7)


@case
def ab_corrupt_seq(s, out):
    # Line A's copy of packet 5 carries sequence 1,000 and a bad FCS. It is
    # held with its verdict pending for the length of a long frame while a
    # 50-cycle hole timer could run, and must cause no gap. Line B's copy is
    # decoded and the feed never goes stale.
    arb_setup(s, hole_timeout=50)
    frames = four_quotes(0, 8)
    corrupt = bytearray(packet_payload(LAYOUT_A, 1000, [quote_at(0, 7000 + m, 5) for m in range(85)]))
    a_line = frames[:5] + [bytes(corrupt)] + frames[6:]
    b_line = frames
    s.emit("feed %s lines=a bada=5" % pcap_of(out, "ab_corrupt_seq_a", a_line))
    s.emit("feed %s lines=b skew=150" % pcap_of(out, "ab_corrupt_seq_b", b_line))
    s.emit("drain")
    gap_regs(s, 0, 0)
    s.read(Script.feed_reg(0, 0x18), val=32)
    counters(s, 0, orders=8)


@case
def ab_held_bad(s, out):
    # Line A misses packet 3, and its held packet 4 fails its FCS: it is
    # discarded with no gap. Line B, 150 cycles behind, fills both.
    arb_setup(s)
    frames = four_quotes(0, 8)
    s.emit("feed %s lines=a bada=3" % pcap_of(out, "ab_held_bad_a", frames[:3] + frames[4:]))
    s.emit("feed %s lines=b skew=150" % pcap_of(out, "ab_held_bad_b", frames))
    s.emit("drain")
    gap_regs(s, 0, 0)
    s.read(Script.feed_reg(0, 0x18), val=32)
    counters(s, 0, orders=8)


@case
def ab_held_rollback(s, out):
    # Line A misses packet 3 and holds packet 4. Line B's packet 3 is decoded
    # and fails its FCS, so H returns to 12 and A's packet 4 stays held. B's
    # good packet 4 then passes the hole: a bad range and a gap, generation 2.
    arb_setup(s)
    frames = four_quotes(0, 8)
    s.emit("feed %s lines=a" % pcap_of(out, "ab_held_rollback_a", frames[:3] + frames[4:]))
    s.emit("feed %s lines=b skew=300 badb=3" % pcap_of(out, "ab_held_rollback_b", frames))
    s.emit("drain")
    gap_regs(s, 0x201, 2, 12, 15)
    s.read(Script.feed_reg(0, 0x18), val=32)


@case
def ab_reorder(s, out):
    # Line A sends packet 4 before packet 3 and line B is silent. Packet 3
    # waits behind packet 4 in A's buffer, the hole timer turns the hole into
    # a gap, and packet 3 is then a duplicate.
    arb_setup(s, hole_timeout=2000)
    frames = four_quotes(0, 6)
    s.emit("feed %s lines=a" % pcap_of(out, "ab_reorder", frames[:3] + [frames[4], frames[3]] + frames[5:]))
    s.emit("wait 6000")
    s.emit("drain")
    gap_regs(s, 0x101, 1, 12, 15)
    s.read(Script.feed_reg(0, 0x1C), val=1)
    s.read(Script.feed_reg(0, 0x18), val=20)


@case
def ab_timer_rollback(s, out):
    # Line A misses packet 4 and holds packet 5 with a 1,500-cycle hole timer
    # running. Line B's packet 4 is decoded and fails its FCS, which rolls H
    # back without moving committed H, so the timer keeps its start and
    # expires about 1,500 cycles after packet 5, not after the rollback.
    arb_setup(s, hole_timeout=1500)
    frames = four_quotes(0, 7)
    s.emit("feed %s lines=a" % pcap_of(out, "ab_timer_rollback_a", frames[:4] + frames[5:]))
    s.emit("feed %s lines=b skew=3300 badb=0" % pcap_of(out, "ab_timer_rollback_b", frames[4:5]))
    s.emit("wait 4500")
    gap_regs(s, 0x201, 2, 16, 19)
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x18), val=28)


BOTH_BAD_SKEWS = (0, 12, 1, 2, 1, 3, 1, 2)


@case
def ab_both_bad(s, out):
    # Both copies of the middle packet of three fail their FCS, and line B's
    # copy waits behind line A's decoded copy. A's bad verdict takes its
    # cycle for the rollback, so B's copy is decided in the next cycle. A
    # copy whose own verdict has arrived by then is dropped as bad, a single
    # cause, and a later one is decoded again and is a second bad range. The
    # good packet after the pair passes the hole on both lines, which is a
    # gap. PCS gap cycles fall differently on the two lines, so B's verdict
    # trails A's by the skew give or take a cycle. The rounds with a skew of
    # 0 and 12 have known counts, and the others are compared with the model.
    arb_setup(s)
    seq, generation = 0, 0
    for number, skew in enumerate(BOTH_BAD_SKEWS):
        frames = four_quotes(seq, 3, price=9000 + 100 * number)
        name = pcap_of(out, "ab_both_bad_%d" % number, frames)
        s.emit("feed %s lines=ab skew=%d badfcs=1" % (name, skew))
        s.emit("drain")
        if generation is not None and skew in (0, 12):
            generation += 2 if skew == 0 else 3
            gap_regs(s, generation << 8 | 1, generation, seq + 4, seq + 7)
        else:
            generation = None
            for offset in (0x00, 0x20, 0x30, 0x34):
                s.read(Script.feed_reg(0, offset))
        s.emit("clear 0")
        seq += 12
    s.read(Script.feed_reg(0, 0x18))
    counters(s, 0, orders=len(BOTH_BAD_SKEWS), aborted=len(BOTH_BAD_SKEWS))


def cut_frame(payload, length, feed=0):
    """A feed frame whose UDP payload is the first bytes of a packet, padded to the minimum frame."""
    from scapy.all import Padding
    frame = feed_frame(payload[:length], feed=feed)
    if len(frame) < 60:
        frame = frame / Padding(load=bytes(60 - len(frame)))
    return frame


def ab_cut_case(s, out, name, lengths):
    # Line A's copies of packets 1 and 3 end `lengths` bytes into their
    # payload, with both header fields complete, and hold H when decided. H
    # moves past their four messages, none of which is delivered, and line
    # B's whole copies 300 cycles later are duplicates like every other B
    # copy. No gap is reported and the feed stays fresh. A copy that ends
    # after a message's length field counts in TRUNC, which the model checks.
    arb_setup(s)
    strat_ring(s, 0, 6)
    payloads = four_quotes(0, 6)
    line_a = [feed_frame(p) for p in payloads]
    line_a[1] = cut_frame(payloads[1], lengths[0])
    line_a[3] = cut_frame(payloads[3], lengths[1])
    s.emit("feed %s lines=a" % frame_pcap(out, name + "_a", line_a, PACKET_SPACING_NS))
    s.emit("feed %s lines=b skew=300" % pcap_of(out, name + "_b", payloads))
    s.emit("drain")
    gap_regs(s, 0, 0)
    s.emit("next-seq 0 val=24")
    s.read(Script.feed_reg(0, 0x1C), val=6)
    s.read(Script.feed_reg(0, 0x18), val=16)
    s.read(Script.feed_reg(0, 0x28))
    counters(s, 0, orders=4)
    s.emit("rings")
    s.emit("records 0 kind=4 count=0")
    s.emit("records 0 kind=5 count=0")


@case
def ab_cut_header(s, out):
    # Layout A: the count field ends at payload byte 9. One copy ends right
    # after it, in the count field's beat, and one inside the rest of the
    # 16-byte header.
    ab_cut_case(s, out, "ab_cut_header", (10, 14))


@case
def ab_cut_first_beat(s, out):
    # Layout A: the first message byte is payload byte 16, in lane 2 of the
    # beat that holds bytes 14 to 17. One copy ends with the first message's
    # length and type bytes, one just before the message.
    ab_cut_case(s, out, "ab_cut_first_beat", (18, 16))


# ----------------------------------------------------------------------------
# Event and session rings
# ----------------------------------------------------------------------------
STRAT_RING_BASE = 0x100000000
SESSION_RING_BASE = 0x200000000


def strat_ring(s, st, log2_size, base=None):
    base = STRAT_RING_BASE + 0x100000 * st if base is None else base
    s.write(Script.strat_window(st, 0x20), base & 0xFFFFFFFF)
    s.write(Script.strat_window(st, 0x24), base >> 32)
    s.write(Script.strat_window(st, 0x28), log2_size)
    s.write(Script.strat_window(st, 0x34), 1)


def session_ring(s, session, log2_size):
    base = SESSION_RING_BASE + 0x100000 * session
    reg = 0x2000 + 32 * session
    s.write(reg + 0x08, base & 0xFFFFFFFF)
    s.write(reg + 0x0C, base >> 32)
    s.write(reg + 0x10, log2_size)
    s.write(reg + 0x1C, 1)


@case
def ring_wrap(s, out):
    # Strategy 0 sends 40 orders into a 16-record ring and strategy 1, killed,
    # rejects the same 40 triggers. The host moves both tails every few
    # packets, so each ring wraps and its phase bit flips on every pass.
    firing_setup(s, (0, 1), limits={1: dict(kill=1)})
    strat_ring(s, 0, 4)
    strat_ring(s, 1, 4)
    session_ring(s, 0, 4)
    frames = [packet_payload(LAYOUT_A, n, [quote_at(0, 10000 + n, 99)]) for n in range(40)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_wrap", frames))
    for _ in range(12):
        s.emit("wait 2500")
        s.emit("ring-tail strategy 0")
        s.emit("ring-tail strategy 1")
        s.emit("ring-tail session 0")
    s.emit("drain")
    s.emit("rings")
    s.read(Script.strat_window(0, 0x218), val=0)
    s.read(Script.strat_window(0, 0x2C), val=40)
    s.read(0x2000 + 0x14, val=40)
    counters(s, 1, rejects=40, reason7=40)


@case
def ring_full(s, out):
    # Strategy 0's ring holds 8 records and the host never reads it: the
    # first 8 sent records are written and the other 12 dropped and counted.
    # The orders themselves go out untouched.
    firing_setup(s, (0,))
    strat_ring(s, 0, 3)
    session_ring(s, 0, 6)
    frames = [packet_payload(LAYOUT_A, n, [quote_at(0, 10000 + n, 99)]) for n in range(20)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_full", frames))
    s.emit("drain")
    s.emit("rings")
    s.read(Script.strat_window(0, 0x218), val=12)
    s.read(Script.strat_window(0, 0x2C), val=8)
    counters(s, 0, orders=20)


@case
def ring_session_full(s, out):
    # Session 0's ring holds 4 records and is not read, so after 4 frames the
    # session gets no grant. Orders 5 to 8 wait in strategy 0's queue and
    # orders 9 and 10 find it full. Once the host moves the tail the queued
    # orders go out, and the ring holds one record for each of the 8 frames.
    firing_setup(s, (0,))
    s.emit("allow queue_full")
    session_ring(s, 0, 2)
    frames = [packet_payload(LAYOUT_A, n, [quote_at(0, 10000 + n, 99)]) for n in range(10)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_session_full", frames))
    s.emit("wait 8000")
    s.read(Script.strat_window(0, 0x200), val=4)
    s.read(0x2000 + 0x14, val=4)
    s.emit("ring-tail session 0")
    s.emit("wait 1000")
    s.emit("drain")
    s.emit("rings")
    s.read(0x2000 + 0x14, val=8)
    counters(s, 0, orders=8, rejects=2, reason8=2)


@case
def ring_session_random(s, out):
    # Session 0 has the smallest ring (4 records) and session 1 a ring of
    # 1,024, both on order port 0, and the host moves each tail by a random
    # number of records at random times. Orders of strategies 0 and 1 and
    # host frames run on both sessions, and strategy 4 fires on session 4 of
    # the other port. Every frame has exactly one record, in order, and an
    # order on an idle port meets the reaction target whatever session 0's
    # ring holds.
    other = s.build["strats"] // 2
    firing = (0, 1, other)
    firing_setup(s, firing, slot=lambda st, instr: firing_slot(st, instr, size=97 + firing.index(st)))
    s.emit("allow queue_full")
    session_ring(s, 0, 2)
    session_ring(s, 1, 10)
    session_ring(s, other, 4)
    for session in (0, 1, other):
        s.emit("ring-tail-random session %d period=150" % session)
    rng = random.Random(98)
    frames = []
    for n in range(160):
        msgs = [quote_at(0, 10000 + n, rng.choice([5, 5, 97, 98, 99])) for _ in range(4)]
        frames.append(packet_payload(LAYOUT_A, 4 * n, msgs))
    s.emit("feed %s lines=a" % pcap_of(out, "ring_session_random", frames, spacing=1500))
    for n in range(6):
        s.emit("wait %d" % (3000 + 1000 * n))
        host = [host_tcp(10 + 7 * n), host_udp(72)]
        s.emit("host %s session=%d" % (frame_pcap(out, "ring_session_random_%d" % n, host), n % 2))
    s.emit("drain")
    s.emit("rings")


@case
def ring_gap(s, out):
    # A packet lost on both lines: every strategy with a ring gets the gap
    # record (cause 1, messages 12 to 15) and a stale record.
    arb_setup(s)
    strat_ring(s, 0, 5)
    strat_ring(s, 3, 5)
    frames = four_quotes(0, 8)
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ring_gap", frames[:3] + frames[4:]))
    s.emit("drain")
    s.emit("rings")
    gap_regs(s, 0x101, 1, 12, 15)


# ----------------------------------------------------------------------------
# Random loss and bit errors, and line rate with every slot armed
# ----------------------------------------------------------------------------
def random_loss(s, name):
    # Six bursts with random loss and bit errors on both lines. The host
    # clears a stale feed between bursts.
    standard(s, "A")
    for f in range(s.build["feeds"]):
        s.write(Script.feed_reg(f, 0x0C), 4000)
    s.emit("orders-pcap %s_orders.pcap" % name)
    for _ in range(6):
        s.emit("gen burst16 instruments=32 packets=200 skew=200")
        s.emit("wait 5000")
        s.emit("drain")
        for f in range(s.build["feeds"]):
            s.emit("clear %d" % f)


@case
def ab_random(s, out):
    random_loss(s, "ab_random")


# Both feeds carry the same generated messages, so one strategy fires on both
# feeds within a cycle or two, with orders that differ only in their deciding
# frame.
@spread_case
def ab_random_cross_feed(s, out):
    random_loss(s, "ab_random_cross_feed")


@spread_case
def ab_random_twin_orders(s, out):
    random_loss(s, "ab_random_twin_orders")


@spread_case
def ab_random_held_order(s, out):
    random_loss(s, "ab_random_held_order")


def full_slot(build, way, row, instr):
    """Fires on about one quote or trade in 60, from a size field."""
    owner = row // (ROWS // build["strats"])
    quote = (row + way) % 2 == 0
    tname = "quote" if quote else "trade"
    size_field = field(LAYOUT_A, tname, "bid_sz" if quote else "size")
    price_field = field(LAYOUT_A, tname, "bid_px" if quote else "price")
    return slot_word(owner, type_index(LAYOUT_A, tname), instr, [(size_field, CMP_GT, 65535 - 1100)], tmpl=owner,
                     psrc=price_field, poff=way, qty=1 + way, side=way & 1)


ARMED_INSTRUMENTS = ROWS
UNARMED_INSTRUMENTS = 64


def full_arming(s):
    """Every one of the 4,096 slots armed, on instruments 0 to 511.

    Instrument i uses row (i + 64k) mod 512 in way k, so each row of each way
    fires on exactly one instrument. Instruments 512 to 575 are not armed.
    """
    build = s.build
    armed, unarmed = ARMED_INSTRUMENTS, UNARMED_INSTRUMENTS
    standard(s, "A", instruments=0)
    for f in range(build["feeds"]):
        for instr in range(armed + unarmed):
            s.table(None, UNIT_BOOK + f, 0, instr, book_word(9990, 10, 10010, 10, 10000, 1, 0))
            s.table(None, UNIT_TRG + f, TBL_PAIR, instr, Bits())
            for way in range(WAYS):
                row = (instr + 64 * way) % ROWS
                s.table(None, UNIT_TRG + f, TBL_ARM, instr,
                        Bits().set(0, 1, int(instr < armed)).set(1, 3, way).set(4, 9, row))
        for instr in range(armed):
            for way in range(WAYS):
                row = (instr + 64 * way) % ROWS
                s.table(None, UNIT_TRG + f, TBL_SLOT, way << 9 | row, full_slot(build, way, row, instr))
    for st in range(build["strats"]):
        s.emit("switch %d" % st)


@case
def line_rate(s, out):
    # Packets of 1 to 91 messages over armed and unarmed instruments, line B
    # up to 300 cycles behind line A.
    s.emit("allow queue_full")
    full_arming(s)
    s.emit("orders-pcap line_rate_orders.pcap")
    s.emit("gen burst16 instruments=%d packets=1000 most=91 skew=300" % (ARMED_INSTRUMENTS + UNARMED_INSTRUMENTS))
    s.emit("drain")
    s.emit("lossless")


# ----------------------------------------------------------------------------
# Host frames
# ----------------------------------------------------------------------------
HOST_MAC = dict(dst="02:00:00:00:30:01", src="02:00:00:00:40:01")


def host_tcp(payload_len, seq=0, sport=50000):
    from scapy.all import IP, TCP, Raw
    return (Ether(**HOST_MAC) / IP(src="10.1.0.100", dst="10.2.0.1", ttl=64, id=0, flags="DF") /
            TCP(sport=sport, dport=9000, flags="PA", seq=seq, ack=0x2000, window=0x4000) /
            Raw(bytes(n & 0xFF for n in range(payload_len))))


def host_udp(length, dport=7000, dst="10.2.0.1"):
    from scapy.all import IP, Raw
    return (Ether(**HOST_MAC) / IP(src="10.1.0.100", dst=dst, ttl=64, id=0, flags="DF") /
            UDP(sport=50001, dport=dport) / Raw(bytes(length - 42)))


def host_arp():
    from scapy.all import ARP, Padding
    return Ether(dst="ff:ff:ff:ff:ff:ff", src=HOST_MAC["src"]) / ARP(psrc="10.1.0.100", pdst="10.2.0.1") / Padding(
        load=bytes(18))


def host_setup(s):
    firing_setup(s, (0,))
    session_ring(s, 0, 6)
    s.emit("host-rx on")


@case
def host_tx(s, out):
    # Host frames on session 0 go out between strategy 0's orders. New TCP
    # frames take SND_NXT and IPID, a retransmission keeps its sequence
    # number and a UDP frame takes IPID only. A 129-byte frame is refused,
    # and a frame for feed port 0 passes unpatched.
    order_port = s.build["feed_ports"]
    host_setup(s)
    s.emit("orders-pcap host_tx_orders.pcap")
    s.emit("feed %s lines=a" % pcap_of(out, "host_tx_feed", four_quotes(0, 8)))
    s.emit("wait 300")
    s.emit("host %s session=0" % frame_pcap(out, "host_tx_tcp", [host_tcp(6), host_tcp(30), host_tcp(70)]))
    s.emit("wait 700")
    s.emit("host %s session=0 retx=1" % frame_pcap(out, "host_tx_retx", [host_tcp(20, seq=0x10000000)]))
    s.emit("host %s session=0" % frame_pcap(out, "host_tx_udp", [host_udp(72)]))
    s.emit("wait 700")
    s.emit("host %s session=0" % frame_pcap(out, "host_tx_long", [host_tcp(75)]))
    s.emit("host %s session=0" % frame_pcap(out, "host_tx_tcp2", [host_tcp(40), host_tcp(12)]))
    s.emit("host %s port=0" % frame_pcap(out, "host_tx_feed_port", [host_udp(80)]))
    s.emit("drain")
    s.read(Script.port_reg(order_port, 0x1C), val=1)
    s.read(Script.port_reg(0, 0x14), val=1)
    s.read(Script.port_reg(order_port, 0x14), val=8 + 7)
    counters(s, 0, orders=8)
    s.emit("rings")


@case
def host_tx_arp(s, out):
    # An ARP frame on session 0 passes unpatched and writes a session record.
    order_port = s.build["feed_ports"]
    host_setup(s)
    s.emit("feed %s lines=a" % pcap_of(out, "host_tx_arp_feed", four_quotes(0, 2)))
    s.emit("wait 300")
    s.emit("host %s session=0" % frame_pcap(out, "host_tx_arp", [host_tcp(10), host_arp(), host_tcp(10)]))
    s.emit("drain")
    s.read(Script.port_reg(order_port, 0x14), val=2 + 3)
    s.emit("rings")


@case
def host_tx_port(s, out):
    # A frame without a session, addressed by port to the second order port,
    # is granted by that port's scheduler and passes unpatched.
    order_port = s.build["feed_ports"]
    host_setup(s)
    s.emit("feed %s lines=a" % pcap_of(out, "host_tx_port_feed", four_quotes(0, 2)))
    s.emit("wait 300")
    s.emit("host %s port=%d" % (frame_pcap(out, "host_tx_port", [host_tcp(16, seq=0x5000)]), order_port + 1))
    s.emit("drain")
    s.read(Script.port_reg(order_port + 1, 0x14), val=1)


@case
def host_contention(s, out):
    # Strategies 0 to 3 share session 0 and fire 16 orders in four
    # back-to-back packets, while the host queues four TCP frames on the same
    # session. With orders waiting, each host frame waits for at most three
    # order grants, and orders and host frames carry one contiguous run of
    # sequence numbers.
    order_port = s.build["feed_ports"]
    firing_setup(s, range(4))
    one_session(s, range(4))
    session_ring(s, 0, 6)
    frames = [packet_payload(LAYOUT_A, n, [quote_at(0, 10000 + n, 99)]) for n in range(4)]
    s.emit("feed %s lines=a" % pcap_of(out, "host_contention_feed", frames, spacing=None))
    s.emit("wait 120")
    s.emit("host %s session=0" % frame_pcap(out, "host_contention_tcp", [host_tcp(10 + 8 * n) for n in range(4)]))
    s.emit("drain")
    s.emit("host-share port=0 most=3 waited=1")
    for st in range(4):
        counters(s, st, orders=4)
    s.read(Script.port_reg(order_port, 0x14), val=16 + 4)
    s.emit("rings")


@case
def host_rx(s, out):
    # Every frame that is not a feed frame reaches m_axis whole, with its
    # port and verdict. With tready held low the frames that find no buffer
    # are dropped and counted in RX_DROP.
    order_port = s.build["feed_ports"]
    host_setup(s)
    s.emit("allow no_orders")
    rx_order = [host_udp(100, dport=6000), host_tcp(146), host_udp(300, dport=6001)]
    s.emit("rx %s port=%d bad=2" % (frame_pcap(out, "host_rx", rx_order), order_port))
    s.emit("rx %s port=0" % frame_pcap(out, "host_rx_feed", [host_udp(90, dport=40000, dst="239.1.1.1")]))
    s.emit("rx %s port=%d" % (frame_pcap(out, "host_rx_arp", [host_arp()]), order_port + 1))
    s.emit("drain")
    s.emit("host-rx hold=8000")
    s.emit("rx %s port=%d" % (frame_pcap(out, "host_rx_burst", [host_udp(1500, dport=6100 + n) for n in range(6)]),
                              order_port))
    s.emit("rx %s port=0" % frame_pcap(out, "host_rx_burst_feed", [host_udp(1400, dport=40001 + n, dst="239.1.1.1")
                                                                  for n in range(3)]))
    s.emit("drain")
    s.emit("host-rx check drops=5")


# ----------------------------------------------------------------------------
# Scheduler figures
# ----------------------------------------------------------------------------
def one_session(s, strats, weights=None):
    """Every listed strategy on session 0, with its template on order port 0."""
    port = s.build["feed_ports"]
    for st in strats:
        s.write(0x1000 + 64 * st, 0)
        if weights:
            s.write(0x1004 + 64 * st, weights[st])
        load_template(s, port, st, order_template(st))


def share_case(s, out, name, weights, grants, tolerance):
    # Every strategy fires on each packet, twice as often as the port can
    # send, so every queue stays full and the port runs back to back.
    build = s.build
    strats = list(range(build["strats"]))
    s.emit("allow queue_full")
    instruments = build["strats"] // WAYS
    firing_setup(s, strats, instruments=instruments)
    one_session(s, strats, weights)
    packets = (grants * 27) // (12 * build["strats"]) + 400
    frames = [packet_payload(LAYOUT_A, n * instruments, [quote_at(i, 10000 + n % 1000, 99) for i in range(instruments)])
              for n in range(packets)]
    spacing = int(12 * build["strats"] * 3.103)
    s.emit("feed %s lines=a" % pcap_of(out, name, frames, spacing=spacing))
    s.emit("drain")
    s.emit("share port=0 from=200 count=%d tol10=%d label=%s" % (grants, tolerance * 10, name))


# The targets count 100,000 slots, which the long runs measure. The runs in
# the test lists count 10,000, where rounding leaves each strategy at most one
# frame (0.16 % of an equal share), so the targets' tolerances stand as they are.
SHARE_SLOTS = 100000
SHARE_SLOTS_SHORT = 10000
SHARE_WEIGHTS = {st: 1 + st % 4 for st in range(16)}


@spread_case
def fair_share(s, out):
    share_case(s, out, "fair_share", None, SHARE_SLOTS_SHORT, 2)


@spread_case
def weighted_share(s, out):
    # R12: weights 1 to 4, one frame per visit
    share_case(s, out, "weighted_share", SHARE_WEIGHTS, SHARE_SLOTS_SHORT, 3)


@case
def fair_share_full(s, out):
    share_case(s, out, "fair_share_full", None, SHARE_SLOTS, 2)


@case
def weighted_share_full(s, out):
    share_case(s, out, "weighted_share_full", SHARE_WEIGHTS, SHARE_SLOTS, 3)


@case
def s3_equal_share(s, out):
    # S3: strategy 0 fires about once per frame time and strategy 1 always
    # has orders queued. Both have weight 1 and must share the port equally.
    s.emit("allow queue_full")
    firing_setup(s, (0, 1), instruments=1, slot=lambda st, instr: firing_slot(st, instr, size=99 if st == 0 else 98))
    one_session(s, [0, 1])
    frames = []
    for n in range(1500):
        msgs = [quote_at(0, 10000 + n % 1000, 99 if m % 3 == 0 else 98) for m in range(24)]
        frames.append(packet_payload(LAYOUT_A, 24 * n, msgs))
    s.emit("feed %s lines=a" % pcap_of(out, "s3_equal_share", frames, spacing=620))
    s.emit("drain")
    s.emit("share port=0 from=100 count=10000 tol10=20 label=s3_equal_share")


def aggressor_setup(s):
    """Strategy 0 fires 124-byte orders on every quote, strategy 1 on quotes of bid size 98."""
    aggressor = field_slot(LAYOUT_A, "quote", "bid_sz", CMP_GE, 0)
    standard(s, LAYOUT_A, instruments=1,
             slot_for=lambda st, instr: aggressor(st, instr) if st == 0 else firing_slot(1, instr, size=98) if st == 1
             else None)
    long_template(s, 0)


@case
def isolation(s, out):
    # Strategy 1 (session 1) fires now and then. In the second phase
    # strategy 0 (session 0, same order port, 124-byte orders) fires on
    # every message. Strategy 1's worst reaction may rise by one maximum
    # order frame and the gap: 148 bytes, 37 cycles, and 2 cycles more for
    # the PCS gap cycles in that time.
    s.emit("allow queue_full")
    aggressor_setup(s)
    s.write(0x1030, 1)
    frames = []
    for n in range(240):
        msgs = [quote_at(0, 10000 + n, 98 if (n % 2 == 0 and m == n % 8) else 5) for m in range(8)]
        frames.append(packet_payload(LAYOUT_A, 8 * n, msgs))
    alone = pcap_of(out, "isolation_alone", frames[:120], spacing=700)
    with_aggressor = pcap_of(out, "isolation_with", frames[120:], spacing=700)
    s.emit("phase alone")
    s.emit("feed %s lines=a" % alone)
    s.emit("drain")
    s.write(0x1030, 0)
    s.emit("phase with")
    s.emit("feed %s lines=a" % with_aggressor)
    s.emit("drain")
    s.emit("isolation victim=1 alone=alone with=with limit=39")


@case
def isolation_mixed(s, out):
    # Strategy 1 fires at random messages with weight 1, 2 or 4, on session 0
    # with the aggressor and on session 1 of the same port. Strategy 0 has
    # weight 4, 124-byte orders and fires on every message. Each phase's
    # worst reaction of strategy 1 is compared with a phase where strategy 0
    # is killed.
    s.emit("allow queue_full")
    aggressor_setup(s)
    s.write(Script.strat_reg(0, 0x04), 4)
    rng = random.Random(97)
    seq = 0
    phases = [("alone", 1, 0)] + [("w%d_%s" % (w, where), w, session) for w in (1, 2, 4)
                                  for where, session in (("same", 0), ("other", 1))]
    for name, weight, session in phases:
        frames = []
        for _ in range(90):
            fire = rng.randrange(8) if rng.random() < 0.6 else -1
            msgs = [quote_at(0, 10000 + seq % 1000, 98 if m == fire else 5) for m in range(8)]
            frame = feed_frame(packet_payload(LAYOUT_A, seq, msgs))
            frames.append(frame)
            seq += 8
        write_pcap(os.path.join(out, "isolation_mixed_%s.pcap" % name), frames, 600 + rng.randint(0, 200))
        s.write(Script.strat_reg(0, 0x30), 1 if name == "alone" else 0)
        s.write(Script.strat_reg(1, 0x00), session)
        s.write(Script.strat_reg(1, 0x04), weight)
        s.emit("phase %s" % name)
        s.emit("feed isolation_mixed_%s.pcap lines=a" % name)
        s.emit("drain")
    for name, _, _ in phases[1:]:
        s.emit("isolation victim=1 alone=alone with=%s limit=39" % name)


def saturating(s, out, name, packets):
    """Strategies 0 and 1 on session 0, both firing on every quote."""
    s.emit("allow queue_full")
    firing_setup(s, (0, 1), instruments=1)
    one_session(s, [0, 1])
    frames = [packet_payload(LAYOUT_A, 8 * n, [quote_at(0, 10000 + n % 1000, 99) for _ in range(8)])
              for n in range(packets)]
    return pcap_of(out, name, frames, spacing=620)


@case
def session_throttle(s, out):
    # Session 0 may send one frame in 100 cycles, four at once, while two
    # strategies offer far more.
    pcap = saturating(s, out, "session_throttle", 500)
    s.write(0x2000, 0x10000 // 100)
    s.write(0x2004, 4)
    s.emit("feed %s lines=a" % pcap)
    s.emit("drain")
    s.emit("bucket session=0 tol10=30")


@case
def share_bucket(s, out):
    # Strategy 0 may send one frame in 100 cycles from its share bucket.
    # Strategy 1 on the same session fills the rest of the port.
    pcap = saturating(s, out, "share_bucket", 500)
    s.write(0x1038, 0x10000 // 100)
    s.write(0x103C, 2)
    s.emit("feed %s lines=a" % pcap)
    s.emit("drain")
    s.emit("bucket strat=0 tol10=30")


# Response offsets of the two WEIGHT writes of a pulse from the decision
# they aim at: strategy 0's raise to weight 4 a cycle before, in and a cycle
# after the decision, then its return to weight 1 likewise.
WEIGHT_PHASES = (("raise_before", -1, 13), ("raise_at", 0, 13), ("raise_after", 1, 13),
                 ("lower_before", -13, -1), ("lower_at", -13, 0), ("lower_after", -13, 1))


@case
def weight_timing(s, out):
    # Strategies 0 and 1 share session 0 and fire on every quote of packets
    # sent back to back, so neither queue ever empties. Strategy 1 keeps
    # weight 4 and strategy 0 weight 1, except in a decision that a pulse
    # places weight 4 in. The order port's PCS is always ready, so each
    # decision falls two cycles before its frame's Start.
    s.emit("allow queue_full")
    firing_setup(s, (0, 1), instruments=1)
    one_session(s, [0, 1], {0: 1, 1: 4})
    s.emit("tx-always-ready 0")
    frames = [packet_payload(LAYOUT_A, 24 * n, [quote_at(0, 10000 + n % 1000, 99) for _ in range(24)])
              for n in range(150)]
    s.emit("feed %s lines=a" % pcap_of(out, "weight_timing", frames, spacing=None))
    s.emit("wait 1500")
    for name, raise_at, lower_at in WEIGHT_PHASES:
        s.emit("phase %s" % name)
        s.emit("weight-pulse port=0 strat=0 raise=%d lower=%d high=4 low=1 count=20 every=4" % (raise_at, lower_at))
    s.emit("phase end")
    s.emit("drain")
    s.emit("sched port=0 strats=0,1 from=30 upto=end tol=0 label=weight_timing")


@case
def ttl_flush(s, out):
    # Strategy 0's orders wait while order port 0 is in soft reset and are
    # dropped when they outlive the 300-cycle TTL. Orders after the port
    # returns go out.
    port = s.build["feed_ports"]
    verdict_setup(s)
    s.write(0x1034, 300)
    s.write(0x0008, 1 << port)
    s.emit("feed %s lines=a" % pcap_of(out, "ttl_flush_0", four_quotes(0, 2)))
    s.emit("wait 1500")
    s.write(0x0008, 0)
    s.emit("feed %s lines=a" % pcap_of(out, "ttl_flush_1", four_quotes(8, 2)))
    s.emit("drain")
    s.emit("ttl-count st=0 least=2")
    counters(s, 0, orders=2, reason9=2)


@case
def kill_flush(s, out):
    # Strategy 0's orders wait while order port 0 is in soft reset. Its kill
    # switch drops them with reason 7, and strategy 4 on the other order
    # port carries on.
    port = s.build["feed_ports"]
    other = s.build["strats"] // 2
    firing_setup(s, (0, other))
    s.write(0x0008, 1 << port)
    s.emit("feed %s lines=a" % pcap_of(out, "kill_flush_0", four_quotes(0, 3)))
    s.emit("wait 600")
    s.write(0x1030, 1)
    s.emit("wait 200")
    s.write(0x0008, 0)
    s.emit("feed %s lines=a" % pcap_of(out, "kill_flush_1", four_quotes(12, 2)))
    s.emit("drain")
    counters(s, 0, orders=0, reason7=5)
    counters(s, other, orders=5)


# ----------------------------------------------------------------------------
# Events
# ----------------------------------------------------------------------------
UNIT_TIME = 10


@case
def hist_totals(s, out):
    # The reaction histogram of each firing strategy, read bin by bin in its
    # own window, adds up to the orders it sent.
    firing = [0, 1, 2, 3]
    firing_setup(s, firing)
    s.emit("allow queue_full")
    # reset leaves the bins unknown, so each strategy clears its own first
    for st in firing:
        for hist_bin in range(32):
            s.table(st, UNIT_TIME, 0, hist_bin, Bits().set(0, 32, 0))
    s.emit("feed %s lines=a" % pcap_of(out, "hist_totals", four_quotes(0, 20)))
    s.emit("drain")
    for st in firing:
        s.emit("hist-check st=%d" % st)


@case
def reject_coalesce(s, out):
    # R15: every strategy is killed and rejects every message, back to back.
    # The reject records of each ring add up to its rejects.
    build = s.build
    strats = range(build["strats"])
    instruments = build["strats"] // WAYS
    firing_setup(s, strats, instruments=instruments, limits={st: dict(kill=1) for st in strats},
                 slot=lambda st, instr: firing_slot(st, instr, size=5))
    s.emit("allow no_orders")
    for st in strats:
        strat_ring(s, st, 12)
    frames = [packet_payload(LAYOUT_A, 8 * instruments * n,
                             [quote_at(i, 10000 + n, 5) for _ in range(8) for i in range(instruments)])
              for n in range(100)]
    s.emit("feed %s lines=a" % pcap_of(out, "reject_coalesce", frames, spacing=None))
    s.emit("drain")
    s.emit("rings")
    for st in strats:
        counters(s, st, rejects=800, reason7=800)


@case
def window_isolation(s, out):
    # Strategy 1 reaches none of strategy 0's counters, ring registers or
    # histogram bins, and its own window holds only its own.
    firing_setup(s, (0, 1))
    strat_ring(s, 0, 6)
    s.emit("feed %s lines=a" % pcap_of(out, "window_isolation", four_quotes(0, 4)))
    s.emit("drain")
    for offset in (0x200, 0x204, 0x210, 0x218, 0x020, 0x024, 0x028, 0x02C, 0x030, 0x034, 0x268):
        s.read(Script.strat_window(0, offset), user=1, resp="slverr", val=0)
    s.write(Script.strat_window(0, 0x030), 0, user=1, resp="slverr")
    s.write(Script.strat_window(0, 0x034), 0, user=1, resp="slverr")
    s.table(1, UNIT_TIME, 0, 32, read=True, err=1)
    s.table(1, UNIT_TIME, 0, 0, read=True, err=0)
    s.read(Script.strat_window(0, 0x200), user=0, val=4)
    s.read(Script.strat_window(0, 0x02C), user=0, val=4)
    s.read(0x000C, val=13)
    s.emit("rings")


# ----------------------------------------------------------------------------
# Reaction sweep
# ----------------------------------------------------------------------------
SWEEP_INSTRUMENTS = 16
SWEEP_LEG = 9
SWEEP_BURSTS = 6
SWEEP_PACKETS = 200


def sweep_slot(build, feed, st, instr):
    """One deciding path per strategy, with a leg read on feed 0 for strategies 8 to 15."""
    layout = LAYOUT_A
    role = st % WAYS
    f = lambda tname, fname: field(layout, tname, fname)
    roles = {
        0: ("quote", [], OPD_ZERO),
        1: ("trade", [], OPD_ZERO),
        2: ("depth", [], OPD_ZERO),
        3: ("quote", [(f("quote", "bid_sz"), CMP_EQ, 99)], f("quote", "bid_px")),
        4: ("quote", [(f("quote", "ask_sz"), CMP_EQ, 7)], f("quote", "ask_px")),
        5: ("depth", [(f("depth", "time"), CMP_EQ, 0x5A5A)], f("depth", "ask_px")),
        6: ("trade", [(f("trade", "trade_id"), CMP_EQ, 1234)], f("trade", "price")),
        7: ("quote", [(f("quote", "bid_sz"), CMP_EQ, 98), (OPD_SPREAD, CMP_LE, 3)], OPD_BID_PX),
    }
    tname, terms, psrc = roles[role]
    if role <= 2 and instr // 2 != role:
        return None
    leg = 0
    if feed == 0 and st >= WAYS:
        terms = terms + [(OPD_LEG_BID, CMP_GT, -1000000)]
        leg = SWEEP_LEG
    poff = 10000 + role if psrc == OPD_ZERO else role
    return slot_word(st, type_index(layout, tname), instr, terms, tmpl=st, psrc=psrc, poff=poff, qty=1 + role,
                     side=st & 1, leg=leg)


def sweep_message(rng):
    """A quote, trade or depth message; about one in twelve fires a strategy."""
    kind = rng.choice(["quote", "quote", "trade", "depth"])
    instr = rng.randrange(6) if rng.random() < 0.08 else rng.randrange(6, SWEEP_INSTRUMENTS)
    bid = rng.randint(9950, 10050)
    if kind == "quote":
        mark = rng.random()
        bid_sz = 99 if mark < 0.02 else 98 if mark < 0.04 else rng.randint(100, 5000)
        ask = bid + (2 if bid_sz == 98 else rng.randint(4, 30))
        ask_sz = 7 if rng.random() < 0.02 else rng.randint(8, 5000)
        return message(LAYOUT_A, "quote", instr=instr, bid_px=bid, ask_px=ask, bid_sz=bid_sz, ask_sz=ask_sz)
    if kind == "trade":
        trade_id = 1234 if rng.random() < 0.04 else rng.randint(2000, 1 << 30)
        return message(LAYOUT_A, "trade", instr=instr, price=bid, size=rng.randint(1, 3000), trade_id=trade_id)
    time = 0x5A5A if rng.random() < 0.05 else rng.getrandbits(62) | 1 << 62
    return message(LAYOUT_A, "depth", instr=instr, bid_px=bid, ask_px=bid + rng.randint(1, 30),
                   bid_sz=rng.randint(0, 300), ask_sz=rng.randint(0, 300), time=time)


def sweep_case(s, out, name, bursts, rings=()):
    # Random A/B lag per packet with either line leading, a bad leading copy
    # now and then, packets of one to twelve messages and strategies that
    # each decide on their own kind of field. Orders are rare, so most find
    # their session and port idle, and the harness measures every such order
    # against the 16-cycle target.
    build = s.build
    standard(s, LAYOUT_A, instruments=SWEEP_INSTRUMENTS,
             feed_slots=lambda f, st, instr: sweep_slot(build, f, st, instr))
    if build["feeds"] > 1:
        for instr in range(1, SWEEP_INSTRUMENTS, 2):
            s.table(None, UNIT_TRG + 0, TBL_PAIR, instr, Bits().set(0, 14, SWEEP_LEG).set(14, 1, 1))
    for f in range(build["feeds"]):
        s.write(Script.feed_reg(f, 0x0C), 2000)
    s.emit("clear-every 1500")
    for number in rings:
        strat_ring(s, number, 10)
    for number in rings:
        session_ring(s, number, 10)
    rng = random.Random(94)
    seq = [0] * build["feeds"]
    for burst in range(bursts):
        for f in range(build["feeds"]):
            frames, time = [], 0.0
            for _ in range(SWEEP_PACKETS):
                count = 1 if rng.random() < 0.35 else rng.randint(2, 12)
                msgs = [sweep_message(rng) for _ in range(count)]
                frame = feed_frame(packet_payload(LAYOUT_A, seq[f], msgs), feed=f)
                frame.time = time / 1e9
                frames.append(frame)
                seq[f] += count
                time += rng.choice([0, 150, 300, 600]) + rng.randint(0, 400)
            pcap = "%s_%d_%d.pcap" % (name, burst, f)
            wrpcap(os.path.join(out, pcap), frames)
            s.emit("feed %s lines=%s jitter=60 badfirst=0.03" % (pcap, "ab" if f == 0 else "cd"))
        s.emit("drain")
        for f in range(build["feeds"]):
            s.emit("clear %d" % f)
    if rings:
        s.emit("rings")


@case
def reaction_sweep(s, out):
    sweep_case(s, out, "reaction_sweep", SWEEP_BURSTS)


@case
def reaction_sweep_full(s, out):
    sweep_case(s, out, "reaction_sweep_full", 10 * SWEEP_BURSTS)


@quote_case
def reaction_sweep_early_cut(s, out):
    sweep_case(s, out, "reaction_sweep_early_cut", SWEEP_BURSTS)


@spread_case
def reaction_sweep_optional_head(s, out):
    sweep_case(s, out, "reaction_sweep_optional_head", SWEEP_BURSTS)


@quote_case
def reaction_sweep_stale_reject(s, out):
    # the rings of strategies 5 and 6 and of their sessions show which
    # strategy each reject and each cut frame belongs to
    sweep_case(s, out, "reaction_sweep_stale_reject", SWEEP_BURSTS, rings=(5, 6))


# ----------------------------------------------------------------------------
# CLEAR while buffered packets are read
# ----------------------------------------------------------------------------
CLEAR_HELD_WAITS = (140, 176, 184, 192, 212, 220, 228, 264)


def clear_held_slot(st, instr):
    """Strategy st fires on quotes of instrument 2*st with bid size 99."""
    return firing_slot(st, instr) if st < WAYS and instr == 2 * st else None


@case
def stale_clear_held(s, out):
    # Line A's copy of the first packet of each round is decoded and fails
    # its FCS, so the feed goes stale. Line B's copy and the three packets of
    # line A behind it are read from the elastic buffers, and line A's last
    # packet passes, while the CLEAR naming the new generation is accepted.
    # Every other message fires a strategy, so deciding bytes are received or
    # read in the 8 cycles before the write, where the outcome is free, and
    # after it, where the order must be sent. Each round places the write
    # later.
    standard(s, LAYOUT_A, instruments=2 * WAYS, slot_for=clear_held_slot)
    seq, fired = 0, 0
    for number, wait in enumerate(CLEAR_HELD_WAITS):
        frames = [packet_payload(LAYOUT_A, seq, [quote_at(1, 9000 + m, 5) for m in range(12)])]
        seq += 12
        for _ in range(4):
            msgs = []
            for m in range(8):
                if m % 2:
                    msgs.append(quote_at(1, 9100 + m, 5))
                else:
                    msgs.append(quote_at(2 * (fired % WAYS), 9200 + fired, 99))
                    fired += 1
            frames.append(packet_payload(LAYOUT_A, seq, msgs))
            seq += 8
        generation = number + 1
        name = pcap_of(out, "stale_clear_held_%d" % number, frames, spacing=None)
        s.emit("feed %s lines=ab skew=40 bada=0" % name)
        s.emit("wait %d" % wait)
        s.write(Script.feed_reg(0, 0x04), 0x100 | generation)
        s.emit("drain")
        s.read(Script.feed_reg(0, 0x00), val=generation << 8)
        s.read(Script.feed_reg(0, 0x30), val=seq - 44)
        s.read(Script.feed_reg(0, 0x34), val=seq - 33)
    s.read(Script.feed_reg(0, 0x18), val=seq + 12 * len(CLEAR_HELD_WAITS))


# ----------------------------------------------------------------------------
# CLEAR in live traffic, two ways of one strategy
# ----------------------------------------------------------------------------
CLEAR_LIVE_WAITS = (46, 55, 64, 73, 82, 91, 100, 109)
CLEAR_LIVE_ASK_SIZE = 77
CLEAR_LIVE_TIME = 0x5A5A


def two_way_slots(s):
    """Strategy st fires in two ways on quotes of instrument 2*st and on
    depth messages of instrument 2*st+16.

    Way st decides on the instrument field. Way (st+4)%8 decides on the last
    field, the ask size of a quote 3 cycles later or the time of a depth
    message 8 cycles later. Each way has its own price, so the frame tells
    which way was sent.
    """
    build = s.build
    quote, depth = type_index(LAYOUT_A, "quote"), type_index(LAYOUT_A, "depth")

    def first(st, instr):
        if st >= WAYS:
            return None
        if instr == 2 * st:
            return slot_word(st, quote, instr, [], tmpl=st, psrc=OPD_ZERO, poff=5000 + st, qty=1)
        if instr == 2 * st + 16:
            return slot_word(st, depth, instr, [], tmpl=st, psrc=OPD_ZERO, poff=5100 + st, qty=1)
        return None

    standard(s, LAYOUT_A, instruments=2 * WAYS + 16, slot_for=first)
    last = [(quote, 0, field(LAYOUT_A, "quote", "ask_sz"), CLEAR_LIVE_ASK_SIZE, 6000),
            (depth, 16, field(LAYOUT_A, "depth", "time"), CLEAR_LIVE_TIME, 6100)]
    for st in range(WAYS):
        way = (st + 4) % WAYS
        for type_entry, offset, last_field, value, price in last:
            instr = 2 * st + offset
            row = row_of(build, st, instr)
            word = slot_word(st, type_entry, instr, [(last_field, CMP_EQ, value)], tmpl=st, psrc=OPD_ZERO,
                             poff=price + st, qty=1)
            s.table(None, UNIT_TRG, TBL_ARM, instr, Bits().set(0, 1, 1).set(1, 3, way).set(4, 9, row))
            for _ in range(2):
                s.table(None, UNIT_TRG, TBL_SLOT, way << 9 | row, word)
                s.emit("switch %d" % st)


def clear_live_case(s, out, name, old):
    # Each round line A's copy of one packet is decoded and fails its FCS, so
    # the feed goes stale with a new generation. Then three packets pass at
    # once on line A, every other message a quote or a depth message on which
    # one strategy fires in both of its ways, and a CLEAR is accepted while
    # they arrive, each round a little later. With old set, the CLEAR names
    # the generation before the current one and leaves the feed stale.
    two_way_slots(s)
    seq, fired = 0, 0
    for number, wait in enumerate(CLEAR_LIVE_WAITS):
        generation = number + 1
        bad = [packet_payload(LAYOUT_A, seq, [quote_at(1, 9000 + m, 5) for m in range(4)])]
        seq += 4
        s.emit("feed %s lines=ab skew=40 bada=0" % pcap_of(out, "%s_%d_bad" % (name, number), bad))
        s.emit("drain")
        s.read(Script.feed_reg(0, 0x00), val=generation << 8 | 1)
        frames = []
        for _ in range(3):
            msgs = []
            for m in range(8):
                st = fired % WAYS
                if m % 4 == 0:
                    msgs.append(message(LAYOUT_A, "quote", instr=2 * st, bid_px=9200 + fired, ask_px=9250 + fired,
                                        bid_sz=5, ask_sz=CLEAR_LIVE_ASK_SIZE))
                    fired += 1
                elif m % 4 == 2:
                    msgs.append(message(LAYOUT_A, "depth", instr=2 * st + 16, bid_px=9200 + fired,
                                        ask_px=9250 + fired, bid_sz=5, ask_sz=5, time=CLEAR_LIVE_TIME))
                    fired += 1
                else:
                    msgs.append(quote_at(1, 9100 + m, 5))
            frames.append(packet_payload(LAYOUT_A, seq, msgs))
            seq += 8
        s.emit("feed %s lines=ab skew=300" % pcap_of(out, "%s_%d" % (name, number), frames, spacing=None))
        s.emit("wait %d" % wait)
        s.write(Script.feed_reg(0, 0x04), 0x100 | ((generation - 1) if old else generation))
        s.emit("drain")
        s.read(Script.feed_reg(0, 0x00), val=generation << 8 | int(old))
    # the messages of each bad copy are delivered twice
    s.read(Script.feed_reg(0, 0x18), val=seq + 4 * len(CLEAR_LIVE_WAITS))
    s.read(Script.feed_reg(0, 0x20), val=len(CLEAR_LIVE_WAITS))
    if old:
        # nothing was sent while the feed stayed stale, and it fires again once cleared
        counters(s, 0, orders=0)
        s.write(Script.feed_reg(0, 0x04), 0x100 | len(CLEAR_LIVE_WAITS))
        msgs = [message(LAYOUT_A, "quote", instr=0, bid_px=9500, ask_px=9550, bid_sz=5,
                        ask_sz=CLEAR_LIVE_ASK_SIZE)]
        s.emit("feed %s lines=ab skew=300" % pcap_of(out, name + "_after", [packet_payload(LAYOUT_A, seq, msgs)]))
        s.emit("drain")
        counters(s, 0, orders=1)


@case
def stale_clear_two_ways(s, out):
    s.emit("reach either_way")
    s.emit("reach free_first")
    clear_live_case(s, out, "stale_clear_two_ways", old=False)


@case
def stale_clear_old(s, out):
    s.emit("reach clear_missed")
    clear_live_case(s, out, "stale_clear_old", old=True)


# ----------------------------------------------------------------------------
# Packets delivered with a header and no message
# ----------------------------------------------------------------------------
def empty_packet_quotes(layout, seq, instr, price):
    """Four quotes from `seq`, the second of which fires strategy 0."""
    return [message(layout, "quote", instr=instr, bid_px=price + 10 * seq + m, ask_px=price + 10 * seq + 50,
                    bid_sz=99 if m == 1 else 5, ask_sz=1) for m in range(4)]


def empty_packet_feed(s, out, name, layout, feed, lines, seq, instr, price):
    """Line A sends packets 1, 3 and 5 as their header alone and loses
    packet 4, so packet 5 is read from its elastic buffer once line B's copy
    of packet 4, 300 cycles behind, is decoded."""
    payloads = [packet_payload(layout, seq + 4 * n, empty_packet_quotes(layout, seq + 4 * n, instr, price))
                for n in range(8)]
    empty = {1, 3, 5}
    line_a = [cut_frame(payloads[n], layout["header"], feed=feed) if n in empty else feed_frame(payloads[n], feed=feed)
              for n in range(8) if n != 4]
    s.emit("feed %s lines=%s" % (frame_pcap(out, name + "_a", line_a), lines[0]))
    s.emit("feed %s lines=%s skew=300" % (pcap_of(out, name + "_b", payloads, spacing=None, feed=feed), lines[1]))


@case
def ab_empty_packet(s, out):
    # First line A's copy of packet 0 ends with the first message's length
    # and type bytes, which TRUNC counts. Then the packets of line A follow
    # one another at the minimum gap, so the decoder gets each empty packet
    # right before a whole one. H moves past the four messages of every
    # short packet, none of which is delivered or fires, their book updates
    # never happen and no gap is reported. Line B's copies of every packet
    # but 4 are duplicates. The spread build runs the same on feed 1 with
    # Layout B, whose empty frames carry 8 bytes of Ethernet padding.
    build = s.build
    feeds = build["feeds"]
    layouts = [LAYOUT_A, LAYOUT_B][:feeds]
    quote_b = type_index(LAYOUT_B, "quote")

    def feed_slots(f, st, instr):
        if st != 0:
            return None
        if f == 0:
            return firing_slot(st, instr)
        return slot_word(st, quote_b, instr, [(field(LAYOUT_B, "quote", "bid_sz"), CMP_EQ, 99)], tmpl=st,
                         psrc=field(LAYOUT_B, "quote", "bid_px"), poff=0, qty=1)
    standard(s, ["A", "B"][:feeds], instruments=2, feed_slots=feed_slots)
    lines = ["ab", "cd"]
    for f, layout in enumerate(layouts):
        first = packet_payload(layout, 0, empty_packet_quotes(layout, 0, 0, 9000 - 2000 * f))
        cut = layout["header"] + layout["type_off"] + 1
        s.emit("feed %s lines=%s" % (frame_pcap(out, "ab_empty_packet_cut_%d" % f, [cut_frame(first, cut, feed=f)]),
                                     lines[f][0]))
        s.emit("feed %s lines=%s skew=300" % (pcap_of(out, "ab_empty_packet_whole_%d" % f, [first], feed=f),
                                              lines[f][1]))
    s.emit("drain")
    for f in range(feeds):
        s.read(Script.feed_reg(f, 0x28))
        s.read(Script.feed_reg(f, 0x18), val=0)
    for f, layout in enumerate(layouts):
        empty_packet_feed(s, out, "ab_empty_packet_%d" % f, layout, f, lines[f], 4, 0, 9000 - 2000 * f)
    s.emit("drain")
    for f in range(feeds):
        s.read(Script.feed_reg(f, 0x00), val=0)
        s.read(Script.feed_reg(f, 0x18), val=20)
        s.read(Script.feed_reg(f, 0x1C), val=8)
        s.read(Script.feed_reg(f, 0x20), val=0)
        s.read(Script.feed_reg(f, 0x28))
        s.emit("next-seq %d val=36" % f)
        s.table(None, UNIT_BOOK + f, 0, 0, read=True)
    counters(s, 0, orders=5 * feeds)


@spread_case
def ring_feed_sent(s, out):
    # Strategy 0 fires on both feeds, and its ring holds a sent record for
    # every order, whose feed bit names the feed of the deciding message.
    standard(s, "A", instruments=2, slot_for=lambda st, instr: firing_slot(st, instr) if st == 0 else None)
    strat_ring(s, 0, 6)
    s.emit("feed %s lines=ab" % pcap_of(out, "ring_feed_sent_0", four_quotes(0, 4)))
    s.emit("feed %s lines=cd skew=100" % pcap_of(out, "ring_feed_sent_1", four_quotes(0, 4, price=7000), feed=1))
    s.emit("drain")
    counters(s, 0, orders=8)
    s.emit("rings")
    s.emit("records 0 kind=1 count=8")


# ----------------------------------------------------------------------------
# Long packets, decoder stalls, dead records and leg misses
# ----------------------------------------------------------------------------
LONG_INSTRUMENT = 1310
LONG_LENGTHS = (1480, 1520, 1532, 1540, 1552, 1600, 2000, 4000)
LONG_MAX_LEN = 9000


def long_setup(s):
    """MAX_LEN 9,000 on both lines of feed 0, and strategy 0 firing on every
    quote of instrument 1,310."""
    build = s.build
    firing_setup(s, ())
    for port in range(2):
        s.write(Script.port_reg(port, 0x00), LONG_MAX_LEN)

    row = row_of(build, 0, LONG_INSTRUMENT)
    s.table(None, UNIT_BOOK, 0, LONG_INSTRUMENT, book_word(9990, 10, 10010, 10, 10000, 1, 0))
    s.table(None, UNIT_TRG, TBL_PAIR, LONG_INSTRUMENT, Bits())
    for way in range(WAYS):
        owner = owner_of(build, way, LONG_INSTRUMENT)
        s.table(None, UNIT_TRG, TBL_ARM, LONG_INSTRUMENT,
                Bits().set(0, 1, int(way == 0)).set(1, 3, way).set(4, 9, row_of(build, owner, LONG_INSTRUMENT)))
    slot = slot_word(0, type_index(LAYOUT_A, "quote"), LONG_INSTRUMENT, [], tmpl=0,
                     psrc=field(LAYOUT_A, "quote", "bid_px"), poff=0, qty=1)
    for _ in range(2):
        s.table(None, UNIT_TRG, TBL_SLOT, row, slot)
        s.emit("switch 0")


def long_payloads(lengths):
    """Beats and then one quote of instrument 1,310 that ends the payload."""
    payloads, seq = [], 0
    for n, length in enumerate(lengths):
        beats = (length - LAYOUT_A["header"] - 16) // 4
        msgs = [message(LAYOUT_A, "beat")] * beats
        msgs.append(message(LAYOUT_A, "quote", instr=LONG_INSTRUMENT, bid_px=10000 + n, ask_px=10100 + n,
                            bid_sz=100 + n, ask_sz=200 + n))
        payload = packet_payload(LAYOUT_A, seq, msgs)
        assert len(payload) == length
        payloads.append(payload)
        seq += len(msgs)
    return payloads, seq


def long_checks(s, messages, duplicates, orders):
    s.read(Script.feed_reg(0, 0x00), val=0)
    s.read(Script.feed_reg(0, 0x18), val=messages)
    s.read(Script.feed_reg(0, 0x1C), val=duplicates)
    s.read(Script.feed_reg(0, 0x20), val=0)
    s.read(Script.feed_reg(0, 0x28), val=0)
    s.table(None, UNIT_BOOK, 0, LONG_INSTRUMENT, read=True)
    counters(s, 0, orders=orders)


@case
def long_packet(s, out):
    # Packets of 1,480 to 4,000 bytes. Line B carries each 2,000 cycles after
    # line A, so every packet passes at once and B's copies are duplicates.
    long_setup(s)
    payloads, messages = long_payloads(LONG_LENGTHS)
    s.emit("feed %s lines=ab skew=2000" % pcap_of(out, "long_packet", payloads, spacing=10000))
    s.emit("drain")
    long_checks(s, messages, len(payloads), len(payloads))


def long_lines(s, out, name, lengths, spacing, lag):
    """Every packet on line B, lag cycles behind, and all but packet 1 on
    line A, which waits for B's packet 1 to fill its hole."""
    frames = [feed_frame(p) for p in long_payloads(lengths)[0]]
    for n, frame in enumerate(frames):
        frame.time = n * spacing / 1e9
    wrpcap(os.path.join(out, name + "_a.pcap"), frames[:1] + frames[2:])
    wrpcap(os.path.join(out, name + "_b.pcap"), frames)
    s.emit("feed %s_a.pcap lines=a" % name)
    s.emit("feed %s_b.pcap lines=b skew=%d" % (name, lag))
    s.emit("drain")


@case
def long_packet_held(s, out):
    # Line A's 4,000-byte packet 2 waits in its buffer ahead of H until line
    # B's packet 1 arrives, 5,000 cycles behind A, and is then read from the
    # buffer whole. Packet 3 passes at once.
    long_setup(s)
    lengths = (200, 200, 4000, 200)
    long_lines(s, out, "long_packet_held", lengths, 10000, 5000)
    long_checks(s, long_payloads(lengths)[1], 3, len(lengths))


@case
def long_packet_lost(s, out):
    # Line A's 8,300-byte packet 2 waits ahead of H and fills its 8 KiB
    # buffer before its end, so that copy is lost. Line B's copy, 8,000
    # cycles behind, holds H when it arrives and passes at once, uncut.
    long_setup(s)
    lengths = (200, 200, 8300)
    long_lines(s, out, "long_packet_lost", lengths, 15000, 8000)
    long_checks(s, long_payloads(lengths)[1], 1, len(lengths))


# Type byte at message offset 0 and a one-byte length at 2. In the packet
# [Z, X, Y, X'] the instruments of X and Y end at frame offsets 68 and 70,
# in one 32-bit word, and X' ends at 78. The control [Z, Z, Z, X'] puts X' at
# the same offsets with no such word ahead of it.
STALL_LAYOUT = dict(
    big=False, header=16, seq=(4, 4), count=(8, 2), length=(2, 1), type_off=0,
    types=[
        (0x58, "x", 6, [("bid_sz", 3, 2, 0, R_BID_SZ), ("instr", 5, 1, 0, R_INSTR)]),
        (0x59, "y", 4, [("instr", 1, 1, 0, R_INSTR), ("ask_sz", 3, 1, 0, R_ASK_SZ)]),
        (0x5A, "z", 5, [("size", 1, 1, 0, R_TRD_SZ), ("instr", 4, 1, 0, R_INSTR)]),
    ])
STALL_SIZE = 4242
STALL_INSTRUMENTS = 8


def stall_setup(s, feeds=1):
    """Strategy 4f fires on X messages of feed f with bid size 4,242 on an
    even instrument, priced from the book's bid, which differs per
    instrument."""
    build = s.build
    x = type_index(STALL_LAYOUT, "x")
    size = field(STALL_LAYOUT, "x", "bid_sz")

    def feed_slots(f, st, instr):
        if f >= feeds or st != 4 * f or instr % 2:
            return None
        return slot_word(st, x, instr, [(size, CMP_EQ, STALL_SIZE)], tmpl=st, psrc=OPD_BID_PX, poff=0, qty=1)
    standard(s, [STALL_LAYOUT] * build["feeds"], instruments=STALL_INSTRUMENTS, feed_slots=feed_slots,
             book=lambda instr: book_word(9000 + 10 * instr, 10, 9100 + 10 * instr, 10, 9050, 1, 0))


def stall_message(kind, rng, fire=False, instr=None):
    instr = rng.randrange(STALL_INSTRUMENTS) if instr is None else instr
    if kind == "x":
        return message(STALL_LAYOUT, "x", bid_sz=STALL_SIZE if fire else rng.randint(0, 4000), instr=instr)
    if kind == "y":
        return message(STALL_LAYOUT, "y", instr=instr, ask_sz=rng.randint(0, 255))
    return message(STALL_LAYOUT, "z", size=rng.randint(0, 255), instr=instr)


def stall_directed(s, out, name, ready):
    # Packets [Z, X, Y, X'] and their controls [Z, Z, Z, X'] alternate on both
    # lines, 322 cycles apart, so that the transmit PCS gap falls at every
    # offset from the deciding byte when the port keeps its gap pattern.
    stall_setup(s)
    if ready:
        for port in range(s.build["order_ports"]):
            s.emit("tx-always-ready %d" % port)
    rng = random.Random(45)
    packets = []
    for n in range(132):
        fire = stall_message("x", rng, fire=True, instr=2 * (n % 4))
        if n % 2:
            packets.append([stall_message("z", rng) for _ in range(3)] + [fire])
        else:
            packets.append([stall_message("z", rng), stall_message("x", rng), stall_message("y", rng), fire])
    frames = packet_frames(STALL_LAYOUT, packets)
    s.emit("feed %s lines=ab skew=100" % frame_pcap(out, name, frames, 1000))
    s.emit("drain")
    s.read(Script.feed_reg(0, 0x18), val=4 * len(packets))
    counters(s, 0, orders=len(packets))


@case
def dec_stall_ready(s, out):
    stall_directed(s, out, "dec_stall_ready", ready=True)


@case
def dec_stall_gaps(s, out):
    stall_directed(s, out, "dec_stall_gaps", ready=False)


def stall_traffic(s, out, name, packets, most, spacing, fire_rate):
    """Random packets of X, Y and Z messages on both lines of every feed."""
    feeds = s.build["feeds"]
    stall_setup(s, feeds)
    rng = random.Random(sum(map(ord, name)))
    lines = ["ab", "cd"]
    counts = []
    for f in range(feeds):
        batches = []
        for _ in range(packets):
            batch = []
            for _ in range(rng.randint(1, most)):
                kind = rng.choice("xyz")
                batch.append(stall_message(kind, rng, fire=kind == "x" and rng.random() < fire_rate))
            batches.append(batch)
        counts.append(sum(map(len, batches)))
        frames = packet_frames(STALL_LAYOUT, batches, feed=f)
        if spacing:
            for n, frame in enumerate(frames):
                frame.time = (n * spacing + rng.randint(0, 400)) / 1e9
            pcap = "%s_%d.pcap" % (name, f)
            wrpcap(os.path.join(out, pcap), frames)
            s.emit("feed %s lines=%s jitter=60" % (pcap, lines[f]))
        else:
            pcap = frame_pcap(out, "%s_%d" % (name, f), frames)
            s.emit("feed %s lines=%s skew=300" % (pcap, lines[f]))
    s.emit("drain")
    for f in range(feeds):
        s.read(Script.feed_reg(f, 0x00), val=0)
        s.read(Script.feed_reg(f, 0x18), val=counts[f])


@case
def dec_stall_random(s, out):
    # one to twelve messages a packet, at random spacing with either line
    # leading, so that instruments meet in one word in every pairing
    stall_traffic(s, out, "dec_stall_random", packets=300, most=12, spacing=1200, fire_rate=0.1)


@case
def dec_stall_line_rate(s, out):
    # back-to-back packets of up to 60 messages, line B 300 cycles behind
    stall_traffic(s, out, "dec_stall_line_rate", packets=1500, most=60, spacing=None, fire_rate=0.02)


DEAD_BEATS = 300
DEAD_PACKETS = 14
DEAD_RINGS = (0, 5)


def dead_record_feed(s, out, f, dead):
    # The dead line is silent while the other line delivers 4,200 beats, in
    # packets of 300, so the dead line falls 4,200 behind when the last one
    # commits. A packet lost on the live line is then a gap at once (cause
    # 2). The host returns the line to service and it fires strategy 0.
    lines = "ab" if f == 0 else "cd"
    live = lines[0] if dead == "b" else lines[1]
    back = lines[1] if dead == "b" else lines[0]
    dead_bit = 1 << (16 if dead == "a" else 17)
    name = "dead_record_line_%d" % f
    frames = [packet_payload(LAYOUT_A, DEAD_BEATS * n, [message(LAYOUT_A, "beat")] * DEAD_BEATS)
              for n in range(DEAD_PACKETS + 2)]
    s.emit("feed %s lines=%s" % (pcap_of(out, name + "_0", frames[:DEAD_PACKETS], spacing=None, feed=f), live))
    s.emit("drain")
    s.read(Script.feed_reg(f, 0x00), val=dead_bit)
    s.emit("feed %s lines=%s" % (pcap_of(out, name + "_1", frames[DEAD_PACKETS + 1:], feed=f), live))
    s.emit("drain")
    s.read(Script.feed_reg(f, 0x00), val=dead_bit | 0x101)
    s.read(Script.feed_reg(f, 0x30), val=DEAD_BEATS * DEAD_PACKETS)
    s.read(Script.feed_reg(f, 0x34), val=DEAD_BEATS * (DEAD_PACKETS + 1) - 1)
    s.emit("clear %d dead=%s" % (f, dead))
    s.read(Script.feed_reg(f, 0x00), val=0x100)
    s.emit("feed %s lines=%s" % (pcap_of(out, name + "_2", four_quotes(DEAD_BEATS * (DEAD_PACKETS + 2), 3), feed=f),
                                 back))
    s.emit("drain")


@case
def dead_record_line(s, out):
    # Feed 0 loses line B, and in the spread build feed 1 then loses line A.
    # Every ring gets the dead record with the line in bit 9 and the feed in
    # bit 8, and a gap and a stale record of cause 2 with bit 9 clear.
    feeds = s.build["feeds"]
    firing_setup(s, (0,))
    for st in DEAD_RINGS:
        strat_ring(s, st, 6)
    dead = ["b", "a"]
    for f in range(feeds):
        dead_record_feed(s, out, f, dead[f])
    counters(s, 0, orders=3 * feeds)
    s.emit("rings")
    committed = DEAD_BEATS * DEAD_PACKETS
    for st in DEAD_RINGS:
        for f in range(feeds):
            line = int(dead[f] == "b")
            s.emit("records %d kind=8 feed=%d count=1 seq=%d line=%d cause=6" % (st, f, committed, line))
            s.emit("records %d kind=4 feed=%d count=1 seq=%d line=0 cause=2" % (st, f, committed))
            s.emit("records %d kind=5 feed=%d count=1 line=0 cause=2" % (st, f))


LEG_PAIR = 6


@case
def leg_miss_unset(s, out):
    # Strategy 0 has a leg term on instruments 0, 2 and 4. The pair of
    # instrument 0 is not valid, that of 2 is the slot's LEG and that of 4
    # differs from it. Only 4 counts a leg miss, in either build, and 2 fires
    # only in the spread build. Strategy 1 fires on every quote of
    # instrument 0.
    spread = s.build["feeds"] > 1

    def slot_for(st, instr):
        if st == 1 and instr == 0:
            return firing_slot(st, instr)
        if st != 0 or instr not in (0, 2, 4):
            return None
        return slot_word(0, type_index(LAYOUT_A, "quote"), instr,
                         [(OPD_LEG_BID, CMP_GT, -1000000), (field(LAYOUT_A, "quote", "bid_sz"), CMP_EQ, 99)],
                         tmpl=0, psrc=field(LAYOUT_A, "quote", "bid_px"), poff=0, qty=1, leg=LEG_PAIR)
    standard(s, LAYOUT_A, instruments=8, slot_for=slot_for)
    s.table(None, UNIT_TRG, TBL_PAIR, 2, Bits().set(0, 14, LEG_PAIR).set(14, 1, 1))
    s.table(None, UNIT_TRG, TBL_PAIR, 4, Bits().set(0, 14, LEG_PAIR + 1).set(14, 1, 1))
    instruments = [0, 2, 4]
    payloads = [packet_payload(LAYOUT_A, n, [quote_at(instr, 10000 + n, 99)]) for n, instr in enumerate(instruments)]
    s.emit("feed %s lines=ab skew=100" % pcap_of(out, "leg_miss_unset", payloads))
    s.emit("drain")
    s.read(Script.strat_window(0, 0x20C), val=1)
    s.read(Script.strat_window(1, 0x20C), val=0)
    counters(s, 0, orders=int(spread))
    counters(s, 1, orders=1)


# ----------------------------------------------------------------------------
# Ring records: write errors, replaced records and record fields
# ----------------------------------------------------------------------------
SESSION_REG = 0x2000
RING_HEAD, RING_STATUS, RING_DROP = 0x14, 0x1C, 0x218
SND_NXT_0 = 0x10000000
CYCLE_NS = 3.103


def timed_pcap(out, name, timed, feed=0):
    """Feed frames at the given cycles from the first, in a nanosecond pcap."""
    frames = []
    for cycle, payload in timed:
        frame = feed_frame(payload, feed=feed)
        frame.time = cycle * CYCLE_NS / 1e9
        frames.append(frame)
    wrpcap(os.path.join(out, name + ".pcap"), frames, nano=True)
    return name + ".pcap"


def cycle_pcap(out, name, payloads, cycles, feed=0):
    """Feed frames a given number of cycles apart, in a nanosecond pcap."""
    return timed_pcap(out, name, [(n * cycles, p) for n, p in enumerate(payloads)], feed)


def every_ring(s, log2_size=8):
    """An event ring for every strategy and a transmit ring for session 0."""
    for st in range(s.build["strats"]):
        strat_ring(s, st, log2_size)
    session_ring(s, 0, log2_size)


def session_records_whole(s, count):
    """Session 0's ring holds the records of strategy 0's first orders, in order, with no hole."""
    s.emit("rings fields stale")
    for n in range(count):
        s.emit("record session 0 nth=%d aborted=0 strat=0 tcp=0x%x clord=%d" % (n, SND_NXT_0 + 24 * n, n))
    s.read(SESSION_REG + RING_HEAD, val=count)
    s.read(SESSION_REG + RING_STATUS, val=1)
    counters(s, 0, orders=count)


@case
def ring_session_error(s, out):
    # The host memory answers SLVERR to the second record of session 0's
    # ring. The session is held with the error bit set, so orders 3 and 4
    # wait in the strategy's queue, and RING_HEAD stays on the failed
    # record. Once the host clears the error, the failed record is written
    # again to its own slot and three more orders follow: seven frames,
    # seven records and no hole.
    firing_setup(s, (0,))
    session_ring(s, 0, 12)
    s.emit("memory-error session 0 write=2")
    frames = [packet_payload(LAYOUT_A, n, [quote_at(0, 10000 + n, 99)]) for n in range(7)]
    s.emit("feed %s lines=a" % cycle_pcap(out, "ring_session_error_0", frames[:4], 200))
    s.emit("wait 1500")
    s.read(SESSION_REG + RING_STATUS, val=3)
    s.read(SESSION_REG + RING_HEAD, val=1)
    s.read(Script.strat_window(0, 0x200), val=2)
    s.write(SESSION_REG + RING_STATUS, 3)
    s.emit("wait 300")
    s.emit("feed %s lines=a" % cycle_pcap(out, "ring_session_error_1", frames[4:], 200))
    s.emit("drain")
    session_records_whole(s, 7)


@case
def ring_session_error_behind(s, out):
    # Four orders leave back to back, and the memory answers SLVERR to the
    # second record of session 0's ring 80 cycles late, so the records of
    # orders 3 and 4 are issued behind it. After the host clears the error,
    # all three are written again from the failed slot, and the ring shows
    # no hole.
    firing_setup(s, (0,))
    session_ring(s, 0, 12)
    s.emit("memory-error session 0 write=2 delay=80")
    quotes = [quote_at(0, 10000 + n, 99) for n in range(4)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_session_error_behind_0", [packet_payload(LAYOUT_A, 0, quotes)]))
    s.emit("wait 1000")
    s.read(SESSION_REG + RING_STATUS, val=3)
    s.read(SESSION_REG + RING_HEAD, val=1)
    s.write(SESSION_REG + RING_STATUS, 3)
    s.emit("wait 300")
    s.emit("feed %s lines=a" % pcap_of(out, "ring_session_error_behind_1",
                                       [packet_payload(LAYOUT_A, 4, [quote_at(0, 10004, 99)])]))
    s.emit("drain")
    session_records_whole(s, 5)


def error_setup(s, other, strategy_rings):
    """Strategy 0 on session 0, whose first record fails, and another strategy on its own session."""
    firing_setup(s, (0, other), slot=lambda st, instr: firing_slot(st, instr, size=99 if st == 0 else 98))
    if strategy_rings:
        for st in range(s.build["strats"]):
            strat_ring(s, st, 12)
    for session in range(s.build["sessions"]):
        session_ring(s, session, 12)
    s.emit("memory-error session 0 write=1")


def error_other_orders(s, out, name, other, seq):
    """Eight orders of the other strategy, all sent and recorded before session 0's error is cleared."""
    quotes = [packet_payload(LAYOUT_A, seq + n, [quote_at(0, 20000 + n, 98)]) for n in range(8)]
    s.emit("feed %s lines=a delay=600" % cycle_pcap(out, name, quotes, 227))
    s.emit("wait %d" % (7 * 227 + 300))

    # session 0 still held
    s.read(SESSION_REG + RING_STATUS, val=3)
    s.read(SESSION_REG + RING_HEAD, val=0)

    # the other session's records in order
    counters(s, other, orders=8)
    s.read(SESSION_REG + 32 * other + RING_HEAD, val=8)
    for n in range(8):
        s.emit("record session %d nth=%d aborted=0 strat=%d tcp=0x%x clord=%d"
               % (other, n, other, SND_NXT_0 * (1 + other) + 24 * n, 1000 * other + n))

    s.write(SESSION_REG + RING_STATUS, 3)
    s.emit("wait 300")
    s.emit("drain")


@case
def ring_error_other_session(s, out):
    # The memory answers SLVERR to the first record of session 0's ring, so
    # session 0 is held with strategy 0's third order. Strategy 1 fires
    # eight times on session 1 of the same order port before the host
    # clears the error. Every one of its orders must meet the target on the
    # idle port and have its record written while session 0 is held.
    error_setup(s, 1, True)
    quotes = [quote_at(0, 10000 + n, 99) for n in range(3)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_error_other_session_0", [packet_payload(LAYOUT_A, 0, quotes)]))
    error_other_orders(s, out, "ring_error_other_session_1", 1, 3)
    session_records_whole(s, 3)


@case
def ring_error_other_port(s, out):
    # Strategy 0 sends five orders back to back, and the memory answers the
    # first four records 300 cycles late, SLVERR to the first. The four
    # records are then in flight behind the error, and the fifth waits.
    # Strategy 4 fires eight times on session 4 of order port 1 before the
    # host clears the error, and each of its orders must meet the target
    # and have its record written.
    error_setup(s, 4, False)
    s.emit("memory-delay 300 writes=4")
    quotes = [quote_at(0, 10000 + n, 99) for n in range(5)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_error_other_port_0", [packet_payload(LAYOUT_A, 0, quotes)]))
    error_other_orders(s, out, "ring_error_other_port_1", 4, 5)
    session_records_whole(s, 5)


def sequenced_pcap(out, name, events, seq):
    """One quote a packet at the given cycles, numbered on from seq, each firing the strategy of its bid size."""
    timed = []
    for n, (at, size) in enumerate(sorted(events)):
        timed.append((at, packet_payload(LAYOUT_A, seq + n, [quote_at(0, 10000 + seq + n, size)])))
    return timed_pcap(out, name, timed)


QUEUE_STALL = 2500
QUEUE_SPACING = 150


@case
def ring_queue_bound(s, out):
    # Host memory takes no event write for 2,500 cycles while strategy 0
    # fires twelve orders on session 0, 150 cycles apart. Session 0 sends at
    # least four and at most eight of them during the stall, and the rest
    # follow once the event master takes its records again. On the same
    # order port, strategy 1 fires four orders on session 1 and strategy 2
    # eight on session 2, whose ring is off. Neither session is held, so
    # their orders meet the target during the stall. Session 1 is not fired
    # more than four times, because the four bursts the event master may
    # keep are shared by every ring, and a fifth frame may wait for its own
    # queue.
    firing_setup(s, (0, 1, 2), slot=lambda st, instr: firing_slot(st, instr, size=99 - st))
    s.emit("allow queue_full")
    for st in range(s.build["strats"]):
        strat_ring(s, st, 12)
    for session in range(s.build["sessions"]):
        if session != 2:
            session_ring(s, session, 12)

    events = [(QUEUE_SPACING * n, 99) for n in range(12)]
    events += [(QUEUE_SPACING * n + 50, 97) for n in range(8)]
    events += [(QUEUE_SPACING * n + 100, 98) for n in range(4)]
    s.emit("memory-stall %d" % QUEUE_STALL)
    s.emit("feed %s lines=a" % sequenced_pcap(out, "ring_queue_bound", events, 0))
    s.emit("wait %d" % (QUEUE_STALL + 1000))
    s.emit("drain")

    s.emit("stall-sent 0 least=4 most=8")
    s.emit("stall-sent 1 least=4 most=4")
    s.emit("stall-sent 2 least=8 most=8")
    s.emit("rings fields replaced")
    for n in range(4):
        s.emit("record session 1 nth=%d aborted=0 strat=1 tcp=0x%x clord=%d" % (n, 2 * SND_NXT_0 + 24 * n, 1000 + n))
    s.read(SESSION_REG + 32 + RING_HEAD, val=4)
    s.read(SESSION_REG + 64 + RING_HEAD, val=0)
    s.read(SESSION_REG + 64 + RING_STATUS, val=0)
    for st in range(3):
        s.read(Script.strat_window(st, RING_DROP))
    counters(s, 1, orders=4)
    counters(s, 2, orders=8)


@case
def ring_error_disabled(s, out):
    # Session 0's first record gets SLVERR 100 cycles late, so records of
    # strategy 0's next orders are issued behind it, and a fifth order
    # waits for the session. The host turns session 0's ring off before it
    # clears the error. The waiting records are discarded, the session is
    # no longer held, and the fifth order and three more leave with no
    # record. The host then clears the error and sets the ring up again,
    # and the records of the next three orders go from RING_HEAD, the
    # failed record's slot. Strategy 1 fires on session 1 of the same order
    # port all along, and its ring holds every record. Strategy 0 has no
    # event ring, so that its session records have the bursts to
    # themselves.
    firing_setup(s, (0, 1), slot=lambda st, instr: firing_slot(st, instr, size=99 - st))
    for st in range(1, s.build["strats"]):
        strat_ring(s, st, 12)
    for session in range(s.build["sessions"]):
        session_ring(s, session, 12)
    s.emit("memory-error session 0 write=1 delay=100")

    # error with records behind it
    later = sorted([(590, 99)] + [(at, 98) for at in (250, 477, 704, 931)])
    timed = [(0, packet_payload(LAYOUT_A, 0, [quote_at(0, 10000 + n, 99) for n in range(4)]))]
    for n, (at, size) in enumerate(later):
        timed.append((at, packet_payload(LAYOUT_A, 4 + n, [quote_at(0, 10004 + n, size)])))
    s.emit("feed %s lines=a" % timed_pcap(out, "ring_error_disabled_0", timed))
    s.emit("wait 1200")
    s.read(SESSION_REG + RING_STATUS, val=3)
    s.read(SESSION_REG + RING_HEAD, val=0)
    counters(s, 0, orders=4)

    # the case needs a record written behind the failed one
    s.emit("record session 0 nth=1 aborted=0 strat=0 tcp=0x%x clord=1" % (SND_NXT_0 + 24))

    # ring off with the error set
    s.write(SESSION_REG + RING_STATUS, 0)
    s.emit("wait 300")
    s.read(SESSION_REG + RING_STATUS, val=2)
    counters(s, 0, orders=5)
    seq = 4 + len(later)
    events = [(227 * n, 99) for n in range(3)] + [(227 * n + 110, 98) for n in range(3)]
    s.emit("feed %s lines=a" % sequenced_pcap(out, "ring_error_disabled_1", events, seq))
    s.emit("wait 900")
    s.read(SESSION_REG + RING_STATUS, val=2)
    s.read(SESSION_REG + RING_HEAD, val=0)
    counters(s, 0, orders=8)

    # error cleared and ring set up again
    s.write(SESSION_REG + RING_STATUS, 2)
    s.read(SESSION_REG + RING_STATUS, val=0)
    session_ring(s, 0, 12)
    s.emit("wait 100")
    s.emit("feed %s lines=a" % sequenced_pcap(out, "ring_error_disabled_2", events, seq + len(events)))
    s.emit("wait 900")
    s.emit("drain")

    s.emit("rings fields")
    for n in range(3):
        s.emit("record session 0 nth=%d phase=1 aborted=0 strat=0 tcp=0x%x clord=%d"
               % (n, SND_NXT_0 + 24 * (8 + n), 8 + n))
    s.read(SESSION_REG + RING_HEAD, val=3)
    s.read(SESSION_REG + RING_STATUS, val=1)
    counters(s, 0, orders=11)
    for n in range(10):
        s.emit("record session 1 nth=%d aborted=0 strat=1 tcp=0x%x clord=%d" % (n, 2 * SND_NXT_0 + 24 * n, 1000 + n))
    s.read(SESSION_REG + 32 + RING_HEAD, val=10)
    s.read(Script.strat_window(1, RING_DROP))
    counters(s, 1, orders=10)


@case
def ring_abort_then_sent(s, out):
    # Sixteen rounds. Line A's copy of a packet fails its FCS while the
    # order of its first quote is on the wire, which cuts it. The host
    # clears stale at once, and line B's copy, 60 to 130 cycles behind,
    # fires the same order again on the same port, sent whole while the gap
    # and stale records of the bad copy may still wait for every strategy's
    # ring. Strategy 0's ring keeps an aborted and a sent record of every
    # round, and nothing is dropped.
    firing_setup(s, (0,))
    long_template(s, 0)
    every_ring(s)
    rng = random.Random(4501)
    for n in range(16):
        msgs = [quote_at(0, 10000 + n, 99)] + [quote_at(0, 9000 + m, 5) for m in range(5)]
        pcap = pcap_of(out, "ring_abort_then_sent_%d" % n, [packet_payload(LAYOUT_A, 6 * n, msgs)])
        s.emit("feed %s lines=ab skew=%d bada=0" % (pcap, rng.randint(60, 130)))
        s.emit("wait 60")
        s.emit("clear 0")
        s.emit("wait 600")
    s.emit("drain")
    s.emit("rings fields stale")
    s.emit("records 0 kind=3 count=16")
    s.emit("records 0 kind=1 count=16")
    s.read(Script.strat_window(0, RING_DROP), val=0)
    counters(s, 0, orders=16, aborted=16)


@case
def ring_sent_then_abort(s, out):
    # Twelve pairs. A bad frame on line A queues its gap and stale records for
    # every strategy's ring, and the host's CLEAR starts two packets on line
    # A at once. The first packet's quote fires an order that is sent whole,
    # and the second packet's quote an order on the same port, which its own
    # bad FCS cuts. Line B's copies, 10 cycles behind, repair the bad frames
    # while the feed is stale. Strategy 0's ring keeps the sent and the
    # aborted record of every pair, and nothing is dropped.
    firing_setup(s, (0,))
    every_ring(s)
    beat = message(LAYOUT_A, "beat")
    for n in range(12):
        seq = 7 * n
        spoiled = packet_payload(LAYOUT_A, seq, [beat])
        first = packet_payload(LAYOUT_A, seq + 1, [quote_at(0, 10000 + n, 99)])
        second = packet_payload(LAYOUT_A, seq + 2, [quote_at(0, 11000 + n, 99)] +
                                [quote_at(0, 9000 + m, 5) for m in range(4)])
        s.emit("feed %s lines=ab skew=10 bada=0" % pcap_of(out, "ring_sent_then_abort_%da" % n, [spoiled]))
        s.emit("wait 35")
        pcap = pcap_of(out, "ring_sent_then_abort_%db" % n, [first, second], spacing=None)
        s.emit("feed %s lines=ab skew=10 bada=1 after=write" % pcap)
        s.emit("clear 0")
        s.emit("wait 150")
        s.emit("clear 0")
        s.emit("wait 300")
    s.emit("drain")
    # A gap or stale record that waits when the next cause of the feed comes
    # may be replaced by it, and RING_DROP counts it.
    s.emit("rings fields exact")
    s.emit("records 0 kind=1 count=12")
    s.emit("records 0 kind=3 count=12")
    s.read(Script.strat_window(0, RING_DROP))
    counters(s, 0, orders=12, aborted=12)


@spread_case
def ring_two_strats_port(s, out):
    # 33 rounds. A bad frame on feed 1 queues its gap and stale records for
    # all 16 strategies. Then one feed 0 packet fires strategy 1 and then
    # strategy 2, whose sessions share order port 0, and both orders are
    # sent whole. Each ring keeps a sent record of every order, and nothing
    # is dropped.
    firing_setup(s, (1, 2), slot=lambda st, instr: firing_slot(st, instr, size=96 + st))
    every_ring(s)
    beat = message(LAYOUT_A, "beat")
    for n in range(33):
        bad = pcap_of(out, "ring_two_strats_port_c%d" % n, [packet_payload(LAYOUT_A, n, [beat])], feed=1)
        s.emit("feed %s lines=cd skew=10 bada=0" % bad)
        s.emit("wait 30")
        pair = packet_payload(LAYOUT_A, 2 * n, [quote_at(0, 10000 + n, 97), quote_at(0, 10100 + n, 98)])
        s.emit("feed %s lines=ab skew=100" % pcap_of(out, "ring_two_strats_port_a%d" % n, [pair]))
        s.emit("wait 300")
        s.emit("clear 1")
        s.emit("wait 200")
    s.emit("drain")
    s.emit("rings fields stale")
    for st in (1, 2):
        s.emit("records %d kind=1 count=33" % st)
        s.read(Script.strat_window(st, RING_DROP), val=0)
        counters(s, st, orders=33)


@case
def ring_late_fail_fields(s, out):
    # The second order has ended long before its deciding frame fails its
    # FCS. The late-fail record carries the message sequence, the TCP
    # sequence number sent in bytes 44 to 47, no client order ID and both
    # stamps.
    verdict_setup(s)
    strat_ring(s, 0, 6)
    session_ring(s, 0, 6)
    tail = [quote_at(0, 9000 + m, 5) for m in range(60)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_late_fail_fields_0",
                                       [packet_payload(LAYOUT_A, 0, [quote_at(0, 10000, 99)])]))
    s.emit("drain")
    s.emit("feed %s lines=a bada=0" % pcap_of(out, "ring_late_fail_fields_1",
                                              [packet_payload(LAYOUT_A, 1, [quote_at(0, 10001, 99)] + tail)]))
    s.emit("drain")
    s.emit("wait 1000")
    s.emit("rings fields stale")
    # a 124-byte order carries 70 payload bytes
    s.emit("record strategy 0 kind=6 nth=0 strat=0 cause=0 count=0 seq=1 clord=0 tcp=0x%x" % (SND_NXT_0 + 70))
    s.emit("record session 0 nth=1 aborted=0 tcp=0x%x clord=1" % (SND_NXT_0 + 70))
    counters(s, 0, orders=2, late_fail=1, aborted=0)


@case
def ring_feed_fields(s, out):
    # A hole that times out, then line A alone carries 46 packets of 91
    # quotes so that line B falls 4,096 messages behind and is dead. The
    # gap, stale and dead records carry no stamp, and the gap record no
    # count. The stale record holds generation 1.
    arb_setup(s, hole_timeout=5000)
    strat_ring(s, 0, 8)
    frames = four_quotes(0, 7)
    s.emit("feed %s lines=a" % pcap_of(out, "ring_feed_fields_0", frames[:3] + frames[4:]))
    s.emit("wait 9500")
    gap_regs(s, 0x101, 1, 12, 15)
    big = [packet_payload(LAYOUT_A, 28 + 91 * n, [quote_at(0, 9000 + m, 5) for m in range(91)]) for n in range(46)]
    s.emit("feed %s lines=a" % pcap_of(out, "ring_feed_fields_1", big, spacing=None))
    s.emit("drain")
    gap_regs(s, 0x20101, 1)
    s.emit("rings fields stale")
    s.emit("record strategy 0 kind=4 nth=0 cause=3 count=0 seq=12 last=15 rx=0 tx=0 price=0 qty=0 clord=0 tcp=0")
    s.emit("record strategy 0 kind=5 nth=0 cause=3 count=1 rx=0 tx=0 price=0 qty=0 clord=0 tcp=0")
    s.emit("record strategy 0 kind=8 nth=0 cause=6 count=0 rx=0 tx=0 price=0 qty=0 clord=0 tcp=0")
    counters(s, 0, orders=3)


@case
def ring_abort_early(s, out):
    # 32 rounds. A good packet fires a 124-byte order of strategy 1, and the
    # next packet, bad on line A, fires strategy 0 on the same port with its
    # quote followed by 10 to 25 beats. The PCS holds the port for 4 cycles
    # after each frame, so the verdict meets strategy 0's order in its
    # queue, between its grant and its Start, or on the wire. Line B's
    # copies, 200 cycles behind, fire strategy 0 again after the host's
    # CLEAR. The session record of an order aborted before its Start has no
    # transmit stamp, nor has its aborted record.
    firing_setup(s, (0, 1), slot=lambda st, instr: firing_slot(st, instr, size=99 - st))
    long_template(s, 1)
    for st in (0, 1):
        strat_ring(s, st, 8)
        session_ring(s, st, 8)
    s.emit("tx-stall 0 after=0 cycles=4")
    beat = message(LAYOUT_A, "beat")
    seq = 0
    for n in range(32):
        spoiled = [quote_at(0, 10000 + n, 99)] + [beat] * (10 + n % 16)
        payloads = [packet_payload(LAYOUT_A, seq, [quote_at(0, 12000 + n, 98)]),
                    packet_payload(LAYOUT_A, seq + 1, spoiled)]
        seq += 1 + len(spoiled)
        pcap = pcap_of(out, "ring_abort_early_%d" % n, payloads, spacing=None)
        s.emit("feed %s lines=ab skew=200 bada=1" % pcap)
        s.emit("wait 150")
        s.emit("clear 0")
        s.emit("wait 500")
    s.emit("drain")
    s.emit("rings fields stale early=1")
    for st in (0, 1):
        s.read(Script.strat_window(st, RING_DROP), val=0)
        counters(s, st, orders=32)


@case
def ring_stale_causes(s, out):
    # Three stale causes before any CLEAR: two decoded packets that fail
    # their FCS on line A, each repaired by line B, then a hole on line A
    # that times out. Each cause writes its gap record and a stale record
    # with its own generation, 1, 2 and 3, and nothing is dropped.
    arb_setup(s, hole_timeout=3000)
    strat_ring(s, 0, 6)
    frames = four_quotes(0, 9)
    s.emit("feed %s lines=ab skew=150 bada=1" % pcap_of(out, "ring_stale_causes_0", frames[:3]))
    s.emit("drain")
    s.emit("feed %s lines=ab skew=150 bada=1" % pcap_of(out, "ring_stale_causes_1", frames[3:6]))
    s.emit("drain")
    s.emit("feed %s lines=a" % pcap_of(out, "ring_stale_causes_2", frames[7:9]))
    s.emit("wait 6000")
    s.emit("drain")
    gap_regs(s, 0x301, 3, 24, 27)
    s.emit("rings fields stale")
    for n, cause in enumerate((5, 5, 3)):
        s.emit("record strategy 0 kind=5 nth=%d cause=%d count=%d" % (n, cause, n + 1))
    s.read(Script.strat_window(0, RING_DROP), val=0)


# bid size that fires strategy 0, one more for each later strategy
ERROR_SIZE = 40


class ErrorTraffic:
    """Quotes that fire chosen strategies, with their orders counted."""

    def __init__(self, s, out, rng):
        self.s = s
        self.out = out
        self.rng = rng
        self.seq = 0
        self.segments = 0
        self.fired = {}

    def segment(self, length, others, special, quiet=()):
        """Random packets firing the other strategies, and the special ones at their cycles.

        Every special packet keeps random packets 80 cycles away, and a
        quiet cycle 250 cycles.
        """
        events = list(special)
        busy = [(at, 80) for at, _ in special] + [(at, 250) for at in quiet]
        at = self.rng.randint(0, 150)
        while at < length:
            if all(abs(at - centre) >= reach for centre, reach in busy):
                events.append((at, self.rng.sample(others, self.rng.randint(1, min(3, len(others))))))
            at += self.rng.randint(100, 350)
        events.sort(key=lambda event: event[0])

        timed = []
        for at, strats in events:
            # The standard arming gives strategy st its ways on instrument
            # st / 8, and a bid size of 5 fires nothing.
            msgs = []
            for st in strats:
                msgs.append(quote_at(st // WAYS, 10000 + self.seq + len(msgs), ERROR_SIZE + st))
                self.fired[st] = self.fired.get(st, 0) + 1
            for _ in range(self.rng.randint(0, 2)):
                msgs.insert(self.rng.randint(0, len(msgs)), quote_at(0, 9000 + self.seq + len(msgs), 5))
            timed.append((at, packet_payload(LAYOUT_A, self.seq, msgs)))
            self.seq += len(msgs)
        name = "ring_error_random_%d" % self.segments
        self.segments += 1
        self.s.emit("feed %s lines=a" % timed_pcap(self.out, name, timed))
        self.s.emit("wait %d" % (timed[-1][0] + 700))

    def count(self, st):
        return self.fired.get(st, 0)


def ring_error_reads(s, traffic, strats, orders=None, failed=None):
    """RING_STATUS and RING_HEAD of every session ring, and ORDERS of every strategy.

    A session in failed holds its error, and its head stays on the failed
    record. orders gives the ORDERS count where it is not the number fired.
    """
    failed = failed or {}
    orders = orders or {}
    for st in strats:
        reg = SESSION_REG + 32 * st
        if st in failed:
            s.read(reg + RING_STATUS, val=3)
            s.read(reg + RING_HEAD, val=failed[st])
        else:
            s.read(reg + RING_STATUS, val=1)
            s.read(reg + RING_HEAD, val=traffic.count(st))
        counters(s, st, orders=orders.get(st, traffic.count(st)))


@case
def ring_error_random(s, out):
    # Every strategy fires on its own session at random times, on every
    # order port. The memory answers SLVERR to one record each of sessions
    # a1 and a2, which share an order port, and of session b on another
    # port. a1's record is the first of three back-to-back orders and its
    # response is late, so the other two are issued behind it. b's record
    # fails again when it is written again after the host's first clear,
    # with b's two queued orders issued behind it. The host clears the
    # errors in the order a2, b, a1, b. While an error is set, RING_STATUS
    # reads 3 and RING_HEAD stays on the failed record, and every other
    # session keeps sending on time with all of its records written, which
    # the reads after each spell of traffic check. At the end every ring
    # holds one record for each order, in order.
    build = s.build
    rng = random.Random(5003)
    strats = list(range(build["strats"]))
    per_port = build["sessions"] // build["order_ports"]
    port_a, port_b = rng.sample(range(build["order_ports"]), 2)
    a1, a2 = rng.sample(range(port_a * per_port, (port_a + 1) * per_port), 2)
    b = rng.randrange(port_b * per_port, (port_b + 1) * per_port)
    others = [st for st in strats if st not in (a1, a2, b)]
    s.comment("failing sessions %d and %d on port %d, %d on port %d" % (a1, a2, port_a, b, port_b))

    firing_setup(s, strats, slot=lambda st, instr: firing_slot(st, instr, size=ERROR_SIZE + st))
    for st in strats:
        session_ring(s, st, 12)
    traffic = ErrorTraffic(s, out, rng)

    # orders ahead of the failing ones
    early = {a1: rng.randint(1, 3), a2: rng.randint(0, 2), b: rng.randint(1, 2)}
    slots = rng.sample(range(1, 12), sum(early.values()))
    special = []
    for st, count in early.items():
        for _ in range(count):
            special.append((100 * slots.pop(), [st]))
    failing = {st: early[st] + 1 for st in early}
    head = {st: failing[st] - 1 for st in early}

    # A late error response holds every later response, so the long ones
    # fall where little else is written. The burst's last two frames are
    # granted before a1's response arrives, and b's two queued frames
    # start before its second one.
    burst = 1600
    delays = {a1: rng.randint(70, 140), a2: rng.choice([0, rng.randint(10, 60)]),
              b: rng.choice([0, rng.randint(10, 40)])}
    for st in (a1, a2, b):
        s.emit("memory-error session %d write=%d delay=%d" % (st, failing[st], delays[st]))
    s.emit("memory-error session %d write=%d delay=%d" % (b, failing[b] + 1, rng.randint(120, 160)))
    special.append((burst, [a1, a1, a1]))
    special.append((2000, [a2]))
    special.append((2300, [b]))

    # orders that wait in their queues while held
    waiting = rng.sample(range(2600, 3800, 100), 4)
    for st in (a1, a2, b, b):
        special.append((waiting.pop(), [st]))
    traffic.segment(4000, others, special, quiet=(burst,))

    s.comment("every error set")
    sent = {a1: failing[a1] + 2, a2: failing[a2], b: failing[b]}
    ring_error_reads(s, traffic, strats, orders=sent, failed=head)

    s.comment("a2 cleared")
    s.write(SESSION_REG + 32 * a2 + RING_STATUS, 3)
    traffic.segment(2500, others + [a2], [(rng.randrange(300, 2000, 100), [a1])])
    del sent[a2], head[a2]
    ring_error_reads(s, traffic, strats, orders=sent, failed=head)

    s.comment("b cleared, its record fails again")
    s.write(SESSION_REG + 32 * b + RING_STATUS, 3)
    s.emit("wait 400")
    sent[b] += 2
    ring_error_reads(s, traffic, [b], orders=sent, failed=head)
    traffic.segment(2500, others + [a2], [(rng.randrange(300, 2000, 100), [b])])
    ring_error_reads(s, traffic, strats, orders=sent, failed=head)

    s.comment("a1 cleared")
    s.write(SESSION_REG + 32 * a1 + RING_STATUS, 3)
    traffic.segment(2000, others + [a1, a2], [])
    del sent[a1], head[a1]
    ring_error_reads(s, traffic, strats, orders=sent, failed=head)

    s.comment("b cleared again")
    s.write(SESSION_REG + 32 * b + RING_STATUS, 3)
    traffic.segment(2000, strats, [])
    s.emit("drain")
    s.emit("rings fields stale")
    for st in strats:
        first = (SND_NXT_0 * (st + 1)) & 0xFFFFFFFF
        for n in range(traffic.count(st)):
            s.emit("record session %d nth=%d aborted=0 strat=%d tcp=0x%x clord=%d" %
                   (st, n, st, (first + 24 * n) & 0xFFFFFFFF, 1000 * st + n))
    ring_error_reads(s, traffic, strats)


# ----------------------------------------------------------------------------
# Driver
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--variant", default="quote")
    parser.add_argument("--out", required=True)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or sorted(CASES):
        if args.variant not in VARIANTS.get(name, (args.variant,)):
            continue
        script = Script(args.variant)
        CASES[name](script, args.out)
        script.save(os.path.join(args.out, name + ".cfg"))


if __name__ == "__main__":
    main()
