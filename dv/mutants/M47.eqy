# =============================================================================
# M47.eqy : pad sink of the single-port RAM wrapper
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one.

[gold]
read_slang -D HMB_RAM_MACROS gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/hmb_ram_1rw.sv gold/dv/mutants/hmb_ram_1rw_eqy.sv --top hmb_ram_1rw_eqy

[gate]
read_slang -D HMB_RAM_MACROS gate/rtl/common/macros/fakeregfile_32x46.sv gate/rtl/common/macros/fakeregfile_64x64.sv gate/rtl/common/macros/fakeregfile_128x64.sv gate/rtl/common/macros/fakeram7_256x34.sv gate/rtl/common/hmb_ram_1rw.sv gold/dv/mutants/hmb_ram_1rw_eqy.sv --top hmb_ram_1rw_eqy

# The macro models drive x on a read data port without a read, and eqy lets
# an x match any value, so a wrong read enable would pass. Every x is set to
# zero on both sides to avoid that.
[script]
prep -top hmb_ram_1rw_eqy
flatten
setundef -zero
memory -nomap

# one partition for the whole set instead of one per net
[collect *]
group *

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
