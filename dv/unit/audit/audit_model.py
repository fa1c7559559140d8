# Page audit reference model

from dataclasses import dataclass, field


@dataclass
class Geometry:
    banks: int
    pages_per_bank: int

    @property
    def pages(self):
        return self.banks * self.pages_per_bank

    @property
    def index_bits(self):
        return (self.pages_per_bank - 1).bit_length()

    @property
    def pages_per_word(self):
        return 32 if self.pages_per_bank >= 64 else self.pages_per_bank // 2

    def bank(self, page):
        return page >> self.index_bits

    def index(self, page):
        return page & (self.pages_per_bank - 1)

    def page(self, bank, index):
        return (bank << self.index_bits) | index

    def word(self, page):
        return self.index(page) // self.pages_per_word


@dataclass
class AuditModel:
    """Page state as the specification defines it: allocated pages with the epoch of their frame."""

    geometry: Geometry
    allocated: dict = field(default_factory=dict)
    double_allocs: int = 0
    double_frees: int = 0
    first_fault: tuple | None = None
    epoch: int = 0
    live: list = field(default_factory=lambda: [0, 0])

    def reset(self):
        # Every page reads free after a reset, whatever the memories hold
        self.allocated.clear()
        self.double_allocs = 0
        self.double_frees = 0
        self.first_fault = None
        self.epoch = 0
        self.live = [0, 0]

    def fault(self, page, free):
        if self.first_fault is None:
            self.first_fault = (page, free)

    def allocate(self, page, epoch):
        """Return True when the allocation is refused as a double allocation."""
        if page in self.allocated:
            self.double_allocs += 1
            self.fault(page, False)
            return True
        self.allocated[page] = epoch
        return False

    def reported_allocated(self, refusals_in_flight, frees_in_flight):
        """Allocated count as the unit reports it: an allocation from the cycle after it is taken, a refused one
        until its verdict, a free from its verdict, and never more than the page total."""
        return min(self.geometry.pages, len(self.allocated) + refusals_in_flight + frees_in_flight)

    def free(self, page):
        """Return True when the free is refused as a double free."""
        if page not in self.allocated:
            self.double_frees += 1
            self.fault(page, True)
            return True
        del self.allocated[page]
        return False

    def entry(self, page):
        """A page entering a cache must be free; an allocated one is refused as a double allocation."""
        if page in self.allocated:
            self.double_allocs += 1
            self.fault(page, False)
            return True
        return False

    def leaked(self, epoch, banks_awake, bumps):
        """Pages a sweep of the given old epoch must free."""
        return {
            page
            for page, mark in self.allocated.items()
            if mark == epoch and self.geometry.bank(page) in banks_awake
            and self.geometry.index(page) < bumps[self.geometry.bank(page)]
        }

    def free_below_bump(self, bank, bump):
        """Pages a rebuild of the bank must push."""
        return {
            self.geometry.page(bank, index)
            for index in range(bump) if self.geometry.page(bank, index) not in self.allocated
        }
