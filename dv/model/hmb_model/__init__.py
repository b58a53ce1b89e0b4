# =============================================================================
# __init__.py : Haast-MBISR transaction-level reference model
# =============================================================================

from .descriptor import BUILDS, Descriptor, build_descriptors, descriptor
from .microcode import (ALGORITHMS, Element, decode, decode_program, encode,
                        encode_program, load_image, load_program, parse)
from .march import Op, expand, expected_word, op_count
