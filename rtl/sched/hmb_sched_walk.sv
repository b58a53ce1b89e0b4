// =============================================================================
// hmb_sched_walk.sv : fresh-flag pass over the RRF at run end
// =============================================================================

module hmb_sched_walk
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pass control
    input  logic                   start,
    input  logic [NUM_COLLARS-1:0] visit_mask,
    input  logic [NUM_COLLARS-1:0] drop_mask,
    output logic                   done,
    output logic                   port_own,

    // repair register file port
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  logic                     rrf_rvalid,
    input  rrf_word_t                rrf_rdata,

    // memory whose fresh spares were removed
    output logic                withdraw_valid,
    output logic [COLLAR_W-1:0] withdraw_mem
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  localparam int unsigned MEM_IDX_W = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;

  typedef enum logic [2:0] {
    W_IDLE,
    W_PICK,
    W_READ,
    W_WAIT,
    W_WRITE
  } walk_state_e;

  // ===========================================================================
  // Visit order
  // ===========================================================================
  walk_state_e                   walk_state;
  logic                          next_valid;
  logic        [   COLLAR_W-1:0] next_mem;
  logic                          next_take;
  logic                          pick_idle;
  logic                          pick_changed;
  logic        [NUM_COLLARS-1:0] drop_q;
  logic        [   COLLAR_W-1:0] mem_q;
  logic                          drop_mem;

  assign next_take = (walk_state == W_PICK) && next_valid;

  hmb_sched_pick #(
      .WIDTH(NUM_COLLARS)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (start),
      .load_mask(visit_mask),
      .flush    (1'b0),
      .changed  (pick_changed),
      .idle     (pick_idle),
      .out_valid(next_valid),
      .out_mem  (next_mem),
      .out_take (next_take)
  );

  always_ff @(posedge clk) begin
    if (start) begin
      drop_q <= drop_mask;
    end
  end

  assign drop_mem = drop_q[mem_q[MEM_IDX_W-1:0]];

  // ===========================================================================
  // Read-modify-write per memory
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state <= W_IDLE;
      rrf_req    <= 1'b0;
      rrf_we     <= 1'b0;
    end else begin
      case (walk_state)
        W_IDLE: begin
          if (start) begin
            walk_state <= W_PICK;
          end
        end

        W_PICK: begin
          if (next_valid) begin
            walk_state <= W_READ;
            rrf_req    <= 1'b1;
            rrf_we     <= 1'b0;
          end else if (pick_idle) begin
            walk_state <= W_IDLE;
          end
        end

        W_READ: begin
          if (rrf_gnt) begin
            walk_state <= W_WAIT;
            rrf_req    <= 1'b0;
          end
        end

        W_WAIT: begin
          if (rrf_rvalid) begin
            walk_state <= W_WRITE;
            rrf_req    <= 1'b1;
            rrf_we     <= 1'b1;
          end
        end

        W_WRITE: begin
          if (rrf_gnt) begin
            walk_state <= W_PICK;
            rrf_req    <= 1'b0;
            rrf_we     <= 1'b0;
          end
        end

        default: begin
          walk_state <= W_IDLE;
        end
      endcase
    end
  end

  // The index is reset because the repaired count reads the status it
  // selects, and an unknown index reaches that count in the netlist.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_q <= '0;
    end else if (next_take) begin
      mem_q <= next_mem;
    end
  end

  // Spares of a dropped memory that are still fresh are removed. A memory
  // that passed its retest keeps its spares and loses only the fresh flags.
  always_ff @(posedge clk) begin
    if (rrf_rvalid && (walk_state == W_WAIT)) begin
      rrf_wdata <= rrf_rdata;
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        if (rrf_rdata.row[spare].fresh) begin
          rrf_wdata.row[spare] <= drop_mem ? '0 : '{
              valid: rrf_rdata.row[spare].valid,
              fused: rrf_rdata.row[spare].fused,
              fresh: 1'b0,
              addr: rrf_rdata.row[spare].addr
          };
        end
      end
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        if (rrf_rdata.col[spare].fresh) begin
          rrf_wdata.col[spare] <= drop_mem ? '0 : '{
              valid: rrf_rdata.col[spare].valid,
              fused: rrf_rdata.col[spare].fused,
              fresh: 1'b0,
              addr: rrf_rdata.col[spare].addr
          };
        end
      end
    end
  end

  assign rrf_addr = mem_q;
  assign port_own = (walk_state == W_READ) || (walk_state == W_WAIT) || (walk_state == W_WRITE);
  assign done = (walk_state == W_PICK) && !next_valid && pick_idle;
  assign withdraw_valid = (walk_state == W_WRITE) && rrf_gnt && drop_mem;
  assign withdraw_mem = mem_q;

  // the pass loads its mask once, so a change of it is of no interest
  logic unused_changed;

  assign unused_changed = pick_changed;

endmodule
