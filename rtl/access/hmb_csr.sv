// =============================================================================
// hmb_csr.sv : register file and command decode
// =============================================================================

module hmb_csr
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter bit FAIL_LOG_EN = 1'b0,
    parameter bit FUSE_EN     = 1'b0,
    parameter bit TAP_EN      = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // register bus slaves
    hmb_reg_if.slave apb,
    hmb_reg_if.slave tap,

    // controller
    hmb_run_if.csr      run,
    hmb_uc_if.csr       uc,
    hmb_rrf_if.req_port rrf,
    hmb_load_if.mon     load,
    hmb_afail_if.err    tag_err,
    hmb_fuse_if.csr     fuse,
    hmb_diag_if.csr     diag,

    output logic irq
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned STRB_W = WORD_W / 8;
  localparam int unsigned INDEX_W = REG_AW - 2;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned ERR_W = ERR_FUSE + 1;
  localparam int unsigned TAG_COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned ENTRY_W = 5;
  localparam int unsigned FUSE_BAD = 16;
  localparam int unsigned FLOG_DROPPED = 16;

  // CONFIG fields
  localparam int unsigned CFG_COLLARS = 0;
  localparam int unsigned CFG_SLOTS = 9;
  localparam int unsigned CFG_FAIL_LOG = 16;
  localparam int unsigned CFG_FUSE = 17;
  localparam int unsigned CFG_TAP = 18;

  localparam logic [WORD_W-1:0] CONFIG_VALUE = (NUM_COLLARS << CFG_COLLARS)
      | (NUM_SLOTS << CFG_SLOTS) | (WORD_W'(FAIL_LOG_EN) << CFG_FAIL_LOG)
      | (WORD_W'(FUSE_EN) << CFG_FUSE) | (WORD_W'(TAP_EN) << CFG_TAP);

  localparam logic [BUDGET_W-1:0] BUDGET_RESET = '1;

  // collars that exist in this build
  localparam int unsigned STATUS_BITS = MAX_COLLARS * STATUS_W;
  localparam int unsigned ABSENT = MAX_COLLARS - NUM_COLLARS;
  localparam logic [MAX_COLLARS-1:0] COLLAR_MASK = {MAX_COLLARS{1'b1}} >> ABSENT;
  localparam logic [STATUS_BITS-1:0] STATUS_MASK = {STATUS_BITS{1'b1}} >> (ABSENT * STATUS_W);

  // word indexes of single registers
  localparam logic [INDEX_W-1:0] IDX_ID = REG_ID[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CONFIG = REG_CONFIG[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CMD = REG_CMD[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CTRL = REG_CTRL[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_STATUS = REG_STATUS[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_ERROR = REG_ERROR[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_IRQ = REG_IRQ[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_BUDGET = REG_BUDGET[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CNT_PASS = REG_CNT_PASS[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CNT_FAIL = REG_CNT_FAIL[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CNT_REPAIR = REG_CNT_REPAIR[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CNT_IRREP = REG_CNT_IRREP[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_CNT_TAGERR = REG_CNT_TAGERR[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_RUN_CYCLES = REG_RUN_CYCLES[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_RRF_ADDR = REG_RRF_ADDR[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_RRF_CMD = REG_RRF_CMD[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_RRF_FLAGS = REG_RRF_FLAGS[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_FLOG_CTRL = REG_FLOG_CTRL[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_FLOG_STATUS = REG_FLOG_STATUS[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_FLOG_PTR = REG_FLOG_PTR[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_FUSE_STATUS = REG_FUSE_STATUS[REG_AW-1:2];
  localparam logic [INDEX_W-1:0] IDX_FLOG_DATA_LAST = REG_FLOG_DATA0[REG_AW-1:2] + INDEX_W'(FLOG_WORDS - 1);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_CMD,
    SEL_CTRL,
    SEL_STATUS,
    SEL_ERROR,
    SEL_IRQ,
    SEL_BUDGET,
    SEL_CNT_PASS,
    SEL_CNT_FAIL,
    SEL_CNT_REPAIR,
    SEL_CNT_IRREP,
    SEL_CNT_TAGERR,
    SEL_RUN_CYCLES,
    SEL_ENABLE,
    SEL_MEM_STATUS,
    SEL_UC,
    SEL_RRF_ADDR,
    SEL_RRF_CMD,
    SEL_RRF_DATA,
    SEL_RRF_FLAGS,
    SEL_FLOG_CTRL,
    SEL_FLOG_STATUS,
    SEL_FLOG_PTR,
    SEL_FLOG_DATA,
    SEL_FUSE_STATUS
  } reg_sel_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic reg_sel_e decode(input logic [INDEX_W-1:0] index);
    reg_sel_e sel;
    case (index)
      IDX_ID:          sel = SEL_ID;
      IDX_CONFIG:      sel = SEL_CONFIG;
      IDX_CMD:         sel = SEL_CMD;
      IDX_CTRL:        sel = SEL_CTRL;
      IDX_STATUS:      sel = SEL_STATUS;
      IDX_ERROR:       sel = SEL_ERROR;
      IDX_IRQ:         sel = SEL_IRQ;
      IDX_BUDGET:      sel = SEL_BUDGET;
      IDX_CNT_PASS:    sel = SEL_CNT_PASS;
      IDX_CNT_FAIL:    sel = SEL_CNT_FAIL;
      IDX_CNT_REPAIR:  sel = SEL_CNT_REPAIR;
      IDX_CNT_IRREP:   sel = SEL_CNT_IRREP;
      IDX_CNT_TAGERR:  sel = SEL_CNT_TAGERR;
      IDX_RUN_CYCLES:  sel = SEL_RUN_CYCLES;
      IDX_RRF_ADDR:    sel = SEL_RRF_ADDR;
      IDX_RRF_CMD:     sel = SEL_RRF_CMD;
      IDX_RRF_FLAGS:   sel = SEL_RRF_FLAGS;
      IDX_FLOG_CTRL:   sel = SEL_FLOG_CTRL;
      IDX_FLOG_STATUS: sel = SEL_FLOG_STATUS;
      IDX_FLOG_PTR:    sel = SEL_FLOG_PTR;
      IDX_FUSE_STATUS: sel = SEL_FUSE_STATUS;
      default: begin
        if (index[INDEX_W-1:3] == REG_ENABLE0[REG_AW-1:5]) begin
          sel = SEL_ENABLE;
        end else if (index[INDEX_W-1:5] == REG_MEM_STATUS0[REG_AW-1:7]) begin
          sel = SEL_MEM_STATUS;
        end else if (index[INDEX_W-1:5] == REG_UCODE0[REG_AW-1:7]) begin
          sel = SEL_UC;
        end else if (index[INDEX_W-1:2] == REG_RRF_DATA0[REG_AW-1:4]) begin
          sel = SEL_RRF_DATA;
        end else if (index[INDEX_W-1:3] == REG_FLOG_DATA0[REG_AW-1:5] && index <= IDX_FLOG_DATA_LAST) begin
          sel = SEL_FLOG_DATA;
        end else begin
          sel = SEL_NONE;
        end
      end
    endcase
    return sel;
  endfunction

  function automatic logic [WORD_W-1:0] strobe_mask(input logic [STRB_W-1:0] strb);
    logic [WORD_W-1:0] mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  // Each slave keeps req high in the cycle of its ack, so a slave is never
  // taken while its ack is out. APB wins a tie and the TAP is taken in the
  // following cycle. Nothing is taken while a fail log read or a microcode
  // read is out.
  logic                   apb_ack_q;
  logic                   tap_ack_q;
  logic                   apb_take;
  logic                   tap_take;
  logic                   take;
  logic                   rrf_busy;
  logic                   cmd_wait_q;
  logic                   flog_wait;
  logic                   uc_wait;
  logic                   req_write;
  logic     [ REG_AW-1:0] req_addr;
  logic     [ WORD_W-1:0] req_wdata;
  logic     [ STRB_W-1:0] req_wstrb;
  logic     [ WORD_W-1:0] req_mask;
  logic     [ENTRY_W-1:0] req_entry;
  reg_sel_e               req_sel;
  logic                   apb_hold;
  logic                   tap_hold;

  // RRF_ADDR up to RRF_FLAGS wait while an RRF_CMD access runs. CMD waits
  // while an earlier command is still on its way to the scheduler, which
  // keeps run.cmd_valid a single-cycle pulse.
  logic                   cmd_valid_q;
  logic                   cmd_open;
  logic                   busy_flag;
  logic                   apb_rrf_range;
  logic                   tap_rrf_range;
  logic                   apb_cmd;
  logic                   tap_cmd;

  assign apb_rrf_range = (apb.addr[REG_AW-1:6] == REG_RRF_ADDR[REG_AW-1:6]) & (apb.addr[5:4] != 2'b11);
  assign tap_rrf_range = (tap.addr[REG_AW-1:6] == REG_RRF_ADDR[REG_AW-1:6]) & (tap.addr[5:4] != 2'b11);
  assign cmd_open = cmd_wait_q | cmd_valid_q;
  assign busy_flag = run.busy | cmd_open;
  assign apb_cmd = apb.addr[REG_AW-1:2] == IDX_CMD;
  assign tap_cmd = tap.addr[REG_AW-1:2] == IDX_CMD;
  assign apb_hold = (rrf_busy & apb_rrf_range) | (cmd_open & apb_cmd);
  assign tap_hold = (rrf_busy & tap_rrf_range) | (cmd_open & tap_cmd);

  assign apb_take = apb.req & ~apb_ack_q & ~apb_hold & ~flog_wait & ~uc_wait;
  assign tap_take = tap.req & ~tap_ack_q & ~tap_hold & ~apb_take & ~flog_wait & ~uc_wait;
  assign take = apb_take | tap_take;

  assign req_write = apb_take ? apb.write : tap.write;
  assign req_addr = apb_take ? apb.addr : tap.addr;
  assign req_wdata = apb_take ? apb.wdata : tap.wdata;
  assign req_wstrb = apb_take ? apb.wstrb : tap.wstrb;
  assign req_mask = strobe_mask(req_wstrb);
  assign req_entry = req_addr[2+:ENTRY_W];
  assign req_sel = decode(req_addr[REG_AW-1:2]);

  // ===========================================================================
  // Register state
  // ===========================================================================
  logic                                    ctrl_abort_stop_q;
  logic                                    ctrl_irq_en_q;
  logic    [      ERR_W-1:0]               error_q;
  logic                                    irq_done_q;
  logic    [   BUDGET_W-1:0]               budget_q;
  logic    [MAX_COLLARS-1:0]               enable_q;
  opcode_e                                 cmd_q;
  logic    [  NUM_SLOTS-1:0]               tag_err_q;
  logic    [      CNT_W-1:0]               cnt_tagerr_q;
  logic                                    load_error_q;
  logic                                    load_busy_q;
  logic    [   COLLAR_W-1:0]               rrf_addr_q;
  logic    [     WORD_W-1:0]               rrf_data;
  logic    [     WORD_W-1:0]               rrf_flags;
  logic                                    rrf_refused;
  logic    [ FLOG_CNT_W-1:0]               flog_stop_n;
  logic    [ FLOG_CNT_W-1:0]               flog_count;
  logic    [      CNT_W-1:0]               flog_dropped;
  logic    [    FLOG_AW-1:0]               flog_ptr;
  logic                                    flog_read;
  logic                                    flog_fetch;
  logic                                    flog_held;
  logic                                    flog_done;
  logic                                    flog_done_tap;
  logic    [     WORD_W-1:0]               flog_word;

  // ===========================================================================
  // Read decode and access rules
  // ===========================================================================
  logic    [     WORD_W-1:0]               rd_data;
  logic                                    read_only;
  logic                                    idle_only;
  logic                                    req_err;
  logic                                    write_en;
  logic    [MAX_COLLARS-1:0][STATUS_W-1:0] mem_status;
  logic    [     WORD_W-1:0]               status_word;

  assign mem_status = run.mem_status & STATUS_MASK;

  always_comb begin
    status_word                   = '0;
    status_word[STAT_BUSY]        = busy_flag;
    status_word[STAT_STOPPED]     = run.stopped;
    status_word[STAT_REPAIR_DONE] = load.repair_done;
    status_word[STAT_LOAD_ERROR]  = load.error;
    status_word[STAT_RRF_READY]   = load.rrf_ready & ~rrf_busy;
  end

  always_comb begin
    rd_data   = '0;
    read_only = 1'b0;
    idle_only = 1'b0;
    case (req_sel)
      SEL_ID: begin
        rd_data   = HMB_ID;
        read_only = 1'b1;
      end
      SEL_CONFIG: begin
        rd_data   = CONFIG_VALUE;
        read_only = 1'b1;
      end
      SEL_CTRL: begin
        rd_data[CTRL_ABORT_STOP] = ctrl_abort_stop_q;
        rd_data[CTRL_IRQ_EN]     = ctrl_irq_en_q;
      end
      SEL_STATUS: begin
        rd_data   = status_word;
        read_only = 1'b1;
      end
      SEL_ERROR: begin
        rd_data[ERR_W-1:0] = error_q;
      end
      SEL_IRQ: begin
        rd_data[0] = irq_done_q;
      end
      SEL_BUDGET: begin
        rd_data[BUDGET_W-1:0] = budget_q;
        idle_only             = 1'b1;
      end
      SEL_CNT_PASS: begin
        rd_data[CNT_W-1:0] = run.cnt_pass;
        read_only          = 1'b1;
      end
      SEL_CNT_FAIL: begin
        rd_data[CNT_W-1:0] = run.cnt_fail;
        read_only          = 1'b1;
      end
      SEL_CNT_REPAIR: begin
        rd_data[CNT_W-1:0] = run.cnt_repaired;
        read_only          = 1'b1;
      end
      SEL_CNT_IRREP: begin
        rd_data[CNT_W-1:0] = run.cnt_irreparable;
        read_only          = 1'b1;
      end
      SEL_CNT_TAGERR: begin
        rd_data[CNT_W-1:0] = cnt_tagerr_q;
        read_only          = 1'b1;
      end
      SEL_RUN_CYCLES: begin
        rd_data   = run.run_cycles;
        read_only = 1'b1;
      end
      SEL_ENABLE: begin
        rd_data   = enable_q[WORD_W*req_entry[2:0]+:WORD_W];
        idle_only = 1'b1;
      end
      SEL_MEM_STATUS: begin
        rd_data   = mem_status[8*req_entry[4:0]+:8];
        read_only = 1'b1;
      end
      SEL_UC: begin
        idle_only = 1'b1;
      end
      SEL_RRF_ADDR: begin
        rd_data[COLLAR_W-1:0] = rrf_addr_q;
      end
      SEL_RRF_CMD: begin
        idle_only = 1'b1;
      end
      SEL_RRF_DATA: begin
        rd_data = rrf_data;
      end
      SEL_RRF_FLAGS: begin
        rd_data = rrf_flags;
      end
      SEL_FLOG_CTRL: begin
        rd_data[FLOG_CNT_W-1:0] = flog_stop_n;
        idle_only               = 1'b1;
      end
      SEL_FLOG_STATUS: begin
        rd_data[FLOG_CNT_W-1:0]      = flog_count;
        rd_data[FLOG_DROPPED+:CNT_W] = flog_dropped;
        read_only                    = 1'b1;
      end
      SEL_FLOG_PTR: begin
        rd_data[FLOG_AW-1:0] = flog_ptr;
      end
      SEL_FLOG_DATA: begin
        read_only = 1'b1;
      end
      SEL_FUSE_STATUS: begin
        if (FUSE_EN) begin
          rd_data[FUSE_CNT_W-1:0]       = fuse.next_rec;
          rd_data[FUSE_BAD+:FUSE_CNT_W] = fuse.bad_recs;
        end
        read_only = 1'b1;
      end
      default: begin
        rd_data = '0;
      end
    endcase
  end

  // Idle-only writes are also refused while a command waits for the
  // sequencer tables and in the cycle it goes to the scheduler, before the
  // scheduler's busy can show it.
  logic flog_refused;

  assign flog_refused = (req_sel == SEL_FLOG_DATA) & run.busy & ~run.stopped;
  assign req_err      = (req_sel == SEL_NONE) | flog_refused
      | (req_write & (read_only | (idle_only & busy_flag)));
  assign write_en = take & req_write & ~req_err;

  // ===========================================================================
  // Fail log registers
  // ===========================================================================
  // An entry at or above COUNT reads as zero without a log read.
  assign flog_read = take & ~req_write & ~req_err & (req_sel == SEL_FLOG_DATA);
  assign flog_fetch = flog_read & flog_held;

  hmb_csr_flog #(
      .FAIL_LOG_EN(FAIL_LOG_EN)
  ) u_flog (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl_write(write_en & (req_sel == SEL_FLOG_CTRL) & req_wstrb[0]),
      .ptr_write (write_en & (req_sel == SEL_FLOG_PTR) & req_wstrb[0]),
      .wdata     (req_wdata[FLOG_CNT_W-1:0]),
      .read      (flog_read),
      .fetch     (flog_fetch),
      .fetch_tap (tap_take),
      .word      (req_addr[2+:3]),
      .diag      (diag),
      .stop_n    (flog_stop_n),
      .count     (flog_count),
      .dropped   (flog_dropped),
      .ptr       (flog_ptr),
      .held      (flog_held),
      .waiting   (flog_wait),
      .done      (flog_done),
      .done_tap  (flog_done_tap),
      .done_word (flog_word)
  );

  // ===========================================================================
  // Answer
  // ===========================================================================
  // A fail log read is answered in the cycle after the log returns the
  // entry, a microcode read three cycles after it is taken, and every other
  // request in the cycle after it is taken. Refused requests and writes
  // return zero.
  logic [WORD_W-1:0] rdata_q;
  logic              err_q;
  logic              uc_read;
  logic              uc_done;
  logic              uc_done_tap;
  logic [WORD_W-1:0] uc_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_ack_q <= 1'b0;
      tap_ack_q <= 1'b0;
      rdata_q   <= '0;
      err_q     <= 1'b0;
    end else begin
      apb_ack_q <= (apb_take & ~flog_fetch & ~uc_read) | (flog_done & ~flog_done_tap)
          | (uc_done & ~uc_done_tap);
      tap_ack_q <= (tap_take & ~flog_fetch & ~uc_read) | (flog_done & flog_done_tap)
          | (uc_done & uc_done_tap);
      if (take) begin
        rdata_q <= (req_write | req_err) ? '0 : rd_data;
        err_q   <= req_err;
      end else if (flog_done) begin
        rdata_q <= flog_word;
        err_q   <= 1'b0;
      end else if (uc_done) begin
        rdata_q <= uc_word;
        err_q   <= 1'b0;
      end
    end
  end

  assign apb.ack   = apb_ack_q;
  assign apb.rdata = rdata_q;
  assign apb.err   = err_q;
  assign tap.ack   = tap_ack_q;
  assign tap.rdata = rdata_q;
  assign tap.err   = err_q;

  // ===========================================================================
  // Control, budget and enables
  // ===========================================================================
  logic [MAX_COLLARS-1:0] enable_next;

  always_comb begin
    enable_next = enable_q;
    for (int i = 0; i < MAX_COLLARS / WORD_W; i++) begin
      if (write_en && req_sel == SEL_ENABLE && req_entry[2:0] == 3'(i)) begin
        enable_next[WORD_W*i+:WORD_W] = (enable_q[WORD_W*i+:WORD_W] & ~req_mask)
            | (req_wdata & req_mask);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_abort_stop_q <= 1'b0;
      ctrl_irq_en_q     <= 1'b0;
      budget_q          <= BUDGET_RESET;
      enable_q          <= '0;
    end else begin
      if (write_en && req_sel == SEL_CTRL && req_wstrb[0]) begin
        ctrl_abort_stop_q <= req_wdata[CTRL_ABORT_STOP];
        ctrl_irq_en_q     <= req_wdata[CTRL_IRQ_EN];
      end
      if (write_en && req_sel == SEL_BUDGET) begin
        budget_q <= (budget_q & ~req_mask[BUDGET_W-1:0])
            | (req_wdata[BUDGET_W-1:0] & req_mask[BUDGET_W-1:0]);
      end
      enable_q <= enable_next & COLLAR_MASK;
    end
  end

  assign run.enable        = enable_q;
  assign run.budget        = budget_q;
  assign run.abort_stop_en = ctrl_abort_stop_q;

  // ===========================================================================
  // Command
  // ===========================================================================
  // A command goes to the scheduler only while the sequencer tables reflect
  // every microcode write, so a microcode write from one port followed at
  // once by a command from the other never starts on stale tables.
  logic    cmd_write;
  logic    cmd_send;
  opcode_e cmd_opcode;
  logic    cmd_busy;
  logic    cmd_busy_q;
  logic    cmd_refused;
  logic    cmd_refused_q;

  logic    uc_ready;
  logic    uc_program_ok;

  assign cmd_write = write_en & (req_sel == SEL_CMD) & req_wstrb[0];
  assign cmd_send = (cmd_write | cmd_wait_q) & uc_ready;

  // A test command is refused while the microcode breaks the zero-length
  // pause rule, because the sequencer cannot run it without gaps. Any
  // command but ABORT and RESUME is refused here when BUSY is set as it is
  // taken, because the scheduler sees it a cycle later, when BUSY may have
  // fallen.
  assign cmd_opcode = cmd_wait_q ? cmd_q : opcode_e'(req_wdata[3:0]);
  assign cmd_busy = cmd_wait_q ? cmd_busy_q : busy_flag;
  assign cmd_refused = (~uc_program_ok & (cmd_opcode inside {OPC_TEST, OPC_REPAIR, OPC_DIAG}))
      | (cmd_busy & ~(cmd_opcode inside {OPC_ABORT, OPC_RESUME}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q   <= 1'b0;
      cmd_refused_q <= 1'b0;
      cmd_wait_q    <= 1'b0;
      cmd_busy_q    <= 1'b0;
      cmd_q         <= OPC_NONE;
    end else begin
      cmd_valid_q   <= cmd_send & ~cmd_refused;
      cmd_refused_q <= cmd_send & cmd_refused;
      cmd_wait_q    <= (cmd_write | cmd_wait_q) & ~uc_ready;
      if (cmd_write) begin
        cmd_busy_q <= busy_flag;
        cmd_q      <= opcode_e'(req_wdata[3:0]);
      end
    end
  end

  assign run.cmd_valid = cmd_valid_q;
  assign run.cmd_open  = cmd_open;
  assign run.cmd       = cmd_q;

  // ===========================================================================
  // Error and interrupt flags
  // ===========================================================================
  // A set and a clear of one flag in the same cycle leave it set, so no event
  // is lost to a write-one-to-clear that raced it.
  logic [ERR_W-1:0] error_set;
  logic [ERR_W-1:0] error_clear;
  logic             error_write;
  logic             load_fail;
  logic             irq_clear;

  assign load_fail = load.error & (~load_error_q | (load_busy_q & ~load.busy));

  always_comb begin
    error_set             = '0;
    error_set[ERR_CMD]    = run.cmd_err | cmd_refused_q | rrf_refused;
    error_set[ERR_WEIGHT] = run.weight_skip;
    error_set[ERR_TAG]    = |tag_err_q;
    error_set[ERR_LOAD]   = load_fail;
    error_set[ERR_FUSE]   = FUSE_EN & fuse.err;
  end

  assign error_write = write_en & (req_sel == SEL_ERROR);
  assign error_clear = error_write ? req_wdata[ERR_W-1:0] & req_mask[ERR_W-1:0] : '0;
  assign irq_clear   = write_en & (req_sel == SEL_IRQ) & req_wdata[0] & req_wstrb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q      <= '0;
      irq_done_q   <= 1'b0;
      load_error_q <= 1'b0;
      load_busy_q  <= 1'b0;
    end else begin
      error_q      <= (error_q & ~error_clear) | error_set;
      irq_done_q   <= (irq_done_q & ~irq_clear) | run.done;
      load_error_q <= load.error;
      load_busy_q  <= load.busy;
    end
  end

  assign irq = irq_done_q & ctrl_irq_en_q;

  // ===========================================================================
  // Dropped fail counter
  // ===========================================================================
  logic [TAG_COUNT_W-1:0] tag_count;
  logic [        CNT_W:0] tag_sum;

  always_comb begin
    tag_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tag_count = tag_count + TAG_COUNT_W'(tag_err_q[s]);
    end
  end

  assign tag_sum = {1'b0, cnt_tagerr_q} + (CNT_W + 1)'(tag_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_err_q    <= '0;
      cnt_tagerr_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        tag_err_q[s] <= tag_err.tag_err[s];
      end
      cnt_tagerr_q <= tag_sum[CNT_W] ? '1 : tag_sum[CNT_W-1:0];
    end
  end

  // ===========================================================================
  // Microcode store port
  // ===========================================================================
  logic uc_access;
  logic uc_reading;

  assign uc_access = take & ~req_err & (req_sel == SEL_UC);
  assign uc_wait   = uc_reading | uc_done;

  hmb_csr_uc u_uc (
      .clk       (clk),
      .rst_n     (rst_n),
      .uc_access (uc_access),
      .req_write (req_write),
      .req_tap   (tap_take),
      .req_elem  (req_addr[3+:ELEM_W]),
      .req_word  (req_addr[2]),
      .req_wdata (req_wdata),
      .req_wstrb (req_wstrb),
      .uc        (uc),
      .ready     (uc_ready),
      .program_ok(uc_program_ok),
      .read      (uc_read),
      .reading   (uc_reading),
      .done      (uc_done),
      .done_tap  (uc_done_tap),
      .done_word (uc_word)
  );

  // ===========================================================================
  // Repair register file access
  // ===========================================================================
  // Writes to RRF_ADDR are held while an RRF_CMD access runs, which keeps
  // the collar of the access and of its range check fixed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrf_addr_q <= '0;
    end else begin
      if (write_en && req_sel == SEL_RRF_ADDR && req_wstrb[0]) begin
        rrf_addr_q <= req_wdata[COLLAR_W-1:0];
      end
    end
  end

  hmb_csr_rrf u_rrf (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_write  (write_en & (req_sel == SEL_RRF_CMD) & req_wstrb[0]),
      .data_write (write_en & (req_sel == SEL_RRF_DATA)),
      .flags_write(write_en & (req_sel == SEL_RRF_FLAGS) & req_wstrb[0]),
      .entry      (req_entry[1:0]),
      .req_wdata  (req_wdata),
      .req_mask   (req_mask),
      .collar     (rrf_addr_q),
      .rrf        (rrf),
      .data       (rrf_data),
      .flags      (rrf_flags),
      .busy       (rrf_busy),
      .refused    (rrf_refused)
  );

  // word offset bits of the byte address
  logic unused_addr;
  assign unused_addr = ^req_addr[1:0];

  // fuse status is not read without the fuse controller
  if (!FUSE_EN) begin : g_no_fuse
    logic unused_fuse;
    assign unused_fuse = ^{fuse.next_rec, fuse.bad_recs};
  end

endmodule
