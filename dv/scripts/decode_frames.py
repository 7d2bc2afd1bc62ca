#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# decode_frames.py
# Cross-check RoCEv2 frames of a pcap with scapy and tshark
# ----------------------------------------------------------------------------
import argparse
import ipaddress
import struct
import subprocess
import sys
import zlib

from scapy.all import IP, UDP, Dot1Q, Ether, IPv6, rdpcap
from scapy.contrib.roce import AETH, BTH

ROCE_PORT = 4791
MIN_FRAME = 60

# Opcode sets, reliable connection
RETH_OPS = {0x06, 0x0A, 0x0B, 0x0C}
IMMDT_OPS = {0x03, 0x05, 0x09, 0x0B}
AETH_OPS = {0x0D, 0x0F, 0x10, 0x11, 0x12}
ATOMIC_OPS = {0x13, 0x14}
ATOMIC_ACK_OPS = {0x12}
NO_PAYLOAD_OPS = {0x0C, 0x11, 0x12, 0x13, 0x14}

# Compared field, tshark field
TSHARK_FIELDS = [
    ("eth_dst", "eth.dst"),
    ("eth_src", "eth.src"),
    ("vlan_id", "vlan.id"),
    ("ip_src", "ip.src"),
    ("ip_dst", "ip.dst"),
    ("ip_tos", "ip.dsfield"),
    ("ip_ttl", "ip.ttl"),
    ("ip_id", "ip.id"),
    ("ip_len", "ip.len"),
    ("ip_checksum_status", "ip.checksum.status"),
    ("ip6_src", "ipv6.src"),
    ("ip6_dst", "ipv6.dst"),
    ("ip6_tclass", "ipv6.tclass"),
    ("ip6_flow", "ipv6.flow"),
    ("ip6_hlim", "ipv6.hlim"),
    ("ip6_plen", "ipv6.plen"),
    ("udp_sport", "udp.srcport"),
    ("udp_dport", "udp.dstport"),
    ("udp_len", "udp.length"),
    ("opcode", "infiniband.bth.opcode"),
    ("se", "infiniband.bth.se"),
    ("migreq", "infiniband.bth.m"),
    ("padcount", "infiniband.bth.padcnt"),
    ("tver", "infiniband.bth.tver"),
    ("pkey", "infiniband.bth.p_key"),
    ("dqpn", "infiniband.bth.destqp"),
    ("ackreq", "infiniband.bth.a"),
    ("resv7", "infiniband.bth.reserved7"),
    ("psn", "infiniband.bth.psn"),
    ("va", "infiniband.reth.va"),
    ("rkey", "infiniband.reth.r_key"),
    ("dmalen", "infiniband.reth.dmalen"),
    ("syndrome", "infiniband.aeth.syndrome"),
    ("msn", "infiniband.aeth.msn"),
    ("immdt", "infiniband.immdt"),
    ("swap_add", "infiniband.atomiceth.swapdt"),
    ("compare", "infiniband.atomiceth.cmpdt"),
    ("orig", "infiniband.atomicacketh.origremdt"),
    ("icrc", "infiniband.invariant.crc"),
    ("payload", "data.data"),
]


def icrc_of(frame, ip_offset):
    """ICRC over the masked pseudo-header, computed here without scapy."""
    data = bytearray(frame[ip_offset:-4])
    if data[0] >> 4 == 6:
        data[0] |= 0x0F
        data[1:4] = b"\xff\xff\xff"
        data[7] = 0xFF
        udp = 40
    else:
        data[1] = data[8] = data[10] = data[11] = 0xFF
        udp = 4 * (data[0] & 0x0F)
    data[udp + 6] = data[udp + 7] = 0xFF
    data[udp + 12] = 0xFF
    return zlib.crc32(b"\xff" * 8 + bytes(data)) & 0xFFFFFFFF


def ipv4_checksum(header):
    words = struct.unpack("!10H", header[:10] + b"\0\0" + header[12:20])
    total = sum(words)
    total = (total & 0xFFFF) + (total >> 16)
    total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def decode_scapy(frame):
    """Fields by scapy's layers; extended headers by their tshark layouts."""
    packet = Ether(frame)
    if not packet.haslayer(UDP) or packet[UDP].dport != ROCE_PORT:
        raise ValueError("no UDP to port %d" % ROCE_PORT)
    if not packet.haslayer(BTH):
        raise ValueError("scapy found no BTH")
    fields = {"eth_dst": packet.dst, "eth_src": packet.src}
    errors = []
    if packet.haslayer(Dot1Q):
        fields["vlan_id"] = packet[Dot1Q].vlan
    if packet.haslayer(IP):
        ip = packet[IP]
        ip_offset = len(packet) - len(ip)
        fields.update(ip_src=ip.src, ip_dst=ip.dst, ip_tos=ip.tos, ip_ttl=ip.ttl,
                      ip_id=ip.id, ip_len=ip.len, ip_checksum_status=1)
        if ipv4_checksum(frame[ip_offset:ip_offset + 20]) != ip.chksum:
            errors.append("IPv4 header checksum")
        ip_payload = ip.len - 4 * ip.ihl
        ip_end = ip_offset + ip.len
        udp_offset = ip_offset + 4 * ip.ihl
    elif packet.haslayer(IPv6):
        ip = packet[IPv6]
        ip_offset = len(packet) - len(ip)
        fields.update(ip6_src=ip.src, ip6_dst=ip.dst, ip6_tclass=ip.tc, ip6_flow=ip.fl,
                      ip6_hlim=ip.hlim, ip6_plen=ip.plen)
        ip_payload = ip.plen
        ip_end = ip_offset + 40 + ip.plen
        udp_offset = ip_offset + 40
    else:
        raise ValueError("no IPv4 or IPv6 header")
    # Only a frame padded to the Ethernet minimum may run past its IP packet.
    if ip_end > len(frame) or (ip_end < len(frame) and len(frame) > MIN_FRAME):
        errors.append("IP packet ends at byte %d of a %d-byte frame" % (ip_end, len(frame)))
    if ip_end < len(frame):
        frame = frame[:ip_end]
        packet = Ether(frame)
    udp = packet[UDP]
    fields.update(udp_sport=udp.sport, udp_dport=udp.dport, udp_len=udp.len)
    if udp.len != ip_payload:
        errors.append("UDP length %d, IP leaves %d" % (udp.len, ip_payload))

    bth = packet[BTH]
    op = bth.opcode
    fields.update(opcode=op, se=bth.solicited, migreq=bth.migreq, padcount=bth.padcount,
                  tver=bth.version, pkey=bth.pkey, dqpn=bth.dqpn, ackreq=bth.ackreq,
                  resv7=bth.resv7, psn=bth.psn, icrc=bth.icrc)
    if op > 0x14:
        raise ValueError("opcode 0x%02x not a reliable-connection opcode" % op)

    rest = frame[udp_offset + 8 + 12:-4]
    if op in RETH_OPS:
        fields["va"], fields["rkey"], fields["dmalen"] = struct.unpack("!QII", rest[:16])
        rest = rest[16:]
    if op in ATOMIC_OPS:
        (fields["va"], fields["rkey"], fields["swap_add"],
         fields["compare"]) = struct.unpack("!QIQQ", rest[:28])
        rest = rest[28:]
    if op in AETH_OPS:
        aeth = AETH(rest[:4])
        fields["syndrome"], fields["msn"] = aeth.syndrome, aeth.msn
        rest = rest[4:]
    if op in ATOMIC_ACK_OPS:
        (fields["orig"],) = struct.unpack("!Q", rest[:8])
        rest = rest[8:]
    if op in IMMDT_OPS:
        fields["immdt"] = rest[:4].hex()
        rest = rest[4:]
    # tshark shows the pad bytes as part of the data
    if rest:
        fields["payload"] = rest.hex()
    if bth.padcount:
        rest = rest[:-bth.padcount]
    if op in NO_PAYLOAD_OPS and rest:
        errors.append("%d payload bytes on opcode 0x%02x" % (len(rest), op))

    # ICRC three ways: the wire, this script, and scapy's own computation
    own = icrc_of(frame, ip_offset)
    wire = struct.unpack("<I", frame[-4:])[0]
    reference = struct.unpack("<I", bth.compute_icrc(b""))[0]
    if wire != own or wire != reference:
        errors.append("ICRC wire %08x, computed %08x, scapy %08x" % (wire, own, reference))
    fields["icrc"] = wire
    return fields, errors


def heuristics_to_disable():
    listing = subprocess.run(["tshark", "-G", "heuristic-decodes"], capture_output=True,
                             text=True, check=True).stdout
    names = []
    for line in listing.splitlines():
        columns = line.split("\t")
        if len(columns) >= 5 and columns[0].startswith("infiniband"):
            names.append(columns[4])
    return names


def decode_tshark(path):
    command = ["tshark", "-r", path, "-n", "-o", "ip.check_checksum:TRUE",
               "-d", "udp.port==%d,infiniband" % ROCE_PORT,
               "-T", "fields", "-E", "separator=\t", "-E", "occurrence=f",
               "-e", "frame.number", "-e", "_ws.malformed"]
    # Payload heuristics would claim random payloads as upper protocols.
    for name in heuristics_to_disable():
        command += ["--disable-heuristic", name]
    for _, field in TSHARK_FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    rows = {}
    for line in result.stdout.splitlines():
        columns = line.split("\t")
        rows[int(columns[0])] = (columns[1], columns[2:])
    return rows


def normalise(name, text):
    if text in ("True", "False"):
        return int(text == "True")
    if name in ("eth_dst", "eth_src", "ip_src", "ip_dst", "ip6_src", "ip6_dst",
                "immdt", "payload"):
        return text.replace(":", "").lower() if name in ("immdt", "payload") else text
    return int(text, 0)


def compare(scapy_fields, tshark_row):
    malformed, values = tshark_row
    errors = ["tshark: malformed"] if malformed else []
    for (name, field), text in zip(TSHARK_FIELDS, values):
        mine = scapy_fields.get(name)
        if name == "icrc" and text:
            # tshark shows the ICRC bytes in wire order
            text = "0x%08x" % struct.unpack("<I", struct.pack(">I", int(text, 0)))[0]
        if text == "" and mine is None:
            continue
        if text == "" or mine is None:
            errors.append("%s: scapy %s, tshark %s" % (field, mine, text or "absent"))
            continue
        theirs = normalise(name, text)
        if isinstance(mine, str) and name.startswith("ip6"):
            mine, theirs = ipaddress.ip_address(mine), ipaddress.ip_address(theirs)
        if mine != theirs:
            errors.append("%s: scapy %.40s, tshark %.40s" % (field, mine, theirs))
    return errors


def main():
    parser = argparse.ArgumentParser(description="Decode RoCEv2 frames with scapy and tshark")
    parser.add_argument("pcap")
    parser.add_argument("--quiet", action="store_true", help="print at most ten failing frames")
    args = parser.parse_args()

    frames = rdpcap(args.pcap)
    rows = decode_tshark(args.pcap)
    failed = 0
    versions = {4: 0, 6: 0}
    for number, frame in enumerate(frames, start=1):
        data = bytes(frame)
        try:
            fields, errors = decode_scapy(data)
            versions[6 if "ip6_src" in fields else 4] += 1
        except (ValueError, struct.error, IndexError) as error:
            fields, errors = {}, ["scapy: %s" % error]
        if number not in rows:
            errors.append("tshark: no row")
        elif fields:
            errors += compare(fields, rows[number])
        if errors:
            failed += 1
            if not args.quiet or failed <= 10:
                print("frame %d: %s" % (number, "; ".join(errors)))

    verdict = "PASS" if failed == 0 and frames else "FAIL"
    print("decode_frames: %s %d frames (%d IPv4, %d IPv6), %d failed" %
          (verdict, len(frames), versions[4], versions[6], failed))
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
