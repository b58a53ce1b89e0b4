# =============================================================================
# ra1_same.eqy : RA1 slice 0 netlist against slice 1
# =============================================================================

# The models hold no flops and name their ports alone, so eqy pairs the
# ports and each partition is the input cone of one output.
[gold]
read_rtlil ra1_0.il

[gate]
read_rtlil ra1_1.il

[strategy sat]
use sat
depth 1
