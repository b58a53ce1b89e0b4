// =============================================================================
// hmb_efuse_model.sv : behavioural one-time-programmable eFuse macro
// =============================================================================

module hmb_efuse_model #(
  parameter int unsigned RECORDS    = 256,
  parameter int unsigned ADDR_W     = 8,
  parameter int unsigned SENSE_LAT  = 2,
  parameter int unsigned PROG_PULSE = 16
) (
  input  logic              clk,

  // macro port
  input  logic [ADDR_W-1:0] addr,
  input  logic              sense,
  output logic              rvalid,
  output logic [31:0]       rdata,
  input  logic              prog,
  input  logic [4:0]        prog_bit,

  // preload and checks
  input  logic              preload_we,
  input  logic [ADDR_W-1:0] preload_addr,
  input  logic [31:0]       preload_data,
  output logic [7:0]        error_count
);

  // ===========================================================================
  // Fuse array
  // ===========================================================================
  // Blank fuses read zero, so the array is cleared once at time zero. Only
  // programming and preload change it afterwards.
  logic [31:0] fuses [RECORDS];

  initial begin
    for (int i = 0; i < RECORDS; i++) begin
      fuses[i] = '0;
    end
  end

  // ===========================================================================
  // Sense
  // ===========================================================================
  logic [SENSE_LAT-1:0] sense_pipe;
  logic [ADDR_W-1:0]    sense_addr [SENSE_LAT];

  always @(posedge clk) begin
    sense_pipe    <= {sense_pipe[SENSE_LAT-2:0], sense};
    sense_addr[0] <= addr;
    for (int s = 1; s < SENSE_LAT; s++) begin
      sense_addr[s] <= sense_addr[s-1];
    end
  end

  assign rvalid = sense_pipe[SENSE_LAT-1];
  assign rdata  = rvalid ? fuses[sense_addr[SENSE_LAT-1]] : 32'h0;

  // ===========================================================================
  // Program
  // ===========================================================================
  // A bit blows only after PROG_PULSE cycles of a stable pulse. A pulse that
  // ends early or moves its address is counted as an error.
  logic [15:0]       pulse_cycles;
  logic [ADDR_W-1:0] pulse_addr;
  logic [4:0]        pulse_bit;
  logic [7:0]        errors_q;

  always @(posedge clk) begin
    if (preload_we) begin
      fuses[preload_addr] <= preload_data;
    end
    if (prog) begin
      if (pulse_cycles != 0 && (addr != pulse_addr || prog_bit != pulse_bit)) begin
        errors_q     <= errors_q + 1;
        pulse_cycles <= 16'd1;
      end else begin
        pulse_cycles <= pulse_cycles + 1;
      end
      pulse_addr <= addr;
      pulse_bit  <= prog_bit;
      if (pulse_cycles + 1 == 16'(PROG_PULSE)) begin
        fuses[addr][prog_bit] <= 1'b1;
      end
    end else begin
      if (pulse_cycles != 0 && pulse_cycles < 16'(PROG_PULSE)) begin
        errors_q <= errors_q + 1;
      end
      pulse_cycles <= '0;
    end
    if (int'(addr) >= RECORDS && (sense || prog)) begin
      errors_q <= errors_q + 1;
    end
  end

  assign error_count = errors_q;

  initial begin
    pulse_cycles = '0;
    errors_q     = '0;
    sense_pipe   = '0;
  end

endmodule
