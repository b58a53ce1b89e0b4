// =============================================================================
// hmb_csr_rrf.sv : repair register file access of the register file
// =============================================================================

module hmb_csr_rrf
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register writes
    input logic                cmd_write,
    input logic                data_write,
    input logic                flags_write,
    input logic [         1:0] entry,
    input logic [        31:0] req_wdata,
    input logic [        31:0] req_mask,
    input logic [COLLAR_W-1:0] collar,

    // repair register file
    hmb_rrf_if.req_port rrf,

    // register values
    output logic [31:0] data,
    output logic [31:0] flags,

    // access state
    output logic busy,
    output logic refused
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned NUM_SPARES = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned FIELD_W = WORD_W / 2;
  localparam int unsigned RRF_OP_W = 8;

  // RRF_CMD codes
  localparam logic [RRF_OP_W-1:0] RRF_OP_READ = 8'd1;
  localparam logic [RRF_OP_W-1:0] RRF_OP_WRITE = 8'd2;

  typedef enum logic [1:0] {
    RRF_IDLE,
    RRF_CHECK,
    RRF_REQUEST,
    RRF_READ
  } rrf_state_e;

  typedef spare_t [NUM_SPARES-1:0] spare_array_t;

  // ===========================================================================
  // RRF_DATA and RRF_FLAGS
  // ===========================================================================
  spare_array_t                               spare_q;
  logic                                       rrf_start;
  logic                                       rrf_absent_read;
  spare_array_t                               spare_next;
  logic         [NUM_SPARES-1:0]              fresh;
  logic         [NUM_SPARES-1:0][FIELD_W-1:0] spare_fields;
  rrf_state_e                                 rrf_state_q;

  always_comb begin
    for (int s = 0; s < NUM_SPARES; s++) begin
      fresh[s]        = spare_q[s].fresh;
      spare_fields[s] = {spare_q[s].valid, spare_q[s].fused, spare_q[s].addr};
    end
  end

  // RRF_DATA holds spares 2i and 2i + 1, RRF_FLAGS the fresh flags
  assign data  = spare_fields[2*entry+:2];
  assign flags = WORD_W'(fresh);

  always_comb begin
    logic [FIELD_W-1:0] field;
    logic [FIELD_W-1:0] mask;
    field      = '0;
    mask       = '0;
    spare_next = spare_q;
    if (rrf_state_q == RRF_READ && rrf.rvalid) begin
      spare_next = spare_array_t'(rrf.rdata);
    end else if (rrf_absent_read) begin
      spare_next = '0;
    end else if (data_write) begin
      for (int s = 0; s < NUM_SPARES; s++) begin
        if (entry == 2'(s / 2)) begin
          field = req_wdata[FIELD_W*(s%2)+:FIELD_W];
          mask = req_mask[FIELD_W*(s%2)+:FIELD_W];
          field = (spare_fields[s] & ~mask) | (field & mask);
          spare_next[s].valid = field[FIELD_W-1];
          spare_next[s].fused = field[FIELD_W-2];
          spare_next[s].addr = field[ROW_W-1:0];
        end
      end
    end else if (flags_write) begin
      for (int s = 0; s < NUM_SPARES; s++) begin
        spare_next[s].fresh = req_wdata[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_q <= '0;
    end else begin
      spare_q <= spare_next;
    end
  end

  // ===========================================================================
  // Range check
  // ===========================================================================
  // A write spends one cycle in RRF_CHECK, where the spares it marks valid are
  // compared with the memory size of RRF_ADDR. The size is read from the
  // descriptor table into a register first, so the table and the compares sit
  // in separate cycles. RRF_ADDR cannot change while the access runs, and the
  // size register has caught up with it by the check cycle.
  logic              rrf_beyond;
  logic              rrf_absent;
  logic              rrf_refused;
  logic [ROWS_W-1:0] rrf_rows_q;
  logic [ROWS_W-1:0] rrf_width_q;

  always_ff @(posedge clk) begin
    rrf_rows_q  <= desc_of(collar).rows;
    rrf_width_q <= ROWS_W'(desc_of(collar).width);
  end

  always_comb begin
    rrf_beyond = 1'b0;
    for (int s = 0; s < NUM_SPARES; s++) begin
      if (spare_q[s].valid) begin
        if (s < SPARE_ROWS) begin
          rrf_beyond = rrf_beyond | (ROWS_W'(spare_q[s].addr) >= rrf_rows_q);
        end else begin
          rrf_beyond = rrf_beyond | (ROWS_W'(spare_q[s].addr) >= rrf_width_q);
        end
      end
    end
  end

  // A collar ID at or above the build's count is refused in the cycle that
  // takes the command, before the low ID bits can reach the file.
  assign rrf_absent      = (COLLAR_W + 1)'(collar) >= (COLLAR_W + 1)'(NUM_COLLARS);
  assign rrf_absent_read = rrf_start & rrf_absent & (req_wdata[RRF_OP_W-1:0] == RRF_OP_READ);

  assign rrf_refused     = ((rrf_state_q == RRF_CHECK) & rrf_beyond) | (rrf_start & rrf_absent);

  // ===========================================================================
  // Access state
  // ===========================================================================
  logic rrf_we_q;

  assign rrf_start = cmd_write & (rrf_state_q == RRF_IDLE)
      & ((req_wdata[RRF_OP_W-1:0] == RRF_OP_READ) | (req_wdata[RRF_OP_W-1:0] == RRF_OP_WRITE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrf_state_q <= RRF_IDLE;
      rrf_we_q    <= 1'b0;
    end else begin
      case (rrf_state_q)
        RRF_IDLE: begin
          if (rrf_start && !rrf_absent) begin
            rrf_we_q <= req_wdata[RRF_OP_W-1:0] == RRF_OP_WRITE;
            if (req_wdata[RRF_OP_W-1:0] == RRF_OP_WRITE) begin
              rrf_state_q <= RRF_CHECK;
            end else begin
              rrf_state_q <= RRF_REQUEST;
            end
          end
        end
        RRF_CHECK: begin
          rrf_state_q <= rrf_beyond ? RRF_IDLE : RRF_REQUEST;
        end
        RRF_REQUEST: begin
          if (rrf.gnt) begin
            rrf_state_q <= rrf_we_q ? RRF_IDLE : RRF_READ;
          end
        end
        RRF_READ: begin
          if (rrf.rvalid) begin
            rrf_state_q <= RRF_IDLE;
          end
        end
        default: begin
          rrf_state_q <= RRF_IDLE;
        end
      endcase
    end
  end

  assign busy      = rrf_state_q != RRF_IDLE;
  assign refused   = rrf_refused;

  assign rrf.req   = rrf_state_q == RRF_REQUEST;
  assign rrf.we    = rrf_we_q;
  assign rrf.addr  = collar;
  assign rrf.wdata = rrf_word_t'(spare_q);

endmodule
