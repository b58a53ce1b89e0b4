// =============================================================================
// hmb_sched.sv : slot scheduler and run sequencing
// =============================================================================

module hmb_sched
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter bit          FAIL_LOG_EN = 1'b0,
    parameter bit          FUSE_EN     = 1'b0,
    parameter int unsigned CYCLE_W     = 32
) (
    input logic clk,
    input logic rst_n,

    hmb_run_if.sched    run,
    hmb_slot_if.sched   slot,
    hmb_report_if.sched report,
    hmb_rrf_if.req_port rrf,
    hmb_load_if.sched   load,
    hmb_fuse_if.sched   fuse,
    hmb_diag_if.sched   diag,

    // spare use of every memory
    input spare_use_t [NUM_COLLARS-1:0] spare_use
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  localparam int unsigned MEM_IDX_W = (NUM_COLLARS > 1) ? $clog2(NUM_COLLARS) : 1;
  localparam int unsigned ROUND_W = 3;
  localparam int unsigned OUTSTAND_W = COLLAR_W + 1;
  localparam int unsigned BATCH_CNT_W = $clog2(NUM_SLOTS + 1);

  typedef enum logic [3:0] {
    IDLE,
    RUN,
    ROUND_LOAD,
    DRAIN,
    WALK,
    RELOAD,
    CMD_LOAD,
    FUSE_SENSE,
    FUSE_PROG
  } state_e;

  // ===========================================================================
  // Command decode
  // ===========================================================================
  state_e state;
  logic   abort_seen;
  logic   diag_cmd;
  logic   resume_wait;
  logic   power_on;
  logic   active;
  logic   stopped;
  logic   accept_test;
  logic   accept_repair;
  logic   accept_diag;
  logic   accept_load;
  logic   accept_sense;
  logic   accept_prog;
  logic   accept_resume;
  logic   accept_abort;
  logic   refuse;
  logic   abortable;
  logic   resumable;
  logic   prog_abortable;

  assign power_on       = load.busy || !load.rrf_ready;
  assign active         = (state != IDLE);
  assign stopped        = diag_cmd && active && diag.stopped && !resume_wait;
  assign prog_abortable = (state == FUSE_PROG) && !fuse.done;
  assign abortable      = (state == RUN) || (state == ROUND_LOAD) || prog_abortable;
  assign resumable      = (state == RUN) && stopped;

  // mode of a run accepted in this cycle
  run_mode_e accept_mode;

  always_comb begin
    accept_mode = MODE_TEST;
    if (accept_repair) begin
      accept_mode = MODE_REPAIR;
    end else if (accept_diag) begin
      accept_mode = MODE_DIAG;
    end
  end

  always_comb begin
    accept_test   = 1'b0;
    accept_repair = 1'b0;
    accept_diag   = 1'b0;
    accept_load   = 1'b0;
    accept_sense  = 1'b0;
    accept_prog   = 1'b0;
    accept_resume = 1'b0;
    accept_abort  = 1'b0;
    refuse        = 1'b0;
    if (run.cmd_valid) begin
      if (run.cmd == OPC_ABORT) begin
        accept_abort = abortable && !abort_seen;
      end else if (run.cmd == OPC_RESUME) begin
        accept_resume = resumable;
        refuse        = !resumable;
      end else if (active || power_on) begin
        refuse = 1'b1;
      end else begin
        // DIAG and the fuse commands are refused when their unit is absent
        case (run.cmd)
          OPC_TEST:   accept_test = 1'b1;
          OPC_REPAIR: accept_repair = 1'b1;
          OPC_LOAD:   accept_load = 1'b1;
          OPC_DIAG: begin
            accept_diag = FAIL_LOG_EN;
            refuse      = !FAIL_LOG_EN;
          end
          OPC_FUSE_SENSE: begin
            accept_sense = FUSE_EN;
            refuse       = !FUSE_EN;
          end
          OPC_FUSE_PROG: begin
            accept_prog = FUSE_EN;
            refuse      = !FUSE_EN;
          end
          default:    refuse = 1'b1;
        endcase
      end
    end
  end

  // ===========================================================================
  // Submodule wiring
  // ===========================================================================
  logic                          ready_idle;
  logic                          ready_idle_q;
  logic                          prep_load;
  logic        [NUM_COLLARS-1:0] prep_mask;
  logic                          prep_flush;
  logic                          prep_read_en;
  logic                          prep_changed;
  logic                          prep_idle;
  logic                          prep_req;
  logic        [   COLLAR_W-1:0] prep_addr;
  logic                          prep_gnt;
  logic                          prep_rvalid;
  logic                          skip_valid;
  logic        [   COLLAR_W-1:0] skip_mem;
  logic                          head_valid;
  logic        [   COLLAR_W-1:0] head_mem;
  desc_t                         head_desc;
  logic        [SPARE_CNT_W-1:0] head_rows;
  logic        [SPARE_CNT_W-1:0] head_cols;
  logic                          head_pop;
  logic                          start_allow;
  logic                          slots_idle;
  run_mode_e                     round_mode;
  logic                          clear_all;
  logic                          final_valid;
  mem_status_e                   final_status;
  logic                          withdraw_valid;
  logic        [   COLLAR_W-1:0] withdraw_mem;
  logic                          walking;
  logic                          walk_req;
  logic                          walk_we;
  logic        [   COLLAR_W-1:0] walk_addr;
  rrf_word_t                     walk_wdata;
  logic                          abort_clear;
  logic        [NUM_COLLARS-1:0] aborted;
  logic        [NUM_COLLARS-1:0] testing;
  logic                          next_round;
  logic        [NUM_COLLARS-1:0] retest;

  // ===========================================================================
  // Candidate preparation
  // ===========================================================================
  // While idle the prep stage follows ENABLE, BUDGET and the RRF, so the
  // first batch waits in the ready queue with its spare counts. It starts
  // over on any change of them and while a register access to the RRF is
  // pending, and it keeps its own reads off the port meanwhile.
  logic        [   BUDGET_W-1:0] budget_q;
  logic                          budget_changed;
  logic                          prep_restart;

  assign ready_idle     = (state == IDLE) && !power_on;
  assign clear_all      = accept_test || accept_repair || accept_diag;
  assign budget_changed = (run.budget != budget_q);
  assign prep_restart   = !ready_idle_q || prep_changed || budget_changed || run.rrf_access;
  assign prep_load      = next_round || (ready_idle && prep_restart);
  assign prep_mask      = (state == ROUND_LOAD) ? retest : run.enable[NUM_COLLARS-1:0];
  assign prep_flush     = accept_abort;
  assign prep_read_en   = ((state == RUN) || ready_idle) && !run.rrf_access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_idle_q <= 1'b0;
      budget_q     <= '0;
    end else begin
      ready_idle_q <= ready_idle;
      budget_q     <= run.budget;
    end
  end

  // first batch
  logic                                     batch_busy;
  logic                                     batch_ready;
  logic                                     batch_wait;
  logic                                     batch_take;
  logic  [  NUM_SLOTS-1:0]                  batch_valid;
  logic  [  NUM_SLOTS-1:0][   COLLAR_W-1:0] batch_mem;
  desc_t [  NUM_SLOTS-1:0]                  batch_desc;
  logic  [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_rows;
  logic  [  NUM_SLOTS-1:0][SPARE_CNT_W-1:0] batch_cols;
  logic  [BATCH_CNT_W-1:0]                  batch_count;
  logic  [   BUDGET_W-1:0]                  batch_weight;
  logic  [NUM_COLLARS-1:0]                  batch_mask;

  hmb_sched_prep #(
      .BATCH_CNT_W(BATCH_CNT_W)
  ) u_prep (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (prep_load),
      .load_mask   (prep_mask),
      .flush       (prep_flush),
      .budget      (run.budget),
      .skip_en     (state == RUN),
      .read_en     (prep_read_en),
      .changed     (prep_changed),
      .idle        (prep_idle),
      .spare_use   (spare_use),
      .rrf_req     (prep_req),
      .rrf_addr    (prep_addr),
      .rrf_gnt     (prep_gnt),
      .rrf_rvalid  (prep_rvalid),
      .rrf_rdata   (rrf.rdata),
      .skip_valid  (skip_valid),
      .skip_mem    (skip_mem),
      .head_valid  (head_valid),
      .head_mem    (head_mem),
      .head_desc   (head_desc),
      .head_rows   (head_rows),
      .head_cols   (head_cols),
      .head_pop    (head_pop),
      .batch_en    (ready_idle || batch_wait),
      .batch_take  (batch_take),
      .batch_busy  (batch_busy),
      .batch_ready (batch_ready),
      .batch_valid (batch_valid),
      .batch_mem   (batch_mem),
      .batch_desc  (batch_desc),
      .batch_rows  (batch_rows),
      .batch_cols  (batch_cols),
      .batch_count (batch_count),
      .batch_weight(batch_weight),
      .batch_mask  (batch_mask)
  );

  // ===========================================================================
  // Slots
  // ===========================================================================
  // TEST and REPAIR start the prepared batch on every slot it fills in the
  // acceptance cycle, so the mode is taken from the command there. Later
  // memories start one per cycle from the queue head. DIAG runs one memory
  // at a time, so a start waits for every slot to be free and always takes
  // slot 0.
  run_mode_e start_mode;
  logic      start_diag;
  logic      start_open;
  logic      batch_wait_q;
  logic      batch_hold;

  assign start_mode  = clear_all ? accept_mode : round_mode;
  assign start_diag  = clear_all ? accept_diag : diag_cmd;
  assign start_open  = ((state == RUN) || clear_all) && !accept_abort;
  assign batch_take  = (accept_test || accept_repair || batch_wait) && batch_ready;
  assign batch_hold  = (accept_test || accept_repair) ? batch_busy : batch_wait;
  assign start_allow = start_open && (!start_diag || slots_idle) && !batch_take && !batch_hold;

  // A TEST or REPAIR that arrives while the batch is still being picked
  // waits for it, with no start from the queue, so the batch memories start
  // together as soon as the pick is done. A run whose memories are all
  // skipped can end before the pick, and the idle restart would then keep
  // the wait alive, so the wait holds only in RUN.
  assign batch_wait  = batch_wait_q && (state == RUN) && !accept_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_wait_q <= 1'b0;
    end else begin
      batch_wait_q <= (accept_test || accept_repair || batch_wait) && !batch_take && batch_busy
          && !accept_abort;
    end
  end

  hmb_sched_slots u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .allow       (start_allow),
      .mode        (start_mode),
      .budget      (run.budget),
      .head_valid  (head_valid),
      .head_mem    (head_mem),
      .head_desc   (head_desc),
      .head_rows   (head_rows),
      .head_cols   (head_cols),
      .head_pop    (head_pop),
      .batch_take  (batch_take),
      .batch_valid (batch_valid),
      .batch_mem   (batch_mem),
      .batch_desc  (batch_desc),
      .batch_rows  (batch_rows),
      .batch_cols  (batch_cols),
      .batch_weight(batch_weight),
      .slot        (slot),
      .slots_idle  (slots_idle)
  );

  // ===========================================================================
  // Repair register file port
  // ===========================================================================
  assign rrf.req     = walking ? walk_req : prep_req;
  assign rrf.we      = walking && walk_we;
  assign rrf.addr    = walking ? walk_addr : prep_addr;
  assign rrf.wdata   = walk_wdata;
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

  // A report taken in the ABORT acceptance cycle keeps its result, so that
  // memory is left out of the aborted set.
  logic [NUM_COLLARS-1:0] reported_now;

  assign reported_now = final_valid ? (NUM_COLLARS'(1) << report_index) : '0;

  // ===========================================================================
  // Fresh flag walk
  // ===========================================================================
  logic                   round_end;
  logic                   drain_end;
  logic                   walk_load;
  logic [NUM_COLLARS-1:0] walk_mask;
  logic [NUM_COLLARS-1:0] walk_drop;
  logic                   walk_done;

  assign round_end = (state == RUN) && prep_idle && slots_idle && (outstanding == '0);
  assign drain_end = (state == DRAIN) && prep_idle && slots_idle && (outstanding == '0);

  // The walk that ends a REPAIR command visits every memory in walk_mask.
  // Memories in walk_drop lose their fresh spares, the others only the flags.
  // Aborted memories are not visited as such, so a memory whose spares this
  // command never wrote keeps its word, fresh flags included.
  always_comb begin
    walk_load = 1'b0;
    walk_mask = proven;
    walk_drop = '0;
    case (state)
      RUN: begin
        walk_load = round_end && !accept_abort && repair_cmd && (retest == '0);
      end
      ROUND_LOAD: begin
        walk_load = load.done && (abort_seen || accept_abort);
        walk_mask = proven | unproven;
        walk_drop = unproven;
      end
      DRAIN: begin
        walk_load = drain_end && repair_cmd;
        walk_mask = proven | unproven;
        walk_drop = unproven;
      end
      default: begin
        walk_load = 1'b0;
      end
    endcase
  end

  hmb_sched_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (walk_load),
      .visit_mask    (walk_mask),
      .drop_mask     (walk_drop),
      .done          (walk_done),
      .port_own      (walking),
      .rrf_req       (walk_req),
      .rrf_we        (walk_we),
      .rrf_addr      (walk_addr),
      .rrf_wdata     (walk_wdata),
      .rrf_gnt       (rrf.gnt),
      .rrf_rvalid    (rrf.rvalid),
      .rrf_rdata     (rrf.rdata),
      .withdraw_valid(withdraw_valid),
      .withdraw_mem  (withdraw_mem)
  );

  // ===========================================================================
  // Run sequencing
  // ===========================================================================
  logic                  run_end;
  logic                  done;
  logic                  cmd_err;
  logic                  abort_pulse;
  logic                  fuse_abort;
  logic                  sense_start;
  logic                  prog_start;
  logic                  diag_arm;
  logic                  diag_resume;
  logic [   CYCLE_W-1:0] run_count;
  logic [   CYCLE_W-1:0] run_cycles;
  logic                  load_req;

  logic [OUTSTAND_W-1:0] started;

  assign started    = batch_take ? OUTSTAND_W'(batch_count) : OUTSTAND_W'(head_pop);
  assign next_round = (state == ROUND_LOAD) && load.done && !abort_seen && !accept_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= IDLE;
      repair_cmd  <= 1'b0;
      diag_cmd    <= 1'b0;
      round       <= '0;
      round_mode  <= MODE_TEST;
      abort_seen  <= 1'b0;
      resume_wait <= 1'b0;
      outstanding <= '0;
      retest      <= '0;
      unproven    <= '0;
      proven      <= '0;
      aborted     <= '0;
      load_req    <= 1'b0;
    end else begin
      load_req <= 1'b0;

      // outstanding reports
      outstanding <= outstanding + started - OUTSTAND_W'(report.valid);

      // A resume is taken once per stop. STOPPED drops in the cycle after
      // the RESUME, before the sequencer has cleared its stop.
      if (accept_resume) begin
        resume_wait <= 1'b1;
      end else if (!diag.stopped) begin
        resume_wait <= 1'b0;
      end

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
      end else if (report.valid && repair_cmd && report_repaired) begin
        // RA2 writes the word before it reports REPAIRED, so a report that
        // the abort drops still leaves new fresh spares for the walk to take.
        unproven[report_index] <= 1'b1;
      end

      case (state)
        IDLE: begin
          abort_seen <= 1'b0;
          aborted    <= '0;
          if (clear_all) begin
            state      <= RUN;
            repair_cmd <= accept_repair;
            diag_cmd   <= accept_diag;
            round      <= ROUND_W'(1);
            round_mode <= accept_mode;
            retest     <= '0;
            unproven   <= '0;
            proven     <= '0;
          end else if (accept_load) begin
            state    <= CMD_LOAD;
            load_req <= 1'b1;
          end else if (accept_sense) begin
            state <= FUSE_SENSE;
          end else if (accept_prog) begin
            state <= FUSE_PROG;
          end
        end

        RUN: begin
          if (accept_abort) begin
            state      <= DRAIN;
            abort_seen <= 1'b1;
            aborted    <= testing & ~reported_now;
          end else if (round_end) begin
            if (repair_cmd && (retest != '0)) begin
              state    <= ROUND_LOAD;
              load_req <= 1'b1;
            end else if (repair_cmd) begin
              state <= WALK;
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
            retest <= '0;
            if (next_round) begin
              state      <= RUN;
              round      <= round + 1'b1;
              round_mode <= (round == ROUND_W'(REPAIR_ROUNDS)) ? MODE_TEST : MODE_RETEST;
            end else begin
              state <= WALK;
            end
          end
        end

        DRAIN: begin
          if (drain_end) begin
            state <= repair_cmd ? WALK : IDLE;
          end
        end

        WALK: begin
          if (walk_done && abort_seen) begin
            state    <= RELOAD;
            load_req <= 1'b1;
          end else if (walk_done) begin
            state <= IDLE;
          end
        end

        RELOAD, CMD_LOAD: begin
          if (load.done) begin
            state <= IDLE;
          end
        end

        FUSE_SENSE: begin
          if (fuse.done) begin
            state    <= CMD_LOAD;
            load_req <= 1'b1;
          end
        end

        FUSE_PROG: begin
          if (accept_abort) begin
            abort_seen <= 1'b1;
          end
          if (fuse.done) begin
            state <= IDLE;
          end
        end

        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  assign abort_clear = drain_end;

  // ===========================================================================
  // Status array and counters
  // ===========================================================================
  hmb_sched_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_all      (clear_all),
      .start_valid    (head_pop),
      .start_mem      (head_mem),
      .start_retest   (repair_cmd && (round != ROUND_W'(1)) && !clear_all),
      .batch_start    (batch_take),
      .batch_mask     (batch_mask),
      .skip_valid     (skip_valid),
      .skip_mem       (skip_mem),
      .report_valid   (final_valid),
      .report_mem     (report.mem),
      .report_status  (final_status),
      .withdraw_valid (withdraw_valid),
      .withdraw_mem   (withdraw_mem),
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
      WALK:      run_end = walk_done && !abort_seen;
      RELOAD:    run_end = load.done;
      CMD_LOAD:  run_end = load.done;
      FUSE_PROG: run_end = fuse.done;
      default:   run_end = 1'b0;
    endcase
  end

  // The count saturates, so a command longer than the register reads all ones.
  logic run_count_full;

  assign run_count_full = &run_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done        <= 1'b0;
      cmd_err     <= 1'b0;
      abort_pulse <= 1'b0;
      fuse_abort  <= 1'b0;
      sense_start <= 1'b0;
      prog_start  <= 1'b0;
      diag_arm    <= 1'b0;
      diag_resume <= 1'b0;
      run_count   <= '0;
      run_cycles  <= '0;
    end else begin
      done        <= run_end;
      cmd_err     <= refuse;
      abort_pulse <= accept_abort && (state != FUSE_PROG);
      fuse_abort  <= accept_abort && (state == FUSE_PROG);
      sense_start <= accept_sense;
      prog_start  <= accept_prog;
      diag_arm    <= accept_diag;
      diag_resume <= accept_resume;
      if (clear_all || accept_load || accept_sense || accept_prog) begin
        run_count <= CYCLE_W'(1);
      end else if (active && !run_count_full) begin
        run_count <= run_count + CYCLE_W'(1);
      end
      if (run_end) begin
        run_cycles <= run_count_full ? run_count : run_count + CYCLE_W'(1);
      end
    end
  end

  // ===========================================================================
  // Registered status
  // ===========================================================================
  // Status and CTRL.ABORT_STOP leave the scheduler from flops, so no path
  // crosses it from port to port. STOPPED falls on its own edge at a RESUME
  // and at the end of the run, and rises one cycle after the log stops. A
  // DIAG command masks CTRL.ABORT_STOP from the cycle after its acceptance,
  // because every DIAG memory runs the whole program.
  logic power_on_q;
  logic stopped_q;
  logic abort_stop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_on_q   <= 1'b1;
      stopped_q    <= 1'b0;
      abort_stop_q <= 1'b0;
    end else begin
      power_on_q   <= power_on;
      stopped_q    <= stopped && !accept_resume && !run_end;
      abort_stop_q <= run.abort_stop_en && !start_diag;
    end
  end

  // A bench narrows the count to reach saturation, and still reads all ones.
  logic [31:0] run_cycles_out;

  if (CYCLE_W < 2 || CYCLE_W > 32) begin : g_bad_count
    $error("hmb_sched: cycle count width must be 2 to 32");
  end

  if (CYCLE_W < 32) begin : g_narrow_count
    assign run_cycles_out = (&run_cycles) ? '1 : 32'(run_cycles);
  end else begin : g_full_count
    assign run_cycles_out = run_cycles;
  end

  assign run.busy           = active || power_on_q;
  assign run.stopped        = stopped_q;
  assign run.done           = done;
  assign run.cmd_err        = cmd_err;
  assign run.run_cycles     = run_cycles_out;
  assign slot.abort         = abort_pulse;
  assign slot.abort_stop_en = abort_stop_q;
  assign report.abort       = abort_seen;
  assign load.req           = load_req;
  assign fuse.sense_start   = sense_start;
  assign fuse.prog_start    = prog_start;
  assign fuse.abort         = fuse_abort;
  assign diag.arm           = diag_arm;
  assign diag.resume        = diag_resume;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================
  // A slot is freed by the RA2 release alone, so the sequencer status, the
  // RA1 halt and the load result are not needed here. The fuse commands end
  // on fuse.done, and the power-on sense is covered by load.busy. Enable bits
  // above the build's collar count have no memory.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;

  always_comb begin
    unused_inputs = load.error ^ load.repair_done ^ fuse.busy;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      unused_inputs = unused_inputs ^ slot.busy[s] ^ slot.end_sent[s] ^ slot.halt[s];
    end
    for (int mem = NUM_COLLARS; mem < MAX_COLLARS; mem++) begin
      unused_inputs = unused_inputs ^ run.enable[mem];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
