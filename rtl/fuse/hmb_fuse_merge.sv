// =============================================================================
// hmb_fuse_merge.sv : fuse record merge into the repair register file
// =============================================================================

module hmb_fuse_merge
  import hmb_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // records
    input  logic                clear,
    input  logic                push,
    input  logic [COLLAR_W-1:0] collar,
    input  logic                kind,
    input  logic [ SPARE_W-1:0] index,
    input  logic [   ROW_W-1:0] addr,
    output logic                room,
    output logic                idle,

    // repair register file
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  rrf_word_t                rrf_rdata
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OPEN_W = 2;
  localparam int unsigned READ_LAT = 2;

  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    logic                kind;
    logic [SPARE_W-1:0]  index;
    logic [ROW_W-1:0]    addr;
  } merge_rec_t;

  // ===========================================================================
  // Record queue
  // ===========================================================================
  merge_rec_t [  DEPTH-1:0] queue;
  logic       [  PTR_W-1:0] write_ptr;
  logic       [  PTR_W-1:0] read_ptr;
  logic       [COUNT_W-1:0] count;
  logic                     pop;
  merge_rec_t               head;

  assign head = queue[read_ptr];
  assign room = (count <= COUNT_W'(DEPTH - 2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(push);
      read_ptr  <= read_ptr + PTR_W'(pop);
      count     <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[write_ptr] <= '{collar: collar, kind: kind, index: index, addr: addr};
    end
  end

  // ===========================================================================
  // Read returns and merge
  // ===========================================================================
  // Read data returns a fixed two cycles after the grant, so the flight pipe
  // marks it. A read is let out only while at most one earlier record is
  // still unwritten, and that record is the last one merged. A read that
  // overtook its write takes the last merged word instead of the stale one.
  logic       [READ_LAT-1:0] flight_valid;
  merge_rec_t [READ_LAT-1:0] flight_rec;
  logic                      returned;
  merge_rec_t                return_rec;
  logic                      last_valid;
  logic       [COLLAR_W-1:0] last_collar;
  rrf_word_t                 last_word;
  rrf_word_t                 base;
  rrf_word_t                 merged;
  spare_t                    spare;

  assign returned   = flight_valid[READ_LAT-1];
  assign return_rec = flight_rec[READ_LAT-1];
  assign base       = (last_valid && (last_collar == return_rec.collar)) ? last_word : rrf_rdata;

  always_comb begin
    spare.valid = 1'b1;
    spare.fused = 1'b1;
    spare.fresh = 1'b0;
    spare.addr  = return_rec.addr;
    merged      = base;
    if (return_rec.kind) begin
      merged.col[return_rec.index] = spare;
    end else begin
      merged.row[return_rec.index] = spare;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (clear) begin
      last_valid <= 1'b0;
    end else if (returned) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (returned) begin
      last_collar <= return_rec.collar;
      last_word   <= merged;
    end
  end

  // ===========================================================================
  // Port requests
  // ===========================================================================
  // Priority: held write, write of the word merged now, next read.
  logic                      port_free;
  logic                      grant_read;
  logic                      grant_write;
  logic                      write_held;
  logic                      write_now;
  logic                      read_next;
  logic                      read_ok;
  logic       [  OPEN_W-1:0] open;
  logic                      held_valid;
  logic       [COLLAR_W-1:0] held_collar;
  rrf_word_t                 held_word;
  merge_rec_t                port_rec;

  assign port_free   = !rrf_req || rrf_gnt;
  assign grant_read  = rrf_req && rrf_gnt && !rrf_we;
  assign grant_write = rrf_req && rrf_gnt && rrf_we;
  assign write_held  = port_free && held_valid;
  assign write_now   = port_free && !held_valid && returned;
  assign read_ok     = (count != '0) && (open <= OPEN_W'(1));
  assign read_next   = port_free && !held_valid && !returned && read_ok;
  assign pop         = read_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrf_req      <= 1'b0;
      rrf_we       <= 1'b0;
      open         <= '0;
      held_valid   <= 1'b0;
      flight_valid <= '0;
    end else begin
      if (port_free) begin
        rrf_req <= write_held || write_now || read_next;
        rrf_we  <= write_held || write_now;
      end
      open         <= open + OPEN_W'(read_next) - OPEN_W'(grant_write);
      held_valid   <= (held_valid && !write_held) || (returned && !write_now);
      flight_valid <= {flight_valid[READ_LAT-2:0], grant_read};
    end
  end

  always_ff @(posedge clk) begin
    if (write_held) begin
      rrf_addr  <= held_collar;
      rrf_wdata <= held_word;
    end else if (write_now) begin
      rrf_addr  <= return_rec.collar;
      rrf_wdata <= merged;
    end else if (read_next) begin
      rrf_addr <= head.collar;
      port_rec <= head;
    end
    if (returned && !write_now) begin
      held_collar <= return_rec.collar;
      held_word   <= merged;
    end
    flight_rec <= {flight_rec[READ_LAT-2:0], port_rec};
  end

  assign idle = (count == '0) && (open == '0) && !rrf_req;

endmodule
