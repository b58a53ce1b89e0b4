# =============================================================================
# M50.eqy : 128x64 macro read enable against the unmutated file
# =============================================================================
# run.py links gold/ to the unmutated copy and gate/ to the mutated one. The
# repair register file is read with its array in register file macros.

[gold]
read_slang -D HMB_RAM_MACROS gold/rtl/pkg/hmb_pkg.sv gold/rtl/build/test/hmb_build_pkg.sv gold/rtl/if/hmb_rrf_if.sv gold/rtl/if/hmb_load_if.sv gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/hmb_ram_1rw.sv gold/rtl/rrf/hmb_rrf.sv gold/dv/mutants/hmb_rrf_eqy.sv --top hmb_rrf_eqy

[gate]
read_slang -D HMB_RAM_MACROS gate/rtl/pkg/hmb_pkg.sv gate/rtl/build/test/hmb_build_pkg.sv gate/rtl/if/hmb_rrf_if.sv gate/rtl/if/hmb_load_if.sv gate/rtl/common/macros/fakeregfile_32x46.sv gate/rtl/common/macros/fakeregfile_64x64.sv gate/rtl/common/macros/fakeregfile_128x64.sv gate/rtl/common/macros/fakeram7_256x34.sv gate/rtl/common/hmb_ram_1rw.sv gate/rtl/rrf/hmb_rrf.sv gold/dv/mutants/hmb_rrf_eqy.sv --top hmb_rrf_eqy

[script]
prep -top hmb_rrf_eqy
flatten
memory -nomap

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
