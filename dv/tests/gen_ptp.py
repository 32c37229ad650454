#!/usr/bin/env python3
# =============================================================================
# gen_ptp.py : PTP stimulus frames for the transparent clock tests
# =============================================================================

import argparse
import random
import struct
import zlib
from pathlib import Path

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrHopByHop
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

SEED = 1588
VID = 100
PCP = 3

# -----------------------------------------------------------------------------
# Message types
# -----------------------------------------------------------------------------

SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
DELAY_RESP = 0x9
PDELAY_RESP_FU = 0xA
ANNOUNCE = 0xB

CONTROL = {SYNC: 0, DELAY_REQ: 1, FOLLOW_UP: 2, DELAY_RESP: 3}
BODY = {
    SYNC: 10,
    DELAY_REQ: 10,
    FOLLOW_UP: 10,
    DELAY_RESP: 20,
    PDELAY_REQ: 20,
    PDELAY_RESP: 20,
    PDELAY_RESP_FU: 20,
    ANNOUNCE: 30,
}

# name, type, twoStepFlag
MESSAGES = [
    ("sync", SYNC, 0),
    ("sync_two_step", SYNC, 1),
    ("delay_req", DELAY_REQ, 0),
    ("pdelay_req", PDELAY_REQ, 0),
    ("pdelay_resp", PDELAY_RESP, 0),
    ("follow_up", FOLLOW_UP, 0),
    ("delay_resp", DELAY_RESP, 0),
    ("pdelay_resp_fu", PDELAY_RESP_FU, 0),
    ("announce", ANNOUNCE, 0),
]

EVENT_PORT = 319
GENERAL_PORT = 320

L2_DA = "01:1b:19:00:00:00"
PEER_DA = "01:80:c2:00:00:0e"
IPV4_DA = "01:00:5e:00:01:81"
IPV6_DA = "33:33:00:00:01:81"
SA = "02:5a:54:00:01:00"


# -----------------------------------------------------------------------------
# PTP header and body as raw bytes
# -----------------------------------------------------------------------------

def timestamp(rng):
    return struct.pack(">HII", 0, rng.randrange(1 << 32), rng.randrange(10**9))


def ptp_message(rng, msg_type, two_step, version=2):
    body = bytearray()
    if msg_type in (SYNC, DELAY_REQ, FOLLOW_UP):
        body += timestamp(rng)
    elif msg_type == PDELAY_REQ:
        body += timestamp(rng) + bytes(10)
    elif msg_type in (DELAY_RESP, PDELAY_RESP, PDELAY_RESP_FU):
        body += timestamp(rng) + rng.randbytes(8) + struct.pack(">H", rng.randrange(1, 9))
    else:
        body += timestamp(rng) + rng.randbytes(BODY[msg_type] - 10)

    length = 34 + len(body)
    flags = 0x0200 if two_step else 0x0000
    correction = rng.randrange(-(1 << 40), 1 << 40)
    header = struct.pack(
        ">BBHBBHqI8sHHBb",
        msg_type & 0x0F,
        version,
        length,
        0,
        0,
        flags,
        correction,
        0,
        rng.randbytes(8),
        1,
        rng.randrange(1 << 16),
        CONTROL.get(msg_type, 5),
        -3,
    )
    return header + bytes(body)


def is_event(msg_type):
    return msg_type < 8


def peer_message(msg_type):
    return msg_type in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FU)


# -----------------------------------------------------------------------------
# Encapsulations
# -----------------------------------------------------------------------------

def ether(da, vlan):
    if vlan:
        return Ether(dst=da, src=SA) / Dot1Q(vlan=VID, prio=PCP)
    return Ether(dst=da, src=SA)


def l2_frame(message, msg_type, vlan):
    da = PEER_DA if peer_message(msg_type) else L2_DA
    layer = ether(da, vlan)
    layer.lastlayer().type = 0x88F7
    return layer / Raw(message)


def ipv4_frame(message, msg_type, vlan, ihl=5, port=None):
    dport = port or (EVENT_PORT if is_event(msg_type) else GENERAL_PORT)
    ip = IP(src="192.0.2.10", dst="224.0.1.129", ttl=1)
    if ihl != 5:
        ip = IP(src="192.0.2.10", dst="224.0.1.129", ttl=1, options=b"\x01\x01\x01\x00")
    return ether(IPV4_DA, vlan) / ip / UDP(sport=dport, dport=dport) / Raw(message)


def ipv6_frame(message, msg_type, vlan, compensation=True, extension=False):
    dport = EVENT_PORT if is_event(msg_type) else GENERAL_PORT
    payload = message + (bytes(2) if compensation else b"")
    ip = IPv6(src="2001:db8::10", dst="ff0e::181", hlim=1)
    if extension:
        ip = ip / IPv6ExtHdrHopByHop()
    return ether(IPV6_DA, vlan) / ip / UDP(sport=dport, dport=dport) / Raw(payload)


def with_fcs(packet):
    data = bytes(packet)
    if len(data) < 60:
        data += bytes(60 - len(data))
    return data + struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

ENCAPSULATIONS = [
    ("l2", lambda m, t: l2_frame(m, t, False)),
    ("vlan", lambda m, t: l2_frame(m, t, True)),
    ("ipv4", lambda m, t: ipv4_frame(m, t, False)),
    ("ipv4_vlan", lambda m, t: ipv4_frame(m, t, True)),
    ("ipv6", lambda m, t: ipv6_frame(m, t, False)),
    ("ipv6_vlan", lambda m, t: ipv6_frame(m, t, True)),
    ("ipv6_nocomp", lambda m, t: ipv6_frame(m, t, False, compensation=False)),
    ("ipv6_vlan_nocomp", lambda m, t: ipv6_frame(m, t, True, compensation=False)),
]


def other_frames(rng):
    sync = lambda: ptp_message(rng, SYNC, 0)
    return [
        ("ptp_version1", l2_frame(ptp_message(rng, SYNC, 0, version=1), SYNC, False)),
        ("ipv4_options", ipv4_frame(sync(), SYNC, False, ihl=6)),
        ("udp_port_1319", ipv4_frame(sync(), SYNC, False, port=1319)),
        ("ipv6_hop_by_hop", ipv6_frame(sync(), SYNC, False, extension=True)),
    ]


def write(path, seed, frames):
    lines = [f"# generated by dv/tests/gen_ptp.py (seed {seed}), do not edit"]
    for name, packet in frames:
        data = with_fcs(packet)
        lines.append(f"{name} {len(data)} " + " ".join(f"{b:02x}" for b in data))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Write PTP stimulus frames")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "cases"))
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)

    for encap, build in ENCAPSULATIONS:
        frames = []
        for name, msg_type, two_step in MESSAGES:
            frames.append((name, build(ptp_message(rng, msg_type, two_step), msg_type)))
        write(out / f"ptp_{encap}.hex", SEED, frames)

    write(out / "ptp_other.hex", SEED, other_frames(rng))


if __name__ == "__main__":
    main()
