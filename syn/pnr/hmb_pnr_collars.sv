// =============================================================================
// hmb_pnr_collars.sv : plain-port layout wrapper of the collars and chains
// =============================================================================

module hmb_pnr_collars
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // test bus hops
    input  cmd_t  [NUM_COLLARS-1:0] hop_cmd,
    output fail_t [NUM_COLLARS-1:0] hop_fail,

    // repair chains
    input  logic [NUM_CHAINS-1:0] chain_shift,
    input  logic [NUM_CHAINS-1:0] chain_head,
    output logic [NUM_CHAINS-1:0] chain_tail,
    input  logic                  repair_done,

    // functional ports, one per collar
    input  logic [NUM_COLLARS-1:0]              func_req,
    input  logic [NUM_COLLARS-1:0]              func_we,
    input  logic [NUM_COLLARS-1:0][PORT_AW-1:0] func_addr,
    input  logic [NUM_COLLARS-1:0][PORT_DW-1:0] func_wdata,
    input  logic [NUM_COLLARS-1:0][PORT_DW-1:0] func_wmask,
    output logic [NUM_COLLARS-1:0][PORT_DW-1:0] func_rdata,
    output logic [NUM_COLLARS-1:0]              func_busy,

    // SRAM macro ports, one per collar
    output logic [NUM_COLLARS-1:0]               mem_req,
    output logic [NUM_COLLARS-1:0]               mem_we,
    output logic [NUM_COLLARS-1:0][ PORT_AW-1:0] mem_addr,
    output logic [NUM_COLLARS-1:0]               mem_spare_row_en,
    output logic [NUM_COLLARS-1:0][ SPARE_W-1:0] mem_spare_row,
    output logic [NUM_COLLARS-1:0][PORT_MDW-1:0] mem_wdata,
    output logic [NUM_COLLARS-1:0][PORT_MDW-1:0] mem_wmask,
    input  logic [NUM_COLLARS-1:0][PORT_MDW-1:0] mem_rdata
);

  // ===========================================================================
  // Collars
  // ===========================================================================
  // The chain links follow hmb_top.
  logic [NUM_COLLARS-1:0] chain_so;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_collar
    localparam desc_t DESC = desc_of(COLLAR_W'(c));
    localparam int unsigned PREV = chain_prev(c);

    hmb_collar_if cbus ();

    assign cbus.cmd         = hop_cmd[c];
    assign hop_fail[c]      = cbus.fail;
    assign cbus.chain_shift = chain_shift[DESC.chain];
    assign cbus.repair_done = repair_done;
    assign chain_so[c]      = cbus.chain_so;

    if (PREV == NUM_COLLARS) begin : g_head
      assign cbus.chain_si = chain_head[DESC.chain];
    end else begin : g_link
      assign cbus.chain_si = chain_so[PREV];
    end

    hmb_collar #(
        .GEOM(geom_of(DESC))
    ) u_collar (
        .clk             (clk),
        .rst_n           (rst_n),
        .collar_id       (COLLAR_W'(c)),
        .bus             (cbus.collar),
        .func_req        (func_req[c]),
        .func_we         (func_we[c]),
        .func_addr       (func_addr[c]),
        .func_wdata      (func_wdata[c]),
        .func_wmask      (func_wmask[c]),
        .func_rdata      (func_rdata[c]),
        .func_busy       (func_busy[c]),
        .mem_req         (mem_req[c]),
        .mem_we          (mem_we[c]),
        .mem_addr        (mem_addr[c]),
        .mem_spare_row_en(mem_spare_row_en[c]),
        .mem_spare_row   (mem_spare_row[c]),
        .mem_wdata       (mem_wdata[c]),
        .mem_wmask       (mem_wmask[c]),
        .mem_rdata       (mem_rdata[c])
    );
  end

  // ===========================================================================
  // Chain tails
  // ===========================================================================
  for (genvar k = 0; k < NUM_CHAINS; k++) begin : g_tail
    localparam int unsigned LAST = chain_last(k);

    if (LAST == NUM_COLLARS) begin : g_empty
      assign chain_tail[k] = chain_head[k];
    end else begin : g_used
      assign chain_tail[k] = chain_so[LAST];
    end
  end

endmodule
