// =============================================================================
// hmb_collar_tb.sv : collar unit testbench harness
// =============================================================================

module hmb_collar_tb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // ===========================================================================
  // Units under test
  // ===========================================================================
  localparam int unsigned UNITS = 7;
  localparam int unsigned NUM_FAULTS = 4;

  localparam int unsigned UNIT_ID[UNITS] = '{3, 77, 250, 0, 129, 14, 201};

  // rows, mux_log2, width, read_lat, spare_rows, spare_cols, row_bits, io_bits, img_len
  // Units 0 and 6 differ only in rows and ID, so they share one collar module.
  localparam desc_t UNIT_DESC[UNITS] = '{
      '{
          rows: 15'd16,
          mux_log2: 3'd0,
          width: 8'd8,
          read_lat: 2'd1,
          spare_rows: 3'd4,
          spare_cols: 3'd4,
          row_bits: 4'd4,
          io_bits: 4'd3,
          img_len: 7'd36,
          default: '0
      },
      '{
          rows: 15'd12,
          mux_log2: 3'd1,
          width: 8'd16,
          read_lat: 2'd2,
          spare_rows: 3'd2,
          spare_cols: 3'd3,
          row_bits: 4'd4,
          io_bits: 4'd4,
          img_len: 7'd25,
          default: '0
      },
      '{
          rows: 15'd20,
          mux_log2: 3'd2,
          width: 8'd144,
          read_lat: 2'd3,
          spare_rows: 3'd4,
          spare_cols: 3'd4,
          row_bits: 4'd5,
          io_bits: 4'd8,
          img_len: 7'd60,
          default: '0
      },
      '{
          rows: 15'd8,
          mux_log2: 3'd0,
          width: 8'd12,
          read_lat: 2'd2,
          spare_rows: 3'd0,
          spare_cols: 3'd0,
          row_bits: 4'd3,
          io_bits: 4'd4,
          img_len: 7'd0,
          default: '0
      },
      '{
          rows: 15'd5,
          mux_log2: 3'd3,
          width: 8'd33,
          read_lat: 2'd1,
          spare_rows: 3'd1,
          spare_cols: 3'd1,
          row_bits: 4'd3,
          io_bits: 4'd6,
          img_len: 7'd11,
          default: '0
      },
      '{
          rows: 15'd4,
          mux_log2: 3'd4,
          width: 8'd20,
          read_lat: 2'd3,
          spare_rows: 3'd3,
          spare_cols: 3'd2,
          row_bits: 4'd2,
          io_bits: 4'd5,
          img_len: 7'd21,
          default: '0
      },
      '{
          rows: 15'd12,
          mux_log2: 3'd0,
          width: 8'd8,
          read_lat: 2'd1,
          spare_rows: 3'd4,
          spare_cols: 3'd4,
          row_bits: 4'd4,
          io_bits: 4'd3,
          img_len: 7'd36,
          default: '0
      }
  };

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    // stimulus, driven by the testbench
    logic [     CMD_BITS-1:0]              cmd;
    logic                                  chain_shift;
    logic                                  chain_si;
    logic                                  repair_done;
    logic                                  func_req;
    logic                                  func_we;
    logic [      PORT_AW-1:0]              func_addr;
    logic [      PORT_DW-1:0]              func_wdata;
    logic [      PORT_DW-1:0]              func_wmask;
    logic [   NUM_FAULTS-1:0]              fault_en;
    logic [   NUM_FAULTS-1:0]              fault_spare;
    logic [   NUM_FAULTS-1:0][PORT_AW-1:0] fault_loc;
    logic [   NUM_FAULTS-1:0][   IO_W-1:0] fault_bit;
    logic [   NUM_FAULTS-1:0]              fault_value;

    // observed
    logic [$bits(fail_t)-1:0]              fail;
    logic                                  chain_so;
    logic [      PORT_DW-1:0]              func_rdata;
    logic                                  func_busy;
    logic                                  mem_req;
    logic                                  mem_we;
    logic [      PORT_AW-1:0]              mem_addr;
    logic                                  mem_spare_row_en;
    logic [      SPARE_W-1:0]              mem_spare_row;
    logic [     PORT_MDW-1:0]              mem_wdata;
    logic [     PORT_MDW-1:0]              mem_wmask;
    logic [     PORT_MDW-1:0]              mem_rdata;

    hmb_collar_if cbus ();

    assign cbus.cmd         = cmd_t'(cmd);
    assign cbus.chain_shift = chain_shift;
    assign cbus.chain_si    = chain_si;
    assign cbus.repair_done = repair_done;
    assign fail             = cbus.fail;
    assign chain_so         = cbus.chain_so;

    hmb_collar #(
        .GEOM(geom_of(UNIT_DESC[u]))
    ) u_collar (
        .clk             (clk),
        .rst_n           (rst_n),
        .collar_id       (COLLAR_W'(UNIT_ID[u])),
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

    hmb_collar_tb_sram #(
        .DESC      (UNIT_DESC[u]),
        .NUM_FAULTS(NUM_FAULTS)
    ) u_sram (
        .clk         (clk),
        .req         (mem_req),
        .we          (mem_we),
        .addr        (mem_addr),
        .spare_row_en(mem_spare_row_en),
        .spare_row   (mem_spare_row),
        .wdata       (mem_wdata),
        .wmask       (mem_wmask),
        .rdata       (mem_rdata),
        .fault_en    (fault_en),
        .fault_spare (fault_spare),
        .fault_loc   (fault_loc),
        .fault_bit   (fault_bit),
        .fault_value (fault_value)
    );
  end

endmodule
