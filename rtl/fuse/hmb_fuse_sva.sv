// =============================================================================
// hmb_fuse_sva.sv : fuse controller macro, program and merge checks
// =============================================================================

module hmb_fuse_sva
  import hmb_pkg::*;
#(
    parameter int unsigned FUSE_AW      = 8,
    parameter int unsigned PULSE_CYCLES = 16,
    parameter int unsigned QUEUE_DEPTH  = 4,
    parameter int unsigned COUNT_W      = 3,
    parameter int unsigned OPEN_W       = 2
) (
    input logic clk,
    input logic rst_n,

    // eFuse macro
    input logic [FUSE_AW-1:0] efuse_addr,
    input logic               efuse_sense,
    input logic               efuse_rvalid,
    input logic [       31:0] efuse_rdata,
    input logic               efuse_prog,
    input logic [        4:0] efuse_bit,

    // command and status
    input logic                  prog_start,
    input logic                  programming,
    input logic                  busy,
    input logic                  done,
    input logic                  sensed,
    input logic [FUSE_CNT_W-1:0] next_rec,

    // repair register file port
    input logic                     rrf_req,
    input logic                     rrf_we,
    input logic      [COLLAR_W-1:0] rrf_addr,
    input rrf_word_t                rrf_wdata,
    input logic                     rrf_gnt,
    input logic                     rrf_rvalid,

    // merge pipeline
    input logic                     queue_push,
    input logic                     queue_pop,
    input logic      [ COUNT_W-1:0] queue_count,
    input logic      [  OPEN_W-1:0] open,
    input logic                     merge_returned,
    input logic      [COLLAR_W-1:0] merge_collar,
    input logic                     merge_kind,
    input logic      [   ROW_W-1:0] merge_addr,
    input logic      [COLLAR_W-1:0] prog_collar,
    input logic                     prog_kind,
    input logic      [   ROW_W-1:0] prog_addr,
    input fuse_rec_t                prog_record,
    input logic                     check_valid,
    input fuse_rec_t                check_record,
    input logic                     check_push,
    input logic                     check_bad,
    input logic                     held_valid,
    input logic                     write_held,
    input logic                     write_now,
    input logic                     prog_returned
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // Record format
  // ===========================================================================
  // Counted with $countones, apart from the package function that the
  // design uses.
  function automatic logic coded(input fuse_rec_t rec);
    coded = rec.programmed && !rec.zero &&
        (int'(rec.check) ==
         $countones(~{rec.programmed, rec.collar, rec.kind, rec.index, rec.addr}));
  endfunction

  function automatic logic in_limits(input logic [COLLAR_W-1:0] collar, input logic kind,
                                     input logic [SPARE_W-1:0] index, input logic [ROW_W-1:0] addr);
    if (int'(collar) >= hmb_build_pkg::NUM_COLLARS) begin
      in_limits = 1'b0;
    end else if (kind) begin
      in_limits = (int'(index) < int'(hmb_build_pkg::desc_of(collar).spare_cols)) &&
          (int'(addr) < int'(hmb_build_pkg::desc_of(collar).width));
    end else begin
      in_limits = (int'(index) < int'(hmb_build_pkg::desc_of(collar).spare_rows)) &&
          (int'(addr) < int'(hmb_build_pkg::desc_of(collar).rows));
    end
  endfunction

  // every checked record is either merged or counted bad
  logic check_coded;
  logic check_in_limits;

  assign check_coded = coded(check_record);
  assign check_in_limits = in_limits(
      check_record.collar, check_record.kind, check_record.index, check_record.addr
  );

  a_sense_class :
  assert property (check_valid |-> check_push == (check_coded && check_in_limits)
      && check_bad == !check_push);

  a_merge_coded :
  assert property (check_push |-> coded(check_record));

  // every pulse blows a 1 of a well-formed record
  a_prog_coded :
  assert property (efuse_prog |-> coded(prog_record) && prog_record[efuse_bit]);

  // ===========================================================================
  // Macro protocol
  // ===========================================================================
  logic sense_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sense_out <= 1'b0;
    end else if (efuse_sense) begin
      sense_out <= 1'b1;
    end else if (efuse_rvalid) begin
      sense_out <= 1'b0;
    end
  end

  a_one_sense_out :
  assert property (efuse_sense |-> !sense_out);

  a_no_prog_with_sense :
  assert property (!(efuse_prog && efuse_sense));

  a_prog_no_sense_out :
  assert property (efuse_prog |-> !sense_out);

  a_pulse_length :
  assert property ($rose(efuse_prog) |-> efuse_prog [* PULSE_CYCLES] ##1 !efuse_prog);

  a_pulse_stable :
  assert property (efuse_prog && $past(efuse_prog) |-> $stable(efuse_addr) && $stable(efuse_bit));

  // ===========================================================================
  // Append-only program
  // ===========================================================================
  logic [FUSE_CNT_W-1:0] start_next;

  always_ff @(posedge clk) begin
    if (prog_start) begin
      start_next <= next_rec;
    end
  end

  a_prog_in_command :
  assert property (efuse_prog |-> programming);

  a_prog_not_below_start :
  assert property (efuse_prog |-> FUSE_CNT_W'(efuse_addr) >= start_next);

  a_prog_at_next :
  assert property (efuse_prog |-> FUSE_CNT_W'(efuse_addr) == next_rec);

  // ===========================================================================
  // Fused flag only after a verified sense
  // ===========================================================================
  // The last record sensed since the last pulse must be a valid record that
  // names the spare, and the word written must hold that spare fused.
  logic                  verified;
  fuse_rec_t             sensed_rec;
  logic                  flag_write;
  logic                  flag_valid;
  logic                  flag_fused;
  logic      [ROW_W-1:0] flag_addr;
  logic                  record_ok;
  logic                  spare_ok;
  logic                  names_spare;

  always_comb begin
    if (sensed_rec.kind) begin
      flag_valid = rrf_wdata.col[sensed_rec.index].valid;
      flag_fused = rrf_wdata.col[sensed_rec.index].fused;
      flag_addr  = rrf_wdata.col[sensed_rec.index].addr;
    end else begin
      flag_valid = rrf_wdata.row[sensed_rec.index].valid;
      flag_fused = rrf_wdata.row[sensed_rec.index].fused;
      flag_addr  = rrf_wdata.row[sensed_rec.index].addr;
    end
  end

  assign flag_write  = programming && rrf_req && rrf_we && rrf_gnt;
  assign record_ok   = coded(sensed_rec);
  assign spare_ok    = flag_valid && flag_fused && (flag_addr == sensed_rec.addr);
  assign names_spare = record_ok && spare_ok && (sensed_rec.collar == rrf_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verified <= 1'b0;
    end else if (efuse_prog || flag_write || prog_start) begin
      verified <= 1'b0;
    end else if (programming && efuse_rvalid) begin
      verified <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (programming && efuse_rvalid) begin
      sensed_rec <= fuse_rec_t'(efuse_rdata);
    end
  end

  a_flag_after_verify :
  assert property (flag_write |-> verified && names_spare);

  // ===========================================================================
  // Spare addresses within the memory
  // ===========================================================================
  function automatic logic in_memory(input logic [COLLAR_W-1:0] collar, input logic kind,
                                     input logic [ROW_W-1:0] addr);
    if (kind) begin
      in_memory = int'(addr) < int'(hmb_build_pkg::desc_of(collar).width);
    end else begin
      in_memory = int'(addr) < int'(hmb_build_pkg::desc_of(collar).rows);
    end
  endfunction

  a_merge_in_memory :
  assert property (merge_returned |-> in_memory(merge_collar, merge_kind, merge_addr));

  a_prog_in_memory :
  assert property (efuse_prog |-> in_memory(prog_collar, prog_kind, prog_addr));

  // ===========================================================================
  // Command status
  // ===========================================================================
  a_done_pulse :
  assert property (done |=> !done);

  a_done_ends_busy :
  assert property (done |-> !busy);

  a_sensed_stays :
  assert property (sensed |=> sensed);

  // ===========================================================================
  // Merge pipeline
  // ===========================================================================
  a_queue_no_overflow :
  assert property (queue_push |-> queue_count < COUNT_W'(QUEUE_DEPTH));

  a_queue_no_underflow :
  assert property (queue_pop |-> queue_count != '0);

  a_open_bound :
  assert property (open <= OPEN_W'(2));

  a_held_not_lost :
  assert property (merge_returned && !write_now |-> !held_valid || write_held);

  a_return_expected :
  assert property (rrf_rvalid == (merge_returned || prog_returned));

  a_rrf_hold :
  assert property (rrf_req && !rrf_gnt |=> rrf_req && $stable(
      rrf_we
  ) && $stable(
      rrf_addr
  ) && $stable(
      rrf_wdata
  ));

endmodule

bind hmb_fuse hmb_fuse_sva #(
    .FUSE_AW    (hmb_build_pkg::FUSE_AW),
    .QUEUE_DEPTH(MERGE_DEPTH),
    .COUNT_W    ($clog2(MERGE_DEPTH + 1)),
    .OPEN_W     (2)
) u_fuse_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .efuse_addr    (efuse_addr),
    .efuse_sense   (efuse_sense),
    .efuse_rvalid  (efuse_rvalid),
    .efuse_rdata   (efuse_rdata),
    .efuse_prog    (efuse_prog),
    .efuse_bit     (efuse_bit),
    .prog_start    (prog_start),
    .programming   (state == PROGRAMMING),
    .busy          (fuse.busy),
    .done          (fuse.done),
    .sensed        (fuse.sensed),
    .next_rec      (next_rec),
    .rrf_req       (rrf.req),
    .rrf_we        (rrf.we),
    .rrf_addr      (rrf.addr),
    .rrf_wdata     (rrf.wdata),
    .rrf_gnt       (rrf.gnt),
    .rrf_rvalid    (rrf.rvalid),
    .queue_push    (u_merge.push),
    .queue_pop     (u_merge.pop),
    .queue_count   (u_merge.count),
    .open          (u_merge.open),
    .merge_returned(u_merge.returned),
    .merge_collar  (u_merge.return_rec.collar),
    .merge_kind    (u_merge.return_rec.kind),
    .merge_addr    (u_merge.return_rec.addr),
    .prog_collar   (u_prog.record.collar),
    .prog_kind     (u_prog.record.kind),
    .prog_addr     (u_prog.record.addr),
    .prog_record   (u_prog.record),
    .check_valid   (u_sense.check_valid),
    .check_record  (u_sense.record),
    .check_push    (u_sense.push),
    .check_bad     (u_sense.bad),
    .held_valid    (u_merge.held_valid),
    .write_held    (u_merge.write_held),
    .write_now     (u_merge.write_now),
    .prog_returned (u_prog.flight_valid[1])
);
