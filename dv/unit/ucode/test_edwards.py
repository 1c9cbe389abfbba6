#!/usr/bin/env python3
# Edwards-form microcode checks

import hashlib
import os
import random
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import isk_ucsim  # noqa: E402

VECTORS = os.path.join(ROOT, "dv", "tests", "cases", "ed25519_rfc8032.txt")
CURVE_FILE = os.path.join(ROOT, "dv", "tests", "cases", "curves_em.txt")
SPKI_PREFIX = bytes.fromhex("302a300506032b6570032100")
JOB = "EDWARDS"
CURVES = ["edwards25519", "e256", "e255", "e255b", "e255q", "e224", "e192"]
CURVES_QUICK = ["edwards25519", "e255", "e255q", "e192"]


def sqrt_mod(value, p):
    """A square root mod a prime p = 1 mod 4 by Tonelli and Shanks, or None."""
    value %= p
    if value == 0:
        return 0
    if pow(value, (p - 1) // 2, p) != 1:
        return None
    q, s = p - 1, 0
    while q % 2 == 0:
        q, s = q // 2, s + 1
    z = 2
    while pow(z, (p - 1) // 2, p) != p - 1:
        z += 1
    m, c, t, r = s, pow(z, q, p), pow(value, q, p), pow(value, (q + 1) // 2, p)
    while t != 1:
        i, t2 = 0, t
        while t2 != 1:
            t2, i = t2 * t2 % p, i + 1
        b = pow(c, 1 << (m - i - 1), p)
        m, c, t, r = i, b * b % p, t * b * b % p, r * b % p
    return r


# Affine reference of -x^2 + y^2 = 1 + d x^2 y^2
class Edwards:
    def __init__(self, name, p, d, g, n, h):
        self.name, self.p, self.d, self.g, self.n, self.h = name, p, d % p, g, n, h
        self.size = (p.bit_length() + 7) // 8
        self.nsize = (n.bit_length() + 7) // 8

    def on_curve(self, point):
        x, y = point
        p = self.p
        return (-x * x + y * y - 1 - self.d * x * x * y * y) % p == 0

    def add(self, one, two):
        p = self.p
        (x1, y1), (x2, y2) = one, two
        t = self.d * x1 * x2 * y1 * y2 % p
        x = (x1 * y2 + y1 * x2) * pow(1 + t, -1, p) % p
        y = (y1 * y2 + x1 * x2) * pow(1 - t, -1, p) % p
        return (x, y)

    def neg(self, point):
        return ((-point[0]) % self.p, point[1])

    def mul(self, k, point):
        result = (0, 1)
        while k:
            if k & 1:
                result = self.add(result, point)
            point = self.add(point, point)
            k >>= 1
        return result

    def x_for(self, y):
        p = self.p
        return sqrt_mod((y * y - 1) * pow(self.d * y * y + 1, -1, p), p)

    def random_point(self, rng):
        while True:
            y = rng.randrange(self.p)
            x = self.x_for(y)
            if x is not None:
                return ((x if rng.randrange(2) else -x) % self.p, y)

    def elem(self, value, size=None):
        return value.to_bytes(size or self.size, "big")

    def point_bytes(self, point):
        return self.elem(point[0]) + self.elem(point[1])

    def encode(self, point):
        return (point[1] | (point[0] & 1) << 255).to_bytes(32, "little")

    def eddsa(self):
        return self.p.bit_length() == 255 and self.p % 8 == 5

    def order_of(self, point):
        order, probe = 1, point
        while probe != (0, 1):
            probe, order = self.add(probe, point), order + 1
        return order

    def decode(self, data):
        """RFC 8032 section 5.1.3 with OpenSSL's departures, or None."""
        value = int.from_bytes(data, "little")
        y, sign = (value & ((1 << 255) - 1)) % self.p, value >> 255
        x = self.x_for(y)
        if x is None:
            return None
        if x & 1 != sign:
            x = (-x) % self.p
        return (x, y)


def edwards25519():
    p = (1 << 255) - 19
    d = -121665 * pow(121666, -1, p) % p
    n = (1 << 252) + 27742317777372353535851937790883648493
    curve = Edwards("edwards25519", p, d, None, n, 8)
    y = 4 * pow(5, -1, p) % p
    x = curve.x_for(y)
    curve.g = (x if x % 2 == 0 else p - x, y)
    return curve


def file_curves():
    """The E curves of CURVE_FILE by name."""
    curves = {}
    for line in open(CURVE_FILE):
        words = line.split()
        if not words or words[0].startswith("#") or words[1] != "E":
            continue
        p, d, gx, gy, n = (int(word, 16) for word in words[2:7])
        curves[words[0]] = Edwards(words[0], p, d, (gx, gy), n, int(words[7]))
    return curves


def reference_verdict(curve, public, signature, digest):
    """ED_VERIFY's status from the affine law and RFC 8032's encoding."""
    s = int.from_bytes(signature[32:], "little")
    if s >= curve.n:
        return "SIG_INVALID"
    a = curve.decode(public)
    if a is None:
        return "NOT_ON_CURVE"
    k = int.from_bytes(digest, "little") % curve.n
    point = curve.add(curve.mul(s, curve.g), curve.neg(curve.mul(k, a)))
    return "OK" if curve.encode(point) == signature[:32] else "SIG_INVALID"


# Ed25519 signing and OpenSSL's verdict
def clamp_scalar(secret):
    digest = hashlib.sha512(secret).digest()
    a = int.from_bytes(digest[:32], "little")
    a &= (1 << 254) - 8
    a |= 1 << 254
    return a, digest[32:]


def public_key(curve, secret):
    return curve.encode(curve.mul(clamp_scalar(secret)[0], curve.g))


def openssl_verify(public, message, signature, folder):
    """OpenSSL's Ed25519 verdict for any 32-byte A and 64-byte signature."""
    key = os.path.join(folder, "pub.der")
    data = os.path.join(folder, "msg.bin")
    sig = os.path.join(folder, "sig.bin")
    with open(key, "wb") as handle:
        handle.write(SPKI_PREFIX + public)
    with open(data, "wb") as handle:
        handle.write(message)
    with open(sig, "wb") as handle:
        handle.write(signature)
    result = subprocess.run(["openssl", "dgst", "-verify", key, "-keyform", "DER", "-signature",
                             sig, data], capture_output=True, text=True)
    if result.returncode == 0 and "Verified OK" in result.stdout:
        return True
    if result.returncode == 1 and "Verification failure" in result.stdout + result.stderr:
        return False
    raise RuntimeError("openssl dgst: %s" % (result.stdout + result.stderr))


def openssl_signature(folder, message):
    """A fresh OpenSSL key, its public key and its signature of message."""
    key = os.path.join(folder, "key.pem")
    data = os.path.join(folder, "msg.bin")
    sig = os.path.join(folder, "sig.bin")
    subprocess.run(["openssl", "genpkey", "-algorithm", "ed25519", "-out", key], check=True,
                   capture_output=True)
    with open(data, "wb") as handle:
        handle.write(message)
    subprocess.run(["openssl", "dgst", "-sign", key, "-out", sig, data], check=True,
                   capture_output=True)
    der = subprocess.run(["openssl", "pkey", "-in", key, "-pubout", "-outform", "DER"],
                         check=True, capture_output=True).stdout
    return der[-32:], open(sig, "rb").read()


class EdwardsRunner:
    def __init__(self, machine, quick):
        self.machine = machine
        self.quick = quick
        self.d = machine.defs
        self.passed = 0
        self.failed = 0
        self.log = []
        self.counts = {}
        self.compared = 0
        self.disagreements = []

    def check(self, name, good, detail=""):
        if good:
            self.passed += 1
            self.log.append("PASS %s" % name)
        else:
            self.failed += 1
            self.log.append("FAIL %s %s" % (name, detail))

    def run(self, name, opcode, context, operands, flags=0, cofactor=0):
        try:
            status, job = self.machine.run(self.d["ISK_OPC_" + opcode], context, operands,
                                           flags, cofactor=cofactor)
        except isk_ucsim.MicrocodeError as error:
            self.check(name, False, "microcode error: %s" % error)
            return None, None
        return self.machine.status_names.get(status, str(status)), job

    def expect(self, name, opcode, context, operands, status, result=None):
        got, job = self.run(name, opcode, context, operands)
        if got is None:
            return None
        if got != status:
            self.check(name, False, "status %s, expected %s" % (got, status))
            return job
        if result is not None:
            try:
                data = isk_ucsim.result_bytes(job, 2, len(result) // 2)
            except isk_ucsim.MicrocodeError as error:
                self.check(name, False, str(error))
                return job
            self.check(name, data == result, "result %s, expected %s" % (data.hex(), result.hex()))
        else:
            self.check(name, True)
        return job

    # Context load
    def load_operands(self, curve, d=None, g=None, n=None, p=None):
        p = curve.p if p is None else p
        g = curve.g if g is None else g
        return [p.to_bytes(curve.size, "big"), curve.elem(curve.d if d is None else d),
                curve.elem(g[0]) + curve.elem(g[1]),
                (curve.n if n is None else n).to_bytes(curve.nsize, "big")]

    def context_load(self, curve):
        context = isk_ucsim.Context()
        flags = self.d["ISK_FORM_EDWARDS"] << 2
        got, job = self.run("CTX_LOAD %s" % curve.name, "CTX_LOAD", context,
                            self.load_operands(curve), flags, curve.h)
        if got != "OK":
            self.check("CTX_LOAD %s" % curve.name, False, "status %s" % got)
            return None
        p = curve.p
        rp = 1 << (64 * ((p.bit_length() + 63) // 64))
        expected = {"D_M": curve.d * rp % p, "D2_M": 2 * curve.d * rp % p,
                    "GX_M": curve.g[0] * rp % p, "GY_M": curve.g[1] * rp % p}
        if p % 8 == 5:
            expected["SQRTM1_M"] = pow(2, (p - 1) // 4, p) * rp % p
        else:
            expected["SQRTM1_M"] = None
        for field, value in expected.items():
            got_value = context.fields.get(self.d["ISK_CF_" + field])
            self.check("CTX_LOAD %s %s" % (curve.name, field), got_value == value,
                       "got %s" % got_value)
        self.check("CTX_LOAD %s EdDSA context" % curve.name,
                   context.eddsa == curve.eddsa())
        point, twice, good = curve.g, curve.add(curve.g, curve.g), True
        for k in range(16):
            base = self.d["ISK_CF_TAB"] + 2 * k
            if context.fields.get(base) != point[0] * rp % p or \
                    context.fields.get(base + 1) != point[1] * rp % p:
                good = False
            point = curve.add(point, twice)
        self.check("CTX_LOAD %s table" % curve.name, good)
        self.counts["CTX_LOAD %s" % curve.name] = dict(job.counts, chain=job.chain)
        return context

    def context_rejects(self, curve, rng):
        p = curve.p
        flags = self.d["ISK_FORM_EDWARDS"] << 2

        # A point on the curve with d = 4, a square
        square = Edwards("square d", p, 4, None, curve.n, curve.h)
        square_g = square.random_point(rng)
        cases = [
            ("p = 3 mod 4", self.load_operands(curve, p=p - 2), curve.h, flags),
            ("h = 0", self.load_operands(curve), 0, flags),
            ("FORM = 3", self.load_operands(curve), curve.h, 3 << 2),
            ("d = p", self.load_operands(curve, d=p), curve.h, flags),
            ("d = 0", self.load_operands(curve, d=0), curve.h, flags),
            ("d = -1", self.load_operands(curve, d=p - 1), curve.h, flags),
            ("d a square", self.load_operands(curve, d=4, g=square_g), curve.h, flags),
            ("Gx = p", self.load_operands(curve, g=(p, curve.g[1])), curve.h, flags),
            ("Gy = p", self.load_operands(curve, g=(curve.g[0], p)), curve.h, flags),
            ("G off the curve", self.load_operands(curve, g=(curve.g[0], curve.g[1] ^ 1)),
             curve.h, flags),
            ("n G not neutral", self.load_operands(curve, n=curve.n + 2), curve.h, flags),
        ]
        for name, operands, cofactor, form_flags in cases:
            context = isk_ucsim.Context()
            label = "CTX_LOAD %s rejects %s" % (curve.name, name)
            got, _ = self.run(label, "CTX_LOAD", context, operands, form_flags, cofactor)
            if got is not None:
                self.check(label, got == "CTX_PARAM" and context.form is None,
                           "status %s" % got)

    # Raw commands
    def small_order_points(self, curve, rng):
        """A point of each order that divides h: 1, 2, 4 and, for h = 8, 8."""
        points = {1: (0, 1), 2: (0, curve.p - 1)}
        while curve.h not in points:
            torsion = curve.mul(curve.n, curve.random_point(rng))
            points.setdefault(curve.order_of(torsion), torsion)
        order = curve.h
        while order > 2:
            points.setdefault(order // 2, curve.add(points[order], points[order]))
            order //= 2
        return points

    def point_suite(self, curve, context, rng):
        name = curve.name
        small = self.small_order_points(curve, rng)
        neutral = (0, 1)
        points = [curve.random_point(rng) for _ in range(2 if self.quick else 5)]
        points.append(curve.mul(rng.randrange(1, curve.n), curve.g))
        bad = (points[0][0], (points[0][1] + 1) % curve.p)
        pb = curve.point_bytes

        for k, point in enumerate(points):
            self.expect("PCHECK %s point %d" % (name, k), "PCHECK", context, [pb(point)], "OK")
        for order, point in sorted(small.items()):
            self.expect("PCHECK %s order %d" % (name, order), "PCHECK", context, [pb(point)], "OK")
        self.expect("PCHECK %s off the curve" % name, "PCHECK", context, [pb(bad)],
                    "NOT_ON_CURVE")
        self.expect("PCHECK %s x = p" % name, "PCHECK", context,
                    [curve.elem(curve.p) + curve.elem(points[0][1])], "RANGE")
        self.expect("PCHECK %s odd length" % name, "PCHECK", context, [pb(points[0]) + b"\0"],
                    "RANGE")

        for k, point in enumerate(points):
            self.expect("PDBL %s point %d" % (name, k), "PDBL", context, [pb(point)], "OK",
                        pb(curve.add(point, point)))
        for order, point in sorted(small.items()):
            self.expect("PDBL %s order %d" % (name, order), "PDBL", context, [pb(point)], "OK",
                        pb(curve.add(point, point)))
        self.expect("PDBL %s off the curve" % name, "PDBL", context, [pb(bad)], "NOT_ON_CURVE")

        pairs = [(points[0], points[1]), (points[0], points[0]), (points[0], curve.neg(points[0])),
                 (neutral, points[1]), (points[1], neutral), (neutral, neutral),
                 (small[curve.h], small[curve.h // 2]), (small[2], points[0])]
        for k, (one, two) in enumerate(pairs):
            self.expect("PADD %s pair %d" % (name, k), "PADD", context, [pb(one), pb(two)], "OK",
                        pb(curve.add(one, two)))
        self.expect("PADD %s Q off the curve" % name, "PADD", context, [pb(points[0]), pb(bad)],
                    "NOT_ON_CURVE")
        self.expect("PADD %s Py = p" % name, "PADD", context,
                    [curve.elem(points[0][0]) + curve.elem(curve.p), pb(points[1])], "RANGE")

        n = curve.n
        scalars = [rng.randrange(n) for _ in range(1 if self.quick else 3)] + [0, 1, 2, n - 1]
        for k, scalar in enumerate(scalars):
            point = points[k % len(points)]
            job = self.expect("PMUL %s k %d" % (name, k), "PMUL", context,
                              [pb(point), scalar.to_bytes(curve.nsize, "big")], "OK",
                              pb(curve.mul(scalar, point)))
            if job is not None and k == 0:
                self.counts["PMUL %s" % name] = dict(job.counts, chain=job.chain)
        for order, point in sorted(small.items()):
            scalar = rng.randrange(n)
            self.expect("PMUL %s order %d" % (name, order), "PMUL", context,
                        [pb(point), scalar.to_bytes(curve.nsize, "big")], "OK",
                        pb(curve.mul(scalar, point)))
        self.expect("PMUL %s k = n" % name, "PMUL", context,
                    [pb(points[0]), n.to_bytes(curve.nsize, "big")], "RANGE")
        self.expect("PMUL %s off the curve" % name, "PMUL", context,
                    [pb(bad), (5).to_bytes(curve.nsize, "big")], "NOT_ON_CURVE")

        cases = [(points[0], rng.randrange(n), points[1], rng.randrange(n)),
                 (points[0], 0, points[1], 0), (points[0], 3, curve.neg(points[0]), 3),
                 (small[curve.h], rng.randrange(n), curve.g, rng.randrange(n))]
        for k, (one, s, two, t) in enumerate(cases):
            expected = curve.add(curve.mul(s, one), curve.mul(t, two))
            self.expect("PMUL2 %s case %d" % (name, k), "PMUL2", context,
                        [pb(one), s.to_bytes(curve.nsize, "big"), pb(two),
                         t.to_bytes(curve.nsize, "big")], "OK", pb(expected))
        self.expect("PMUL2 %s t = n" % name, "PMUL2", context,
                    [pb(points[0]), (1).to_bytes(curve.nsize, "big"), pb(points[1]),
                     n.to_bytes(curve.nsize, "big")], "RANGE")
        self.expect("PMUL2 %s Q off the curve" % name, "PMUL2", context,
                    [pb(points[0]), (1).to_bytes(curve.nsize, "big"), pb(bad),
                     (1).to_bytes(curve.nsize, "big")], "NOT_ON_CURVE")

    # ED_VERIFY
    def ed_verify(self, name, context, public, signature, message, expected, digest=None):
        if digest is None:
            digest = hashlib.sha512(signature[:32] + public + message).digest()
        return self.expect("ED_VERIFY %s" % name, "ED_VERIFY", context,
                           [public, signature, digest], expected)

    def verdict(self, curve, public, signature, message, folder):
        """NOT_ON_CURVE when A does not decode, otherwise OpenSSL's verdict.

        Without a folder the verdict is the affine reference's. With one, the
        reference is compared with OpenSSL too, so that the reference that
        decides on the other curves is itself checked.
        """
        digest = hashlib.sha512(signature[:32] + public + message).digest()
        reference = reference_verdict(curve, public, signature, digest)
        if folder is None:
            return reference
        if curve.decode(public) is None:
            expected = "NOT_ON_CURVE"
        else:
            expected = "OK" if openssl_verify(public, message, signature, folder) else "SIG_INVALID"
        self.compared += 1
        if reference != expected:
            self.disagreements.append("%s: reference %s, OpenSSL %s" % (
                signature.hex()[:16], reference, expected))
        return expected

    def forged(self, curve, rng, a, torsion, message, j=0):
        """A signature that meets [S]B - [k]A = R for A = [a]B + T and R = [r]B - [j]T.

        The loop draws r until k = j modulo the order of T, so R carries the
        small-order component -[j]T.
        """
        n = curve.n
        order = curve.order_of(torsion)
        public = curve.encode(curve.add(curve.mul(a, curve.g), torsion))
        shift = curve.neg(curve.mul(j, torsion))
        while True:
            r = rng.randrange(n)
            encoded = curve.encode(curve.add(curve.mul(r, curve.g), shift))
            k = int.from_bytes(hashlib.sha512(encoded + public + message).digest(), "little") % n
            if (k - j) % order == 0:
                return public, encoded + ((r + k * a) % n).to_bytes(32, "little")

    def ed_verify_suite(self, curve, context, rng, folder):
        n = curve.n
        for line in open(VECTORS):
            if line.startswith("#") or not line.strip():
                continue
            label, secret, public, message, signature = line.split()
            secret, public = bytes.fromhex(secret), bytes.fromhex(public)
            message = b"" if message == "-" else bytes.fromhex(message)
            signature = bytes.fromhex(signature)
            self.check("RFC 8032 %s public key" % label, public_key(curve, secret) == public)
            self.check("RFC 8032 %s accepted by OpenSSL" % label,
                       openssl_verify(public, message, signature, folder))
            job = self.ed_verify("RFC 8032 %s" % label, context, public, signature, message, "OK")
            if job is not None:
                self.counts["ED_VERIFY %s" % curve.name] = dict(job.counts, chain=job.chain)
            bad = bytearray(signature)
            bad[5] ^= 0x10
            self.ed_verify("RFC 8032 %s R changed" % label, context, public, bytes(bad), message,
                           self.verdict(curve, public, bytes(bad), message, folder))

        # Random OpenSSL signatures, valid and changed
        for k in range(3 if self.quick else 12):
            message = rng.randbytes(rng.randrange(0, 200) if k else 0)
            public, signature = openssl_signature(folder, message)
            self.ed_verify("OpenSSL signature %d" % k, context, public, signature, message,
                           self.verdict(curve, public, signature, message, folder))
            changes = [("R", rng.randrange(32)), ("S", 32 + rng.randrange(31)),
                       ("message", None)]
            for part, position in changes:
                bad, text = bytearray(signature), message
                if position is None:
                    text = message + b"x"
                else:
                    bad[position] ^= 1 << rng.randrange(8)
                self.ed_verify("OpenSSL signature %d %s changed" % (k, part), context, public,
                               bytes(bad), text,
                               self.verdict(curve, public, bytes(bad), text, folder))

        # S at and above L
        message = b"scalar range"
        public, signature = openssl_signature(folder, message)
        s = int.from_bytes(signature[32:], "little")
        for label, value in [("S = L", n), ("S = S + L", s + n), ("S = 2^256 - 1", (1 << 256) - 1)]:
            bad = signature[:32] + value.to_bytes(32, "little")
            self.ed_verify(label, context, public, bad, message,
                           self.verdict(curve, public, bad, message, folder))
            self.check("%s gives SIG_INVALID in OpenSSL" % label,
                       not openssl_verify(public, message, bad, folder))

        # Lengths
        digest = hashlib.sha512(signature[:32] + public + message).digest()
        for label, operands in [("A of 31 bytes", [public[:31], signature, digest]),
                                ("A of 33 bytes", [public + b"\0", signature, digest]),
                                ("signature of 63 bytes", [public, signature[:63], digest]),
                                ("signature of 66 bytes", [public, signature + b"\0\0", digest]),
                                ("digest of 63 bytes", [public, signature, digest[:63]]),
                                ("digest of 32 bytes", [public, signature, digest[:32]])]:
            self.expect("ED_VERIFY %s" % label, "ED_VERIFY", context, operands, "RANGE")

        self.common_verify_suite(curve, context, rng, folder)

    def signature_for(self, curve, rng, message, a=None):
        """A signature by the RFC 8032 equations with the curve's B and L."""
        n = curve.n
        a = rng.randrange(1, n) if a is None else a
        public = curve.encode(curve.mul(a, curve.g))
        r = rng.randrange(1, n)
        encoded = curve.encode(curve.mul(r, curve.g))
        k = int.from_bytes(hashlib.sha512(encoded + public + message).digest(), "little") % n
        return public, encoded + ((r + k * a) % n).to_bytes(32, "little")

    def random_verify_suite(self, curve, context, rng):
        """Signatures made here, on a curve that OpenSSL does not know."""
        n = curve.n
        for k in range(2 if self.quick else 6):
            message = rng.randbytes(rng.randrange(0, 100))
            public, signature = self.signature_for(curve, rng, message)
            job = self.ed_verify("signature %d" % k, context, public, signature, message,
                                 self.verdict(curve, public, signature, message, None))
            if job is not None and k == 0:
                self.counts["ED_VERIFY %s" % curve.name] = dict(job.counts, chain=job.chain)
            for part, position in [("R", rng.randrange(32)), ("S", 32 + rng.randrange(31)),
                                   ("message", None)]:
                bad, text = bytearray(signature), message
                if position is None:
                    text = message + b"x"
                else:
                    bad[position] ^= 1 << rng.randrange(8)
                self.ed_verify("signature %d %s changed" % (k, part), context, public,
                               bytes(bad), text, self.verdict(curve, public, bytes(bad), text, None))

        message = b"scalar range"
        public, signature = self.signature_for(curve, rng, message)
        s = int.from_bytes(signature[32:], "little")
        for label, value in [("S = L", n), ("S = S + L", s + n), ("S = 2^256 - 1", (1 << 256) - 1)]:
            bad = signature[:32] + value.to_bytes(32, "little")
            self.ed_verify(label, context, public, bad, message, "SIG_INVALID")
        self.common_verify_suite(curve, context, rng, None)

    def crafted(self, curve, context, rng, label, a, torsion, t, j, r_for, folder, public=None):
        """ED_VERIFY of a signature whose [S]B - [k]A is P = [t]B - [j]T and whose R is r_for(P).

        A = [a]B + T, and the message counter runs until k = j modulo the order
        of T, so any 32 bytes can stand in for R. r_for may give None to skip.
        """
        n = curve.n
        point = curve.add(curve.mul(t, curve.g), curve.neg(curve.mul(j, torsion)))
        r_bytes = r_for(point)
        if r_bytes is None:
            return
        if public is None:
            public = curve.encode(curve.add(curve.mul(a, curve.g), torsion))
        order = curve.order_of(torsion)
        count = 0
        while True:
            message = b"%s %d" % (label.encode(), count)
            k = int.from_bytes(hashlib.sha512(r_bytes + public + message).digest(), "little") % n
            if (k - j) % order == 0:
                break
            count += 1
        signature = r_bytes + ((t + k * a) % n).to_bytes(32, "little")
        self.ed_verify(label, context, public, signature, message,
                       self.verdict(curve, public, signature, message, folder))

    def r_suite(self, curve, context, rng, folder):
        """R that is the result, its negation, y + p, x = 0 with the sign bit, or no point."""
        p, n = curve.p, curve.n
        small = self.small_order_points(curve, rng)
        a = rng.randrange(1, n)
        neutral = (0, 1)

        def canonical(point):
            return curve.encode(point)

        def flipped(point):
            return (int.from_bytes(curve.encode(point), "little") ^ 1 << 255).to_bytes(32, "little")

        def plus_p(point):
            value = point[1] + p
            if value >> 255:
                return None
            return (value | (point[0] & 1) << 255).to_bytes(32, "little")

        # A random result, and one whose y + p still fits 255 bits
        t = rng.randrange(1, n)
        for label, r_for in [("canonical", canonical), ("negated", flipped)]:
            self.crafted(curve, context, rng, "R %s" % label, a, neutral, t, 0, r_for, folder)
        for _ in range(200):
            t = rng.randrange(1, n)
            if plus_p(curve.mul(t, curve.g)) is not None:
                self.crafted(curve, context, rng, "R with y + p", a, neutral, t, 0, plus_p, folder)
                break

        # Results of order 1, 2 and 4, R with and without the sign bit and with y + p
        for order in (1, 2, 4):
            torsion = small[order]
            for label, r_for in [("canonical", canonical), ("with the sign bit flipped", flipped),
                                 ("with y + p", plus_p)]:
                self.crafted(curve, context, rng, "result of order %d, R %s" % (order, label), a,
                             torsion, 0, 1 % order, r_for, folder)
        torsion = small[curve.h]
        self.crafted(curve, context, rng, "result with order %d part" % curve.h, a, torsion,
                     rng.randrange(1, n), 1, canonical, folder)

        # R that does not decode, and R of all ones
        while True:
            y = rng.randrange(p)
            if curve.x_for(y) is None:
                break
        nowhere = (y | rng.randrange(2) << 255).to_bytes(32, "little")
        self.crafted(curve, context, rng, "R does not decode", a, neutral, rng.randrange(1, n), 0,
                     lambda point: nowhere, folder)
        self.crafted(curve, context, rng, "R = 2^256 - 1", a, neutral, rng.randrange(1, n), 0,
                     lambda point: b"\xff" * 32, folder)

        # An A that does not decode outranks every R
        while True:
            y = rng.randrange(p)
            if curve.x_for(y) is None:
                break
        public = y.to_bytes(32, "little")
        for label, r_for in [("R with y + p", lambda point: (p + 1).to_bytes(32, "little")),
                             ("R does not decode", lambda point: nowhere)]:
            self.crafted(curve, context, rng, "A does not decode, %s" % label, a, neutral, 1, 0,
                         r_for, folder, public)

    def common_verify_suite(self, curve, context, rng, folder):
        n = curve.n
        self.r_suite(curve, context, rng, folder)

        # Small-order components in A and R
        small = self.small_order_points(curve, rng)
        a = clamp_scalar(rng.randbytes(32))[0] % n
        for order, torsion in sorted(small.items()):
            for j in sorted({0, 1, order // 2, order - 1}):
                if self.quick and j not in (0, 1):
                    continue
                message = b"order %d shift %d" % (order, j)
                public, signature = self.forged(curve, rng, a, torsion, message, j)
                self.ed_verify("A + order %d, R - %d times it" % (order, j), context, public,
                               signature, message,
                               self.verdict(curve, public, signature, message, folder))
            message = b"small A %d" % order
            public, signature = self.forged(curve, rng, 0, torsion, message, 1 % order)
            self.ed_verify("A of order %d" % order, context, public, signature, message,
                           self.verdict(curve, public, signature, message, folder))

        # Encodings of small-order A with y + p or with the sign bit on x = 0
        neutral = curve.encode((0, 1))
        public, signature = self.forged(curve, rng, 0, (0, 1), b"neutral A")
        variants = [("A = (0, 1) with y + p", 1 + curve.p),
                    ("A = (0, 1) with the sign bit", 1 | 1 << 255),
                    ("A = (0, 1) with y + p and the sign bit", 1 + curve.p | 1 << 255),
                    ("A = (0, -1) with the sign bit", curve.p - 1 | 1 << 255),
                    ("A of order 4 with y + p", curve.p),
                    ("A of order 4 with y + p and the sign bit", curve.p | 1 << 255)]
        for label, value in variants:
            encoded = value.to_bytes(32, "little")
            message = label.encode()
            self.check("%s decodes" % label, curve.decode(encoded) is not None)
            point = curve.decode(encoded)
            _, signature = self.forged(curve, rng, 0, point, message, 0)
            self.ed_verify(label, context, encoded, signature, message,
                           self.verdict(curve, encoded, signature, message, folder))
            _, signature = self.forged(curve, rng, 0, point, message, 1)
            self.ed_verify(label + ", R shifted", context, encoded, signature, message,
                           self.verdict(curve, encoded, signature, message, folder))

        # R with y + p: the neutral R of an [S]B - [k]A at (0, 1) never matches
        message = b"R with y + p"
        public, signature = self.forged(curve, rng, 0, (0, 1), message)
        s = int.from_bytes(signature[32:], "little")
        for label, r_value in [("R = (0, 1) with y + p", 1 + curve.p),
                               ("R = (0, 1)", 1)]:
            bad = r_value.to_bytes(32, "little") + signature[32:]
            self.ed_verify(label, context, public, bad, message,
                           self.verdict(curve, public, bad, message, folder))
        self.check("neutral A and R = [S]B", s >= 0 and public == neutral)

        # A that does not decode
        while True:
            y = rng.randrange(curve.p)
            if curve.x_for(y) is None:
                break
        public = y.to_bytes(32, "little")
        message = b"no point"
        bad = self.signature_for(curve, rng, message)[1]
        self.ed_verify("A does not decode", context, public, bad, message, "NOT_ON_CURVE")
        if folder is not None:
            self.check("A that does not decode fails in OpenSSL",
                       not openssl_verify(public, message, bad, folder))

    def wrong_form(self, curve, context):
        self.expect("VERIFY on %s is FORM" % curve.name, "VERIFY", context,
                    [b"\0" * 64, b"\1" * 64, b"\1" * 32], "FORM")
        self.expect("KEY_CHECK on %s is FORM" % curve.name, "KEY_CHECK", context,
                    [curve.point_bytes(curve.g)], "FORM")
        if not curve.eddsa():
            message = b"not an EdDSA context"
            public, signature = self.signature_for(curve, random.Random(curve.name), message)
            self.ed_verify("on %s is FORM" % curve.name, context, public, signature, message,
                           "FORM")


def verify_counts(rom, entry, runner):
    """VERIFY on P-256 for the comparison of counts."""
    import test_ucode
    curve = test_ucode.openssl_curve("prime256v1")
    machine = isk_ucsim.Machine(rom, entry)
    base = test_ucode.Runner(machine, True)
    context = base.context_load(curve)
    if context is None:
        runner.check("CTX_LOAD prime256v1 for the comparison", False)
        return None
    rng = random.Random("P-256 comparison")
    d = rng.randrange(1, curve.n)
    digest = hashlib.sha256(b"comparison").digest()
    r, s = test_ucode.sign(curve, d, digest, rng.randrange(1, curve.n))
    q = curve.mul(d, curve.g)
    operands = [curve.elem(q[0]) + curve.elem(q[1]),
                r.to_bytes(curve.nsize, "big") + s.to_bytes(curve.nsize, "big"), digest]
    status, job = machine.run(machine.defs["ISK_OPC_VERIFY"], context, operands)
    runner.check("VERIFY prime256v1 for the comparison", status == machine.defs["ISK_ST_OK"])
    return dict(job.counts, chain=job.chain)


def jobs(rom, entry, quick, seed, names=None):
    """Jobs for test_ucode.py's pool, one per E curve."""
    if names is None:
        names = ",".join(CURVES_QUICK if quick else CURVES)
    return [("%s %s" % (JOB, name), rom, entry, quick, seed, False)
            for name in names.split(",") if name]


def owns(name):
    return name.startswith(JOB + " ")


def progress(name, runner, what):
    print("curve %s: %s, %d passed, %d failed so far" % (name, what, runner.passed, runner.failed))
    sys.stdout.flush()


def run(job):
    name, rom, entry, quick, seed, _ = job
    curve_name = name[len(JOB) + 1:]
    machine = isk_ucsim.Machine(rom, entry)
    runner = EdwardsRunner(machine, quick)
    rng = random.Random("%d %s" % (seed, JOB if curve_name == "edwards25519" else name))
    progress(name, runner, "started")
    try:
        curves = file_curves()
    except (OSError, IndexError, ValueError) as error:
        runner.check("E curves of %s" % CURVE_FILE, False, str(error))
        return name, runner.passed, runner.failed, runner.log, None
    if curve_name not in curves:
        runner.check("E curve %s in %s" % (curve_name, CURVE_FILE), False, "not found")
        return name, runner.passed, runner.failed, runner.log, None
    curve = curves[curve_name]
    if curve_name == "edwards25519":
        named = edwards25519()
        runner.check("edwards25519 of the curve file matches RFC 8032",
                     (named.p, named.d, named.g, named.n, named.h) ==
                     (curve.p, curve.d, curve.g, curve.n, curve.h))
        curve = named
    runner.check("%s G of order n" % curve.name,
                 curve.on_curve(curve.g) and curve.mul(curve.n, curve.g) == (0, 1))
    context = runner.context_load(curve)
    if context is not None:
        runner.context_rejects(curve, rng)
        progress(name, runner, "context load done")
        runner.wrong_form(curve, context)
        runner.point_suite(curve, context, rng)
        progress(name, runner, "point commands done")
        if curve_name == "edwards25519":
            with tempfile.TemporaryDirectory() as folder:
                runner.ed_verify_suite(curve, context, rng, folder)
            runner.check("affine reference agrees with OpenSSL on %d signatures" % runner.compared,
                         runner.compared > 0 and not runner.disagreements,
                         "; ".join(runner.disagreements[:4]))
            progress(name, runner, "ED_VERIFY done")
        elif curve.eddsa():
            runner.random_verify_suite(curve, context, rng)
            progress(name, runner, "ED_VERIFY done")
    if curve_name == "edwards25519":
        verify = verify_counts(rom, entry, runner)
        runner.counts["VERIFY prime256v1"] = verify
    for label, count in sorted(runner.counts.items()):
        if count:
            runner.log.append("  %s: MMUL %d, ALU %d, AUX %d, control %d, chain %d" % (
                label, count["MMUL"], count["ALU"], count["AUX"], count["CONTROL"],
                count["chain"]))
    return name, runner.passed, runner.failed, runner.log, None


if __name__ == "__main__":
    import argparse
    parser = argparse.ArgumentParser()
    parser.add_argument("--rom", default=os.path.join(ROOT, "rtl", "isk_ucode_rom.v"))
    parser.add_argument("--entry", default=os.path.join(ROOT, "rtl", "isk_ucode_entry.v"))
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--curves-e", default=None)
    args = parser.parse_args()
    passed = failed = 0
    for job in jobs(args.rom, args.entry, args.quick, args.seed, args.curves_e):
        result = run(job)
        for line in result[3]:
            print(line)
        passed, failed = passed + result[1], failed + result[2]
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)
