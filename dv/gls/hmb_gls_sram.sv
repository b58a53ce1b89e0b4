// =============================================================================
// hmb_gls_sram.sv : SRAM model with stuck-at faults for Icarus
// =============================================================================

module hmb_gls_sram #(
  parameter int unsigned ROWS       = 16,
  parameter int unsigned MUX_LOG2   = 0,
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned READ_LAT   = 1,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 4,
  parameter int unsigned PORT_AW    = 10,
  parameter int unsigned PORT_DW    = 32,
  parameter int unsigned FAULT_W    = 67,
  parameter int unsigned FAULTS     = 16,
  parameter int unsigned SEED       = 1
) (
  input  logic                     clk,

  // macro port
  input  logic                     req,
  input  logic                     we,
  input  logic [PORT_AW-1:0]       addr,
  input  logic                     spare_row_en,
  input  logic [1:0]               spare_row,
  input  logic [PORT_DW+3:0]       wdata,
  input  logic [PORT_DW+3:0]       wmask,
  output logic [PORT_DW+3:0]       rdata,

  // fault table load
  input  logic                     fault_we,
  input  logic                     fault_clear,
  input  logic [3:0]               fault_index,
  input  logic [FAULT_W-1:0]       fault_data,

  // checks
  output logic [7:0]               error_count
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned MUX_N      = 1 << MUX_LOG2;
  localparam int unsigned WORDS      = ROWS * MUX_N;
  localparam int unsigned SPARE_N    = (SPARE_ROWS == 0) ? 1 : SPARE_ROWS;
  localparam int unsigned CELL_W     = WIDTH + SPARE_COLS;
  localparam int unsigned PHYS_WORDS = WORDS + SPARE_N * MUX_N;
  localparam int unsigned PORT_MDW   = PORT_DW + 4;

  // Fault entry fields, in the layout of hmb_tb_pkg::fault_t
  localparam int unsigned F_VALID    = 66;
  localparam int unsigned F_KIND_LSB = 63;
  localparam int unsigned F_WORD_LSB = 48;
  localparam int unsigned F_BIT_LSB  = 40;
  localparam logic [2:0]  KIND_SA0   = 3'd0;
  localparam logic [2:0]  KIND_SA1   = 3'd1;

  // ===========================================================================
  // Storage
  // ===========================================================================
  // The cells and the idle read noise start from a seeded pattern, as a
  // powered-up macro holds some value. Unknown read data would only measure
  // the pessimism of the cell models, not the design.
  logic [CELL_W-1:0]   cells    [PHYS_WORDS];
  logic [FAULT_W-1:0]  table_q  [FAULTS];
  logic [PORT_MDW-1:0] read_pipe[READ_LAT];
  logic [PORT_MDW-1:0] noise_q;
  logic [7:0]          errors_q;

  integer seed_state;

  initial begin
    seed_state = SEED;
    for (int w = 0; w < PHYS_WORDS; w++) begin
      for (int b = 0; b < CELL_W; b++) begin
        cells[w][b] = $random(seed_state);
      end
    end
    for (int b = 0; b < PORT_MDW; b++) begin
      noise_q[b] = $random(seed_state);
    end
    for (int s = 0; s < READ_LAT; s++) begin
      read_pipe[s] = '0;
    end
    for (int i = 0; i < FAULTS; i++) begin
      table_q[i] = '0;
    end
    errors_q = '0;
  end

  // ===========================================================================
  // Port layout
  // ===========================================================================
  function automatic logic [CELL_W-1:0] port_to_cell(input logic [PORT_MDW-1:0] value);
    logic [CELL_W-1:0] result;
    for (int b = 0; b < WIDTH; b++) begin
      result[b] = value[b];
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      result[WIDTH+j] = value[PORT_DW+j];
    end
    return result;
  endfunction

  function automatic logic [PORT_MDW-1:0] cell_to_port(input logic [CELL_W-1:0] value);
    logic [PORT_MDW-1:0] result;
    result = '0;
    for (int b = 0; b < WIDTH; b++) begin
      result[b] = value[b];
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      result[PORT_DW+j] = value[WIDTH+j];
    end
    return result;
  endfunction

  function automatic logic [PORT_MDW-1:0] unused_bits();
    logic [PORT_MDW-1:0] result;
    result = '1;
    for (int b = 0; b < WIDTH; b++) begin
      result[b] = 1'b0;
    end
    for (int j = 0; j < SPARE_COLS; j++) begin
      result[PORT_DW+j] = 1'b0;
    end
    return result;
  endfunction

  localparam logic [PORT_MDW-1:0] UNUSED = unused_bits();

  // ===========================================================================
  // Stuck-at faults
  // ===========================================================================
  function automatic logic [CELL_W-1:0] stuck(input int unsigned word,
                                              input logic [CELL_W-1:0] value);
    logic [CELL_W-1:0] result;
    logic [FAULT_W-1:0] entry;
    result = value;
    for (int i = 0; i < FAULTS; i++) begin
      entry = table_q[i];
      if (entry[F_VALID] && entry[F_WORD_LSB+:15] == 15'(word) &&
          int'(entry[F_BIT_LSB+:8]) < CELL_W) begin
        if (entry[F_KIND_LSB+:3] == KIND_SA0) result[entry[F_BIT_LSB+:8]] = 1'b0;
        if (entry[F_KIND_LSB+:3] == KIND_SA1) result[entry[F_BIT_LSB+:8]] = 1'b1;
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Access
  // ===========================================================================
  always @(posedge clk) begin
    logic [PORT_MDW-1:0] port_word;
    logic [CELL_W-1:0]   mask_word;
    logic                read_now;
    int unsigned         word;

    noise_q   <= {noise_q[PORT_MDW-2:0], noise_q[PORT_MDW-1] ^ noise_q[PORT_MDW-3] ^ 1'b1};
    read_now  = 1'b0;
    port_word = noise_q & ~UNUSED;

    // Only stuck-at faults are modelled, so any other kind counts as an error.
    // The clear also drops the errors of the cycles before the first reset
    // edge, in which every flop of the netlist is still unknown.
    if (fault_clear) begin
      for (int i = 0; i < FAULTS; i++) begin
        table_q[i] <= '0;
      end
      errors_q <= '0;
    end else if (fault_we) begin
      table_q[fault_index] <= fault_data;
      if (fault_data[F_KIND_LSB+:3] != KIND_SA0 && fault_data[F_KIND_LSB+:3] != KIND_SA1) begin
        errors_q <= errors_q + 8'd1;
        $display("%m: fault kind %0d is not modelled", fault_data[F_KIND_LSB+:3]);
      end
    end

    if (req === 1'b1) begin
      if ((^{we, addr, spare_row_en, spare_row}) === 1'bx) begin
        errors_q <= errors_q + 8'd1;
        $display("%m: unknown control at an access (we %b addr %b spare %b/%b)", we, addr,
                 spare_row_en, spare_row);
      end else if ((!spare_row_en && int'(addr) >= WORDS) ||
                   (spare_row_en && int'(spare_row) >= SPARE_ROWS)) begin
        errors_q <= errors_q + 8'd1;
        $display("%m: access outside the array (addr %0d spare %0d/%0d)", addr, spare_row_en,
                 spare_row);
      end else begin
        word = spare_row_en ? WORDS + int'(spare_row) * MUX_N + (int'(addr) % MUX_N) : int'(addr);
        if (we) begin
          if (((wdata | wmask) & UNUSED) != '0) begin
            errors_q <= errors_q + 8'd1;
            $display("%m: write drives bits outside the memory (addr %0d)", addr);
          end
          mask_word   = port_to_cell(wmask);
          cells[word] = stuck(word, (cells[word] & ~mask_word) | (port_to_cell(wdata) & mask_word));
        end else begin
          read_now  = 1'b1;
          port_word = cell_to_port(stuck(word, cells[word]));
        end
      end
    end else if (req !== 1'b0 && !fault_clear) begin
      errors_q <= errors_q + 8'd1;
      $display("%m: unknown request");
    end

    // idle cycles carry noise, so a late or early sample fails
    read_pipe[0] <= read_now ? port_word : (noise_q & ~UNUSED);
    for (int s = 1; s < READ_LAT; s++) begin
      read_pipe[s] <= read_pipe[s-1];
    end
  end

  assign rdata       = read_pipe[READ_LAT-1];
  assign error_count = errors_q;

endmodule
