VXLAN_VNI = 0x5A5A01
GENEVE_VNI = 0x00BEEF
GTPU_TEID = 0x7E1D0001
MPLS_BOTTOM = 0xABCDE
MPLS_TOP = 0x12345
CTAG_VID = 0x123
STAG_VID = 0x456
INNER_SRC = "198.51.100.7"
VLAN_DST = "203.0.113.9"
GRE_DST = "203.0.113.47"
INNER_MAC = "02:00:c0:ff:ee:01"
V6_DST_LOW = 0xFEEDFACE
V6_SRC_LOW = 0x0BAD0BAD
PORT_EXT_UDP = 30001
PORT_EXT_TCP = 30002
PORT_AH = 30003
PORT_TEN = 30004
PORT_BLOCK = 30000
PORT_SSH = 22
PORT_HTTP = 80

# random values stay below these so that no magic value is drawn by chance
RANDOM_LABEL_MAX = 0xFFFF
RANDOM_VID_MAX = 0xFF
RANDOM_VNI_MAX = 0x7FFF
RANDOM_TEID_MAX = 0x7000_0000


def ipv4(text):
    a, b, c, d = (int(x) for x in text.split("."))
    return a << 24 | b << 16 | c << 8 | d


def colon(value, size):
    return ":".join(f"{b:02x}" for b in value.to_bytes(size, "big"))


def innermost(proto, field, test, depth=6):
    # tshark fields match any layer, while a container holds the last instance
    return " || ".join(f"(count({proto}) == {n} && {field.replace('@', f'#{n}')} {test})"
                       for n in range(1, depth + 1))


# name: (container, value, mask), where a zero mask only needs the container valid
CRITERIA = {
    "vxlan_vni": ("vxlan_vni", VXLAN_VNI, 0xFFFFFF),
    "geneve_vni": ("geneve_vni", GENEVE_VNI, 0xFFFFFF),
    "gtpu_teid": ("gtpu_teid", GTPU_TEID, 0xFFFFFFFF),
    "mpls_bottom": ("mpls_bottom", MPLS_BOTTOM << 12 | 0x100, 0xFFFFF100),
    "mpls_top": ("mpls_top", MPLS_TOP << 12, 0xFFFFF000),
    "ipv6_any": ("ipv6_src", 0, 0),
    "ipv4_any": ("ipv4_src", 0, 0),
    "dport_ah": ("l4_ports", PORT_AH, 0xFFFF),
    "dport_ext_udp": ("l4_ports", PORT_EXT_UDP, 0xFFFF),
    "dport_ext_tcp": ("l4_ports", PORT_EXT_TCP, 0xFFFF),
    "dport_ten": ("l4_ports", PORT_TEN, 0xFFFF),
    "dport_ssh": ("l4_ports", PORT_SSH, 0xFFFF),
    "dport_http": ("l4_ports", PORT_HTTP, 0xFFFF),
    "proto_udp": ("ip_proto", 17, 0xFF),
    "proto_tcp": ("ip_proto", 6, 0xFF),
    "proto_icmp": ("ip_proto", 1, 0xFF),
    "dport_block": ("l4_ports", PORT_BLOCK, 0xFFF0),
    "v6_dst_magic": ("ipv6_dst", V6_DST_LOW, 0xFFFFFFFF),
    "v6_src_magic": ("ipv6_src", V6_SRC_LOW, 0xFFFFFFFF),
    "inner_src": ("ipv4_src", ipv4(INNER_SRC), 0xFFFFFFFF),
    "vlan_dst": ("ipv4_dst", ipv4(VLAN_DST), 0xFFFFFFFF),
    "gre_dst": ("ipv4_dst", ipv4(GRE_DST), 0xFFFFFFFF),
    "stag_vid": ("stag", STAG_VID, 0x0FFF),
    "ctag_vid": ("ctag", CTAG_VID, 0x0FFF),
    "gre_key_ipv4": ("gre_word", 0x2000_0800, 0xFFFFFFFF),
    "gre_plain_ipv6": ("gre_word", 0x0000_86DD, 0xFFFFFFFF),
    "inner_mac": ("eth_dst", int(INNER_MAC.replace(":", ""), 16) & 0xFFFFFFFF, 0xFFFFFFFF),
    "tcp_syn": ("tcp_flags", 0x02, 0x12),
}

# (rule, name, criteria with a leading ! for a criterion that must not match, filter),
# spread over the whole rule space
RULES = [
    (0, "vxlan_vni", ["vxlan_vni"],
     innermost("vxlan", "vxlan.vni@", f"== {VXLAN_VNI}")),
    (1, "geneve_vni", ["geneve_vni"],
     innermost("geneve", "geneve.vni@", f"== {GENEVE_VNI}")),
    (2, "gtpu_teid", ["gtpu_teid"],
     innermost("gtp", "gtp.teid@", f"== {GTPU_TEID}")),
    (3, "mpls_bottom", ["mpls_bottom"],
     f"mpls.label == {MPLS_BOTTOM}"),
    (17, "mpls_top_ipv6", ["mpls_top", "ipv6_any"],
     f"mpls.label == {MPLS_TOP} && ipv6"),
    (30, "ah_tcp", ["dport_ah"],
     f"ah && tcp.dstport == {PORT_AH}"),
    (31, "ext_chain_udp", ["v6_dst_magic", "proto_udp", "dport_ext_udp"],
     f"ipv6.dst[12:4] == {colon(V6_DST_LOW, 4)} && udp.dstport == {PORT_EXT_UDP}"),
    (32, "ext_chain_tcp", ["v6_dst_magic", "proto_tcp", "dport_ext_tcp"],
     f"ipv6.dst[12:4] == {colon(V6_DST_LOW, 4)} && tcp.dstport == {PORT_EXT_TCP}"),
    (63, "inner_src", ["inner_src"],
     innermost("ip", "ip.src@", f"== {INNER_SRC}")),
    (64, "qinq", ["stag_vid", "ctag_vid"],
     f"ieee8021ad.id == {STAG_VID} && vlan.id == {CTAG_VID}"),
    (100, "vlan_dst", ["ctag_vid", "vlan_dst"],
     f"vlan.id == {CTAG_VID} && ip.dst == {VLAN_DST}"),
    (127, "gre_key_ipv4", ["gre_key_ipv4", "gre_dst"],
     "gre.flags_and_version == 0x2000 && gre.proto == 0x0800 && ("
     + innermost("ip", "ip.dst@", f"== {GRE_DST}") + ")"),
    (128, "gre_plain_ipv6", ["gre_plain_ipv6"],
     "gre.flags_and_version == 0 && gre.proto == 0x86dd"),
    (129, "ten_layer_tcp", ["dport_ten"],
     f"tcp.dstport == {PORT_TEN}"),
    (160, "inner_mac", ["inner_mac"],
     innermost("eth", "eth.dst@[2:4]", f"== {INNER_MAC[6:]}")),
    (191, "geneve_inner_ipv6", ["v6_src_magic"],
     innermost("ipv6", "ipv6.src@[12:4]", f"== {colon(V6_SRC_LOW, 4)}")),
    (192, "tcp_syn_ipv6", ["tcp_syn", "ipv6_any"],
     "tcp.flags.syn == 1 && tcp.flags.ack == 0 && ipv6"),
    (200, "ssh", ["dport_ssh"],
     f"tcp.dstport == {PORT_SSH} || udp.dstport == {PORT_SSH}"),
    (220, "port_block", ["dport_block"],
     " || ".join(f"{proto}.dstport in {{{PORT_BLOCK}..{PORT_BLOCK + 15}}}" for proto in ("tcp", "udp"))),
    (230, "icmp", ["proto_icmp"],
     "icmp"),
    (254, "ipv4_not_http", ["ipv4_any", "!dport_http"],
     f"ip && !(tcp.dstport == {PORT_HTTP} || udp.dstport == {PORT_HTTP})"),
    (255, "ipv6_any", ["ipv6_any"],
     "ipv6"),
]


def action(rule):
    return dict(port_mask=1 << (rule % 32), slice_len=64 + rule, queue_id=rule, flags=0x01)


DEFAULT_ACTION = dict(port_mask=0x8000_0000, slice_len=0, queue_id=0xFF, flags=0x80)
