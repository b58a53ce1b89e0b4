# =============================================================================
# chain.py : repair chain shift and check model
# =============================================================================

HEADER = 0x484D4200
HEADER_BITS = 32
CRC_POLY = 0xEDB88320
CHAINS = 4


def crc32(bits):
    """CRC-32 of a bit stream, one bit at a time, first bit first."""
    crc = 0xFFFFFFFF
    for bit in bits:
        crc = (crc >> 1) ^ (CRC_POLY if (crc ^ bit) & 1 else 0)
    return crc ^ 0xFFFFFFFF


def bits_of(value, count):
    """count bits of value, LSB first."""
    return [(value >> index) & 1 for index in range(count)]


def value_of(bits):
    return sum(bit << index for index, bit in enumerate(bits))


def members(descs, chain):
    """Collars of a chain from head to tail, ascending ID."""
    return [cid for cid, desc in enumerate(descs) if desc.chain == chain and desc.img_len]


def chain_length(descs, chain):
    return sum(descs[cid].img_len for cid in members(descs, chain))


def load_stream(descs, chain, images):
    """Bits shifted into the head by a load: the header, then the images of
    the collars from the tail back to the head, each from bit 0 up."""
    stream = bits_of(HEADER | chain, HEADER_BITS)
    for cid in reversed(members(descs, chain)):
        stream += bits_of(images[cid], descs[cid].img_len)
    return stream


class Chain:
    """Bit-level chain of one load. held maps collar to its image before the
    load, bit 0 nearest the collar's output."""

    def __init__(self, descs, chain, held):
        self.descs = descs
        self.chain = chain
        self.order = members(descs, chain)
        self.bits = {cid: bits_of(held[cid], descs[cid].img_len) for cid in self.order}
        self.returned = []
        self.edges = 0

    def output(self, cid):
        """Chain output of a collar in the present cycle."""
        return self.bits[cid][0]

    def shift(self, head_bit, forced=None):
        """One shift edge. forced maps a collar to the value its chain output
        is held at in the cycle before the edge."""
        forced = forced or {}
        outputs = {cid: forced.get(cid, self.output(cid)) for cid in self.order}
        entering = head_bit
        for cid in self.order:
            self.bits[cid] = self.bits[cid][1:] + [entering]
            entering = outputs[cid]
        self.returned.append(entering)
        self.edges += 1

    def image(self, cid):
        return value_of(self.bits[cid])

    def images(self):
        return {cid: self.image(cid) for cid in self.order}


def expected_return(descs, chain, held):
    """What the tail must return: the previous content, tail collar first,
    each from bit 0 up, followed by the header."""
    stream = []
    for cid in reversed(members(descs, chain)):
        stream += bits_of(held[cid], descs[cid].img_len)
    return stream + bits_of(HEADER | chain, HEADER_BITS)


def check(descs, chain, returned, loaded):
    """Chain check of the bits a tail returned, against the last loaded
    images (all zero after a clk reset)."""
    return crc32(returned) == crc32(expected_return(descs, chain, loaded))


def load(descs, chain, held, images, forced=None, loaded=None):
    """A whole load of one chain. forced maps a shift edge to {collar: value},
    loaded holds the images of the last load when the collars hold others.
    Returns (chain after the load, check passed)."""
    forced = forced or {}
    model = Chain(descs, chain, held)
    for edge, bit in enumerate(load_stream(descs, chain, images)):
        model.shift(bit, forced.get(edge))
    return model, check(descs, chain, model.returned, held if loaded is None else loaded)
