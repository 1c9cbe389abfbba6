#!/usr/bin/env python3
# Microcode checks on the instruction-level simulator

import argparse
import hashlib
import multiprocessing
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import isk_ucasm  # noqa: E402
import isk_ucsim  # noqa: E402
import test_edwards  # noqa: E402
import test_montgomery  # noqa: E402

CURVES = ["secp256k1", "prime256v1", "secp160r1", "secp384r1", "secp521r1", "brainpoolP256r1",
          "secp224r1"]
CURVES_F = ["secp256k1", "prime256v1", "secp384r1", "secp521r1", "brainpoolP256r1",
            "brainpoolP384r1", "brainpoolP512r1", "secp160r1"]
CURVES_F_QUICK = ["secp256k1", "prime256v1", "brainpoolP256r1", "secp160r1"]
KEY_SLOT = 7
ORDER_FIELD = 14


# Curve parameters from OpenSSL
def openssl_curve(name):
    text = subprocess.run(["openssl", "ecparam", "-name", name, "-param_enc", "explicit",
                           "-text", "-noout"], capture_output=True, text=True, check=True).stdout
    values = {}
    key = None
    for line in text.splitlines():
        match = re.match(r"^(\w[\w ()]*):\s*(\S*)", line)
        if match and not line.startswith(" "):
            key = match.group(1).split()[0].lower()
            values[key] = match.group(2)
        elif key and line.startswith(" "):
            values[key] += line.strip()
    numbers = {}
    for key, text_value in values.items():
        clean = text_value.split("(")[0].replace(":", "")
        if re.fullmatch(r"[0-9a-fA-F]+", clean):
            numbers[key] = int(clean, 16)
        elif re.fullmatch(r"\d+", text_value.strip()):
            numbers[key] = int(text_value)
    generator = numbers["generator"]
    size = (numbers["prime"].bit_length() + 7) // 8
    gx, gy = divmod(generator - (4 << (16 * size)), 1 << (8 * size))
    return Curve(name, numbers["prime"], numbers["a"], numbers["b"], gx, gy, numbers["order"])


class Curve:
    def __init__(self, name, p, a, b, gx, gy, n):
        self.name, self.p, self.a, self.b, self.n = name, p, a, b, n
        self.g = (gx, gy)
        self.size = (p.bit_length() + 7) // 8
        self.nsize = (n.bit_length() + 7) // 8

    def on_curve(self, point):
        x, y = point
        return (y * y - x * x * x - self.a * x - self.b) % self.p == 0

    def add(self, one, two):
        if one is None:
            return two
        if two is None:
            return one
        p = self.p
        if one[0] == two[0]:
            if (one[1] + two[1]) % p == 0:
                return None
            slope = (3 * one[0] * one[0] + self.a) * pow(2 * one[1], -1, p) % p
        else:
            slope = (two[1] - one[1]) * pow(two[0] - one[0], -1, p) % p
        x = (slope * slope - one[0] - two[0]) % p
        return (x, (slope * (one[0] - x) - one[1]) % p)

    def mul(self, k, point):
        result = None
        addend = point
        while k:
            if k & 1:
                result = self.add(result, addend)
            addend = self.add(addend, addend)
            k >>= 1
        return result

    def elem(self, value, size=None):
        return value.to_bytes(size or self.size, "big")


# The group order is certainly n when 2n > p + 1 + 2^(ceil(bitlen(p) / 2) + 1)
def order_certain(p, n):
    return 2 * n > p + 1 + (1 << ((p.bit_length() + 1) // 2 + 1))


# Curve y^2 = x^3 + a x for p = 3 mod 4, of order p + 1, with n the odd part of p + 1
#
# a must be a square, so that the two-part of the group is cyclic and has a point of
# order 4. G is 2^t times a random point, so its order divides n. Returns the curve and a
# point of order 4.
def supersingular_curve(named, a, rng, label):
    p = named.p
    if p % 4 != 3 or pow(a, (p - 1) // 2, p) != 1:
        raise ValueError("y^2 = x^3 + a x needs p = 3 mod 4 and a square a")
    order = p + 1
    twos = (order & -order).bit_length() - 1
    probe = Curve(label, p, a, 0, 0, 0, order >> twos)
    while True:
        point = random_point(probe, rng)
        g = probe.mul(1 << twos, point)
        four = probe.mul(order >> 2, point)
        if g is not None and four is not None and probe.add(four, four) is not None:
            break
    return Curve(label, p, a, 0, g[0], g[1], order >> twos), four


# Curves of even order N with a prime factor n far below p, over the primes of named curves
#
# N and n were found by complex multiplication (discriminant -15 for P-256's prime) or are
# p + 1 for y^2 = x^3 + a x with p = 3 mod 4. A random twist is kept when N takes two random
# points to infinity, and G is a random point times N / n.
KNOWN_ORDER_CURVES = {
    "prime256v1": (0xa62f02c0a0c2825df1bc917dd02f1e28712487ae4dc86c1fafb0172fe2b2c05f,
                   0xffffffff000000010000000000000001f50d6cc684ccc68d80bfa7d28b91e9f0,
                   0x9e715e0aea56dc5d067ab4abdcda12befeec75d9ce16de5687221e6bf),
    "brainpoolP256r1": (1728, None, 0xa1b09e3407cea7c831b8abc56a4ec260b7da24cbf),
}


def known_order_curve(named, rng):
    j, points, n = KNOWN_ORDER_CURVES[named.name]
    p = named.p
    points = points or p + 1
    if j != 1728:
        k = j * pow(1728 - j, -1, p) % p
    while True:
        w = rng.randrange(1, p)
        a, b = (w, 0) if j == 1728 else (3 * k * w * w % p, 2 * k * w * w * w % p)
        probe = Curve("%s n of %d bits" % (named.name, n.bit_length()), p, a, b, 0, 0, n)
        if any(probe.mul(points, random_point(probe, rng)) is not None for _ in range(2)):
            continue
        g = probe.mul(points // n, random_point(probe, rng))
        if g is not None and probe.mul(n, g) is None:
            probe.g = g
            return probe, points // n


# ECDSA verification by the openssl command on an explicit-parameter public key
def der(tag, body):
    length = len(body)
    if length < 0x80:
        head = bytes([length])
    else:
        size = (length.bit_length() + 7) // 8
        head = bytes([0x80 | size]) + length.to_bytes(size, "big")
    return bytes([tag]) + head + body


def der_integer(value):
    body = value.to_bytes(value.bit_length() // 8 + 1, "big")
    return der(0x02, body)


def der_oid(text):
    parts = [int(part) for part in text.split(".")]
    body = bytes([40 * parts[0] + parts[1]])
    for part in parts[2:]:
        chunk = [part & 0x7F]
        part >>= 7
        while part:
            chunk.append(0x80 | (part & 0x7F))
            part >>= 7
        body += bytes(chunk[::-1])
    return der(0x06, body)


def openssl_verify(curve, cofactor, q, r, s, digest, folder):
    point = b"\x04" + curve.elem(curve.g[0]) + curve.elem(curve.g[1])
    field = der(0x30, der_oid("1.2.840.10045.1.1") + der_integer(curve.p))
    shape = der(0x30, der(0x04, curve.elem(curve.a)) + der(0x04, curve.elem(curve.b)))
    params = der(0x30, der_integer(1) + field + shape + der(0x04, point) + der_integer(curve.n) +
                 der_integer(cofactor))
    public = b"\x00\x04" + curve.elem(q[0]) + curve.elem(q[1])
    key = der(0x30, der(0x30, der_oid("1.2.840.10045.2.1") + params) + der(0x03, public))
    files = {name: os.path.join(folder, name) for name in ("key.der", "sig.der", "digest.bin")}
    for name, data in (("key.der", key), ("sig.der", der(0x30, der_integer(r) + der_integer(s))),
                       ("digest.bin", digest)):
        with open(files[name], "wb") as handle:
            handle.write(data)
    done = subprocess.run(["openssl", "pkeyutl", "-verify", "-pubin", "-keyform", "DER", "-inkey",
                           files["key.der"], "-sigfile", files["sig.der"], "-in",
                           files["digest.bin"]], capture_output=True, text=True)
    if "Verified Successfully" in done.stdout:
        return "OK"
    if "Verification Failure" in done.stdout:
        return "SIG_INVALID"
    return "openssl failed: %s" % (done.stdout + done.stderr).strip().replace("\n", " ")


# Reference ECDSA
def digest_value(curve, digest):
    return int.from_bytes(digest, "big") >> max(0, 8 * len(digest) - curve.n.bit_length())


def sign(curve, d, digest, k):
    e = digest_value(curve, digest)
    point = curve.mul(k, curve.g)
    r = point[0] % curve.n
    s = pow(k, -1, curve.n) * (e + r * d) % curve.n
    return r, s


def reference_verify(curve, q, r, s, digest):
    if not (0 < r < curve.n and 0 < s < curve.n):
        return "SIG_INVALID"
    if q[0] >= curve.p or q[1] >= curve.p:
        return "RANGE"
    if not curve.on_curve(q):
        return "NOT_ON_CURVE"
    # Fermat's inverse, as OpenSSL takes it, so that a composite n gives OpenSSL's answer
    w = pow(s, curve.n - 2, curve.n)
    e = digest_value(curve, digest)
    point = curve.add(curve.mul(e * w % curve.n, curve.g), curve.mul(r * w % curve.n, q))
    if point is None:
        return "SIG_INVALID"
    return "OK" if point[0] % curve.n == r else "SIG_INVALID"


class Runner:
    def __init__(self, machine, quick):
        self.machine = machine
        self.quick = quick
        self.passed = 0
        self.failed = 0
        self.d = machine.defs
        self.log = []

    def check(self, name, good, detail=""):
        if good:
            self.passed += 1
            self.log.append("PASS %s" % name)
        else:
            self.failed += 1
            self.log.append("FAIL %s %s" % (name, detail))

    def status_name(self, status):
        return self.machine.status_names.get(status, str(status))

    def run(self, name, opcode, context, operands, flags=0):
        try:
            status, job = self.machine.run(self.d["ISK_OPC_" + opcode], context, operands, flags)
        except isk_ucsim.MicrocodeError as error:
            self.check(name, False, "microcode error: %s" % error)
            return None, None
        return self.status_name(status), job

    def expect(self, name, opcode, context, operands, status, result=None, count=1, flags=0,
               length=None):
        got, job = self.run(name, opcode, context, operands, flags)
        if got is None:
            return None
        if got != status:
            self.check(name, False, "status %s, expected %s" % (got, status))
            return job
        if result is not None:
            try:
                data = isk_ucsim.result_bytes(job, count, length)
            except isk_ucsim.MicrocodeError as error:
                self.check(name, False, str(error))
                return job
            self.check(name, data == result, "result %s, expected %s" % (data.hex(), result.hex()))
        else:
            self.check(name, True)
        return job

    # Context load
    def context_load(self, curve):
        context = isk_ucsim.Context()
        operands = [curve.elem(curve.p), curve.elem(curve.a) + curve.elem(curve.b),
                    curve.elem(curve.g[0]) + curve.elem(curve.g[1]),
                    curve.n.to_bytes(curve.nsize, "big")]
        got, job = self.run("CTX_LOAD %s" % curve.name, "CTX_LOAD", context, operands)
        if got != "OK":
            self.check("CTX_LOAD %s" % curve.name, False, "status %s" % got)
            return None
        p, n = curve.p, curve.n
        rp = 1 << (64 * ((p.bit_length() + 63) // 64))
        rn = 1 << (64 * ((n.bit_length() + 63) // 64))
        expected = {"P": p, "N": n, "A_M": curve.a * rp % p, "B_M": curve.b * rp % p,
                    "B3_M": 3 * curve.b * rp % p, "R2_P": rp * rp % p, "R2_N": rn * rn % n,
                    "ONE_P": rp % p, "ONE_N": rn % n, "A": curve.a, "B": curve.b,
                    "GX_M": curve.g[0] * rp % p, "GY_M": curve.g[1] * rp % p,
                    "P_MINUS_N": p - n if p > n else 0}
        expected_order = 0 if order_certain(p, n) else (1 << (64 * ((p.bit_length() + 63) // 64))) - 1
        got_order = context.fields.get(ORDER_FIELD)
        self.check("CTX_LOAD %s group-order record" % curve.name, got_order == expected_order,
                   "got %s, expected %s" % (got_order, expected_order))
        for field, value in expected.items():
            got_value = context.fields.get(self.d["ISK_CF_" + field])
            self.check("CTX_LOAD %s %s" % (curve.name, field), got_value == value,
                       "got %s" % got_value)
        point = curve.g
        twice = curve.add(point, point)
        good = True
        for k in range(16):
            base = self.d["ISK_CF_TAB"] + 2 * k
            if context.fields.get(base) != point[0] * rp % p or \
                    context.fields.get(base + 1) != point[1] * rp % p:
                good = False
            point = curve.add(point, twice)
        self.check("CTX_LOAD %s table" % curve.name, good)
        self.log.append("  CTX_LOAD %s: MMUL %d, ALU %d, AUX %d" % (
            curve.name, job.counts["MMUL"], job.counts["ALU"], job.counts["AUX"]))
        return context

    def context_rejects(self, curve):
        context = isk_ucsim.Context()
        good = [curve.elem(curve.p), curve.elem(curve.a) + curve.elem(curve.b),
                curve.elem(curve.g[0]) + curve.elem(curve.g[1]), curve.n.to_bytes(curve.nsize, "big")]
        cases = {
            "G off the curve": [good[0], good[1], curve.elem(curve.g[0]) + curve.elem(curve.g[1] ^ 1),
                                good[3]],
            "b not below p": [good[0], curve.elem(curve.a) + curve.elem(curve.p), good[2], good[3]],
            "even p": [curve.elem(curve.p - 1), good[1], good[2], good[3]],
            "singular curve": [good[0], curve.elem(0) + curve.elem(0), good[2], good[3]],
        }
        for name, operands in cases.items():
            self.expect("CTX_LOAD %s %s" % (curve.name, name), "CTX_LOAD", context, operands,
                        "CTX_PARAM")

    # Group-order record at the bound, with the curve's own G and an odd n beside it
    def context_order_bound(self, curve):
        p = curve.p
        bound = (p + 1) // 2 + (1 << ((p.bit_length() + 1) // 2))
        below = bound if bound % 2 else bound - 1
        for n in (below - 2, below, below + 2):
            near = Curve("%s n = bound %+d" % (curve.name, n - bound), p, curve.a, curve.b,
                         curve.g[0], curve.g[1], n)
            self.context_load(near)

    # Verification
    def verify(self, curve, context, name, q, r, s, digest, expected=None, rlen=None):
        expected = expected or reference_verify(curve, q, r, s, digest)
        rlen = rlen or curve.nsize
        operands = [curve.elem(q[0]) + curve.elem(q[1]),
                    r.to_bytes(rlen, "big") + s.to_bytes(rlen, "big"), digest]
        return self.expect("VERIFY %s %s" % (curve.name, name), "VERIFY", context, operands,
                           expected)

    def verify_suite(self, curve, context, rng):
        n = curve.n
        d = rng.randrange(1, n)
        q = curve.mul(d, curve.g)
        lengths = [20, 32, 48, 64, 66, 80] if not self.quick else [32, 66]
        job = None
        for length in lengths:
            digest = hashlib.shake_256(bytes([length]) + curve.name.encode()).digest(length)
            r, s = sign(curve, d, digest, rng.randrange(1, n))
            job = self.verify(curve, context, "valid %d-byte digest" % length, q, r, s, digest,
                              "OK") or job
            if length in (32, 66):
                self.verify(curve, context, "bad s %d-byte digest" % length, q, r, s ^ 2, digest,
                            "SIG_INVALID")
        digest = hashlib.sha256(curve.name.encode()).digest()
        r, s = sign(curve, d, digest, rng.randrange(1, n))
        self.verify(curve, context, "wrong digest", q, r, s, hashlib.sha256(b"x").digest(),
                    "SIG_INVALID")
        self.verify(curve, context, "r = 0", q, 0, s, digest, "SIG_INVALID")
        self.verify(curve, context, "s = 0", q, r, 0, digest, "SIG_INVALID")
        self.verify(curve, context, "r = n", q, n, s, digest, "SIG_INVALID")
        self.verify(curve, context, "s = n", q, r, n, digest, "SIG_INVALID")
        self.verify(curve, context, "s > n", q, r, n + 5, digest, "SIG_INVALID")
        self.verify(curve, context, "r wider than n", q, r + (1 << (8 * curve.nsize + 8)), s,
                    digest, "SIG_INVALID", rlen=curve.nsize + 2)
        self.verify(curve, context, "Q off the curve", (q[0], (q[1] + 1) % curve.p), r, s, digest,
                    "NOT_ON_CURVE")
        self.verify(curve, context, "Qx = p", (curve.p, q[1]), r, s, digest, "RANGE")

        # Sum at infinity: e = -r d mod n
        r_inf = rng.randrange(1, n)
        e_inf = (-r_inf * d) % n
        digest_inf = e_inf.to_bytes(curve.nsize, "big")
        if digest_value(curve, digest_inf) == e_inf:
            self.verify(curve, context, "sum at infinity", q, r_inf, rng.randrange(1, n),
                        digest_inf, "SIG_INVALID")

        # P = Q inside the ladder: Q = G and u1 = u2
        k = rng.randrange(1, n)
        r_eq = curve.mul(k, curve.g)[0] % n
        s_eq = pow(k, -1, n) * 2 * r_eq % n
        digest_eq = r_eq.to_bytes(curve.nsize, "big")
        if digest_value(curve, digest_eq) == r_eq:
            self.verify(curve, context, "P = Q in the ladder", curve.g, r_eq, s_eq, digest_eq,
                        "OK")

        # r + n wrap forgeries
        for label, offset in (("r = x + p - n", curve.p - n),
                              ("r = x + 2^bits - n", (1 << (8 * curve.nsize)) - n)):
            for _ in range(20):
                k = rng.randrange(1, n)
                x = curve.mul(k, curve.g)[0]
                forged = x + offset
                if 0 < forged < n:
                    break
            else:
                continue
            e = digest_value(curve, digest)
            s_forged = pow(k, -1, n) * (e + forged * d) % n
            self.verify(curve, context, label, q, forged, s_forged, digest, "SIG_INVALID")
        return job

    def verify_wrap_valid(self, curve, context, rng):
        # Valid signature whose x lies in [n, p), found by search
        n = curve.n
        if curve.p <= n:
            return
        d = rng.randrange(1, n)
        q = curve.mul(d, curve.g)
        # Walk k, k + 1, ... by point additions, which is cheaper than a product per try
        k = rng.randrange(1, n // 2)
        point = curve.mul(k, curve.g)
        for _ in range(4000):
            k += 1
            point = curve.add(point, curve.g)
            x = point[0]
            if x >= n:
                digest = hashlib.sha256(b"wrap").digest()
                r, s = sign(curve, d, digest, k)
                self.verify(curve, context, "x above n", q, r, s, digest, "OK")
                return

    # Verification with Q of order 2, 4, 2n and 4n on y^2 = x^3 + a x of order p + 1
    def verify_order_suite(self, named, rng):
        p = named.p
        square = pow(rng.randrange(2, p), 2, p)
        for label, a in (("a = -3", p - 3), ("a square", square))[:1 if self.quick else 2]:
            curve, four = supersingular_curve(named, a, rng, "%s order p + 1, %s" % (
                named.name, label))
            context = self.context_load(curve)
            if context is not None:
                self.verify_orders(curve, context, rng, four)

    def verify_orders(self, curve, context, rng, four):
        n = curve.n
        two = (0, 0)
        d = rng.randrange(1, n)
        public = curve.mul(d, curve.g)
        peers = [("order n", public, d, None, 1), ("order 2", two, 0, two, 2),
                 ("order 4", four, 0, four, 4), ("order 2n", curve.add(public, two), d, two, 2),
                 ("order 4n", curve.add(public, four), d, four, 4)]
        with tempfile.TemporaryDirectory() as folder:
            for label, q, scale, torsion, order in peers:
                cases = []
                for index in range(2 if self.quick else 4):
                    r, s, digest = self.signature_for(curve, rng, scale, torsion, order)
                    cases.append(("valid %d" % index, r, s, digest))
                    cases.append(("bad s %d" % index, r, s ^ 2, digest))
                cases.append(("zero digest", rng.randrange(1, n), rng.randrange(1, n),
                              bytes(curve.nsize)))
                for what, r, s, digest in cases:
                    # OpenSSL gives the expected status, and the Python reference must agree
                    name = "Q of %s, %s" % (label, what)
                    expected = openssl_verify(curve, (curve.p + 1) // n, q, r, s, digest, folder)
                    self.check("VERIFY %s %s, reference" % (curve.name, name),
                               reference_verify(curve, q, r, s, digest) == expected,
                               "OpenSSL gives %s" % expected)
                    if what.startswith("valid"):
                        self.check("VERIFY %s %s, OpenSSL" % (curve.name, name), expected == "OK",
                                   "OpenSSL gives %s" % expected)
                    self.verify(curve, context, name, q, r, s, digest, expected)

    def signature_for(self, curve, rng, scale, torsion, order):
        # Pick the sum R = k G + c T first and keep a signature whose u2 is c mod the order of T
        n = curve.n
        while True:
            k, c, s = rng.randrange(1, n), rng.randrange(order), rng.randrange(1, n)
            w = pow(s, n - 2, n)
            point = curve.add(curve.mul(k, curve.g), curve.mul(c, torsion) if c else None)
            if point is None or point[0] % n == 0:
                continue
            r = point[0] % n
            u2 = r * w % n
            if u2 % order != c:
                continue
            try:
                e = (k - u2 * scale) * pow(w, -1, n) % n
            except ValueError:
                continue
            digest = e.to_bytes(curve.nsize, "big")
            if digest_value(curve, digest) == e:
                return r, s, digest

    # Field commands
    def field_suite(self, curve, context, rng):
        for msel, flags in (("p", 0), ("n", 1)):
            m = curve.p if msel == "p" else curve.n
            size = (m.bit_length() + 7) // 8
            a, b = rng.randrange(m), rng.randrange(1, m)
            e = rng.randrange(1 << (64 * ((m.bit_length() + 63) // 64)))
            cases = [("FADD", [a, b], (a + b) % m), ("FSUB", [a, b], (a - b) % m),
                     ("FMUL", [a, b], a * b % m), ("FSQR", [a], a * a % m),
                     ("FINV", [b], pow(b, -1, m)), ("FEXP", [a, e], pow(a, e, m)),
                     ("FEXP", [a, 0], 1), ("FADD", [m - 1, m - 1], (2 * m - 2) % m)]
            for opcode, values, result in cases:
                operands = [v.to_bytes(size, "big") for v in values[:1]]
                if len(values) > 1:
                    width = size if opcode != "FEXP" else 8 * ((m.bit_length() + 63) // 64)
                    operands.append(values[1].to_bytes(width, "big"))
                self.expect("%s.%s %s" % (opcode, msel, curve.name), opcode, context, operands,
                            "OK", result.to_bytes(size, "big"), flags=flags, length=size)
            self.expect("FINV.%s %s zero" % (msel, curve.name), "FINV", context,
                        [bytes(size)], "RANGE", flags=flags)
            self.expect("FMUL.%s %s a = m" % (msel, curve.name), "FMUL", context,
                        [m.to_bytes(size, "big"), b.to_bytes(size, "big")], "RANGE", flags=flags)

    # Point commands
    def point_suite(self, curve, context, rng):
        n, size = curve.n, curve.size
        q = curve.mul(rng.randrange(1, n), curve.g)
        other = curve.mul(rng.randrange(1, n), curve.g)

        def pbytes(point):
            return curve.elem(point[0]) + curve.elem(point[1])

        for opcode in ("PCHECK", "KEY_CHECK"):
            self.expect("%s %s on curve" % (opcode, curve.name), opcode, context, [pbytes(q)], "OK")
            self.expect("%s %s off curve" % (opcode, curve.name), opcode, context,
                        [pbytes((q[0], q[1] ^ 1))], "NOT_ON_CURVE")
            self.expect("%s %s y = p" % (opcode, curve.name), opcode, context,
                        [pbytes((q[0], curve.p))], "RANGE")
        self.expect("PDBL %s" % curve.name, "PDBL", context, [pbytes(q)], "OK",
                    pbytes(curve.add(q, q)), 2, length=size)
        self.expect("PADD %s" % curve.name, "PADD", context, [pbytes(q), pbytes(other)], "OK",
                    pbytes(curve.add(q, other)), 2, length=size)
        self.expect("PADD %s P = Q" % curve.name, "PADD", context, [pbytes(q), pbytes(q)], "OK",
                    pbytes(curve.add(q, q)), 2, length=size)
        self.expect("PADD %s P = -Q" % curve.name, "PADD", context,
                    [pbytes(q), pbytes((q[0], curve.p - q[1]))], "INFINITY")
        self.point_checks(curve, context, rng, q, other)
        k = rng.randrange(1, n)
        self.expect("PMUL %s" % curve.name, "PMUL", context,
                    [pbytes(q), k.to_bytes(curve.nsize, "big")], "OK", pbytes(curve.mul(k, q)), 2,
                    length=size)
        self.expect("PMUL %s k = 0" % curve.name, "PMUL", context,
                    [pbytes(q), bytes(curve.nsize)], "INFINITY")
        s, t = rng.randrange(1, n), rng.randrange(1, n)
        self.expect("PMUL2 %s" % curve.name, "PMUL2", context,
                    [pbytes(q), s.to_bytes(curve.nsize, "big"), pbytes(other),
                     t.to_bytes(curve.nsize, "big")], "OK",
                    pbytes(curve.add(curve.mul(s, q), curve.mul(t, other))), 2, length=size)
        if curve.p % 4 == 3:
            for parity in (0, 1):
                y = q[1] if q[1] % 2 == parity else curve.p - q[1]
                self.expect("DECOMPRESS %s odd=%d" % (curve.name, parity), "DECOMPRESS", context,
                            [curve.elem(q[0])], "OK", pbytes((q[0], y)), 2, flags=parity << 1,
                            length=size)
            for _ in range(100):
                x = rng.randrange(curve.p)
                rhs = (x ** 3 + curve.a * x + curve.b) % curve.p
                if pow(rhs, (curve.p - 1) // 2, curve.p) == curve.p - 1:
                    self.expect("DECOMPRESS %s no root" % curve.name, "DECOMPRESS", context,
                                [curve.elem(x)], "NOT_SQUARE")
                    break
        else:
            self.expect("DECOMPRESS %s p = 1 mod 4" % curve.name, "DECOMPRESS", context,
                        [curve.elem(q[0])], "CTX_PARAM")


    def point_checks(self, curve, context, rng, q, other):
        # Operand checks of PADD, PDBL, PMUL and PMUL2
        n, p = curve.n, curve.p

        def pbytes(point):
            return curve.elem(point[0]) + curve.elem(point[1])

        def scalar(value):
            return value.to_bytes(curve.nsize, "big")

        def off(point):
            y = point[1]
            while curve.on_curve((point[0], y)):
                y = (y + 1) % p
            return (point[0], y)

        bad_q, bad_other = off(q), off(other)
        k = rng.randrange(1, n)
        words = (n.bit_length() + 63) // 64
        wide = ((1 << (64 * words)) + k).to_bytes(8 * words + 1, "big")
        cases = [
            ("PDBL P off curve", "PDBL", [pbytes(bad_q)], "NOT_ON_CURVE"),
            ("PDBL x = p", "PDBL", [pbytes((p, q[1]))], "RANGE"),
            ("PADD P off curve", "PADD", [pbytes(bad_q), pbytes(other)], "NOT_ON_CURVE"),
            ("PADD Q off curve", "PADD", [pbytes(q), pbytes(bad_other)], "NOT_ON_CURVE"),
            ("PADD y = p", "PADD", [pbytes(q), pbytes((other[0], p))], "RANGE"),
            ("PMUL P off curve", "PMUL", [pbytes(bad_q), scalar(k)], "NOT_ON_CURVE"),
            ("PMUL k = n", "PMUL", [pbytes(q), scalar(n)], "RANGE"),
            ("PMUL k = n + 1", "PMUL", [pbytes(q), scalar(n + 1)], "RANGE"),
            ("PMUL k = n + 2^8", "PMUL", [pbytes(q), scalar(n + 256)], "RANGE"),
            ("PMUL k wider than n", "PMUL", [pbytes(q), wide], "RANGE"),
            ("PMUL k = n - 1", "PMUL", [pbytes(q), scalar(n - 1)], "OK"),
            ("PMUL2 P off curve", "PMUL2", [pbytes(bad_q), scalar(k), pbytes(other), scalar(k)],
             "NOT_ON_CURVE"),
            ("PMUL2 Q off curve", "PMUL2", [pbytes(q), scalar(k), pbytes(bad_other), scalar(k)],
             "NOT_ON_CURVE"),
            ("PMUL2 s = n", "PMUL2", [pbytes(q), scalar(n), pbytes(other), scalar(k)], "RANGE"),
            ("PMUL2 t = n", "PMUL2", [pbytes(q), scalar(k), pbytes(other), scalar(n)], "RANGE"),
            ("PMUL2 s = n + 1", "PMUL2", [pbytes(q), scalar(n + 1), pbytes(other), scalar(k)],
             "RANGE"),
            ("PMUL2 t = n + 1", "PMUL2", [pbytes(q), scalar(k), pbytes(other), scalar(n + 1)],
             "RANGE"),
        ]
        if self.quick:
            cases = [case for case in cases if case[3] != "OK"]
        for label, opcode, operands, status in cases:
            result = None
            if status == "OK":
                result = pbytes(curve.mul(n - 1, q))
            self.expect("%s %s" % (curve.name, label), opcode, context, operands, status, result,
                        2, length=curve.size)


    # Curves of even order over the same prime: b = -x0^3 - a x0 puts T = (x0, 0) on the curve
    def even_order_suite(self, named, rng):
        p = named.p
        for a in (0, p - 3, rng.randrange(1, p - 3)):
            x0 = rng.randrange(1, p)
            b = (-x0 * x0 * x0 - a * x0) % p
            if (4 * a * a * a + 27 * b * b) % p == 0:
                continue
            probe = Curve(named.name, p, a, b, 0, 0, 0)
            q = random_point(probe, rng)
            g = random_point(probe, rng)
            n = p - 2 * rng.randrange(1, 1 << 20)
            curve = Curve("%s even a=%s" % (named.name, "0" if a == 0 else "-3" if a == p - 3
                                            else "random"), p, a, b, g[0], g[1], n)
            context = self.context_load(curve)
            if context is None:
                continue
            self.even_order_points(curve, context, rng, (x0, 0), q)

    def even_order_points(self, curve, context, rng, t, q):
        n, size = curve.n, curve.size

        def pbytes(point):
            return curve.elem(point[0]) + curve.elem(point[1])

        def scalar(value):
            return value.to_bytes(curve.nsize, "big")

        def expect_point(label, opcode, operands, point):
            if point is None:
                self.expect("%s %s" % (curve.name, label), opcode, context, operands, "INFINITY")
            else:
                self.expect("%s %s" % (curve.name, label), opcode, context, operands, "OK",
                            pbytes(point), 2, length=size)

        p_sum = curve.add(q, t)
        even = 2 * rng.randrange(1, n // 2)
        odd = even - 1
        expect_point("PDBL T", "PDBL", [pbytes(t)], None)
        expect_point("PADD T + T", "PADD", [pbytes(t), pbytes(t)], None)
        expect_point("PADD Q + T", "PADD", [pbytes(q), pbytes(t)], p_sum)
        expect_point("PADD T + Q", "PADD", [pbytes(t), pbytes(q)], p_sum)
        expect_point("PADD (Q + T) + T", "PADD", [pbytes(p_sum), pbytes(t)], q)
        expect_point("PDBL Q + T", "PDBL", [pbytes(p_sum)], curve.add(q, q))
        for label, k in (("1", 1), ("2", 2), ("3", 3), ("even", even), ("odd", odd),
                         ("n - 1", n - 1)):
            expect_point("PMUL k = %s, T" % label, "PMUL", [pbytes(t), scalar(k)],
                         curve.mul(k, t))
            expect_point("PMUL k = %s, Q + T" % label, "PMUL", [pbytes(p_sum), scalar(k)],
                         curve.mul(k, p_sum))
        s_even, t_even = 2 * rng.randrange(1, n // 2), 2 * rng.randrange(1, n // 2)
        s_odd, t_odd = s_even - 1, t_even - 1
        mixes = [("s T + t Q", t, s_odd, q, t_even), ("s T + t Q, s even", t, s_even, q, t_odd),
                 ("s (Q + T) + t T", p_sum, s_even, t, t_odd),
                 ("s (Q + T) + t T, both odd", p_sum, s_odd, t, t_odd),
                 ("s T + t T, sum even", t, s_odd, t, t_odd),
                 ("s T + t T, sum odd", t, s_even, t, t_odd),
                 ("s (Q + T) + t (Q + T)", p_sum, s_odd, p_sum, t_even),
                 ("s (Q + T) - s (Q + T)", p_sum, s_odd, p_sum, n - s_odd)]
        for label, one, s_value, two, t_value in mixes:
            expect_point("PMUL2 %s" % label, "PMUL2",
                         [pbytes(one), scalar(s_value), pbytes(two), scalar(t_value)],
                         curve.add(curve.mul(s_value, one), curve.mul(t_value, two)))


# Entropy as the scalar unit takes it
class EntropyPlan:
    """Expected draws from a word stream: RND and the BLIND multiplier."""

    def __init__(self, words):
        self.words = words
        self.position = 0

    def word(self):
        word = self.words[self.position]
        self.position += 1
        return word

    def below(self, m):
        size = m.bit_length() + 64
        while True:
            value = 0
            for index in range(-(-size // 64)):
                value |= self.word() << (64 * index)
            value = (value & ((1 << size) - 1)) % m
            if value:
                return value


def random_words(rng, count=80):
    return [rng.getrandbits(64) for _ in range(count)]


def words_for(m):
    return -(-(m.bit_length() + 64) // 64)


class FullRunner(Runner):
    """SIGN, ECDH and KEYGEN against Python ECDSA and scalar multiplication."""

    def __init__(self, machine, quick):
        Runner.__init__(self, machine, quick)
        self.counts = {}

    def run_full(self, opcode, context, operands, keys, words, trace=False):
        entropy = isk_ucsim.Entropy(words)
        try:
            status, job = self.machine.run(self.d["ISK_OPC_" + opcode], context, operands,
                                           keys=keys, key_slot=KEY_SLOT, entropy=entropy,
                                           trace=trace)
        except isk_ucsim.MicrocodeError as error:
            return "microcode error: %s" % error, None
        return self.status_name(status), job

    def result(self, job, count, length):
        if len(job.result) != count * length:
            return None
        return isk_ucsim.result_bytes(job, count, length)

    def expect_failure(self, name, opcode, context, operands, keys, status, words=None):
        got, job = self.run_full(opcode, context, operands, keys, words or [])
        if got != status:
            self.check(name, False, "status %s, expected %s" % (got, status))
        else:
            self.check(name, not job.result, "a failed job wrote %d result bytes" %
                       len(job.result))

    # Signing
    def sign_case(self, curve, context, name, d, digest, words, blind_even=None, cofactor=None):
        n = curve.n
        plan = EntropyPlan(words)
        draws = 0
        while True:
            k = plan.below(n)
            blind = plan.word()
            plan.below(curve.p)
            draws += 1
            r, s = sign(curve, d, digest, k)
            if r and s:
                break
        keys = {KEY_SLOT: d}
        label = "SIGN %s %s" % (curve.name, name)
        got, job = self.run_full("SIGN", context, [digest], keys, words)
        if got != "OK":
            self.check(label, False, "status %s" % got)
            return None
        data = self.result(job, 2, curve.nsize)
        if data is None:
            self.check(label, False, "result of %d bytes" % len(job.result))
            return None
        r_got = int.from_bytes(data[:curve.nsize], "big")
        s_got = int.from_bytes(data[curve.nsize:], "big")
        q = curve.mul(d, curve.g)
        self.check(label + " verifies", reference_verify(curve, q, r_got, s_got, digest) == "OK",
                   "r %x s %x" % (r_got, s_got))
        self.check(label + " nonce", (r_got, s_got) == (r, s),
                   "got (%x, %x), expected (%x, %x)" % (r_got, s_got, r, s))
        self.check(label + " entropy", job.entropy.taken == plan.position,
                   "took %d words, expected %d" % (job.entropy.taken, plan.position))
        self.check(label + " key slot", keys == {KEY_SLOT: d}, "key store changed")
        if cofactor is not None:
            with tempfile.TemporaryDirectory() as folder:
                verdict = openssl_verify(curve, cofactor, q, r_got, s_got, digest, folder)
            self.check(label + ", OpenSSL", verdict == "OK", "OpenSSL gives %s" % verdict)
        if blind_even is not None:
            even = (k + blind * n) % 2 == 0
            self.check(label + " blinded parity", even == blind_even,
                       "k + lambda n even is %s" % even)
        return job, draws

    def sign_suite(self, curve, context, rng):
        n, nw = curve.n, (curve.n.bit_length() + 63) // 64
        digest = hashlib.sha256(b"sign " + curve.name.encode()).digest()
        first = None
        for index in range(1 if self.quick else 3):
            outcome = self.sign_case(curve, context, "random key %d" % index, rng.randrange(1, n),
                                     digest, random_words(rng))
            first = first or outcome
        for label, d in (("key 1", 1), ("key n - 1", n - 1)):
            self.sign_case(curve, context, label, d, digest, random_words(rng))
        long_digest = hashlib.sha512(curve.name.encode()).digest()
        self.sign_case(curve, context, "64-byte digest", rng.randrange(1, n), long_digest,
                       random_words(rng))

        # Blinded scalar even and odd: set the multiplier's low bit
        for even in (True, False):
            words = random_words(rng)
            k = EntropyPlan(words).below(n)
            position = words_for(n)
            words[position] = (words[position] & ~1) | ((k + int(not even)) & 1)
            self.sign_case(curve, context, "blinded %s" % ("even" if even else "odd"),
                           rng.randrange(1, n), digest, words, even)

        # A key making s zero for the first nonce, so the nonce is drawn again
        words = random_words(rng)
        k = EntropyPlan(words).below(n)
        r = curve.mul(k, curve.g)[0] % n
        e = digest_value(curve, digest) % n
        d = (-e * pow(r, -1, n)) % n
        outcome = self.sign_case(curve, context, "s = 0 redraw", d, digest, words)
        if outcome:
            self.check("SIGN %s s = 0 redraw count" % curve.name, outcome[1] == 2,
                       "%d nonces" % outcome[1])

        # With G moved to (0, sqrt(b)), nonce 1 gives r = 0, so the nonce is drawn again
        root = square_root(curve.b, curve.p)
        if root is not None:
            moved = Curve(curve.name + " with G at x = 0", curve.p, curve.a, curve.b, 0, root, n)
            moved_context = self.context_load(moved)
            if moved_context is not None:
                words = [1] + [0] * (words_for(n) - 1) + random_words(rng)
                outcome = self.sign_case(moved, moved_context, "r = 0 redraw", rng.randrange(1, n),
                                         digest, words)
                if outcome:
                    self.check("SIGN %s r = 0 redraw count" % curve.name, outcome[1] == 2,
                               "%d nonces" % outcome[1])

        # Key checks
        self.expect_failure("SIGN %s empty slot" % curve.name, "SIGN", context, [digest],
                            {KEY_SLOT + 1: 5}, "KEY_EMPTY")
        for label, d in (("key n", n), ("key 0", 0), ("key n + 1", n + 1),
                         ("key wider than n", (1 << (64 * nw)) + 3)):
            self.expect_failure("SIGN %s %s" % (curve.name, label), "SIGN", context, [digest],
                                {KEY_SLOT: d}, "KEY_INVALID", random_words(rng))
        return first

    # Key agreement
    def ecdh_case(self, curve, context, name, d, q, words, blind_even=None):
        plan = EntropyPlan(words)
        blind = plan.word()
        plan.below(curve.p)
        keys = {KEY_SLOT: d}
        label = "ECDH %s %s" % (curve.name, name)
        got, job = self.run_full("ECDH", context, [curve.elem(q[0]) + curve.elem(q[1])], keys,
                                 words)
        if got != "OK":
            self.check(label, False, "status %s" % got)
            return None
        data = self.result(job, 1, curve.size)
        expected = curve.elem(curve.mul(d, q)[0])
        self.check(label, data == expected, "result %s, expected %s" % (
            data.hex() if data else None, expected.hex()))
        self.check(label + " entropy", job.entropy.taken == plan.position,
                   "took %d words, expected %d" % (job.entropy.taken, plan.position))
        if blind_even is not None:
            even = (d + blind * curve.n) % 2 == 0
            self.check(label + " blinded parity", even == blind_even,
                       "d + lambda n even is %s" % even)
        return job

    def ecdh_suite(self, curve, context, rng):
        n, p = curve.n, curve.p
        q = curve.mul(rng.randrange(1, n), curve.g)
        first = None
        for index in range(1 if self.quick else 3):
            job = self.ecdh_case(curve, context, "random key %d" % index, rng.randrange(1, n), q,
                                 random_words(rng))
            first = first or job
        for label, d in (("key 1", 1), ("key n - 1", n - 1)):
            self.ecdh_case(curve, context, label, d, q, random_words(rng))
        self.ecdh_case(curve, context, "peer G", rng.randrange(1, n), curve.g, random_words(rng))
        for even in (True, False):
            words = random_words(rng)
            d = rng.randrange(1, n)
            words[0] = (words[0] & ~1) | ((d + int(not even)) & 1)
            self.ecdh_case(curve, context, "blinded %s" % ("even" if even else "odd"), d, q,
                           words, even)

        # Peer key and key checks
        y = q[1]
        while curve.on_curve((q[0], y)):
            y = (y + 1) % p
        cases = [("peer off the curve", (q[0], y), {KEY_SLOT: 5}, "NOT_ON_CURVE"),
                 ("peer x = p", (p, q[1]), {KEY_SLOT: 5}, "RANGE"),
                 ("peer y = p + 1", (q[0], p + 1), {KEY_SLOT: 5}, "RANGE"),
                 ("empty slot", q, {}, "KEY_EMPTY"),
                 ("key n", q, {KEY_SLOT: n}, "KEY_INVALID"),
                 ("key 0", q, {KEY_SLOT: 0}, "KEY_INVALID")]
        for label, point, keys, status in cases:
            self.expect_failure("ECDH %s %s" % (curve.name, label), "ECDH", context,
                                [curve.elem(point[0]) + curve.elem(point[1])], keys, status,
                                random_words(rng))
        return first

    # ECDH on curves whose order is not certainly n: y^2 = x^3 + a x over p = 3 mod 4
    def ecdh_subgroup_suite(self, named, rng):
        p = named.p
        square = pow(rng.randrange(2, p), 2, p)
        for label, a in (("a = -3", p - 3), ("a square", square))[:1 if self.quick else 2]:
            curve, four = supersingular_curve(named, a, rng, "%s order p + 1, %s" % (
                named.name, label))
            context = self.context_load(curve)
            if context is None:
                continue
            n = curve.n
            inside = curve.mul(rng.randrange(1, n), curve.g)
            self.ecdh_case(curve, context, "peer in the group of G", rng.randrange(1, n), inside,
                           random_words(rng))
            self.ecdh_case(curve, context, "peer G, key n - 1", n - 1, curve.g, random_words(rng))
            outside = [("order 2", (0, 0)), ("order 4", four),
                       ("order 2n", curve.add(inside, (0, 0))), ("order 4n", curve.add(inside, four))]
            for what, point in outside:
                # An empty key store and no entropy: SUBGROUP must come before KLD and RND
                self.expect_failure("ECDH %s peer of %s" % (curve.name, what), "ECDH", context,
                                    [curve.elem(point[0]) + curve.elem(point[1])], {}, "SUBGROUP")

    # Key generation
    def keygen_case(self, curve, context, name, words, blind_even=None):
        plan = EntropyPlan(words)
        d = plan.below(curve.n)
        blind = plan.word()
        plan.below(curve.p)
        keys = {KEY_SLOT - 1: 11}
        label = "KEYGEN %s %s" % (curve.name, name)
        got, job = self.run_full("KEYGEN", context, [], keys, words)
        if got != "OK":
            self.check(label, False, "status %s" % got)
            return None
        self.check(label + " key slot", keys == {KEY_SLOT - 1: 11, KEY_SLOT: d},
                   "key store %s, expected d %x" % (keys, d))
        q = curve.mul(d, curve.g)
        data = self.result(job, 2, curve.size)
        self.check(label + " Q", data == curve.elem(q[0]) + curve.elem(q[1]),
                   "result %s" % (data.hex() if data else None))
        self.check(label + " entropy", job.entropy.taken == plan.position,
                   "took %d words, expected %d" % (job.entropy.taken, plan.position))
        if blind_even is not None:
            even = (d + blind * curve.n) % 2 == 0
            self.check(label + " blinded parity", even == blind_even,
                       "d + lambda n even is %s" % even)
        return job

    def keygen_suite(self, curve, context, rng):
        first = self.keygen_case(curve, context, "random", random_words(rng))
        if not self.quick:
            self.keygen_case(curve, context, "random second", random_words(rng))
        for even in (True, False):
            words = random_words(rng)
            d = EntropyPlan(words).below(curve.n)
            position = words_for(curve.n)
            words[position] = (words[position] & ~1) | ((d + int(not even)) & 1)
            self.keygen_case(curve, context, "blinded %s" % ("even" if even else "odd"), words,
                             even)

        # A zero draw is drawn again inside the unit
        words = random_words(rng)
        words[:words_for(curve.n)] = [0] * words_for(curve.n)
        self.keygen_case(curve, context, "zero draw", words)
        return first

    # Constant time
    def constant_time(self, curve, context, rng, runs, opcodes=("SIGN", "ECDH", "KEYGEN")):
        n = curve.n
        digest = hashlib.sha256(b"ct " + curve.name.encode()).digest()
        q = curve.mul(rng.randrange(1, n), curve.g)
        peer = curve.elem(q[0]) + curve.elem(q[1])
        operands = {"SIGN": [digest], "ECDH": [peer], "KEYGEN": []}
        for opcode in opcodes:
            reference = None
            same = 0
            for index in range(runs):
                keys = {KEY_SLOT: rng.randrange(1, n)}
                got, job = self.run_full(opcode, context, operands[opcode], keys,
                                         random_words(rng), trace=True)
                if got != "OK":
                    self.check("CT %s %s run %d" % (opcode, curve.name, index), False,
                               "status %s" % got)
                    continue
                if reference is None:
                    reference = job.trace
                    same += 1
                    continue
                where = first_difference(reference, job.trace)
                if where is None:
                    same += 1
                else:
                    self.check("CT %s %s run %d" % (opcode, curve.name, index), False,
                               "trace differs at step %d (address %s)" % (where, describe(
                                   job.trace, where)))
            self.check("CT %s %s" % (opcode, curve.name), same == runs,
                       "%d of %d runs matched" % (same, runs))
            self.log.append("  CT %s %s: %d runs, %d micro-ops each, identical traces: %s" % (
                opcode, curve.name, runs, len(reference or []), same == runs))

    # SIGN on a curve with p > 2n, where x is reduced bit by bit
    def sign_order_suite(self, named, rng):
        curve, cofactor = known_order_curve(named, rng)
        context = self.context_load(curve)
        if context is None:
            return
        n = curve.n
        self.check("SIGN %s p > 2n" % curve.name, curve.p > 2 * n,
                   "p %x, n %x" % (curve.p, n))
        digest = hashlib.sha256(b"sign " + curve.name.encode()).digest()
        outcome = None
        for index in range(2 if self.quick else 4):
            outcome = self.sign_case(curve, context, "random key %d" % index, rng.randrange(1, n),
                                     digest, random_words(rng), cofactor=cofactor)
        for label, d in (("key 1", 1), ("key n - 1", n - 1)):
            self.sign_case(curve, context, label, d, digest, random_words(rng), cofactor=cofactor)

        # A key making s zero for the first nonce
        words = random_words(rng)
        k = EntropyPlan(words).below(n)
        r = curve.mul(k, curve.g)[0] % n
        d = (-digest_value(curve, digest) * pow(r, -1, n)) % n
        redraw = self.sign_case(curve, context, "s = 0 redraw", d, digest, words,
                                cofactor=cofactor)
        if redraw:
            self.check("SIGN %s s = 0 redraw count" % curve.name, redraw[1] == 2,
                       "%d nonces" % redraw[1])
        if outcome:
            counts = outcome[0].counts
            self.log.append("  SIGN %s: MMUL %d, ALU %d, AUX %d, control %d" % (
                curve.name, counts["MMUL"], counts["ALU"], counts["AUX"], counts["CONTROL"]))
        self.constant_time(curve, context, rng, 4 if self.quick else 10, opcodes=("SIGN",))
        self.redraw_trace(curve, context, rng)

    def redraw_trace(self, curve, context, rng):
        # The redraw run must be the normal run with one whole attempt repeated
        n = curve.n
        digest = hashlib.sha256(b"redraw " + curve.name.encode()).digest()
        got, normal = self.run_full("SIGN", context, [digest], {KEY_SLOT: rng.randrange(1, n)},
                                    random_words(rng), trace=True)
        words = random_words(rng)
        k = EntropyPlan(words).below(n)
        r = curve.mul(k, curve.g)[0] % n
        d = (-digest_value(curve, digest) * pow(r, -1, n)) % n
        got_redraw, redraw = self.run_full("SIGN", context, [digest], {KEY_SLOT: d}, words,
                                           trace=True)
        label = "CT SIGN %s redraw" % curve.name
        if got != "OK" or got_redraw != "OK":
            self.check(label, False, "status %s and %s" % (got, got_redraw))
            return
        short, long = normal.trace, redraw.trace
        split = first_difference(short, long)
        extra = len(long) - len(short)
        good = split is not None and extra > 0 and split - extra >= 0 and \
            long[split:] == short[split - extra:] and long[:split] == short[:split]
        self.check(label, good, "split %s, %d extra micro-ops" % (split, extra))
        self.log.append("  CT SIGN %s redraw: attempt of %d micro-ops repeated: %s" % (
            curve.name, extra, good))


# Modular exponentiation
def odd_modulus(rng, bits):
    if bits == 2:
        return 3
    return rng.getrandbits(bits) | 1 | 1 << (bits - 1)


def big_endian(value, length=None):
    if length is None:
        length = (value.bit_length() + 7) // 8
    return value.to_bytes(length, "big")


# Status by the interface's order of checks, from the operand bytes
def modexp_status(operands):
    if any(any(data[:-512]) for data in operands if len(data) > 512):
        return "RANGE"
    m, b = (int.from_bytes(data, "big") for data in operands[:2])
    if m % 2 == 0 or m < 3:
        return "MODULUS"
    if b >= m:
        return "RANGE"
    return "OK"


class ModexpRunner(Runner):
    def __init__(self, machine, quick, build):
        Runner.__init__(self, machine, quick)
        self.build = build

    def case(self, name, m, b, e, trace=False):
        """b^e mod m; each operand an integer or its big-endian bytes."""
        operands = [x if isinstance(x, bytes) else big_endian(x) for x in (m, b, e)]
        expected = modexp_status(operands)
        label = "MODEXP %s %s" % (self.build, name)
        try:
            got, job = self.machine.run(self.d["ISK_OPC_MODEXP"], isk_ucsim.Context(), operands,
                                        trace=trace)
        except isk_ucsim.MicrocodeError as error:
            self.check(label, False, "microcode error: %s" % error)
            return None
        got = self.status_name(got)
        if got != expected:
            self.check(label, False, "status %s, expected %s" % (got, expected))
            return None
        if expected != "OK":
            self.check(label + " " + expected, not job.result,
                       "%d result bytes written" % len(job.result))
            return job
        modulus, base, exponent = (int.from_bytes(data, "big") for data in operands)
        length = (modulus.bit_length() + 7) // 8
        result = pow(base, exponent, modulus).to_bytes(length, "big")
        try:
            data = isk_ucsim.result_bytes(job, 1, length)
        except isk_ucsim.MicrocodeError as error:
            self.check(label, False, str(error))
            return None
        good = data == result and len(job.result) == length
        self.check(label, good, "result %s, expected %s" % (data.hex(), result.hex()))
        return job if good else None

    # Every word count, at a whole number of words and below it
    def word_counts(self, rng):
        sizes = range(1, 65) if not self.quick else (1, 2, 15, 16, 17, 32, 33, 63, 64)
        for words in sizes:
            for bits in (64 * words, max(2, 64 * words - rng.randrange(1, 64))):
                m = odd_modulus(rng, bits)
                e = rng.getrandbits(8 * rng.randrange(1, 17))
                self.case("%d words, %d bits" % (words, bits), m, rng.randrange(m), e)

    def special_values(self, rng, bits):
        m = odd_modulus(rng, bits)
        size = (bits + 7) // 8
        b = rng.randrange(m)
        e = rng.getrandbits(8 * size)
        zeros = bytes(5)
        cases = [("b = 0", 0, e), ("b = 1", 1, e), ("b = m - 1", m - 1, e),
                 ("b = m - 1, e = 2", m - 1, 2), ("e = 0", b, b"\x00"), ("e = 1", b, 1),
                 ("e = 2", b, 2), ("Le = 0", b, b""), ("b = 0, e = 0", 0, b"\x00"),
                 ("b = 0, Le = 0", b"", b""), ("e of 2 Lm bytes", b, rng.getrandbits(16 * size)),
                 ("e of zero bytes only", b, bytes(size)),
                 ("b of 520 bytes with leading zeros", bytes(520 - size) + big_endian(b, size), e)]
        for name, base, exponent in cases:
            self.case("%d bits %s" % (bits, name), m, base, exponent)
        self.case("%d bits leading zero bytes" % bits, zeros + big_endian(m),
                  zeros + big_endian(b), zeros + big_endian(e))

    # Single bits at the ends of the LWIN pieces, for w = 4 and w = 3
    def piece_boundaries(self, rng):
        for bits, length, positions in ((1024, 200, (0, 511, 512, 1023, 1024, 1535, 1536, 1599)),
                                        (2100, 100, (0, 383, 384, 767, 768, 799))):
            m = odd_modulus(rng, bits)
            b = rng.randrange(m)
            for position in positions:
                self.case("%d bits, e = 2^%d in %d bytes" % (bits, position, length), m, b,
                          big_endian(1 << position, length))

        # A short exponent padded to 512 bytes
        m = odd_modulus(rng, 1024)
        job = self.case("e = 65537 in 512 bytes", m, rng.randrange(m), big_endian(65537, 512))
        if job is not None and self.build == "V":
            squarings = job.long_counts.get("square", 0)
            self.check("MODEXP V skips the leading zero digits", squarings <= 6 + 17,
                       "%d squarings" % squarings)

    def statuses(self, rng):
        m = odd_modulus(rng, 1024)
        b, e = rng.randrange(m), rng.getrandbits(1024)
        high = b"\x01" + bytes(512)
        cases = [("even m", m - 1, b % (m - 1), e), ("m = 1", 1, 0, e), ("m = 0", 0, 0, e),
                 ("empty m", b"", b"", e), ("m = 2", 2, 1, e), ("m = 3", 3, 2, e),
                 ("m = 2^4096 - 1", (1 << 4096) - 1, (1 << 4096) - 2, 3),
                 ("b = m", m, m, e), ("b = m + 1", m, m + 1, e),
                 ("b of 2^(64 N)", m, 1 << 1024, e), ("b of 1100 bits", m, m << 76, e),
                 ("m above 512 bytes", high + big_endian(m, 512), b, e),
                 ("b above 512 bytes", m, high + big_endian(b, 512), e),
                 ("e above 512 bytes", m, b, high + big_endian(e, 512)),
                 ("e above 512 bytes, even m", m - 1, b % (m - 1), high + big_endian(e, 512)),
                 ("even m, b >= m", m - 1, m + 7, e),
                 ("513 bytes of m with a zero top byte", bytes(1) + big_endian(m, 512), b, e)]
        for name, modulus, base, exponent in cases:
            self.case(name, modulus, base, exponent)

    def counts(self, rng, bits):
        m = odd_modulus(rng, bits)
        job = self.case("%d-bit m and e" % bits, m, rng.randrange(m), rng.getrandbits(bits))
        if job is None:
            return
        kinds = job.long_counts
        self.log.append("  MODEXP %s %d bits: squarings %d (6 for R^2), table and b R %d, window "
                        "products %d, conversion %d; long %d, AUX %d, control %d" % (
                            self.build, bits, kinds.get("square", 0), kinds.get("plain", 0),
                            kinds.get("indexed", 0), kinds.get("one", 0), job.counts["LONG"],
                            job.counts["AUX"], job.counts["CONTROL"]))

    # Build F: one trace per class of N and effective length of e
    def trace_suite(self, rng):
        runs = 3 if self.quick else 6
        classes = [("N <= 16", (1, 2, 7, 16), 32), ("17 <= N <= 32", (17, 24, 32), 48),
                   ("N > 32", (33, 50, 64), 20)]
        for label, sizes, length in classes:
            reference = None
            same = 0
            for index in range(runs):
                bits = max(2, 64 * sizes[index % len(sizes)] - rng.randrange(64))
                m = odd_modulus(rng, bits)
                base = (rng.randrange(m), 0, 1, m - 1)[index % 4]
                exponent = (rng.getrandbits(8 * length), 0, (1 << (8 * length)) - 1)[index % 3]
                job = self.case("trace %s run %d" % (label, index), m, base,
                                big_endian(exponent, length), trace=True)
                if job is None:
                    continue
                if reference is None:
                    reference = job.trace
                    same += 1
                    continue
                where = first_difference(reference, job.trace)
                if where is None:
                    same += 1
                else:
                    self.check("CT MODEXP %s run %d" % (label, index), False,
                               "trace differs at step %d (address %s)" % (
                                   where, describe(job.trace, where)))
            self.check("CT MODEXP %s, Le = %d" % (label, length), same == runs,
                       "%d of %d runs matched" % (same, runs))
            self.log.append("  CT MODEXP %s, Le = %d: %d runs, %d micro-ops each, identical "
                            "traces: %s" % (label, length, runs, len(reference or []),
                                            same == runs))

        # An exponent of 520 bytes with leading zeros runs as one of 512 bytes
        m = odd_modulus(rng, 1024)
        traces = []
        for name, exponent in (("512", big_endian(rng.getrandbits(4096), 512)),
                               ("520", bytes(8) + big_endian(rng.getrandbits(4096), 512))):
            job = self.case("trace e of %s bytes" % name, m, rng.randrange(m), exponent,
                            trace=True)
            traces.append(job.trace if job else None)
        self.check("CT MODEXP e of 520 bytes with leading zeros as 512", None not in traces and
                   first_difference(traces[0], traces[1]) is None)


# Encodings of the long micro-op syntax, field by field, and forms the assembler must refuse
def long_syntax_checks():
    isa = isk_ucasm.Isa(isk_ucasm.read_defs(os.path.join(ROOT, "rtl", "isk_defs.vh")))
    d = isa.defs
    forms = [
        ("lbind r24, whole=1", "LBIND", {"SRCA": 24, "IMM": 1 << d["ISK_LI_WHOLE"]}),
        ("lmul v1, v3+idx0, v1", "LMUL", {"DST": 1, "SRCA": 3, "SRCB": 1,
                                          "XMODE": d["ISK_XMODE_IDX0"], "IMM": 0}),
        ("lmul v1, v2, one=1", "LMUL", {"DST": 1, "SRCA": 2, "IMM": 1 << d["ISK_LI_ONE"]}),
        ("lrmod v3", "LRMOD", {"DST": 3}),
        ("ldbl v1, v3", "LDBL", {"DST": 1, "SRCA": 3}),
        ("lcopy v1, v3", "LCOPY", {"DST": 1, "SRCA": 3}),
        ("lcmp v4, v0", "LCMP", {"SRCA": 4, "SRCB": 0}),
        ("lmvi v4, r8, check=1", "LMVI", {"DST": 4, "SRCA": 8, "IMM": 1 << d["ISK_LI_CHECK"]}),
        ("lmvo r0, v1", "LMVO", {"DST": 0, "SRCA": 1}),
        ("lchk r24, r0", "PRE", {"DST": 24, "SRCA": 0, "IMM": d["ISK_PR_LCHK"]}),
        ("lwin r16, win=3, first=1", "SCAL", {"SRCA": 16, "IMM": d["ISK_SC_LWIN"] | 3 << 5 |
                                              1 << d["ISK_SC_FIRST"]}),
        ("load r16, opnd=2, long=1, elen=1", "LOAD", {"DST": 16, "IMM": 2 | 1 << d["ISK_LD_LONG"] |
                                                      1 << d["ISK_LD_ELEN"]}),
        ("store r0, r24, long=1", "STORE", {"SRCA": 0, "SRCB": 24, "IMM": 1 << d["ISK_ST_LONG"]}),
        ("fail MODULUS", "FAIL", {"IMM": d["ISK_ST_MODULUS"]}),
    ]
    refused = ["lmvi v4, r9", "lmul.p v1, v1, v1", "lmul v1, v1, v3+idx0", "lcmp v4, r0",
               "load r16, opnd=2, elen=1", "fail LONG", "lwin r16, win=8", "lmvi v4+idx0, r8",
               "lmvo r8+idx0, v1", "store r0, long=1"]
    results = []

    def assemble(text):
        asm = isk_ucasm.Assembler(isa)
        asm.assemble([isk_ucasm.Line(text, "check")])
        return asm.words[0]

    for text, op, fields in forms:
        try:
            word = assemble(text)
        except isk_ucasm.AsmError as error:
            results.append((False, "syntax %s" % text, str(error)))
            continue
        got = {name: isk_ucsim.bits(word, d["ISK_UOP_" + name]) for name in fields}
        got_op = isk_ucsim.bits(word, d["ISK_UOP_OP"])
        results.append((got == fields and got_op == d["ISK_UOP_" + op], "syntax %s" % text,
                        "op %#x, fields %s" % (got_op, got)))
    for text in refused:
        try:
            assemble(text)
            results.append((False, "syntax refuses %s" % text, "assembled"))
        except isk_ucasm.AsmError:
            results.append((True, "syntax refuses %s" % text, ""))
    return results


# Curve forms: syntax, the entry table's form masks and the simulator's form machinery
P25519 = (1 << 255) - 19
N25519 = (1 << 252) + 27742317777372353535851937790883648493
P448 = (1 << 448) - (1 << 224) - 1
N448 = (1 << 446) - 13818066809895115352007386748515426880336692474882178609894547503885
P256 = (1 << 256) - (1 << 224) + (1 << 192) + (1 << 96) - 1
FORMS_BY_OPCODE = {
    "CTX_LOAD": "W|E|M|EDDSA", "VERIFY": "W", "KEY_CHECK": "W", "DECOMPRESS": "W",
    "FADD": "W|E|M|EDDSA", "FSUB": "W|E|M|EDDSA", "FMUL": "W|E|M|EDDSA", "FSQR": "W|E|M|EDDSA",
    "FINV": "W|E|M|EDDSA", "FEXP": "W|E|M|EDDSA", "PADD": "W|E", "PDBL": "W|E", "PCHECK": "W|E",
    "PMUL": "W|E|M", "PMUL2": "W|E", "SIGN": "W", "ECDH": "W", "KEYGEN": "W",
    "ED_VERIFY": "EDDSA", "MODEXP": "W|E|M|EDDSA",
}
FORM_PROGRAM_HEAD = """
start:
    load r0, opnd=3, kind=raw
    modchk.p r1, r0
    load r2, opnd=2, kind=raw
    modchk.n r3, r2
"""


def form_syntax_checks(isa):
    d = isa.defs
    le_load, exact, le_store = 1 << d["ISK_LD_LE"], 1 << d["ISK_LD_EXACT"], 1 << d["ISK_ST_LE"]
    forms = [
        ("load.p r4, opnd=0, le=1", "LOAD", {"DST": 4, "IMM": le_load}),
        ("load.n r4, opnd=1, part=lo, kind=sig, le=1, exact=1", "LOAD",
         {"DST": 4, "MSEL": 1, "IMM": 1 | 2 << 2 | 3 << 4 | le_load | exact}),
        ("load.p r4, opnd=2, kind=digest, le=1, exact=1", "LOAD",
         {"DST": 4, "IMM": 2 | 1 << 4 | le_load | exact}),
        ("store.p r4, elem=1, le=1", "STORE", {"SRCA": 4, "IMM": 1 | le_store}),
        ("formchk", "PRE", {"IMM": d["ISK_PR_FORMCHK"]}),
        ("hn r5", "PRE", {"DST": 5, "IMM": d["ISK_PR_HN"]}),
        ("hasse r5", "PRE", {"SRCA": 5, "IMM": d["ISK_PR_HASSE"]}),
        ("cld.p r6, field=SQRTM1_M", "CLD", {"DST": 6, "IMM": d["ISK_CF_SQRTM1_M"]}),
        ("cst.p r6, field=CURVE_TAG", "CST", {"SRCA": 6, "IMM": d["ISK_CF_CURVE_TAG"]}),
        ("fail FORM", "FAIL", {"IMM": d["ISK_ST_FORM"]}),
        ("fail MSG_CHANGED", "FAIL", {"IMM": d["ISK_ST_MSG_CHANGED"]}),
    ]
    for name in ("form_e", "form_m", "derive"):
        forms.append(("brx !%s, here" % name, "BRX", {
            "IMM": d["ISK_XCOND_" + name.upper()] << 16 | 1 << d["ISK_CI_NEG"]}))
    refused = ["load r16, opnd=2, long=1, le=1", "load r16, opnd=2, long=1, exact=1",
               "store r0, r24, long=1, le=1", "formchk r3", "hn", "hasse r5, r6",
               "fail LE"]
    results = []

    def assemble(text):
        asm = isk_ucasm.Assembler(isa)
        asm.assemble([isk_ucasm.Line("here: " + text, "check")])
        return asm.words[0]

    for text, op, fields in forms:
        try:
            word = assemble(text)
        except isk_ucasm.AsmError as error:
            results.append((False, "syntax %s" % text, str(error)))
            continue
        got = {name: isk_ucsim.bits(word, d["ISK_UOP_" + name]) if name != "MSEL" else
               word >> d["ISK_UOP_MSEL"] & 1 for name in fields}
        got_op = isk_ucsim.bits(word, d["ISK_UOP_OP"])
        results.append((got == fields and got_op == d["ISK_UOP_" + op], "syntax %s" % text,
                        "op %#x, fields %s" % (got_op, got)))
    for text in refused:
        try:
            assemble(text)
            results.append((False, "syntax refuses %s" % text, "assembled"))
        except isk_ucasm.AsmError:
            results.append((True, "syntax refuses %s" % text, ""))
    entries = [(".entry PADD, here, forms=W|e", 1 << d["ISK_FMASK_WEIER"] |
                1 << d["ISK_FMASK_EDWARDS"]),
               (".entry ED_VERIFY, here, forms=EDDSA", 1 << d["ISK_FMASK_EDDSA"]),
               (".entry SIGN, here, full, forms=W", 1 << d["ISK_FMASK_WEIER"]),
               (".entry FADD, here", (1 << d["ISK_FMASK_W"]) - 1)]
    for text, mask in entries:
        asm = isk_ucasm.Assembler(isa)
        try:
            asm.assemble([isk_ucasm.Line(text, "check"), isk_ucasm.Line("here: end", "check")])
            got = asm.entries[0][3]
        except isk_ucasm.AsmError as error:
            got = str(error)
        results.append((got == mask, "syntax %s" % text, "mask %s, expected %s" % (got, mask)))
    for text in (".entry PADD, here, forms=X", ".entry CTX_LOAD, here, forms=W",
                 ".entry MODEXP, here, forms=W|E|M", ".entry PADD, here, forms=W, forms=E",
                 ".entry PADD, here, full, full"):
        asm = isk_ucasm.Assembler(isa)
        try:
            asm.assemble([isk_ucasm.Line(text, "check"), isk_ucasm.Line("here: end", "check")])
            results.append((False, "syntax refuses %s" % text, "assembled"))
        except isk_ucasm.AsmError:
            results.append((True, "syntax refuses %s" % text, ""))
    return results


def entry_mask_checks(machine):
    d = machine.defs
    names = {"W": "ISK_FMASK_WEIER", "E": "ISK_FMASK_EDWARDS", "M": "ISK_FMASK_MONT",
             "EDDSA": "ISK_FMASK_EDDSA"}
    results = []
    for opcode, forms in sorted(FORMS_BY_OPCODE.items()):
        entry = machine.entries.get(d["ISK_OPC_" + opcode])
        if entry is None:
            if opcode != "ED_VERIFY":
                results.append((False, "entry form mask %s" % opcode, "no entry"))
            continue
        mask = sum(1 << d[names[form]] for form in forms.split("|"))
        results.append((entry[2] == mask, "entry form mask %s" % opcode,
                        "mask %s, expected %s" % (bin(entry[2]), bin(mask))))
    return results


class ScratchMachine(isk_ucsim.Machine):
    """A machine whose ROM holds one test program, entered by every opcode given."""

    def __init__(self, isa, text):
        isk_ucsim.Machine.__init__(self)
        asm = isk_ucasm.Assembler(isa)
        lines = [isk_ucasm.Line(line, "scratch") for line in text.split("\n") if line.strip()]
        asm.assemble(isk_ucasm.Preprocessor().run(lines))
        self.rom = dict(enumerate(asm.words))
        self.entries = {isa.opcodes[name]: (asm.labels[label], full, forms)
                        for name, label, full, forms, _ in asm.entries}


def le(value, length):
    return value.to_bytes(length, "little")


def form_program_checks(isa):
    d = isa.defs
    results = []
    status_names = {v: k for k, v in isk_ucasm.status_codes(d).items()}

    def check(name, good, detail=""):
        results.append((bool(good), name, detail))

    def run(machine, opcode, context, operands, name, flags=0, cofactor=0):
        try:
            status, job = machine.run(d["ISK_OPC_" + opcode], context, operands, flags=flags,
                                      cofactor=cofactor)
        except isk_ucsim.MicrocodeError as error:
            check(name, False, "microcode error: %s" % error)
            return None, None
        return status_names.get(status, str(status)), job

    def expect(machine, opcode, context, operands, name, want, result=None, length=None,
               flags=0, cofactor=0, count=1):
        got, job = run(machine, opcode, context, operands, name, flags, cofactor)
        if got is None:
            return None
        if got != want:
            check(name, False, "status %s, expected %s" % (got, want))
            return job
        if result is not None:
            data = isk_ucsim.result_bytes(job, count, length)
            check(name, data == result, "result %s, expected %s" % (data.hex(), result.hex()))
        else:
            check(name, True)
        return job

    def moduli(p, n):
        return [b"", b"", n.to_bytes(80, "big"), p.to_bytes(80, "big")]

    # Little-endian loads and stores
    loads = ScratchMachine(isa, """
.entry FADD, le_elem
.entry FSUB, le_halves
.entry FMUL, le_digest
.entry FSQR, be_halves
""" + FORM_PROGRAM_HEAD.replace("start:", "le_elem:") + """
    load.p r4, opnd=0, le=1
    store.p r4, elem=0, le=1
    store.p r4, elem=1
    end
le_halves:
    load r0, opnd=3, kind=raw
    modchk.p r1, r0
    load r2, opnd=2, kind=raw
    modchk.n r3, r2
    load.p r4, opnd=1, part=hi, le=1, exact=1
    load.n r5, opnd=1, part=lo, kind=sig, le=1, exact=1
    store.p r4, elem=0
    store.p r5, elem=1
    end
le_digest:
    load r0, opnd=3, kind=raw
    modchk.p r1, r0
    load r2, opnd=2, kind=raw
    modchk.n r3, r2
    load.p r4, opnd=1, kind=digest, le=1, exact=1
    end
be_halves:
    load r0, opnd=3, kind=raw
    modchk.p r1, r0
    load r2, opnd=2, kind=raw
    modchk.n r3, r2
    load.p r4, opnd=1, part=hi, exact=1
    store.p r4, elem=0
    end
""")
    rng = random.Random("forms")
    context = isk_ucsim.Context()
    base = moduli(P25519, N25519)
    x = rng.randrange(P25519)
    expect(loads, "FADD", context, [le(x, 32)] + base[1:], "LE element load and store", "OK",
           le(x, 32) + x.to_bytes(32, "big"), 32, count=2)
    expect(loads, "FADD", context, [le(x, 32) + b"\0" * 9] + base[1:],
           "LE element with zero bytes at the end", "OK", le(x, 32) + x.to_bytes(32, "big"), 32,
           count=2)
    expect(loads, "FADD", context, [le(x, 32) + b"\0\1"] + base[1:],
           "LE element with a nonzero byte beyond the word count", "RANGE")
    big = (1 << 256) - 1
    job = expect(loads, "FADD", context, [le(big, 32)] + base[1:],
                 "LE element load keeps a value not below p", "OK")
    hi, lo = rng.randrange(P25519), rng.randrange(N25519)
    expect(loads, "FSUB", context, [b"", le(hi, 32) + le(lo, 32)] + base[2:],
           "LE halves: hi is the first half, lo the second", "OK",
           hi.to_bytes(32, "big") + lo.to_bytes(32, "big"), 32, count=2)
    for size in (62, 63, 65, 66):
        expect(loads, "FSUB", context, [b"", bytes(size)] + base[2:],
               "LE halves of %d bytes under exact" % size, "RANGE")
    expect(loads, "FSQR", context, [b"", hi.to_bytes(32, "big") + lo.to_bytes(32, "big")] +
           base[2:], "BE halves under exact", "OK", hi.to_bytes(32, "big"), 32)
    expect(loads, "FSQR", context, [b"", bytes(66)] + base[2:], "BE halves of 66 bytes under exact",
           "RANGE")
    digest = bytes(rng.randrange(256) for _ in range(64))
    job = expect(loads, "FMUL", context, [b"", digest] + base[2:], "LE digest of 64 bytes", "OK")
    if job is not None:
        value = job.regs[4][0] if job.regs[4] else None
        check("LE digest loads whole into one register", value == int.from_bytes(digest, "little"),
              "got %s" % value)
    for size in (32, 63, 65):
        expect(loads, "FMUL", context, [b"", bytes(size)] + base[2:],
               "LE digest of %d bytes under exact" % size, "RANGE")

    # Form check, h n and the Hasse check
    checks = ScratchMachine(isa, """
.entry CTX_LOAD, start
.entry FADD, product
""" + FORM_PROGRAM_HEAD + """
    formchk
    brx !form_m, done
    hn r4
    hasse r4
done:
    end
product:
    load r0, opnd=3, kind=raw
    modchk.p r1, r0
    load r2, opnd=2, kind=raw
    modchk.n r3, r2
    hn r4
    end
""")
    n256 = 0xffffffff00000000ffffffffffffffffbce6faada7179e84f3b9cac2fc632551
    form_shift = d["ISK_DFLAG_FORM"][1]
    cases = [
        ("W ignores h", P256, n256, 0, 0, "OK"),
        ("W with h", P256, n256, 0, 9, "OK"),
        ("E curve25519 h 8", P25519, N25519, 1, 8, "OK"),
        ("E h 0", P25519, N25519, 1, 0, "CTX_PARAM"),
        ("E p = 3 mod 4", P256, n256, 1, 1, "CTX_PARAM"),
        ("M curve25519 h 8", P25519, N25519, 2, 8, "OK"),
        ("M curve448 h 4", P448, N448, 2, 4, "OK"),
        ("M h 0", P25519, N25519, 2, 0, "CTX_PARAM"),
        ("M curve25519 h 4", P25519, N25519, 2, 4, "CTX_PARAM"),
        ("M curve25519 h 9", P25519, N25519, 2, 9, "CTX_PARAM"),
        ("M curve448 h 2", P448, N448, 2, 2, "CTX_PARAM"),
        ("M n of 200 bits", P256, (1 << 199) + 1, 2, 255, "CTX_PARAM"),
        ("FORM 3", P256, n256, 3, 1, "CTX_PARAM"),
    ]
    for name, p, n, form, h, want in cases:
        expect(checks, "CTX_LOAD", isk_ucsim.Context(), moduli(p, n),
               "formchk, hn, hasse: %s" % name, want, flags=form << form_shift, cofactor=h)
    rng = random.Random("hasse")
    for count in range(20):
        # Draw h n within a few sqrt(p) of p + 1, so that both sides of the bound occur
        p = P25519 if count % 2 else P448
        h = (8, 4)[count % 2 == 0]
        root = 1 << (p.bit_length() // 2)
        n = (p + 1 + rng.randrange(-3 * root, 3 * root)) // h | 1
        fine = (p + 1 - h * n) ** 2 <= 4 * p and n * n > 16 * p
        expect(checks, "CTX_LOAD", isk_ucsim.Context(), moduli(p, n),
               "hasse near the bound %d" % count, "OK" if fine else "CTX_PARAM",
               flags=2 << form_shift, cofactor=h)
    for h in (1, 8, 255):
        for p, n in ((P25519, N25519), (P448, N448), (P256, n256)):
            job = expect(checks, "FADD", isk_ucsim.Context(), moduli(p, n),
                         "hn h %d n of %d bits" % (h, n.bit_length()), "OK", cofactor=h)
            if job is not None:
                got = job.regs[4][0]
                check("hn value h %d n of %d bits" % (h, n.bit_length()), got == h * n,
                      "got %s" % got)

    # Branches on form and DERIVE, FORM at job start and the EdDSA context
    branches = ScratchMachine(isa, """
.entry CTX_LOAD, start
.entry FADD, branch
.entry PADD, branch, forms=W|E
.entry PMUL, branch, forms=W|E|M
.entry VERIFY, branch, forms=W
.entry ED_VERIFY, branch, forms=EDDSA
.entry MODEXP, branch
""" + FORM_PROGRAM_HEAD + """
    end
branch:
    brx form_e, edwards
    brx form_m, montgomery
    brx derive, derive
    end
edwards:
    fail NOT_SQUARE
montgomery:
    fail INFINITY
derive:
    fail KEY_EMPTY
""")
    derive = 1 << d["ISK_DFLAG_DERIVE"]
    contexts = {}
    for label, p, n, form, h in (("W", P256, n256, 0, 0), ("E EdDSA", P25519, N25519, 1, 8),
                                 ("E", P448, N448, 1, 4), ("M", P25519, N25519, 2, 8)):
        context = isk_ucsim.Context()
        got, job = run(branches, "CTX_LOAD", context, moduli(p, n), "CTX_LOAD %s" % label,
                       form << form_shift, h)
        check("CTX_LOAD %s" % label, got == "OK", "status %s" % got)
        check("CTX_LOAD %s sets the form" % label, context.form == form, str(context.form))
        check("CTX_LOAD %s EdDSA bit" % label, context.eddsa == (label == "E EdDSA"),
              str(context.eddsa))
        contexts[label] = context
    branch_status = {"W": "OK", "E EdDSA": "NOT_SQUARE", "E": "NOT_SQUARE", "M": "INFINITY"}
    allowed = {"FADD": ("W", "E EdDSA", "E", "M"), "PADD": ("W", "E EdDSA", "E"),
               "PMUL": ("W", "E EdDSA", "E", "M"), "VERIFY": ("W",), "ED_VERIFY": ("E EdDSA",),
               "MODEXP": ("W", "E EdDSA", "E", "M")}
    for opcode, labels in sorted(allowed.items()):
        for label, context in sorted(contexts.items()):
            want = branch_status[label] if label in labels else "FORM"
            if opcode == "MODEXP":
                # MODEXP uses no context, so its job has form W
                want = "OK"
            expect(branches, opcode, context, [], "%s on a %s context" % (opcode, label), want)
    expect(branches, "FADD", contexts["W"], [], "DERIVE branch", "KEY_EMPTY", flags=derive)
    expect(branches, "CTX_LOAD", isk_ucsim.Context(), moduli(P25519, N25519),
           "CTX_LOAD takes its form from the descriptor", "OK", flags=2 << form_shift, cofactor=8)
    failed = isk_ucsim.Context(form=None)
    expect(branches, "FADD", failed, [], "job on a context whose load failed", "CTX_INVALID")
    return results


def run_modexp(rom, entry, quick, seed, full):
    build = "F" if full else "V"
    machine = isk_ucsim.Machine(rom, entry, full=full)
    runner = ModexpRunner(machine, quick, build)
    rng = random.Random("%d MODEXP %s" % (seed, build))
    name = "MODEXP (%s)" % build
    progress(name, runner, "started")
    runner.word_counts(rng)
    progress(name, runner, "word counts done")
    runner.statuses(rng)
    runner.piece_boundaries(rng)
    for bits in (64, 1024, 1025) if quick else (2, 64, 65, 1024, 1025, 2048, 4095):
        runner.special_values(rng, bits)
    progress(name, runner, "special values and statuses done")
    for bits in (1024, 2048) if quick else (1024, 2048, 4096):
        runner.counts(rng, bits)
    progress(name, runner, "full-length exponents done")
    if full:
        runner.trace_suite(rng)
        progress(name, runner, "constant-time check done")
    return name, runner.passed, runner.failed, runner.log, None


def first_difference(one, two):
    for index, (first, second) in enumerate(zip(one, two)):
        if first != second:
            return index
    if len(one) != len(two):
        return min(len(one), len(two))
    return None


def describe(trace, index):
    return trace[index][0] if index < len(trace) else "end"


def run_full_curve(name, rom, entry, quick, seed):
    machine = isk_ucsim.Machine(rom, entry, full=True)
    runner = FullRunner(machine, quick)
    rng = random.Random("%d F %s" % (seed, name))
    counts = {}
    try:
        curve = openssl_curve(name)
    except (subprocess.CalledProcessError, KeyError, FileNotFoundError) as error:
        runner.check("curve %s from openssl" % name, False, str(error))
        return runner, counts
    context = runner.context_load(curve)
    if context is None:
        return runner, counts
    for opcode, suite in (("SIGN", runner.sign_suite), ("ECDH", runner.ecdh_suite),
                          ("KEYGEN", runner.keygen_suite)):
        outcome = suite(curve, context, rng)
        job = outcome[0] if isinstance(outcome, tuple) else outcome
        if job is not None:
            counts[opcode] = job.counts
        progress(name, runner, "%s done" % opcode)
    runner.constant_time(curve, context, rng, 3 if quick else 20)
    runner.redraw_trace(curve, context, rng)
    progress(name, runner, "constant-time check done")
    if name == "prime256v1":
        runner.ecdh_subgroup_suite(curve, rng)
        progress(name, runner, "ECDH on curves of order p + 1 done")
    if name in KNOWN_ORDER_CURVES:
        runner.sign_order_suite(curve, rng)
        progress(name, runner, "SIGN with p > 2n done")
    return runner, counts


def square_root(value, p):
    # Tonelli-Shanks, None when value is not a square
    value %= p
    if value == 0:
        return 0
    if pow(value, (p - 1) // 2, p) != 1:
        return None
    if p % 4 == 3:
        return pow(value, (p + 1) // 4, p)
    odd, twos = p - 1, 0
    while odd % 2 == 0:
        odd //= 2
        twos += 1
    z = 2
    while pow(z, (p - 1) // 2, p) != p - 1:
        z += 1
    c, root, t, m = pow(z, odd, p), pow(value, (odd + 1) // 2, p), pow(value, odd, p), twos
    while t != 1:
        i, t2 = 0, t
        while t2 != 1:
            t2 = t2 * t2 % p
            i += 1
        b = pow(c, 1 << (m - i - 1), p)
        root, c, t, m = root * b % p, b * b % p, t * b * b % p, i
    return root


def random_point(curve, rng):
    while True:
        x = rng.randrange(curve.p)
        y = square_root(x * x * x + curve.a * x + curve.b, curve.p)
        if y:
            return (x, y if rng.randrange(2) else curve.p - y)


def progress(name, runner, what):
    print("curve %s: %s, %d passed, %d failed so far" % (name, what, runner.passed, runner.failed))
    sys.stdout.flush()


def run_curve(job):
    name, rom, entry, quick, seed, full = job
    if test_montgomery.owns(name):
        return test_montgomery.run(job)
    if test_edwards.owns(name):
        return test_edwards.run(job)
    if name == "MODEXP":
        return run_modexp(rom, entry, quick, seed, full)
    if full:
        runner, counts = run_full_curve(name, rom, entry, quick, seed)
        return name + " (F)", runner.passed, runner.failed, runner.log, counts
    machine = isk_ucsim.Machine(rom, entry)
    runner = Runner(machine, quick)
    rng = random.Random("%d %s" % (seed, name))
    counts = None
    try:
        curve = openssl_curve(name)
    except (subprocess.CalledProcessError, KeyError, FileNotFoundError) as error:
        runner.check("curve %s from openssl" % name, False, str(error))
        return name, runner.passed, runner.failed, runner.log, counts
    progress(name, runner, "started")
    context = runner.context_load(curve)
    if context is not None:
        runner.context_rejects(curve)
        runner.context_order_bound(curve)
        progress(name, runner, "context load done")
        job_done = runner.verify_suite(curve, context, rng)
        if job_done is not None:
            counts = job_done.counts
        runner.verify_wrap_valid(curve, context, rng)
        progress(name, runner, "verification done")
        runner.field_suite(curve, context, rng)
        progress(name, runner, "field commands done")
        runner.point_suite(curve, context, rng)
        progress(name, runner, "point commands done")
        runner.even_order_suite(curve, rng)
        progress(name, runner, "points of order 2 done")
        if name == "prime256v1":
            runner.verify_order_suite(curve, rng)
            progress(name, runner, "verification on curves of order p + 1 done")
    return name, runner.passed, runner.failed, runner.log, counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rom", default=os.path.join(ROOT, "rtl", "isk_ucode_rom.v"))
    parser.add_argument("--entry", default=os.path.join(ROOT, "rtl", "isk_ucode_entry.v"))
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--curves", default=",".join(CURVES),
                        help="comma-separated OpenSSL curve names for the build-V programs")
    parser.add_argument("--curves-f", default=None,
                        help="comma-separated OpenSSL curve names for SIGN, ECDH and KEYGEN")
    parser.add_argument("--curves-m", default=None,
                        help="comma-separated M curves, curve25519, curve448 or random")
    parser.add_argument("--curves-e", default=None,
                        help="comma-separated E curves of dv/tests/cases/curves_em.txt")
    parser.add_argument("--no-modexp", dest="modexp", action="store_false",
                        help="leave out the MODEXP checks")
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    args = parser.parse_args()
    machine = isk_ucsim.Machine(args.rom, args.entry)
    passed = failed = 0
    counts = {}
    full_counts = {}
    if args.curves_f is None:
        args.curves_f = ",".join(CURVES_F_QUICK if args.quick else CURVES_F)
    jobs = [("MODEXP", args.rom, args.entry, args.quick, args.seed, full)
            for full in (True, False) if args.modexp]
    jobs += [(name, args.rom, args.entry, args.quick, args.seed, True)
             for name in args.curves_f.split(",") if name]
    jobs += test_montgomery.jobs(args.rom, args.entry, args.quick, args.seed, args.curves_m)
    jobs += test_edwards.jobs(args.rom, args.entry, args.quick, args.seed, args.curves_e)
    jobs += [(name, args.rom, args.entry, args.quick, args.seed, False)
             for name in args.curves.split(",") if name]
    with multiprocessing.Pool(args.jobs) as pool:
        for name, good, bad, log, count in pool.imap_unordered(run_curve, jobs):
            print("curve %s: %d passed, %d failed" % (name, good, bad))
            for line in log:
                print(line)
            sys.stdout.flush()
            passed += good
            failed += bad
            if count and name.endswith("(F)"):
                full_counts[name[:-4]] = count
            elif count:
                counts[name] = count
    for name, count in counts.items():
        print("VERIFY %s: MMUL %d, ALU %d, AUX %d, control %d" % (
            name, count["MMUL"], count["ALU"], count["AUX"], count["CONTROL"]))
    for name in sorted(full_counts):
        for opcode, count in sorted(full_counts[name].items()):
            print("%s %s: MMUL %d, ALU %d, AUX %d, control %d" % (
                opcode, name, count["MMUL"], count["ALU"], count["AUX"], count["CONTROL"]))
    for opcode in ("SIGN", "ECDH", "KEYGEN"):
        try:
            status = machine.run(machine.defs["ISK_OPC_" + opcode], isk_ucsim.Context(), [])[0]
        except isk_ucsim.MicrocodeError as error:
            status = "microcode error: %s" % error
        if status == machine.defs["ISK_ST_BAD_OPCODE"]:
            passed += 1
            print("PASS %s is BAD_OPCODE in build V" % opcode)
        else:
            failed += 1
            print("FAIL %s is not BAD_OPCODE in build V (%s)" % (opcode, status))
    isa = isk_ucasm.Isa(isk_ucasm.read_defs(os.path.join(ROOT, "rtl", "isk_defs.vh")))
    checks = long_syntax_checks() + form_syntax_checks(isa) + entry_mask_checks(machine)
    checks += form_program_checks(isa)
    for good, name, detail in checks:
        passed += int(good)
        failed += int(not good)
        print("PASS %s" % name if good else "FAIL %s %s" % (name, detail))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
