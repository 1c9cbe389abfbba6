#!/usr/bin/env python3
# Ishikawa-PKA microcode simulator

import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from isk_ucasm import read_defs, status_codes  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
STEP_LIMIT = 20000000
LONG_OPS = ("LBIND", "LMUL", "LRMOD", "LDBL", "LCOPY", "LCMP", "LMVI", "LMVO")
PIECE_DIGITS = 128
WORD_MASK = (1 << 64) - 1


class MicrocodeError(Exception):
    """A program broke a rule of the machine (not a job status)."""


class JobKilled(Exception):
    def __init__(self, status):
        Exception.__init__(self, status)
        self.status = status


def bits(word, field):
    high, low = field
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def words_of(value):
    return max(1, (value.bit_length() + 63) // 64)


def load_rom(path):
    rom = {}
    for match in re.finditer(r"(\d+)'d(\d+)\s*:\s*data\s*<=\s*(\d+)'h([0-9a-fA-F]+)",
                             open(path).read()):
        rom[int(match.group(2))] = int(match.group(4), 16)
    if not rom:
        raise MicrocodeError("no ROM words in %s" % path)
    return rom


def load_entries(path, defs):
    entries = {}
    text = open(path).read()
    for match in re.finditer(r"`ISK_OPC_(\w+)\s*:\s*begin(.*?)end", text, re.S):
        address = re.search(r"entry_value\s*=\s*\d+'d(\d+)", match.group(2))
        valid = re.search(r"valid_value\s*=\s*1'b1", match.group(2))
        full = re.search(r"full_only_value\s*=\s*1'b1", match.group(2))
        forms = re.search(r"forms_value\s*=\s*\d+'b([01]+)", match.group(2))
        if address and valid:
            if not forms:
                raise MicrocodeError("entry of %s without a form mask" % match.group(1))
            entries[defs["ISK_OPC_" + match.group(1)]] = (int(address.group(1)), bool(full),
                                                          int(forms.group(1), 2))
    return entries


def regular_digits(value, window, count):
    """Regular signed windows of an odd value, most significant first."""
    digits = []
    for _ in range(count - 1):
        digit = value % (1 << (window + 1)) - (1 << window)
        digits.append(digit)
        value = (value - digit) >> window
    if not 1 <= value < 1 << window:
        raise MicrocodeError("regular recoding left a top digit of %d" % value)
    digits.append(value)
    return digits[::-1]


class Entropy:
    """64-bit entropy words in arrival order, with a count of words taken."""

    def __init__(self, words):
        self.words = list(words)
        self.taken = 0

    def take(self):
        if self.taken == len(self.words):
            raise MicrocodeError("entropy stream exhausted after %d words" % self.taken)
        word = self.words[self.taken]
        self.taken += 1
        return word


class Modulus:
    def __init__(self, value):
        self.m = value
        self.bitlen = value.bit_length()
        self.nw = words_of(value)
        self.rinv = pow(1 << (64 * self.nw), -1, value)


class Binding:
    """Long context of a MODEXP: N, bitlen(m), m' and the store values of its region."""

    def __init__(self, defs, nw, bitlen, mprime, whole):
        self.nw = nw
        self.bitlen = bitlen
        self.mprime = mprime
        self.whole = whole
        self.beats = -(-nw // defs["ISK_BEAT_WORDS"])
        spacing = 4 if nw <= 16 else 8 if nw <= 32 else 16
        rows = defs["ISK_LSTORE_ROWS"] if whole else defs["ISK_LSTORE_HALF_ROWS"]
        self.count = min(rows // spacing, 1 << defs["ISK_LVAL_W"])
        self.values = {}
        self.modulus = None
        self.rinv = None


class Context:
    """A context as the jobs see it; form and eddsa change when a CTX_LOAD ends."""

    def __init__(self, form=0):
        self.fields = {}
        self.moduli = {}
        self.aclass = None
        self.form = form
        self.eddsa = False


class Machine:
    def __init__(self, rom_path=None, entry_path=None, defs_path=None, full=False):
        self.full = full
        self.defs = read_defs(defs_path or os.path.join(ROOT, "rtl", "isk_defs.vh"))
        self.rom = load_rom(rom_path or os.path.join(ROOT, "rtl", "isk_ucode_rom.v"))
        self.entries = load_entries(entry_path or os.path.join(ROOT, "rtl", "isk_ucode_entry.v"),
                                    self.defs)
        d = self.defs
        self.op_names = {}
        for name, value in d.items():
            if name.startswith("ISK_UOP_") and isinstance(value, int) and \
                    not name.endswith("_W") and name[8:] not in ("W",):
                self.op_names[value] = name[8:]
        self.status_names = {v: k for k, v in status_codes(d).items()}

    def run(self, opcode, context, operands, flags=0, keys=None, key_slot=0, entropy=None,
            trace=False, cofactor=0):
        """Run one job; keys is the key store (slot to value), changed by KST.

        flags and cofactor are the descriptor's flags byte and byte 12.
        """
        d = self.defs
        load = opcode == d["ISK_OPC_CTX_LOAD"]
        job = Job(self, context, operands, flags)
        job.cofactor = cofactor
        if load:
            job.form = bits(flags, d["ISK_DFLAG_FORM"])
        elif opcode != d["ISK_OPC_MODEXP"]:
            job.form = context.form
        job.keys = keys if keys is not None else {}
        job.key_slot = key_slot
        job.entropy = entropy if entropy is not None else Entropy([])
        job.trace = [] if trace else None
        entry = self.entries.get(opcode)
        if entry is None or (entry[1] and not self.full):
            return d["ISK_ST_BAD_OPCODE"], job
        if not load and opcode != d["ISK_OPC_MODEXP"]:
            if context.form is None:
                return d["ISK_ST_CTX_INVALID"], job
            if not self.form_allowed(entry[2], context):
                return d["ISK_ST_FORM"], job
        job.execute(entry[0])
        if load:
            fine = job.status == d["ISK_ST_OK"]
            p = context.moduli.get(0)
            context.form = job.form if fine else None
            context.eddsa = fine and job.form == d["ISK_FORM_EDWARDS"] and p is not None and \
                p.bitlen == 255 and p.m % 8 == 5
        return job.status, job

    def form_allowed(self, forms, context):
        """An operation runs on the forms of its mask, EDDSA meaning an EdDSA context."""
        d = self.defs
        return bool(forms >> context.form & 1) or \
            (context.eddsa and bool(forms >> d["ISK_FMASK_EDDSA"] & 1))


class Job:
    def __init__(self, machine, context, operands, flags):
        self.machine = machine
        self.d = machine.defs
        self.ctx = context
        self.operands = list(operands) + [b""] * (4 - len(operands))
        self.desc_flags = flags
        self.form = 0
        self.cofactor = 0
        self.regs = [None] * self.d["ISK_NREGS"]
        self.flags = 0
        self.counters = [0, 0]
        self.stack = []
        self.streams = [None, None]
        self.index = [0, 0]
        self.digest_len = None
        self.status = 0
        self.result = {}
        self.counts = {"MMUL": 0, "ALU": 0, "AUX": 0, "CONTROL": 0, "LONG": 0}
        self.long_counts = {}
        self.binding = None
        self.exponent_length = None
        self.pieces_left = None
        self.piece_window = None
        self.steps = 0
        self.keys = {}
        self.key_slot = 0
        self.entropy = None
        self.trace = None
        self.redraws = 0
        self.blinded = []
        self.depths = {}
        self.flag_depths = {}
        self.floor = 0
        self.op_depth = 0
        self.chain = 0

    # Registers
    def modulus(self, msel):
        if msel not in self.ctx.moduli:
            raise MicrocodeError("modulus %s used before MODCHK" % "pn"[msel])
        return self.ctx.moduli[msel]

    def read(self, reg, nw):
        entry = self.regs[reg]
        if entry is None:
            raise MicrocodeError("r%d read before written" % reg)
        value, valid = entry
        self.op_depth = max(self.op_depth, self.depths.get(reg, 0))
        if nw > valid:
            raise MicrocodeError("r%d read over %d words, written over %d" % (reg, nw, valid))
        return value & ((1 << (64 * nw)) - 1)

    def write(self, reg, value, nw):
        if value < 0 or value >= 1 << (64 * nw):
            raise MicrocodeError("r%d write of %d words does not fit" % (reg, nw))
        self.regs[reg] = (value, -(-nw // 4) * 4)
        self.depths[reg] = self.op_depth

    def reduced(self, value, mod, what):
        if value >= mod.m:
            raise MicrocodeError("%s operand not reduced" % what)
        return value

    def set_flags(self, **values):
        for name, value in values.items():
            bit = self.d["ISK_FLAG_" + name.upper()]
            self.flag_depths[bit] = self.op_depth
            self.flags = (self.flags & ~(1 << bit)) | (int(bool(value)) << bit)

    def flag(self, bit):
        """A flag's value; its depth joins the micro-op that reads it."""
        self.op_depth = max(self.op_depth, self.flag_depths.get(bit, 0))
        return (self.flags >> bit) & 1

    def kill(self, name):
        raise JobKilled(self.d["ISK_ST_" + name])

    # Main loop
    def execute(self, pc):
        d = self.d
        try:
            while True:
                self.steps += 1
                if self.steps > STEP_LIMIT:
                    raise MicrocodeError("step limit")
                if pc not in self.machine.rom:
                    raise MicrocodeError("execution left the ROM at %d" % pc)
                word = self.machine.rom[pc]
                op = bits(word, d["ISK_UOP_OP"])
                name = self.machine.op_names.get(op)
                if name is None:
                    raise MicrocodeError("unknown op %#x at %d" % (op, pc))
                next_pc = self.step(pc, word, name)
                if next_pc is None:
                    return
                pc = next_pc
        except JobKilled as killed:
            self.status = killed.status
        except MicrocodeError as error:
            raise MicrocodeError("%s (at %d)" % (error, pc))

    def step(self, pc, word, name):
        d = self.d
        imm = bits(word, d["ISK_UOP_IMM"])
        dst = bits(word, d["ISK_UOP_DST"])
        srca = bits(word, d["ISK_UOP_SRCA"])
        srcb = bits(word, d["ISK_UOP_SRCB"])
        msel = (word >> d["ISK_UOP_MSEL"]) & 1
        xmode = bits(word, d["ISK_UOP_XMODE"])
        index = 0 if xmode == 0 else self.index[xmode - 1]
        if name != "CLD":
            srca += index
            if srca >= d["ISK_NREGS"]:
                raise MicrocodeError("indexed register out of range")
        if self.trace is not None:
            self.trace.append((pc, self.resolved(word, name, srca, imm, index, xmode)))
        self.op_depth = self.floor
        if name == "SEL":
            imm = self.select(imm)
        target = imm & 0xFFF
        op = d["ISK_UOP_" + name]
        if name in LONG_OPS:
            self.counts["LONG"] += 1
            self.long_op(name, dst, srca, srcb, imm, xmode)
            return pc + 1
        if op < 0x10:
            self.counts["CONTROL"] += 1
            return self.control(pc, name, imm, msel, target)
        if op == d["ISK_UOP_MMUL"]:
            self.counts["MMUL"] += 1
            mod = self.modulus(msel)
            a = self.reduced(self.read(srca, mod.nw), mod, "MMUL")
            b = self.reduced(self.read(srcb, mod.nw), mod, "MMUL")
            self.op_depth += 1
            self.chain = max(self.chain, self.op_depth)
            self.write(dst, a * b * mod.rinv % mod.m, mod.nw)
            return pc + 1
        if op < 0x20:
            self.counts["ALU"] += 1
            self.alu(name, dst, srca, srcb, msel, imm)
            return pc + 1
        self.counts["AUX"] += 1
        self.aux(name, dst, srca, srcb, msel, imm, index)
        return pc + 1

    def resolved(self, word, name, srca, imm, index, xmode):
        """The word as issued: index modes applied, a SEL's condition left as data.

        A long micro-op keeps its index mode too, because the table entry it
        picks is data to the lane, which reads every value in the same cycles.
        """
        d = self.d
        if not xmode or name in LONG_OPS:
            return word
        low = d["ISK_UOP_XMODE"][1]
        word &= ~(3 << low)
        if name == "CLD":
            field = (imm & 0x3F) + 2 * index
            return (word & ~0x3F) | field
        high, low = d["ISK_UOP_SRCA"]
        return (word & ~(((1 << (high - low + 1)) - 1) << low)) | (srca << low)

    def select(self, imm):
        d = self.d
        source = bits(imm, d["ISK_SEL_SRC"])
        if source == d["ISK_SELSRC_IMM"]:
            return imm
        if source == d["ISK_SELSRC_INDEX"]:
            stream = imm >> d["ISK_SEL_STREAM"] & 1
            if self.streams[stream] is None:
                raise MicrocodeError("SEL on the index of an empty stream")
            pick = self.index[stream] == bits(imm, d["ISK_SEL_IDX"])
        elif source == d["ISK_SELSRC_FLAG"]:
            pick = self.flag(bits(imm, d["ISK_SEL_FLAG"]))
        else:
            raise MicrocodeError("bad SEL source")
        pick_bit = d["ISK_SEL_PICK"]
        return (imm & ~(1 << pick_bit)) | (int(bool(pick)) << pick_bit)

    def control(self, pc, name, imm, msel, target):
        d = self.d
        if name == "NOP" or name == "SYNC":
            return pc + 1
        if name == "END":
            return None
        if name == "JMP":
            return target
        if name == "BR":
            taken = self.flag(bits(imm, d["ISK_CI_FLAG"])) != (imm >> 15 & 1)
            self.floor = self.op_depth
            return target if taken else pc + 1
        if name == "BRX":
            cond = bits(imm, d["ISK_CI_XCOND"])
            value = {
                d["ISK_XCOND_ACLASS_ZERO"]: self.ctx.aclass == d["ISK_ACLASS_ZERO"],
                d["ISK_XCOND_ACLASS_M3"]: self.ctx.aclass == d["ISK_ACLASS_M3"],
                d["ISK_XCOND_ACLASS_GEN"]: self.ctx.aclass == d["ISK_ACLASS_GEN"],
                d["ISK_XCOND_FULL_BUILD"]: self.machine.full,
                d["ISK_XCOND_MOD_N"]: bool(self.desc_flags >> d["ISK_DFLAG_MOD_N"] & 1),
                d["ISK_XCOND_Y_ODD"]: bool(self.desc_flags >> d["ISK_DFLAG_Y_ODD"] & 1),
                d["ISK_XCOND_FORM_E"]: self.form == d["ISK_FORM_EDWARDS"],
                d["ISK_XCOND_FORM_M"]: self.form == d["ISK_FORM_MONT"],
                d["ISK_XCOND_DERIVE"]: bool(self.desc_flags >> d["ISK_DFLAG_DERIVE"] & 1),
            }.get(cond)
            if value is None:
                raise MicrocodeError("unknown BRX condition")
            if cond <= 2 and self.ctx.aclass is None:
                raise MicrocodeError("a-class read before ACLASS")
            return target if value != bool(imm >> 15 & 1) else pc + 1
        if name == "CALL":
            if len(self.stack) == 4:
                raise MicrocodeError("return stack overflow")
            self.stack.append(pc + 1)
            return target
        if name == "RET":
            if not self.stack:
                raise MicrocodeError("return stack underflow")
            return self.stack.pop()
        if name == "LDCNT":
            source = bits(imm, d["ISK_CI_CSRC"])
            if source == d["ISK_CSRC_IMM"]:
                value = bits(imm, d["ISK_CI_COUNT"])
            elif source == d["ISK_CSRC_NW"]:
                value = self.modulus(msel).nw
            elif source == d["ISK_CSRC_BITLEN"]:
                value = self.modulus(msel).bitlen
            else:
                raise MicrocodeError("bad counter source")
            self.counters[imm >> d["ISK_CI_CNT"] & 1] = value
            return pc + 1
        if name == "LOOP":
            counter = imm >> d["ISK_CI_CNT"] & 1
            self.counters[counter] = (self.counters[counter] - 1) & 0xFFF
            return target if self.counters[counter] != 0 else pc + 1
        if name == "FAIL":
            self.status = bits(imm, d["ISK_CI_STATUS"])
            return None
        if name == "SETF":
            mask = imm & 0xFF
            self.flags = (self.flags & ~mask) | ((imm >> 8) & mask)
            for bit in range(8):
                if mask >> bit & 1:
                    self.flag_depths[bit] = self.op_depth
            return pc + 1
        raise MicrocodeError("unhandled control op %s" % name)

    def alu(self, name, dst, srca, srcb, msel, imm):
        mod = self.modulus(msel)
        nw, m = mod.nw, mod.m
        full = 1 << (64 * nw)

        def a():
            return self.read(srca, nw)

        def b():
            return self.read(srcb, nw)

        def ra():
            return self.reduced(a(), mod, name)

        def rb():
            return self.reduced(b(), mod, name)

        if name == "MADD":
            self.write(dst, (ra() + rb()) % m, nw)
        elif name == "MSUB":
            self.write(dst, (ra() - rb()) % m, nw)
        elif name == "MHALF":
            self.write(dst, ra() * pow(2, -1, m) % m, nw)
        elif name == "CMP":
            x, y = a(), b()
            self.set_flags(eq=x == y, lt=x < y, zero=x == 0)
        elif name == "MSML":
            self.write(dst, ra() * (2, 3, 4, 8)[imm & 3] % m, nw)
        elif name == "ADD":
            total = a() + b()
            self.set_flags(carry=total >= full)
            self.write(dst, total % full, nw)
        elif name == "SUB":
            x, y = a(), b()
            self.set_flags(lt=x < y, zero=x == y)
            self.write(dst, (x - y) % full, nw)
        elif name == "SHR":
            self.write(dst, a() >> 1, nw)
        elif name == "COPY":
            self.write(dst, a(), nw)
        elif name == "SEL":
            self.write(dst, a() if imm >> 8 & 1 else b(), nw)
        elif name == "MNEG":
            self.write(dst, (m - ra()) % m, nw)
        elif name == "SETI":
            self.write(dst, imm, nw)
        elif name == "CMPM":
            x = a()
            self.set_flags(eq=x == m, lt=x < m, zero=x == 0)
        else:
            raise MicrocodeError("unhandled ALU op %s" % name)

    def aux(self, name, dst, srca, srcb, msel, imm, index):
        d = self.d
        if name == "LOAD":
            self.load(dst, msel, imm)
        elif name == "STORE" and imm >> d["ISK_ST_LONG"] & 1:
            self.store_long(srca, srcb, imm)
        elif name == "STORE":
            mod = self.modulus(msel)
            length = (mod.bitlen + 7) // 8
            value = self.read(srca, mod.nw)
            if value >= 1 << (8 * length):
                raise MicrocodeError("STORE value wider than the modulus")
            offset = bits(imm, d["ISK_ST_ELEM"]) * length
            order = "little" if imm >> d["ISK_ST_LE"] & 1 else "big"
            for position, byte in enumerate(value.to_bytes(length, order)):
                self.result[offset + position] = byte
        elif name == "CLD":
            field = (imm & 0x3F) + 2 * index
            if field not in self.ctx.fields:
                raise MicrocodeError("CLD of unwritten field %d" % field)
            nw = self.modulus(msel).nw
            self.write(dst, self.ctx.fields[field], nw)
        elif name == "CST":
            nw = self.modulus(msel).nw
            self.ctx.fields[imm & 0x3F] = self.read(srca, nw)
        elif name == "PRE":
            self.pre(dst, srca, msel, imm)
        elif name == "SCAL":
            self.scal(dst, srca, msel, imm)
        elif name == "KLD":
            n = self.modulus(1)
            if msel != 1:
                raise MicrocodeError("KLD without msel n")
            if self.key_slot not in self.keys:
                self.kill("KEY_EMPTY")
            value = self.keys[self.key_slot]
            if value >= 1 << (64 * n.nw):
                self.kill("KEY_INVALID")
            self.write(dst, value, n.nw)
        elif name == "KST":
            n = self.modulus(1)
            if msel != 1:
                raise MicrocodeError("KST without msel n")
            self.keys[self.key_slot] = self.read(srca, n.nw)
        elif name == "RND":
            mod = self.modulus(msel)
            self.write(dst, self.random_below(mod), mod.nw)
        else:
            raise MicrocodeError("unhandled AUX op %s" % name)

    def random_below(self, mod):
        """bitlen(m) + 64 bits from whole words, least significant word first, mod m."""
        size = mod.bitlen + 64
        while True:
            value = 0
            for position in range(-(-size // 64)):
                value |= (self.entropy.take() & ((1 << 64) - 1)) << (64 * position)
            value = (value & ((1 << size) - 1)) % mod.m
            if value:
                return value
            self.redraws += 1

    def load(self, dst, msel, imm):
        d = self.d
        data = self.operands[bits(imm, d["ISK_LD_OPND"])]
        if imm >> d["ISK_LD_LONG"] & 1:
            self.load_long(dst, data, imm >> d["ISK_LD_ELEN"] & 1)
            return
        part = bits(imm, d["ISK_LD_PART"])
        kind = bits(imm, d["ISK_LD_KIND"])
        order = "little" if imm >> d["ISK_LD_LE"] & 1 else "big"
        if imm >> d["ISK_LD_EXACT"] & 1:
            length = (self.modulus(msel).bitlen + 7) // 8
            double = part != d["ISK_LD_PART_WHOLE"] or kind == d["ISK_LD_KIND_DIGEST"]
            if len(data) != length * (2 if double else 1):
                self.kill("RANGE")
        if part != d["ISK_LD_PART_WHOLE"]:
            if len(data) % 2:
                self.kill("RANGE")
            half = len(data) // 2
            data = data[:half] if part == d["ISK_LD_PART_HI"] else data[half:]
        if kind == d["ISK_LD_KIND_RAW"]:
            value = int.from_bytes(data, order)
            if value >= 1 << (64 * d["ISK_WORDS"]):
                self.kill("RANGE")
            self.write(dst, value, d["ISK_WORDS"])
            return
        mod = self.modulus(msel)
        if kind == d["ISK_LD_KIND_DIGEST"] and order == "little":
            keep = 8 * d["ISK_WORDS"]
            self.write(dst, int.from_bytes(data[:keep], "little"), d["ISK_WORDS"])
            return
        if kind == d["ISK_LD_KIND_DIGEST"]:
            keep = min(len(data), (self.modulus(1).bitlen + 7) // 8)
            self.digest_len = len(data)
            self.write(dst, int.from_bytes(data[:keep], "big"), mod.nw)
            return
        value = int.from_bytes(data, order)
        if value >= 1 << (64 * mod.nw):
            self.kill("SIG_INVALID" if kind == d["ISK_LD_KIND_SIG"] else "RANGE")
        self.write(dst, value, mod.nw)

    def pre(self, dst, srca, msel, imm):
        d = self.d
        sub = bits(imm, d["ISK_PR_SUB"])
        if sub == d["ISK_PR_MODCHK"]:
            value = self.read(srca, d["ISK_WORDS"])
            length = value.bit_length()
            if msel == 0:
                fine = 160 <= length <= 521
            else:
                fine = 160 <= length <= self.modulus(0).bitlen + 1
            if not fine or value % 2 == 0:
                self.kill("CTX_PARAM")
            mod = Modulus(value)
            self.ctx.moduli[msel] = mod
            self.write(dst, (1 << (64 * mod.nw)) % value, mod.nw)
        elif sub == d["ISK_PR_LCHK"]:
            self.long_check(dst, srca)
        elif sub == d["ISK_PR_ACLASS"]:
            p = self.modulus(0)
            a = self.read(srca, p.nw)
            self.ctx.aclass = (d["ISK_ACLASS_ZERO"] if a == 0 else
                               d["ISK_ACLASS_M3"] if a == p.m - 3 else d["ISK_ACLASS_GEN"])
        elif sub == d["ISK_PR_FORMCHK"]:
            p = self.modulus(0).m
            form = bits(self.desc_flags, d["ISK_DFLAG_FORM"])
            curve = form in (d["ISK_FORM_EDWARDS"], d["ISK_FORM_MONT"])
            if form not in (d["ISK_FORM_WEIER"], d["ISK_FORM_EDWARDS"], d["ISK_FORM_MONT"]) or \
                    (form == d["ISK_FORM_EDWARDS"] and p % 4 != 1) or \
                    (curve and self.cofactor == 0):
                self.kill("CTX_PARAM")
        elif sub == d["ISK_PR_HN"]:
            self.write(dst, self.cofactor * self.modulus(1).m, d["ISK_WORDS"])
        elif sub == d["ISK_PR_HASSE"]:
            p, n = self.modulus(0).m, self.modulus(1).m
            hn = self.read(srca, d["ISK_WORDS"])
            if (p + 1 - hn) ** 2 > 4 * p or n * n <= 16 * p:
                self.kill("CTX_PARAM")
        else:
            raise MicrocodeError("bad PRE sub-operation")

    def scal(self, dst, srca, msel, imm):
        d = self.d
        sub = bits(imm, d["ISK_SC_SUB"])
        stream = imm >> d["ISK_SC_STREAM"] & 1
        window = bits(imm, d["ISK_SC_WIN"])
        if sub == d["ISK_SC_NEXTD"]:
            self.next_digit(stream)
            return
        if sub == d["ISK_SC_LWIN"]:
            self.long_window(srca, window, imm >> d["ISK_SC_FIRST"] & 1)
            return
        n = self.modulus(1)
        if sub == d["ISK_SC_DIGEST"]:
            if self.digest_len is None:
                raise MicrocodeError("DIGEST without a digest LOAD")
            keep = min(self.digest_len, (n.bitlen + 7) // 8)
            value = self.read(srca, n.nw) >> max(0, 8 * keep - n.bitlen)
            if value >= n.m:
                value -= n.m
            self.write(dst, value, n.nw)
        elif sub == d["ISK_SC_RANGE"]:
            value = self.read(srca, n.nw)
            if not 1 <= value < n.m:
                self.kill("SIG_INVALID")
        elif sub == d["ISK_SC_WNAF"]:
            value = self.read(srca, n.nw)
            if value >= n.m:
                raise MicrocodeError("WNAF of a scalar not below n")
            digits = []
            while value:
                if value & 1:
                    digit = value % (1 << window)
                    if digit >= 1 << (window - 1):
                        digit -= 1 << window
                    value -= digit
                else:
                    digit = 0
                digits.append(digit)
                value >>= 1
            digits += [0] * (n.bitlen + 1 - len(digits))
            self.streams[stream] = ("wnaf", digits[::-1])
        elif sub == d["ISK_SC_FIXED"]:
            mod = self.modulus(msel)
            value = self.read(srca, mod.nw)
            count = -(-mod.bitlen // window)
            digits = [(value >> (window * k)) & ((1 << window) - 1) for k in range(count)]
            self.streams[stream] = ("fixed", digits[::-1])
        elif sub == d["ISK_SC_BLIND"]:
            value = self.read(srca, n.nw)
            if value >= n.m:
                raise MicrocodeError("BLIND of a scalar not below n")
            blind = self.entropy.take() & ((1 << 64) - 1)
            value += blind * n.m
            if value % 2 == 0:
                value += n.m
            count = -(-(n.bitlen + 65) // window) + 1
            self.streams[stream] = ("regular", regular_digits(value, window, count))
            self.blinded.append(value)
        else:
            raise MicrocodeError("bad SCAL sub-operation")

    def next_digit(self, stream):
        if self.streams[stream] is None:
            raise MicrocodeError("NEXTD on an empty stream")
        kind, digits = self.streams[stream]
        if not digits:
            self.set_flags(dend=1, dzero=1, dsign=0)
            return
        digit = digits.pop(0)
        self.set_flags(dend=0, dzero=digit == 0, dsign=digit < 0)
        if kind in ("wnaf", "regular"):
            self.index[stream] = (abs(digit) - 1) // 2 if digit else 0
        else:
            self.index[stream] = digit

    # Long operands in eight registers, word j in word j mod 8 of register base + j / 8
    def read_long(self, base, words):
        per = self.d["ISK_LONG_REG_WORDS"]
        value = 0
        for position in range(self.d["ISK_LONG_REGS"]):
            count = min(per, words - per * position)
            if count > 0:
                value |= self.read(base + position, count) << (64 * per * position)
        return value

    def write_long(self, base, value, words):
        per = self.d["ISK_LONG_REG_WORDS"]
        if value >= 1 << (64 * words):
            raise MicrocodeError("long value wider than %d words" % words)
        for position in range(self.d["ISK_LONG_REGS"]):
            count = min(per, words - per * position)
            if count > 0:
                chunk = value >> (64 * per * position) & ((1 << (64 * count)) - 1)
                self.write(base + position, chunk, count)

    def load_long(self, dst, data, effective):
        """Keep the low min(L, 512) bytes; a nonzero byte above them is RANGE."""
        keep = min(len(data), self.d["ISK_LONG_BYTES"])
        if any(data[:len(data) - keep]):
            self.kill("RANGE")
        self.write_long(dst, int.from_bytes(data[len(data) - keep:], "big"),
                        self.d["ISK_LONG_WORDS"])
        if effective:
            self.exponent_length = keep

    def store_long(self, srca, srcb, imm):
        d = self.d
        info = self.read_info(srcb)
        length = (info["bitlen"] + 7) // 8
        value = self.read_long(srca, -(-info["bitlen"] // 64))
        if value >= 1 << (8 * length):
            raise MicrocodeError("long STORE value wider than the modulus")
        offset = bits(imm, d["ISK_ST_ELEM"]) * length
        for position, byte in enumerate(value.to_bytes(length, "big")):
            self.result[offset + position] = byte

    def read_info(self, reg):
        d = self.d
        info = self.read(reg, 2)
        word = info >> 64
        return {"mprime": info & WORD_MASK, "nw": bits(word, d["ISK_LINFO_NW"]),
                "bitlen": bits(word, d["ISK_LINFO_BITLEN"])}

    def long_check(self, dst, srca):
        d = self.d
        value = self.read_long(srca, d["ISK_LONG_WORDS"])
        if value % 2 == 0 or value < 3:
            self.kill("MODULUS")
        nw = words_of(value)
        mprime = -pow(value, -1, 1 << 64) & WORD_MASK
        word = (nw << d["ISK_LINFO_NW"][1]) | (value.bit_length() << d["ISK_LINFO_BITLEN"][1])
        self.write(dst, mprime | word << 64, d["ISK_WORDS"])
        self.set_flags(zero=nw > d["ISK_LONG_HALF_WORDS"], carry=nw > d["ISK_LONG_W4_WORDS"])

    def long_window(self, srca, window, first):
        """Recode the next piece of the exponent into stream 0, most significant first."""
        if not 1 <= window <= 7:
            raise MicrocodeError("LWIN window out of range")
        if first:
            if self.exponent_length is None:
                raise MicrocodeError("LWIN without a LOAD with ELEN")
            self.pieces_left = -(-8 * self.exponent_length // window)
            self.piece_window = window
        elif self.pieces_left is None or window != self.piece_window:
            raise MicrocodeError("LWIN without FIRST at this window")
        left = self.pieces_left
        if left == 0:
            self.streams[0] = ("fixed", [])
            self.set_flags(zero=1)
            return
        size = (left - 1) % PIECE_DIGITS + 1
        value = self.read_long(srca, self.d["ISK_LONG_WORDS"])
        mask = (1 << window) - 1
        digits = [value >> (window * k) & mask for k in range(left - 1, left - 1 - size, -1)]
        self.streams[0] = ("fixed", digits)
        self.pieces_left = left - size
        self.set_flags(zero=0)

    # Long micro-ops on the bound region
    def long_op(self, name, dst, srca, srcb, imm, xmode):
        d = self.d
        if name != "LMUL":
            self.long_counts[name] = self.long_counts.get(name, 0) + 1
        if name == "LBIND":
            if self.binding is not None:
                raise MicrocodeError("second LBIND")
            info = self.read_info(srca)
            whole = imm >> d["ISK_LI_WHOLE"] & 1
            if not 1 <= info["nw"] <= d["ISK_LONG_WORDS"]:
                raise MicrocodeError("LBIND of %d words" % info["nw"])
            if info["nw"] > d["ISK_LONG_HALF_WORDS"] and not whole:
                raise MicrocodeError("LBIND of half a store for %d words" % info["nw"])
            self.binding = Binding(d, info["nw"], info["bitlen"], info["mprime"], whole)
            return
        bind = self.binding
        if bind is None:
            raise MicrocodeError("%s before LBIND" % name)
        for number in (dst, srca, srcb):
            if number >= bind.count:
                raise MicrocodeError("%s names value %d of a region of %d" % (
                    name, number, bind.count))
        nw = bind.nw
        if name == "LMVI":
            words = d["ISK_LONG_WORDS"] if imm >> d["ISK_LI_CHECK"] & 1 else 4 * bind.beats
            value = self.read_long(srca, words)
            if imm >> d["ISK_LI_CHECK"] & 1:
                self.set_flags(carry=value >> (64 * nw) != 0)
            self.put_value(dst, value & ((1 << (64 * nw)) - 1))
            return
        if name == "LCMP":
            a, b = self.get_value(srca), self.get_value(srcb)
            self.set_flags(eq=a == b, lt=a < b)
            return
        m, rinv = self.long_modulus()
        if name == "LMUL":
            a = self.get_value(srca, m)
            one = imm >> d["ISK_LI_ONE"] & 1
            b = 1 if one else self.get_value(srcb, m)
            kind = ("one" if one else "indexed" if xmode else
                    "square" if dst == srca == srcb else "plain")
            self.long_counts[kind] = self.long_counts.get(kind, 0) + 1
            self.put_value(dst, a * b * rinv % m)
        elif name == "LRMOD":
            self.put_value(dst, (1 << (64 * nw)) % m)
        elif name == "LDBL":
            self.put_value(dst, (self.get_value(srca, m) << nw) % m)
        elif name == "LCOPY":
            self.put_value(dst, self.get_value(srca, m))
        elif name == "LMVO":
            self.write_long(dst, self.get_value(srca, m), 4 * bind.beats)
        else:
            raise MicrocodeError("unhandled long op %s" % name)

    def get_value(self, number, below=None):
        if number not in self.binding.values:
            raise MicrocodeError("value %d read before written" % number)
        value = self.binding.values[number]
        if below is not None and value >= below:
            raise MicrocodeError("value %d not reduced" % number)
        return value

    def put_value(self, number, value):
        if value >= 1 << (64 * self.binding.nw):
            raise MicrocodeError("value %d wider than the binding" % number)
        self.binding.values[number] = value

    def long_modulus(self):
        """m is value 0, which must match the binding's N, bitlen(m) and m'."""
        bind = self.binding
        m = self.get_value(0)
        if bind.modulus != m:
            if m % 2 == 0 or m.bit_length() != bind.bitlen or words_of(m) != bind.nw or \
                    (m * bind.mprime + 1) & WORD_MASK:
                raise MicrocodeError("value 0 does not hold the bound modulus")
            bind.modulus = m
            bind.rinv = pow(1 << (64 * bind.nw), -1, m)
        return bind.modulus, bind.rinv


def result_bytes(job, count, length):
    out = bytearray()
    for position in range(count * length):
        if position not in job.result:
            raise MicrocodeError("result byte %d not written" % position)
        out.append(job.result[position])
    return bytes(out)
