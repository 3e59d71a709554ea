from dataclasses import dataclass

import numpy as np

REGS_PER_CCE = 6
LLRS_PER_REG = 18
LLRS_PER_CCE = REGS_PER_CCE * LLRS_PER_REG
SUBCARRIERS_PER_RB = 12
DMRS_SUBCARRIERS = (1, 5, 9)
STORE_CCES = 128
SHIFT_MAX = 274  # largest n_shift of 3GPP TS 38.211 section 7.3.2.2


@dataclass(frozen=True)
class Coreset:
    store_base: int = 0
    cce_count: int = 0
    duration: int = 1
    bundle: int = 6
    interleaved: bool = False
    r: int = 2
    shift: int = 0

    def geom_register(self):
        fields = ((self.store_base, 0x7F), (self.cce_count, 0xFF), (self.duration, 0x3),
                  (self.bundle, 0x7), (self.r, 0x7))
        if any(value < 0 or value > limit for value, limit in fields):
            raise ValueError(f"CORESET field outside its register bits: {self}")
        return (
            (self.store_base & 0x7F)
            | (self.cce_count & 0xFF) << 8
            | (self.duration & 0x3) << 16
            | (self.bundle & 0x7) << 20
            | int(self.interleaved) << 24
            | (self.r & 0x7) << 28
        )

    @property
    def bundle_size(self):
        return self.bundle if self.interleaved else REGS_PER_CCE

    @property
    def reg_count(self):
        return REGS_PER_CCE * self.cce_count

    def valid_geometry(self):
        """The CORESET checks that make an entry INVALID."""
        if self.cce_count == 0 or self.store_base + self.cce_count > STORE_CCES:
            return False
        if not 1 <= self.duration <= 3:
            return False
        # A CORESET spans a multiple of six resource blocks in every symbol
        if self.cce_count % self.duration:
            return False
        if not self.interleaved:
            return True
        bundles = (2, 6) if self.duration == 1 else (self.duration, 6)
        if self.r not in (2, 3, 6) or self.bundle not in bundles:
            return False
        if self.shift > SHIFT_MAX:
            return False
        return self.reg_count % (self.bundle * self.r) == 0

    def bundle_map(self, x):
        """CCE-to-REG bundle mapping f(x) of 3GPP TS 38.211 section 7.3.2.2."""
        if not self.interleaved:
            return x
        bundles = self.reg_count // self.bundle
        columns = bundles // self.r
        c, r = divmod(x, self.r)
        return (r * columns + c + self.shift) % bundles

    def cce_regs(self, cce):
        """CORESET REG of word w = 0 .. 5 of CORESET CCE j, the stream word order."""
        size = self.bundle_size
        regs = []
        for word in range(REGS_PER_CCE):
            bundle = self.bundle_map(REGS_PER_CCE * cce // size + word // size)
            regs.append(bundle * size + word % size)
        return regs

    def candidate_regs(self, first_cce, al):
        """Candidate REGs in increasing symbol, then resource block (section 7.3.2.5)."""
        regs = [reg for cce in range(first_cce, first_cce + al) for reg in self.cce_regs(cce)]
        return sorted(regs, key=lambda reg: (reg % self.duration, reg // self.duration))


# RECEIVER GATHER

def gather(coreset, store, first_cce, al):
    """E stored LLRs of a candidate in 3GPP order; store is indexed [store CCE, word, LLR]."""
    location = {}
    for cce in range(first_cce, first_cce + al):
        for word, reg in enumerate(coreset.cce_regs(cce)):
            location[reg] = (coreset.store_base + cce, word)
    ordered = [store[location[reg]] for reg in coreset.candidate_regs(first_cce, al)]
    return np.concatenate(ordered)


# DEMAPPER

class ResourceGrid:
    """CORESET resource elements, two LLRs each, indexed [symbol, subcarrier]."""

    def __init__(self, coreset, rng, noise=6.0):
        self.coreset = coreset
        self.rbs = coreset.reg_count // coreset.duration
        shape = (coreset.duration, self.rbs * SUBCARRIERS_PER_RB, 2)
        self.llrs = np.clip(np.rint(rng.normal(0.0, noise, shape)), -127, 127).astype(np.int64)

    def place(self, first_cce, al, llrs):
        """Map a candidate's LLR pairs on its REs, increasing subcarrier first, then symbol."""
        coreset = self.coreset
        used = set()
        for cce in range(first_cce, first_cce + al):
            used.update(coreset.cce_regs(cce))
        pairs = np.asarray(llrs).reshape(-1, 2)
        count = 0
        for symbol in range(coreset.duration):
            for subcarrier in range(self.rbs * SUBCARRIERS_PER_RB):
                rb, tone = divmod(subcarrier, SUBCARRIERS_PER_RB)
                if rb * coreset.duration + symbol not in used or tone in DMRS_SUBCARRIERS:
                    continue
                self.llrs[symbol, subcarrier] = pairs[count]
                count += 1
        if count != pairs.shape[0]:
            raise ValueError("candidate size does not match its REGs")

    def reg_llrs(self, reg):
        rb, symbol = divmod(reg, self.coreset.duration)
        tones = [t for t in range(SUBCARRIERS_PER_RB) if t not in DMRS_SUBCARRIERS]
        start = rb * SUBCARRIERS_PER_RB
        return self.llrs[symbol, [start + t for t in tones]].reshape(-1)

    def packet(self, cce):
        """108 stream LLRs of CORESET CCE j."""
        return np.concatenate([self.reg_llrs(reg) for reg in self.coreset.cce_regs(cce)])
