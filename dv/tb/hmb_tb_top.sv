// =============================================================================
// hmb_tb_top.sv : testbench top with SRAM and eFuse models
// =============================================================================

module hmb_tb_top
  import hmb_pkg::*;
  import hmb_build_pkg::*;
  import hmb_tb_pkg::*;
#(
  parameter bit          WITH_SRAM       = 1'b1,
  parameter bit          FAIL_LOG_EN     = 1'b1,
  parameter bit          FUSE_EN         = 1'b1,
  parameter bit          TAP_EN          = 1'b1,
  parameter int unsigned EFUSE_SENSE_LAT = 2
) (
  // clock and reset
  input  logic                                 clk,
  input  logic                                 rst_n,

  // APB4
  input  logic                                 psel,
  input  logic                                 penable,
  input  logic                                 pwrite,
  input  logic [REG_AW-1:0]                    paddr,
  input  logic [31:0]                          pwdata,
  input  logic [3:0]                           pstrb,
  input  logic [2:0]                           pprot,
  output logic [31:0]                          prdata,
  output logic                                 pready,
  output logic                                 pslverr,

  // TAP
  input  logic                                 tck,
  input  logic                                 trst_n,
  input  logic                                 tms,
  input  logic                                 tdi,
  output logic                                 tdo,
  output logic                                 tdo_en,

  // eFuse
  output logic [FUSE_AW-1:0]                   efuse_addr,
  output logic                                 efuse_sense,
  output logic                                 efuse_prog,
  output logic [4:0]                           efuse_bit,
  output logic                                 efuse_rvalid,
  output logic [31:0]                          efuse_rdata,

  // status
  output logic                                 repair_done,
  output logic                                 busy,
  output logic                                 irq,

  // functional ports
  input  logic [NUM_COLLARS-1:0]               func_req,
  input  logic [NUM_COLLARS-1:0]               func_we,
  input  logic [NUM_COLLARS-1:0][PORT_AW-1:0]  func_addr,
  input  logic [NUM_COLLARS-1:0][PORT_DW-1:0]  func_wdata,
  input  logic [NUM_COLLARS-1:0][PORT_DW-1:0]  func_wmask,
  output logic [NUM_COLLARS-1:0][PORT_DW-1:0]  func_rdata,
  output logic [NUM_COLLARS-1:0]               func_busy,

  // SRAM ports, observed
  output logic [NUM_COLLARS-1:0]               mem_req,
  output logic [NUM_COLLARS-1:0]               mem_we,
  output logic [NUM_COLLARS-1:0][PORT_AW-1:0]  mem_addr,
  output logic [NUM_COLLARS-1:0]               mem_spare_row_en,
  output logic [NUM_COLLARS-1:0][SPARE_W-1:0]  mem_spare_row,
  output logic [NUM_COLLARS-1:0][PORT_MDW-1:0] mem_wdata,
  output logic [NUM_COLLARS-1:0][PORT_MDW-1:0] mem_wmask,
  output logic [NUM_COLLARS-1:0][PORT_MDW-1:0] mem_rdata,

  // eFuse preload, stuck bits and backdoor read
  input  logic                                 efuse_preload_we,
  input  logic                                 efuse_preload_stuck,
  input  logic [FUSE_AW-1:0]                   efuse_preload_addr,
  input  logic [31:0]                          efuse_preload_data,
  input  logic [FUSE_AW-1:0]                   efuse_peek_addr,
  output logic [31:0]                          efuse_peek_data,
  output logic [31:0]                          efuse_peek_stuck,

  // fault table load
  input  logic                                 fault_we,
  input  logic                                 fault_clear,
  input  logic [COLLAR_W-1:0]                  fault_collar,
  input  logic [3:0]                           fault_index,
  input  logic [FAULT_W-1:0]                   fault_data,

  // model checks
  output logic [15:0]                          sram_errors,
  output logic [7:0]                           efuse_errors,
  output logic [7:0]                           efuse_shorts,
  output logic [15:0]                          efuse_blows
);

  // ===========================================================================
  // Device under test
  // ===========================================================================
  hmb_efuse_model #(
    .RECORDS   (FUSE_RECORDS),
    .ADDR_W    (FUSE_AW),
    .SENSE_LAT (EFUSE_SENSE_LAT)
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

  hmb_top #(
    .FAIL_LOG_EN (FAIL_LOG_EN),
    .FUSE_EN     (FUSE_EN),
    .TAP_EN      (TAP_EN)
  ) u_top (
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
  logic [NUM_COLLARS-1:0][7:0] model_errors;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_sram
    localparam desc_t DESC = desc_of(COLLAR_W'(c));

    if (WITH_SRAM) begin : g_model
      logic [31:0] accesses;

      hmb_sram_model #(
        .ROWS       (int'(DESC.rows)),
        .MUX_LOG2   (int'(DESC.mux_log2)),
        .WIDTH      (int'(DESC.width)),
        .READ_LAT   (int'(DESC.read_lat)),
        .SPARE_ROWS (int'(DESC.spare_rows)),
        .SPARE_COLS (int'(DESC.spare_cols)),
        .PORT_AW    (PORT_AW),
        .PORT_DW    (PORT_DW)
      ) u_sram (
        .clk          (clk),
        .req          (mem_req[c]),
        .we           (mem_we[c]),
        .addr         (mem_addr[c]),
        .spare_row_en (mem_spare_row_en[c]),
        .spare_row    (mem_spare_row[c]),
        .wdata        (mem_wdata[c]),
        .wmask        (mem_wmask[c]),
        .rdata        (mem_rdata[c]),
        .fault_we     (fault_we && fault_collar == COLLAR_W'(c)),
        .fault_clear  (fault_clear),
        .fault_index  (fault_index),
        .fault_data   (fault_data),
        .error_count  (model_errors[c]),
        .access_count (accesses)
      );
    end else begin : g_tie
      assign mem_rdata[c]    = '0;
      assign model_errors[c] = '0;
    end
  end

  // ===========================================================================
  // Collar repair registers, observed
  // ===========================================================================
  // Each collar's loaded chain image, zero-extended, bit 0 first out of the
  // chain. A collar without spares holds no image and reads zero.
  localparam int unsigned IMAGE_W = 80;

  logic [NUM_COLLARS-1:0][IMAGE_W-1:0] collar_image;

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_image_probe
    localparam desc_t DESC = desc_of(COLLAR_W'(c));

    if (DESC.img_len != 0) begin : g_held
      assign collar_image[c] = IMAGE_W'(u_top.g_collar[c].u_collar.g_image.image_q);
    end else begin : g_none
      assign collar_image[c] = '0;
    end
  end

  // ===========================================================================
  // Model error total
  // ===========================================================================
  always_comb begin
    sram_errors = '0;
    for (int c = 0; c < NUM_COLLARS; c++) begin
      sram_errors = sram_errors + 16'(model_errors[c]);
    end
  end

endmodule
