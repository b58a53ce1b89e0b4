// =============================================================================
// hmb_fuse_sense.sv : fuse record sense and record check
// =============================================================================

module hmb_fuse_sense
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control
    input  logic start,
    input  logic room,
    output logic finished,

    // eFuse macro
    output logic               sense,
    output logic [FUSE_AW-1:0] addr,
    input  logic               rvalid,
    input  logic [       31:0] rdata,

    // checked records
    output logic                  push,
    output logic [  COLLAR_W-1:0] collar,
    output logic                  kind,
    output logic [   SPARE_W-1:0] spare_index,
    output logic [     ROW_W-1:0] spare_addr,
    output logic                  bad,
    output logic                  next_load,
    output logic [FUSE_CNT_W-1:0] next_value
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam logic [FUSE_CNT_W-1:0] LAST_INDEX = FUSE_CNT_W'(FUSE_RECORDS - 1);

  // ===========================================================================
  // Sense issue
  // ===========================================================================
  // One sense is out at a time. The next one is decided in the cycle its
  // predecessor returns, so a record takes the sense latency plus one cycle.
  logic                  active;
  logic                  waiting;
  logic [FUSE_CNT_W-1:0] sense_index;
  logic [FUSE_CNT_W-1:0] out_index;
  logic                  returned;
  logic                  blank;
  logic                  stop;
  logic                  issue;

  assign returned = waiting && rvalid;
  assign blank    = (rdata == '0);
  assign stop     = returned && (blank || (out_index == LAST_INDEX));
  assign issue    = active && (!waiting || returned) && !stop && room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b1;
      waiting <= 1'b0;
      sense_index <= '0;
      sense <= 1'b0;
    end else begin
      sense <= issue;
      if (start) begin
        active <= 1'b1;
        waiting <= 1'b0;
        sense_index <= '0;
      end else begin
        if (stop) begin
          active <= 1'b0;
        end
        if (issue) begin
          sense_index <= sense_index + 1'b1;
          waiting <= 1'b1;
        end else if (returned) begin
          waiting <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      out_index <= sense_index;
    end
  end

  assign addr       = out_index[FUSE_AW-1:0];
  assign next_load  = returned;
  assign next_value = blank ? out_index : out_index + 1'b1;

  // ===========================================================================
  // Record check
  // ===========================================================================
  // The descriptor limits and the zero count of the returned record are
  // formed beside its register, so the check cycle holds only the compares.
  logic                        check_valid;
  fuse_rec_t                   record;
  fuse_rec_t                   sensed;
  logic      [            4:0] zero_count;
  logic      [SPARE_CNT_W-1:0] sensed_rows;
  logic      [SPARE_CNT_W-1:0] sensed_cols;
  logic      [     ROWS_W-1:0] sensed_depth;
  logic      [    WIDTH_W-1:0] sensed_width;
  logic      [SPARE_CNT_W-1:0] spare_count;
  logic      [     ROWS_W-1:0] addr_limit;
  logic                        marker_ok;
  logic                        check_ok;
  logic                        collar_ok;
  logic                        spare_ok;
  logic                        addr_ok;
  logic                        record_ok;

  assign sensed       = fuse_rec_t'(rdata);
  assign sensed_rows  = desc_of(sensed.collar).spare_rows;
  assign sensed_cols  = desc_of(sensed.collar).spare_cols;
  assign sensed_depth = desc_of(sensed.collar).rows;
  assign sensed_width = desc_of(sensed.collar).width;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= returned && !blank;
    end
  end

  always_ff @(posedge clk) begin
    if (returned) begin
      record      <= sensed;
      zero_count  <= fuse_check(rdata[31:6]);
      spare_count <= sensed.kind ? sensed_cols : sensed_rows;
      addr_limit  <= sensed.kind ? ROWS_W'(sensed_width) : sensed_depth;
    end
  end

  // A 1 left blank by a cut or weak pulse either raises the zero count or
  // lowers the stored count, so a record with any 1 missing fails the compare.
  assign marker_ok   = record.programmed;
  assign check_ok    = !record.zero && (record.check == zero_count);
  assign collar_ok   = (int'(record.collar) < NUM_COLLARS);
  assign spare_ok    = (SPARE_CNT_W'(record.index) < spare_count);
  assign addr_ok     = (ROWS_W'(record.addr) < addr_limit);
  assign record_ok   = marker_ok && check_ok && collar_ok && spare_ok && addr_ok;

  assign collar      = record.collar;
  assign kind        = record.kind;
  assign spare_index = record.index;
  assign spare_addr  = record.addr;
  assign push        = check_valid && record_ok;
  assign bad         = check_valid && !record_ok;
  assign finished    = !active && !waiting && !check_valid;

endmodule
