// =============================================================================
// hmb_top.sv : Haast-MBISR subsystem top
// =============================================================================

module hmb_top
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter bit FAIL_LOG_EN = 1'b1,
    parameter bit FUSE_EN     = 1'b1,
    parameter bit TAP_EN      = 1'b1
) (
    // clock and reset
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [REG_AW-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,

    // IEEE 1149.1 TAP
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // eFuse macro
    output logic [FUSE_AW-1:0] efuse_addr,
    output logic               efuse_sense,
    input  logic               efuse_rvalid,
    input  logic [       31:0] efuse_rdata,
    output logic               efuse_prog,
    output logic [        4:0] efuse_bit,

    // status
    output logic repair_done,
    output logic busy,
    output logic irq,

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
  // Controller
  // ===========================================================================
  hmb_tbus_if #(.NUM_SLOTS(NUM_SLOTS)) lanes ();
  hmb_collar_bus_if #(.NUM_COLLARS(NUM_COLLARS)) hops ();
  hmb_chain_if chain ();

  hmb_ctrl #(
      .FAIL_LOG_EN(FAIL_LOG_EN),
      .FUSE_EN    (FUSE_EN),
      .TAP_EN     (TAP_EN)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .tck         (tck),
      .trst_n      (trst_n),
      .tms         (tms),
      .tdi         (tdi),
      .tdo         (tdo),
      .tdo_en      (tdo_en),
      .efuse_addr  (efuse_addr),
      .efuse_sense (efuse_sense),
      .efuse_rvalid(efuse_rvalid),
      .efuse_rdata (efuse_rdata),
      .efuse_prog  (efuse_prog),
      .efuse_bit   (efuse_bit),
      .busy        (busy),
      .irq         (irq),
      .lanes       (lanes.ctrl),
      .chain       (chain.rdist)
  );

  assign repair_done = chain.repair_done;

  // ===========================================================================
  // Test bus
  // ===========================================================================
  hmb_tbus u_tbus (
      .clk  (clk),
      .rst_n(rst_n),
      .lanes(lanes.bus),
      .hops (hops.bus)
  );

  // ===========================================================================
  // Collars and repair chains
  // ===========================================================================
  logic [NUM_COLLARS-1:0] chain_so;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_collar
    localparam desc_t DESC = desc_of(COLLAR_W'(c));
    localparam int unsigned PREV = chain_prev(c);

    hmb_collar_if cbus ();

    assign cbus.cmd         = hops.cmd[c];
    assign hops.fail[c]     = cbus.fail;
    assign cbus.chain_shift = chain.shift[DESC.chain];
    assign cbus.repair_done = chain.repair_done;
    assign chain_so[c]      = cbus.chain_so;

    if (PREV == NUM_COLLARS) begin : g_head
      assign cbus.chain_si = chain.head[DESC.chain];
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

  for (genvar k = 0; k < NUM_CHAINS; k++) begin : g_tail
    localparam int unsigned LAST = chain_last(k);

    if (LAST == NUM_COLLARS) begin : g_empty
      assign chain.tail[k] = chain.head[k];
    end else begin : g_used
      assign chain.tail[k] = chain_so[LAST];
    end
  end

endmodule
