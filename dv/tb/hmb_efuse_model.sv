// =============================================================================
// hmb_efuse_model.sv : behavioural one-time-programmable eFuse macro
// =============================================================================

module hmb_efuse_model #(
    parameter int unsigned RECORDS    = 256,
    parameter int unsigned ADDR_W     = 8,
    parameter int unsigned SENSE_LAT  = 2,
    parameter int unsigned MAX_LAT    = 16,
    parameter int unsigned PROG_PULSE = 16
) (
    input logic clk,

    // macro port
    input  logic [ADDR_W-1:0] addr,
    input  logic              sense,
    output logic              rvalid,
    output logic [      31:0] rdata,
    input  logic              prog,
    input  logic [       4:0] prog_bit,

    // preload, fault injection and backdoor read
    input  logic              preload_we,
    input  logic              preload_stuck,
    input  logic [ADDR_W-1:0] preload_addr,
    input  logic [      31:0] preload_data,
    input  logic [ADDR_W-1:0] peek_addr,
    output logic [      31:0] peek_data,
    output logic [      31:0] peek_stuck,

    // checks
    output logic [ 7:0] error_count,
    output logic [ 7:0] short_count,
    output logic [15:0] blow_count
);

  localparam int unsigned DEPTH = (SENSE_LAT > MAX_LAT) ? SENSE_LAT : MAX_LAT;

  // ===========================================================================
  // Sense latency
  // ===========================================================================
  // +EFUSE_SENSE_LAT=<n> replaces SENSE_LAT at run time, up to DEPTH, so that
  // one model serves every latency of a bench.
  int unsigned lat;

  initial begin
    lat = (SENSE_LAT < 1) ? 1 : SENSE_LAT;
    if ($value$plusargs("EFUSE_SENSE_LAT=%d", lat)) begin
      if (lat < 1 || lat > DEPTH) begin
        $fatal(1, "EFUSE_SENSE_LAT=%0d is outside 1 to %0d", lat, DEPTH);
      end
    end
  end

  // ===========================================================================
  // Fuse array and stuck-at-0 masks
  // ===========================================================================
  // Blank fuses read zero, so both arrays are cleared once at time zero.
  // Afterwards only programming, preload and fault injection change them.
  logic [31:0] fuses[RECORDS];
  logic [31:0] stuck[RECORDS];

  initial begin
    for (int i = 0; i < RECORDS; i++) begin
      fuses[i] = '0;
      stuck[i] = '0;
    end
  end

  assign peek_data  = (int'(peek_addr) < RECORDS) ? fuses[peek_addr] : 32'h0;
  assign peek_stuck = (int'(peek_addr) < RECORDS) ? stuck[peek_addr] : 32'h0;

  // ===========================================================================
  // Sense
  // ===========================================================================
  // Outside its valid cycle rdata carries noise, so a controller that samples
  // one cycle early or late reads a wrong record.
  logic [ DEPTH-1:0] sense_pipe;
  logic [ADDR_W-1:0] sense_addr [DEPTH];
  logic [      31:0] noise_q;

  always @(posedge clk) begin
    sense_pipe[0] <= sense;
    sense_addr[0] <= addr;
    for (int s = 1; s < DEPTH; s++) begin
      sense_pipe[s] <= sense_pipe[s-1];
      sense_addr[s] <= sense_addr[s-1];
    end
    noise_q <= {noise_q[30:0], noise_q[31] ^ noise_q[21] ^ noise_q[1] ^ noise_q[0]};
  end

  // A sense may be issued in the cycle its predecessor returns, not earlier.
  logic sense_pending;

  always_comb begin
    sense_pending = 1'b0;
    for (int s = 0; s < DEPTH - 1; s++) begin
      sense_pending = sense_pending | (sense_pipe[s] & (s < int'(lat) - 1));
    end
  end

  assign rvalid = sense_pipe[lat-1];
  assign rdata  = !rvalid ? noise_q
                : (int'(sense_addr[lat-1]) < RECORDS) ? fuses[sense_addr[lat-1]]
                : 32'h0;

  // ===========================================================================
  // Program
  // ===========================================================================
  // A bit blows once the pulse has been held for PROG_PULSE cycles with a
  // stable address and bit. A pulse that ends earlier leaves the bit blank and
  // counts in short_count. A moving address or bit restarts the count and is a
  // protocol error. A stuck-at-0 bit never blows.
  logic [      15:0] pulse_cycles;
  logic [ADDR_W-1:0] pulse_addr;
  logic [       4:0] pulse_bit;
  logic [       7:0] errors_q;
  logic [       7:0] shorts_q;
  logic [      15:0] blows_q;

  always @(posedge clk) begin
    if (preload_we && int'(preload_addr) < RECORDS) begin
      if (preload_stuck) begin
        stuck[preload_addr] <= preload_data;
      end else begin
        fuses[preload_addr] <= preload_data;
      end
    end

    if (prog) begin
      if (pulse_cycles != 0 && (addr != pulse_addr || prog_bit != pulse_bit)) begin
        errors_q     <= errors_q + 8'd1;
        pulse_cycles <= 16'd1;
      end else begin
        if (pulse_cycles != 16'hFFFF) begin
          pulse_cycles <= pulse_cycles + 16'd1;
        end
        if (pulse_cycles + 16'd1 == 16'(PROG_PULSE) && int'(addr) < RECORDS) begin
          blows_q <= blows_q + 16'd1;
          if (!stuck[addr][prog_bit]) begin
            fuses[addr][prog_bit] <= 1'b1;
          end
        end
      end
      pulse_addr <= addr;
      pulse_bit  <= prog_bit;
    end else begin
      if (pulse_cycles != 0 && pulse_cycles < 16'(PROG_PULSE)) begin
        shorts_q <= shorts_q + 8'd1;
      end
      pulse_cycles <= '0;
    end

    // out-of-range address, sense beside a pulse, second sense outstanding
    if ((int'(addr) >= RECORDS && (sense || prog)) || (sense && prog) ||
        (sense && sense_pending)) begin
      errors_q <= errors_q + 8'd1;
    end
  end

  assign error_count = errors_q;
  assign short_count = shorts_q;
  assign blow_count  = blows_q;

  initial begin
    pulse_cycles = '0;
    pulse_addr   = '0;
    pulse_bit    = '0;
    errors_q     = '0;
    shorts_q     = '0;
    blows_q      = '0;
    sense_pipe   = '0;
    noise_q      = 32'h1BAD_5EED;
  end

endmodule
