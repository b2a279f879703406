import struct

from scapy.contrib.geneve import GENEVE
from scapy.contrib.gtp import GTP_U_Header
from scapy.contrib.mpls import MPLS
from scapy.layers.inet import ICMP, IP, TCP, UDP
from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                                IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN)
from scapy.layers.ipsec import AH
from scapy.layers.l2 import ARP, GRE, Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

import std_rules as R

TUNNEL_PORTS = {4789, 6081, 2152, 6635}


class Draw:
    def __init__(self, rng):
        self.rng = rng

    def mac(self):
        return "02:" + ":".join(f"{self.rng.randrange(256):02x}" for _ in range(5))

    def ipv4(self):
        return f"10.{self.rng.randrange(256)}.{self.rng.randrange(256)}.{self.rng.randrange(1, 255)}"

    def ipv6(self):
        return "2001:db8:%x::%x:%x" % (self.rng.randrange(1, 0xFFFF), self.rng.randrange(0xFFFF),
                                       self.rng.randrange(1, 0xFFFF))

    def port(self):
        return self.rng.choice([self.rng.randrange(49152, 65536), R.PORT_SSH, R.PORT_HTTP])

    def udp(self, dport):
        return UDP(sport=self.rng.randrange(49152, 65536), dport=dport)

    def payload(self, most=40):
        return Raw(bytes(self.rng.randrange(256) for _ in range(self.rng.randrange(most + 1))))

    def eth(self, dst=None):
        return Ether(dst=dst or self.mac(), src=self.mac())

    def ip4(self, src=None, dst=None, options=False):
        opts = b""
        if options:
            # record route with room for a few hops
            hops = self.rng.randrange(1, 5)
            opts = bytes([7, 3 + 4 * hops, 4]) + bytes(4 * hops)
            opts += b"\x00" * (-len(opts) % 4)
        return IP(src=src or self.ipv4(), dst=dst or self.ipv4(), ttl=self.rng.randrange(1, 256),
                  id=self.rng.randrange(65536), options=opts)

    def ip6(self, src=None, dst=None):
        return IPv6(src=src or self.ipv6(), dst=dst or self.ipv6(), hlim=self.rng.randrange(1, 256),
                    fl=self.rng.randrange(1 << 20))

    def l4(self, dport=None, tcp=None):
        sport = self.rng.randrange(49152, 65536)
        dport = self.port() if dport is None else dport
        if tcp is None:
            tcp = self.rng.random() < 0.5
        if not tcp:
            return UDP(sport=sport, dport=dport) / self.payload()
        options = self.rng.choice([[], [("MSS", 1460)], [("NOP", None), ("WScale", 7), ("SAckOK", b"")]])
        return TCP(sport=sport, dport=dport, seq=self.rng.randrange(1 << 32),
                   flags=self.rng.choice(["S", "SA", "A", "PA"]), options=options) / self.payload()

    def ip_l4(self, v6=None, dport=None, tcp=None):
        if v6 is None:
            v6 = self.rng.random() < 0.5
        net = self.ip6() if v6 else self.ip4(options=self.rng.random() < 0.3)
        return net / self.l4(dport, tcp)

    def tags(self):
        kind = self.rng.choice(["none", "none", "ctag", "qinq"])
        if kind == "ctag":
            return [Dot1Q(vlan=self.rng.randrange(1, R.RANDOM_VID_MAX), prio=self.rng.randrange(8))]
        if kind == "qinq":
            return [Dot1AD(vlan=self.rng.randrange(1, R.RANDOM_VID_MAX)),
                    Dot1Q(vlan=self.rng.randrange(1, R.RANDOM_VID_MAX))]
        return []

    def labels(self, count, top=None, bottom=None):
        stack = [MPLS(label=self.rng.randrange(16, R.RANDOM_LABEL_MAX), s=0, ttl=self.rng.randrange(1, 256),
                      cos=self.rng.randrange(8)) for _ in range(count)]
        if top is not None:
            stack[0].label = top
        if bottom is not None:
            stack[-1].label = bottom
        stack[-1].s = 1
        return stack

    def ext_chain(self, length):
        chain = []
        for position in range(length):
            kind = self.rng.choice(["hbh", "dst", "rt", "frag", "ah"][position > 0:])
            if kind == "hbh":
                chain.append(IPv6ExtHdrHopByHop(options=[PadN(optdata=bytes(self.rng.randrange(0, 20)))]))
            elif kind == "dst":
                chain.append(IPv6ExtHdrDestOpt(options=[PadN(optdata=bytes(self.rng.randrange(0, 20)))]))
            elif kind == "rt":
                hops = [self.ipv6() for _ in range(self.rng.randrange(1, 3))]
                chain.append(IPv6ExtHdrRouting(addresses=hops, segleft=0))
            elif kind == "frag":
                # atomic fragment, so that tshark dissects the upper layer
                chain.append(IPv6ExtHdrFragment(res1=self.rng.randrange(1, 256), offset=0, m=0,
                                                id=self.rng.randrange(1 << 32)))
            else:
                chain.append(self.ah())
        return chain

    def ah(self):
        words = self.rng.choice([1, 3, 5])
        return AH(spi=self.rng.randrange(1, 1 << 32), seq=self.rng.randrange(1 << 32),
                  payloadlen=words + 1, reserved=0, icv=bytes(4 * words))

    def geneve(self, proto, vni=None):
        options = b""
        for _ in range(self.rng.randrange(0, 4)):
            words = self.rng.randrange(0, 4)
            options += struct.pack("!HBB", self.rng.randrange(0x100), self.rng.randrange(256), words)
            options += bytes(self.rng.randrange(256) for _ in range(4 * words))
        vni = self.rng.randrange(1, R.RANDOM_VNI_MAX) if vni is None else vni
        return GENEVE(vni=vni, proto=proto, optionlen=len(options) // 4, options=options)

    def gtpu(self, teid=None):
        teid = self.rng.randrange(1, R.RANDOM_TEID_MAX) if teid is None else teid
        return GTP_U_Header(teid=teid, gtp_type=255)

    def gre(self, proto, key=None):
        if key is None:
            return GRE(proto=proto)
        return GRE(proto=proto, key_present=1, key=key)


PROTOCOL = {TCP: 6, UDP: 17, IPv6ExtHdrHopByHop: 0, IPv6ExtHdrRouting: 43, IPv6ExtHdrFragment: 44,
            IPv6ExtHdrDestOpt: 60, AH: 51}


def stack(layers):
    for layer, following in zip(layers, layers[1:]):
        if type(layer) is AH:
            layer.nh = PROTOCOL[type(following)]
    frame = layers[0]
    for layer in layers[1:]:
        frame = frame / layer
    return frame


def outer(d, v6=None, dport=None):
    if v6 is None:
        v6 = d.rng.random() < 0.3
    net = d.ip6() if v6 else d.ip4()
    return [d.eth()] + d.tags() + [net, d.udp(dport)]


def plain(d):
    return stack([d.eth()] + d.tags() + [d.ip_l4()])


def vlan_magic(d):
    rng = d.rng
    if rng.random() < 0.5:
        tags = [Dot1Q(vlan=R.CTAG_VID if rng.random() < 0.7 else rng.randrange(1, R.RANDOM_VID_MAX))]
    else:
        tags = [Dot1AD(vlan=R.STAG_VID if rng.random() < 0.8 else rng.randrange(1, R.RANDOM_VID_MAX)),
                Dot1Q(vlan=R.CTAG_VID if rng.random() < 0.8 else rng.randrange(1, R.RANDOM_VID_MAX))]
    dst = R.VLAN_DST if rng.random() < 0.6 else None
    return stack([d.eth()] + tags + [d.ip4(dst=dst), d.l4()])


def mpls(d):
    rng = d.rng
    count = rng.randrange(1, 6)
    top = R.MPLS_TOP if rng.random() < 0.4 else None
    bottom = R.MPLS_BOTTOM if count > 1 and rng.random() < 0.3 else None
    return stack([d.eth()] + d.tags() + d.labels(count, top, bottom) + [d.ip_l4()])


def mpls_udp(d):
    rng = d.rng
    bottom = R.MPLS_BOTTOM if rng.random() < 0.4 else None
    return stack(outer(d, dport=6635) + d.labels(rng.randrange(1, 4), bottom=bottom) + [d.ip_l4()])


def ext_chain(d):
    rng = d.rng
    dst = "2001:db8:77::%x:%x" % (R.V6_DST_LOW >> 16, R.V6_DST_LOW & 0xFFFF) if rng.random() < 0.6 else None
    tcp = rng.random() < 0.5
    dport = R.PORT_EXT_TCP if tcp else R.PORT_EXT_UDP
    if rng.random() < 0.3:
        dport = None
    return stack([d.eth()] + d.tags() + [d.ip6(dst=dst)] + d.ext_chain(rng.randrange(1, 5))
                 + [d.l4(dport, tcp)])


def ah_tcp(d):
    rng = d.rng
    net = d.ip6() if rng.random() < 0.6 else d.ip4()
    return stack([d.eth(), net, d.ah(), d.l4(R.PORT_AH, tcp=True)])


def vxlan(d):
    rng = d.rng
    vni = R.VXLAN_VNI if rng.random() < 0.4 else rng.randrange(1, R.RANDOM_VNI_MAX)
    inner_eth = d.eth(R.INNER_MAC if rng.random() < 0.3 else None)
    src = R.INNER_SRC if rng.random() < 0.3 else None
    if rng.random() < 0.7:
        inner = [inner_eth] + d.tags() + [d.ip4(src=src), d.l4()]
    else:
        inner = [inner_eth, d.ip_l4(v6=True)]
    return stack(outer(d, dport=4789) + [VXLAN(vni=vni)] + inner)


def geneve(d):
    rng = d.rng
    vni = R.GENEVE_VNI if rng.random() < 0.3 else None
    kind = rng.choice(["eth", "ipv4", "ipv6"])
    src6 = "2001:db8:66::%x:%x" % (R.V6_SRC_LOW >> 16, R.V6_SRC_LOW & 0xFFFF) if rng.random() < 0.7 else None
    if kind == "eth":
        inner = [d.eth(), d.ip4(), d.l4()]
        proto = 0x6558
    elif kind == "ipv4":
        inner = [d.ip4(), d.l4()]
        proto = 0x0800
    else:
        inner = [d.ip6(src=src6), d.l4()]
        proto = 0x86DD
    return stack(outer(d, dport=6081) + [d.geneve(proto, vni)] + inner)


def gtpu(d):
    rng = d.rng
    teid = R.GTPU_TEID if rng.random() < 0.4 else None
    src = R.INNER_SRC if rng.random() < 0.2 else None
    inner = [d.ip4(src=src), d.l4()] if rng.random() < 0.6 else [d.ip6(), d.l4()]
    return stack(outer(d, dport=2152) + [d.gtpu(teid)] + inner)


def gre(d):
    rng = d.rng
    key = rng.randrange(1 << 32) if rng.random() < 0.5 else None
    kind = rng.choice(["ipv4", "ipv4", "ipv6", "eth", "mpls"])
    if kind == "ipv4":
        inner = [d.ip4(dst=R.GRE_DST if rng.random() < 0.7 else None), d.l4()]
        proto = 0x0800
    elif kind == "ipv6":
        inner = [d.ip6(), d.l4()]
        proto = 0x86DD
    elif kind == "eth":
        inner = [d.eth(), d.ip4(), d.l4()]
        proto = 0x6558
    else:
        inner = d.labels(rng.randrange(1, 3)) + [d.ip4(), d.l4()]
        proto = 0x8847
    net = d.ip6() if rng.random() < 0.3 else d.ip4()
    return stack([d.eth()] + d.tags() + [net, d.gre(proto, key)] + inner)


def ten_layers(d):
    rng = d.rng
    choice = rng.randrange(4)
    tcp = TCP(sport=rng.randrange(49152, 65536), dport=R.PORT_TEN, flags="PA") / d.payload()
    if choice == 0:
        layers = [d.eth(), d.ip4(), d.udp(4789), VXLAN(vni=7), d.eth(), d.ip4(),
                  d.udp(2152), d.gtpu(), d.ip4(), tcp]
    elif choice == 1:
        layers = [d.eth(), Dot1AD(vlan=9), Dot1Q(vlan=10)] + d.labels(3) + [d.ip4(), d.gre(0x0800),
                                                                           d.ip4(), tcp]
    elif choice == 2:
        layers = [d.eth(), d.ip6()] + d.ext_chain(4) + [d.udp(6081), d.geneve(0x0800),
                                                      d.ip4(), tcp]
    else:
        layers = [d.eth(), d.ip4(), d.gre(0x6558), d.eth(), d.ip4(), d.udp(4789),
                  VXLAN(vni=R.VXLAN_VNI), d.eth(), d.ip4(src=R.INNER_SRC), tcp]
    return stack(layers)


def too_many_layers(d):
    return stack([d.eth(), Dot1AD(vlan=5), Dot1Q(vlan=6)] + d.labels(5) + [d.ip4(), d.udp(2152),
                                                                         d.gtpu(), d.ip4(), d.l4()])


def innermost_check(d):
    rng = d.rng
    if rng.random() < 0.5:
        # magic values in the outer layers only, ending on ICMP at the tenth layer
        return stack([d.eth(), d.ip4(src=R.INNER_SRC), d.udp(4789), VXLAN(vni=R.VXLAN_VNI),
                      d.eth(R.INNER_MAC), d.ip4(), d.udp(4789), VXLAN(vni=11), d.eth(),
                      d.ip4(), ICMP()])
    return stack([d.eth(), d.ip4(dst=R.GRE_DST), d.gre(0x0800, key=5), d.ip4(), d.l4()])


def no_match(d):
    rng = d.rng
    kind = rng.randrange(3)
    if kind == 0:
        return d.eth("ff:ff:ff:ff:ff:ff") / ARP(psrc=d.ipv4(), pdst=d.ipv4(), hwsrc=d.mac())
    if kind == 1:
        return Ether(dst=d.mac(), src=d.mac(), type=0x88B5) / d.payload()
    return stack([d.eth(), d.ip4(), d.l4(R.PORT_HTTP)])


def long_frame(d):
    rng = d.rng
    frame = rng.choice([plain, vxlan, gtpu, ext_chain, geneve])(d)
    return frame / Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(200, 1300))))


def window_cross(d):
    rng = d.rng
    big = IPv6ExtHdrHopByHop(options=[PadN(optdata=bytes(rng.randrange(150, 240)))])
    if rng.random() < 0.5:
        layers = [d.eth(), d.ip6(), big, IPv6ExtHdrDestOpt(options=[PadN(optdata=bytes(40))]), d.l4()]
    else:
        layers = [d.eth(), d.ip4(), d.udp(6081), d.geneve(0x6558), d.eth(), d.ip6(), big, d.l4()]
    return stack(layers) / Raw(bytes(300))


# (recipe, frames, truncated copies)
RECIPES = [
    (plain, 70, 6),
    (vlan_magic, 32, 2),
    (mpls, 40, 4),
    (mpls_udp, 12, 2),
    (ext_chain, 50, 6),
    (ah_tcp, 16, 2),
    (vxlan, 36, 4),
    (geneve, 40, 4),
    (gtpu, 36, 3),
    (gre, 48, 3),
    (ten_layers, 16, 2),
    (too_many_layers, 4, 0),
    (innermost_check, 10, 0),
    (no_match, 10, 0),
    (long_frame, 20, 0),
    (window_cross, 10, 0),
]


# layers the program parses, with their tshark protocol names
KNOWN = {Ether: "eth", Dot1Q: "vlan", Dot1AD: "ieee8021ad", MPLS: "mpls", IP: "ip", IPv6: "ipv6",
         IPv6ExtHdrHopByHop: "ipv6.hopopts", IPv6ExtHdrRouting: "ipv6.routing",
         IPv6ExtHdrDestOpt: "ipv6.dstopts", IPv6ExtHdrFragment: "ipv6.fraghdr", AH: "ah", UDP: "udp",
         TCP: "tcp", GRE: "gre", VXLAN: "vxlan", GENEVE: "geneve", GTP_U_Header: "gtp"}


def same_layers(frame, protocols):
    want = []
    layer = frame
    while type(layer) in KNOWN:
        name = KNOWN[type(layer)]
        if not (want and want[-1] == name == "mpls"):
            want.append(name)
        layer = layer.payload
    seen = [p for p in protocols.split(":") if p != "ethertype"]
    if seen[:len(want)] != want:
        # tshark dissects IP after MPLS but leaves it out of frame.protocols
        want = [p for i, p in enumerate(want) if not (p in ("ip", "ipv6") and want[i - 1] == "mpls")]
    tail = set(seen[len(want):]) & set(KNOWN.values())
    return seen[:len(want)] == want and not tail
