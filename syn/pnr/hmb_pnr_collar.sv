// =============================================================================
// hmb_pnr_collar.sv : plain-port layout wrapper of one collar
// =============================================================================
// INDEX names the collar of the build. The collar ID input is tied to it, as
// in hmb_top, and the chain input and output are the collar's own chain links.

module hmb_pnr_collar
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // test bus hop
    input  cmd_t  hop_cmd,
    output fail_t hop_fail,

    // repair chain
    input  logic chain_shift,
    input  logic chain_si,
    output logic chain_so,
    input  logic repair_done,

    // functional port
    input  logic               func_req,
    input  logic               func_we,
    input  logic [PORT_AW-1:0] func_addr,
    input  logic [PORT_DW-1:0] func_wdata,
    input  logic [PORT_DW-1:0] func_wmask,
    output logic [PORT_DW-1:0] func_rdata,
    output logic               func_busy,

    // SRAM macro port
    output logic                mem_req,
    output logic                mem_we,
    output logic [ PORT_AW-1:0] mem_addr,
    output logic                mem_spare_row_en,
    output logic [ SPARE_W-1:0] mem_spare_row,
    output logic [PORT_MDW-1:0] mem_wdata,
    output logic [PORT_MDW-1:0] mem_wmask,
    input  logic [PORT_MDW-1:0] mem_rdata
);

  localparam desc_t DESC = desc_of(COLLAR_W'(INDEX));

  hmb_collar_if cbus ();

  assign cbus.cmd         = hop_cmd;
  assign hop_fail         = cbus.fail;
  assign cbus.chain_shift = chain_shift;
  assign cbus.chain_si    = chain_si;
  assign cbus.repair_done = repair_done;
  assign chain_so         = cbus.chain_so;

  hmb_collar #(
      .GEOM(geom_of(DESC))
  ) u_collar (
      .clk             (clk),
      .rst_n           (rst_n),
      .collar_id       (COLLAR_W'(INDEX)),
      .bus             (cbus.collar),
      .func_req        (func_req),
      .func_we         (func_we),
      .func_addr       (func_addr),
      .func_wdata      (func_wdata),
      .func_wmask      (func_wmask),
      .func_rdata      (func_rdata),
      .func_busy       (func_busy),
      .mem_req         (mem_req),
      .mem_we          (mem_we),
      .mem_addr        (mem_addr),
      .mem_spare_row_en(mem_spare_row_en),
      .mem_spare_row   (mem_spare_row),
      .mem_wdata       (mem_wdata),
      .mem_wmask       (mem_wmask),
      .mem_rdata       (mem_rdata)
  );

endmodule
