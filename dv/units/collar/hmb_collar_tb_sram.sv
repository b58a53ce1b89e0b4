// =============================================================================
// hmb_collar_tb_sram.sv : behavioural SRAM with spares and stuck-at faults
// =============================================================================

module hmb_collar_tb_sram
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter desc_t       DESC       = '0,
    parameter int unsigned NUM_FAULTS = 4
) (
    input logic clk,

    // macro port
    input  logic                req,
    input  logic                we,
    input  logic [ PORT_AW-1:0] addr,
    input  logic                spare_row_en,
    input  logic [ SPARE_W-1:0] spare_row,
    input  logic [PORT_MDW-1:0] wdata,
    input  logic [PORT_MDW-1:0] wmask,
    output logic [PORT_MDW-1:0] rdata,

    // stuck-at faults, set by the testbench
    input logic [NUM_FAULTS-1:0]              fault_en,
    input logic [NUM_FAULTS-1:0]              fault_spare,
    input logic [NUM_FAULTS-1:0][PORT_AW-1:0] fault_loc,
    input logic [NUM_FAULTS-1:0][   IO_W-1:0] fault_bit,
    input logic [NUM_FAULTS-1:0]              fault_value
);

  localparam int unsigned MUX_LOG2 = int'(DESC.mux_log2);
  localparam int unsigned WORDS = int'(DESC.rows) << MUX_LOG2;
  localparam int unsigned SPARES = SPARE_ROWS << MUX_LOG2;
  localparam int unsigned READ_LAT = int'(DESC.read_lat);
  localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned SPARE_AW = $clog2(SPARES);

  logic [PORT_MDW-1:0] array[WORDS];
  logic [PORT_MDW-1:0] spare[SPARES];
  logic [PORT_MDW-1:0] read_q[READ_LAT];

  initial begin
    for (int w = 0; w < WORDS; w++) begin
      array[w] = '0;
    end
    for (int w = 0; w < SPARES; w++) begin
      spare[w] = '0;
    end
    for (int k = 0; k < READ_LAT; k++) begin
      read_q[k] = '0;
    end
  end

  // ===========================================================================
  // Location decode
  // ===========================================================================
  logic [ PORT_AW-1:0] spare_loc;
  logic [ PORT_AW-1:0] column;
  logic                in_range;
  logic [ WORD_AW-1:0] word_index;
  logic [SPARE_AW-1:0] spare_index;

  assign column    = addr & PORT_AW'((1 << MUX_LOG2) - 1);
  assign spare_loc = PORT_AW'((int'(spare_row) << MUX_LOG2) | int'(column));
  assign in_range    = int'(addr) < WORDS;
  assign word_index  = WORD_AW'(addr);
  assign spare_index = SPARE_AW'(spare_loc);

  function automatic logic [PORT_MDW-1:0] stuck(
      input logic [PORT_MDW-1:0] word, input logic is_spare, input logic [PORT_AW-1:0] loc);
    logic [PORT_MDW-1:0] result;
    result = word;
    for (int f = 0; f < NUM_FAULTS; f++) begin
      if (fault_en[f] && fault_spare[f] == is_spare && fault_loc[f] == loc) begin
        result[fault_bit[f]] = fault_value[f];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Access
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (req && we) begin
      if (spare_row_en) begin
        spare[spare_index] <= (spare[spare_index] & ~wmask) | (wdata & wmask);
      end else if (in_range) begin
        array[word_index] <= (array[word_index] & ~wmask) | (wdata & wmask);
      end
    end

    if (req && !we) begin
      if (spare_row_en) begin
        read_q[0] <= stuck(spare[spare_index], 1'b1, spare_loc);
      end else if (in_range) begin
        read_q[0] <= stuck(array[word_index], 1'b0, addr);
      end else begin
        read_q[0] <= '0;
      end
    end
    for (int k = 1; k < READ_LAT; k++) begin
      read_q[k] <= read_q[k-1];
    end
  end

  assign rdata = read_q[READ_LAT-1];

endmodule
