// =============================================================================
// hmb_sched.sv : slot scheduler and run sequencing
// =============================================================================

module hmb_sched
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter bit FAIL_LOG_EN = 1'b0,
    parameter bit FUSE_EN     = 1'b0
) (
    input logic clk,
    input logic rst_n,

    hmb_run_if.sched    run,
    hmb_slot_if.sched   slot,
    hmb_report_if.sched report,
    hmb_rrf_if.req_port rrf,
    hmb_load_if.sched   load,
    hmb_fuse_if.sched   fuse,
    hmb_diag_if.sched   diag
);

  // fuse and diagnosis commands not yet sequenced
  assign fuse.sense_start = 1'b0;
  assign fuse.prog_start  = 1'b0;
  assign fuse.abort       = 1'b0;
  assign diag.arm         = 1'b0;
  assign diag.resume      = 1'b0;


  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  localparam int unsigned MEM_IDX_W = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;
  localparam int unsigned ROUND_W = 3;
  localparam int unsigned OUTSTAND_W = COLLAR_W + 1;

  typedef enum logic [3:0] {
    IDLE,
    RUN,
    ROUND_LOAD,
    DRAIN,
    WALK_PICK,
    WALK_READ,
    WALK_WAIT,
    WALK_WRITE,
    RELOAD,
    CMD_LOAD
  } state_e;

  // ===========================================================================
  // Command decode
  // ===========================================================================
  state_e state;
  logic   abort_seen;
  logic   power_on;
  logic   active;
  logic   accept_test;
  logic   accept_repair;
  logic   accept_load;
  logic   accept_abort;
  logic   refuse;
  logic   abortable;

  assign power_on  = load.busy || !load.rrf_ready;
  assign active    = (state != IDLE);
  assign abortable = (state == RUN) || (state == ROUND_LOAD);

  always_comb begin
    accept_test   = 1'b0;
    accept_repair = 1'b0;
    accept_load   = 1'b0;
    accept_abort  = 1'b0;
    refuse        = 1'b0;
    if (run.cmd_valid) begin
      if (run.cmd == OPC_ABORT) begin
        accept_abort = abortable && !abort_seen;
      end else if (active || power_on) begin
        refuse = 1'b1;
      end else begin
        case (run.cmd)
          OPC_TEST:   accept_test = 1'b1;
          OPC_REPAIR: accept_repair = 1'b1;
          OPC_LOAD:   accept_load = 1'b1;
          default:    refuse = 1'b1;
        endcase
      end
    end
  end

  // ===========================================================================
  // Submodule wiring
  // ===========================================================================
  logic                          prep_load;
  logic        [NUM_COLLARS-1:0] prep_mask;
  logic                          prep_flush;
  logic                          prep_idle;
  logic                          prep_req;
  logic        [   COLLAR_W-1:0] prep_addr;
  logic                          prep_gnt;
  logic                          prep_rvalid;
  logic                          skip_valid;
  logic        [   COLLAR_W-1:0] skip_mem;
  logic                          head_valid;
  logic        [   COLLAR_W-1:0] head_mem;
  logic        [   WEIGHT_W-1:0] head_weight;
  logic        [SPARE_CNT_W-1:0] head_rows;
  logic        [SPARE_CNT_W-1:0] head_cols;
  logic                          head_pop;
  logic                          start_allow;
  logic                          slots_idle;
  run_mode_e                     round_mode;
  logic                          walk_req;
  logic                          walk_we;
  logic        [   COLLAR_W-1:0] walk_mem;
  rrf_word_t                     walk_word;
  logic                          walking;
  logic                          clear_all;
  logic                          final_valid;
  mem_status_e                   final_status;
  logic                          withdraw_valid;
  logic                          abort_clear;
  logic        [NUM_COLLARS-1:0] aborted;
  logic        [NUM_COLLARS-1:0] testing;

  // ===========================================================================
  // Candidate preparation
  // ===========================================================================
  hmb_sched_prep u_prep (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (prep_load),
      .load_mask  (prep_mask),
      .flush      (prep_flush),
      .budget     (run.budget),
      .idle       (prep_idle),
      .rrf_req    (prep_req),
      .rrf_addr   (prep_addr),
      .rrf_gnt    (prep_gnt),
      .rrf_rvalid (prep_rvalid),
      .rrf_rdata  (rrf.rdata),
      .skip_valid (skip_valid),
      .skip_mem   (skip_mem),
      .head_valid (head_valid),
      .head_mem   (head_mem),
      .head_weight(head_weight),
      .head_rows  (head_rows),
      .head_cols  (head_cols),
      .head_pop   (head_pop)
  );

  // ===========================================================================
  // Slots
  // ===========================================================================
  assign start_allow = (state == RUN) && !accept_abort;

  hmb_sched_slots u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .allow      (start_allow),
      .mode       (round_mode),
      .budget     (run.budget),
      .head_valid (head_valid),
      .head_mem   (head_mem),
      .head_weight(head_weight),
      .head_rows  (head_rows),
      .head_cols  (head_cols),
      .head_pop   (head_pop),
      .slot       (slot),
      .slots_idle (slots_idle)
  );

  // ===========================================================================
  // Repair register file port
  // ===========================================================================
  assign walking     = (state == WALK_READ) || (state == WALK_WAIT) || (state == WALK_WRITE);
  assign rrf.req     = walking ? walk_req : prep_req;
  assign rrf.we      = walking && walk_we;
  assign rrf.addr    = walking ? walk_mem : prep_addr;
  assign rrf.wdata   = walk_word;
  assign prep_gnt    = rrf.gnt && !walking;
  assign prep_rvalid = rrf.rvalid && !walking;

  // ===========================================================================
  // Report handling
  // ===========================================================================
  logic                   repair_cmd;
  logic [    ROUND_W-1:0] round;
  logic                   report_dropped;
  logic                   report_pass;
  logic                   report_repaired;
  logic                   last_round;
  logic [NUM_COLLARS-1:0] retest;
  logic [NUM_COLLARS-1:0] unproven;
  logic [NUM_COLLARS-1:0] proven;
  logic [  MEM_IDX_W-1:0] report_index;
  logic [ OUTSTAND_W-1:0] outstanding;

  assign report_index    = report.mem[MEM_IDX_W-1:0];
  assign report_dropped  = aborted[report_index];
  assign report_pass     = (report.status == ST_PASS);
  assign report_repaired = (report.status == ST_REPAIRED);
  assign last_round      = (round == ROUND_W'(REPAIR_ROUNDS + 1));

  // A retest that passes keeps REPAIRED. The retest after the last analysis
  // round runs go/no-go, so anything but PASS there is IRREPARABLE.
  always_comb begin
    final_status = report.status;
    if (repair_cmd && (round != ROUND_W'(1))) begin
      if (report_pass || (report_repaired && !last_round)) begin
        final_status = ST_REPAIRED;
      end else begin
        final_status = ST_IRREPARABLE;
      end
    end
  end

  assign final_valid = report.valid && !report_dropped;

  // ===========================================================================
  // Run sequencing
  // ===========================================================================
  logic                   round_end;
  logic                   next_round;
  logic                   drain_end;
  logic                   walk_found;
  logic [  MEM_IDX_W-1:0] walk_index;
  logic [NUM_COLLARS-1:0] walk_mask;
  logic [NUM_COLLARS-1:0] withdraw;
  logic                   run_end;
  logic                   done;
  logic                   cmd_err;
  logic                   abort_pulse;
  logic [           31:0] run_count;
  logic [           31:0] run_cycles;
  logic                   load_req;

  assign round_end = (state == RUN) && prep_idle && slots_idle && (outstanding == '0);
  assign drain_end = (state == DRAIN) && prep_idle && slots_idle && (outstanding == '0);

  hmb_sched_ffs #(
      .WIDTH  (NUM_COLLARS),
      .INDEX_W(MEM_IDX_W)
  ) u_walk (
      .mask (walk_mask),
      .found(walk_found),
      .index(walk_index)
  );

  assign clear_all  = accept_test || accept_repair;
  assign next_round = (state == ROUND_LOAD) && load.done && !abort_seen && !accept_abort;
  assign prep_load  = clear_all || next_round;
  assign prep_mask  = clear_all ? run.enable[NUM_COLLARS-1:0] : retest;
  assign prep_flush = accept_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= IDLE;
      repair_cmd  <= 1'b0;
      round       <= '0;
      round_mode  <= MODE_TEST;
      abort_seen  <= 1'b0;
      outstanding <= '0;
      retest      <= '0;
      unproven    <= '0;
      proven      <= '0;
      aborted     <= '0;
      walk_mask   <= '0;
      withdraw    <= '0;
      walk_mem    <= '0;
      walk_req    <= 1'b0;
      walk_we     <= 1'b0;
      load_req    <= 1'b0;
    end else begin
      load_req <= 1'b0;

      // outstanding reports
      outstanding <= outstanding + OUTSTAND_W'(head_pop) - OUTSTAND_W'(report.valid);

      // report bookkeeping
      if (final_valid && repair_cmd) begin
        if (report_repaired && !last_round) begin
          retest[report_index]   <= 1'b1;
          unproven[report_index] <= 1'b1;
        end else if (report_pass && (round != ROUND_W'(1))) begin
          unproven[report_index] <= 1'b0;
          proven[report_index]   <= 1'b1;
        end else begin
          unproven[report_index] <= 1'b0;
        end
      end

      case (state)
        IDLE: begin
          abort_seen <= 1'b0;
          aborted    <= '0;
          if (clear_all) begin
            state      <= RUN;
            repair_cmd <= accept_repair;
            round      <= ROUND_W'(1);
            round_mode <= accept_repair ? MODE_REPAIR : MODE_TEST;
            retest     <= '0;
            unproven   <= '0;
            proven     <= '0;
          end else if (accept_load) begin
            state    <= CMD_LOAD;
            load_req <= 1'b1;
          end
        end

        RUN: begin
          if (accept_abort) begin
            state      <= DRAIN;
            abort_seen <= 1'b1;
            aborted    <= testing;
          end else if (round_end) begin
            if (repair_cmd && (retest != '0)) begin
              state    <= ROUND_LOAD;
              load_req <= 1'b1;
            end else if (repair_cmd) begin
              state     <= WALK_PICK;
              walk_mask <= proven;
              withdraw  <= '0;
            end else begin
              state <= IDLE;
            end
          end
        end

        ROUND_LOAD: begin
          if (accept_abort) begin
            abort_seen <= 1'b1;
          end
          if (load.done) begin
            if (abort_seen || accept_abort) begin
              state     <= WALK_PICK;
              walk_mask <= proven | unproven;
              withdraw  <= unproven;
              retest    <= '0;
            end else begin
              state      <= RUN;
              round      <= round + 1'b1;
              round_mode <= (round == ROUND_W'(REPAIR_ROUNDS)) ? MODE_TEST : MODE_RETEST;
              retest     <= '0;
            end
          end
        end

        DRAIN: begin
          if (drain_end) begin
            if (repair_cmd) begin
              state     <= WALK_PICK;
              walk_mask <= proven | unproven | aborted;
              withdraw  <= unproven | aborted;
            end else begin
              state <= IDLE;
            end
          end
        end

        WALK_PICK: begin
          if (walk_found) begin
            state    <= WALK_READ;
            walk_mem <= COLLAR_W'(walk_index);
            walk_req <= 1'b1;
            walk_we  <= 1'b0;
          end else if (abort_seen) begin
            state    <= RELOAD;
            load_req <= 1'b1;
          end else begin
            state <= IDLE;
          end
        end

        WALK_READ: begin
          if (rrf.gnt) begin
            state    <= WALK_WAIT;
            walk_req <= 1'b0;
          end
        end

        WALK_WAIT: begin
          if (rrf.rvalid) begin
            state    <= WALK_WRITE;
            walk_req <= 1'b1;
            walk_we  <= 1'b1;
          end
        end

        WALK_WRITE: begin
          if (rrf.gnt) begin
            state                              <= WALK_PICK;
            walk_req                           <= 1'b0;
            walk_we                            <= 1'b0;
            walk_mask[walk_mem[MEM_IDX_W-1:0]] <= 1'b0;
          end
        end

        RELOAD, CMD_LOAD: begin
          if (load.done) begin
            state <= IDLE;
          end
        end

        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Fresh flag update
  // ===========================================================================
  // Spares of a withdrawn memory that are still fresh are removed. A memory
  // that passed its retest keeps its spares and loses only the fresh flags.
  always_ff @(posedge clk) begin
    if (rrf.rvalid && (state == WALK_WAIT)) begin
      walk_word <= rrf.rdata;
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        if (rrf.rdata.row[spare].fresh) begin
          walk_word.row[spare] <= withdraw[walk_mem[MEM_IDX_W-1:0]] ? '0 : '{
              valid: rrf.rdata.row[spare].valid,
              fused: rrf.rdata.row[spare].fused,
              fresh: 1'b0,
              addr: rrf.rdata.row[spare].addr
          };
        end
      end
      for (int spare = 0; spare < SPARE_COLS; spare++) begin
        if (rrf.rdata.col[spare].fresh) begin
          walk_word.col[spare] <= withdraw[walk_mem[MEM_IDX_W-1:0]] ? '0 : '{
              valid: rrf.rdata.col[spare].valid,
              fused: rrf.rdata.col[spare].fused,
              fresh: 1'b0,
              addr: rrf.rdata.col[spare].addr
          };
        end
      end
    end
  end

  assign withdraw_valid = (state == WALK_WRITE) && rrf.gnt && withdraw[walk_mem[MEM_IDX_W-1:0]];
  assign abort_clear    = drain_end;

  // ===========================================================================
  // Status array and counters
  // ===========================================================================
  hmb_sched_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_all      (clear_all),
      .start_valid    (head_pop),
      .start_mem      (head_mem),
      .start_retest   (repair_cmd && (round != ROUND_W'(1))),
      .skip_valid     (skip_valid),
      .skip_mem       (skip_mem),
      .report_valid   (final_valid),
      .report_mem     (report.mem),
      .report_status  (final_status),
      .withdraw_valid (withdraw_valid),
      .withdraw_mem   (walk_mem),
      .abort_clear    (abort_clear),
      .abort_mask     (aborted),
      .mem_status     (run.mem_status),
      .testing        (testing),
      .weight_skip    (run.weight_skip),
      .cnt_pass       (run.cnt_pass),
      .cnt_fail       (run.cnt_fail),
      .cnt_repaired   (run.cnt_repaired),
      .cnt_irreparable(run.cnt_irreparable)
  );

  // ===========================================================================
  // Command end and run time
  // ===========================================================================
  always_comb begin
    run_end = 1'b0;
    case (state)
      RUN:       run_end = round_end && !accept_abort && !repair_cmd;
      DRAIN:     run_end = drain_end && !repair_cmd;
      WALK_PICK: run_end = !walk_found && !abort_seen;
      RELOAD:    run_end = load.done;
      CMD_LOAD:  run_end = load.done;
      default:   run_end = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done        <= 1'b0;
      cmd_err     <= 1'b0;
      abort_pulse <= 1'b0;
      run_count   <= '0;
      run_cycles  <= '0;
    end else begin
      done        <= run_end;
      cmd_err     <= refuse;
      abort_pulse <= accept_abort;
      if (clear_all || accept_load) begin
        run_count <= 32'd1;
      end else if (active) begin
        run_count <= run_count + 32'd1;
      end
      if (run_end) begin
        run_cycles <= run_count + 32'd1;
      end
    end
  end

  assign run.busy           = active || power_on;
  assign run.stopped        = 1'b0;
  assign run.done           = done;
  assign run.cmd_err        = cmd_err;
  assign run.run_cycles     = run_cycles;
  assign slot.abort         = abort_pulse;
  assign slot.abort_stop_en = run.abort_stop_en;
  assign load.req           = load_req;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================
  // A slot is freed by the RA2 release alone, so the sequencer status, the
  // RA1 halt and the load result are not needed here. Enable bits above the
  // build's collar count have no memory.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;

  always_comb begin
    unused_inputs = load.error ^ load.repair_done;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      unused_inputs = unused_inputs ^ slot.busy[s] ^ slot.end_sent[s] ^ slot.halt[s];
    end
    for (int mem = NUM_COLLARS; mem < MAX_COLLARS; mem++) begin
      unused_inputs = unused_inputs ^ run.enable[mem];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
