// =============================================================================
// hmb_fuse.sv : eFuse sense, merge and program controller
// =============================================================================

module hmb_fuse
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmb_fuse_if.fuse    fuse,
    hmb_rrf_if.req_port rrf,
    hmb_load_if.mon     load,

    // eFuse macro
    output logic [FUSE_AW-1:0] efuse_addr,
    output logic               efuse_sense,
    input  logic               efuse_rvalid,
    input  logic [       31:0] efuse_rdata,
    output logic               efuse_prog,
    output logic [        4:0] efuse_bit
);

endmodule
