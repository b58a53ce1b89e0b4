// =============================================================================
// hmb_seq.sv : microcode store and per-slot march sequencers
// =============================================================================

module hmb_seq
  import hmb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = hmb_build_pkg::NUM_SLOTS
) (
    input logic            clk,
    input logic            rst_n,
          hmb_uc_if.seq    uc,
          hmb_slot_if.seq  slot,
          hmb_tbus_if.ctrl lanes,
          hmb_afail_if.src afail,
          hmb_diag_if.seq  diag
);

  // Diagnosis runs one memory at a time, always in slot 0.
  localparam int unsigned DIAG_SLOT = 0;

  // Cycles from a store write until the walker tables reflect it
  localparam int unsigned SETTLE = 4;
  localparam int unsigned SETTLE_W = 3;

  // ===========================================================================
  // Microcode store
  // ===========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned STRB_W = WORD_W / 8;

  logic     [NUM_ELEMS-1:0][WORD_W-1:0] store_ops;
  uc_ctrl_t [NUM_ELEMS-1:0]             store_ctrl;
  logic     [   WORD_W-1:0]             store_word;
  logic     [   WORD_W-1:0]             byte_mask;
  logic     [   WORD_W-1:0]             merged;
  uc_ctrl_t                             ctrl_wdata;

  assign store_word = uc.word ? WORD_W'(store_ctrl[uc.elem]) : store_ops[uc.elem];

  // byte-masked write
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      byte_mask[8*b+:8] = {8{uc.strb[b]}};
    end
  end

  assign merged = (store_word & ~byte_mask) | (uc.wdata & byte_mask);

  // Reserved control bits are not stored, so they read back as zero.
  always_comb begin
    ctrl_wdata           = uc_ctrl_t'(merged);
    ctrl_wdata.reserved1 = '0;
    ctrl_wdata.reserved2 = '0;
  end

  // Pause lengths of zero and one are flagged at write time, which keeps
  // 32-bit compares out of the walker step and the pause load.
  logic [NUM_ELEMS-1:0] ops_zero;
  logic [NUM_ELEMS-1:0] ops_one;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_ops  <= '0;
      store_ctrl <= '0;
      ops_zero   <= '1;
      ops_one    <= '0;
    end else if (uc.we) begin
      if (uc.word) begin
        store_ctrl[uc.elem] <= ctrl_wdata;
      end else begin
        store_ops[uc.elem] <= merged;
        ops_zero[uc.elem]  <= (merged == WORD_W'(0));
        ops_one[uc.elem]   <= (merged == WORD_W'(1));
      end
    end
  end

  // The readback is registered, so no path runs from the register file
  // through the store and back within a cycle. The two units sit apart in
  // the chip.
  logic [WORD_W-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else begin
      rdata_q <= store_word;
    end
  end

  assign uc.rdata = rdata_q;

  // ===========================================================================
  // Walker tables
  // ===========================================================================
  hmb_seq_pkg::launch_t                 launch;
  hmb_seq_pkg::step_t   [NUM_ELEMS-1:0] steps;

  hmb_seq_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .store_ops (store_ops),
      .store_ctrl(store_ctrl),
      .ops_zero  (ops_zero),
      .ops_one   (ops_one),
      .launch    (launch),
      .steps     (steps),
      .program_ok(uc.program_ok)
  );

  // The register file holds a command while the tables are settling. It
  // sends one on uc.ready_next, because the command passes a register on its
  // way to the scheduler and the tables are current when it arrives.
  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= SETTLE_W'(SETTLE);
    end else if (uc.we) begin
      settle_q <= SETTLE_W'(SETTLE);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign uc.ready      = (settle_q == '0);
  assign uc.ready_next = (settle_q <= SETTLE_W'(1));

  // ===========================================================================
  // Slot contexts and generators
  // ===========================================================================
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic                   addr_load;
    logic                   load_down;
    logic                   load_col_fast;
    logic                   addr_step;
    logic                   addr_last;
    cmd_kind_e              item_kind;
    logic                   item_write;
    logic                   item_data;
    bg_e                    item_bg;
    logic      [ELEM_W-1:0] item_elem;
    logic      [  OP_W-1:0] item_op;
    logic      [LOOP_W-1:0] item_loop;
    logic                   end_sent;
    logic                   diag_stop;
    logic                   diag_resume;
    logic                   stopped;

    if (s == DIAG_SLOT) begin : g_diag
      assign diag_stop    = diag.stop;
      assign diag_resume  = diag.resume;
      assign diag.stopped = stopped;
    end else begin : g_no_diag
      assign diag_stop   = 1'b0;
      assign diag_resume = 1'b0;
      logic unused_stopped;
      assign unused_stopped = stopped;
    end

    hmb_seq_ctx u_ctx (
        .clk           (clk),
        .rst_n         (rst_n),
        .store_ops     (store_ops),
        .store_ctrl    (store_ctrl),
        .ops_zero      (ops_zero),
        .ops_one       (ops_one),
        .launch        (launch),
        .steps         (steps),
        .start         (slot.start[s]),
        .start_distance(slot.desc[s].distance),
        .start_read_lat(slot.desc[s].read_lat),
        .abort_req     (slot.abort),
        .halt          (slot.halt[s]),
        .end_sent      (end_sent),
        .busy          (slot.busy[s]),
        .diag_stop     (diag_stop),
        .diag_resume   (diag_resume),
        .stopped       (stopped),
        .addr_load     (addr_load),
        .load_down     (load_down),
        .load_col_fast (load_col_fast),
        .addr_step     (addr_step),
        .addr_last     (addr_last),
        .item_kind     (item_kind),
        .item_write    (item_write),
        .item_data     (item_data),
        .item_bg       (item_bg),
        .item_elem     (item_elem),
        .item_op       (item_op),
        .item_loop     (item_loop)
    );

    hmb_agen u_agen (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (slot.start[s]),
        .start_mem      (slot.mem[s]),
        .start_rows     (slot.desc[s].rows),
        .start_mux_log2 (slot.desc[s].mux_log2),
        .start_row_mask (slot.desc[s].row_mask),
        .start_col_mask (slot.desc[s].col_mask),
        .start_row_twist(slot.desc[s].row_twist),
        .addr_load      (addr_load),
        .load_down      (load_down),
        .load_col_fast  (load_col_fast),
        .addr_step      (addr_step),
        .addr_last      (addr_last),
        .item_kind      (item_kind),
        .item_write     (item_write),
        .item_data      (item_data),
        .item_bg        (item_bg),
        .item_elem      (item_elem),
        .item_op        (item_op),
        .item_loop      (item_loop),
        .lane_cmd       (lanes.cmd[s]),
        .end_sent       (end_sent),
        .lane_fail      (lanes.fail[s]),
        .afail          (afail.fail[s]),
        .tag_err        (afail.tag_err[s])
    );

    assign slot.end_sent[s] = end_sent;
  end

  // the run mode and arm serve the fail log only
  logic unused_mode;
  always_comb begin
    unused_mode = diag.arm;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      unused_mode = unused_mode ^ (^slot.mode[s]);
    end
  end

endmodule
