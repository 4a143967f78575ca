#!/usr/bin/env python3
# =============================================================================
# pkt_check.py : independent packet vectors, failure mark and cut packets
# =============================================================================
"""Recompute the worked packet vectors, the failure mark and cut packets.

The arithmetic here is written from the packet format of the interface
specification, bit by bit over polynomials, and shares no code with the
design package. The script checks that the vectors typed into the
specification and the package testbench equal the computed ones, that no
single byte error of a packet can cancel the failure mark, and that a packet
cut by a core reset passes its checks with other bytes for no more than one
packet in 65,536 of any class, at any cut.
"""

import pathlib
import random
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

HEC_POLY = 0b1_0000_0111          # x^8+x^2+x+1
CRC_POLY = 0b1_0001_0000_0010_0001  # x^16+x^12+x^5+1
HEC_COSET = 0x55
KEY_TAP = 13
PKT_BYTES = 16


def poly_mod(value, nbits, poly, degree):
    """Remainder of a bit string (most significant first) by poly."""
    for bit in range(nbits - 1, degree - 1, -1):
        if value >> bit & 1:
            value ^= poly << (bit - degree)
    return value


def hec(header):
    value = int.from_bytes(bytes(header), "big") << 8
    return poly_mod(value, 48, HEC_POLY, 8) ^ HEC_COSET


def crc16(data, init=0xFFFF):
    """CRC-16 with a preset register: init is added to the first 16 bits."""
    nbits = 8 * len(data)
    value = int.from_bytes(bytes(data), "big")
    value ^= init << (nbits - 16)
    return poly_mod(value << 16, nbits + 16, CRC_POLY, 16)


def key_stream(seed, nbits=64):
    """Key register: steps as the CRC-16 register with its own bit 13 as data."""
    state = seed
    out = 0
    for _ in range(nbits):
        data = state >> KEY_TAP & 1
        out = out << 1 | data
        state = poly_mod(state << 1 ^ data << 16, 17, CRC_POLY, 16)
    return list(out.to_bytes(nbits // 8, "big"))


def header(kind, node, tag, host, op, retry, seq, addr):
    return [kind << 6 | node, tag << 4 | host << 2 | op, retry << 7 | seq,
            addr >> 8, addr & 0xFF]


def build(hdr, plain, mark=False):
    seed = crc16(hdr)
    wire = [p ^ k for p, k in zip(plain, key_stream(seed))]
    check = crc16(hdr + wire) ^ (FAIL_MARK if mark else 0)
    return hdr + [hec(hdr)] + wire + [check >> 8, check & 0xFF]


def words(word0, word1):
    return list(word0.to_bytes(4, "big") + word1.to_bytes(4, "big"))


def response(final, code, effect, replay, data):
    status = final << 7 | code << 3 | effect << 2 | replay << 1
    return [status, 0] + list(data.to_bytes(4, "big")) + [0, 0]


def check_ok(pkt):
    hdr_ok = pkt[5] == hec(pkt[0:5])
    crc_ok = crc16(pkt[0:5] + pkt[6:14]) == (pkt[14] << 8 | pkt[15])
    return hdr_ok, crc_ok


def read_mark():
    text = (ROOT / "rtl" / "mpsn_pkg.sv").read_text()
    found = re.search(r"CrcFailMark\s*=\s*16'h([0-9A-Fa-f_]+)", text)
    if not found:
        sys.exit("ERROR   CrcFailMark not found in the design package")
    return int(found.group(1).replace("_", ""), 16)


FAIL_MARK = read_mark()


def vectors():
    v2_hdr = header(1, 5, 3, 0, 1, 0, 5, 0x0010)
    v2 = build(v2_hdr, words(0x12345678, 0))
    rsp_hdr = header(2, 5, 3, 0, 1, 0, 5, 0x0010)
    v8_in = list(v2)
    v8_in[3] ^= 0x10
    v8_hdr = list(v8_in[0:5])
    v8_hdr[0] ^= 0xC0
    v8_body = v8_hdr + v8_in[6:14]
    v8_check = crc16(v8_body) ^ FAIL_MARK
    v8 = v8_hdr + [v8_in[5] ^ 0x5F] + v8_in[6:14] + [v8_check >> 8, v8_check & 0xFF]
    return [
        ("V1", build([0] * 5, [0] * 8)),
        ("V2", v2),
        ("V3", build(rsp_hdr, response(0, 0, 0, 0, 0))),
        ("V4", build(rsp_hdr, response(1, 0, 0, 0, 0))),
        ("V5", build(header(2, 63, 15, 1, 0, 1, 127, 0x8000),
                     response(1, 0, 0, 0, 0xCAFEF00D))),
        ("V6", build(header(3, 2, 7, 2, 1, 0, 9, 0x0123), words(0x0000ABCD, 0))),
        ("V7", build(header(1, 9, 0, 0, 2, 0, 33, 0x0042), words(0x10, 0x11))),
        ("V8", v8),
    ]


def check_mark(failures):
    """No packet marked failed passes after zero or one byte error."""
    rng = random.Random(7)
    for trial in range(4):
        hdr = header(2, rng.randrange(64), rng.randrange(16), rng.randrange(3),
                     rng.randrange(4), rng.randrange(2), rng.randrange(128),
                     rng.randrange(65536))
        pkt = build(hdr, [rng.randrange(256) for _ in range(8)], mark=True)
        if check_ok(pkt)[1]:
            failures.append(f"marked packet {trial} passes its CRC-16")
        for pos in range(16):
            for err in range(1, 256):
                bad = list(pkt)
                bad[pos] ^= err
                hdr_ok, crc_ok = check_ok(bad)
                if hdr_ok and crc_ok:
                    failures.append(f"error {err:02X} at byte {pos} cancels the mark")
    if FAIL_MARK == 0:
        failures.append("failure mark is zero")


# A core reset cuts a packet after any byte. The transmitter then sends zero
# bytes and, after the release, the idle packets of the flush. Every check is
# affine in the free bits of a packet class, so the number of cut packets
# that pass is counted exactly by elimination over GF(2).
HEADER_FIELDS = [("node", 6), ("tag", 4), ("host", 2), ("retry", 1), ("seq", 7)]


def request_class(kind, op, addr_bits, data_fields, plain):
    fields = HEADER_FIELDS + [("addr", addr_bits)] + data_fields

    def make(f):
        hdr = header(kind, f["node"], f["tag"], f["host"], op, f["retry"], f["seq"], f["addr"])
        return build(hdr, plain(f))
    return fields, make


def response_class():
    fields = HEADER_FIELDS + [("addr", 16), ("op", 2), ("final", 1), ("code", 4),
                              ("effect", 1), ("replay", 1), ("data", 32)]

    def make(f):
        hdr = header(2, f["node"], f["tag"], f["host"], f["op"], f["retry"], f["seq"], f["addr"])
        return build(hdr, response(f["final"], f["code"], f["effect"], f["replay"], f["data"]))
    return fields, make


def cut_classes():
    def no_data(f):
        return words(0, 0)
    return [
        ("idle", ([], lambda f: build([0] * 5, [0] * 8))),
        ("read", request_class(1, 0, 16, [], no_data)),
        ("sync op", request_class(1, 3, 7, [], no_data)),
        ("write below 0x1_0000", request_class(1, 1, 16, [("data", 16)],
                                               lambda f: words(f["data"], 0))),
        ("compare-and-write", request_class(1, 2, 16, [("expected", 32), ("new", 32)],
                                            lambda f: words(f["expected"], f["new"]))),
        ("broadcast", request_class(3, 1, 16, [("data", 32)], lambda f: words(f["data"], 0))),
        ("response", response_class()),
    ]


def unpack(fields, bits):
    values = {}
    for name, width in reversed(fields):
        values[name] = bits & ((1 << width) - 1)
        bits >>= width
    return values


def syndrome(pkt):
    """HEC and CRC-16 check of a packet, zero when both are good."""
    hec_bad = pkt[5] ^ hec(pkt[0:5])
    crc_bad = (pkt[14] << 8 | pkt[15]) ^ crc16(pkt[0:5] + pkt[6:14])
    return hec_bad << 16 | crc_bad


def reduce(vector, basis):
    while vector:
        lead = vector.bit_length() - 1
        if lead not in basis:
            return vector
        vector ^= basis[lead]
    return 0


def solutions(offset, columns):
    """Number of x with offset + (sum of x_i columns_i) = 0 over GF(2)."""
    basis = {}
    for column in columns:
        rest = reduce(column, basis)
        if rest:
            basis[rest.bit_length() - 1] = rest
    if reduce(offset, basis):
        return 0
    return 1 << (len(columns) - len(basis))


def reset_tails(sent):
    length = PKT_BYTES - sent
    flush = build([0] * 5, [0] * 8) * 2
    tails = [[0] * length]
    for zeros in range(1, length):
        tail = ([0] * zeros + flush)[:length]
        if tail not in tails:
            tails.append(tail)
    return tails


def cut_view(pkt, sent, tail):
    """Check of a packet cut after sent bytes, and what the tail changed."""
    changed = int.from_bytes(bytes(pkt[sent:]), "big") ^ int.from_bytes(bytes(tail), "big")
    return syndrome(pkt[:sent] + tail), changed


def check_cuts(failures):
    """A cut packet passes with other bytes no more often than 1 in 65,536."""
    rng = random.Random(11)
    for name, (fields, make) in cut_classes():
        width = sum(w for _, w in fields)
        base = make(unpack(fields, 0))
        units = [make(unpack(fields, 1 << i)) for i in range(width)]
        probes = [make(unpack(fields, bits)) + [bits]
                  for bits in (rng.getrandbits(width) for _ in range(3 if width else 0))]
        rates = []
        for sent in range(1, PKT_BYTES):
            worst = 0
            for tail in reset_tails(sent):
                check0, changed0 = cut_view(base, sent, tail)
                views = [cut_view(unit, sent, tail) for unit in units]
                checks = [check ^ check0 for check, _ in views]
                changes = [changed ^ changed0 for _, changed in views]

                # Both forms are affine in the free bits
                for probe in probes:
                    check, changed = cut_view(probe[:PKT_BYTES], sent, tail)
                    for i in range(width):
                        if probe[PKT_BYTES] >> i & 1:
                            check ^= checks[i]
                            changed ^= changes[i]
                    if (check, changed) != (check0, changed0):
                        failures.append(f"{name} checks are not affine after byte {sent - 1}")

                passing = solutions(check0, checks)
                unchanged = solutions(changed0, changes)
                if unchanged > passing:
                    failures.append(f"{name} after byte {sent - 1}: an uncut packet fails")
                other = passing - unchanged
                if other << 16 > 1 << width:
                    failures.append(f"{name} cut after byte {sent - 1}, tail "
                                    + "".join(f"{b:02X}" for b in tail)
                                    + f": {other} of 2^{width} pass with other bytes")
                worst = max(worst, other)
            rates.append(f"{worst.bit_length() - 1 - width}" if worst else "-")
        print(f"NOTE    cut {name:20s} log2 pass rate after byte 0 to 14: " + " ".join(rates))


def check_copies(table, failures):
    tb_text = (ROOT / "dv" / "tests" / "mpsn_pkt_vectors_tb.sv").read_text().upper()
    doc_text = (ROOT / "doc" / "interface.rst").read_text().upper()
    for name, pkt in table:
        wire = " ".join(f"{b:02X}" for b in pkt)
        if wire not in doc_text:
            failures.append(f"{name} differs in the specification, computed {wire}")
        if name != "V8" and "128'H" + "_".join(f"{b:02X}" for b in pkt) not in tb_text:
            failures.append(f"{name} differs in the package testbench, computed {wire}")


def main():
    failures = []
    table = vectors()
    for name, pkt in table:
        print(f"NOTE    {name}  " + " ".join(f"{b:02X}" for b in pkt))
    check_mark(failures)
    check_cuts(failures)
    check_copies(table, failures)
    for failure in failures:
        print(f"ERROR   {failure}")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
