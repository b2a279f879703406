from scapy.layers.dns import DNS, DNSQR
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.layers.tls.extensions import (ServerName, TLS_Ext_ServerName, TLS_Ext_SignatureAlgorithms,
                                         TLS_Ext_SupportedGroups)
from scapy.layers.tls.handshake import TLSClientHello
from scapy.layers.tls.record import TLS
from scapy.packet import Raw

import pss_signatures as S

FRAME_MAX = 9600
MIN_FRAME = 60

WORDS = ("packet broker tap port tool filter match signature frame segment window offset length "
         "header payload request response server client cache index table counter stream").split()

HOSTS = ["www.example.com", "example.com", "api.example.com", "cdn.example.net", "shop.greeneye.net",
         "intranet.local"]
AGENTS = ["curl/8.5.0", "curl/7.88.1", "Wget/1.21.4", "python-requests/2.31.0",
          "Mozilla/5.0 (X11; Linux x86_64; rv:128.0) Gecko/20100101 Firefox/128.0"]
PATHS = ["/", "/index.html", "/api/v1/items?id=17", "/static/app.js", "/login", "/images/logo.png"]
DNS_NAMES = ["www.example.com", "example.com", "mail.example.com", "greeneye.net", "ns1.greeneye.net",
             "time.pool.test", "printer.local"]
SNI_NAMES = ["api.example.com", "cdn.example.net", "CDN.EXAMPLE.NET", "Api.Example.Com", "www.greeneye.net",
             "login.example.org"]
STATUS = [(200, "OK"), (200, "OK"), (404, "Not Found"), (301, "Moved Permanently"),
          (500, "Internal Server Error")]

# letters next to their folding partners, Latin-1 pairs and UTF-8 letters that fold to ASCII in Unicode
FOLD_PROBES = [b"user@host", b"USER`host", b"User@", b"[IDX]", b"{idx}", b"{IDX}", b"[idx}", b"CAF\xc9",
               b"cAf\xc9", b"CAF\xe9", b"caf\xe9", b"RISK", b"rIsK", b"ri\xc5\xbfk", b"ris\xe2\x84\xaa",
               b"RI\xc5\xbf\xe2\x84\xaa", b"ZzZ", b"\x7a", b"\x5a", b"\xda", b"\xfa"]


class Draw:
    def __init__(self, rng):
        self.rng = rng

    def mac(self):
        first = self.rng.randrange(256) & 0xFC | 0x02
        return ":".join(f"{b:02x}" for b in [first] + [self.rng.randrange(256) for _ in range(5)])

    def ipv4(self):
        return f"10.{self.rng.randrange(256)}.{self.rng.randrange(256)}.{self.rng.randrange(1, 255)}"

    def ipv6(self):
        return "2001:db8:%x::%x" % (self.rng.randrange(1, 0xFFFF), self.rng.randrange(1, 0xFFFF))

    def bytes(self, count):
        return bytes(self.rng.randrange(256) for _ in range(count))

    def text(self, count):
        text = ""
        while len(text) < count:
            text += self.rng.choice(WORDS) + " "
        return text[:count]

    def case(self, text):
        return "".join(c.upper() if self.rng.random() < 0.5 else c.lower() for c in text)

    def case_bytes(self, data):
        return bytes(b ^ 0x20 if chr(b).isascii() and chr(b).isalpha() and self.rng.random() < 0.5 else b
                     for b in data)

    def header_name(self, name):
        style = self.rng.choice(["canonical", "canonical", "lower", "upper", "mixed"])
        if style == "lower":
            return name.lower()
        if style == "upper":
            return name.upper()
        if style == "mixed":
            return self.case(name)
        return name

    # ethernet, an optional tag and ipv4 or ipv6
    def network(self, v6=None, vlan=None):
        if v6 is None:
            v6 = self.rng.random() < 0.3
        if vlan is None:
            vlan = self.rng.random() < 0.25
        frame = Ether(dst=self.mac(), src=self.mac())
        if vlan:
            frame = frame / Dot1Q(vlan=self.rng.randrange(1, 4095), prio=self.rng.randrange(8))
        if v6:
            return frame / IPv6(src=self.ipv6(), dst=self.ipv6(), hlim=self.rng.randrange(1, 256))
        return frame / IP(src=self.ipv4(), dst=self.ipv4(), ttl=self.rng.randrange(1, 256),
                          id=self.rng.randrange(65536))

    def tcp(self, sport, dport, v6=None):
        options = self.rng.choice([[], [], [("MSS", 1460)], [("NOP", None), ("WScale", 7), ("SAckOK", b"")]])
        return self.network(v6) / TCP(sport=sport, dport=dport, seq=self.rng.randrange(1 << 32),
                                      ack=self.rng.randrange(1 << 32), flags="PA",
                                      window=self.rng.randrange(1024, 65536), options=options)

    def udp(self, dport, v6=None, vlan=None):
        return self.network(v6, vlan) / UDP(sport=self.rng.randrange(49152, 65536), dport=dport)

    def ephemeral(self):
        return self.rng.randrange(49152, 65536)


def pad(frame):
    data = bytes(frame)
    return data + bytes(max(0, MIN_FRAME - len(data)))


# http

def request_text(d, agent=None):
    rng = d.rng
    method = rng.choice(["GET", "GET", "GET", "POST", "HEAD"])
    version = rng.choice(["HTTP/1.1", "HTTP/1.1", "HTTP/1.0"])
    headers = [("Host", rng.choice(HOSTS)), ("User-Agent", agent or rng.choice(AGENTS)), ("Accept", "*/*")]
    if rng.random() < 0.6:
        headers.append(("Accept-Encoding", rng.choice(["gzip, deflate", "br", "identity"])))
    if rng.random() < 0.4:
        headers.append(("Cookie", f"session={d.bytes(8).hex()}"))
    if rng.random() < 0.5:
        headers.append(("Connection", rng.choice(["keep-alive", "close"])))
    rng.shuffle(headers[1:])
    body = ""
    if method == "POST":
        body = f"name={rng.choice(WORDS)}&count={rng.randrange(1000)}&note={d.text(rng.randrange(0, 200))}"
        headers.append(("Content-Type", "application/x-www-form-urlencoded"))
        headers.append(("Content-Length", str(len(body))))
    lines = [f"{method} {rng.choice(PATHS)} {version}"] + [f"{d.header_name(k)}: {v}" for k, v in headers]
    return ("\r\n".join(lines) + "\r\n\r\n" + body).encode()


def http_request(d):
    return pad(d.tcp(d.ephemeral(), 80) / Raw(request_text(d)))


def response_text(d, body_length):
    rng = d.rng
    code, reason = rng.choice(STATUS)
    version = rng.choice(["HTTP/1.1", "HTTP/1.1", "HTTP/1.0"])
    headers = [("Server", rng.choice(["nginx/1.24.0", "Apache/2.4.58", "lighttpd"])),
               ("Content-Type", "text/html; charset=utf-8"), ("Content-Length", str(body_length))]
    if rng.random() < 0.4:
        headers.append(("Set-Cookie", f"id={d.bytes(6).hex()}; Path=/; HttpOnly"))
    if code == 301:
        headers.append(("Location", f"https://{rng.choice(HOSTS)}/"))
    lines = [f"{version} {code} {reason}"] + [f"{d.header_name(k)}: {v}" for k, v in headers]
    return ("\r\n".join(lines) + "\r\n\r\n" + d.text(body_length)).encode()


def http_response(d):
    return pad(d.tcp(80, d.ephemeral()) / Raw(response_text(d, d.rng.randrange(0, 1400))))


def http_response_long(d):
    frame = d.tcp(80, d.ephemeral())
    size = d.rng.choice([FRAME_MAX, d.rng.randrange(8000, FRAME_MAX)])

    # redraw the same headers until the body fills the frame exactly
    state = d.rng.getstate()
    body = size - len(bytes(frame))
    while True:
        d.rng.setstate(state)
        text = response_text(d, body)
        if len(bytes(frame)) + len(text) == size:
            return bytes(frame / Raw(text))
        body += size - len(bytes(frame)) - len(text)


# a curl request that ends one byte short of the user agent, or just after it
def http_request_cut(d):
    data = bytes(d.tcp(d.ephemeral(), 80) / Raw(request_text(d, agent="curl/8.5.0")))
    end = data.lower().index(b"user-agent: curl") + 16
    return data[:end - d.rng.randrange(2)]


# dns and tls

def dns_query(d):
    rng = d.rng
    name = rng.choice(DNS_NAMES)
    if rng.random() < 0.4:
        name = d.case(name)
    query = DNS(id=rng.randrange(65536), rd=int(rng.random() < 0.8),
                qd=DNSQR(qname=name, qtype=rng.choice(["A", "AAAA", "MX", "TXT"])))
    return pad(d.udp(53) / query)


def tls_client_hello(d):
    rng = d.rng
    sni = rng.choice(SNI_NAMES)
    extensions = [TLS_Ext_ServerName(servernames=[ServerName(servername=sni.encode())])]
    if rng.random() < 0.5:
        extensions.append(TLS_Ext_SupportedGroups(groups=[29, 23, 24]))
    if rng.random() < 0.5:
        extensions.append(TLS_Ext_SignatureAlgorithms(sig_algs=[0x0403, 0x0804, 0x0401]))
    rng.shuffle(extensions)
    ciphers = rng.sample([0x1301, 0x1302, 0x1303, 0xc02b, 0xc02f, 0xcca9], 4)
    hello = TLSClientHello(version=0x0303, gmt_unix_time=rng.randrange(1 << 32), random_bytes=d.bytes(28),
                           sid=d.bytes(rng.choice([0, 32])), ciphers=ciphers, comp=[0], ext=extensions)
    record = TLS(type=22, version=rng.choice([0x0301, 0x0303]), msg=[hello])
    return pad(d.tcp(d.ephemeral(), 443) / record)


# random payloads

def random_udp(d):
    frame = d.udp(d.rng.randrange(1024, 49152))
    return pad(frame / Raw(d.bytes(d.rng.randrange(0, 1450))))


def random_long(d):
    frame = d.udp(d.rng.randrange(1024, 49152))
    size = d.rng.choice([FRAME_MAX, d.rng.randrange(1500, FRAME_MAX)])
    return bytes(frame / Raw(d.bytes(size - len(bytes(frame)))))


def zero_long(d):
    frame = d.udp(d.rng.randrange(1024, 49152))
    size = d.rng.randrange(7000, FRAME_MAX + 1)
    return bytes(frame / Raw(bytes(size - len(bytes(frame)))))


def far_long(d):
    frame = d.udp(d.rng.randrange(1024, 49152))
    size = FRAME_MAX - len(bytes(frame))
    return bytes(frame / Raw(d.bytes(size - 16) + d.case_bytes(b"qwertyuiopasdfgh")))


def planted(d, data, offset, length):
    frame = d.udp(d.rng.randrange(1024, 49152), v6=False, vlan=False)
    header = len(bytes(frame))
    if offset < header:
        raw = bytearray(bytes(frame / Raw(d.bytes(length - header))))
        raw[offset:offset + len(data)] = data
        return bytes(raw[:length])
    payload = bytearray(d.bytes(length - header))
    payload[offset - header:offset - header + len(data)] = data
    return bytes(frame / Raw(bytes(payload[:length - header])))


def fold_probes(d):
    frames = []
    for probe in FOLD_PROBES:
        for offset in (54, d.rng.randrange(54, 400)):
            frames.append(planted(d, probe, offset, offset + len(probe) + d.rng.randrange(0, 40)))
    return frames


def edges(d):
    frames = []
    for name, data, nocase, (start, end) in S.SIGNATURES:
        if name not in S.EDGES:
            continue
        size = len(data)
        for offset in sorted({start - 1, start, min(end, FRAME_MAX - size), end + 1}):
            if offset < 0 or offset + size > FRAME_MAX:
                continue
            body = d.case_bytes(data) if nocase else data
            length = min(FRAME_MAX, offset + size + d.rng.randrange(0, 64))
            frames.append(planted(d, body, offset, max(length, MIN_FRAME)))
            frames.append(planted(d, body, offset, offset + size))
            if offset + size > 1:
                frames.append(planted(d, body, offset, offset + size - 1))
    return frames


def crossings(d):
    frames = []
    for name, data, nocase, _ in S.SIGNATURES:
        for offset in S.CROSSINGS.get(name, []):
            body = d.case_bytes(data) if nocase else data
            frames.append(planted(d, body, offset, offset + len(data) + d.rng.randrange(0, 100)))
    return frames


# prefixes of 1 to 15 bytes, shorter than the longer signatures
def short(d):
    frames = []
    ipv6 = bytes(d.tcp(d.ephemeral(), 80, v6=True) / Raw(request_text(d)))
    for length in (1, 2, 5, 12, 13, 14, 15):
        frames.append(ipv6[:length])
    request = bytes(d.tcp(d.ephemeral(), 80, v6=False) / Raw(b"GET / HTTP/1.1\r\n"))
    frames.append(request[-15:])
    frames.append(b"\r\n")
    frames.append(b"~" * 11)
    return frames


# name, recipe, calls; a recipe returns one frame or a list
RECIPES = [
    ("http_request", http_request, 40),
    ("http_response", http_response, 30),
    ("http_response_long", http_response_long, 4),
    ("http_request_cut", http_request_cut, 6),
    ("dns_query", dns_query, 30),
    ("tls_client_hello", tls_client_hello, 20),
    ("random_udp", random_udp, 24),
    ("random_long", random_long, 4),
    ("zero_long", zero_long, 2),
    ("far_long", far_long, 1),
    ("fold_probes", fold_probes, 1),
    ("edges", edges, 1),
    ("crossings", crossings, 1),
    ("short", short, 1),
]

# tshark must dissect these protocols in every frame of the recipe
PROTOCOLS = {"http_request": "http", "http_response": "http", "dns_query": "dns", "tls_client_hello": "tls"}
