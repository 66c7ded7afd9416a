#!/usr/bin/env python3

import sys
import zlib

try:
    from scapy.layers.inet import IP, TCP, UDP
    from scapy.layers.l2 import Dot1Q, Ether
    from scapy.packet import Padding, Raw
    from scapy.utils import RawPcapReader
except ImportError:
    print("FAIL rebuild_frames: scapy not found")
    sys.exit(2)

MIN_BODY = 60


def fcs_of(body):
    return zlib.crc32(body).to_bytes(4, "little")


def rebuild(body):
    parsed = Ether(body)
    layer = parsed
    frame = Ether(dst=layer.dst, src=layer.src, type=layer.type)
    layer = layer.payload
    if isinstance(layer, Dot1Q):
        frame = frame / Dot1Q(prio=layer.prio, dei=layer.dei, vlan=layer.vlan,
                              type=layer.type)
        layer = layer.payload
    if isinstance(layer, IP):
        ip = layer
        frame = frame / IP(version=ip.version, ihl=ip.ihl, tos=ip.tos,
                           id=ip.id, flags=ip.flags, frag=ip.frag,
                           ttl=ip.ttl, proto=ip.proto, src=ip.src,
                           dst=ip.dst, options=ip.options)
        layer = ip.payload
        if isinstance(layer, TCP):
            tcp = layer
            frame = frame / TCP(sport=tcp.sport, dport=tcp.dport, seq=tcp.seq,
                                ack=tcp.ack, dataofs=tcp.dataofs,
                                reserved=tcp.reserved, flags=tcp.flags,
                                window=tcp.window, urgptr=tcp.urgptr,
                                options=tcp.options)
            layer = tcp.payload
        elif isinstance(layer, UDP):
            udp = layer
            fields = dict(sport=udp.sport, dport=udp.dport)
            if udp.chksum == 0:
                fields["chksum"] = 0
            frame = frame / UDP(**fields)
            layer = udp.payload
    data = b""
    if isinstance(layer, Raw) and not isinstance(layer, Padding):
        data = bytes(layer.load)
    if data:
        frame = frame / Raw(load=data)
    rebuilt = bytes(frame)
    if len(rebuilt) < MIN_BODY:
        rebuilt += bytes(MIN_BODY - len(rebuilt))
    return rebuilt + fcs_of(rebuilt)


def check(path):
    frames = 0
    errors = 0
    try:
        reader = RawPcapReader(path)
    except (OSError, EOFError) as error:
        print(f"FAIL rebuild_frames: cannot read {path}: {error}")
        return 0, 1
    for number, (data, _) in enumerate(reader, start=1):
        frames += 1
        original = bytes(data)
        body = original[:-4]
        if len(original) < 64 or fcs_of(body) != original[-4:]:
            print(f"{path} frame {number}: FCS wrong or frame short")
            errors += 1
            continue
        rebuilt = rebuild(body)
        if rebuilt != original:
            offset = next((i for i, (a, b) in enumerate(zip(rebuilt, original))
                           if a != b), min(len(rebuilt), len(original)))
            print(f"{path} frame {number}: differs at byte {offset}")
            print(f"  captured {original.hex()}")
            print(f"  rebuilt  {rebuilt.hex()}")
            errors += 1
    reader.close()
    return frames, errors


def main(paths):
    if not paths:
        print("FAIL rebuild_frames: no capture given")
        return 2
    status = 0
    for path in paths:
        frames, errors = check(path)
        if frames == 0 or errors:
            print(f"FAIL rebuild_frames: {path}, {errors} of {frames} frames differ")
            status = 1
        else:
            print(f"ok rebuild_frames: {path}, {frames} frames rebuilt")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
