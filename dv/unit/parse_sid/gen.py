#!/usr/bin/env python3
"""Tables, frames and expected stream handles for the parse_sid unit test.

The hashes are computed with zlib, independently of the RTL: way 0 takes the
low bits of the CRC-32 of the key bytes, way 1 the bits from bit 16 up.
"""
import random
import struct
import sys
import zlib

DEPTH = 64
STASH = 8
HOST_CTX = 16
TBL_SID_MAC = 1
TBL_SID_IP = 2
TBL_SID_STASH = 3


def mac_key_bytes(key):
    kind, mac, vid = key
    return bytes([kind]) + mac.to_bytes(6, "big") + vid.to_bytes(2, "big")


def ip_key_bytes(key):
    kind, src, dst, proto, sport, dport, vid = key
    return (bytes([kind]) + src.to_bytes(16, "big") + dst.to_bytes(16, "big") + bytes([proto]) +
            sport.to_bytes(2, "big") + dport.to_bytes(2, "big") + vid.to_bytes(2, "big"))


def way_index(key_bytes, way):
    h = zlib.crc32(key_bytes)
    return (h if way == 0 else h >> 16) % DEPTH


def mac_data(key, handle, valid=1):
    kind, mac, vid = key
    return mac | vid << 48 | kind << 60 | handle << 64 | valid << 95


def ip_data(key, handle, valid=1):
    kind, src, dst, proto, sport, dport, vid = key
    return (src | dst << 128 | dport << 256 | sport << 272 | proto << 288 | vid << 296 |
            kind << 308 | handle << 320 | valid << 351)


class Table:
    def __init__(self, name, key_bytes, data):
        self.name = name
        self.key_bytes = key_bytes
        self.data = data
        self.ways = [[None] * DEPTH, [None] * DEPTH]
        self.stash = [None] * STASH

    def insert(self, key, handle, rng):
        """Cuckoo insertion as host software would do it. Returns moved slots."""
        cur = (key, handle)
        touched = set()
        for step in range(64):
            for way in (0, 1):
                i = way_index(self.key_bytes(cur[0]), way)
                if self.ways[way][i] is None:
                    self.ways[way][i] = cur
                    touched.add(("w", way, i))
                    return touched
            way = rng.randrange(2)
            i = way_index(self.key_bytes(cur[0]), way)
            cur, self.ways[way][i] = self.ways[way][i], cur
            touched.add(("w", way, i))
        for s in range(STASH):
            if self.stash[s] is None:
                self.stash[s] = cur
                touched.add(("s", 0, s))
                return touched
        # The displaced key found no room, so it leaves the table
        touched.add(("lost", cur))
        return touched

    def lookup(self, key):
        for way in (0, 1):
            e = self.ways[way][way_index(self.key_bytes(key), way)]
            if e is not None and e[0] == key:
                return e[1]
        for e in self.stash:
            if e is not None and e[0] == key:
                return e[1]
        return None

    def slot_write(self, slot, table_id, stash_bit):
        kind, way, i = slot
        e = self.ways[way][i] if kind == "w" else self.stash[i]
        if kind == "w":
            tbl, index = table_id, way << 11 | i
        else:
            tbl, index = TBL_SID_STASH, stash_bit << 3 | i
        if e is None:
            return "W %d %x %096x" % (tbl, index, 0)
        return "W %d %x %096x" % (tbl, index, self.data(e[0], e[1]))

    def where(self, key):
        for way in (0, 1):
            i = way_index(self.key_bytes(key), way)
            e = self.ways[way][i]
            if e is not None and e[0] == key:
                return ("w", way, i)
        for s in range(STASH):
            if self.stash[s] is not None and self.stash[s][0] == key:
                return ("s", 0, s)
        return None


MAC_FIELDS = (2, 48, 12)
IP_FIELDS = (2, 128, 128, 8, 16, 16, 12)


def key_vectors(widths, rng, randoms):
    """The zero key, every key with a single bit set and some random keys.

    The hash is affine in the key bits, so the first two groups alone fix it.
    The kind field is 1 bit wide in a MAC key, which the width 2 covers.
    """
    keys = [tuple(0 for _ in widths)]
    for field, width in enumerate(widths):
        for bit in range(width):
            keys.append(tuple(1 << bit if f == field else 0 for f in range(len(widths))))
    for _ in range(randoms):
        keys.append(tuple(rng.randrange(1 << w) for w in widths))
    return keys


def hash_lines(rng):
    lines = []
    for key in key_vectors(MAC_FIELDS, rng, 50):
        key = (key[0] & 1,) + key[1:]
        lines.append("M %x %x %x %08x" % (key + (zlib.crc32(mac_key_bytes(key)),)))
    for key in key_vectors(IP_FIELDS, rng, 50):
        lines.append("I %x %x %x %x %x %x %x %08x" % (key + (zlib.crc32(ip_key_bytes(key)),)))
    return lines


def build_frame(f):
    out = f["dmac"].to_bytes(6, "big") + f["smac"].to_bytes(6, "big")
    for t, vid in enumerate(f["tags"]):
        out += struct.pack(">HH", 0x8100 if t == 0 else 0x88A8, (5 << 13) | vid)
    ip = f["ip"]
    if ip is None:
        out += struct.pack(">H", 0x88B5)
    elif ip["kind"] == 1:
        hdr = bytearray(20)
        hdr[0] = 0x45
        hdr[9] = ip["proto"]
        hdr[12:16] = ip["src"].to_bytes(4, "big")
        hdr[16:20] = ip["dst"].to_bytes(4, "big")
        out += struct.pack(">H", 0x0800) + bytes(hdr)
        out += struct.pack(">HH", ip["sport"], ip["dport"])
    else:
        hdr = bytearray(40)
        hdr[0] = 0x60
        hdr[6] = ip["proto"]
        hdr[8:24] = ip["src"].to_bytes(16, "big")
        hdr[24:40] = ip["dst"].to_bytes(16, "big")
        out += struct.pack(">H", 0x86DD) + bytes(hdr)
        out += struct.pack(">HH", ip["sport"], ip["dport"])
    length = max(len(out), f["length"])
    out += bytes((i * 7) & 255 for i in range(length - len(out)))
    return out


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    rng = random.Random(7)
    lines = []

    # Port configuration: ip, smac, null enables, PVID, cut-through
    cfg = []
    for p in range(8):
        en = (1, 1, 1) if p < 2 else tuple(rng.randrange(2) for _ in range(3))
        pvid = rng.randrange(1, 4096)
        cfg.append((en, pvid))
        lines.append("P %d %d %d %d %d %d" % (p, en[0], en[1], en[2], pvid, rng.randrange(2)))

    host_pvid = rng.randrange(1, 4096)
    lines.append("H %d" % host_pvid)
    mac_table = Table("mac", mac_key_bytes, mac_data)
    ip_table = Table("ip", ip_key_bytes, ip_data)
    vids = [0, 1, 7, 100, 4095, host_pvid] + [c[1] for c in cfg]

    # Keys
    mac_keys = {}
    for n in range(110):
        key = (n % 2, rng.randrange(1 << 48) & ~(1 << 40), rng.choice(vids))
        mac_keys[key] = rng.randrange(1024)
    ip_keys = {}
    for n in range(100):
        kind = rng.choice([1, 2])
        if kind == 1:
            src, dst = rng.randrange(1 << 32), rng.randrange(1 << 32)
        else:
            src, dst = rng.randrange(1 << 128), rng.randrange(1 << 128)
        proto = rng.choice([6, 17, 1])
        sport, dport = (rng.randrange(65536), rng.randrange(65536)) if proto != 1 else (0, 0)
        ip_keys[(kind, src, dst, proto, sport, dport, rng.choice(vids))] = rng.randrange(1024)
    for key, handle in mac_keys.items():
        mac_table.insert(key, handle, rng)
    for key, handle in ip_keys.items():
        ip_table.insert(key, handle, rng)
    mac_keys = {k: h for k, h in mac_keys.items() if mac_table.lookup(k) == h}
    ip_keys = {k: h for k, h in ip_keys.items() if ip_table.lookup(k) == h}

    def frame_for(ctx, rng, prefer=None):
        port = ctx // 2 if ctx < HOST_CTX else None
        pvid = cfg[port][1] if port is not None else host_pvid
        mode = prefer or rng.choice(["ip", "smac", "dmac", "miss", "mix"])
        f = {"dmac": rng.randrange(1 << 48), "smac": rng.randrange(1 << 48), "tags": [],
             "ip": None, "length": rng.choice([60, 64, 100, 300])}
        key_vid = None
        if mode == "ip" and ip_keys:
            k = rng.choice(list(ip_keys))
            key_vid = k[6]
            f["ip"] = {"kind": k[0], "src": k[1], "dst": k[2], "proto": k[3], "sport": k[4],
                       "dport": k[5]}
        elif mode in ("smac", "dmac", "mix") and mac_keys:
            k = rng.choice(list(mac_keys))
            key_vid = k[2]
            if k[0] == 0:
                f["dmac"] = k[1]
            else:
                f["smac"] = k[1]
            if mode == "mix":
                k2 = rng.choice(list(mac_keys))
                if k2[2] == key_vid:
                    if k2[0] == 0:
                        f["dmac"] = k2[1]
                    else:
                        f["smac"] = k2[1]
        if key_vid is None:
            key_vid = rng.choice(vids)
        # Tag so that the key VID results
        if key_vid == pvid and rng.random() < 0.5:
            f["tags"] = [] if rng.random() < 0.7 else [0]
        elif key_vid != 0:
            f["tags"] = [key_vid] + ([rng.randrange(4096)] if rng.random() < 0.3 else [])
        else:
            f["tags"] = [0]
        if rng.random() < 0.1:
            f["tags"] = [rng.randrange(4096)]
        return f

    def expect(f, ctx):
        port = ctx // 2 if ctx < HOST_CTX else None
        en = cfg[port][0] if port is not None else (1, 1, 1)
        pvid = cfg[port][1] if port is not None else host_pvid
        vid = f["tags"][0] if f["tags"] and f["tags"][0] != 0 else pvid
        ip = f["ip"]
        if en[0] and ip is not None:
            h = ip_table.lookup((ip["kind"], ip["src"], ip["dst"], ip["proto"], ip["sport"],
                                 ip["dport"], vid))
            if h is not None:
                return h
        if en[1]:
            h = mac_table.lookup((1, f["smac"], vid))
            if h is not None:
                return h
        if en[2]:
            h = mac_table.lookup((0, f["dmac"], vid))
            if h is not None:
                return h
        return None

    head = [0]

    def emit_frame(ctx, f, exp, race=False, alt=None):
        head[0] = (head[0] + 1) % (1 << 15)
        data = build_frame(f)
        e = "%d %d" % ((1, exp) if exp is not None else (0, 0))
        a = "%d %d %d" % (int(race), alt is not None, alt if alt is not None else 0)
        lines.append("F %d %x %s %s %d" % (ctx, head[0], e, a, len(data)))
        lines.append(" ".join("%02x" % x for x in data))

    # Frames before initialization ends are dropped
    for n in range(6):
        ctx = rng.randrange(17)
        f = frame_for(ctx, rng)
        lines.append("I")
        emit_frame(ctx, f, None)
    lines.append("Q")
    lines.append("D")
    lines.append("S")

    # Table writes, then read back a sample
    for table, tbl_id, sbit in ((mac_table, TBL_SID_MAC, 0), (ip_table, TBL_SID_IP, 1)):
        for way in (0, 1):
            for i in range(DEPTH):
                if table.ways[way][i] is not None:
                    lines.append(table.slot_write(("w", way, i), tbl_id, sbit))
        for s in range(STASH):
            lines.append(table.slot_write(("s", 0, s), tbl_id, sbit))
    lines.append("S")
    for table, tbl_id, sbit in ((mac_table, TBL_SID_MAC, 0), (ip_table, TBL_SID_IP, 1)):
        for n in range(12):
            way, i = rng.randrange(2), rng.randrange(DEPTH)
            e = table.ways[way][i]
            data = table.data(e[0], e[1]) if e else None
            if data is not None:
                lines.append("R %d %x %096x 0" % (tbl_id, way << 11 | i, data))
        for s in range(STASH):
            e = table.stash[s]
            if e is not None:
                lines.append("R %d %x %096x 0" % (TBL_SID_STASH, sbit << 3 | s,
                                                   table.data(e[0], e[1])))
    lines.append("R %d %x %096x 1" % (TBL_SID_MAC, 1 << 12, 0))
    lines.append("R %d %x %096x 1" % (TBL_SID_STASH, 1 << 4, 0))
    lines.append("S")
    stash_used = sum(1 for e in mac_table.stash + ip_table.stash if e is not None)

    # Lookups on every context
    for n in range(1500):
        ctx = rng.randrange(17)
        f = frame_for(ctx, rng)
        emit_frame(ctx, f, expect(f, ctx))
        if n % 20 == 0:
            lines.append("L")
        if n % 200 == 199:
            lines.append("S")
    lines.append("S")

    # A handle rewrite racing lookups of the same key
    races = 0
    for r in range(24):
        if r % 2 == 0:
            key = rng.choice(list(ip_keys))
            table, tbl_id, sbit = ip_table, TBL_SID_IP, 1
            prefer = "ip"
        else:
            key = rng.choice([k for k in mac_keys if k[0] == 0])
            table, tbl_id, sbit = mac_table, TBL_SID_MAC, 0
            prefer = "dmac"
        slot = table.where(key)
        frames = []
        for n in range(10):
            ctx = rng.choice([c for c in range(17)
                              if c == HOST_CTX or cfg[c // 2][0] == (1, 1, 1)])
            f = frame_for(ctx, rng, prefer)
            if prefer == "ip":
                f["ip"] = {"kind": key[0], "src": key[1], "dst": key[2], "proto": key[3],
                           "sport": key[4], "dport": key[5]}
                vid = key[6]
            else:
                f["dmac"] = key[1]
                vid = key[2]
            pvid = cfg[ctx // 2][1] if ctx < HOST_CTX else host_pvid
            f["tags"] = [] if vid == pvid else [vid]
            if vid == 0:
                continue
            frames.append((ctx, f, expect(f, ctx)))
        new_handle = rng.randrange(1024)
        if prefer == "ip":
            ip_keys[key] = new_handle
        else:
            mac_keys[key] = new_handle
        kind, way, i = slot
        if kind == "w":
            table.ways[way][i] = (key, new_handle)
        else:
            table.stash[i] = (key, new_handle)
        write = table.slot_write(slot, tbl_id, sbit)
        lines.append("X %d %s" % (rng.randrange(0, 120), write[2:]))
        for ctx, f, old in frames:
            emit_frame(ctx, f, old, True, expect(f, ctx))
            races += 1
        lines.append("S")

    lines.append("END")
    with open(out_dir + "/vectors.txt", "w") as fh:
        fh.write("\n".join(lines) + "\n")
    with open(out_dir + "/hashes.txt", "w") as fh:
        fh.write("\n".join(hash_lines(rng)) + "\nEND\n")
    sys.stderr.write("parse_sid: %d MAC keys, %d IP keys, %d in stash, %d race frames\n" %
                     (len(mac_keys), len(ip_keys), stash_used, races))


if __name__ == "__main__":
    main()
