"""Model banks: items, stored codewords with injected errors, and the values a crossing uses."""

from . import core, spec
from .classifier import secded


class ModelError(Exception):
    """The case asks for something whose outcome is not defined."""


STATUS_CLEAN, STATUS_CORRECTED, STATUS_UNCORRECTABLE = range(3)


class Bank:
    """Items of one bank as loaded, in address order, with their injected flips.

    items maps an item address to its data; inject maps an address to (data flips, check flips),
    XORed into the codeword when the item is written. Column items with target 1 or 2 override
    the target-0 word of their fitter, because loads go in address order.
    """

    def __init__(self, items=None, inject=None):
        self.items = dict(items or {})
        self.inject = dict(inject or {})
        self._decoded = {}

    # Stored codewords

    def codeword(self, address):
        """(data, check) as stored for an item address."""
        width = spec.item_width(address)
        data = self.items[address] & spec.item_mask(address)
        check = secded.encode(data, width)
        flip_data, flip_check = self.inject.get(address, (0, 0))
        return data ^ (flip_data & spec.item_mask(address)), check ^ (flip_check & ((1 << secded.check_width(width)) - 1))

    def column_address(self, fitter, set_index, variant, column):
        """Address of the item that holds a fitter's column, or None when it was never loaded."""
        own = spec.const_address(1 + fitter, set_index, variant, column)
        if own in self.items:
            return own
        both = spec.const_address(0, set_index, variant, column)
        return both if both in self.items else None

    def readback(self, address):
        """Codeword that a MODEL_DATA read returns: a target-1 read shows fitter 0, target 2 fitter 1."""
        kind = spec.item_kind(address)
        if isinstance(kind, tuple):
            _, target, set_index, variant, column = kind
            stored = self.column_address(1 if target == 2 else 0, set_index, variant, column)
            if stored is None:
                raise ModelError(f"read-back of column {address:#06x}, never loaded")
            return self.codeword(stored)
        if address not in self.items:
            raise ModelError(f"read-back of item {address:#06x}, never loaded")
        return self.codeword(address)

    # Values used by the data path

    def decoded(self, address):
        """(value, status) of an item as a unit reads it; an uncorrectable word is used as stored."""
        if address not in self._decoded:
            if address not in self.items:
                raise ModelError(f"item {address:#06x} is read by a crossing but was never loaded")
            data, check = self.codeword(address)
            self._decoded[address] = secded.decode(data, check, spec.item_width(address))
        return self._decoded[address]

    def view(self):
        if not hasattr(self, "_view"):
            self._view = BankView(self)
        return self._view


class BankView:
    """Everything a crossing reads from one bank, decoded once."""

    def __init__(self, bank):
        self.bank = bank
        scalars = {address: bank.decoded(address) for address in spec.SCALARS}
        self.scalar = {address: value for address, (value, _) in scalars.items()}
        statuses = [status for _, status in scalars.values()]
        count = core.pattern_count_value(self.scalar[spec.PATTERN_COUNT])
        words, usable = [], []
        for p in range(count):
            value, status = bank.decoded(spec.PATTERN_BASE + p)
            words.append(value)
            usable.append(status != STATUS_UNCORRECTABLE)
            statuses.append(status)
        self.patterns = core.PatternTable(words, usable)
        # Scalars and every pattern below PATTERN_COUNT are read for every crossing
        self.sbe = STATUS_CORRECTED in statuses
        self.ecc = STATUS_UNCORRECTABLE in statuses
        self.ss_phi = [self.scalar[spec.SS_PHI + l] for l in range(spec.LAYERS)]
        self.ss_z = [self.scalar[spec.SS_Z + l] for l in range(spec.LAYERS)]
        self.cuts = [self.scalar[spec.CHI2_CUT + s] for s in range(spec.SETS)]
        self.generation = self.scalar[spec.GENERATION] & 0xFFFF
        self._columns = {}

    def columns(self, set_index, variant, fitter=None):
        """(seven columns of twelve values, usable, corrected) of a set and variant as a fitter reads
        them. Without a fitter both copies must hold the same codewords."""
        key = (set_index, variant, fitter)
        if key not in self._columns:
            fitters = range(spec.FITTERS) if fitter is None else [fitter]
            values, usable, corrected = [], True, False
            for c in range(spec.COLUMNS):
                addresses = [self.bank.column_address(f, set_index, variant, c) for f in fitters]
                if None in addresses:
                    raise ModelError(f"set {set_index} variant {variant} column {c} is fitted but not loaded")
                words = {self.bank.codeword(a) for a in addresses}
                if len(words) != 1:
                    raise ModelError(f"set {set_index} variant {variant} column {c} differs between the "
                                     "fitters, so the fitter of each slot must be given")
                value, status = self.bank.decoded(addresses[0])
                usable &= status != STATUS_UNCORRECTABLE
                corrected |= status == STATUS_CORRECTED
                values.append(core.column_values(value))
            self._columns[key] = (values, usable, corrected)
        return self._columns[key]
