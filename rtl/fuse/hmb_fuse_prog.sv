// =============================================================================
// hmb_fuse_prog.sv : fuse record program and verify
// =============================================================================

module hmb_fuse_prog
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // command
    input  logic                  start,
    input  logic                  abort,
    input  logic [FUSE_CNT_W-1:0] next_rec,
    output logic                  advance,
    output logic                  error,
    output logic                  finished,

    // eFuse macro
    output logic               sense,
    output logic               prog,
    output logic [FUSE_AW-1:0] addr,
    output logic [        4:0] prog_bit,
    input  logic               rvalid,
    input  logic [       31:0] rdata,

    // repair register file
    output logic                     rrf_req,
    output logic                     rrf_we,
    output logic      [COLLAR_W-1:0] rrf_addr,
    output rrf_word_t                rrf_wdata,
    input  logic                     rrf_gnt,
    input  rrf_word_t                rrf_rdata
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  localparam int unsigned NUM_SPARES = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned SEL_W = $clog2(NUM_SPARES);
  localparam int unsigned SCAN_W = COLLAR_W + 1;
  localparam int unsigned PULSE_W = 4;
  localparam int unsigned PULSE_CYCLES = 16;
  localparam int unsigned READ_LAT = 2;
  localparam int unsigned MARKER = 31;
  localparam int unsigned BIT_W = 5;

  typedef enum logic [3:0] {
    IDLE,
    WALK,
    SETUP,
    PULSE,
    GAP,
    VERIFY,
    FLAG,
    WRITE,
    DRAIN
  } state_e;

  state_e state;

  // ===========================================================================
  // Spares to program
  // ===========================================================================
  // A spare beyond the descriptor's counts, or naming a row or IO beyond the
  // memory, is left alone because its record would be bad at every sense.
  typedef struct packed {
    logic [SPARE_CNT_W-1:0] rows;
    logic [SPARE_CNT_W-1:0] cols;
    logic [ROWS_W-1:0]      depth;
    logic [WIDTH_W-1:0]     width;
  } limit_t;

  function automatic limit_t limit_of(input logic [COLLAR_W-1:0] collar);
    limit_of.rows  = desc_of(collar).spare_rows;
    limit_of.cols  = desc_of(collar).spare_cols;
    limit_of.depth = desc_of(collar).rows;
    limit_of.width = desc_of(collar).width;
  endfunction

  function automatic logic [NUM_SPARES-1:0] unfused(input rrf_word_t file_word,
                                                    input limit_t limit);
    for (int unsigned s = 0; s < SPARE_ROWS; s++) begin
      unfused[s] = file_word.row[s].valid && !file_word.row[s].fused
          && (SPARE_CNT_W'(s) < limit.rows) && (ROWS_W'(file_word.row[s].addr) < limit.depth);
    end
    for (int unsigned s = 0; s < SPARE_COLS; s++) begin
      unfused[SPARE_ROWS+s] = file_word.col[s].valid && !file_word.col[s].fused
          && (SPARE_CNT_W'(s) < limit.cols)
          && (ROWS_W'(file_word.col[s].addr) < ROWS_W'(limit.width));
    end
  endfunction

  // ===========================================================================
  // File walk
  // ===========================================================================
  // Reads run one per cycle ahead of the walk. When a word with spares to
  // program returns, the walk stops there and the epoch flips, so the reads
  // still in flight are dropped and issued again after the word is done.
  logic                                     port_free;
  logic                                     grant_read;
  logic                                     grant_write;
  logic                                     read_next;
  logic                                     write_next;
  logic                                     port_epoch;
  logic                                     epoch;
  logic      [    SCAN_W-1:0]               scan;
  logic      [  READ_LAT-1:0]               flight_valid;
  logic      [  READ_LAT-1:0]               flight_epoch;
  logic      [  READ_LAT-1:0][COLLAR_W-1:0] flight_collar;
  logic                                     returned;
  logic      [  COLLAR_W-1:0]               return_collar;
  limit_t                                   return_limit;
  logic      [NUM_SPARES-1:0]               return_todo;
  logic                                     capture;
  logic                                     walking;
  logic                                     walk_end;
  logic                                     scan_done;
  logic                                     flight_empty;
  logic                                     abort_seen;

  logic                                     word_valid;
  logic      [  COLLAR_W-1:0]               word_collar;
  rrf_word_t                                word;
  logic      [NUM_SPARES-1:0]               todo;

  assign port_free     = !rrf_req || rrf_gnt;
  assign grant_read    = rrf_req && rrf_gnt && !rrf_we;
  assign grant_write   = rrf_req && rrf_gnt && rrf_we;
  assign returned      = flight_valid[READ_LAT-1] && (flight_epoch[READ_LAT-1] == epoch);
  assign return_collar = flight_collar[READ_LAT-1];
  assign return_todo   = unfused(rrf_rdata, return_limit);
  assign walking       = (state == WALK) && !word_valid && !abort_seen;
  assign capture       = walking && returned && (return_todo != '0);
  assign scan_done     = (scan == SCAN_W'(NUM_COLLARS));
  assign flight_empty  = (flight_valid == '0);
  assign read_next     = walking && !capture && port_free && !scan_done;
  assign write_next    = (state == FLAG) && port_free;
  assign walk_end      = walking && !capture && scan_done && !rrf_req && flight_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrf_req      <= 1'b0;
      rrf_we       <= 1'b0;
      flight_valid <= '0;
      epoch        <= 1'b0;
      scan         <= '0;
    end else begin
      if (port_free) begin
        rrf_req <= read_next || write_next;
        rrf_we  <= write_next;
      end
      flight_valid <= {flight_valid[READ_LAT-2:0], grant_read};
      if (start) begin
        scan <= '0;
      end else if (capture) begin
        scan  <= SCAN_W'(return_collar) + 1'b1;
        epoch <= !epoch;
      end else if (read_next) begin
        scan <= scan + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_next) begin
      rrf_addr   <= scan[COLLAR_W-1:0];
      port_epoch <= epoch;
    end else if (write_next) begin
      rrf_addr  <= word_collar;
      rrf_wdata <= word;
    end
    flight_epoch  <= {flight_epoch[READ_LAT-2:0], port_epoch};
    flight_collar <= {flight_collar[READ_LAT-2:0], rrf_addr};
    return_limit  <= limit_of(flight_collar[READ_LAT-2]);
  end

  // ===========================================================================
  // Record build
  // ===========================================================================
  // The record is registered without its check, and the zero count is added
  // in the set-up cycle so that the pick and the count sit in separate stages.
  logic      [  SEL_W-1:0] pick;
  logic                    pick_col;
  logic      [SPARE_W-1:0] pick_index;
  logic      [  ROW_W-1:0] pick_addr;
  fuse_rec_t               pick_rec;
  fuse_rec_t               record;
  logic      [  SEL_W-1:0] sel;
  logic      [        4:0] record_check;

  always_comb begin
    pick = '0;
    for (int s = NUM_SPARES - 1; s >= 0; s--) begin
      if (todo[s]) begin
        pick = SEL_W'(s);
      end
    end
  end

  assign record_check = fuse_check(record[31:6]);

  assign pick_col = pick[SEL_W-1];
  assign pick_index = pick[SPARE_W-1:0];
  assign pick_addr = pick_col ? word.col[pick_index].addr : word.row[pick_index].addr;

  always_comb begin
    pick_rec            = '0;
    pick_rec.programmed = 1'b1;
    pick_rec.collar     = word_collar;
    pick_rec.kind       = pick_col;
    pick_rec.index      = pick_index;
    pick_rec.addr       = pick_addr;
  end

  // ===========================================================================
  // Program sequence
  // ===========================================================================
  logic               pick_now;
  logic               full;
  logic               matched;
  logic [PULSE_W-1:0] pulse_count;
  logic [ MARKER-1:0] bits_left;
  logic [  BIT_W-1:0] low_bit;

  always_comb begin
    low_bit = '0;
    for (int b = MARKER - 1; b >= 0; b--) begin
      if (bits_left[b]) begin
        low_bit = BIT_W'(b);
      end
    end
  end

  assign pick_now = (state == WALK) && word_valid;
  assign full     = (next_rec == FUSE_CNT_W'(FUSE_RECORDS));
  assign matched  = (rdata == record);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= IDLE;
      word_valid  <= 1'b0;
      abort_seen  <= 1'b0;
      prog        <= 1'b0;
      sense       <= 1'b0;
      advance     <= 1'b0;
      error       <= 1'b0;
      finished    <= 1'b0;
      pulse_count <= '0;
    end else begin
      pulse_count <= (state == PULSE) ? pulse_count + 1'b1 : '0;
      sense    <= 1'b0;
      advance  <= 1'b0;
      error    <= 1'b0;
      finished <= 1'b0;
      if (state != IDLE) begin
        abort_seen <= abort_seen || abort;
      end
      case (state)
        IDLE: begin
          if (start) begin
            state      <= WALK;
            word_valid <= 1'b0;
            abort_seen <= 1'b0;
          end
        end
        WALK: begin
          if (pick_now) begin
            if (abort_seen) begin
              state <= DRAIN;
            end else if (full) begin
              error <= 1'b1;
              state <= DRAIN;
            end else begin
              state <= SETUP;
            end
          end else if (capture) begin
            word_valid <= 1'b1;
          end else if (walk_end || abort_seen) begin
            state <= DRAIN;
          end
        end
        SETUP: begin
          prog  <= 1'b1;
          state <= PULSE;
        end
        PULSE: begin
          if (pulse_count == PULSE_W'(PULSE_CYCLES - 1)) begin
            prog  <= 1'b0;
            state <= GAP;
          end
        end
        GAP: begin
          if (bits_left != '0) begin
            prog  <= 1'b1;
            state <= PULSE;
          end else begin
            sense <= 1'b1;
            state <= VERIFY;
          end
        end
        VERIFY: begin
          if (rvalid) begin
            advance <= 1'b1;
            if (matched) begin
              state <= FLAG;
            end else begin
              error <= 1'b1;
              state <= DRAIN;
            end
          end
        end
        FLAG: begin
          if (write_next) begin
            state <= WRITE;
          end
        end
        WRITE: begin
          if (grant_write) begin
            if (abort_seen) begin
              state <= DRAIN;
            end else begin
              word_valid <= (todo != '0);
              state      <= WALK;
            end
          end
        end
        DRAIN: begin
          if (!rrf_req && flight_empty) begin
            finished <= 1'b1;
            state    <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Record payload
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (capture) begin
      word_collar <= return_collar;
      word        <= rrf_rdata;
      todo        <= return_todo;
    end
    if (pick_now) begin
      record <= pick_rec;
      sel    <= pick;
    end
    if (state == SETUP) begin
      record.check <= record_check;
      addr         <= next_rec[FUSE_AW-1:0];
      prog_bit     <= BIT_W'(MARKER);
      bits_left    <= {record[MARKER-1:$bits(record.check)], record_check};
    end else if ((state == GAP) && (bits_left != '0)) begin
      prog_bit           <= low_bit;
      bits_left[low_bit] <= 1'b0;
    end
    if ((state == VERIFY) && rvalid && matched) begin
      todo[sel] <= 1'b0;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (!sel[SEL_W-1] && (sel[SPARE_W-1:0] == SPARE_W'(s))) begin
          word.row[s].fused <= 1'b1;
        end
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (sel[SEL_W-1] && (sel[SPARE_W-1:0] == SPARE_W'(s))) begin
          word.col[s].fused <= 1'b1;
        end
      end
    end
  end

endmodule
