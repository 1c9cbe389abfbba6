#!/usr/bin/env python3
# Montgomery-form checks on the instruction-level simulator

import os
import random
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import isk_ucsim  # noqa: E402

VECTORS = os.path.join(ROOT, "dv", "tests", "cases", "xdh_rfc7748.txt")
CURVE_FILE = os.path.join(ROOT, "dv", "tests", "cases", "curves_em.txt")
CURVES = ["curve25519", "curve448"]
CURVES_QUICK = ["curve25519"]
RANDOM_NAME = "random M curves"
OPENSSL_KEYS = {
    "x25519": ("302e020100300506032b656e04220420", "302a300506032b656e032100"),
    "x448": ("3046020100300506032b656f043a0438", "3042300506032b656f033900"),
}
P25519 = (1 << 255) - 19
P448 = (1 << 448) - (1 << 224) - 1
NAMED = {
    "curve25519": dict(
        p=P25519, A=486662, h=8, n=(1 << 252) + 27742317777372353535851937790883648493, gu=9,
        gv=14781619447589544791020593568409986887264606134616475288964881837755586237401,
        function="x25519"),
    "curve448": dict(
        p=P448, A=156326, h=4,
        n=(1 << 446) - 13818066809895115352007386748515426880336692474882178609894547503885, gu=5,
        gv=int("35529392678556817526412750206378333480897639938771427183188089843516908878696"
               "7410002932673765864550910142774147268105838985595290606362"),
        function="x448"),
}
WRONG_FORM = ["PADD", "PDBL", "PCHECK", "PMUL2", "KEY_CHECK", "VERIFY", "DECOMPRESS"]


def square_root(value, p):
    # Tonelli-Shanks, None when value is not a square
    value %= p
    if value == 0:
        return 0
    if pow(value, (p - 1) // 2, p) != 1:
        return None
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


class MontCurve:
    """B v^2 = u^3 + A u^2 + u by the affine group law; None is the point at infinity."""

    def __init__(self, name, p, A, n, h, gu, gv, b=1, twist=None, function=None):
        self.name, self.p, self.A, self.n, self.h, self.b = name, p, A, n, h, b
        self.g = (gu, gv)
        self.twist_order = twist
        self.function = function
        self.size = (p.bit_length() + 7) // 8
        nonsquare = 2
        while pow(nonsquare, (p - 1) // 2, p) != p - 1:
            nonsquare += 1
        self.nonsquare = nonsquare

    def rhs(self, u):
        return (u * u * u + self.A * u * u + u) % self.p

    def on_curve(self, point):
        return self.b * point[1] * point[1] % self.p == self.rhs(point[0])

    def add(self, one, two):
        p = self.p
        if one is None:
            return two
        if two is None:
            return one
        (u1, v1), (u2, v2) = one, two
        if u1 == u2:
            if (v1 + v2) % p == 0:
                return None
            slope = (3 * u1 * u1 + 2 * self.A * u1 + 1) * pow(2 * self.b * v1, -1, p) % p
        else:
            slope = (v2 - v1) * pow(u2 - u1, -1, p) % p
        u3 = (self.b * slope * slope - self.A - u1 - u2) % p
        return (u3, (slope * (u1 - u3) - v1) % p)

    def mul(self, k, point):
        result = None
        for bit in bin(k)[2:] if k else "":
            result = self.add(result, result)
            if bit == "1":
                result = self.add(result, point)
        return result

    def u_of_multiple(self, k, u):
        """u of k (u, v) on the curve or, for a nonsquare right side, on the quadratic twist."""
        right = self.rhs(u)
        root = square_root(right, self.p)
        curve = self
        if root is None:
            curve = MontCurve(self.name + " twist", self.p, self.A, None, None, 0, 0,
                              b=self.nonsquare)
            root = square_root(right * pow(self.nonsquare, -1, self.p), self.p)
        result = curve.mul(k, (u, root))
        return 0 if result is None else result[0]

    def elem(self, value):
        return value.to_bytes(self.size, "big")


def named_curve(name):
    values = NAMED[name]
    curve = MontCurve(name, values["p"], values["A"], values["n"], values["h"], values["gu"],
                      values["gv"], function=values["function"])
    curve.twist_order = 2 * curve.p + 2 - curve.h * curve.n
    return curve


def random_curves():
    curves = []
    for line in open(CURVE_FILE):
        words = line.split()
        if not words or words[0].startswith("#") or words[1] != "M":
            continue
        p, c, gu, gv, n = (int(word, 16) for word in words[2:7])
        curves.append(MontCurve(words[0], p, c, n, int(words[7]), gu, gv,
                                twist=int(words[8], 16)))
    return curves


def clamp(function, scalar):
    value = bytearray(scalar)
    if function == "x25519":
        value[0] &= 248
        value[31] = value[31] & 127 | 64
    else:
        value[0] &= 252
        value[55] |= 128
    return int.from_bytes(value, "little")


def openssl_derive(function, scalar, peer, folder):
    private, public = OPENSSL_KEYS[function]
    key, peer_key = os.path.join(folder, "key.der"), os.path.join(folder, "peer.der")
    with open(key, "wb") as handle:
        handle.write(bytes.fromhex(private) + scalar)
    with open(peer_key, "wb") as handle:
        handle.write(bytes.fromhex(public) + peer)
    return subprocess.run(["openssl", "pkeyutl", "-derive", "-inkey", key, "-keyform", "DER",
                           "-peerkey", peer_key, "-peerform", "DER"],
                          capture_output=True, check=True).stdout


class MontRunner:
    def __init__(self, machine, quick):
        self.machine = machine
        self.quick = quick
        self.d = machine.defs
        self.passed = 0
        self.failed = 0
        self.log = []
        self.counts = None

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
                                           flags=flags, cofactor=cofactor)
        except isk_ucsim.MicrocodeError as error:
            self.check(name, False, "microcode error: %s" % error)
            return None, None
        return self.machine.status_names.get(status, str(status)), job

    def load_operands(self, curve, A=None, g=None, n=None):
        A = curve.A if A is None else A
        gu, gv = curve.g if g is None else g
        n = curve.n if n is None else n
        return [curve.elem(curve.p), curve.elem(A), curve.elem(gu) + curve.elem(gv),
                n.to_bytes((n.bit_length() + 7) // 8, "big")]

    def form_flags(self, form="MONT"):
        return self.d["ISK_FORM_" + form] << self.d["ISK_DFLAG_FORM"][1]

    # Context load and its constants
    def context_load(self, curve):
        context = isk_ucsim.Context()
        name = "CTX_LOAD M %s" % curve.name
        got, job = self.run(name, "CTX_LOAD", context, self.load_operands(curve),
                            flags=self.form_flags(), cofactor=curve.h)
        if got != "OK":
            if got is not None:
                self.check(name, False, "status %s" % got)
            return None
        self.check(name, True)
        p = curve.p
        words = (p.bit_length() + 63) // 64
        r = 1 << (64 * words)
        expected = {"A24_M": (curve.A - 2) * pow(4, -1, p) * r % p, "HN": curve.h * curve.n,
                    "TWIST": curve.twist_order % r, "COFACTOR": curve.h,
                    "GX_M": curve.g[0] * r % p, "GY_M": curve.g[1] * r % p, "P": p,
                    "N": curve.n, "R2_P": r * r % p, "ONE_P": r % p}
        for field, value in expected.items():
            got_value = context.fields.get(self.d["ISK_CF_" + field])
            self.check("%s %s" % (name, field), got_value == value, "got %s" % got_value)
        self.log.append("  CTX_LOAD M %s: MMUL %d, ALU %d, AUX %d, control %d" % (
            curve.name, job.counts["MMUL"], job.counts["ALU"], job.counts["AUX"],
            job.counts["CONTROL"]))
        return context

    def context_rejects(self, curve):
        p = curve.p
        gu, gv = curve.g
        off = curve.add(curve.g, (0, 0))
        cases = [
            ("A = 2", dict(A=2, g=(4, 10)), curve.h),
            ("A = -2", dict(A=p - 2, g=(4, 6)), curve.h),
            ("G off the curve", dict(g=(gu, (gv + 1) % p)), curve.h),
            ("n G not at infinity", dict(g=off), curve.h),
            ("h n below the Hasse interval", {}, curve.h - 1),
            ("h n above the Hasse interval", {}, curve.h + 1),
            ("n <= 4 sqrt(p)", dict(n=(1 << 159) + 1), curve.h),
            ("h = 0", {}, 0),
            ("A = p", dict(A=p), curve.h),
            ("Gu = p", dict(g=(p, gv)), curve.h),
            ("Gv = p", dict(g=(gu, p)), curve.h),
        ]
        for label, change, cofactor in cases:
            context = isk_ucsim.Context()
            name = "CTX_LOAD M %s %s" % (curve.name, label)
            got, _ = self.run(name, "CTX_LOAD", context, self.load_operands(curve, **change),
                              flags=self.form_flags(), cofactor=cofactor)
            if got is not None:
                self.check(name, got == "CTX_PARAM" and context.form is None, "status %s" % got)
        name = "CTX_LOAD %s FORM = 3" % curve.name
        got, _ = self.run(name, "CTX_LOAD", isk_ucsim.Context(), self.load_operands(curve),
                          flags=3 << self.d["ISK_DFLAG_FORM"][1], cofactor=curve.h)
        if got is not None:
            self.check(name, got == "CTX_PARAM", "status %s" % got)

    # Raw PMUL
    def pmul(self, curve, context, name, u, k, expected=None, status="OK", u_bytes=None,
             k_bytes=None):
        if expected is None and status == "OK":
            expected = curve.u_of_multiple(k, u)
        operands = [u_bytes if u_bytes is not None else curve.elem(u),
                    k_bytes if k_bytes is not None else k.to_bytes(curve.size, "big")]
        got, job = self.run(name, "PMUL", context, operands)
        if got is None:
            return None
        if got != status:
            self.check(name, False, "status %s, expected %s" % (got, status))
            return None
        if status != "OK":
            self.check(name, True)
            return job
        try:
            data = isk_ucsim.result_bytes(job, 1, curve.size)
        except isk_ucsim.MicrocodeError as error:
            self.check(name, False, str(error))
            return None
        self.check(name, int.from_bytes(data, "big") == expected,
                   "u %s, expected %x" % (data.hex(), expected))
        return job

    def pmul_suite(self, curve, context, rng):
        p, bits = curve.p, curve.p.bit_length()
        name = "PMUL M %s" % curve.name
        job = self.pmul(curve, context, "%s G, k of bitlen(p) bits" % name, curve.g[0],
                        rng.randrange(1 << (bits - 1), 1 << bits))
        if job is not None:
            self.counts = job.counts
        for k in (0, 1, 2, 3, curve.n - 1, curve.n, curve.n + 1, curve.h * curve.n, p - 1, p,
                  (1 << bits) - 1):
            self.pmul(curve, context, "%s G, k = %#x" % (name, k), curve.g[0], k,
                      status="OK" if k < 1 << bits else "RANGE")
        small = [0, 1, p - 1] + [root for root in self.two_torsion(curve) if root]
        small += [u for u in self.eight_torsion(curve)]
        for u in small:
            for k in (0, 1, 2, 3, 4, 5, 8, curve.n, rng.randrange(1 << bits)):
                self.pmul(curve, context, "%s small order u = %#x, k = %#x" % (name, u, k), u, k)
        for count in range(3 if self.quick else 8):
            u = self.twist_u(curve, rng)
            k = rng.randrange(1 << bits) if count else curve.twist_order // 4
            self.pmul(curve, context, "%s twist u = %#x, k = %#x" % (name, u, k), u, k)
            u = self.curve_u(curve, rng)
            self.pmul(curve, context, "%s curve u = %#x" % (name, u), u, rng.randrange(1 << bits))
        for k in (curve.twist_order // 2, curve.twist_order):
            if k < 1 << bits:
                self.pmul(curve, context, "%s twist u, k = %#x" % (name, k),
                          self.twist_u(curve, rng), k)
        self.pmul(curve, context, "%s u = p" % name, p, 1, status="RANGE")
        self.pmul(curve, context, "%s k = 2^bitlen(p)" % name, 9, 0, status="RANGE",
                  k_bytes=(1 << bits).to_bytes(curve.size + 1, "big"))
        self.pmul(curve, context, "%s k above p's words" % name, 9, 0, status="RANGE",
                  k_bytes=b"\x01" + bytes(8 * ((bits + 63) // 64)))
        self.pmul(curve, context, "%s u and k with leading zero bytes" % name, curve.g[0], 7,
                  u_bytes=bytes(9) + curve.elem(curve.g[0]), k_bytes=bytes(9) + b"\x07")
        return job

    def full_torsion_suite(self, curve, context, rng):
        """PMUL under an A whose A^2 - 4 is a square, set into a copy of the loaded context.

        The ladder reads only A24_M besides p, so this reaches the points of order 2 with
        u not zero, which no curve of the checks has.
        """
        p = curve.p
        while True:
            A = rng.randrange(3, p - 2)
            if square_root(A * A - 4, p) not in (None, 0):
                break
        other = MontCurve("%s with A = %#x" % (curve.name, A), p, A, None, None, 0, 0)
        edited = isk_ucsim.Context(context.form)
        edited.fields = dict(context.fields)
        edited.moduli = context.moduli
        r = 1 << (64 * ((p.bit_length() + 63) // 64))
        edited.fields[self.d["ISK_CF_A24_M"]] = (A - 2) * pow(4, -1, p) * r % p
        points = self.two_torsion(other) + [0, 1, p - 1, self.curve_u(other, rng),
                                            self.twist_u(other, rng)]
        for u in points:
            for k in (1, 2, 3, 4, rng.randrange(1 << p.bit_length())):
                self.pmul(other, edited, "PMUL M %s, u = %#x, k = %#x" % (other.name, u, k), u, k)

    def two_torsion(self, curve):
        root = square_root(curve.A * curve.A - 4, curve.p)
        if root is None:
            return []
        half = pow(2, -1, curve.p)
        return [(-curve.A + root) * half % curve.p, (-curve.A - root) * half % curve.p]

    def eight_torsion(self, curve):
        """The two u of the points of order 8, from random points times n h / 8."""
        if curve.h % 8:
            return []
        found = set()
        rng = random.Random(curve.name)
        for _ in range(64):
            if len(found) == 2:
                break
            u = self.curve_u(curve, rng)
            point = (u, square_root(curve.rhs(u), curve.p))
            multiple = curve.mul(curve.n * curve.h // 8, point)
            if multiple is not None and curve.mul(4, multiple) is not None:
                found.add(multiple[0])
        return sorted(found)

    def curve_u(self, curve, rng):
        while True:
            u = rng.randrange(curve.p)
            if square_root(curve.rhs(u), curve.p) is not None:
                return u

    def twist_u(self, curve, rng):
        while True:
            u = rng.randrange(curve.p)
            if square_root(curve.rhs(u), curve.p) is None:
                return u

    def wrong_forms(self, curve, context):
        for opcode in WRONG_FORM:
            name = "%s on M %s" % (opcode, curve.name)
            got, _ = self.run(name, opcode, context, [curve.elem(9) * 2] * 4)
            if got is not None:
                self.check(name, got == "FORM", "status %s" % got)

    # RFC 7748 vectors and OpenSSL's derivation
    def vectors(self, curve, context):
        for line in open(VECTORS):
            words = line.split()
            if not words or words[0].startswith("#") or words[0] != curve.function:
                continue
            if words[1] != "iterate":
                scalar, u, out = (bytes.fromhex(word) for word in words[1:4])
                self.pmul(curve, context, "PMUL %s RFC 7748 vector %s" % (curve.name, out.hex()[:8]),
                          self.decode_u(curve, u), clamp(curve.function, scalar),
                          expected=int.from_bytes(out, "little"))
            else:
                count = int(words[2])
                if count > 1 and self.quick:
                    continue
                k = u = curve.g[0].to_bytes(curve.size, "little")
                good = True
                for _ in range(count):
                    got = self.raw_x(curve, context, k, u)
                    if got is None:
                        good = False
                        break
                    k, u = got, k
                self.check("PMUL %s RFC 7748 %d iterations" % (curve.name, count),
                           good and k.hex() == words[3], "k %s" % k.hex() if good else "")

    def decode_u(self, curve, data):
        value = int.from_bytes(data, "little")
        if curve.function == "x25519":
            value &= (1 << 255) - 1
        return value % curve.p

    def raw_x(self, curve, context, scalar, u):
        operands = [curve.elem(self.decode_u(curve, u)),
                    clamp(curve.function, scalar).to_bytes(curve.size, "big")]
        status, job = self.machine.run(self.d["ISK_OPC_PMUL"], context, operands)
        if status != self.d["ISK_ST_OK"]:
            return None
        return int.from_bytes(isk_ucsim.result_bytes(job, 1, curve.size), "big").to_bytes(
            curve.size, "little")

    def openssl_suite(self, curve, context, rng):
        with tempfile.TemporaryDirectory() as folder:
            for count in range(4 if self.quick else 16):
                scalar = bytes(rng.randrange(256) for _ in range(curve.size))
                peer = rng.randrange(curve.p) if count % 4 else self.twist_u(curve, rng)
                peer_bytes = peer.to_bytes(curve.size, "little")
                try:
                    expected = openssl_derive(curve.function, scalar, peer_bytes, folder)
                except (subprocess.CalledProcessError, FileNotFoundError) as error:
                    self.check("PMUL %s openssl derive %d" % (curve.name, count), False, str(error))
                    continue
                self.pmul(curve, context, "PMUL %s openssl derive %d" % (curve.name, count), peer,
                          clamp(curve.function, scalar),
                          expected=int.from_bytes(expected, "little"))


def progress(name, runner, what):
    print("curve %s: %s, %d passed, %d failed so far" % (name, what, runner.passed, runner.failed))
    sys.stdout.flush()


def curve_checks(runner, curve, rng):
    context = runner.context_load(curve)
    runner.context_rejects(curve)
    progress(curve.name, runner, "M context load done")
    if context is None:
        return
    runner.wrong_forms(curve, context)
    job = runner.pmul_suite(curve, context, rng)
    if job is not None:
        runner.log.append("  PMUL M %s: MMUL %d, ALU %d, AUX %d, control %d" % (
            curve.name, job.counts["MMUL"], job.counts["ALU"], job.counts["AUX"],
            job.counts["CONTROL"]))
    runner.full_torsion_suite(curve, context, rng)
    progress(curve.name, runner, "M point multiplication done")
    if curve.function:
        runner.vectors(curve, context)
        runner.openssl_suite(curve, context, rng)
        progress(curve.name, runner, "RFC 7748 vectors and OpenSSL derivations done")


def jobs(rom, entry, quick, seed, names=None):
    """Jobs for test_ucode.py's pool: named curves, and "random" for the curves of CURVE_FILE."""
    if names is None:
        names = ",".join(CURVES_QUICK if quick else CURVES)
    return [(RANDOM_NAME if name == "random" else name, rom, entry, quick, seed, False)
            for name in names.split(",") if name]


def owns(name):
    return name in NAMED or name == RANDOM_NAME


def run(job):
    name, rom, entry, quick, seed, _ = job
    runner = MontRunner(isk_ucsim.Machine(rom, entry), quick)
    rng = random.Random("%d M %s" % (seed, name))
    progress(name, runner, "started")
    if name in NAMED:
        curve_checks(runner, named_curve(name), rng)
    else:
        try:
            curves = random_curves()
        except (OSError, IndexError, ValueError) as error:
            runner.check("random M curves", False, str(error))
            curves = []
        for curve in curves[:2] if quick else curves:
            curve_checks(runner, curve, rng)
    return name, runner.passed, runner.failed, runner.log, None
