ANY = (0, 16383)

# name, bytes, case-insensitive, (window start, window end)
SIGNATURES = [
    ("http_get", b"GET /", False, (54, 78)),
    ("http_post", b"POST ", False, ANY),
    ("host_header", b"host: ", True, ANY),
    ("user_agent_curl", b"User-Agent: curl", True, (0, 1500)),
    ("status_ok", b"HTTP/1.1 200 OK", False, (54, 94)),
    ("content_length", b"Content-Length: ", True, ANY),
    ("header_end", b"\r\n\r\n", False, ANY),
    ("not_found", b" 404 ", False, (54, 120)),
    ("set_cookie", b"set-cookie:", True, ANY),
    ("dns_example", b"\x07example\x03com\x00", False, (54, 74)),
    ("dns_greeneye", b"\x08GreenEye\x03NET", True, ANY),
    ("dns_flags", b"\x01\x00\x00\x01", False, (44, 46)),
    ("tls_record", b"\x16\x03\x01", False, (54, 54)),
    ("sni_exact", b"api.example.com", False, ANY),
    ("sni_nocase", b"CDN.Example.NET", True, ANY),
    ("tilde", b"~", False, (100, 101)),
    ("letter_z", b"Z", True, (60, 60)),
    ("at_sign", b"user@", True, ANY),
    ("bracket", b"[idx]", True, ANY),
    ("latin_e", b"caf\xc9", True, ANY),
    ("unicode_fold", b"risk", True, ANY),
    ("zero_run", bytes(16), False, (8000, 9584)),
    ("marker", b"\xde\xad\xbe\xef\x5a\xa5\x0f\xf0", False, (300, 700)),
    ("boundary", b"Boundary", True, (1000, 1063)),
    ("tail", b"TAIL", False, (9590, 16383)),
    ("high_bytes", bytes(range(0x80, 0x90)), False, ANY),
    ("ipv6_type", b"\x86\xdd", False, (12, 12)),
    ("vlan_type", b"\x81\x00", False, (12, 12)),
    ("far_window", b"QWERTYUIOPASDFGH", True, (16000, 16383)),
    ("accept_encoding", b"Accept-Encoding:", True, (54, 600)),
    ("crlf_early", b"\r\n", False, (0, 60)),
    ("first_byte", b"\x02", False, (0, 0)),
]

# planted just outside, on and inside the window limits, in frames that also end
# one byte short of an occurrence
EDGES = ["tilde", "letter_z", "zero_run", "marker", "boundary", "tail", "dns_flags", "first_byte"]

# planted across segment and bus-cycle boundaries (64 and 256 bytes)
CROSSINGS = {
    "high_bytes": [48, 49, 55, 63, 120, 250, 255, 1016, 4090],
    "boundary": [1000, 1020, 1023, 1050],
}
