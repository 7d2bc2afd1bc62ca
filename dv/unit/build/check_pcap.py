#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_pcap.py
# Decode builder frames with scapy and tshark, compare
# ----------------------------------------------------------------------------
"""Check a pcap of transmitted frames with scapy and tshark.

scapy recomputes every ICRC (IPv4 and IPv6) and the IPv4 header checksum, and
both decoders must agree on the BTH fields and on which transport headers
follow it. Exits 1 on any disagreement, missing tool or empty capture.
"""

import subprocess
import sys

from scapy.all import IP, IPv6, UDP, Ether, PcapReader, raw
from scapy.contrib.roce import BTH

# headers after BTH by opcode, as in the interface specification
# (tshark checksum status: 0 bad, 1 good, 2 not verified)
RETH_OPS = {0x06, 0x0A, 0x0B, 0x0C}
IMM_OPS = {0x03, 0x05, 0x09, 0x0B}
AETH_OPS = {0x0D, 0x0F, 0x10, 0x11, 0x12}
ATOMIC_OPS = {0x13, 0x14}
ATOMIC_ACK_OPS = {0x12}

TSHARK_FIELDS = [
    "frame.number",
    "infiniband.bth.opcode",
    "infiniband.bth.destqp",
    "infiniband.bth.psn",
    "infiniband.bth.p_key",
    "infiniband.bth.padcnt",
    "infiniband.reth",
    "infiniband.immdt",
    "infiniband.aeth.syndrome",
    "infiniband.atomiceth",
    "infiniband.atomicacketh",
    "infiniband.invariant.crc",
    "ip.checksum.status",
    "_ws.malformed.expert",
]


def scapy_decode(path):
    frames = []
    with PcapReader(path) as reader:
        for packet in reader:
            data = raw(packet)
            frame = Ether(data)
            errors = []
            if UDP not in frame or frame[UDP].dport != 4791 or BTH not in frame:
                errors.append("not RoCEv2")
                frames.append((None, errors))
                continue
            rebuilt = frame.copy()
            rebuilt[BTH].icrc = None
            if IP in rebuilt:
                rebuilt[IP].chksum = None
            if raw(rebuilt) != data:
                errors.append("ICRC or IPv4 checksum differs from scapy's")
            bth = frame[BTH]
            fields = {
                "version": 6 if IPv6 in frame else 4,
                "opcode": bth.opcode,
                "dqpn": bth.dqpn,
                "psn": bth.psn,
                "pkey": bth.pkey,
                "pad": bth.padcount,
            }
            frames.append((fields, errors))
    return frames


def tshark_decode(path):
    # The RPC-over-RDMA heuristic takes short SEND payloads for its own
    # messages and calls them malformed, so it is switched off.
    command = ["tshark", "-r", path, "--disable-protocol", "rpcordma",
               "-o", "ip.check_checksum:TRUE", "-T", "fields",
               "-E", "separator=\t", "-E", "occurrence=f"]
    for field in TSHARK_FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    rows = []
    for line in result.stdout.splitlines():
        values = line.split("\t")
        values += [""] * (len(TSHARK_FIELDS) - len(values))
        rows.append(dict(zip(TSHARK_FIELDS, values)))
    return rows


def as_int(text):
    return int(text, 0) if text else None


def main():
    if len(sys.argv) != 2:
        print("usage: check_pcap.py FILE.pcap")
        return 1
    path = sys.argv[1]
    scapy_frames = scapy_decode(path)
    tshark_rows = tshark_decode(path)
    if not scapy_frames:
        print("FAIL: no frames in the capture")
        return 1
    if len(tshark_rows) != len(scapy_frames):
        print(f"FAIL: scapy read {len(scapy_frames)} frames, tshark {len(tshark_rows)}")
        return 1

    failures = 0
    counts = {4: 0, 6: 0}
    opcodes = set()
    for index, ((fields, errors), row) in enumerate(zip(scapy_frames, tshark_rows), 1):
        if fields is not None:
            op = fields["opcode"]
            opcodes.add(op)
            counts[fields["version"]] += 1
            if as_int(row["infiniband.bth.opcode"]) != op:
                errors.append("opcode differs")
            if as_int(row["infiniband.bth.destqp"]) != fields["dqpn"]:
                errors.append("destination QP differs")
            if as_int(row["infiniband.bth.psn"]) != fields["psn"]:
                errors.append("PSN differs")
            if as_int(row["infiniband.bth.p_key"]) != fields["pkey"]:
                errors.append("P_Key differs")
            if as_int(row["infiniband.bth.padcnt"]) != fields["pad"]:
                errors.append("pad count differs")
            expected = {
                "infiniband.reth": op in RETH_OPS,
                "infiniband.immdt": op in IMM_OPS,
                "infiniband.aeth.syndrome": op in AETH_OPS,
                "infiniband.atomiceth": op in ATOMIC_OPS,
                "infiniband.atomicacketh": op in ATOMIC_ACK_OPS,
            }
            for name, present in expected.items():
                if bool(row[name]) != present:
                    errors.append(f"{name} {'missing' if present else 'unexpected'}")
            if not row["infiniband.invariant.crc"]:
                errors.append("tshark found no ICRC")
            if fields["version"] == 4 and row["ip.checksum.status"] != "1":
                errors.append(f"tshark IPv4 checksum status {row['ip.checksum.status']}")
        if row["_ws.malformed.expert"]:
            errors.append("tshark reports a malformed frame")
        if errors:
            failures += 1
            if failures <= 10:
                print(f"frame {index}: " + ", ".join(errors))

    print(f"{len(scapy_frames)} frames ({counts[4]} IPv4, {counts[6]} IPv6), "
          f"{len(opcodes)} opcodes, {failures} with disagreements")
    print("PASS" if failures == 0 else "FAIL")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
