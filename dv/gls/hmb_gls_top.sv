// =============================================================================
// hmb_gls_top.sv : netlist testbench top for Icarus
// =============================================================================

// The synthesized hmb_top has no parameters and no package, so the widths and
// the per-collar geometry come in as parameters from the reference model's
// descriptor table. The port names follow hmb_tb_top.
module hmb_gls_top #(
  parameter int unsigned NUM_COLLARS  = 16,
  parameter int unsigned PORT_AW      = 10,
  parameter int unsigned PORT_DW      = 32,
  parameter int unsigned FUSE_AW      = 8,
  parameter int unsigned FUSE_RECORDS = 256,
  parameter int unsigned SENSE_LAT    = 2,
  parameter int unsigned FAULT_W      = 67,

  // descriptor columns, collar c at bits [c*W +: W]
  parameter logic [NUM_COLLARS*16-1:0] ROWS_TABLE       = '0,
  parameter logic [NUM_COLLARS*4-1:0]  MUX_LOG2_TABLE   = '0,
  parameter logic [NUM_COLLARS*8-1:0]  WIDTH_TABLE      = '0,
  parameter logic [NUM_COLLARS*2-1:0]  READ_LAT_TABLE   = '0,
  parameter logic [NUM_COLLARS*3-1:0]  SPARE_ROWS_TABLE = '0,
  parameter logic [NUM_COLLARS*3-1:0]  SPARE_COLS_TABLE = '0
) (
  // clock and reset
  input  logic                                   clk,
  input  logic                                   rst_n,

  // APB4
  input  logic                                   psel,
  input  logic                                   penable,
  input  logic                                   pwrite,
  input  logic [11:0]                            paddr,
  input  logic [31:0]                            pwdata,
  input  logic [3:0]                             pstrb,
  input  logic [2:0]                             pprot,
  output logic [31:0]                            prdata,
  output logic                                   pready,
  output logic                                   pslverr,

  // TAP
  input  logic                                   tck,
  input  logic                                   trst_n,
  input  logic                                   tms,
  input  logic                                   tdi,
  output logic                                   tdo,
  output logic                                   tdo_en,

  // eFuse
  output logic [FUSE_AW-1:0]                     efuse_addr,
  output logic                                   efuse_sense,
  output logic                                   efuse_prog,
  output logic [4:0]                             efuse_bit,
  output logic                                   efuse_rvalid,
  output logic [31:0]                            efuse_rdata,

  // status
  output logic                                   repair_done,
  output logic                                   busy,
  output logic                                   irq,

  // functional ports
  input  logic [NUM_COLLARS-1:0]                 func_req,
  input  logic [NUM_COLLARS-1:0]                 func_we,
  input  logic [NUM_COLLARS*PORT_AW-1:0]         func_addr,
  input  logic [NUM_COLLARS*PORT_DW-1:0]         func_wdata,
  input  logic [NUM_COLLARS*PORT_DW-1:0]         func_wmask,
  output logic [NUM_COLLARS*PORT_DW-1:0]         func_rdata,
  output logic [NUM_COLLARS-1:0]                 func_busy,

  // SRAM ports, observed
  output logic [NUM_COLLARS-1:0]                 mem_req,
  output logic [NUM_COLLARS-1:0]                 mem_we,
  output logic [NUM_COLLARS*PORT_AW-1:0]         mem_addr,
  output logic [NUM_COLLARS-1:0]                 mem_spare_row_en,
  output logic [NUM_COLLARS*2-1:0]               mem_spare_row,
  output logic [NUM_COLLARS*(PORT_DW+4)-1:0]     mem_wdata,
  output logic [NUM_COLLARS*(PORT_DW+4)-1:0]     mem_wmask,
  output logic [NUM_COLLARS*(PORT_DW+4)-1:0]     mem_rdata,

  // eFuse preload, stuck bits and backdoor read
  input  logic                                   efuse_preload_we,
  input  logic                                   efuse_preload_stuck,
  input  logic [FUSE_AW-1:0]                     efuse_preload_addr,
  input  logic [31:0]                            efuse_preload_data,
  input  logic [FUSE_AW-1:0]                     efuse_peek_addr,
  output logic [31:0]                            efuse_peek_data,
  output logic [31:0]                            efuse_peek_stuck,

  // fault table load
  input  logic                                   fault_we,
  input  logic                                   fault_clear,
  input  logic [7:0]                             fault_collar,
  input  logic [3:0]                             fault_index,
  input  logic [FAULT_W-1:0]                     fault_data,

  // model checks
  output logic [15:0]                            sram_errors,
  output logic [7:0]                             efuse_errors,
  output logic [7:0]                             efuse_shorts,
  output logic [15:0]                            efuse_blows
);

  localparam int unsigned PORT_MDW = PORT_DW + 4;

  // ===========================================================================
  // eFuse macro
  // ===========================================================================
  hmb_efuse_model #(
    .RECORDS   (FUSE_RECORDS),
    .ADDR_W    (FUSE_AW),
    .SENSE_LAT (SENSE_LAT)
  ) u_efuse (
    .clk           (clk),
    .addr          (efuse_addr),
    .sense         (efuse_sense),
    .rvalid        (efuse_rvalid),
    .rdata         (efuse_rdata),
    .prog          (efuse_prog),
    .prog_bit      (efuse_bit),
    .preload_we    (efuse_preload_we),
    .preload_stuck (efuse_preload_stuck),
    .preload_addr  (efuse_preload_addr),
    .preload_data  (efuse_preload_data),
    .peek_addr     (efuse_peek_addr),
    .peek_data     (efuse_peek_data),
    .peek_stuck    (efuse_peek_stuck),
    .error_count   (efuse_errors),
    .short_count   (efuse_shorts),
    .blow_count    (efuse_blows)
  );

  // ===========================================================================
  // Netlist
  // ===========================================================================
  hmb_top u_top (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .tck              (tck),
    .trst_n           (trst_n),
    .tms              (tms),
    .tdi              (tdi),
    .tdo              (tdo),
    .tdo_en           (tdo_en),
    .efuse_addr       (efuse_addr),
    .efuse_sense      (efuse_sense),
    .efuse_rvalid     (efuse_rvalid),
    .efuse_rdata      (efuse_rdata),
    .efuse_prog       (efuse_prog),
    .efuse_bit        (efuse_bit),
    .repair_done      (repair_done),
    .busy             (busy),
    .irq              (irq),
    .func_req         (func_req),
    .func_we          (func_we),
    .func_addr        (func_addr),
    .func_wdata       (func_wdata),
    .func_wmask       (func_wmask),
    .func_rdata       (func_rdata),
    .func_busy        (func_busy),
    .mem_req          (mem_req),
    .mem_we           (mem_we),
    .mem_addr         (mem_addr),
    .mem_spare_row_en (mem_spare_row_en),
    .mem_spare_row    (mem_spare_row),
    .mem_wdata        (mem_wdata),
    .mem_wmask        (mem_wmask),
    .mem_rdata        (mem_rdata)
  );

  // ===========================================================================
  // SRAM models
  // ===========================================================================
  logic [NUM_COLLARS*8-1:0] model_errors;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_sram
    hmb_gls_sram #(
      .ROWS       (ROWS_TABLE[c*16+:16]),
      .MUX_LOG2   (MUX_LOG2_TABLE[c*4+:4]),
      .WIDTH      (WIDTH_TABLE[c*8+:8]),
      .READ_LAT   (READ_LAT_TABLE[c*2+:2]),
      .SPARE_ROWS (SPARE_ROWS_TABLE[c*3+:3]),
      .SPARE_COLS (SPARE_COLS_TABLE[c*3+:3]),
      .PORT_AW    (PORT_AW),
      .PORT_DW    (PORT_DW),
      .FAULT_W    (FAULT_W),
      .SEED       (c + 1)
    ) u_sram (
      .clk          (clk),
      .req          (mem_req[c]),
      .we           (mem_we[c]),
      .addr         (mem_addr[c*PORT_AW+:PORT_AW]),
      .spare_row_en (mem_spare_row_en[c]),
      .spare_row    (mem_spare_row[c*2+:2]),
      .wdata        (mem_wdata[c*PORT_MDW+:PORT_MDW]),
      .wmask        (mem_wmask[c*PORT_MDW+:PORT_MDW]),
      .rdata        (mem_rdata[c*PORT_MDW+:PORT_MDW]),
      .fault_we     (fault_we && fault_collar == 8'(c)),
      .fault_clear  (fault_clear),
      .fault_index  (fault_index),
      .fault_data   (fault_data),
      .error_count  (model_errors[c*8+:8])
    );
  end

  // ===========================================================================
  // Model error total
  // ===========================================================================
  always_comb begin
    sram_errors = '0;
    for (int c = 0; c < NUM_COLLARS; c++) begin
      sram_errors = sram_errors + 16'(model_errors[c*8+:8]);
    end
  end

endmodule
