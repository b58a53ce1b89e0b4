// =============================================================================
// hmb_fuse.sv : eFuse sense, merge and program controller
// =============================================================================

module hmb_fuse
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmb_fuse_if.fuse    fuse,
    hmb_rrf_if.req_port rrf,
    hmb_load_if.mon     load,

    // eFuse macro
    output logic [FUSE_AW-1:0] efuse_addr,
    output logic               efuse_sense,
    input  logic               efuse_rvalid,
    input  logic [       31:0] efuse_rdata,
    output logic               efuse_prog,
    output logic [        4:0] efuse_bit
);

  // NEXT and BAD count up to FUSE_RECORDS itself, so a full array or one bad
  // record per index still fits.
  if (FUSE_RECORDS >= (1 << FUSE_CNT_W)) begin : g_count_width
    $error(
        "hmb_fuse: %0d fuse records do not fit the %0d-bit record count", FUSE_RECORDS, FUSE_CNT_W
    );
  end

  // ===========================================================================
  // Command state
  // ===========================================================================
  typedef enum logic [1:0] {
    IDLE,
    SENSING,
    PROGRAMMING
  } state_e;

  state_e state;
  logic   power_on;
  logic   boot_merged;
  logic   sensed;
  logic   done;
  logic   sense_start;
  logic   prog_start;
  logic   sense_finished;
  logic   merge_idle;
  logic   prog_finished;

  assign sense_start = (state == IDLE) && fuse.sense_start;
  assign prog_start  = (state == IDLE) && fuse.prog_start && !fuse.sense_start;

  // The sense starts by itself after reset, beside the clear pass.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= SENSING;
      power_on    <= 1'b1;
      boot_merged <= 1'b0;
      sensed      <= 1'b0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        IDLE: begin
          if (sense_start) begin
            state <= SENSING;
          end else if (prog_start) begin
            state <= PROGRAMMING;
          end
        end
        SENSING: begin
          if (sense_finished && merge_idle) begin
            state    <= IDLE;
            power_on <= 1'b0;
            if (power_on) begin
              boot_merged <= 1'b1;
            end else begin
              done <= 1'b1;
            end
          end
        end
        PROGRAMMING: begin
          if (prog_finished) begin
            state <= IDLE;
            done  <= 1'b1;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
      // the file is final once the clear pass has also ended
      if (boot_merged && load.rrf_ready) begin
        sensed <= 1'b1;
      end
    end
  end

  assign fuse.busy   = (state != IDLE);
  assign fuse.done   = done;
  assign fuse.sensed = sensed;

  // ===========================================================================
  // Sense and merge
  // ===========================================================================
  localparam int unsigned MERGE_DEPTH = 4;

  logic                       sense_room;
  logic                       sense_push;
  logic      [  COLLAR_W-1:0] sense_collar;
  logic                       sense_kind;
  logic      [   SPARE_W-1:0] sense_index;
  logic      [     ROW_W-1:0] sense_spare;
  logic                       sense_bad;
  logic                       next_load;
  logic      [FUSE_CNT_W-1:0] next_value;
  logic                       sense_req;
  logic      [   FUSE_AW-1:0] sense_addr;
  logic                       merge_req;
  logic                       merge_we;
  logic      [  COLLAR_W-1:0] merge_addr;
  rrf_word_t                  merge_wdata;

  hmb_fuse_sense u_sense (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (sense_start),
      .room       (sense_room),
      .finished   (sense_finished),
      .sense      (sense_req),
      .addr       (sense_addr),
      .rvalid     (efuse_rvalid),
      .rdata      (efuse_rdata),
      .push       (sense_push),
      .collar     (sense_collar),
      .kind       (sense_kind),
      .spare_index(sense_index),
      .spare_addr (sense_spare),
      .bad        (sense_bad),
      .next_load  (next_load),
      .next_value (next_value)
  );

  hmb_fuse_merge #(
      .DEPTH(MERGE_DEPTH)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sense_start),
      .push     (sense_push),
      .collar   (sense_collar),
      .kind     (sense_kind),
      .index    (sense_index),
      .addr     (sense_spare),
      .room     (sense_room),
      .idle     (merge_idle),
      .rrf_req  (merge_req),
      .rrf_we   (merge_we),
      .rrf_addr (merge_addr),
      .rrf_wdata(merge_wdata),
      .rrf_gnt  (rrf.gnt && merge_req),
      .rrf_rdata(rrf.rdata)
  );

  // ===========================================================================
  // Program
  // ===========================================================================
  logic                       prog_advance;
  logic                       prog_error;
  logic                       prog_sense;
  logic                       prog_pulse;
  logic      [   FUSE_AW-1:0] prog_addr;
  logic      [           4:0] prog_bit;
  logic                       prog_req;
  logic                       prog_we;
  logic      [  COLLAR_W-1:0] prog_rrf_addr;
  rrf_word_t                  prog_wdata;
  logic      [FUSE_CNT_W-1:0] next_rec;

  hmb_fuse_prog u_prog (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (prog_start),
      .abort    (fuse.abort),
      .next_rec (next_rec),
      .advance  (prog_advance),
      .error    (prog_error),
      .finished (prog_finished),
      .sense    (prog_sense),
      .prog     (prog_pulse),
      .addr     (prog_addr),
      .prog_bit (prog_bit),
      .rvalid   (efuse_rvalid),
      .rdata    (efuse_rdata),
      .rrf_req  (prog_req),
      .rrf_we   (prog_we),
      .rrf_addr (prog_rrf_addr),
      .rrf_wdata(prog_wdata),
      .rrf_gnt  (rrf.gnt && prog_req),
      .rrf_rdata(rrf.rdata)
  );

  // ===========================================================================
  // Status
  // ===========================================================================
  logic [FUSE_CNT_W-1:0] bad_recs;
  logic                  err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_rec <= '0;
      bad_recs <= '0;
      err      <= 1'b0;
    end else begin
      err <= sense_bad || prog_error;
      if (sense_start) begin
        next_rec <= '0;
        bad_recs <= '0;
      end else begin
        if (next_load) begin
          next_rec <= next_value;
        end else if (prog_advance) begin
          next_rec <= next_rec + 1'b1;
        end
        if (sense_bad) begin
          bad_recs <= bad_recs + 1'b1;
        end
      end
    end
  end

  assign fuse.err      = err;
  assign fuse.next_rec = next_rec;
  assign fuse.bad_recs = bad_recs;

  // ===========================================================================
  // Macro and file ports
  // ===========================================================================
  // Only the engine of the current state drives a request, so the requests
  // are ORed and the fields follow the state. The pulse is gated with rst_n
  // because its flop is unknown until the first clock edge of reset.
  assign efuse_sense   = sense_req || prog_sense;
  assign efuse_addr    = (state == PROGRAMMING) ? prog_addr : sense_addr;
  assign efuse_prog    = prog_pulse && rst_n;
  assign efuse_bit     = prog_bit;

  assign rrf.req       = merge_req || prog_req;
  assign rrf.we        = (state == PROGRAMMING) ? prog_we : merge_we;
  assign rrf.addr      = (state == PROGRAMMING) ? prog_rrf_addr : merge_addr;
  assign rrf.wdata     = (state == PROGRAMMING) ? prog_wdata : merge_wdata;

endmodule
