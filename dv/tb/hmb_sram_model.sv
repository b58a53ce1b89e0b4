// =============================================================================
// hmb_sram_model.sv : behavioural SRAM with spares and fault table
// =============================================================================

module hmb_sram_model #(
  parameter int unsigned ROWS       = 16,
  parameter int unsigned MUX_LOG2   = 0,
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned READ_LAT   = 1,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 4,
  parameter int unsigned PORT_AW    = 14,
  parameter int unsigned PORT_DW    = 144,
  parameter int unsigned FAULTS     = 16
) (
  input  logic                          clk,

  // macro port
  input  logic                          req,
  input  logic                          we,
  input  logic [PORT_AW-1:0]            addr,
  input  logic                          spare_row_en,
  input  logic [1:0]                    spare_row,
  input  logic [PORT_DW+3:0]            wdata,
  input  logic [PORT_DW+3:0]            wmask,
  output logic [PORT_DW+3:0]            rdata,

  // fault table load
  input  logic                          fault_we,
  input  logic                          fault_clear,
  input  logic [3:0]                    fault_index,
  input  logic [hmb_tb_pkg::FAULT_W-1:0] fault_data,

  // checks
  output logic [7:0]                    error_count,
  output logic [31:0]                   access_count
);
  import hmb_tb_pkg::*;

  // Kept out of line so that a build with hundreds of models compiles one
  // copy of this code per geometry, not one per instance.
  /* verilator no_inline_module */

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned MUX_N      = 1 << MUX_LOG2;
  localparam int unsigned WORDS      = ROWS * MUX_N;
  localparam int unsigned SPARE_N    = (SPARE_ROWS == 0) ? 1 : SPARE_ROWS;
  localparam int unsigned CELL_W     = WIDTH + SPARE_COLS;
  localparam int unsigned PHYS_WORDS = WORDS + SPARE_N * MUX_N;
  localparam int unsigned PORT_MDW   = PORT_DW + 4;

  // Storage has no reset and no initial value, so it starts from whatever the
  // simulator's random initial state gives.
  logic [CELL_W-1:0] cells [PHYS_WORDS];

  fault_t table_q [FAULTS];
  logic   loaded_q;

  // ===========================================================================
  // Fault table
  // ===========================================================================
  // loaded_q is set by any valid entry (valid is the top bit) and cleared only
  // with the table, so an access skips the table scans while the memory has no
  // fault.
  always_ff @(posedge clk) begin
    if (fault_clear) begin
      for (int i = 0; i < FAULTS; i++) begin
        table_q[i] <= '0;
      end
      loaded_q <= 1'b0;
    end else if (fault_we) begin
      table_q[fault_index] <= fault_t'(fault_data);
      loaded_q <= loaded_q | fault_data[FAULT_W-1];
    end
  end

  // ===========================================================================
  // Port layout helpers
  // ===========================================================================
  function automatic logic [CELL_W-1:0] port_to_cell(input logic [PORT_MDW-1:0] value);
    logic [CELL_W-1:0] result;
    result = '0;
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
  // Access
  // ===========================================================================
  logic [PORT_MDW-1:0] read_pipe [READ_LAT];
  logic [PORT_MDW-1:0] noise_q;
  logic [7:0]          errors_q;
  logic [31:0]         accesses_q;

  function automatic int unsigned decode(input logic [PORT_AW-1:0] address,
                                         input logic sel_spare,
                                         input logic [1:0] spare_index);
    int unsigned word;
    if (sel_spare) begin
      word = WORDS + int'(spare_index) * MUX_N + (int'(address) % MUX_N);
    end else begin
      word = int'(address);
    end
    if (loaded_q) begin
      for (int i = 0; i < FAULTS; i++) begin
        if (table_q[i].valid && table_q[i].kind == F_AF_MAP && table_q[i].word == 15'(word)) begin
          word = int'(table_q[i].target);
        end
      end
    end
    return word;
  endfunction

  // Entries apply in table order, so the last one naming a cell wins, as in
  // stuck() for each bit.
  function automatic logic [CELL_W-1:0] stuck_word(input int unsigned word,
                                                   input logic [CELL_W-1:0] value);
    logic [CELL_W-1:0] result;
    result = value;
    for (int i = 0; i < FAULTS; i++) begin
      if (table_q[i].valid && table_q[i].word == 15'(word) && int'(table_q[i].bit_index) < CELL_W) begin
        if (table_q[i].kind == F_SA0) result[table_q[i].bit_index] = 1'b0;
        if (table_q[i].kind == F_SA1) result[table_q[i].bit_index] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic stuck(input int unsigned word, input int unsigned bit_index,
                                 input logic value);
    logic result;
    result = value;
    for (int i = 0; i < FAULTS; i++) begin
      if (table_q[i].valid && table_q[i].word == 15'(word) && table_q[i].bit_index == 8'(bit_index)) begin
        if (table_q[i].kind == F_SA0) result = 1'b0;
        if (table_q[i].kind == F_SA1) result = 1'b1;
      end
    end
    return result;
  endfunction

  always @(posedge clk) begin
    logic [PORT_MDW-1:0] port_word;
    logic [CELL_W-1:0]   old_word;
    logic [CELL_W-1:0]   new_word;
    logic [CELL_W-1:0]   mask_word;
    logic                read_now;
    int unsigned         word;
    int unsigned         victim;

    noise_q  <= {noise_q[PORT_MDW-2:0], noise_q[PORT_MDW-1] ^ noise_q[PORT_MDW-3] ^ 1'b1};
    read_now = 1'b0;
    port_word = noise_q & ~UNUSED;

    if (fault_clear) begin
      errors_q   <= '0;
      accesses_q <= '0;
    end else if (req) begin
      accesses_q <= accesses_q + 1;
      if ((!spare_row_en && int'(addr) >= WORDS) || (spare_row_en && int'(spare_row) >= SPARE_ROWS)) begin
        errors_q <= errors_q + 1;
        $display("%m: access outside the array (addr %0d spare %0d/%0d)", addr, spare_row_en,
                 spare_row);
      end else begin
        word = decode(addr, spare_row_en, spare_row);
        if (we) begin
          if (((wdata | wmask) & UNUSED) != '0) begin
            errors_q <= errors_q + 1;
            $display("%m: write drives bits outside the memory (addr %0d)", addr);
          end
          old_word  = cells[word];
          mask_word = port_to_cell(wmask);
          new_word  = (old_word & ~mask_word) | (port_to_cell(wdata) & mask_word);

          // transition faults hold the old value
          for (int i = 0; i < FAULTS && loaded_q; i++) begin
            if (table_q[i].valid && table_q[i].word == 15'(word)) begin
              if (table_q[i].kind == F_TF_UP && !old_word[table_q[i].bit_index] &&
                  new_word[table_q[i].bit_index]) begin
                new_word[table_q[i].bit_index] = 1'b0;
              end
              if (table_q[i].kind == F_TF_DOWN && old_word[table_q[i].bit_index] &&
                  !new_word[table_q[i].bit_index]) begin
                new_word[table_q[i].bit_index] = 1'b1;
              end
            end
          end
          if (loaded_q) begin
            new_word = stuck_word(word, new_word);
          end
          cells[word] = new_word;

          // coupling faults fire on the aggressor transition
          for (int i = 0; i < FAULTS && loaded_q; i++) begin
            if (table_q[i].valid && (table_q[i].kind == F_CF_INV || table_q[i].kind == F_CF_ID) &&
                table_q[i].aggr_word == 15'(word) &&
                old_word[table_q[i].aggr_bit] != new_word[table_q[i].aggr_bit] &&
                new_word[table_q[i].aggr_bit] == table_q[i].trigger) begin
              victim = int'(table_q[i].word);
              if (table_q[i].kind == F_CF_INV) begin
                cells[victim][table_q[i].bit_index] = ~cells[victim][table_q[i].bit_index];
              end else begin
                cells[victim][table_q[i].bit_index] = table_q[i].value;
              end
              cells[victim][table_q[i].bit_index] =
                  stuck(victim, table_q[i].bit_index, cells[victim][table_q[i].bit_index]);
            end
          end
        end else begin
          read_now = 1'b1;
          old_word = cells[word];
          if (loaded_q) begin
            old_word = stuck_word(word, old_word);
          end
          port_word = cell_to_port(old_word);
        end
      end
    end

    // Cycles without read data carry noise, so a late or early sample fails.
    read_pipe[0] <= read_now ? port_word : (noise_q & ~UNUSED);
    for (int s = 1; s < READ_LAT; s++) begin
      read_pipe[s] <= read_pipe[s-1];
    end
  end

  assign rdata        = read_pipe[READ_LAT-1];
  assign error_count  = errors_q;
  assign access_count = accesses_q;

endmodule
